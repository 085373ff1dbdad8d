#include "agent.h"

#include <algorithm>

namespace rb {

static bool dirty(Moesi state) { return state == Moesi::M || state == Moesi::O; }
static bool valid(Moesi state) { return state != Moesi::I; }

Agent::Agent(int id, AgentHost& host) : id_(id), host_(host) { reset(); }

void Agent::reset() {
  cache_.clear();
  writeback_.clear();
  by_line_.clear();
  by_txn_.clear();
  queue_.clear();
  queued_lines_.clear();
  backlog.clear();
  free_txn_.clear();
  for (int txn = 0; txn < (1 << TXN_W); txn++) free_txn_.push_back(unsigned(txn));
  held_snoops_.clear();
  held_acks_.clear();
  last_ack_ = RspFlit();
  acks_sent_ = 0;
  stashed_.clear();
  dropped_ = 0;
  reserved_ = shared_ = 0;
  offers_accepted = offers_declined = stashes_installed = bad_stash_targets = 0;
  first_grant = 0;
  reserved_granted = 0;
  shared_granted = shared_returned = shared_done = 0;
  completed = 0;
  issued = 0;
}

Moesi Agent::state(uint64_t line) const {
  auto found = cache_.find(line);
  if (found != cache_.end()) return found->second.state;
  found = writeback_.find(line);
  return found != writeback_.end() ? found->second.state : Moesi::I;
}

LineData Agent::data(uint64_t line) const {
  auto found = cache_.find(line);
  if (found != cache_.end()) return found->second.data;
  found = writeback_.find(line);
  return found != writeback_.end() ? found->second.data : LineData{};
}

bool Agent::stash_open(uint64_t line) const {
  auto found = by_line_.find(line);
  if (found == by_line_.end()) return false;
  auto outstanding = by_txn_.find(found->second);
  return outstanding != by_txn_.end() && outstanding->second.stash_target;
}

// The reference sees one state per line, from the cache or else the writeback buffer. It models the slice under
// test only, so lines of another slice stay out of it
void Agent::notify(uint64_t line) {
  if (!is_foreign(line)) host_.reference().holder_changed(id_, line, state(line));
}

void Agent::set_copy(uint64_t line, Moesi state, const LineData* data) {
  if (state == Moesi::I) {
    cache_.erase(line);
  } else {
    Copy& copy = cache_[line];
    copy.state = state;
    if (data) copy.data = *data;
  }
  notify(line);
}

void Agent::set_writeback(uint64_t line, Moesi state, const LineData* data) {
  if (state == Moesi::I) {
    writeback_.erase(line);
  } else {
    Copy& copy = writeback_[line];
    copy.state = state;
    if (data) copy.data = *data;
  }
  notify(line);
}

void Agent::enqueue(const QueuedRequest& request) {
  queue_.push_back(request);
  if (request.credited && !request.wrong_slice) queued_lines_.insert(request.line);
}

void Agent::drop_clean_lines() {
  std::vector<uint64_t> clean;
  for (auto& [line, copy] : cache_)
    if (!dirty(copy.state) && !by_line_.count(line)) clean.push_back(line);
  for (uint64_t line : clean) set_copy(line, Moesi::I, nullptr);
}

// LOCAL ACTIONS
void Agent::local_actions() {
  Random& random = host_.random();
  release_stashed();
  if (lines.empty()) return;
  if (random.chance(config.store_rate)) {
    uint64_t line = lines[random.range(0, long(lines.size()) - 1)];
    auto found = cache_.find(line);
    if (found != cache_.end() && (found->second.state == Moesi::E || found->second.state == Moesi::M) &&
        !by_line_.count(line)) {
      LineData data;
      for (auto& word : data) word = random.next();
      set_copy(line, Moesi::M, &data);
      host_.reference().store(id_, line, data);
    }
  }
  if (random.chance(config.drop_rate)) {
    uint64_t line = lines[random.range(0, long(lines.size()) - 1)];
    auto found = cache_.find(line);
    if (found != cache_.end() && !dirty(found->second.state) && !by_line_.count(line))
      set_copy(line, Moesi::I, nullptr);
  }
  if (random.chance(config.request_rate) && int(queue_.size()) < config.queue_limit) {
    uint64_t line = lines[random.range(0, long(lines.size()) - 1)];
    if (!busy(line)) enqueue(QueuedRequest{line});
  }
}

// STASHED LINES
// Lines gone to a snoop leave the list, and now and then one still held is written back or evicted
void Agent::release_stashed() {
  auto gone = [this](uint64_t line) {
    return state(line) == Moesi::I && !by_line_.count(line) && !queued_lines_.count(line);
  };
  stashed_.erase(std::remove_if(stashed_.begin(), stashed_.end(), gone), stashed_.end());
  if (stashed_.empty() || int(queue_.size()) >= config.queue_limit) return;
  Random& random = host_.random();
  if (!random.chance(config.stash_release_rate)) return;
  uint64_t line = stashed_[size_t(random.range(0, long(stashed_.size()) - 1))];
  Moesi held = state(line);
  if (busy(line) || !cache_.count(line)) return;
  enqueue(QueuedRequest{line, false, dirty(held) ? ReqOp::WRITE_BACK : ReqOp::EVICT});
}

bool Agent::stash_room() {
  auto gone = [this](uint64_t line) { return state(line) == Moesi::I && !by_line_.count(line); };
  stashed_.erase(std::remove_if(stashed_.begin(), stashed_.end(), gone), stashed_.end());
  return int(stashed_.size()) < config.stash_room;
}

// ISSUE
bool Agent::choose(const QueuedRequest& request, ReqOp& op, unsigned& target) {
  Moesi now = state(request.line);
  Random& random = host_.random();
  if (!request.automatic) {
    op = request.op;
    target = request.stash_target;
    if (is_stash_once(op)) return true;
    if ((op == ReqOp::WRITE_BACK || op == ReqOp::EVICT) && !valid(now)) return false;
    if (op == ReqOp::EVICT && dirty(now)) return false;
    if (op == ReqOp::CLEAN_UNIQUE && !(now == Moesi::S || now == Moesi::O)) op = ReqOp::READ_UNIQUE;
    if ((op == ReqOp::READ_SHARED || op == ReqOp::READ_UNIQUE) && valid(now)) return false;
    return true;
  }
  auto pick = [&](std::initializer_list<std::pair<ReqOp, int>> choices) {
    int total = 0;
    for (auto& choice : choices) total += choice.second;
    if (total == 0) return false;
    long roll = random.range(0, total - 1);
    for (auto& choice : choices) {
      if (roll < choice.second) {
        op = choice.first;
        return true;
      }
      roll -= choice.second;
    }
    return false;
  };
  if (random.range(0, 99) < config.weight_atomic) {
    op = ReqOp::ATOMIC;
    return true;
  }
  if (config.weight_stash > 0 && random.range(0, 99) < config.weight_stash) {
    op = random.chance(config.stash_unique) ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
    const std::vector<unsigned>& targets = config.stash_targets;
    target = targets.empty() ? unsigned(random.range(0, AGENTS - 1))
                             : targets[size_t(random.range(0, long(targets.size()) - 1))];
    if (random.chance(config.stash_bad_target)) target = unsigned(random.range(AGENTS, (1 << STASH_TGT_W) - 1));
    return true;
  }
  switch (now) {
    case Moesi::I:
      return pick({{ReqOp::READ_SHARED, config.weight_read_shared}, {ReqOp::READ_UNIQUE, config.weight_read_unique}});
    case Moesi::S:
      return pick({{ReqOp::CLEAN_UNIQUE, config.weight_clean_unique}, {ReqOp::EVICT, config.weight_evict}});
    case Moesi::E:
      return pick({{ReqOp::WRITE_BACK, config.weight_write_back}, {ReqOp::EVICT, config.weight_evict}});
    case Moesi::M:
      op = ReqOp::WRITE_BACK;
      return true;
    case Moesi::O:
      return pick({{ReqOp::WRITE_BACK, config.weight_write_back}, {ReqOp::CLEAN_UNIQUE, config.weight_clean_unique}});
  }
  return false;
}

bool Agent::issue() {
  while (!queue_.empty()) {
    QueuedRequest request = queue_.front();
    if (request.credited && !request.wrong_slice && by_line_.count(request.line)) return false;
    bool shared_credit;
    if (!request.credited) {
      shared_credit = !request.claims_reserved;
    } else if (reserved_ > 0) {
      shared_credit = false;
    } else if (shared_ > 0) {
      shared_credit = true;
    } else {
      return false;
    }
    ReqOp op;
    unsigned target = 0;
    queue_.pop_front();
    queued_lines_.erase(request.line);
    if (!choose(request, op, target)) continue;
    if (free_txn_.empty()) {
      checker().error("agent %d: out of transaction ids", id_);
      return false;
    }

    ReqFlit flit;
    flit.opcode = op;
    flit.src = unsigned(id_);
    flit.txn_id = free_txn_.front();
    free_txn_.pop_front();
    unsigned slice = host_.slice();
    if (request.wrong_slice) slice = (slice + 1 + unsigned(host_.random().range(0, 14))) % 16;
    flit.addr = pa_of(request.line, slice);
    AtomicOperand atomic;
    if (request.bad_atomic) {
      Random& random = host_.random();
      op = flit.opcode = ReqOp::ATOMIC;
      if (random.chance(0.5)) {
        flit.atomic_op = AtomicOp(7);
        flit.atomic_size = unsigned(random.range(0, 3));
      } else {
        flit.atomic_op = AtomicOp(random.range(0, 6));
        flit.atomic_size = unsigned(random.range(1, 3));
        flit.addr += unsigned(random.range(0, (1 << flit.atomic_size) - 2) | 1);
      }
    } else if (op == ReqOp::ATOMIC) {
      Random& random = host_.random();
      atomic.op = AtomicOp(random.range(0, 6));
      atomic.size = 1 << random.range(0, 3);
      atomic.offset = int(random.range(0, LINE_BYTES / atomic.size - 1)) * atomic.size;
      atomic.operand = random.next();
      atomic.compare = random.next();
      if (config.counter_atomics) {
        atomic.op = AtomicOp::ADD;
        atomic.size = 8;
        atomic.offset = 0;
        atomic.operand = uint64_t(random.range(1, 1000));
        counter_added += atomic.operand;
      }
      flit.atomic_op = atomic.op;
      flit.atomic_size = unsigned(__builtin_ctz(unsigned(atomic.size)));
      flit.addr += unsigned(atomic.offset);
    }
    if (is_stash_once(op)) flit.stash_tgt = target;
    flit.shared_credit = shared_credit;
    flit.demand = hold_shared || !queue_.empty() || !backlog.empty();

    if (request.credited) {
      if (shared_credit) {
        shared_--;
      } else {
        reserved_--;
      }
    }
    Outstanding outstanding;
    outstanding.op = op;
    outstanding.txn = flit.txn_id;
    outstanding.line = request.line;
    outstanding.refused =
        request.wrong_slice || request.bad_atomic || (is_stash_once(op) && target >= unsigned(AGENTS));
    bad_stash_targets += is_stash_once(op) && target >= unsigned(AGENTS);
    outstanding.credited = request.credited;
    outstanding.shared_credit = request.credited && shared_credit;
    outstanding.atomic = atomic;
    outstanding.compare_matches = host_.random().chance(0.5);
    outstanding.request = host_.reference().request_sent(id_, flit, request.line, outstanding.refused,
                                                         request.credited, host_.now());
    by_txn_[flit.txn_id] = outstanding;
    if (request.credited && !request.wrong_slice) by_line_[request.line] = flit.txn_id;
    if (!request.credited) dropped_++;

    // The line leaves the cache as the request goes out
    if (op == ReqOp::EVICT && !request.wrong_slice) set_copy(request.line, Moesi::I, nullptr);
    if (op == ReqOp::WRITE_BACK && !request.wrong_slice) {
      Copy copy = cache_[request.line];
      cache_.erase(request.line);
      set_writeback(request.line, copy.state, &copy.data);
    }

    Meta meta;
    meta.request = outstanding.request;
    meta.line = request.line;
    meta.shared_credit = shared_credit;
    meta.credited = request.credited;
    meta.past_link_credit = request.past_link_credit;
    host_.send_req(id_, flit, meta);
    issued++;
    return true;
  }
  return false;
}

std::string Agent::describe() const {
  char text[200];
  snprintf(text, sizeof(text), "agent %d: %zu queued, %zu outstanding, credits %d reserved %d shared", id_,
           queued(), outstanding(), reserved_, shared_);
  std::string result = text;
  if (!queue_.empty()) {
    snprintf(text, sizeof(text), ", queue head line %010llx%s", (unsigned long long)queue_.front().line,
             by_line_.count(queue_.front().line) ? " (line busy)" : "");
    result += text;
  }
  for (auto& [txn, outstanding] : by_txn_) {
    snprintf(text, sizeof(text), ", %s txn %u line %010llx", name(outstanding.op), txn,
             (unsigned long long)outstanding.line);
    result += text;
  }
  return result;
}

void Agent::tick() {
  while (!hold_acks && !held_acks_.empty()) {
    emit_ack(held_acks_.front().first, held_acks_.front().second);
    held_acks_.pop_front();
  }
  while (!hold_snoops && !held_snoops_.empty()) {
    SnpFlit flit = held_snoops_.front();
    held_snoops_.pop_front();
    process_snoop(flit);
  }
  local_actions();
  while (!backlog.empty() && int(queue_.size()) < config.queue_limit) {
    enqueue(backlog.front());
    backlog.pop_front();
  }
  if (!hold_issue && issue()) return;

  // Unused shared credits go back once nothing is queued
  if (queue_.empty() && backlog.empty() && shared_ > 0 && !hold_shared) {
    ReqFlit flit;
    flit.opcode = ReqOp::CREDIT_RETURN;
    flit.src = unsigned(id_);
    flit.count = unsigned(std::min(shared_, (1 << COUNT_W) - 1));
    shared_ -= int(flit.count);
    shared_returned += flit.count;
    Meta meta;
    meta.shared_credit = true;
    meta.credited = false;
    host_.send_req(id_, flit, meta);
  }
}

// COMPLETION
void Agent::finish(const Outstanding& outstanding) {
  by_txn_.erase(outstanding.txn);
  auto line = by_line_.find(outstanding.line);
  if (line != by_line_.end() && line->second == outstanding.txn) by_line_.erase(line);
  free_txn_.push_back(outstanding.txn);
  completed++;
  if (outstanding.shared_credit) shared_done++;
  host_.progress();
}

void Agent::send_ack(const Outstanding& outstanding, unsigned htid) {
  RspFlit ack;
  ack.opcode = RspOp::COMP_ACK;
  ack.agent = unsigned(id_);
  ack.htid = htid;
  ack.txn_id = outstanding.txn;
  Meta meta;
  meta.request = outstanding.request;
  meta.line = outstanding.line;
  post_ack(ack, meta);
}

void Agent::post_ack(const RspFlit& ack, const Meta& meta) {
  if (hold_acks || !held_acks_.empty()) {
    held_acks_.emplace_back(ack, meta);
    return;
  }
  emit_ack(ack, meta);
}

// The reference learns of a close as it enters the mesh, so a held CompAck still counts as open
void Agent::emit_ack(const RspFlit& ack, const Meta& meta) {
  host_.send_rsp(id_, ack, meta);
  last_ack_ = ack;
  acks_sent_++;
  if (!meta.stash_target)
    host_.reference().close_sent(meta.request);
  else if (!meta.foreign)
    host_.reference().stash_ack_sent(id_, meta.line);
}

void Agent::receive_rsp(const RspFlit& flit, const Meta& meta) {
  if (flit.opcode == RspOp::CREDIT_GRANT) {
    if (flit.count == 0) checker().error("agent %d: credit grant of zero", id_);
    if (flit.shared_credit) {
      shared_ += int(flit.count);
      shared_granted += flit.count;
    } else {
      reserved_ += int(flit.count);
      reserved_granted += flit.count;
      if (first_grant == 0) first_grant = host_.now();
      if (reserved_ > RESERVED_CREDITS)
        checker().error("agent %d: holds %d reserved credits, more than %d", id_, reserved_, RESERVED_CREDITS);
    }
    return;
  }
  if (flit.opcode != RspOp::COMP && flit.opcode != RspOp::DATA_PULL && flit.opcode != RspOp::STASH_DONE) {
    checker().error("agent %d: unexpected %s from the home", id_, flit.str().c_str());
    return;
  }
  auto found = by_txn_.find(flit.txn_id);
  if (found == by_txn_.end()) {
    checker().error("agent %d: %s for txn %u, which is not outstanding", id_, name(flit.opcode), flit.txn_id);
    return;
  }
  Outstanding outstanding = found->second;
  Reference& reference = host_.reference();
  Answer answer;
  answer.kind = flit.opcode == RspOp::COMP         ? Response::COMP
                : flit.opcode == RspOp::STASH_DONE ? Response::STASH_DONE
                                                   : Response::DATA_PULL;
  answer.state = flit.state;
  answer.err = flit.err;
  answer.htid = flit.htid;
  answer.emitted = meta.emitted;
  reference.response(id_, outstanding.request, answer, host_.now());

  // StashDone grants nothing, so the copy stays as the snoops leave it
  if (flit.opcode == RspOp::STASH_DONE) {
    if (!is_stash_once(outstanding.op))
      checker().error("agent %d: StashDone for %s txn %u", id_, name(outstanding.op), outstanding.txn);
    send_ack(outstanding, flit.htid);
    finish(outstanding);
    return;
  }

  if (flit.opcode == RspOp::COMP) {
    if (outstanding.refused || !outstanding.credited) {
      finish(outstanding);
      return;
    }
    if (outstanding.op == ReqOp::CLEAN_UNIQUE) {
      auto copy = cache_.find(outstanding.line);
      if (copy == cache_.end())
        checker().error("agent %d: upgrade of line %010llx granted without data, but its copy is gone", id_,
                        (unsigned long long)outstanding.line);
      else if (flit.state == Moesi::E || flit.state == Moesi::M)
        set_copy(outstanding.line, flit.state, nullptr);
    } else if (outstanding.op == ReqOp::WRITE_BACK) {
      if (writeback_.count(outstanding.line))
        checker().error("agent %d: WriteBack of line %010llx completed without a pull while it holds the data", id_,
                        (unsigned long long)outstanding.line);
    }
    send_ack(outstanding, flit.htid);
    finish(outstanding);
    return;
  }

  // DataPull
  if (outstanding.op == ReqOp::WRITE_BACK) {
    Copy copy;
    auto held = writeback_.find(outstanding.line);
    if (held != writeback_.end()) copy = held->second;
    DatFlit data;
    data.opcode = DatOp::COPY_BACK;
    data.agent = unsigned(id_);
    data.htid = flit.htid;
    data.txn_id = outstanding.txn;
    data.state = copy.state;
    data.dirty = dirty(copy.state);
    data.data = copy.data;
    Meta out;
    out.request = outstanding.request;
    out.line = outstanding.line;
    host_.send_dat(id_, data, out);
    set_writeback(outstanding.line, Moesi::I, nullptr);
    reference.close_sent(outstanding.request);
    finish(outstanding);
  } else if (outstanding.op == ReqOp::ATOMIC) {
    // CAS compares with the line as it stands half the time, so both outcomes occur
    AtomicOperand atomic = outstanding.atomic;
    if (atomic.op == AtomicOp::CAS && outstanding.compare_matches) {
      LineData line = reference.coherent(outstanding.line);
      atomic.compare = 0;
      for (int i = 0; i < atomic.size; i++) {
        int byte = atomic.offset + i;
        atomic.compare |= ((line[byte / 8] >> (8 * (byte % 8))) & 0xff) << (8 * i);
      }
    }
    reference.atomic_operand(outstanding.request, atomic);
    DatFlit data;
    data.opcode = DatOp::ATOMIC_DATA;
    data.agent = unsigned(id_);
    data.htid = flit.htid;
    data.txn_id = outstanding.txn;
    uint64_t mask = atomic.size == 8 ? ~0ULL : (1ULL << (8 * atomic.size)) - 1;
    data.data[0] = atomic.operand & mask;
    data.data[1] = atomic.op == AtomicOp::CAS ? atomic.compare & mask : 0;
    Meta out;
    out.request = outstanding.request;
    out.line = outstanding.line;
    host_.send_dat(id_, data, out);
  } else {
    checker().error("agent %d: DataPull for %s", id_, name(outstanding.op));
  }
}

void Agent::receive_dat(const DatFlit& flit, const Meta& meta) {
  if (flit.opcode != DatOp::COMP_DATA) {
    checker().error("agent %d: unexpected %s", id_, flit.str().c_str());
    return;
  }
  auto found = by_txn_.find(flit.txn_id);
  if (found == by_txn_.end()) {
    checker().error("agent %d: CompData for txn %u, which is not outstanding", id_, flit.txn_id);
    return;
  }
  Outstanding outstanding = found->second;
  if (outstanding.stash_target) {
    const bool foreign = is_foreign(outstanding.line);
    if (meta.foreign != foreign)
      checker().error("agent %d: CompData from the home of %s for txn %u, whose stash %s offered", id_,
                      meta.foreign ? "another slice" : "this slice", flit.txn_id,
                      foreign ? "another slice" : "this slice");
    Answer answer;
    answer.kind = Response::COMP_DATA;
    answer.state = flit.state;
    answer.htid = flit.htid;
    answer.data = &flit;
    answer.source = meta.src;
    answer.emitted = meta.emitted;
    if (!foreign) host_.reference().stash_data(id_, outstanding.line, answer, host_.now());
    bool grant = flit.state == Moesi::S || flit.state == Moesi::E || flit.state == Moesi::M;
    set_copy(outstanding.line, grant && !flit.poison ? flit.state : Moesi::I, &flit.data);
    stashes_installed += grant && !flit.poison;
    RspFlit ack;
    ack.opcode = RspOp::COMP_ACK;
    ack.agent = unsigned(id_);
    ack.htid = flit.htid;
    ack.txn_id = outstanding.txn;
    Meta out;
    out.line = outstanding.line;
    out.stash_target = true;
    out.foreign = foreign;
    post_ack(ack, out);
    by_txn_.erase(outstanding.txn);
    by_line_.erase(outstanding.line);
    free_txn_.push_back(outstanding.txn);
    host_.progress();
    return;
  }
  Answer answer;
  answer.kind = Response::COMP_DATA;
  answer.state = flit.state;
  answer.htid = flit.htid;
  answer.data = &flit;
  answer.source = meta.src;
  answer.emitted = meta.emitted;
  host_.reference().response(id_, outstanding.request, answer, host_.now());
  bool install = outstanding.op == ReqOp::READ_SHARED || outstanding.op == ReqOp::READ_UNIQUE ||
                 outstanding.op == ReqOp::CLEAN_UNIQUE;
  if (install && !flit.poison && (flit.state == Moesi::S || flit.state == Moesi::E || flit.state == Moesi::M))
    set_copy(outstanding.line, flit.state, &flit.data);
  else if (install)
    set_copy(outstanding.line, Moesi::I, nullptr);
  send_ack(outstanding, flit.htid);
  finish(outstanding);
}

// SNOOPS
void Agent::receive_snoop(const SnpFlit& flit, const Meta& meta) {
  (void)meta;
  if (hold_snoops || !held_snoops_.empty()) {
    held_snoops_.push_back(flit);
    return;
  }
  process_snoop(flit);
}

// An offer finds T in I. T accepts only with no request of its own open on the line and a free txn_id, and
// answers at once either way
void Agent::answer_offer(const SnpFlit& flit, uint64_t line) {
  Moesi held = state(line);
  if (held != Moesi::I)
    checker().error("agent %d: %s for line %010llx, which it holds in %s", id_, name(flit.opcode),
                    (unsigned long long)line, name(held));
  bool working = std::find(lines.begin(), lines.end(), line) != lines.end();
  bool allowed = !by_line_.count(line) && !free_txn_.empty() && held == Moesi::I && (working || stash_room());
  bool accept = allowed && offer_policy != OfferPolicy::DECLINE;
  if (accept && offer_policy == OfferPolicy::RANDOM && config.decline_rate > 0)
    accept = !host_.random().chance(config.decline_rate);

  RspFlit rsp;
  rsp.opcode = RspOp::SNP_RESP;
  rsp.agent = unsigned(id_);
  rsp.htid = flit.htid;
  rsp.state = Moesi::I;
  rsp.stash_accept = accept;
  if (accept) {
    Outstanding outstanding;
    outstanding.op = flit.opcode == SnpOp::STASH_SHARED ? ReqOp::STASH_ONCE_SHARED : ReqOp::STASH_ONCE_UNIQUE;
    outstanding.txn = free_txn_.front();
    outstanding.line = line;
    outstanding.stash_target = true;
    free_txn_.pop_front();
    by_txn_[outstanding.txn] = outstanding;
    by_line_[line] = outstanding.txn;
    rsp.txn_id = outstanding.txn;

    // The stand-in home of another slice takes no requests, so its lines are never given back
    if (!working && !is_foreign(line)) stashed_.push_back(line);
    offers_accepted++;
  } else {
    offers_declined++;
  }
  Meta out;
  out.line = line;
  out.offer = true;
  out.foreign = is_foreign(line);
  host_.send_rsp(id_, rsp, out);
  if (!out.foreign) host_.reference().offer_answered(id_, line, flit.htid, accept, rsp.txn_id);
}

void Agent::process_snoop(const SnpFlit& flit) {
  uint64_t line = line_key(flit.addr << OFFSET_W, host_.slice());
  bool in_cache = cache_.count(line) > 0;
  Copy* copy = in_cache ? &cache_[line] : (writeback_.count(line) ? &writeback_[line] : nullptr);
  Moesi held = copy ? copy->state : Moesi::I;
  auto set = [&](Moesi next) {
    if (in_cache) {
      set_copy(line, next, nullptr);
    } else if (copy) {
      set_writeback(line, next, nullptr);
    }
  };
  auto respond = [&](Moesi final_state, bool fwd_failed) {
    RspFlit rsp;
    rsp.opcode = RspOp::SNP_RESP;
    rsp.agent = unsigned(id_);
    rsp.htid = flit.htid;
    rsp.state = final_state;
    rsp.fwd_failed = fwd_failed;
    Meta out;
    out.line = line;
    host_.send_rsp(id_, rsp, out);
  };
  auto respond_data = [&](Moesi final_state, const LineData& data, bool is_dirty) {
    DatFlit dat;
    dat.opcode = DatOp::SNP_RESP_DATA;
    dat.agent = unsigned(id_);
    dat.htid = flit.htid;
    dat.state = final_state;
    dat.dirty = is_dirty;
    dat.data = data;
    Meta out;
    out.line = line;
    host_.send_dat(id_, dat, out);
  };
  auto forward = [&](Moesi grant, const LineData& data, bool is_dirty) {
    DatFlit dat;
    dat.opcode = DatOp::COMP_DATA;
    dat.agent = flit.fwd_agent;
    dat.htid = flit.htid;
    dat.txn_id = flit.fwd_txn_id;
    dat.state = grant;
    dat.dirty = is_dirty;
    dat.data = data;
    Meta out;
    out.line = line;
    if (flit.fwd_agent >= unsigned(AGENTS)) {
      checker().error("agent %d: forward to agent %u, which does not exist", id_, flit.fwd_agent);
      return;
    }
    host_.send_direct(id_, int(flit.fwd_agent), dat, out);
  };

  switch (flit.opcode) {
    case SnpOp::STASH_SHARED:
    case SnpOp::STASH_UNIQUE:
      answer_offer(flit, line);
      return;
    case SnpOp::SHARED_FWD:
      if (!valid(held)) {
        respond(Moesi::I, true);
      } else {
        LineData data = copy->data;
        set(held == Moesi::E ? Moesi::S : held == Moesi::M ? Moesi::O : held);
        forward(Moesi::S, data, false);
      }
      break;
    case SnpOp::UNIQUE_FWD:
      if (!valid(held)) {
        respond(Moesi::I, true);
      } else {
        LineData data = copy->data;
        set(Moesi::I);
        forward(dirty(held) ? Moesi::M : Moesi::E, data, dirty(held));
      }
      break;
    case SnpOp::ONCE:
      if (!valid(held)) {
        respond(Moesi::I, false);
      } else {
        respond_data(held, copy->data, dirty(held));
      }
      break;
    case SnpOp::UNIQUE:
      if (dirty(held)) {
        LineData data = copy->data;
        set(Moesi::I);
        respond_data(Moesi::I, data, true);
      } else {
        set(Moesi::I);
        respond(Moesi::I, false);
      }
      break;
    case SnpOp::UNIQUE_DATA:
      if (!valid(held)) {
        respond(Moesi::I, false);
      } else {
        LineData data = copy->data;
        set(Moesi::I);
        respond_data(Moesi::I, data, dirty(held));
      }
      break;
    default:
      checker().error("agent %d: snoop with opcode %u", id_, unsigned(flit.opcode));
      return;
  }
  host_.reference().snoop_answered(id_, line, flit.htid, held);
}

}  // namespace rb
