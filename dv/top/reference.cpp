#include "reference.h"

#include "agent.h"

namespace rb {

static const char* name(FState state) {
  static const char* names[] = {"I", "S", "O", "U"};
  return names[unsigned(state) & 3];
}

static const char* name(Response kind) {
  switch (kind) {
    case Response::COMP: return "Comp";
    case Response::COMP_DATA: return "CompData";
    case Response::DATA_PULL: return "DataPull";
    case Response::STASH_DONE: return "StashDone";
  }
  return "?";
}

static std::string describe(const FilterEntry& entry) {
  char text[80];
  snprintf(text, sizeof(text), "%s(owner %d, sharers %016llx)", name(entry.state), entry.owner,
           (unsigned long long)entry.sharers);
  return text;
}

static int count(uint64_t set) { return __builtin_popcountll(set); }
static int lowest(uint64_t set) { return __builtin_ctzll(set); }
static uint64_t bit(int agent) { return 1ULL << agent; }

// The sharer a single snoop goes to: the first agent of the set above the requester, wrapping to agent 0
static int first_above(uint64_t set, int agent) {
  for (int step = 1; step <= AGENTS; step++) {
    int candidate = (agent + step) % AGENTS;
    if (set & bit(candidate)) return candidate;
  }
  return -1;
}

// Drops one holder. An owner that leaves O turns the rest into clean sharers
static FilterEntry remove_holder(FilterEntry entry, int agent) {
  if (!(entry.sharers & bit(agent))) return entry;
  entry.sharers &= ~bit(agent);
  if (entry.sharers == 0) {
    entry = FilterEntry();
  } else if (entry.state == FState::O && entry.owner == agent) {
    entry.state = FState::S;
    entry.owner = 0;
  }
  return entry;
}

static FilterEntry unique(int agent) {
  FilterEntry entry;
  entry.state = FState::U;
  entry.owner = agent;
  entry.sharers = bit(agent);
  return entry;
}

Reference::Reference(AxiMemory& memory, std::vector<Agent*>& agents, unsigned slice)
    : memory_(memory), agents_(agents), slice_(slice) {}

// Transactions in flight are lost at reset, and so is dirty data in the agents
void Reference::reset() {
  for (auto& [id, request] : requests_) {
    if (!request.completed) request.completed = request.closed = true;
  }
  lines_.clear();
  live_.clear();
  io_writes_.clear();
  agent_part_.fill(0);
  io_part_.fill(0);
  stash_cross_ = 0;
  for (auto& counts : stash_counts_) counts.fill(0);
  coherent_.clear();
  golden_.clear();
  for (auto& [pa, data] : memory_.contents()) {
    coherent_[line_of(pa)] = data;
    golden_[line_of(pa)] = data;
  }
  outstanding_ = 0;
}

LineData Reference::coherent(uint64_t line) const {
  auto found = coherent_.find(line);
  return found == coherent_.end() ? initial_line(pa_of(line, slice_)) : found->second;
}

LineData Reference::golden(uint64_t line) const {
  auto found = golden_.find(line);
  return found == golden_.end() ? initial_line(pa_of(line, slice_)) : found->second;
}

const RefRequest* Reference::request(long id) const {
  auto found = requests_.find(id);
  return found == requests_.end() ? nullptr : &found->second;
}

bool Reference::live(int agent, uint64_t line) const {
  auto found = live_.find({agent, line});
  return found != live_.end();
}

// REQUESTS
long Reference::request_sent(int agent, const ReqFlit& flit, uint64_t line, bool refused, bool credited,
                             uint64_t now) {
  RefRequest request;
  request.id = next_id_++;
  request.agent = agent;
  request.flit = flit;
  request.line = line;
  request.refused = refused;
  request.credited = credited;
  request.sent = now;
  requests_[request.id] = request;
  if (credited) {
    outstanding_++;
    if (!refused) live_[{agent, line}] = request.id;
  }
  return request.id;
}

void Reference::request_arrived(long id, uint64_t now) {
  auto found = requests_.find(id);
  if (found == requests_.end()) return;
  RefRequest& request = found->second;
  request.arrived = true;
  request.arrival = now;
  if (request.credited && !request.refused && !request.completed) line(request.line).queue.push_back(id);
}

Plan Reference::decide(const RefLine& state, const RefRequest& request) const {
  const FilterEntry& entry = state.filter;
  const int agent = request.agent;
  const bool own_bit = entry.sharers & bit(agent);
  const uint64_t others = entry.sharers & ~bit(agent);
  // A unique grant is M when a snooped holder gave up a dirty copy
  const bool dirty = state.snooped_dirty;
  Plan plan;
  plan.next = entry;

  switch (request.flit.opcode) {
    case ReqOp::READ_SHARED:
      plan.response = Response::COMP_DATA;
      plan.check_grant = true;
      if (entry.state == FState::I || (entry.state == FState::S && others == 0) ||
          (entry.state == FState::U && entry.owner == agent)) {
        plan.grant = Moesi::E;
        plan.memory_source = true;
        plan.next = unique(agent);
      } else if (entry.state == FState::S) {
        plan.grant = Moesi::S;
        plan.snoop = SnpOp::SHARED_FWD;
        plan.targets = others;
        plan.one_of = true;
        plan.memory_source = true;
        plan.next.sharers |= bit(agent);
      } else if (entry.state == FState::O && entry.owner == agent) {
        plan.grant = Moesi::S;
        plan.memory_source = true;
      } else if (entry.state == FState::O) {
        plan.grant = Moesi::S;
        plan.snoop = SnpOp::SHARED_FWD;
        plan.targets = bit(entry.owner);
        plan.one_of = true;
        plan.memory_source = true;
        plan.next.sharers |= bit(agent);
      } else {
        plan.grant = Moesi::S;
        plan.snoop = SnpOp::SHARED_FWD;
        plan.targets = bit(entry.owner);
        plan.one_of = true;
        plan.memory_source = true;
        plan.next.state = FState::O;
        plan.next.sharers = bit(entry.owner) | bit(agent);
      }
      break;

    case ReqOp::CLEAN_UNIQUE:
      if (own_bit) {
        plan.response = Response::COMP;
        plan.check_grant = true;
        plan.grant = entry.state == FState::O ? Moesi::M : Moesi::E;
        if (others) {
          plan.snoop = SnpOp::UNIQUE;
          plan.targets = others;
        }
        plan.next = unique(agent);
        break;
      }
      [[fallthrough]];
    case ReqOp::READ_UNIQUE:
      plan.response = Response::COMP_DATA;
      plan.check_grant = true;
      plan.grant = dirty ? Moesi::M : Moesi::E;
      plan.memory_source = true;
      if (entry.state != FState::I && count(others) == 1) {
        plan.snoop = SnpOp::UNIQUE_FWD;
        plan.targets = others;
        plan.one_of = true;
      } else if (entry.state != FState::I && count(others) > 1) {
        plan.snoop = SnpOp::UNIQUE;
        plan.targets = others;
        plan.one_unique_data = entry.state == FState::S;
      }
      plan.next = unique(agent);
      break;

    case ReqOp::WRITE_BACK:
      if (own_bit) {
        plan.response = Response::DATA_PULL;
        plan.next = remove_holder(entry, agent);
      } else {
        plan.response = Response::COMP;
      }
      break;

    case ReqOp::EVICT:
      plan.response = Response::COMP;
      plan.next = remove_holder(entry, agent);
      break;

    case ReqOp::ATOMIC:
      plan.response = Response::COMP_DATA;
      plan.check_grant = true;
      plan.grant = Moesi::I;
      if (entry.sharers) {
        plan.snoop = SnpOp::UNIQUE;
        plan.targets = entry.sharers;
      }
      plan.memory_source = true;
      plan.next = FilterEntry();
      break;

    default:
      break;
  }
  return plan;
}

void Reference::check_snoop_plan(RefLine& state, const RefRequest& request, const Plan& plan,
                                 const Answer& answer) {
  uint64_t seen = 0;
  int unique_data = 0;
  bool good = true;
  for (const SnoopRecord& record : state.snoops) {
    uint64_t target = bit(record.flit.tgt);
    if (seen & target) good = false;
    seen |= target;
    if (record.flit.opcode == SnpOp::UNIQUE_DATA && plan.one_unique_data) {
      unique_data++;
      if (int(record.flit.tgt) != first_above(plan.targets, request.agent)) good = false;
    } else if (record.flit.opcode != plan.snoop) {
      good = false;
    }
    bool forward = record.flit.opcode == SnpOp::SHARED_FWD || record.flit.opcode == SnpOp::UNIQUE_FWD;
    if (forward && (record.flit.fwd_agent != unsigned(request.agent) || record.flit.fwd_txn_id != request.flit.txn_id))
      good = false;
    if (record.flit.htid != answer.htid) good = false;
  }
  if (plan.one_of) {
    if (seen != bit(first_above(plan.targets, request.agent))) good = false;
  } else if (seen != plan.targets) {
    good = false;
  }
  if (plan.one_unique_data && unique_data != 1) good = false;
  if (!good) {
    std::string list;
    for (const SnoopRecord& record : state.snoops) list += " [" + record.flit.str() + "]";
    checker().error("line %010llx: %s from agent %d (answered with htid %u) expected %s%s to %016llx (filter %s), "
                    "home sent:%s",
                    (unsigned long long)request.line, name(request.flit.opcode), request.agent, answer.htid,
                    name(plan.snoop), plan.one_of ? " (first above the requester)" : "", (unsigned long long)plan.targets,
                    describe(state.filter).c_str(), list.empty() ? " none" : list.c_str());
  }
}

static uint64_t size_mask(int size) { return size == 8 ? ~0ULL : (1ULL << (8 * size)) - 1; }

static uint64_t read_bytes(const LineData& data, int offset, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) {
    int byte = offset + i;
    value |= ((data[byte / 8] >> (8 * (byte % 8))) & 0xff) << (8 * i);
  }
  return value;
}

