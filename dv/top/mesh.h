#pragma once

#include <algorithm>
#include <deque>
#include <functional>
#include <vector>

#include "check.h"
#include "params.h"

namespace rb {

constexpr int HOME = -1;

// Testbench bookkeeping that travels with a flit and never reaches the design
struct Meta {
  int src = HOME;
  uint64_t sent = 0;      // cycle the sender gave it to the mesh
  uint64_t emitted = 0;   // cycle the home sent it (outbound only)
  long request = -1;      // reference request id
  uint64_t line = 0;
  bool shared_credit = false;
  bool credited = true;
  bool ignored = false;   // a CreditReturn that the home must log and ignore
  bool past_link_credit = false;  // offered with no link credit, for the home to drop
  bool offer = false;         // SnpResp answering a stash offer
  bool stash_target = false;  // CompAck of T for an accepted stash
  bool foreign = false;       // to or from the stand-in home of another slice
};

template <class F>
struct Packet {
  F flit;
  Meta meta;
  int dst = HOME;
  uint64_t ready = 0;
};

struct ChannelConfig {
  int latency = 4;            // one-way mesh latency L
  double extra_chance = 0;    // chance of an extra delay
  int extra_max = 0;
  double stall_chance = 0;    // no flit offered inbound, or no drain outbound
  double withhold_chance = 0; // outbound: link credit held back
};

// Agents to home: the mesh offers at most one flit per cycle while it holds a link credit
template <class F>
class InboundChannel {
 public:
  ChannelConfig config;
  std::function<void(const Packet<F>&, uint64_t)> on_deliver;
  const char* label = "";

  InboundChannel() : queues_(AGENTS), last_ready_(AGENTS, 0) {}

  bool held = false;  // the mesh offers nothing

  void reset() {
    held = false;
    for (auto& queue : queues_) queue.clear();
    std::fill(last_ready_.begin(), last_ready_.end(), 0);
    credits_ = 0;
    offered_ = -1;
    pending_ = 0;
    overrun_.clear();
    overrun_offered_ = false;
    overruns_ = 0;
    returned_ = 0;
    taken_ = 0;
  }

  void send(int src, const F& flit, Meta meta, uint64_t now, Random& random) {
    uint64_t ready = now + config.latency;
    if (random.chance(config.extra_chance)) ready += random.range(1, config.extra_max);
    ready = std::max(ready, last_ready_[src]);
    last_ready_[src] = ready;
    meta.src = src;
    meta.sent = now;
    queues_[src].push_back(Packet<F>{flit, meta, HOME, ready});
    pending_++;
  }

  // Offered only in a cycle the mesh holds no link credit, ahead of every other flit
  void send_past_credit(int src, const F& flit, Meta meta, uint64_t now) {
    send_past_credit_at(src, flit, meta, now, now + config.latency);
  }

  // The same, offered no earlier than cycle at
  void send_past_credit_at(int src, const F& flit, Meta meta, uint64_t now, uint64_t at) {
    meta.src = src;
    meta.sent = now;
    overrun_.push_back(Packet<F>{flit, meta, HOME, at});
  }

  // Chooses the flit offered this cycle, oldest ready first
  const Packet<F>* drive(uint64_t now, Random& random) {
    offered_ = -1;
    overrun_offered_ = false;
    if (!held && credits_ == 0 && !overrun_.empty() && overrun_.front().ready <= now) {
      overrun_offered_ = true;
      return &overrun_.front();
    }
    if (held || credits_ == 0 || pending_ == 0 || random.chance(config.stall_chance)) return nullptr;
    uint64_t best = UINT64_MAX;
    for (int i = 0; i < AGENTS; i++) {
      int src = (start_ + i) % AGENTS;
      if (!queues_[src].empty() && queues_[src].front().ready <= now && queues_[src].front().ready < best) {
        best = queues_[src].front().ready;
        offered_ = src;
      }
    }
    if (offered_ < 0) return nullptr;
    return &queues_[offered_].front();
  }

  void step(bool credit_return, uint64_t now) {
    if (overrun_offered_) {
      Packet<F> packet = overrun_.front();
      overrun_.pop_front();
      overrun_offered_ = false;
      overruns_++;
      if (on_overrun) on_overrun(packet, now);
    } else if (offered_ >= 0) {
      Packet<F> packet = queues_[offered_].front();
      queues_[offered_].pop_front();
      pending_--;
      credits_--;
      taken_++;
      start_ = (offered_ + 1) % AGENTS;
      offered_ = -1;
      if (on_deliver) on_deliver(packet, now);
    }
    if (credit_return) {
      credits_++;
      returned_++;
      if (strict && credits_ > LINK_CREDITS)
        checker().error("%s: home returned a link credit beyond the %d it owes", label, LINK_CREDITS);
    }
  }

  int credits() const { return credits_; }
  long pending() const { return pending_ + long(overrun_.size()); }
  long overruns() const { return overruns_; }  // flits offered with no link credit
  long returned() const { return returned_; }  // credit pulses since reset
  long taken() const { return taken_; }        // flits sent against a credit since reset

