#pragma once

#include <deque>
#include <functional>
#include <map>
#include <unordered_map>
#include <vector>

#include "check.h"
#include "flits.h"

namespace rb {

enum AxiResp : unsigned { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

struct MemoryConfig {
  bool fixed = false;          // AR handshake to R valid is exactly fixed_latency, no backpressure
  int fixed_latency = 120;
  int read_latency_min = 10;
  int read_latency_max = 60;
  int write_latency_min = 2;
  int write_latency_max = 30;
  double ar_ready = 1.0;       // chance per cycle that each READY is high
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_valid = 1.0;        // chance per cycle that a due response is offered
  double b_valid = 1.0;
};

// Signals the memory drives into the design
struct MemoryDrive {
  bool arready = false, awready = false, wready = false;
  bool rvalid = false, bvalid = false;
  unsigned rid = 0, bid = 0;
  unsigned rresp = 0, bresp = 0;
  bool rlast = true;
  LineData rdata{};
};

// Signals the design drives into the memory, sampled before the clock edge
struct MemorySample {
  bool arvalid = false, awvalid = false, wvalid = false, rready = false, bready = false;
  unsigned arid = 0, arlen = 0, arsize = 0, arburst = 0;
  unsigned awid = 0, awlen = 0, awsize = 0, awburst = 0;
  uint64_t araddr = 0, awaddr = 0;
  LineData wdata{};
  uint64_t wstrb = 0;
  bool wlast = false;
};

class AxiMemory {
 public:
  MemoryConfig config;
  unsigned slice = 0;
  uint64_t hold_aw_until = 0;  // AWREADY and WREADY low until this cycle
  uint64_t hold_w_until = 0;
  uint64_t hold_r_until = 0;  // RVALID and BVALID low until this cycle
  uint64_t hold_b_until = 0;

  // Reference hooks
  std::function<void(uint64_t pa)> on_read_accept;
  std::function<void(uint64_t pa, bool error)> on_read_data;
  std::function<void(uint64_t pa, bool error)> on_write_response;
  // A test's own watch of the AR and AW handshakes
  std::function<void(uint64_t pa)> watch_read, watch_write;
  // A test's own watch of the R and B handshakes
  std::function<void(uint64_t pa, unsigned id, unsigned resp)> watch_read_data, watch_write_response;

  explicit AxiMemory(Random& random) : random_(random) {}

  void reset();
  const MemoryDrive& drive(uint64_t now);
  const MemoryDrive& drive_state() const { return drive_; }
  void step(const MemorySample& sample, uint64_t now);

  LineData read_line(uint64_t pa) const;
  void inject_read_error(uint64_t pa, unsigned resp) { read_errors_[pa].push_back(resp); }
  void inject_write_error(uint64_t pa, unsigned resp) { write_errors_[pa].push_back(resp); }
  const std::unordered_map<uint64_t, LineData>& contents() const { return store_; }

  long reads = 0, writes = 0, read_errors = 0, write_errors = 0;
  long read_occupancy = 0;   // reads outstanding, summed over cycles
  long most_reads = 0;
  bool read_open(uint64_t pa) const;   // AR taken, R not yet
  bool write_open(uint64_t pa) const;  // AW and W taken, B not yet
  long outstanding() const { return long(reads_.size() + aw_.size() + w_.size() + writes_.size()); }

 private:
  struct Read {
    unsigned id;
    uint64_t pa;
    uint64_t due;
    uint64_t order;
    LineData data;
    unsigned resp;
  };
  struct Address {
    unsigned id;
    uint64_t pa;
  };
  struct Data {
    LineData data;
    uint64_t strb;
  };
  struct Write {
    unsigned id;
    uint64_t pa;
    uint64_t due;
    uint64_t order;
    unsigned resp;
  };

  void check_address(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst);
  int pick_read(uint64_t now) const;
  int pick_write(uint64_t now) const;

  Random& random_;
  MemoryDrive drive_;
  MemorySample last_;
  bool ar_waiting_ = false, aw_waiting_ = false, w_waiting_ = false;
  std::unordered_map<uint64_t, LineData> store_;
  std::vector<Read> reads_;
  std::deque<Address> aw_;
  std::deque<Data> w_;
  std::vector<Write> writes_;
  std::unordered_map<uint64_t, int> reads_open_;   // by line address, AR to R
  std::unordered_map<uint64_t, int> writes_open_;  // by line address, AW to B
  std::map<uint64_t, std::deque<unsigned>> read_errors_, write_errors_;
  int offered_read_ = -1, offered_write_ = -1;
  uint64_t order_ = 0;
};

}  // namespace rb