static void write_bytes(LineData& data, int offset, int size, uint64_t value) {
  for (int i = 0; i < size; i++) {
    int byte = offset + i, shift = 8 * (byte % 8);
    data[byte / 8] = (data[byte / 8] & ~(0xffULL << shift)) | (((value >> (8 * i)) & 0xff) << shift);
  }
}

static int64_t signed_value(uint64_t value, int size) {
  int bits = 8 * size;
  return bits == 64 ? int64_t(value) : int64_t(value << (64 - bits)) >> (64 - bits);
}

static uint64_t execute(const AtomicOperand& atomic, uint64_t old) {
  uint64_t mask = size_mask(atomic.size);
  uint64_t operand = atomic.operand & mask;
  switch (atomic.op) {
    case AtomicOp::ADD: return (old + operand) & mask;
    case AtomicOp::SMIN:
      return signed_value(old, atomic.size) < signed_value(operand, atomic.size) ? old : operand;
    case AtomicOp::SMAX:
      return signed_value(old, atomic.size) > signed_value(operand, atomic.size) ? old : operand;
    case AtomicOp::UMIN: return old < operand ? old : operand;
    case AtomicOp::UMAX: return old > operand ? old : operand;
    case AtomicOp::SWAP: return operand;
    case AtomicOp::CAS: return old == (atomic.compare & mask) ? operand : old;
  }
  return old;
}

void Reference::atomic_operand(long id, const AtomicOperand& operand) {
  auto found = requests_.find(id);
  if (found != requests_.end()) found->second.atomic = operand;
}

void Reference::check_data(RefLine& state, RefRequest& request, const Plan& plan, const Answer& answer) {
  const DatFlit& flit = *answer.data;
  const int agent = request.agent;
  if (answer.source != HOME) {
    bool forward = plan.snoop == SnpOp::SHARED_FWD || plan.snoop == SnpOp::UNIQUE_FWD;
    if (!forward || !(plan.targets & bit(answer.source)))
      checker().error("line %010llx: agent %d got CompData from agent %d, which had no forward to serve",
                      (unsigned long long)request.line, agent, answer.source);
  }
  if (flit.dirty != (flit.state == Moesi::M))
    checker().error("line %010llx: CompData to agent %d with grant %s and dirty=%d", (unsigned long long)request.line,
                    agent, name(flit.state), flit.dirty);
  bool read_error = answer.source == HOME && state.read_error;
  if (answer.source == HOME) state.read_error = false;
  if (flit.poison != read_error) {
    checker().error("line %010llx: CompData to agent %d has poison=%d after %s memory read",
                    (unsigned long long)request.line, agent, flit.poison, read_error ? "a failed" : "no failed");
    return;
  }

  LineData expected = coherent(request.line);
  if (request.flit.opcode == ReqOp::ATOMIC) {
    const AtomicOperand& atomic = request.atomic;
    uint64_t old = read_bytes(expected, atomic.offset, atomic.size);
    LineData result{};
    write_bytes(result, 0, atomic.size, old);
    if (!flit.poison) {
      LineData next = expected;
      write_bytes(next, atomic.offset, atomic.size, execute(atomic, old));
      coherent_[request.line] = next;
      golden_[request.line] = next;
    }
    expected = result;
  }
  if (flit.poison || state.unknown) return;
  if (flit.data != expected)
    checker().error("line %010llx: agent %d got data %s from %s, expected %s", (unsigned long long)request.line,
                    agent, hex(flit.data).c_str(), answer.source == HOME ? "the home" : "an agent",
                    hex(expected).c_str());
}

