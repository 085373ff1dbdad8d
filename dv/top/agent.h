#pragma once

#include <deque>
#include <unordered_map>
#include <unordered_set>
#include <utility>
#include <vector>

#include "flits.h"
#include "mesh.h"
#include "reference.h"

namespace rb {

struct AgentConfig {
  double request_rate = 0;  // chance per cycle of queueing a request to a line of its own set
  double store_rate = 0;    // chance per cycle of a store to a held E or M line
  double drop_rate = 0;     // chance per cycle of a silent drop of an S or E line
  int queue_limit = 8;
  int weight_read_shared = 4;
  int weight_read_unique = 2;
  int weight_clean_unique = 2;
  int weight_write_back = 3;
  int weight_evict = 1;
  int weight_atomic = 0;    // from any state
  bool counter_atomics = false;  // every Atomic adds a small operand to the line's first 8 bytes
  int weight_stash = 0;     // percent of requests that are a StashOnce, from any state
  double stash_unique = 0.5;       // share of StashOnceUnique among them
  std::vector<unsigned> stash_targets;  // targets to pick from, every agent when empty
  double stash_bad_target = 0;     // chance that a StashOnce names no agent of the build
  double decline_rate = 0;  // chance of declining an offer that may be accepted
  int stash_room = 8;       // stashed lines held outside the working set
  double stash_release_rate = 0.01;  // chance per cycle of giving one of them back
};

// How an agent answers stash offers. A forced accept still declines where the agent rules say it must
enum class OfferPolicy { RANDOM, ACCEPT, DECLINE };

struct QueuedRequest {
  uint64_t line = 0;
  bool automatic = true;      // op chosen from the line's state at issue
  ReqOp op = ReqOp::READ_SHARED;
  bool wrong_slice = false;   // address of another slice
  bool credited = true;       // false: sent with no credit held
  bool bad_atomic = false;    // Atomic with operation 7 or a misaligned offset
  bool claims_reserved = false;  // uncredited request that names a reserved credit
  bool past_link_credit = false; // offered by the mesh with no REQ link credit
  unsigned stash_target = 0;     // T of a StashOnce, which may name no agent
};

// Services the testbench gives its agents
class AgentHost {
 public:
  virtual ~AgentHost() = default;
  virtual uint64_t now() const = 0;
  virtual Random& random() = 0;
  virtual Reference& reference() = 0;
  virtual unsigned slice() const = 0;
  virtual void send_req(int agent, const ReqFlit& flit, const Meta& meta) = 0;
  virtual void send_rsp(int agent, const RspFlit& flit, const Meta& meta) = 0;
  virtual void send_dat(int agent, const DatFlit& flit, const Meta& meta) = 0;
  virtual void send_direct(int agent, int target, const DatFlit& flit, const Meta& meta) = 0;
  virtual void progress() = 0;
};

class Agent {
 public:
  Agent(int id, AgentHost& host);

  AgentConfig config;
  std::vector<uint64_t> lines;          // working set of random traffic
  std::deque<QueuedRequest> backlog;    // moves into the queue as room allows
  bool hold_shared = false;             // keeps granted shared credits and signals demand
  OfferPolicy offer_policy = OfferPolicy::RANDOM;
  bool hold_snoops = false;             // snoops wait in arrival order until this is cleared
  bool hold_acks = false;               // CompAcks wait in the agent until this is cleared
  bool hold_issue = false;              // queued requests wait in the agent until this is cleared

  void reset();
  void tick();
  void enqueue(const QueuedRequest& request);
  void receive_snoop(const SnpFlit& flit, const Meta& meta);
  void receive_rsp(const RspFlit& flit, const Meta& meta);
  void receive_dat(const DatFlit& flit, const Meta& meta);
  void drop_clean_lines();

  int id() const { return id_; }
  std::string describe() const;
  Moesi state(uint64_t line) const;
  LineData data(uint64_t line) const;   // the held copy, or the written-back one while its WriteBack waits
  bool stash_open(uint64_t line) const; // an accepted stash that has not had its CompData
  size_t held_snoops() const { return held_snoops_.size(); }
  size_t held_acks() const { return held_acks_.size(); }
  long acks_sent() const { return acks_sent_; }
  const RspFlit& last_ack() const { return last_ack_; }  // the last CompAck given to the mesh
  size_t stashed_lines() const { return stashed_.size(); }
  bool busy(uint64_t line) const { return queued_lines_.count(line) || by_line_.count(line); }
  size_t queued() const { return queue_.size() + backlog.size(); }
  size_t outstanding() const { return by_txn_.size() - dropped_; }
  int reserved_credits() const { return reserved_; }
  int shared_credits() const { return shared_; }

  long completed = 0;
  uint64_t counter_added = 0;  // operands of the counter Atomics sent
  long reserved_granted = 0;
  long shared_granted = 0;     // shared credits granted, returned, and freed by completed requests
  long shared_returned = 0;
  long shared_done = 0;
  long issued = 0;
  uint64_t first_grant = 0;
  long offers_accepted = 0;
  long offers_declined = 0;
  long stashes_installed = 0;
  long bad_stash_targets = 0;

 private:
  struct Copy {
    Moesi state = Moesi::I;
    LineData data{};
  };
  struct Outstanding {
    long request = -1;
    ReqOp op = ReqOp::READ_SHARED;
    unsigned txn = 0;
    uint64_t line = 0;
    bool refused = false;     // answered with an error Comp
    bool credited = true;
    bool shared_credit = false;
    AtomicOperand atomic;
    bool compare_matches = false;  // CAS compare taken from the line when pulled
    bool stash_target = false;     // accepted offer, keyed by the txn_id returned with it
  };

  void set_copy(uint64_t line, Moesi state, const LineData* data);
  void set_writeback(uint64_t line, Moesi state, const LineData* data);
  void notify(uint64_t line);
  bool choose(const QueuedRequest& request, ReqOp& op, unsigned& target);
  void process_snoop(const SnpFlit& flit);
  void answer_offer(const SnpFlit& flit, uint64_t line);
  bool stash_room();
  void release_stashed();
  bool issue();
  void finish(const Outstanding& outstanding);
  void send_ack(const Outstanding& outstanding, unsigned htid);
  void post_ack(const RspFlit& ack, const Meta& meta);
  void emit_ack(const RspFlit& ack, const Meta& meta);
  void local_actions();

  int id_;
  AgentHost& host_;
  std::unordered_map<uint64_t, Copy> cache_;
  std::unordered_map<uint64_t, Copy> writeback_;
  std::unordered_map<uint64_t, unsigned> by_line_;
  std::unordered_map<unsigned, Outstanding> by_txn_;
  std::deque<QueuedRequest> queue_;
  std::unordered_set<uint64_t> queued_lines_;
  std::deque<unsigned> free_txn_;  // oldest first, so an id is reused as late as possible
  std::deque<SnpFlit> held_snoops_;
  std::deque<std::pair<RspFlit, Meta>> held_acks_;
  RspFlit last_ack_;
  long acks_sent_ = 0;
  std::vector<uint64_t> stashed_;  // accepted lines outside the working set, held or on their way
  size_t dropped_ = 0;
  int reserved_ = 0;
  int shared_ = 0;
};

}  // namespace rb
