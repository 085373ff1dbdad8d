#pragma once

#include <deque>
#include <string>
#include <vector>

#include "agent.h"
#include "flits.h"
#include "mesh.h"

namespace rb {

// A second home that only offers stashes, for lines of its own slice. It picks its HTIDs freely, so a test can
// give it HTIDs that the slice under test has open to the same agent.
class ForeignHome {
 public:
  struct Stash {
    int target = 0;
    uint64_t line = 0;        // line number within this home's slice
    unsigned htid = 0;
    bool unique = false;      // SnpStashUnique rather than SnpStashShared
    Moesi grant = Moesi::S;
    LineData data{};
    bool offered = false;     // the offer has reached T
    bool answered = false;
    bool accepted = false;
    unsigned txn = 0;         // u, returned with T's acceptance
    bool data_sent = false;   // the CompData has reached T
    bool acked = false;
  };

  ForeignHome(AgentHost& host, std::vector<Agent*>& agents, unsigned slice);

  int latency = 4;          // one way, to and from every agent
  int data_delay_max = 40;  // CompData leaves 1 to this many cycles after an acceptance arrives

  unsigned slice() const { return slice_; }
  // The key an agent holds the line under
  uint64_t key(uint64_t line) const { return foreign_line(line, slice_); }

  // Offers line to target under htid. An accepted offer gets CompData with grant and data
  void offer(int target, uint64_t line, unsigned htid, bool unique, Moesi grant, const LineData& data);
  // RSP flits that agents address to this home, as they send them
  void receive_rsp(int agent, const RspFlit& flit, const Meta& meta);
  void tick();

  // An offer unsent, unanswered, or accepted and not yet acknowledged, or a flit still in flight
  bool quiet() const;
  const std::vector<Stash>& stashes() const { return stashes_; }
  long responses() const { return responses_; }  // RSP flits that reached this home

 private:
  struct Flight {
    uint64_t ready = 0;
    size_t stash = 0;
    enum Kind { OFFER, DATA, ANSWER } kind = OFFER;
    int agent = 0;
    RspFlit rsp;
  };

  void arrive(int agent, const RspFlit& flit);
  std::string describe(const Stash& stash) const;

  AgentHost& host_;
  std::vector<Agent*>& agents_;
  unsigned slice_;
  std::vector<Stash> stashes_;
  std::deque<Flight> flights_;
  long responses_ = 0;
};

}  // namespace rb