void Reference::response(int agent, long id, const Answer& answer, uint64_t now) {
  auto found = requests_.find(id);
  if (found == requests_.end()) {
    checker().error("agent %d: %s for a request the reference never saw", agent, name(answer.kind));
    return;
  }
  RefRequest& request = found->second;
  const Response kind = answer.kind;
  if (!request.credited) {
    checker().error("agent %d: %s for a request sent without a credit (it must be dropped)", agent, name(kind));
    return;
  }
  if (request.completed) {
    checker().error("agent %d: %s completes %s txn %u a second time", agent, name(kind), name(request.flit.opcode),
                    request.flit.txn_id);
    return;
  }

  // Misaddressed, or an Atomic with a bad operation or offset
  if (request.refused) {
    if (kind != Response::COMP || !answer.err || answer.state != Moesi::I || answer.htid != 0)
      checker().error("agent %d: refused %s answered with %s err=%d state=%s htid=%u, expected an error Comp",
                      agent, name(request.flit.opcode), name(kind), answer.err, name(answer.state), answer.htid);
    request.completed = request.closed = true;
    request.completion = now;
    request.emitted = answer.emitted;
    outstanding_--;
    completions_++;
    return;
  }
  if (answer.err) checker().error("agent %d: %s for %s with err set", agent, name(kind), name(request.flit.opcode));
  if (answer.source == HOME && answer.htid >= unsigned(TRACKERS))
    checker().error("agent %d: %s carries htid %u, outside the trackers", agent, name(kind), answer.htid);
  if (!request.arrived) {
    checker().error("agent %d: %s for %s before the request reached the home", agent, name(kind),
                    name(request.flit.opcode));
    return;
  }
  if (is_stash_once(request.flit.opcode) || kind == Response::STASH_DONE) {
    stash_done(agent, request, answer, now);
    return;
  }

  // Per-line order
  RefLine& state_of_line = line(request.line);
  if (state_of_line.stash.active && !resolve_room(state_of_line, request.line, now)) {
    const StashTxn& stash = state_of_line.stash;
    checker().error("line %010llx: %s to agent %d for %s while the %s to agent %d (htid %u) holds the line",
                    (unsigned long long)request.line, name(kind), agent, name(request.flit.opcode), name(stash.op),
                    stash.target, stash.htid);
    return;
  }
  if (state_of_line.queue.empty() || state_of_line.queue.front() != id) {
    const RefRequest* head = state_of_line.queue.empty() ? nullptr : &requests_[state_of_line.queue.front()];
    checker().error("line %010llx: %s of agent %d (arrived %llu) completes ahead of %s of agent %d (arrived %llu)",
                    (unsigned long long)request.line, name(request.flit.opcode), agent,
                    (unsigned long long)request.arrival, head ? name(head->flit.opcode) : "nothing",
                    head ? head->agent : -1, head ? (unsigned long long)head->arrival : 0ULL);
    return;
  }
  if (state_of_line.open >= 0) {
    const RefRequest& open = requests_[state_of_line.open];
    checker().error("line %010llx: %s to agent %d sent before the home had the close of %s of agent %d",
                    (unsigned long long)request.line, name(kind), agent, name(open.flit.opcode), open.agent);
  } else if (answer.source == HOME && answer.emitted <= state_of_line.closed_at) {
    checker().error("line %010llx: %s to agent %d sent in cycle %llu, not after the previous close in cycle %llu",
                    (unsigned long long)request.line, name(kind), agent, (unsigned long long)answer.emitted,
                    (unsigned long long)state_of_line.closed_at);
  }

  // Atomic operand pull comes ahead of the result
  if (request.flit.opcode == ReqOp::ATOMIC && kind == Response::DATA_PULL && !request.pulled) {
    request.pulled = true;
    request.pull_htid = answer.htid;
    return;
  }
  if (request.flit.opcode == ReqOp::ATOMIC && kind == Response::COMP_DATA) {
    if (!request.pulled)
      checker().error("line %010llx: Atomic of agent %d completed without a DataPull", (unsigned long long)request.line,
                      agent);
    else if (request.pull_htid != answer.htid)
      checker().error("line %010llx: Atomic of agent %d pulled with htid %u and completed with htid %u",
                      (unsigned long long)request.line, agent, request.pull_htid, answer.htid);
  }

  Plan plan = decide(state_of_line, request);
  if (kind != plan.response) {
    checker().error("line %010llx: %s of agent %d answered with %s, expected %s (filter %s)",
                    (unsigned long long)request.line, name(request.flit.opcode), agent, name(kind),
                    name(plan.response), describe(state_of_line.filter).c_str());
  } else if (answer.state != plan.grant) {
    checker().error("line %010llx: %s of agent %d answered with state %s, expected %s (filter %s)",
                    (unsigned long long)request.line, name(request.flit.opcode), agent, name(answer.state),
                    name(plan.grant), describe(state_of_line.filter).c_str());
  }
  if (check_snoops) check_snoop_plan(state_of_line, request, plan, answer);
  if (kind == Response::COMP_DATA && answer.data) check_data(state_of_line, request, plan, answer);

  // Commit
  FilterEntry before = state_of_line.filter;
  state_of_line.filter = plan.next;
  check_filter_removal(request.line, before, plan.next);
  state_of_line.snoops.clear();
  state_of_line.snooped_dirty = false;
  state_of_line.queue.pop_front();
  state_of_line.open = id;
  request.completed = true;
  request.needs_close = true;
  request.completion = now;
  request.emitted = answer.emitted;
  outstanding_--;
  completions_++;
}

void Reference::close_sent(long id) {
  auto found = requests_.find(id);
  if (found == requests_.end()) return;
  RefRequest& request = found->second;
  request.closed = true;
  auto live = live_.find({request.agent, request.line});
  if (live != live_.end() && live->second == id) live_.erase(live);
  if (!request.refused) check_holders(request.line, line(request.line));
}

void Reference::close_arrived(long id, uint64_t now) {
  auto found = requests_.find(id);
  if (found == requests_.end()) return;
  RefRequest& request = found->second;
  RefLine& state = line(request.line);
  if (state.stash.active && state.stash.request == id) {
    state.stash.requester_acked = true;
    state.stash.acked_at = now;
    maybe_finish(state, request.line, now);
    return;
  }
  if (state.open != id) {
    checker().error("line %010llx: close of %s from agent %d reaches the home with no open transaction",
                    (unsigned long long)request.line, name(request.flit.opcode), request.agent);
    return;
  }
  state.open = -1;
  state.closed_at = now;
}

