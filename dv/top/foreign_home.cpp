#include "foreign_home.h"

#include <cstdio>

namespace rb {

ForeignHome::ForeignHome(AgentHost& host, std::vector<Agent*>& agents, unsigned slice)
    : host_(host), agents_(agents), slice_(slice) {}

std::string ForeignHome::describe(const Stash& stash) const {
  char text[160];
  snprintf(text, sizeof(text), "%s of slice %u line %010llx to agent %d (htid %u)",
           stash.unique ? "SnpStashUnique" : "SnpStashShared", slice_, (unsigned long long)stash.line, stash.target,
           stash.htid);
  return text;
}

void ForeignHome::offer(int target, uint64_t line, unsigned htid, bool unique, Moesi grant, const LineData& data) {
  Stash stash;
  stash.target = target;
  stash.line = line;
  stash.htid = htid;
  stash.unique = unique;
  stash.grant = grant;
  stash.data = data;
  stashes_.push_back(stash);
  Flight flight;
  flight.ready = host_.now() + uint64_t(latency);
  flight.stash = stashes_.size() - 1;
  flight.kind = Flight::OFFER;
  flight.agent = target;
  flights_.push_back(flight);
}

void ForeignHome::receive_rsp(int agent, const RspFlit& flit, const Meta& meta) {
  (void)meta;
  Flight flight;
  flight.ready = host_.now() + uint64_t(latency);
  flight.kind = Flight::ANSWER;
  flight.agent = agent;
  flight.rsp = flit;
  flights_.push_back(flight);
}

// ANSWERS
// Every RSP flit must belong to an offer of this home: the offer's SnpResp, or T's CompAck of its CompData
void ForeignHome::arrive(int agent, const RspFlit& flit) {
  responses_++;
  if (flit.agent != unsigned(agent))
    checker().error("slice %u: RSP from agent %d names agent %u: %s", slice_, agent, flit.agent, flit.str().c_str());

  if (flit.opcode == RspOp::SNP_RESP) {
    Stash* found = nullptr;
    for (Stash& stash : stashes_)
      if (stash.target == agent && stash.htid == flit.htid && stash.offered && !stash.answered) found = &stash;
    if (!found) {
      checker().error("slice %u: SnpResp from agent %d with htid %u, which answers no offer of this home: %s", slice_,
                      agent, flit.htid, flit.str().c_str());
      return;
    }
    found->answered = true;
    found->accepted = flit.stash_accept;
    found->txn = flit.txn_id;
    if (flit.state != Moesi::I || flit.fwd_failed || flit.err)
      checker().error("slice %u: %s answered with %s", slice_, describe(*found).c_str(), flit.str().c_str());
    if (!flit.stash_accept) return;

    // T may not hand out u twice while a stash of this home holds it
    for (const Stash& other : stashes_)
      if (&other != found && other.target == agent && other.accepted && !other.acked && other.txn == flit.txn_id)
        checker().error("slice %u: agent %d accepts %s with txn_id %u, which its open stash of line %010llx holds",
                        slice_, agent, describe(*found).c_str(), flit.txn_id, (unsigned long long)other.line);
    Flight data;
    data.ready = host_.now() + uint64_t(latency + host_.random().range(1, data_delay_max));
    data.stash = size_t(found - stashes_.data());
    data.kind = Flight::DATA;
    data.agent = agent;
    flights_.push_back(data);
    return;
  }

  if (flit.opcode == RspOp::COMP_ACK) {
    Stash* found = nullptr;
    for (Stash& stash : stashes_)
      if (stash.target == agent && stash.accepted && stash.txn == flit.txn_id && !stash.acked) found = &stash;
    if (!found) {
      checker().error("slice %u: CompAck from agent %d with txn_id %u, which matches no stash of this home: %s",
                      slice_, agent, flit.txn_id, flit.str().c_str());
      return;
    }
    if (!found->data_sent)
      checker().error("slice %u: CompAck of %s before its CompData was sent", slice_, describe(*found).c_str());
    if (flit.htid != found->htid)
      checker().error("slice %u: CompAck of %s carries htid %u", slice_, describe(*found).c_str(), flit.htid);
    found->acked = true;
    return;
  }

  checker().error("slice %u: agent %d sent %s to a home that only offers stashes", slice_, agent, flit.str().c_str());
}

// CYCLE
void ForeignHome::tick() {
  const uint64_t now = host_.now();
  std::deque<Flight> later;
  while (!flights_.empty()) {
    Flight flight = flights_.front();
    flights_.pop_front();
    if (flight.ready > now) {
      later.push_back(flight);
      continue;
    }
    Meta meta;
    meta.foreign = true;
    meta.emitted = now;
    switch (flight.kind) {
      case Flight::OFFER: {
        Stash& stash = stashes_[flight.stash];
        SnpFlit snoop;
        snoop.opcode = stash.unique ? SnpOp::STASH_UNIQUE : SnpOp::STASH_SHARED;
        snoop.tgt = unsigned(stash.target);
        snoop.htid = stash.htid;
        snoop.addr = pa_of(stash.line, slice_) >> OFFSET_W;
        meta.line = key(stash.line);
        stash.offered = true;
        agents_[stash.target]->receive_snoop(snoop, meta);
        break;
      }
      case Flight::DATA: {
        Stash& stash = stashes_[flight.stash];
        DatFlit data;
        data.opcode = DatOp::COMP_DATA;
        data.agent = unsigned(stash.target);
        data.htid = stash.htid;
        data.txn_id = stash.txn;
        data.state = stash.grant;
        data.dirty = stash.grant == Moesi::M;
        data.data = stash.data;
        meta.line = key(stash.line);
        stash.data_sent = true;
        agents_[stash.target]->receive_dat(data, meta);
        break;
      }
      case Flight::ANSWER:
        arrive(flight.agent, flight.rsp);
        break;
    }
  }
  flights_ = std::move(later);
}

bool ForeignHome::quiet() const {
  if (!flights_.empty()) return false;
  for (const Stash& stash : stashes_)
    if (!stash.answered || (stash.accepted && !stash.acked)) return false;
  return true;
}

}  // namespace rb
