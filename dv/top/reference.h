#pragma once

#include <array>
#include <deque>
#include <map>
#include <unordered_map>
#include <vector>

#include "axi_memory.h"
#include "flits.h"
#include "mesh.h"

namespace rb {

class Agent;

enum class FState : unsigned { I = 0, S = 1, O = 2, U = 3 };

struct FilterEntry {
  FState state = FState::I;
  int owner = 0;
  uint64_t sharers = 0;  // every holder, owner included
};

enum class Response { COMP, COMP_DATA, DATA_PULL, STASH_DONE };

// One answer from the home, or a forwarded CompData, as the requester sees it
struct Answer {
  Response kind = Response::COMP;
  Moesi state = Moesi::I;
  bool err = false;
  unsigned htid = 0;
  const DatFlit* data = nullptr;
  int source = HOME;      // forwarding agent, or HOME
  uint64_t emitted = 0;   // cycle the home sent it
};

struct AtomicOperand {
  AtomicOp op = AtomicOp::ADD;
  int size = 1;           // bytes
  int offset = 0;
  uint64_t operand = 0;   // swap value for CAS
  uint64_t compare = 0;
};

// What the home must do for one request, from the decision table
struct Plan {
  Response response = Response::COMP;
  Moesi grant = Moesi::I;       // for CompData and the Comp of an upgrade
  bool check_grant = false;
  SnpOp snoop = SnpOp::NONE;
  uint64_t targets = 0;         // agents snooped
  bool one_of = false;          // one target, the first of targets above the requester
  bool one_unique_data = false; // one of targets gets SnpUniqueData instead
  bool memory_source = false;   // data, if any, comes from memory unless a snoop supplies it
  FilterEntry next;
};

struct RefRequest {
  long id = 0;
  int agent = 0;
  ReqFlit flit;
  uint64_t line = 0;
  bool refused = false;
  bool credited = true;
  bool arrived = false;
  bool pulled = false;          // atomic operand pulled
  unsigned pull_htid = 0;
  AtomicOperand atomic;
  bool completed = false;
  bool closed = false;
  bool needs_close = false;
  uint64_t sent = 0, arrival = 0, completion = 0;
  uint64_t emitted = 0;         // cycle the home sent the completion
};

// A stash from its decision until the home can have finished it. The decision writes the entry with T in it
struct StashTxn {
  bool active = false;
  long request = -1;        // the StashOnce, or -1 for a write stash
  ReqOp op = ReqOp::STASH_ONCE_SHARED;
  int requester = -1;       // R, or -1 for an I/O port
  int port = -1;
  int target = 0;
  int partition = 0;
  unsigned htid = 0;
  bool dropped = false;
  std::string reason;       // why it was dropped
  bool room_unknown = false;  // miss whose set may or may not have had a free way at the decision
  FilterEntry before;
  FilterEntry placed;
  Moesi grant = Moesi::I;
  int forward = -1;         // holder that forwards to T after acceptance
  uint64_t snoop_targets = 0; // SnpUnique before the offer
  uint64_t snooped = 0;
  uint64_t answered = 0;
  uint64_t removing = 0;    // holders whose copies the stash's snoops are taking
  bool dirty = false;       // dirty data came home
  LineData home_data{};     // dirty data, or the written line of a write stash
  bool offer_sent = false;
  bool offer_answered = false;
  bool offer_arrived = false;
  bool accepted = false;
  unsigned txn = 0;         // u, returned by T with its acceptance
  bool forward_sent = false;
  bool forward_failed = false;
  bool data_seen = false;
  bool target_acked = false;
  bool requester_acked = false;
  uint64_t acked_at = 0;    // R's CompAck at the home
};

// An I/O line write from its AW until its B
struct IoWrite {
  int port = 0;
  bool stash = false;
  unsigned target = 0;
  uint64_t mask = 0;
  LineData data{};
  bool decided = false;
  bool finished = false;    // placed stash that has finished at the home
};

enum class StashCount { PLACED, DECLINED, DROPPED };

struct SnoopRecord {
  SnpFlit flit;
  uint64_t emitted;
};

struct RefLine {
  FilterEntry filter;
  std::deque<long> queue;       // arrival order at the home
  long open = -1;               // completed transaction waiting for its CompAck or copy-back
  uint64_t closed_at = 0;
  uint64_t handoff_mark = 0;    // close already counted in the handoff figure
  std::vector<SnoopRecord> snoops;
  uint64_t invalidating = 0;    // back-invalidation targets that have not answered
  bool snooped_dirty = false;   // a holder snooped for the current transaction held M or O
  bool unknown = false;         // data lost to a memory write error
  bool read_error = false;      // last memory read of the line returned an error
  bool once_answered = false;   // a SnpOnce of the current I/O read was answered with data
  LineData once_data{};         // the line as the holder answered it
  LineData io_expected{};       // what the current I/O read returns
  std::map<int, Moesi> holders; // agents' own states, cache and writeback buffer
  uint64_t lost = 0;            // holders whose entry an uncorrectable error took, no longer snooped
  StashTxn stash;
};

class Reference {
 public:
  Reference(AxiMemory& memory, std::vector<Agent*>& agents, unsigned slice);

  void reset();

  // Requests
  long request_sent(int agent, const ReqFlit& flit, uint64_t line, bool refused, bool credited, uint64_t now);
  void request_arrived(long id, uint64_t now);
  void response(int agent, long id, const Answer& answer, uint64_t now);
  void atomic_operand(long id, const AtomicOperand& operand);
  void close_sent(long id);
  void close_arrived(long id, uint64_t now);