// SNOOPS
void Reference::snoop_emitted(const SnpFlit& flit, uint64_t now) {
  uint64_t pa = flit.addr << OFFSET_W;
  uint64_t address = line_of(pa);
  if (slice_of(pa) != slice_) checker().error("snoop for another slice's address: %s", flit.str().c_str());
  RefLine& state = line(address);

  if (state.stash.active && (flit.htid >= unsigned(TRACKERS) || flit.htid != state.stash.htid) &&
      !resolve_room(state, address, now)) {
    checker().error("line %010llx: %s to agent %u with htid %u while the %s to agent %d (htid %u) holds the line",
                    (unsigned long long)address, name(flit.opcode), flit.tgt, flit.htid, name(state.stash.op),
                    state.stash.target, state.stash.htid);
    return;
  }

  if (flit.htid >= unsigned(TRACKERS)) {
    if (flit.opcode != SnpOp::UNIQUE) checker().error("back-invalidation with %s", name(flit.opcode));
    if (!(state.invalidating & bit(flit.tgt))) {
      if (state.open >= 0)
        checker().error("line %010llx: back-invalidation while a transaction holds the line",
                        (unsigned long long)address);
      if (!(state.filter.sharers & bit(flit.tgt)))
        checker().error("line %010llx: back-invalidation snoop to agent %u, which the filter does not hold",
                        (unsigned long long)address, flit.tgt);
      state.filter = remove_holder(state.filter, flit.tgt);
      state.invalidating |= bit(flit.tgt);
    }
    return;
  }

  // Stash snoops: the offer, SnpUnique before it, and the forward after acceptance
  if (state.stash.active) {
    stash_snoop(state, address, flit);
    return;
  }
  if (state.open < 0 && !state.queue.empty()) {
    RefRequest& head = requests_[state.queue.front()];
    if (is_stash_once(head.flit.opcode) && head.arrived) {
      activate_once(state, address, head, flit.htid);
      stash_snoop(state, address, flit);
      return;
    }
  }
  auto write = io_writes_.find(address);
  if (state.open < 0 && state.queue.empty() && write != io_writes_.end() && write->second.stash &&
      !write->second.decided && decide_io(state, address, write->second, flit.htid, true)) {
    stash_snoop(state, address, flit);
    return;
  }
  if (is_offer(flit.opcode)) {
    checker().error("line %010llx: %s to agent %u with no stash to offer (filter %s)", (unsigned long long)address,
                    name(flit.opcode), flit.tgt, describe(state.filter).c_str());
    return;
  }

  if (state.open >= 0) {
    const RefRequest& open = requests_[state.open];
    if (open.agent == int(flit.tgt))
      checker().error("line %010llx: %s to agent %u before its close reached the home",
                      (unsigned long long)address, name(flit.opcode), flit.tgt);
  }
  if (!(state.filter.sharers & bit(flit.tgt)))
    checker().error("line %010llx: %s to agent %u, which the filter does not hold (%s)", (unsigned long long)address,
                    name(flit.opcode), flit.tgt, describe(state.filter).c_str());
  if (state.closed_at > state.handoff_mark) {
    handoff_cycles_ += now - state.closed_at;
    handoffs_++;
    state.handoff_mark = state.closed_at;
  }
  state.snoops.push_back(SnoopRecord{flit, now});
}

void Reference::snoop_answered(int agent, uint64_t address, unsigned htid, Moesi before) {
  RefLine& state = line(address);
  if (stash_snoop_answered(state, address, agent, htid, before)) return;
  if (htid >= unsigned(TRACKERS)) {
    state.invalidating &= ~bit(agent);
  } else if (before == Moesi::M || before == Moesi::O) {
    state.snooped_dirty = true;
  }
}

void Reference::data_arrived(const DatFlit& flit, uint64_t address) {
  // A ReadOnce returns the line as the holder answered, whatever it stores later
  if (flit.opcode == DatOp::SNP_RESP_DATA && flit.htid < unsigned(TRACKERS)) {
    RefLine& state = line(address);
    for (const SnoopRecord& record : state.snoops) {
      if (record.flit.opcode == SnpOp::ONCE && record.flit.htid == flit.htid && record.flit.tgt == flit.agent) {
        state.once_answered = true;
        state.once_data = flit.data;
      }
    }
  }
  bool to_memory = (flit.opcode == DatOp::COPY_BACK) ||
                   (flit.opcode == DatOp::SNP_RESP_DATA && flit.htid >= unsigned(TRACKERS));
  if (!to_memory || !flit.dirty) return;
  RefLine& state = line(address);
  if (!state.unknown && flit.data != coherent(address))
    checker().error("line %010llx: agent %u wrote back %016llx.., expected %016llx..", (unsigned long long)address,
                    flit.agent, (unsigned long long)flit.data[0], (unsigned long long)coherent(address)[0]);
  golden_[address] = flit.data;
}

// AGENTS
void Reference::store(int agent, uint64_t address, const LineData& data) {
  (void)agent;
  coherent_[address] = data;
}

void Reference::holder_changed(int agent, uint64_t address, Moesi state) {
  RefLine& entry = line(address);
  if (state == Moesi::I) {
    entry.holders.erase(agent);
    entry.lost &= ~bit(agent);
  } else {
    entry.holders[agent] = state;
  }
  check_holders(address, entry);
}

// One writer or many readers, and every holder has its filter bit or a live transaction
void Reference::check_holders(uint64_t address, const RefLine& entry) {
  int writers = 0, owners = 0, coherent_holders = 0;
  for (auto& [holder, held] : entry.holders) {
    if (entry.lost & bit(holder)) continue;
    coherent_holders++;
    if (held == Moesi::E || held == Moesi::M) writers++;
    if (held == Moesi::O) owners++;
  }
  if ((writers > 1) || (writers == 1 && coherent_holders > 1) || owners > 1) {
    std::string list;
    for (auto& [holder, held] : entry.holders) list += " " + std::to_string(holder) + ":" + name(held);
    checker().error("line %010llx: more than one writer or a writer beside readers:%s", (unsigned long long)address,
                    list.c_str());
  }

  uint64_t removing = entry.stash.active ? entry.stash.removing : 0;
  for (auto& [holder, held] : entry.holders) {
    if (!(entry.filter.sharers & bit(holder)) && !live(holder, address) && !(entry.invalidating & bit(holder)) &&
        !(removing & bit(holder)) && !(entry.lost & bit(holder)))
      checker().error("line %010llx: agent %d holds %s but the home records neither its bit nor a transaction",
                      (unsigned long long)address, holder, name(held));
  }
}

void Reference::sweep(uint64_t now) {
  for (auto& [address, entry] : lines_)
    if (!entry.holders.empty()) check_holders(address, entry);

  int reported = 0;
  for (auto& [id, request] : requests_) {
    if (!request.credited || request.completed || now - request.sent <= age_limit) continue;
    if (reported++ < 3)
      checker().error("%s txn %u of agent %d (line %010llx, sent %llu) has waited %llu cycles for its completion",
                      name(request.flit.opcode), request.flit.txn_id, request.agent,
                      (unsigned long long)request.line, (unsigned long long)request.sent,
                      (unsigned long long)(now - request.sent));
  }
}