  // A test that counts the pulses itself clears this, so that a credit beyond LINK_CREDITS does not stop the run
  bool strict = true;

  std::function<void(const Packet<F>&, uint64_t)> on_overrun;

 private:
  std::deque<Packet<F>> overrun_;
  bool overrun_offered_ = false;
  long overruns_ = 0;
  long returned_ = 0;
  long taken_ = 0;
  std::vector<std::deque<Packet<F>>> queues_;
  std::vector<uint64_t> last_ready_;
  int credits_ = 0;
  int offered_ = -1;
  int start_ = 0;
  long pending_ = 0;
};

// Home to agents: the mesh stop buffers LINK_CREDITS flits and returns a credit as each one leaves
template <class F>
class OutboundChannel {
 public:
  ChannelConfig config;
  std::function<void(const Packet<F>&, uint64_t)> on_deliver;
  const char* label = "";

  OutboundChannel() : network_(AGENTS), last_ready_(AGENTS, 0) {}

  int extra_credits = 0;  // pulses beyond LINK_CREDITS after reset, which the home must ignore
  bool held = false;      // the stop neither drains nor returns credits

  void reset() {
    held = false;
    stop_.clear();
    for (auto& queue : network_) queue.clear();
    std::fill(last_ready_.begin(), last_ready_.end(), 0);
    to_return_ = LINK_CREDITS + extra_credits;
    credit_driven_ = false;
    in_network_ = 0;
  }

  bool drive(Random& random) {
    credit_driven_ = !held && to_return_ > 0 && !random.chance(config.withhold_chance);
    return credit_driven_;
  }

  void step(bool valid, const F& flit, int dst, Meta meta, uint64_t now, Random& random) {
    if (credit_driven_) to_return_--;
    credit_driven_ = false;
    if (valid) {
      if (int(stop_.size()) >= LINK_CREDITS || (extra_credits == 0 && int(stop_.size()) + to_return_ >= LINK_CREDITS))
        checker().error("%s: home sent a flit without a link credit", label);
      if (dst < 0 || dst >= AGENTS) {
        checker().error("%s: flit for agent %d, which does not exist", label, dst);
      } else {
        meta.emitted = now;
        stop_.push_back(Packet<F>{flit, meta, dst, 0});
      }
    }
    if (!held && !stop_.empty() && !random.chance(config.stall_chance)) {
      Packet<F> packet = stop_.front();
      stop_.pop_front();
      uint64_t ready = now + config.latency;
      if (random.chance(config.extra_chance)) ready += random.range(1, config.extra_max);
      ready = std::max(ready, last_ready_[packet.dst]);
      last_ready_[packet.dst] = ready;
      packet.ready = ready;
      network_[packet.dst].push_back(packet);
      in_network_++;
      to_return_++;
    }
  }

  // One flit per agent per cycle
  void deliver(uint64_t now) {
    for (int dst = 0; dst < AGENTS; dst++) {
      if (!network_[dst].empty() && network_[dst].front().ready <= now) {
        Packet<F> packet = network_[dst].front();
        network_[dst].pop_front();
        in_network_--;
        if (on_deliver) on_deliver(packet, now);
      }
    }
  }

  long pending() const { return long(stop_.size()) + in_network_; }
  // Link credits the home holds, for a channel with no extra credits
  int home_credits() const { return LINK_CREDITS - int(stop_.size()) - to_return_; }

 private:
  std::deque<Packet<F>> stop_;
  std::vector<std::deque<Packet<F>>> network_;
  std::vector<uint64_t> last_ready_;
  int to_return_ = LINK_CREDITS;
  bool credit_driven_ = false;
  long in_network_ = 0;
};

// Agent to agent, for direct transfer, never through the home
template <class F>
class DirectChannel {
 public:
  ChannelConfig config;
  std::function<void(const Packet<F>&, uint64_t)> on_deliver;

  DirectChannel() : network_(AGENTS), last_ready_(AGENTS, 0) {}

  void reset() {
    for (auto& queue : network_) queue.clear();
    std::fill(last_ready_.begin(), last_ready_.end(), 0);
    in_network_ = 0;
  }

  void send(int src, int dst, const F& flit, Meta meta, uint64_t now, Random& random) {
    uint64_t ready = now + config.latency;
    if (random.chance(config.extra_chance)) ready += random.range(1, config.extra_max);
    ready = std::max(ready, last_ready_[dst]);
    last_ready_[dst] = ready;
    meta.src = src;
    meta.sent = now;
    network_[dst].push_back(Packet<F>{flit, meta, dst, ready});
    in_network_++;
  }

  void deliver(uint64_t now) {
    for (int dst = 0; dst < AGENTS; dst++) {
      if (!network_[dst].empty() && network_[dst].front().ready <= now) {
        Packet<F> packet = network_[dst].front();
        network_[dst].pop_front();
        in_network_--;
        if (on_deliver) on_deliver(packet, now);
      }
    }
  }

  long pending() const { return in_network_; }

 private:
  std::vector<std::deque<Packet<F>>> network_;
  std::vector<uint64_t> last_ready_;
  long in_network_ = 0;
};

}  // namespace rb
