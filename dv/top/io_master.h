#pragma once

#include <deque>
#include <functional>
#include <list>
#include <map>
#include <set>
#include <vector>

#include "axi_memory.h"
#include "check.h"
#include "flits.h"

namespace rb {

enum AxiBurst : unsigned { AXI_FIXED = 0, AXI_INCR = 1, AXI_WRAP = 2 };

struct IoBurst {
  bool write = false;
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned len = 0;  // beats - 1
  unsigned size = 6; // log2 of bytes per beat
  unsigned burst = AXI_INCR;
  bool lock = false;
  bool stash = false;            // AWUSER STASH, every line of the write goes to target
  unsigned target = 0;           // AWUSER TARGET, which may name no agent
  bool refused = false;          // the slice must answer SLVERR and touch nothing
  std::vector<LineData> data;    // write beats, on their byte lanes
  std::vector<uint64_t> strobe;
  int beats_done = 0;            // R beats received, or W beats sent
  std::set<uint64_t> lines_seen; // lines whose first read beat has arrived
  bool address_done = false;
};

// One AXI4 master per I/O port
class IoMaster {
 public:
  struct Drive {
    bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
    unsigned awid = 0, awlen = 0, awsize = 0, awburst = 0, arid = 0, arlen = 0, arsize = 0, arburst = 0;
    bool awlock = false, arlock = false, wlast = false;
    unsigned awuser = 0;  // {TARGET, STASH}
    uint64_t awaddr = 0, araddr = 0, wstrb = 0;
    LineData wdata{};
  };
  struct Sample {
    bool awready = false, wready = false, bvalid = false, arready = false, rvalid = false, rlast = false;
    unsigned bid = 0, bresp = 0, rid = 0, rresp = 0;
    LineData rdata{};
  };

  double ready_chance = 0.7;  // RREADY and BREADY
  double stash_rate = 0;      // chance that a submitted write burst without a stash of its own becomes one
  std::vector<unsigned> stash_targets;  // targets to pick from, every agent when empty
  double stash_bad_target = 0;          // chance that a stash burst names no agent of the build
  long bad_target_bursts = 0;
  // Reference hooks: a read beat's bytes, and a finished write burst's bytes per line
  std::function<void(int port, uint64_t pa, int bytes, const LineData& data, bool first)> on_read_beat;
  std::function<void(int port, const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines)> on_write_done;
  // The last R beat or the B of a burst, refused ones included
  std::function<void(int port, const IoBurst& burst)> on_burst_done;
  // A write burst's address taken, with its bytes per line
  std::function<void(int port, const IoBurst& burst, const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines)>
      on_write_issued;

  IoMaster(int port, Random& random) : port_(port), random_(random) {}
  void reset();
  void submit(const IoBurst& burst);
  const Drive& drive();
  void step(const Sample& sample);
  int port() const { return port_; }
  size_t busy() const { return waiting_.size() + reads_.size() + writes_.size(); }
  size_t open() const;  // address taken, last R or B still to come
  std::set<uint64_t> lines_in_use() const;

  long reads_done = 0, writes_done = 0, refused_done = 0;
  long ar_taken = 0, aw_taken = 0, w_taken = 0;  // handshakes, for tests that watch READY

  static uint64_t beat_address(const IoBurst& burst, int beat);
  static std::set<uint64_t> lines_of(const IoBurst& burst);
  // Strobe mask and bytes per line address
  static std::map<uint64_t, std::pair<uint64_t, LineData>> line_bytes(const IoBurst& burst);

 private:
  int port_;
  Random& random_;
  Drive drive_;
  std::deque<IoBurst> waiting_;
  std::deque<IoBurst*> ar_, aw_, w_;   // next to present on each channel
  std::list<IoBurst> reads_, writes_;  // issued, in issue order, with stable addresses
  int r_burst_id_ = -1;                 // ID of the read whose R beats have started and not ended
};

}  // namespace rb