long Reference::waiting(int agent, bool shared_credit) const {
  long count = 0;
  for (auto& [id, request] : requests_)
    if (request.agent == agent && request.credited && !request.refused && request.arrived && !request.completed &&
        request.flit.shared_credit == shared_credit)
      count++;
  return count;
}

void Reference::check_filter_removal(uint64_t address, const FilterEntry& before, const FilterEntry& after) {
  RefLine& entry = line(address);
  uint64_t removed = before.sharers & ~after.sharers & ~(entry.stash.active ? entry.stash.removing : 0);
  while (removed) {
    int agent = lowest(removed);
    removed &= removed - 1;
    auto held = entry.holders.find(agent);
    if (held != entry.holders.end() && !live(agent, address))
      checker().error("line %010llx: filter drops agent %d, which still holds %s", (unsigned long long)address,
                      agent, name(held->second));
  }
}

// I/O
// I/O tests keep agents off the lines in flight, so each I/O request is the only one on its line
static std::string snoop_list(const std::vector<SnoopRecord>& snoops) {
  std::string list;
  for (const SnoopRecord& record : snoops) list += " [" + record.flit.str() + "]";
  return list.empty() ? " none" : list;
}

void Reference::io_read_beat(uint64_t pa, int bytes, const LineData& data, bool first) {
  uint64_t address = line_of(pa);
  RefLine& state = line(address);
  if (first) {
    if (!state.queue.empty() || state.open >= 0)
      checker().error("line %010llx: I/O read while an agent's transaction is open (test set-up)",
                      (unsigned long long)address);
    bool snoop = state.filter.state == FState::O || state.filter.state == FState::U;
    bool good = snoop ? state.snoops.size() == 1 && state.snoops[0].flit.opcode == SnpOp::ONCE &&
                            int(state.snoops[0].flit.tgt) == state.filter.owner
                      : state.snoops.empty();
    if (!good)
      checker().error("line %010llx: ReadOnce expected %s (filter %s), home sent:%s", (unsigned long long)address,
                      snoop ? "one SnpOnce to the owner" : "no snoop", describe(state.filter).c_str(),
                      snoop_list(state.snoops).c_str());
    state.io_expected = snoop && state.once_answered ? state.once_data : coherent(address);
    state.once_answered = false;
    state.snoops.clear();
    state.snooped_dirty = false;
  }
  const LineData& expected = state.io_expected;
  int offset = int(pa & (LINE_BYTES - 1));
  for (int byte = offset; byte < offset + bytes; byte++) {
    int word = byte / 8, shift = 8 * (byte % 8);
    if (((data[word] ^ expected[word]) >> shift) & 0xff) {
      checker().error("line %010llx: I/O read byte %d is %02llx, expected %02llx", (unsigned long long)address, byte,
                      (unsigned long long)((data[word] >> shift) & 0xff),
                      (unsigned long long)((expected[word] >> shift) & 0xff));
      return;
    }
  }
}

void Reference::io_write_done(const std::map<uint64_t, std::pair<uint64_t, LineData>>& written) {
  for (auto& [pa, bytes] : written) {
    uint64_t address = line_of(pa);
    RefLine& state = line(address);
    auto write = io_writes_.find(address);
    IoWrite issued;
    if (write != io_writes_.end()) {
      issued = write->second;
      io_writes_.erase(write);
    }
    if (issued.stash && bytes.first != 0) {
      if (issued.finished) continue;
      StashTxn& stash = state.stash;
      if (stash.active && stash.port == issued.port && !stash.offer_sent && state.read_error) {
        // The partial line could not be completed from memory, so no offer went and the plain write was made
        tally(StashCount::DROPPED, stash.partition);
        drop_reasons_["failed memory read"]++;
        state.read_error = false;
        stash.active = false;
        state.filter = FilterEntry();
        state.snoops.clear();
        plain_write(state, address, bytes.first, bytes.second);
        continue;
      }
      if (stash.active && stash.port == issued.port) {
        checker().error("line %010llx: B for a write stash to agent %d before its %s", (unsigned long long)address,
                        stash.target, stash.offer_sent ? "transaction finished" : "offer");
        stash.active = false;
        continue;
      }
      if (!issued.decided) {
        // No snoop and no offer went, so the stash had to be dropped at its decision
        decide_io(state, address, issued, 0, false);
        if (state.stash.active) {
          state.stash.active = false;
          if (state.read_error) {
            tally(StashCount::DROPPED, state.stash.partition);
            drop_reasons_["failed memory read"]++;
            state.read_error = false;
          } else {
            checker().error("line %010llx: write stash to agent %d from filter %s got no offer",
                            (unsigned long long)address, state.stash.target, describe(state.stash.before).c_str());
          }
          state.filter = state.stash.before;
        }
      }
    }
    if (bytes.first == 0) {
      if (!state.snoops.empty())
        checker().error("line %010llx: snoops for an I/O write with no strobed byte:%s", (unsigned long long)address,
                        snoop_list(state.snoops).c_str());
      continue;
    }
    if (!state.queue.empty() || state.open >= 0)
      checker().error("line %010llx: I/O write while an agent's transaction is open (test set-up)",
                      (unsigned long long)address);
    uint64_t seen = 0;
    bool good = true;
    for (const SnoopRecord& record : state.snoops) {
      if (record.flit.opcode != SnpOp::UNIQUE || (seen & bit(record.flit.tgt))) good = false;
      seen |= bit(record.flit.tgt);
    }
    if (!good || seen != state.filter.sharers)
      checker().error("line %010llx: I/O write expected SnpUnique to %016llx, home sent:%s", (unsigned long long)address,
                      (unsigned long long)state.filter.sharers, snoop_list(state.snoops).c_str());
    plain_write(state, address, bytes.first, bytes.second);
  }
}

// The write bytes land over the line as it stands, memory gets the whole line and the entry ends I
void Reference::plain_write(RefLine& state, uint64_t address, uint64_t mask, const LineData& bytes) {
  LineData data = coherent(address);
  for (int byte = 0; byte < LINE_BYTES; byte++) {
    if (!((mask >> byte) & 1)) continue;
    int word = byte / 8, shift = 8 * (byte % 8);
    data[word] = (data[word] & ~(0xffULL << shift)) | (bytes[word] & (0xffULL << shift));
  }
  coherent_[address] = data;
  golden_[address] = data;
  FilterEntry before = state.filter;
  state.filter = FilterEntry();
  check_filter_removal(address, before, state.filter);
  state.snoops.clear();
  state.snooped_dirty = false;
}

// MEMORY
void Reference::memory_read(uint64_t pa) {
  uint64_t address = line_of(pa);
  RefLine& state = line(address);
  if (!state.unknown && memory_.read_line(pa) != golden(address))
    checker().error("line %010llx: memory read returns stale data (a write is missing or late)",
                    (unsigned long long)address);
}

void Reference::memory_read_data(uint64_t pa, bool error) {
  if (error) line(line_of(pa)).read_error = true;
}