  // Snoops and data seen at the home's ports
  void snoop_emitted(const SnpFlit& flit, uint64_t now);
  void snoop_answered(int agent, uint64_t line, unsigned htid, Moesi before);
  void data_arrived(const DatFlit& flit, uint64_t line);

  // Agents' own changes
  void store(int agent, uint64_t line, const LineData& data);
  void holder_changed(int agent, uint64_t line, Moesi state);

  // I/O ports, seen as their read beats and their finished write bursts
  void io_read_beat(uint64_t pa, int bytes, const LineData& data, bool first);
  void io_write_done(const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines);

  // Stashes, as T answers the offer and takes the line, and the registers the decision reads
  void offer_answered(int target, uint64_t line, unsigned htid, bool accept, unsigned txn);
  void offer_arrived(int target, uint64_t line, uint64_t now);
  void stash_data(int target, uint64_t line, const Answer& answer, uint64_t now);
  void stash_ack_sent(int target, uint64_t line);
  void stash_ack_arrived(int target, uint64_t line, uint64_t now);
  void io_write_issued(int port, const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines, bool stash,
                       unsigned target);
  void agent_partition(int agent, int partition) { agent_part_[agent] = partition; }
  void io_partition(int port, int partition) { io_part_[port] = partition; }
  void stash_cross(uint32_t mask) { stash_cross_ = mask & ((1u << PARTITIONS) - 1); }
  int partition_of(int agent) const { return agent_part_[agent]; }
  long stash_count(StashCount kind, int partition) const { return stash_counts_[int(kind)][partition]; }
  long stash_total(StashCount kind) const;
  long stash_reason(const std::string& reason) const;  // drops for one reason
  bool stash_active(uint64_t line) const;
  // Stashes with an offer still to come, an offer not yet answered, or a CompData not yet acknowledged
  long open_stashes() const;

  // Memory
  void memory_read(uint64_t pa);
  void memory_read_data(uint64_t pa, bool error);
  void memory_write_response(uint64_t pa, bool error);

  // A filter entry lost to an uncorrectable ECC error. Its holders keep their copies, which the home no longer
  // snoops, so they are left out of the invariants until they drop them
  void entry_lost(uint64_t line);
  uint64_t lost_holders(uint64_t address) const;
  // Valid filter entries per set
  std::vector<int> filter_load() const;
  bool known(uint64_t line) const { return lines_.count(line) > 0; }

  // The three invariants over every line, and the age of every open request
  void sweep(uint64_t now);
  void final_checks();
  // Credited requests that reached the home and have no completion yet, by credit type
  long waiting(int agent, bool shared_credit) const;
  long outstanding() const { return outstanding_; }
  long completions() const { return completions_; }
  long write_error_responses() const { return write_error_responses_; }
  const RefRequest* request(long id) const;
  bool check_snoops = true;
  uint64_t age_limit = 20000;  // cycles a credited request may wait for its completion
  // Mean cycles from a close reaching the home to the next snoop for the line
  double handoff_mean() const { return handoffs_ ? double(handoff_cycles_) / double(handoffs_) : 0.0; }

  LineData coherent(uint64_t line) const;
  LineData golden(uint64_t line) const;

 private:
  Plan decide(const RefLine& state, const RefRequest& request) const;
  void check_snoop_plan(RefLine& state, const RefRequest& request, const Plan& plan, const Answer& answer);
  void check_data(RefLine& state, RefRequest& request, const Plan& plan, const Answer& answer);
  void check_filter_removal(uint64_t line, const FilterEntry& before, const FilterEntry& after);
  bool live(int agent, uint64_t line) const;
  void check_holders(uint64_t address, const RefLine& entry);
  RefLine& line(uint64_t line) { return lines_[line]; }

  // Stashes
  enum class Room { FREE, FULL, UNKNOWN };
  Room room(uint64_t line) const;
  void decide_stash(RefLine& state, uint64_t line);
  void activate_once(RefLine& state, uint64_t line, RefRequest& request, unsigned htid);
  bool decide_io(RefLine& state, uint64_t line, IoWrite& write, unsigned htid, bool seen);
  void stash_snoop(RefLine& state, uint64_t line, const SnpFlit& flit);
  bool stash_snoop_answered(RefLine& state, uint64_t line, int agent, unsigned htid, Moesi before);
  void stash_done(int agent, RefRequest& request, const Answer& answer, uint64_t now);
  void maybe_finish(RefLine& state, uint64_t line, uint64_t now);
  bool resolve_room(RefLine& state, uint64_t line, uint64_t now);
  void tally(StashCount kind, int partition) { stash_counts_[int(kind)][partition]++; }
  void plain_write(RefLine& state, uint64_t line, uint64_t mask, const LineData& bytes);

  AxiMemory& memory_;
  std::vector<Agent*>& agents_;
  unsigned slice_;
  std::unordered_map<uint64_t, RefLine> lines_;
  std::unordered_map<long, RefRequest> requests_;
  std::map<std::pair<int, uint64_t>, long> live_;  // (agent, line) to open request
  std::unordered_map<uint64_t, LineData> coherent_;
  std::unordered_map<uint64_t, LineData> golden_;
  std::unordered_map<uint64_t, IoWrite> io_writes_;
  std::array<int, AGENTS> agent_part_{};
  std::array<int, IO_PORTS> io_part_{};
  uint32_t stash_cross_ = 0;
  std::array<std::array<long, PARTITIONS>, 3> stash_counts_{};
  std::map<std::string, long> drop_reasons_;
  long next_id_ = 0;
  long outstanding_ = 0;
  long completions_ = 0;
  long write_error_responses_ = 0;
  uint64_t handoff_cycles_ = 0;
  long handoffs_ = 0;
};

}  // namespace rb
