#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "bits.h"
#include "params.h"

namespace rb {

using LineData = std::array<uint64_t, LINE_WORDS>;

// ENCODINGS
enum class Moesi : unsigned { I = 0, S = 1, E = 2, O = 3, M = 4 };

enum class ReqOp : unsigned {
  READ_SHARED = 0,
  READ_UNIQUE = 1,
  CLEAN_UNIQUE = 2,
  WRITE_BACK = 3,
  EVICT = 4,
  ATOMIC = 5,
  CREDIT_RETURN = 6,
  READ_ONCE = 8,
  WRITE_UNIQUE_FULL = 9,
  WRITE_UNIQUE_PTL = 10,
  STASH_ONCE_SHARED = 11,
  STASH_ONCE_UNIQUE = 12,
  WRITE_UNIQUE_FULL_STASH = 13,
  WRITE_UNIQUE_PTL_STASH = 14,
};

inline bool is_stash_once(ReqOp op) { return op == ReqOp::STASH_ONCE_SHARED || op == ReqOp::STASH_ONCE_UNIQUE; }

enum class AtomicOp : unsigned { ADD = 0, SMIN = 1, SMAX = 2, UMIN = 3, UMAX = 4, SWAP = 5, CAS = 6 };

enum class SnpOp : unsigned {
  NONE = 0,
  SHARED_FWD = 1,
  UNIQUE_FWD = 2,
  ONCE = 3,
  UNIQUE = 4,
  UNIQUE_DATA = 5,
  STASH_SHARED = 6,
  STASH_UNIQUE = 7,
};

inline bool is_offer(SnpOp op) { return op == SnpOp::STASH_SHARED || op == SnpOp::STASH_UNIQUE; }

enum class RspOp : unsigned { COMP_ACK = 0, SNP_RESP = 1, COMP = 2, DATA_PULL = 3, CREDIT_GRANT = 4, STASH_DONE = 5 };

enum class DatOp : unsigned { COMP_DATA = 0, COPY_BACK = 1, SNP_RESP_DATA = 2, ATOMIC_DATA = 3 };

constexpr int STASH_TGT_W = 9;
constexpr int IO_USER_W = STASH_TGT_W + 1;  // AWUSER {TARGET, STASH}

// FLITS
// The stash fields share bits with fields their messages leave unused, so each flit packs the view its opcode uses
struct ReqFlit {
  ReqOp opcode = ReqOp::READ_SHARED;
  unsigned src = 0;
  unsigned txn_id = 0;
  uint64_t addr = 0;
  bool shared_credit = false;
  bool demand = false;
  AtomicOp atomic_op = AtomicOp::ADD;
  unsigned atomic_size = 0;
  unsigned count = 0;
  unsigned stash_tgt = 0;  // over atomic_op, atomic_size and count

  static constexpr int WIDTH = 4 + AGENT_W + TXN_W + PA_W + 1 + 1 + 3 + 2 + COUNT_W;
  Bits pack() const;
  static ReqFlit unpack(const Bits& bits);
  std::string str() const;
  bool operator==(const ReqFlit& other) const;
};

struct SnpFlit {
  SnpOp opcode = SnpOp::NONE;
  unsigned tgt = 0;
  unsigned htid = 0;
  uint64_t addr = 0;  // PA[47:6]
  unsigned fwd_agent = 0;
  unsigned fwd_txn_id = 0;

  static constexpr int WIDTH = 3 + AGENT_W + HTID_W + (PA_W - OFFSET_W) + AGENT_W + TXN_W;
  Bits pack() const;
  static SnpFlit unpack(const Bits& bits);
  std::string str() const;
  bool operator==(const SnpFlit& other) const;
};

struct RspFlit {
  RspOp opcode = RspOp::COMP_ACK;
  unsigned agent = 0;
  unsigned htid = 0;
  unsigned txn_id = 0;
  Moesi state = Moesi::I;
  bool fwd_failed = false;
  bool err = false;
  bool shared_credit = false;
  bool stash_accept = false;  // over shared_credit, in a SnpResp
  unsigned count = 0;

  static constexpr int WIDTH = 3 + AGENT_W + HTID_W + TXN_W + 3 + 1 + 1 + 1 + COUNT_W;
  Bits pack() const;
  static RspFlit unpack(const Bits& bits);
  std::string str() const;
  bool operator==(const RspFlit& other) const;
};

struct DatFlit {
  DatOp opcode = DatOp::COMP_DATA;
  unsigned agent = 0;
  unsigned htid = 0;
  unsigned txn_id = 0;
  Moesi state = Moesi::I;
  bool dirty = false;
  bool poison = false;
  LineData data{};

  static constexpr int HEADER_WIDTH = 2 + AGENT_W + HTID_W + TXN_W + 3 + 1 + 1;
  static constexpr int WIDTH = HEADER_WIDTH + LINE_BITS;
  Bits pack() const;
  static DatFlit unpack(const Bits& bits);
  std::string str() const;
  bool operator==(const DatFlit& other) const;
};

// NAMES
const char* name(Moesi state);
const char* name(ReqOp op);
const char* name(SnpOp op);
const char* name(RspOp op);
const char* name(DatOp op);
std::string hex(const LineData& data);

// Power-on contents of memory, shared by the memory model and the reference
LineData initial_line(uint64_t pa);

}  // namespace rb