void Reference::memory_write_response(uint64_t pa, bool error) {
  if (!error) return;
  line(line_of(pa)).unknown = true;
  write_error_responses_++;
}

void Reference::entry_lost(uint64_t address) {
  RefLine& state = line(address);
  for (auto& [holder, held] : state.holders)
    if (state.filter.sharers & bit(holder)) state.lost |= bit(holder);
  state.filter = FilterEntry();
}

uint64_t Reference::lost_holders(uint64_t address) const {
  auto found = lines_.find(address);
  return found == lines_.end() ? 0 : found->second.lost;
}

std::vector<int> Reference::filter_load() const {
  std::vector<int> load(FILTER_SETS, 0);
  for (auto& [address, state] : lines_)
    if (state.filter.state != FState::I || state.invalidating || state.open >= 0 || !state.queue.empty() ||
        state.stash.active || io_writes_.count(address))
      load[set_of(address)]++;
  return load;
}

void Reference::final_checks() {
  int reported = 0;
  for (auto& [address, state] : lines_) {
    if (state.stash.active && !resolve_room(state, address, 0) && reported++ < 5)
      checker().error("line %010llx: %s to agent %d (htid %u) never finished: offer %s, %s", (unsigned long long)address,
                      name(state.stash.op), state.stash.target, state.stash.htid,
                      state.stash.offer_sent ? (state.stash.offer_arrived ? "answered" : "sent") : "not sent",
                      state.stash.requester_acked ? "R acknowledged" : "R not acknowledged");
  }
  for (auto& [address, write] : io_writes_)
    if (reported++ < 5)
      checker().error("line %010llx: I/O write from port %d never answered", (unsigned long long)address, write.port);
  for (auto& [id, request] : requests_) {
    if (request.credited && !request.completed && reported++ < 5)
      checker().error("%s txn %u of agent %d (line %010llx, sent %llu) never completed", name(request.flit.opcode),
                      request.flit.txn_id, request.agent, (unsigned long long)request.line,
                      (unsigned long long)request.sent);
  }
  for (auto& [address, state] : lines_) {
    if (state.unknown) continue;
    bool dirty = false;
    for (auto& [holder, held] : state.holders) dirty |= held == Moesi::M || held == Moesi::O;
    LineData memory = memory_.read_line(pa_of(address, slice_));
    if (memory != golden(address) && reported++ < 10)
      checker().error("line %010llx: memory %016llx.. differs from the golden memory %016llx.. at the end",
                      (unsigned long long)address, (unsigned long long)memory[0],
                      (unsigned long long)golden(address)[0]);
    if (!dirty && coherent(address) != golden(address) && reported++ < 10)
      checker().error("line %010llx: no agent holds it dirty, yet memory lacks the last written data",
                      (unsigned long long)address);
    if (state.open >= 0 && reported++ < 10)
      checker().error("line %010llx: transaction still open at the end", (unsigned long long)address);
  }
}

// STASHES
long Reference::stash_total(StashCount kind) const {
  long total = 0;
  for (long value : stash_counts_[int(kind)]) total += value;
  return total;
}

long Reference::stash_reason(const std::string& reason) const {
  auto found = drop_reasons_.find(reason);
  return found == drop_reasons_.end() ? 0 : found->second;
}

bool Reference::stash_active(uint64_t address) const {
  auto found = lines_.find(address);
  return found != lines_.end() && found->second.stash.active;
}

// A way is free when it is invalid and no live transaction holds it. Lines of the set that the reference has not
// seen finish may hold a way it cannot see, so those leave the answer open
Reference::Room Reference::room(uint64_t address) const {
  const unsigned set = set_of(address);
  int valid = 0, busy = 0;
  for (auto& [other, state] : lines_) {
    if (other == address || set_of(other) != set) continue;
    // An I/O write may have freed its way before its B
    if (io_writes_.count(other))
      busy++;
    else if (state.filter.state != FState::I)
      valid++;
    else if (!state.queue.empty() || state.open >= 0 || state.invalidating || state.stash.active)
      busy++;
  }
  for (auto& [other, write] : io_writes_)
    if (other != address && set_of(other) == set && !lines_.count(other)) busy++;
  if (valid >= FILTER_WAYS) return Room::FULL;
  return valid + busy < FILTER_WAYS ? Room::FREE : Room::UNKNOWN;
}

// The drop rules and the placed entry, read from the entry and the registers at the decision
void Reference::decide_stash(RefLine& state, uint64_t address) {
  StashTxn& stash = state.stash;
  const FilterEntry entry = state.filter;
  const bool once = is_stash_once(stash.op);
  const int target = stash.target;
  stash.before = entry;
  std::string reason;
  if (once && (entry.sharers & bit(target))) {
    reason = "target holds the line";
  } else if (once && target == stash.requester) {
    reason = "target is the requester";
  } else if (agent_part_[target] != stash.partition && !((stash_cross_ >> stash.partition) & 1)) {
    reason = "target in another partition";
  } else if (entry.state == FState::I) {
    Room free = room(address);
    if (free == Room::FULL) reason = "no free way";
    stash.room_unknown = free == Room::UNKNOWN;
  }
  if (!reason.empty()) {
    stash.dropped = true;
    stash.reason = reason;
    stash.placed = entry;
    tally(StashCount::DROPPED, stash.partition);
    drop_reasons_[reason]++;
    return;
  }

  FilterEntry placed = entry;
  if (stash.op == ReqOp::STASH_ONCE_SHARED) {
    if (entry.state == FState::I) {
      stash.grant = Moesi::E;
      placed = unique(target);
    } else {
      stash.grant = Moesi::S;
      stash.forward = entry.state == FState::S ? first_above(entry.sharers, target) : entry.owner;
      placed.sharers |= bit(target);
      if (entry.state == FState::U) placed.state = FState::O;
    }
  } else {
    stash.grant = stash.op == ReqOp::STASH_ONCE_UNIQUE ? Moesi::E : Moesi::M;
    stash.snoop_targets = entry.sharers;
    placed = unique(target);
  }
  stash.placed = placed;
  stash.removing = stash.snoop_targets;
  state.filter = placed;
  check_filter_removal(address, entry, placed);
}

void Reference::activate_once(RefLine& state, uint64_t address, RefRequest& request, unsigned htid) {
  StashTxn& stash = state.stash;
  stash = StashTxn();
  stash.active = true;
  stash.request = request.id;
  stash.op = request.flit.opcode;
  stash.requester = request.agent;
  stash.target = int(request.flit.stash_tgt);
  stash.partition = agent_part_[request.agent];
  stash.htid = htid;
  state.queue.pop_front();
  state.open = request.id;
  decide_stash(state, address);
}

// A write stash is decided at its first snoop or offer, or at its B when the home sent neither
bool Reference::decide_io(RefLine& state, uint64_t address, IoWrite& write, unsigned htid, bool seen) {
  write.decided = true;
  StashTxn& stash = state.stash;
  stash = StashTxn();
  stash.active = true;
  stash.op = write.mask == ~0ULL ? ReqOp::WRITE_UNIQUE_FULL_STASH : ReqOp::WRITE_UNIQUE_PTL_STASH;
  stash.port = write.port;
  stash.target = int(write.target);
  stash.partition = io_part_[write.port];
  stash.htid = htid;
  decide_stash(state, address);
  if (stash.room_unknown) {
    stash.room_unknown = false;
    if (!seen) {
      stash.dropped = true;
      stash.reason = "no free way";
      tally(StashCount::DROPPED, stash.partition);
      drop_reasons_[stash.reason]++;
      state.filter = stash.before;
    }
  }
  if (stash.dropped) stash.active = false;
  return stash.active;
}

// A miss whose set may have had no free way may still be dropped by the home, so its offer is not awaited
long Reference::open_stashes() const {
  long open = 0;
  for (auto& [address, state] : lines_) {
    const StashTxn& stash = state.stash;
    if (!stash.active || stash.dropped) continue;
    bool offer_due = !stash.offer_sent && !stash.room_unknown;
    bool unanswered = stash.offer_sent && !stash.offer_arrived;
    bool unacked = stash.accepted && !stash.target_acked;
    open += offer_due || unanswered || unacked;
  }
  return open;
}

// A miss whose room was open counts as dropped once R is done and no offer came before another transaction
bool Reference::resolve_room(RefLine& state, uint64_t address, uint64_t now) {
  (void)address;
  (void)now;
  StashTxn& stash = state.stash;
  if (!stash.active || !stash.room_unknown || stash.offer_sent || !stash.requester_acked) return false;
  stash.dropped = true;
  stash.room_unknown = false;
  stash.reason = "no free way";
  tally(StashCount::DROPPED, stash.partition);
  drop_reasons_[stash.reason]++;
  state.filter = stash.before;
  stash.active = false;
  state.open = -1;
  state.closed_at = stash.acked_at;
  return true;
}

void Reference::stash_snoop(RefLine& state, uint64_t address, const SnpFlit& flit) {
  StashTxn& stash = state.stash;
  auto fail = [&](const std::string& what) {
    checker().error("line %010llx: %s to agent %d from filter %s: %s [%s]", (unsigned long long)address,
                    name(stash.op), stash.target, describe(stash.before).c_str(), what.c_str(), flit.str().c_str());
  };
  const uint64_t target_bit = bit(int(flit.tgt));
  if (flit.htid != stash.htid) {
    fail("snoop with htid " + std::to_string(flit.htid) + ", the stash has " + std::to_string(stash.htid));
    return;
  }
  if (stash.dropped) {
    fail("snoop for a stash dropped because its " + stash.reason);
    return;
  }
  if (is_offer(flit.opcode)) {
    SnpOp expected = stash.op == ReqOp::STASH_ONCE_SHARED ? SnpOp::STASH_SHARED : SnpOp::STASH_UNIQUE;
    if (flit.opcode != expected)
      fail(std::string("offer should be ") + name(expected));
    else if (int(flit.tgt) != stash.target)
      fail("offer to an agent other than the target");
    else if (stash.offer_sent)
      fail("second offer");
    else if (stash.snoop_targets & ~stash.answered)
      fail("offer before every holder answered its SnpUnique");
    stash.offer_sent = true;
    stash.room_unknown = false;

    // The written line is whole at the home once the offer goes
    if (stash.requester < 0) {
      auto write = io_writes_.find(address);
      LineData data = coherent(address);
      if (write != io_writes_.end()) {
        for (int byte = 0; byte < LINE_BYTES; byte++) {
          if (!((write->second.mask >> byte) & 1)) continue;
          int word = byte / 8, shift = 8 * (byte % 8);
          data[word] = (data[word] & ~(0xffULL << shift)) | (write->second.data[word] & (0xffULL << shift));
        }
      }
      coherent_[address] = data;
      stash.home_data = data;
    }
    return;
  }
  if (stash.accepted && !stash.target_acked && int(flit.tgt) == stash.target)
    fail("snoop to the target between its acceptance and its CompAck");
  switch (flit.opcode) {
    case SnpOp::UNIQUE:
      if (stash.op == ReqOp::STASH_ONCE_SHARED)
        fail("SnpUnique in a StashOnceShared");
      else if (!(stash.snoop_targets & target_bit))
        fail("SnpUnique to an agent outside the entry");
      else if (stash.snooped & target_bit)
        fail("second SnpUnique to one agent");
      else if (stash.offer_sent)
        fail("SnpUnique after the offer");
      stash.snooped |= target_bit;
      break;
    case SnpOp::SHARED_FWD:
      if (stash.op != ReqOp::STASH_ONCE_SHARED || stash.forward < 0)
        fail("forward with no holder to forward from");
      else if (!stash.accepted)
        fail("forward before the target accepted");
      else if (int(flit.tgt) != stash.forward)
        fail("forward should go to agent " + std::to_string(stash.forward));
      else if (int(flit.fwd_agent) != stash.target || flit.fwd_txn_id != stash.txn)
        fail("forward should name the target and txn_id " + std::to_string(stash.txn));
      else if (stash.forward_sent)
        fail("second forward");
      stash.forward_sent = true;
      break;
    default:
      fail("snoop the stash does not send");
      break;
  }
}

bool Reference::stash_snoop_answered(RefLine& state, uint64_t address, int agent, unsigned htid, Moesi before) {
  StashTxn& stash = state.stash;
  if (!stash.active || htid >= unsigned(TRACKERS) || htid != stash.htid) return false;
  if (stash.op == ReqOp::STASH_ONCE_SHARED) {
    if (agent == stash.forward && stash.forward_sent && before == Moesi::I) stash.forward_failed = true;
    return true;
  }
  if (stash.snooped & bit(agent)) {
    stash.answered |= bit(agent);
    stash.removing &= ~bit(agent);
    if (before == Moesi::M || before == Moesi::O) {
      stash.dirty = true;
      stash.home_data = coherent(address);
    }
  }
  return true;
}

void Reference::stash_done(int agent, RefRequest& request, const Answer& answer, uint64_t now) {
  RefLine& state = line(request.line);
  if (answer.kind != Response::STASH_DONE || !is_stash_once(request.flit.opcode)) {
    checker().error("line %010llx: %s of agent %d answered with %s", (unsigned long long)request.line,
                    name(request.flit.opcode), agent, name(answer.kind));
    return;
  }
  if (answer.state != Moesi::I)
    checker().error("line %010llx: StashDone to agent %d carries state %s", (unsigned long long)request.line, agent,
                    name(answer.state));
  StashTxn& stash = state.stash;
  if (!(stash.active && stash.request == request.id)) {
    if (stash.active && !resolve_room(state, request.line, now)) {
      checker().error("line %010llx: StashDone to agent %d while the %s to agent %d (htid %u) holds the line",
                      (unsigned long long)request.line, agent, name(stash.op), stash.target, stash.htid);
      return;
    }
    if (state.queue.empty() || state.queue.front() != request.id) {
      const RefRequest* head = state.queue.empty() ? nullptr : &requests_[state.queue.front()];
      checker().error("line %010llx: %s of agent %d (arrived %llu) completes ahead of %s of agent %d",
                      (unsigned long long)request.line, name(request.flit.opcode), agent,
                      (unsigned long long)request.arrival, head ? name(head->flit.opcode) : "nothing",
                      head ? head->agent : -1);
      return;
    }
    if (state.open >= 0) {
      const RefRequest& open = requests_[state.open];
      checker().error("line %010llx: StashDone to agent %d sent before the home had the close of %s of agent %d",
                      (unsigned long long)request.line, agent, name(open.flit.opcode), open.agent);
    } else if (answer.emitted <= state.closed_at) {
      checker().error("line %010llx: StashDone to agent %d sent in cycle %llu, not after the previous close in "
                      "cycle %llu", (unsigned long long)request.line, agent, (unsigned long long)answer.emitted,
                      (unsigned long long)state.closed_at);
    }
    activate_once(state, request.line, request, answer.htid);
  } else if (stash.htid != answer.htid) {
    checker().error("line %010llx: StashDone to agent %d carries htid %u, its snoops carried %u",
                    (unsigned long long)request.line, agent, answer.htid, stash.htid);
  }
  request.completed = true;
  request.needs_close = true;
  request.completion = now;
  request.emitted = answer.emitted;
  outstanding_--;
  completions_++;
}

void Reference::offer_answered(int target, uint64_t address, unsigned htid, bool accept, unsigned txn) {
  RefLine& state = line(address);
  StashTxn& stash = state.stash;
  if (!stash.active || stash.htid != htid || stash.target != target || !stash.offer_sent || stash.offer_answered) {
    checker().error("line %010llx: agent %d answers an offer with htid %u that the reference did not expect",
                    (unsigned long long)address, target, htid);
    return;
  }
  stash.offer_answered = true;
  stash.accepted = accept;
  stash.txn = txn;
  tally(accept ? StashCount::PLACED : StashCount::DECLINED, stash.partition);
  if (accept) {
    live_[{target, address}] = -2;
    return;
  }

  // Memory ends as the plain request leaves it, and the replay takes T out of the entry
  if (stash.requester < 0 || (stash.op == ReqOp::STASH_ONCE_UNIQUE && stash.dirty))
    golden_[address] = stash.home_data;
  state.filter = remove_holder(state.filter, target);
}

void Reference::offer_arrived(int target, uint64_t address, uint64_t now) {
  RefLine& state = line(address);
  StashTxn& stash = state.stash;
  if (!stash.active || stash.target != target || !stash.offer_answered) return;
  stash.offer_arrived = true;
  maybe_finish(state, address, now);
}

void Reference::stash_data(int target, uint64_t address, const Answer& answer, uint64_t now) {
  (void)now;
  RefLine& state = line(address);
  StashTxn& stash = state.stash;
  if (!stash.active || stash.target != target || !stash.accepted || stash.data_seen) {
    checker().error("line %010llx: CompData to agent %d for a stash it did not accept or already received",
                    (unsigned long long)address, target);
    return;
  }
  stash.data_seen = true;
  const DatFlit& flit = *answer.data;
  auto fail = [&](const std::string& what) {
    checker().error("line %010llx: %s to agent %d from filter %s: %s [%s]", (unsigned long long)address,
                    name(stash.op), target, describe(stash.before).c_str(), what.c_str(), flit.str().c_str());
  };
  Moesi grant = stash.op == ReqOp::STASH_ONCE_UNIQUE && stash.dirty ? Moesi::M : stash.grant;
  if (answer.htid != stash.htid) fail("CompData with htid " + std::to_string(answer.htid));
  if (flit.state != grant) fail(std::string("CompData should grant ") + name(grant));
  if (flit.dirty != (flit.state == Moesi::M)) fail("dirty does not match the grant");
  if (answer.source != HOME) {
    if (answer.source != stash.forward || stash.forward_failed)
      fail("CompData from agent " + std::to_string(answer.source) + ", which had no forward to serve");
  } else if (stash.forward >= 0 && !stash.forward_failed) {
    fail("CompData from the home while the forward from agent " + std::to_string(stash.forward) + " had not failed");
  }
  bool read_error = answer.source == HOME && state.read_error;
  if (answer.source == HOME) state.read_error = false;
  if (flit.poison != read_error) {
    fail(read_error ? "no poison after a failed memory read" : "poison with no failed memory read");
    return;
  }
  LineData expected = stash.requester < 0 ? stash.home_data : coherent(address);
  if (!flit.poison && !state.unknown && flit.data != expected)
    fail("data " + hex(flit.data) + ", expected " + hex(expected));
}

void Reference::stash_ack_sent(int target, uint64_t address) {
  auto found = live_.find({target, address});
  if (found != live_.end() && found->second == -2) live_.erase(found);
}

void Reference::stash_ack_arrived(int target, uint64_t address, uint64_t now) {
  RefLine& state = line(address);
  StashTxn& stash = state.stash;
  if (!stash.active || stash.target != target || !stash.data_seen) {
    checker().error("line %010llx: CompAck of agent %d for a stash with no CompData", (unsigned long long)address,
                    target);
    return;
  }
  stash.target_acked = true;
  maybe_finish(state, address, now);
}

// Done once every message the stash expects has reached the home. A decline replay follows, which the
// reference has already applied
void Reference::maybe_finish(RefLine& state, uint64_t address, uint64_t now) {
  StashTxn& stash = state.stash;
  if (!stash.active) return;
  if (is_stash_once(stash.op) && !stash.requester_acked) return;
  if (stash.snoop_targets & ~stash.answered) return;
  if (!stash.dropped && !stash.offer_arrived) return;
  if (!stash.dropped && stash.accepted && !stash.target_acked) return;
  stash.active = false;
  state.open = -1;
  state.closed_at = now;
  state.read_error = false;
  if (stash.requester < 0) {
    auto write = io_writes_.find(address);
    if (write != io_writes_.end()) write->second.finished = true;
  }
}

void Reference::io_write_issued(int port, const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines, bool stash,
                                unsigned target) {
  for (auto& [pa, bytes] : lines) {
    if (bytes.first == 0) continue;
    IoWrite write;
    write.port = port;
    write.stash = stash && target < unsigned(AGENTS);
    write.target = target;
    write.mask = bytes.first;
    write.data = bytes.second;
    io_writes_[line_of(pa)] = write;
  }
}

}  // namespace rb
