#include "stash_cases.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "directed.h"
#include "foreign_home.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_IRQ_ENABLE = 0x004, REG_ERR_FIRST = 0x008, REG_ERR_INFO = 0x00C, REG_ERR_COUNT = 0x010,
                   REG_AGENT_MAP = 0x080, REG_IO_MAP = 0x0C0, REG_STASH_CROSS = 0x0C4, REG_STASH_PLACED = 0x180,
                   REG_STASH_DECLINED = 0x1A0, REG_STASH_DROPPED = 0x1C0;
constexpr unsigned ERR_MEM_READ = 3, ERR_UNEXPECTED = 7, ERR_IO = 10, ERR_BAD_STASH = 11;
constexpr uint32_t ERR_CLEAR = 1u << 31;
constexpr unsigned STASH_TARGETS = 1u << STASH_TGT_W;

// HARNESS HOOKS
enum class Offer { RULES, ACCEPT, DECLINE };

void queue_stash(Agent* requester, uint64_t line, ReqOp op, unsigned target) {
  QueuedRequest request{line, false, op};
  request.stash_target = target;
  requester->enqueue(request);
}

void answer_offers(Agent* target, Offer answer) {
  target->offer_policy = answer == Offer::ACCEPT    ? OfferPolicy::ACCEPT
                         : answer == Offer::DECLINE ? OfferPolicy::DECLINE
                                                    : OfferPolicy::RANDOM;
}

// Snoops reach the agent and wait there, so the home has sent them and has no answer yet
void hold_snoops(Testbench& bench, Agent* agent, bool held) {
  (void)bench;
  agent->hold_snoops = held;
}

void stash_to(IoBurst& burst, unsigned target, bool stash = true) {
  burst.stash = stash;
  burst.target = target;
}

LineData held_data(Agent* agent, uint64_t line) { return agent->data(line); }

// SNOOPS AS THE HOME SENDS THEM
struct Seen {
  uint64_t cycle = 0;
  SnpOp op = SnpOp::NONE;
  int target = 0;
  uint64_t line = 0;
  unsigned htid = 0;
  unsigned fwd_agent = 0;
  unsigned fwd_txn = 0;
};

constexpr int ANY = -1;

class SnoopLog {
 public:
  explicit SnoopLog(Testbench& bench) : bench_(bench) {
    bench.on_snoop = [this](const SnpFlit& flit) {
      Seen seen;
      seen.cycle = bench_.now();
      seen.op = flit.opcode;
      seen.target = int(flit.tgt);
      seen.line = line_of(flit.addr << OFFSET_W);
      seen.htid = flit.htid;
      seen.fwd_agent = flit.fwd_agent;
      seen.fwd_txn = flit.fwd_txn_id;
      seen_.push_back(seen);
      if (on_each) on_each(seen);
    };
  }
  ~SnoopLog() { bench_.on_snoop = nullptr; }

  size_t mark() const { return seen_.size(); }

  // Snoops of a line since mark, of one opcode or of both offers, to one agent or any
  std::vector<Seen> find(uint64_t line, size_t from, SnpOp op, int target = ANY) const {
    std::vector<Seen> found;
    for (size_t i = from; i < seen_.size(); i++) {
      const Seen& seen = seen_[i];
      bool op_matches = op == SnpOp::NONE ? is_offer(seen.op) : seen.op == op;
      if (seen.line == line && op_matches && (target == ANY || seen.target == target)) found.push_back(seen);
    }
    return found;
  }
  std::vector<Seen> offers(uint64_t line, size_t from, int target = ANY) const {
    return find(line, from, SnpOp::NONE, target);
  }
  std::vector<Seen> any(uint64_t line, size_t from) const {
    std::vector<Seen> found;
    for (size_t i = from; i < seen_.size(); i++)
      if (seen_[i].line == line) found.push_back(seen_[i]);
    return found;
  }
  size_t total(size_t from) const { return seen_.size() - from; }

  // The line's snoops since mark, for error messages
  std::string list(uint64_t line, size_t from) const {
    std::string text;
    for (const Seen& seen : any(line, from)) {
      char item[80];
      snprintf(item, sizeof(item), "%s%s to %d at %llu (htid %u)", text.empty() ? "" : ", ", name(seen.op),
               seen.target, (unsigned long long)seen.cycle, seen.htid);
      text += item;
    }
    return text.empty() ? "no snoop" : text;
  }

  std::function<void(const Seen&)> on_each;

 private:
  Testbench& bench_;
  std::vector<Seen> seen_;
};

// SETUP
// Targets keep every stashed line and have room for a whole 512 KiB L2 of them, so that a case sees only the
// declines it asks for. Opening the ports resets the agents' settings, so this comes after it.
void keep_stashes(Testbench& bench) {
  constexpr int l2_lines = 512 * 1024 / LINE_BYTES;
  for (Agent* agent : bench.agents) {
    agent->config.stash_room = l2_lines;
    agent->config.stash_release_rate = 0;
  }
}

void fixed_memory(Testbench& bench, int latency = 20) {
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = latency;
}

bool start(Testbench& bench) {
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  keep_stashes(bench);
  return true;
}

// A line no test has used yet, in the given filter set
uint64_t fresh_line(Testbench& bench, unsigned set) {
  for (;;) {
    uint64_t tag = bench.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
    uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
    if (!bench.reference().known(line)) return line;
  }
}

// The first of count consecutive unused lines in one 4 KiB granule, for bursts over several lines. The run starts
// anywhere in the granule so that long streams spread over every filter set.
uint64_t fresh_run(Testbench& bench, int count) {
  constexpr int granule_w = SLICE_LSB - OFFSET_W;
  for (;;) {
    uint64_t granule = bench.random().next() & ((1ULL << (LINE_W - granule_w)) - 1);
    uint64_t offset = uint64_t(bench.random().range(0, (1L << granule_w) - count));
    uint64_t first = (granule << granule_w) + offset;
    bool used = false;
    for (int i = 0; i < count; i++) used |= bench.reference().known(first + uint64_t(i));
    if (!used) return first;
  }
}

uint64_t pa(Testbench& bench, uint64_t line) { return pa_of(line, bench.slice()); }

bool ports_idle(Testbench& bench) {
  for (IoMaster* port : bench.io)
    if (port->busy()) return false;
  return true;
}

// Every agent, port, channel and memory access idle and every stash finished
bool settle_all(Testbench& bench, const char* what, uint64_t limit = 5000) {
  return bench.run_until([&] { return bench.quiet(); }, limit, what);
}

bool directed(Testbench& bench, Agent* agent, uint64_t line, ReqOp op, const char* what) {
  agent->enqueue(QueuedRequest{line, false, op});
  return settle_all(bench, what);
}

// ReadUnique and stores until the copy is M. Returns the stored line
bool make_dirty(Testbench& bench, Agent* agent, uint64_t line, LineData& data) {
  if (!directed(bench, agent, line, ReqOp::READ_UNIQUE, "ReadUnique of a line to dirty")) return false;
  agent->lines = {line};
  agent->config.store_rate = 1.0;
  bool done = bench.run_until([&] { return agent->state(line) == Moesi::M; }, 100, "a store");
  agent->config.store_rate = 0;
  agent->lines.clear();
  data = bench.reference().coherent(line);
  if (done && data == bench.memory.read_line(pa(bench, line)))
    checker().error("the store left line %010llx equal to memory, so lost dirty data would not show",
                    (unsigned long long)line);
  return done && !checker().failed();
}

// BURSTS
// One write beat per line, full width, with random data and the given strobes
IoBurst write_lines(Testbench& bench, unsigned id, uint64_t first, int lines, uint64_t strobe) {
  IoBurst burst;
  burst.write = true;
  burst.id = id;
  burst.addr = pa(bench, first);
  burst.len = unsigned(lines - 1);
  burst.size = 6;
  burst.burst = AXI_INCR;
  for (int beat = 0; beat < lines; beat++) {
    LineData data;
    for (auto& word : data) word = bench.random().next();
    burst.data.push_back(data);
    burst.strobe.push_back(strobe);
  }
  return burst;
}

// About half the bytes, never none and never all
uint64_t partial_strobe(Random& random) {
  uint64_t strobe = random.next();
  if (strobe == 0 || strobe == ~0ULL) strobe = 0x00ff00ff00ff00ffULL;
  return strobe;
}

LineData overlay(LineData base, const LineData& bytes, uint64_t mask) {
  for (int byte = 0; byte < LINE_BYTES; byte++) {
    if (!((mask >> byte) & 1)) continue;
    int word = byte / 8, shift = 8 * (byte % 8);
    base[word] = (base[word] & ~(0xffULL << shift)) | (bytes[word] & (0xffULL << shift));
  }
  return base;
}

// CHECKS
bool expect_data(Agent* agent, uint64_t line, const LineData& expected, const char* when) {
  LineData held = held_data(agent, line);
  if (held != expected)
    checker().error("%s: agent %d holds %s for line %010llx, expected %s", when, agent->id(), hex(held).c_str(),
                    (unsigned long long)line, hex(expected).c_str());
  return !checker().failed();
}

bool expect_holding(Agent* agent, uint64_t line, Moesi state, const LineData& data, const char* when) {
  return expect_state(agent, line, state, when) && expect_data(agent, line, data, when);
}

// The offers a case expects to one target, and none to any other agent
bool expect_offers(const SnoopLog& snoops, uint64_t line, size_t from, Agent* target, size_t expected,
                   const char* when) {
  size_t to_target = snoops.offers(line, from, target->id()).size();
  size_t all = snoops.offers(line, from).size();
  if (to_target != expected || all != expected)
    checker().error("%s: %zu offers of line %010llx to agent %d and %zu in all, expected %zu (%s)", when, to_target,
                    (unsigned long long)line, target->id(), all, expected, snoops.list(line, from).c_str());
  return !checker().failed();
}

bool expect_no_snoop(const SnoopLog& snoops, uint64_t line, size_t from, const char* when) {
  std::vector<Seen> seen = snoops.any(line, from);
  if (!seen.empty())
    checker().error("%s: %zu snoops of line %010llx, the first %s to agent %d, expected none", when, seen.size(),
                    (unsigned long long)line, name(seen[0].op), seen[0].target);
  return !checker().failed();
}

bool expect_completed(Testbench& bench, long from, Agent* requester, uint64_t line, const char* when) {
  const RefRequest* request = find_request(bench, from, requester->id(), line);
  if (!request || !request->completed)
    checker().error("%s: agent %d's request for line %010llx did not complete", when, requester->id(),
                    (unsigned long long)line);
  return !checker().failed();
}

bool expect_count(long seen, long expected, const char* what, const char* when) {
  if (seen != expected) checker().error("%s: %ld %s, expected %ld", when, seen, what, expected);
  return !checker().failed();
}

// Runs while the held snoop path keeps an answer back, and fails if an offer of the line goes out meanwhile
bool no_offer_while_held(Testbench& bench, const SnoopLog& snoops, uint64_t line, size_t from, uint64_t cycles,
                         const char* held) {
  for (uint64_t cycle = 0; cycle < cycles && !checker().failed(); cycle++) {
    bench.cycle();
    std::vector<Seen> offers = snoops.offers(line, from);
    if (!offers.empty()) {
      checker().error("offer of line %010llx to agent %d sent while %s", (unsigned long long)line, offers[0].target,
                      held);
      return false;
    }
  }
  return !checker().failed();
}

bool wait_snoop(Testbench& bench, const SnoopLog& snoops, uint64_t line, size_t from, SnpOp op, Agent* target,
                const char* what) {
  return bench.run_until([&] { return !snoops.find(line, from, op, target->id()).empty(); }, 2000, what);
}

// COUNTERS
struct StashCounts {
  long placed = 0, declined = 0, dropped = 0;
};

StashCounts read_counts(Testbench& bench, int partition) {
  StashCounts counts;
  counts.placed = bench.apb_read(REG_STASH_PLACED + 4 * partition);
  counts.declined = bench.apb_read(REG_STASH_DECLINED + 4 * partition);
  counts.dropped = bench.apb_read(REG_STASH_DROPPED + 4 * partition);
  return counts;
}

bool expect_counts(Testbench& bench, int partition, const StashCounts& before, long placed, long declined,
                   long dropped, const char* when) {
  StashCounts now = read_counts(bench, partition);
  if (now.placed - before.placed != placed || now.declined - before.declined != declined ||
      now.dropped - before.dropped != dropped)
    checker().error("%s: partition %d counted %ld placed, %ld declined and %ld dropped, expected %ld, %ld and %ld",
                    when, partition, now.placed - before.placed, now.declined - before.declined,
                    now.dropped - before.dropped, placed, declined, dropped);
  return !checker().failed();
}

void set_partition(Testbench& bench, int agent, int partition) {
  uint32_t address = REG_AGENT_MAP + 4 * uint32_t(agent / 8);
  int shift = 4 * (agent % 8);
  uint32_t map = bench.apb_read(address);
  map = (map & ~(7u << shift)) | (uint32_t(partition) << shift);
  bench.apb_write(address, map);
}

const char* kind_name(ReqOp op) { return op == ReqOp::STASH_ONCE_SHARED ? "StashOnceShared" : "StashOnceUnique"; }

}  // namespace

// DECLINE WITH THE TARGET'S UPGRADE BEHIND IT
// Two agents share the line and an I/O write stash names one of them, T. T sends CleanUnique as soon as the stash's
// SnpUnique to it goes out, so the upgrade arrives behind the stash and T declines the offer by the agent rules. The
// decline replay must take T out of the entry, so the upgrade is served as a ReadUnique with CompData(E) holding the
// I/O data and never gets a Comp. Full and partial writes, on each of two ports.
bool stash_decline_upgrade(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();

  for (int round = 0; round < 4; round++) {
    bool partial = round & 1;
    IoMaster* port = bench.io[round / 2];
    Agent* sharer = bench.agents[(2 * round) % AGENTS];
    Agent* target = bench.agents[(2 * round + 1) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(40 + round));
    if (!directed(bench, sharer, line, ReqOp::READ_SHARED, "first read") ||
        !directed(bench, target, line, ReqOp::READ_SHARED, "second read"))
      return false;
    if (!expect_state(sharer, line, Moesi::S, "before the stash") ||
        !expect_state(target, line, Moesi::S, "before the stash"))
      return false;

    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    IoBurst burst = write_lines(bench, unsigned(round), line, 1, partial ? partial_strobe(random) : ~0ULL);
    stash_to(burst, unsigned(target->id()));
    LineData expected = overlay(bench.memory.read_line(pa(bench, line)), burst.data[0], burst.strobe[0]);

    size_t mark = snoops.mark();
    long requests = next_request(bench);
    bool sent = false;
    snoops.on_each = [&](const Seen& seen) {
      if (!sent && seen.line == line && seen.op == SnpOp::UNIQUE && seen.target == target->id()) {
        target->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
        sent = true;
      }
    };
    port->submit(burst);
    bool done = settle_all(bench, "a write stash with its target's CleanUnique behind it");
    snoops.on_each = nullptr;
    if (!done) return false;

    const RefRequest* upgrade = find_request(bench, requests, target->id(), line);
    if (!upgrade) {
      checker().error("round %d: the stash never sent SnpUnique to agent %d, so no upgrade followed it", round,
                      target->id());
      return false;
    }
    if (upgrade->flit.opcode != ReqOp::CLEAN_UNIQUE)
      checker().error("round %d: the upgrade went out as %s, so the case was not hit", round,
                      name(upgrade->flit.opcode));
    if (!upgrade->completed) checker().error("round %d: the upgrade never completed", round);
    if (!expect_offers(snoops, line, mark, target, 1, "write stash with an upgrade behind it")) return false;
    if (!expect_holding(target, line, Moesi::E, expected, "after the declined stash and the upgrade") ||
        !expect_state(sharer, line, Moesi::I, "after the write stash"))
      return false;
    if (!memory_holds(bench, line, expected, "after the declined write stash")) return false;
    if (!expect_counts(bench, 0, counts, 0, 1, 0, "after a declined write stash")) return false;
  }
  return bench.drain();
}

// DECLINE FROM A DIRTY OWNER
// Q and T share the line with Q as owner. Q upgrades and a StashOnceShared naming T follows a cycle later. T sends
// CleanUnique when Q's SnpUnique reaches it, so the upgrade waits behind the stash and T declines. The stash was
// decided from U(Q) and Q has stored since, so after the replay the entry must be O(Q){Q}. T's upgrade, whose copy
// is gone, must then be served as a ReadUnique that Q forwards in M with its dirty data. Memory is never written.
bool stash_decline_dirty_owner(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  for (int round = 0; round < 3; round++) {
    Agent* owner = bench.agents[3 + 5 * round];
    Agent* target = bench.agents[4 + 5 * round];
    Agent* requester = bench.agents[20 + round];
    uint64_t line = fresh_line(bench, unsigned(60 + round));
    if (!directed(bench, owner, line, ReqOp::READ_SHARED, "first read") ||
        !directed(bench, target, line, ReqOp::READ_SHARED, "forwarded read"))
      return false;
    if (!expect_state(owner, line, Moesi::S, "before the upgrade") ||
        !expect_state(target, line, Moesi::S, "before the upgrade"))
      return false;

    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes;
    size_t mark = snoops.mark();
    long requests = next_request(bench);
    bool sent = false;
    snoops.on_each = [&](const Seen& seen) {
      if (!sent && seen.line == line && seen.op == SnpOp::UNIQUE && seen.target == target->id()) {
        target->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
        sent = true;
      }
    };

    // The owner stores whenever it holds the line in M and has no request on it
    owner->lines = {line};
    owner->config.store_rate = 1.0;
    owner->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
    if (!bench.run(1)) return false;
    queue_stash(requester, line, ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
    bool done = settle_all(bench, "an upgrade, a StashOnceShared and the target's upgrade");
    snoops.on_each = nullptr;
    owner->config.store_rate = 0;
    owner->lines.clear();
    if (!done) return false;

    const RefRequest* upgrade = find_request(bench, requests, target->id(), line);
    const RefRequest* stash = find_request(bench, requests, requester->id(), line);
    if (!upgrade || upgrade->flit.opcode != ReqOp::CLEAN_UNIQUE) {
      checker().error("round %d: agent %d sent no CleanUnique behind the stash, so the case was not hit", round,
                      target->id());
      return false;
    }
    if (!stash || !stash->completed || stash->arrival >= upgrade->arrival)
      checker().error("round %d: the stash did not arrive ahead of the target's upgrade", round);
    if (!expect_offers(snoops, line, mark, target, 1, "StashOnceShared from U(Q)")) return false;
    if (!snoops.find(line, mark, SnpOp::SHARED_FWD).empty())
      checker().error("round %d: a declined StashOnceShared sent a forward", round);

    LineData stored = bench.reference().coherent(line);
    if (stored == bench.memory.read_line(pa(bench, line)))
      checker().error("round %d: the owner never stored, so its dirty data would not show", round);
    if (!expect_holding(target, line, Moesi::M, stored, "after the target's upgrade") ||
        !expect_state(owner, line, Moesi::I, "after the target's upgrade"))
      return false;
    if (snoops.find(line, mark, SnpOp::UNIQUE_FWD, owner->id()).size() != 1)
      checker().error("round %d: the target's upgrade was not forwarded by the owner", round);
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", "after a declined StashOnceShared"))
      return false;
    if (!expect_counts(bench, 0, counts, 0, 1, 0, "after a declined StashOnceShared")) return false;
  }
  return bench.drain();
}

// SEVERAL OFFERS OPEN AT ONE TARGET
// The testbench drives one slice, so offers from a second slice cannot be made. Four stashes from different
// requesters name one T while T's snoops are held, so T has four offers open under four HTIDs and accepts them back
// to back. Each accepted stash must be completed under the txn_id that T returned with it. The agent model matches
// CompData by txn_id only, so a CompData that carries an HTID or another stash's txn_id is caught there.
bool stash_open_offers(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  constexpr int stashes = 4;

  Agent* target = bench.agents[9];
  answer_offers(target, Offer::ACCEPT);
  for (int round = 0; round < 6; round++) {
    StashCounts counts = read_counts(bench, 0);
    long accepted = target->offers_accepted;
    long writes = bench.memory.writes;
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    std::vector<uint64_t> lines;
    std::vector<Agent*> requesters;
    std::vector<LineData> expected;

    // The second requester holds its line in E, so its StashOnceUnique snoops it before the offer. Its read comes
    // first, because the slice is not quiet while an offer waits at T.
    for (int i = 0; i < stashes; i++) {
      requesters.push_back(bench.agents[(11 + stashes * round + i) % AGENTS]);
      lines.push_back(fresh_line(bench, unsigned(80 + stashes * round + i)));
      expected.push_back(bench.memory.read_line(pa(bench, lines[i])));
    }
    if (!directed(bench, requesters[1], lines[1], ReqOp::READ_SHARED, "a read by the requester")) return false;
    hold_snoops(bench, target, true);
    for (int i = 0; i < stashes; i++) {
      ReqOp kind = i % 2 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
      queue_stash(requesters[i], lines[i], kind, unsigned(target->id()));
    }
    if (!bench.run_until([&] { return target->held_snoops() == size_t(stashes); }, 2000,
                         "every offer waiting at the target"))
      return false;

    std::set<unsigned> htids;
    for (uint64_t line : lines)
      for (const Seen& seen : snoops.offers(line, mark)) htids.insert(seen.htid);
    if (htids.size() != size_t(stashes))
      checker().error("round %d: %zu distinct HTIDs among the open offers, expected %d", round, htids.size(),
                      stashes);
    hold_snoops(bench, target, false);
    if (!settle_all(bench, "several stashes to one target")) return false;

    for (int i = 0; i < stashes; i++) {
      if (!expect_offers(snoops, lines[i], mark, target, 1, "several offers open at one target")) return false;
      if (!expect_holding(target, lines[i], Moesi::E, expected[i], "after several stashes to one target") ||
          !expect_completed(bench, requests, requesters[i], lines[i], "after several stashes to one target"))
        return false;
    }
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", "after several stashes to one target"))
      return false;
    if (!expect_count(target->offers_accepted - accepted, stashes, "offers accepted", "several offers open"))
      return false;
    if (!expect_counts(bench, 0, counts, stashes, 0, 0, "after several stashes to one target")) return false;
  }
  return bench.drain();
}

// OFFERS FROM TWO SLICES TO ONE AGENT
// A stand-in home of another slice offers T lines of its own under the HTIDs of the offers that the slice has open
// to T at the same time. Its lines have the same line numbers as the slice's, in the other slice. The slice sends
// a StashOnceShared, a StashOnceUnique and an I/O write stash to T, and T accepts all six offers, so every CompData
// must reach T under the txn_id it returned. In even rounds T's snoops are held and the foreign offers queue behind
// the slice's. In odd rounds each foreign offer leaves as the slice's offer does and reaches T first.
bool stash_two_slices(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  ForeignHome foreign(bench, bench.agents, (bench.slice() + 1) % (1u << SLICE_W));
  bench.foreign_home = &foreign;
  struct Detach {
    Testbench& bench;
    ~Detach() { bench.foreign_home = nullptr; }
  } detach{bench};
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | 0xffe);
  constexpr int stashes = 3;

  Agent* target = bench.agents[6];
  Agent* shared_requester = bench.agents[1];
  Agent* unique_requester = bench.agents[2];
  IoMaster* port = bench.io[1];
  answer_offers(target, Offer::ACCEPT);
  for (int round = 0; round < 6; round++) {
    const bool held = round % 2 == 0;
    foreign.latency = held ? 4 : 1 + round % 3;
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes;
    long requests = next_request(bench);
    long accepted = target->offers_accepted;
    long responses = foreign.responses();
    size_t mark = snoops.mark();
    size_t first_foreign = foreign.stashes().size();

    // Slice stashes and what T must end with
    std::vector<uint64_t> lines;
    for (int i = 0; i < stashes; i++) lines.push_back(fresh_line(bench, unsigned(140 + stashes * round + i)));
    IoBurst burst = write_lines(bench, unsigned(round), lines[2], 1, ~0ULL);
    stash_to(burst, unsigned(target->id()));
    const Moesi grants[stashes] = {Moesi::E, Moesi::E, Moesi::M};
    const LineData expected[stashes] = {bench.memory.read_line(pa(bench, lines[0])),
                                        bench.memory.read_line(pa(bench, lines[1])), burst.data[0]};

    // Foreign offers take the other kind of offer and grants of every kind
    auto offer_foreign = [&](uint64_t line, unsigned htid) {
      size_t index = size_t(std::find(lines.begin(), lines.end(), line) - lines.begin());
      bool unique = index == 0;
      Moesi grant = !unique ? Moesi::S : round % 2 ? Moesi::M : Moesi::E;
      LineData data;
      for (auto& word : data) word = bench.random().next();
      foreign.offer(target->id(), line, htid, unique, grant, data);
    };
    if (!held) {
      snoops.on_each = [&](const Seen& seen) {
        if (is_offer(seen.op) && seen.target == target->id() &&
            std::find(lines.begin(), lines.end(), seen.line) != lines.end())
          offer_foreign(seen.line, seen.htid);
      };
    }

    hold_snoops(bench, target, held);
    queue_stash(shared_requester, lines[0], ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
    queue_stash(unique_requester, lines[1], ReqOp::STASH_ONCE_UNIQUE, unsigned(target->id()));
    port->submit(burst);
    if (held) {
      if (!bench.run_until([&] { return target->held_snoops() == size_t(stashes); }, 2000,
                           "the slice's offers waiting at the target"))
        return false;
      for (uint64_t line : lines)
        for (const Seen& seen : snoops.offers(line, mark, target->id())) offer_foreign(line, seen.htid);
      if (!bench.run_until([&] { return target->held_snoops() == size_t(2 * stashes); }, 100,
                           "the foreign offers waiting behind the slice's"))
        return false;
      hold_snoops(bench, target, false);
    }
    bool done = settle_all(bench, "stashes from two slices to one target");
    snoops.on_each = nullptr;
    if (!done) return false;

    // The slice's stashes
    for (int i = 0; i < stashes; i++) {
      if (!expect_offers(snoops, lines[i], mark, target, 1, "stashes from two slices")) return false;
      if (!expect_holding(target, lines[i], grants[i], expected[i], "after stashes from two slices")) return false;
    }
    if (!expect_completed(bench, requests, shared_requester, lines[0], "after stashes from two slices") ||
        !expect_completed(bench, requests, unique_requester, lines[1], "after stashes from two slices"))
      return false;

    // The foreign stashes, one under the HTID of each of the slice's offers
    const std::vector<ForeignHome::Stash>& placed = foreign.stashes();
    if (!expect_count(long(placed.size() - first_foreign), stashes, "foreign offers", "stashes from two slices"))
      return false;
    for (size_t i = first_foreign; i < placed.size(); i++) {
      const ForeignHome::Stash& stash = placed[i];
      std::vector<Seen> twin = snoops.offers(stash.line, mark, target->id());
      if (twin.size() != 1 || twin[0].htid != stash.htid)
        checker().error("round %d: foreign offer of line %010llx has htid %u, which no offer of the slice to the "
                        "line carried", round, (unsigned long long)stash.line, stash.htid);
      const char* missing = !stash.accepted ? "was declined" : !stash.data_sent ? "got no CompData" : "has no CompAck";
      if (!stash.accepted || !stash.data_sent || !stash.acked)
        checker().error("round %d: foreign stash of line %010llx %s", round, (unsigned long long)stash.line, missing);
      if (checker().failed()) return false;
      if (!expect_holding(target, foreign.key(stash.line), stash.grant, stash.data, "after a foreign stash"))
        return false;
    }

    // T answered each home only for its own offers: a SnpResp and a CompAck for each
    if (!expect_count(foreign.responses() - responses, 2 * stashes, "RSP flits at the foreign home",
                      "stashes from two slices"))
      return false;
    if (!expect_count(target->offers_accepted - accepted, 2 * stashes, "offers accepted", "stashes from two slices"))
      return false;
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", "stashes from two slices")) return false;
    if (!expect_counts(bench, 0, counts, stashes, 0, 0, "stashes from two slices")) return false;
  }

  uint32_t count = bench.apb_read(REG_ERR_COUNT);
  uint32_t first = bench.apb_read(REG_ERR_FIRST);
  if (count != 0 || first != 0)
    checker().error("stashes from two slices: ERR_COUNT reads %08x and ERR_FIRST %08x, expected no error", count,
                    first);
  if (checker().failed()) return false;
  return bench.drain();
}

// FORWARD WHILE T HAS ITS OWN REQUEST OPEN WITH R'S TXN_ID
// R and T have sent the same number of requests, so their next txn_ids are equal. T reads a line from a slow memory
// and R's StashOnceShared to a line that P holds is forwarded to T while that read is open. The forward must carry
// the txn_id that T returned with its accept, never R's, which T's open read uses.
bool stash_forward_txn(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  const Moesi holdings[] = {Moesi::E, Moesi::S, Moesi::M};
  int round = 0;
  for (Moesi holding : holdings) {
    Agent* requester = bench.agents[1 + 4 * round];
    Agent* target = bench.agents[2 + 4 * round];
    Agent* holder = bench.agents[3 + 4 * round];
    Agent* sharer = bench.agents[4 + 4 * round];
    uint64_t line = fresh_line(bench, unsigned(100 + round));
    uint64_t read_line = fresh_line(bench, unsigned(110 + round));
    LineData data = bench.memory.read_line(pa(bench, line));
    if (holding == Moesi::M) {
      if (!make_dirty(bench, holder, line, data)) return false;
    } else {
      if (!directed(bench, holder, line, ReqOp::READ_SHARED, "holder's read")) return false;
      if (holding == Moesi::S && !directed(bench, sharer, line, ReqOp::READ_SHARED, "sharer's read")) return false;
    }
    if (requester->issued != target->issued)
      checker().error("round %d: agents %d and %d have sent %ld and %ld requests, so their txn_ids differ", round,
                      requester->id(), target->id(), requester->issued, target->issued);
    if (checker().failed()) return false;

    // T's own read waits on memory for 1,500 cycles
    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    fixed_memory(bench, 1500);
    long requests = next_request(bench);
    target->enqueue(QueuedRequest{read_line, false, ReqOp::READ_SHARED});
    if (!bench.run(2)) return false;
    size_t mark = snoops.mark();
    queue_stash(requester, line, ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
    if (!bench.run_until([&] { return target->state(line) == Moesi::S; }, 1000, "the stash forward to T")) return false;
    const RefRequest* read = find_request(bench, requests, target->id(), read_line);
    const RefRequest* stash = find_request(bench, requests, requester->id(), line);
    if (!read || !stash) {
      checker().error("round %d: the read or the stash was not sent", round);
      return false;
    }
    if (read->completed) checker().error("round %d: T's read finished before the stash forward", round);
    if (read->flit.txn_id != stash->flit.txn_id)
      checker().error("round %d: T's read has txn_id %u and R's stash %u, so the case was not hit", round,
                      read->flit.txn_id, stash->flit.txn_id);

    std::vector<Seen> forwards = snoops.find(line, mark, SnpOp::SHARED_FWD);
    if (forwards.size() != 1) {
      checker().error("round %d: %zu SnpSharedFwd for the stash, expected one", round, forwards.size());
      return false;
    }
    if (forwards[0].fwd_agent != unsigned(target->id()))
      checker().error("round %d: the forward serves agent %u, expected the target %d", round, forwards[0].fwd_agent,
                      target->id());
    if (forwards[0].fwd_txn == read->flit.txn_id)
      checker().error("round %d: the forward carries txn_id %u, which is R's and T's open read's", round,
                      forwards[0].fwd_txn);
    if (!expect_data(target, line, data, "after the stash forward")) return false;
    if (!settle_all(bench, "T's slow read", 4000)) return false;
    fixed_memory(bench);
    if (!read->completed) checker().error("round %d: T's read never completed", round);
    if (!stash->completed) checker().error("round %d: R's stash never completed", round);
    if (!expect_counts(bench, 0, counts, 1, 0, 0, "after a forwarded stash")) return false;
    if (!expect_state(target, read_line, Moesi::E, "after T's own read")) return false;
    round++;
  }
  return bench.drain();
}

// WRITE STASH TO A TARGET WITH A SLOW SNP PATH
// T holds the line in E, or dropped it silently and left a stale bit. An I/O write stash names T and T's snoops are
// held in the mesh. No offer may go out until T has answered the stash's SnpUnique. T then accepts and holds the
// written line in M, and memory is not written. A read by another agent is forwarded from T.
namespace {

bool write_to_slow_target(Testbench& bench, bool stale) {
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();

  for (int round = 0; round < 4; round++) {
    bool partial = round & 1;
    IoMaster* port = bench.io[2];
    Agent* target = bench.agents[3 + round];
    Agent* reader = bench.agents[10 + round];
    uint64_t line = fresh_line(bench, unsigned(120 + round));
    if (!directed(bench, target, line, ReqOp::READ_SHARED, "target's read")) return false;
    if (!expect_state(target, line, Moesi::E, "before the stash")) return false;
    if (stale) {
      target->drop_clean_lines();
      if (!expect_state(target, line, Moesi::I, "after a silent drop")) return false;
    }

    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes;
    IoBurst burst = write_lines(bench, unsigned(round), line, 1, partial ? partial_strobe(random) : ~0ULL);
    stash_to(burst, unsigned(target->id()));
    LineData expected = overlay(bench.memory.read_line(pa(bench, line)), burst.data[0], burst.strobe[0]);

    size_t mark = snoops.mark();
    hold_snoops(bench, target, true);
    port->submit(burst);
    if (!wait_snoop(bench, snoops, line, mark, SnpOp::UNIQUE, target, "the write stash's SnpUnique to its target"))
      return false;
    if (!no_offer_while_held(bench, snoops, line, mark, 300, "the target's SnpUnique was held")) return false;
    hold_snoops(bench, target, false);
    if (!settle_all(bench, "the write stash after its target's snoops were let through")) return false;

    std::vector<Seen> offers = snoops.offers(line, mark, target->id());
    std::vector<Seen> snoop = snoops.find(line, mark, SnpOp::UNIQUE, target->id());
    if (!expect_offers(snoops, line, mark, target, 1, "write stash to a slow target")) return false;
    if (offers[0].op != SnpOp::STASH_UNIQUE)
      checker().error("round %d: a write stash offered with %s", round, name(offers[0].op));
    if (snoop.size() != 1 || offers[0].cycle <= snoop[0].cycle)
      checker().error("round %d: the offer did not follow exactly one SnpUnique to the target", round);
    if (!expect_holding(target, line, Moesi::M, expected, "after an accepted write stash")) return false;
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", "after an accepted write stash")) return false;
    if (!expect_counts(bench, 0, counts, 1, 0, 0, "after an accepted write stash")) return false;

    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "a read of the stashed line")) return false;
    if (!expect_holding(reader, line, Moesi::S, expected, "after a read of the stashed line") ||
        !expect_state(target, line, Moesi::O, "after a read of the stashed line"))
      return false;
  }
  return bench.drain();
}

}  // namespace

bool stash_write_stale_target(Testbench& bench, const Options& options) {
  (void)options;
  return write_to_slow_target(bench, true);
}

bool stash_write_slow_holder(Testbench& bench, const Options& options) {
  (void)options;
  return write_to_slow_target(bench, false);
}

// STASHONCE FROM AN M HOLDER
// R holds the line in M and stashes it to T, shared or unique, and T accepts or declines. StashDone grants R
// nothing, so R changes state only by the stash's own snoops: a shared stash leaves R in O after its forward, or in M
// after a decline, and a unique one takes R's copy either way. The dirty data goes to T, or to memory when T declines
// a unique stash.
bool stash_from_owner(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  for (int round = 0; round < 8; round++) {
    ReqOp kind = round & 1 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
    bool accept = !(round & 2);
    Agent* requester = bench.agents[2 + round];
    Agent* target = bench.agents[(12 + 3 * round) % AGENTS];
    Agent* reader = bench.agents[(13 + 3 * round) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(140 + round));
    LineData data;
    if (!make_dirty(bench, requester, line, data)) return false;
    LineData memory = bench.memory.read_line(pa(bench, line));

    answer_offers(target, accept ? Offer::ACCEPT : Offer::DECLINE);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes, reads = bench.memory.reads;
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    queue_stash(requester, line, kind, unsigned(target->id()));
    if (!settle_all(bench, "a StashOnce from an M holder")) return false;

    char when[96];
    snprintf(when, sizeof(when), "after a %s from M that T %s", kind_name(kind), accept ? "accepted" : "declined");
    if (!expect_completed(bench, requests, requester, line, when)) return false;
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (kind == ReqOp::STASH_ONCE_SHARED) {
      std::vector<Seen> forwards = snoops.find(line, mark, SnpOp::SHARED_FWD, requester->id());
      if (forwards.size() != (accept ? 1u : 0u) || snoops.find(line, mark, SnpOp::SHARED_FWD).size() != forwards.size())
        checker().error("%s: %zu SnpSharedFwd to R, expected %d", when, forwards.size(), accept ? 1 : 0);
      if (accept) {
        if (!expect_holding(requester, line, Moesi::O, data, when) ||
            !expect_holding(target, line, Moesi::S, data, when))
          return false;
      } else {
        if (!expect_holding(requester, line, Moesi::M, data, when) ||
            !expect_state(target, line, Moesi::I, when))
          return false;
      }
      if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
      if (!memory_holds(bench, line, memory, when)) return false;
    } else {
      if (snoops.find(line, mark, SnpOp::UNIQUE, requester->id()).size() != 1)
        checker().error("%s: R was not snooped with SnpUnique", when);
      if (!expect_state(requester, line, Moesi::I, when)) return false;
      if (!expect_count(bench.memory.reads - reads, 0, "memory reads", when)) return false;
      if (accept) {
        if (!expect_holding(target, line, Moesi::M, data, when)) return false;
        if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
      } else {
        if (!expect_state(target, line, Moesi::I, when)) return false;
        if (!memory_holds(bench, line, data, when)) return false;
      }
    }
    if (!expect_counts(bench, 0, counts, accept ? 1 : 0, accept ? 0 : 1, 0, when)) return false;

    // A later reader sees the dirty data wherever it went
    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "a read after the stash")) return false;
    if (!expect_data(reader, line, data, "a read after the stash")) return false;
  }
  return bench.drain();
}

// CROSS-PARTITION BIT WRITTEN WHILE A STASH WAITS
// R and T are in different partitions. R's StashOnceShared waits behind a ReadShared whose forward is held at the
// line's owner. STASH_CROSS of R's partition is written while the stash waits: cleared, the stash must be dropped,
// and set, it must be placed, because the write lands long before the stash is decided.
bool stash_cross_partition(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  const int requester_partition = 1, target_partition = 2;
  Agent* requester = bench.agents[1];
  Agent* target = bench.agents[2];
  set_partition(bench, requester->id(), requester_partition);
  set_partition(bench, target->id(), target_partition);

  for (int round = 0; round < 4; round++) {
    bool set_at_arrival = !(round & 1);
    Agent* owner = bench.agents[3 + round];
    Agent* reader = bench.agents[8 + round];
    uint64_t line = fresh_line(bench, unsigned(160 + round));
    LineData data;
    if (!make_dirty(bench, owner, line, data)) return false;
    bench.apb_write(REG_STASH_CROSS, set_at_arrival ? 1u << requester_partition : 0);
    answer_offers(target, Offer::ACCEPT);
    StashCounts counts = read_counts(bench, requester_partition);
    long writes = bench.memory.writes;

    // The line stays busy while the owner's snoops are held
    size_t mark = snoops.mark();
    hold_snoops(bench, owner, true);
    reader->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    if (!wait_snoop(bench, snoops, line, mark, SnpOp::SHARED_FWD, owner, "the reader's forward")) return false;
    long requests = next_request(bench);
    queue_stash(requester, line, ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
    if (!bench.run_until(
            [&] {
              const RefRequest* stash = find_request(bench, requests, requester->id(), line);
              return stash && stash->arrived;
            },
            200, "the stash reaching the slice"))
      return false;
    if (!bench.run(40 + uint64_t(round) * 13)) return false;
    if (!snoops.offers(line, mark).empty()) {
      checker().error("round %d: the stash was offered while the line's previous transaction was open", round);
      return false;
    }
    bench.apb_write(REG_STASH_CROSS, set_at_arrival ? 0 : 1u << requester_partition);
    hold_snoops(bench, owner, false);
    if (!settle_all(bench, "the stash behind the held read")) return false;

    const char* when = set_at_arrival ? "after STASH_CROSS was cleared under a waiting stash"
                                      : "after STASH_CROSS was set under a waiting stash";
    if (set_at_arrival) {
      if (!expect_offers(snoops, line, mark, target, 0, when) || !expect_state(target, line, Moesi::I, when))
        return false;
      if (!expect_counts(bench, requester_partition, counts, 0, 0, 1, when)) return false;
    } else {
      if (!expect_offers(snoops, line, mark, target, 1, when) || !expect_holding(target, line, Moesi::S, data, when))
        return false;
      if (!expect_counts(bench, requester_partition, counts, 1, 0, 0, when)) return false;
    }
    if (!expect_holding(owner, line, Moesi::O, data, when)) return false;
    if (!expect_completed(bench, requests, requester, line, when)) return false;
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    StashCounts other = read_counts(bench, target_partition);
    if (other.placed || other.declined || other.dropped)
      checker().error("%s: the target's partition counted stashes", when);
  }
  bench.apb_write(REG_STASH_CROSS, 0);
  return bench.drain();
}

// TARGET EQUAL TO REQUESTER
// A StashOnce that names its own requester is dropped from every state: StashDone only, no snoop, the requester's
// copy untouched, and one drop counted.
bool stash_self_target(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  const Moesi states[] = {Moesi::I, Moesi::S, Moesi::E, Moesi::O, Moesi::M};

  int round = 0;
  for (Moesi held : states) {
    for (ReqOp kind : {ReqOp::STASH_ONCE_SHARED, ReqOp::STASH_ONCE_UNIQUE}) {
      Agent* requester = bench.agents[(4 + round) % AGENTS];
      Agent* other = bench.agents[(20 + round) % AGENTS];
      uint64_t line = fresh_line(bench, unsigned(180 + round));
      round++;
      LineData data = bench.memory.read_line(pa(bench, line));
      switch (held) {
        case Moesi::I:
          break;
        case Moesi::S:
          if (!directed(bench, other, line, ReqOp::READ_SHARED, "other's read") ||
              !directed(bench, requester, line, ReqOp::READ_SHARED, "requester's read"))
            return false;
          break;
        case Moesi::E:
          if (!directed(bench, requester, line, ReqOp::READ_SHARED, "requester's read")) return false;
          break;
        case Moesi::O:
          if (!make_dirty(bench, requester, line, data) ||
              !directed(bench, other, line, ReqOp::READ_SHARED, "other's read"))
            return false;
          break;
        case Moesi::M:
          if (!make_dirty(bench, requester, line, data)) return false;
          break;
      }
      if (!expect_state(requester, line, held, "before the stash")) return false;
      Moesi other_state = other->state(line);

      StashCounts counts = read_counts(bench, 0);
      long requests = next_request(bench);
      size_t mark = snoops.mark();
      queue_stash(requester, line, kind, unsigned(requester->id()));
      if (!settle_all(bench, "a StashOnce naming its requester")) return false;
      char when[96];
      snprintf(when, sizeof(when), "after a %s naming its requester from %s", kind_name(kind), name(held));
      const RefRequest* stash = find_request(bench, requests, requester->id(), line);
      if (!stash || !stash->completed) checker().error("%s: the stash did not complete", when);
      if (!expect_no_snoop(snoops, line, mark, when)) return false;
      if (held == Moesi::I ? !expect_state(requester, line, Moesi::I, when)
                           : !expect_holding(requester, line, held, data, when))
        return false;
      if (!expect_state(other, line, other_state, when)) return false;
      if (!expect_counts(bench, 0, counts, 0, 0, 1, when)) return false;
    }
  }
  return bench.drain();
}

// FAILED MEMORY READ IN A PARTIAL WRITE STASH
// A partial write stash to a line with no dirty copy reads the rest of the line from memory, and the read fails. No
// offer may be sent. The stash is handled as declined, the plain masked write is made, the burst gets OKAY, the read
// error is logged, and the stash counts as dropped.
bool stash_read_error(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();

  for (int round = 0; round < 4; round++) {
    bool held = round & 1;
    IoMaster* port = bench.io[round % IO_PORTS];
    Agent* target = bench.agents[5 + round];
    Agent* holder = bench.agents[15 + round];
    Agent* reader = bench.agents[25 + round % 4];
    uint64_t line = fresh_line(bench, unsigned(200 + round));
    if (held && !directed(bench, holder, line, ReqOp::READ_SHARED, "a clean holder's read")) return false;
    if (round >= 2 && !directed(bench, target, line, ReqOp::READ_SHARED, "the target's own read")) return false;

    answer_offers(target, Offer::RULES);
    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (1u << ERR_MEM_READ));
    StashCounts counts = read_counts(bench, 0);
    long errors = bench.memory.read_errors;
    IoBurst burst = write_lines(bench, unsigned(0x40 + round), line, 1, partial_strobe(random));
    stash_to(burst, unsigned(target->id()));
    LineData expected = overlay(bench.memory.read_line(pa(bench, line)), burst.data[0], burst.strobe[0]);
    bench.memory.inject_read_error(pa(bench, line), AXI_SLVERR);
    size_t mark = snoops.mark();
    port->submit(burst);
    if (!settle_all(bench, "a partial write stash whose memory read fails")) return false;

    const char* when = "after a partial write stash whose memory read failed";
    if (!expect_count(bench.memory.read_errors - errors, 1, "read errors returned", when)) return false;
    if (!expect_offers(snoops, line, mark, target, 0, when)) return false;
    if (!expect_state(target, line, Moesi::I, when) || !expect_state(holder, line, Moesi::I, when)) return false;
    if (!memory_holds(bench, line, expected, when)) return false;
    uint32_t count = bench.apb_read(REG_ERR_COUNT);
    if (!((count >> ERR_MEM_READ) & 1) || ((count >> 16) & 0xfff) != 1)
      checker().error("%s: ERR_COUNT reads %08x, expected one error with code %u pending", when, count, ERR_MEM_READ);
    if (!expect_counts(bench, 0, counts, 0, 0, 1, when)) return false;

    // The entry is I, so a read is served from memory with the masked write in it
    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "a read after the failed stash")) return false;
    if (!expect_holding(reader, line, Moesi::E, expected, "a read after the failed stash")) return false;
    if (!directed(bench, reader, line, ReqOp::EVICT, "Evict of the read line")) return false;
  }
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (1u << ERR_MEM_READ));
  return bench.drain();
}

// STASHONCEUNIQUE WHILE THE M HOLDER'S ANSWER IS HELD
// A2 holds M and A0 stashes the line unique to A1 while A2's snoops are held. R's StashDone must come meanwhile, and
// no offer may go out until A2 has answered. An accepting A1 gets CompData(M) with A2's data and memory is not read.
// A declining A1 leaves the line I with A2's data written to memory.
bool stash_unique_held_owner(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  for (int round = 0; round < 4; round++) {
    bool accept = !(round & 1);
    Agent* requester = bench.agents[(3 * round) % AGENTS];
    Agent* target = bench.agents[(3 * round + 1) % AGENTS];
    Agent* holder = bench.agents[(3 * round + 2) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(220 + round));
    LineData data;
    if (!make_dirty(bench, holder, line, data)) return false;

    answer_offers(target, accept ? Offer::RULES : Offer::DECLINE);
    StashCounts counts = read_counts(bench, 0);
    long reads = bench.memory.reads, writes = bench.memory.writes;
    size_t mark = snoops.mark();
    hold_snoops(bench, holder, true);
    queue_stash(requester, line, ReqOp::STASH_ONCE_UNIQUE, unsigned(target->id()));
    if (!wait_snoop(bench, snoops, line, mark, SnpOp::UNIQUE, holder, "the stash's SnpUnique to the M holder"))
      return false;
    if (!no_offer_while_held(bench, snoops, line, mark, 300, "the M holder's snoops were held")) return false;
    if (requester->outstanding())
      checker().error("round %d: no StashDone reached R while the holder's snoops were held", round);
    hold_snoops(bench, holder, false);
    if (!settle_all(bench, "the StashOnceUnique after the holder's snoops were let through")) return false;

    const char* when = accept ? "after an accepted StashOnceUnique from an M holder's line"
                              : "after a declined StashOnceUnique from an M holder's line";
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (snoops.offers(line, mark)[0].op != SnpOp::STASH_UNIQUE)
      checker().error("%s: offered with %s", when, name(snoops.offers(line, mark)[0].op));
    if (!expect_state(holder, line, Moesi::I, when)) return false;
    if (!expect_count(bench.memory.reads - reads, 0, "memory reads", when)) return false;
    if (accept) {
      if (!expect_holding(target, line, Moesi::M, data, when)) return false;
      if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    } else {
      if (!expect_state(target, line, Moesi::I, when) || !memory_holds(bench, line, data, when)) return false;
    }
    if (!expect_counts(bench, 0, counts, accept ? 1 : 0, accept ? 0 : 1, 0, when)) return false;
  }
  return bench.drain();
}

// WRITE STASH WHILE THE M HOLDER'S ANSWER IS HELD
// A1 holds M and an I/O write stash names A2 while A1's snoops are held. No offer may go out until A1 has answered.
// An accepting A2 gets CompData(M) with the I/O data, merged over A1's dirty data for a partial write, A1 ends in I,
// and memory is not written.
bool stash_write_held_owner(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();

  for (int round = 0; round < 4; round++) {
    bool partial = round & 1;
    IoMaster* port = bench.io[3 - round % IO_PORTS];
    Agent* holder = bench.agents[(1 + 4 * round) % AGENTS];
    Agent* target = bench.agents[(2 + 4 * round) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(240 + round));
    LineData data;
    if (!make_dirty(bench, holder, line, data)) return false;

    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes, reads = bench.memory.reads;
    IoBurst burst = write_lines(bench, unsigned(0x80 + round), line, 1, partial ? partial_strobe(random) : ~0ULL);
    stash_to(burst, unsigned(target->id()));
    LineData expected = overlay(data, burst.data[0], burst.strobe[0]);
    size_t mark = snoops.mark();
    hold_snoops(bench, holder, true);
    port->submit(burst);
    if (!wait_snoop(bench, snoops, line, mark, SnpOp::UNIQUE, holder, "the write stash's SnpUnique to the M holder"))
      return false;
    if (!no_offer_while_held(bench, snoops, line, mark, 300, "the M holder's snoops were held")) return false;
    hold_snoops(bench, holder, false);
    if (!settle_all(bench, "the write stash after the holder's snoops were let through")) return false;

    const char* when = partial ? "after a partial write stash over an M holder's line"
                               : "after a full write stash over an M holder's line";
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (!expect_state(holder, line, Moesi::I, when) || !expect_holding(target, line, Moesi::M, expected, when))
      return false;
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    if (!expect_count(bench.memory.reads - reads, 0, "memory reads", when)) return false;
    if (!expect_counts(bench, 0, counts, 1, 0, 0, when)) return false;
  }
  return bench.drain();
}

// DROPPED STASHONCE FROM AN M HOLDER
// A1 holds M and sends a StashOnce that the home drops, naming A1 itself or an agent of another partition while
// STASH_CROSS is clear. A1 gets StashDone, keeps M and its data, and a later ReadShared from A0 is forwarded A1's data.
bool stash_dropped_owner(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  const int owner_partition = 1;
  Agent* owner = bench.agents[1];
  Agent* reader = bench.agents[0];
  Agent* outsider = bench.agents[2];
  set_partition(bench, owner->id(), owner_partition);
  set_partition(bench, outsider->id(), 2);
  bench.apb_write(REG_STASH_CROSS, 0);

  for (int round = 0; round < 4; round++) {
    ReqOp kind = round & 1 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
    Agent* target = round < 2 ? owner : outsider;
    uint64_t line = fresh_line(bench, unsigned(260 + round));
    LineData data;
    if (!make_dirty(bench, owner, line, data)) return false;
    answer_offers(outsider, Offer::ACCEPT);
    StashCounts counts = read_counts(bench, owner_partition);
    long writes = bench.memory.writes;
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    queue_stash(owner, line, kind, unsigned(target->id()));
    if (!settle_all(bench, "a dropped StashOnce from an M holder")) return false;

    char when[112];
    snprintf(when, sizeof(when), "after a %s from M naming %s", kind_name(kind),
             target == owner ? "its requester" : "an agent of another partition");
    const RefRequest* stash = find_request(bench, requests, owner->id(), line);
    if (!stash || !stash->completed) checker().error("%s: the stash did not complete", when);
    if (!expect_no_snoop(snoops, line, mark, when)) return false;
    if (!expect_holding(owner, line, Moesi::M, data, when) || !expect_state(outsider, line, Moesi::I, when))
      return false;
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    if (!expect_counts(bench, owner_partition, counts, 0, 0, 1, when)) return false;

    mark = snoops.mark();
    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "a read after the dropped stash")) return false;
    if (snoops.find(line, mark, SnpOp::SHARED_FWD, owner->id()).size() != 1)
      checker().error("%s: the later read was not forwarded by the owner", when);
    if (!expect_holding(reader, line, Moesi::S, data, "a read after the dropped stash") ||
        !expect_holding(owner, line, Moesi::O, data, "a read after the dropped stash"))
      return false;
  }
  return bench.drain();
}

// STASHONCE FROM AN M HOLDER WITH A SLOW SNP PATH
// A1 holds M and stashes the line to A2 while A1's snoops are held, so the StashDone reaches A1 first. A1 must keep M
// and its data until the stash's snoop reaches it. A shared stash then leaves A1 in O and A2 in S with A1's data, a
// unique one leaves A1 in I and A2 in M.
bool stash_shared_owner_slow(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  for (int round = 0; round < 4; round++) {
    ReqOp kind = round & 1 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
    Agent* owner = bench.agents[(1 + 2 * round) % AGENTS];
    Agent* target = bench.agents[(2 + 2 * round) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(280 + round));
    LineData data;
    if (!make_dirty(bench, owner, line, data)) return false;
    answer_offers(target, Offer::RULES);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes;

    size_t mark = snoops.mark();
    hold_snoops(bench, owner, true);
    queue_stash(owner, line, kind, unsigned(target->id()));
    if (!bench.run_until([&] { return owner->queued() == 0 && owner->outstanding() == 0; }, 500,
                         "the StashDone while the owner's snoops are held"))
      return false;
    if (!bench.run(200)) return false;
    if (!expect_holding(owner, line, Moesi::M, data, "after StashDone with the stash's snoop held") ||
        !expect_state(target, line, Moesi::I, "while the owner's snoops are held"))
      return false;
    hold_snoops(bench, owner, false);
    if (!settle_all(bench, "the stash after the owner's snoops were let through")) return false;

    char when[96];
    snprintf(when, sizeof(when), "after a %s from M with a slow snoop path", kind_name(kind));
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (kind == ReqOp::STASH_ONCE_SHARED) {
      if (!expect_holding(owner, line, Moesi::O, data, when) || !expect_holding(target, line, Moesi::S, data, when))
        return false;
    } else {
      if (!expect_state(owner, line, Moesi::I, when) || !expect_holding(target, line, Moesi::M, data, when))
        return false;
    }
    if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    if (!expect_counts(bench, 0, counts, 1, 0, 0, when)) return false;
  }
  return bench.drain();
}

// STASH INTO A FULL SET
// Every way of a set holds a line. A stash to a new line of the set is dropped at its decision: a StashOnce gets
// StashDone alone and a write stash is made as its plain write. No line of the set is back-invalidated. Once a
// holder evicts, a stash takes the freed way and is placed.
bool stash_full_set(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 3) {
    checker().error("stash_full_set needs %d agents, the build has %d", FILTER_WAYS + 3, AGENTS);
    return false;
  }
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();
  const unsigned set = 700;
  Agent* requester = bench.agents[FILTER_WAYS];
  Agent* target = bench.agents[FILTER_WAYS + 1];
  answer_offers(target, Offer::ACCEPT);

  std::vector<uint64_t> lines;
  for (int way = 0; way < FILTER_WAYS; way++) {
    lines.push_back(fresh_line(bench, set));
    bench.agents[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::READ_SHARED});
  }
  if (!settle_all(bench, "filling the set")) return false;

  auto holders_kept = [&](const char* when) {
    for (int way = 0; way < FILTER_WAYS; way++)
      if (!expect_state(bench.agents[way], lines[way], Moesi::E, when)) return false;
    return true;
  };

  for (int round = 0; round < 4; round++) {
    uint64_t line = fresh_line(bench, set);
    StashCounts counts = read_counts(bench, 0);
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    const char* when = nullptr;
    LineData expected = bench.memory.read_line(pa(bench, line));
    if (round < 2) {
      ReqOp kind = round ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
      when = round ? "after a StashOnceUnique into a full set" : "after a StashOnceShared into a full set";
      queue_stash(requester, line, kind, unsigned(target->id()));
    } else {
      when = round == 2 ? "after a full write stash into a full set" : "after a partial write stash into a full set";
      IoBurst burst = write_lines(bench, unsigned(round), line, 1, round == 2 ? ~0ULL : partial_strobe(random));
      stash_to(burst, unsigned(target->id()));
      expected = overlay(expected, burst.data[0], burst.strobe[0]);
      bench.io[round % IO_PORTS]->submit(burst);
    }
    if (!settle_all(bench, "a stash into a full set")) return false;
    if (snoops.total(mark))
      checker().error("%s: %zu snoops, expected none (no offer and no back-invalidation)", when, snoops.total(mark));
    if (round < 2) {
      const RefRequest* stash = find_request(bench, requests, requester->id(), line);
      if (!stash || !stash->completed) checker().error("%s: the stash did not complete", when);
    }
    if (!expect_state(target, line, Moesi::I, when) || !holders_kept(when)) return false;
    if (!memory_holds(bench, line, expected, when)) return false;
    if (!expect_counts(bench, 0, counts, 0, 0, 1, when)) return false;
  }

  // A freed way takes the next stash
  if (!directed(bench, bench.agents[0], lines[0], ReqOp::EVICT, "Evict from the full set")) return false;
  uint64_t line = fresh_line(bench, set);
  StashCounts counts = read_counts(bench, 0);
  size_t mark = snoops.mark();
  queue_stash(requester, line, ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
  if (!settle_all(bench, "a stash into the freed way")) return false;
  const char* when = "after a stash into a set with a freed way";
  if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
  if (!expect_holding(target, line, Moesi::E, bench.memory.read_line(pa(bench, line)), when)) return false;
  if (!expect_counts(bench, 0, counts, 1, 0, 0, when)) return false;
  for (int way = 1; way < FILTER_WAYS; way++)
    if (!expect_state(bench.agents[way], lines[way], Moesi::E, when)) return false;
  return bench.drain();
}

// REQUEST BEHIND AN OPEN EVICT IN A FULL SET
// Every way of a set holds a line in E. One holder evicts its line and keeps its CompAck back, and a request for
// that line from R arrives while the Evict is open, so it waits on the line. When the Evict finishes the entry is I
// and its way has no live transaction. A StashOnce must then be offered to T and placed in that way, and a
// ReadShared or ReadUnique must take it. None may back-invalidate another line of the set.
bool stash_handoff_free_way(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 3) {
    checker().error("stash_handoff_free_way needs %d agents, the build has %d", FILTER_WAYS + 3, AGENTS);
    return false;
  }
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  const unsigned set = 300;
  Agent* requester = bench.agents[FILTER_WAYS];
  Agent* target = bench.agents[FILTER_WAYS + 1];
  answer_offers(target, Offer::ACCEPT);

  std::vector<uint64_t> lines;
  std::vector<Agent*> holders;
  for (int way = 0; way < FILTER_WAYS; way++) {
    lines.push_back(fresh_line(bench, set));
    holders.push_back(bench.agents[way]);
    holders[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::READ_SHARED});
  }
  if (!settle_all(bench, "filling the set")) return false;

  const ReqOp kinds[] = {ReqOp::STASH_ONCE_SHARED, ReqOp::STASH_ONCE_UNIQUE, ReqOp::READ_SHARED, ReqOp::READ_UNIQUE};
  for (int round = 0; round < 4; round++) {
    const ReqOp kind = kinds[round];
    const bool stash = is_stash_once(kind);
    Agent* evictor = holders[round];
    uint64_t line = lines[round];
    char when[96];
    snprintf(when, sizeof(when), "after a %s behind an open Evict in a full set", name(kind));
    for (int way = 0; way < FILTER_WAYS; way++)
      if (!expect_state(holders[way], lines[way], Moesi::E, "before the Evict")) return false;

    LineData data = bench.memory.read_line(pa(bench, line));
    StashCounts counts = read_counts(bench, 0);
    long requests = next_request(bench);
    size_t mark = snoops.mark();

    // Evict open with its CompAck held
    evictor->hold_acks = true;
    evictor->enqueue(QueuedRequest{line, false, ReqOp::EVICT});
    if (!bench.run_until([&] { return evictor->held_acks() == 1; }, 1000, "the Evict's Comp")) return false;

    // Request arrives and waits on the line
    if (stash)
      queue_stash(requester, line, kind, unsigned(target->id()));
    else
      requester->enqueue(QueuedRequest{line, false, kind});
    auto arrived = [&] {
      const RefRequest* request = find_request(bench, requests, requester->id(), line);
      return request && request->arrived;
    };
    if (!bench.run_until(arrived, 1000, "the request behind the Evict")) return false;
    if (!bench.run(100)) return false;
    const RefRequest* waiting = find_request(bench, requests, requester->id(), line);
    if (waiting->completed)
      checker().error("%s: agent %d's %s completed while the Evict was open", when, requester->id(), name(kind));
    if (!expect_no_snoop(snoops, line, mark, "while the Evict is open")) return false;

    evictor->hold_acks = false;

    // A dropped stash would leave the reference waiting for an offer, so it is caught here by name
    if (stash) {
      auto done = [&] { return find_request(bench, requests, requester->id(), line)->completed; };
      if (!bench.run_until(done, 2000, "the StashDone behind the Evict")) return false;
      for (int cycle = 0; cycle < 300 && snoops.offers(line, mark).empty(); cycle++) bench.cycle();
      if (snoops.offers(line, mark).empty()) {
        StashCounts now = read_counts(bench, 0);
        checker().error("%s: StashDone reached agent %d and no offer went to agent %d within 300 cycles, so the "
                        "stash was dropped for a full set (STASH_DROPPED +%ld, STASH_PLACED +%ld)",
                        when, requester->id(), target->id(), now.dropped - counts.dropped,
                        now.placed - counts.placed);
        return false;
      }
    }
    if (!settle_all(bench, "a request behind an Evict")) return false;

    if (!expect_completed(bench, requests, evictor, line, when) ||
        !expect_completed(bench, requests, requester, line, when))
      return false;
    if (!expect_state(evictor, line, Moesi::I, when)) return false;
    size_t snooped = 0;
    std::string seen;
    for (uint64_t other : lines) {
      snooped += snoops.any(other, mark).size();
      if (!snoops.any(other, mark).empty()) seen += (seen.empty() ? "" : ", ") + snoops.list(other, mark);
    }
    if (snooped != (stash ? 1u : 0u) || snoops.total(mark) != snooped)
      checker().error("%s: %zu snoops in the set and %zu in all, expected %d (%s)", when, snooped,
                      snoops.total(mark), stash ? 1 : 0, seen.empty() ? "none in the set" : seen.c_str());
    if (stash) {
      if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
      if (!expect_holding(target, line, Moesi::E, data, when)) return false;
      if (!expect_state(requester, line, Moesi::I, when)) return false;
      if (!expect_counts(bench, 0, counts, 1, 0, 0, when)) return false;
      holders[round] = target;
    } else {
      if (!expect_holding(requester, line, Moesi::E, data, when)) return false;
      if (!expect_counts(bench, 0, counts, 0, 0, 0, when)) return false;
      holders[round] = requester;
    }
    if (checker().failed()) return false;
  }
  return bench.drain();
}

// REPEATED COMPACK IN A STASH
// R stashes an idle line into T, which accepts. One of the two keeps its CompAck back while the other sends its
// CompAck twice. The copy is an answer that no transaction waits for. It must be dropped and logged as
// ERR_UNEXPECTED with its agent and HTID, and it must not stand in for the CompAck still held, so a ReadShared
// from Q behind the stash is not served until that CompAck arrives. The held CompAck is not logged, T ends in E
// and Q's read is then forwarded by T.
bool stash_double_compack(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);

  for (int round = 0; round < 2; round++) {
    Agent* requester = bench.agents[3 + round];
    Agent* target = bench.agents[11 + round];
    Agent* reader = bench.agents[20 + round];
    Agent* repeater = round ? target : requester;
    Agent* holder = round ? requester : target;
    const char* when = round ? "T's CompAck sent twice while R's is held" : "R's CompAck sent twice while T's is held";
    uint64_t line = fresh_line(bench, unsigned(60 + round));
    LineData data = bench.memory.read_line(pa(bench, line));
    answer_offers(target, Offer::ACCEPT);

    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (0x7ffu << 1));
    StashCounts counts = read_counts(bench, 0);
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    long repeater_acks = repeater->acks_sent();

    // Stash with one CompAck held
    holder->hold_acks = true;
    queue_stash(requester, line, ReqOp::STASH_ONCE_SHARED, unsigned(target->id()));
    auto both_acks = [&] { return repeater->acks_sent() > repeater_acks && holder->held_acks() == 1; };
    if (!bench.run_until(both_acks, 2000, "the stash's StashDone and CompData")) return false;
    if (!bench.run(40)) return false;
    if (!expect_count((bench.apb_read(REG_ERR_COUNT) >> 16) & 0xfff, 0, "errors logged", "after the first CompAck"))
      return false;

    // Second CompAck with the same HTID
    RspFlit copy = repeater->last_ack();
    if (copy.opcode != RspOp::COMP_ACK || copy.htid >= unsigned(TRACKERS))
      checker().error("%s: last answer of agent %d is not a CompAck for a tracker (htid %u)", when,
                      repeater->id(), copy.htid);
    bench.send_rsp(repeater->id(), copy, Meta());
    if (!bench.run(40)) return false;
    const uint32_t expected = (ERR_UNEXPECTED << 28) | (uint32_t(repeater->id()) << 8) | (copy.htid & 0xff);
    auto check_log = [&](const char* at) {
      uint32_t info = bench.apb_read(REG_ERR_INFO);
      uint32_t count = bench.apb_read(REG_ERR_COUNT);
      if (info != expected || ((count >> 16) & 0xfff) != 1 || ((count >> 1) & 0x7ff) != (1u << (ERR_UNEXPECTED - 1)))
        checker().error("%s, %s: ERR_INFO reads %08x and ERR_COUNT %08x, expected %08x and one ERR_UNEXPECTED", when,
                        at, info, count, expected);
      return !checker().failed();
    };
    if (!check_log("after the second CompAck")) return false;

    // The stash is still open, so a read behind it waits
    reader->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    if (!bench.run(300)) return false;
    const RefRequest* read = find_request(bench, requests, reader->id(), line);
    if (!read || !read->arrived) checker().error("%s: the ReadShared behind the stash never arrived", when);
    if (read && read->completed) checker().error("%s: the ReadShared behind the stash completed", when);
    if (snoops.any(line, mark).size() != 1)
      checker().error("%s: snoops before the held CompAck were %s, expected the offer only", when,
                      snoops.list(line, mark).c_str());
    if (!expect_state(target, line, Moesi::E, "while a CompAck is held")) return false;

    holder->hold_acks = false;
    if (!settle_all(bench, "a stash with a repeated CompAck")) return false;
    if (!check_log("after the held CompAck")) return false;
    if (!expect_completed(bench, requests, requester, line, when) ||
        !expect_completed(bench, requests, reader, line, when))
      return false;
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (!expect_counts(bench, 0, counts, 1, 0, 0, when)) return false;
    if (snoops.find(line, mark, SnpOp::SHARED_FWD, target->id()).size() != 1)
      checker().error("%s: the ReadShared was not forwarded by T (%s)", when, snoops.list(line, mark).c_str());
    if (!expect_holding(reader, line, Moesi::S, data, when) || !expect_holding(target, line, Moesi::S, data, when))
      return false;
  }
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (0x7ffu << 1));
  return bench.drain();
}

// TARGETS THAT NAME NO AGENT
// A StashOnce whose target is at or above AGENTS gets an error Comp, takes no entry, is logged as ERR_BAD_STASH with
// its agent, txn_id and target, and counts in no stash counter. An I/O write stash burst with such a target is
// written as plain writes with OKAY and logged once per burst. A burst with STASH clear ignores TARGET, and a refused
// burst is logged as an I/O error only.
bool stash_bad_target(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Agent* requester = bench.agents[3];
  std::vector<StashCounts> counts;
  for (int partition = 0; partition < PARTITIONS; partition++) counts.push_back(read_counts(bench, partition));
  if (bench.apb_read(REG_IRQ_ENABLE) & (1u << ERR_BAD_STASH))
    checker().error("IRQ_ENABLE enables ERR_BAD_STASH at reset");

  // StashOnce from an agent
  const unsigned targets[] = {unsigned(AGENTS), STASH_TARGETS - 1, unsigned(AGENTS) + 37};
  int round = 0;
  for (unsigned target : targets) {
    ReqOp kind = round % 2 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
    uint64_t line = fresh_line(bench, unsigned(300 + round));
    if (round == 2 && !directed(bench, requester, line, ReqOp::READ_SHARED, "requester's read")) return false;
    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | 0xffe);
    long requests = next_request(bench);
    size_t mark = snoops.mark();
    queue_stash(requester, line, kind, target);
    if (!settle_all(bench, "a StashOnce with a target beyond the agents")) return false;

    char when[96];
    snprintf(when, sizeof(when), "after a %s naming agent %u", kind_name(kind), target);
    const RefRequest* stash = find_request(bench, requests, requester->id(), line);
    if (!stash || !stash->completed) {
      checker().error("%s: the stash was not answered", when);
      return false;
    }
    if (!expect_no_snoop(snoops, line, mark, when)) return false;
    if (!expect_state(requester, line, round == 2 ? Moesi::E : Moesi::I, when)) return false;
    uint32_t info = (ERR_BAD_STASH << 28) | (target << 16) | (stash->flit.txn_id << 8) | unsigned(requester->id());
    uint32_t latest = bench.apb_read(REG_ERR_INFO), first = bench.apb_read(REG_ERR_FIRST);
    uint32_t count = bench.apb_read(REG_ERR_COUNT);
    if (latest != info || first != info)
      checker().error("%s: ERR_INFO reads %08x and ERR_FIRST %08x, expected %08x", when, latest, first, info);
    if (((count >> 16) & 0xfff) != 1 || ((count >> 1) & 0x7ff) != (1u << (ERR_BAD_STASH - 1)))
      checker().error("%s: ERR_COUNT reads %08x, expected one error with only code %u pending", when, count,
                      ERR_BAD_STASH);
    if (requester->reserved_credits() != RESERVED_CREDITS)
      checker().error("%s: the requester holds %d reserved credits, expected its credit back", when,
                      requester->reserved_credits());
    if (bench.irq) checker().error("%s: interrupt raised with ERR_BAD_STASH disabled", when);
    if (checker().failed()) return false;
    round++;
  }

  // The interrupt follows the pending bit once enabled
  uint32_t enable = bench.apb_read(REG_IRQ_ENABLE);
  bench.apb_write(REG_IRQ_ENABLE, enable | (1u << ERR_BAD_STASH));
  if (!bench.run_until([&] { return bench.irq; }, 10, "the interrupt for a pending ERR_BAD_STASH")) return false;
  bench.apb_write(REG_ERR_COUNT, 1u << ERR_BAD_STASH);
  if (!bench.run(2)) return false;
  if (bench.irq) checker().error("interrupt still raised after the ERR_BAD_STASH pending bit was cleared");
  bench.apb_write(REG_IRQ_ENABLE, enable);

  // Write bursts with a target beyond the agents, with STASH set and clear, and refused
  struct BurstCase {
    const char* what;
    bool stash;
    bool refused;
    unsigned target;
    int lines;
  };
  const BurstCase cases[] = {
      {"a four-line stash burst naming no agent", true, false, unsigned(AGENTS) + 5, 4},
      {"a one-line stash burst naming no agent", true, false, STASH_TARGETS - 1, 1},
      {"a burst with STASH clear and TARGET beyond the agents", false, false, STASH_TARGETS - 1, 2},
      {"a refused stash burst naming no agent", true, true, unsigned(AGENTS) + 9, 1},
  };
  int number = 0;
  for (const BurstCase& burst_case : cases) {
    int port = 2 - number % 2;
    unsigned id = 0x5a + unsigned(number);
    uint64_t first = fresh_run(bench, burst_case.lines);
    IoBurst burst = write_lines(bench, id, first, burst_case.lines, ~0ULL);
    stash_to(burst, burst_case.target, burst_case.stash);
    if (burst_case.refused) {
      burst.burst = AXI_FIXED;
      burst.refused = true;
    }
    std::vector<LineData> before;
    for (int i = 0; i < burst_case.lines; i++) before.push_back(bench.memory.read_line(pa(bench, first + i)));
    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | 0xffe);
    size_t mark = snoops.mark();
    bench.io[port]->submit(burst);
    if (!settle_all(bench, burst_case.what)) return false;
    number++;

    if (snoops.total(mark)) checker().error("%s: %zu snoops, expected none", burst_case.what, snoops.total(mark));
    for (int i = 0; i < burst_case.lines; i++)
      if (!memory_holds(bench, first + i, burst_case.refused ? before[i] : burst.data[i], burst_case.what))
        return false;
    uint32_t count = bench.apb_read(REG_ERR_COUNT);
    uint32_t latest = bench.apb_read(REG_ERR_INFO);
    uint32_t logged = (count >> 16) & 0xfff;
    if (burst_case.refused) {
      if (logged != 1 || latest >> 28 != ERR_IO || ((count >> ERR_BAD_STASH) & 1))
        checker().error("%s: ERR_COUNT %08x and ERR_INFO %08x, expected one I/O error and no ERR_BAD_STASH",
                        burst_case.what, count, latest);
    } else if (burst_case.stash) {
      uint32_t info = (ERR_BAD_STASH << 28) | (1u << 27) | (burst_case.target << 16) | (id << 8) | unsigned(port);
      if (logged != 1 || latest != info)
        checker().error("%s: ERR_COUNT %08x and ERR_INFO %08x, expected one error with %08x", burst_case.what, count,
                        latest, info);
    } else if (logged != 0) {
      checker().error("%s: ERR_COUNT %08x, expected no error", burst_case.what, count);
    }
    if (checker().failed()) return false;
  }

  for (int partition = 0; partition < PARTITIONS; partition++)
    if (!expect_counts(bench, partition, counts[partition], 0, 0, 0, "after stashes that name no agent")) return false;
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | 0xffe);
  return bench.drain();
}

// I/O PARTIAL WRITE STASH TO A LINE DIRTY IN A CLUSTER
// The owner's dirty data comes home, the I/O bytes are merged over it, and the merged line goes to T in M with no
// memory write, or to memory as a full line when T declines. The owner ends in I either way.
bool stash_io_partial_dirty(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();

  for (int round = 0; round < 6; round++) {
    bool accept = round % 2 == 0;
    bool shared = round >= 4;
    IoMaster* port = bench.io[round % IO_PORTS];
    Agent* owner = bench.agents[(6 + 3 * round) % AGENTS];
    Agent* target = bench.agents[(7 + 3 * round) % AGENTS];
    Agent* sharer = bench.agents[(8 + 3 * round) % AGENTS];
    uint64_t line = fresh_line(bench, unsigned(320 + round));
    LineData data;
    if (!make_dirty(bench, owner, line, data)) return false;
    if (shared && !directed(bench, sharer, line, ReqOp::READ_SHARED, "a sharer of the dirty line")) return false;

    answer_offers(target, accept ? Offer::RULES : Offer::DECLINE);
    StashCounts counts = read_counts(bench, 0);
    long writes = bench.memory.writes, reads = bench.memory.reads;
    IoBurst burst = write_lines(bench, unsigned(round), line, 1, partial_strobe(random));
    stash_to(burst, unsigned(target->id()));
    LineData expected = overlay(data, burst.data[0], burst.strobe[0]);
    size_t mark = snoops.mark();
    port->submit(burst);
    if (!settle_all(bench, "a partial write stash to a dirty line")) return false;

    char when[112];
    snprintf(when, sizeof(when), "after a %s partial write stash to a line in %s", accept ? "placed" : "declined",
             shared ? "O" : "M");
    if (!expect_offers(snoops, line, mark, target, 1, when)) return false;
    if (!expect_state(owner, line, Moesi::I, when) || !expect_state(sharer, line, Moesi::I, when)) return false;
    if (!expect_count(bench.memory.reads - reads, 0, "memory reads", when)) return false;
    if (accept) {
      if (!expect_holding(target, line, Moesi::M, expected, when)) return false;
      if (!expect_count(bench.memory.writes - writes, 0, "memory writes", when)) return false;
    } else {
      if (!expect_state(target, line, Moesi::I, when) || !memory_holds(bench, line, expected, when)) return false;
    }
    if (!expect_counts(bench, 0, counts, accept ? 1 : 0, accept ? 0 : 1, 0, when)) return false;
  }
  return bench.drain();
}

// RESET IN MID-STASH
// Stashes of every kind are in flight, with some targets' snoops held, when the slice is reset. The stash registers
// must read their reset values in the first cycle after, and stashes queued before the ports open, from agents and
// from a port, must be served normally from the first cycle each can be taken.
bool stash_reset(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);

  for (int round = 0; round < 3; round++) {
    bench.reset(round == 0 ? 8 : int(bench.random().range(1, 12)));
    if (!open_ports(bench)) return false;
    keep_stashes(bench);
    SnoopLog snoops(bench);
    const int requesters = 8;

    // A mix of stashes, with the snoops of half the targets held so that some offers stay open
    size_t mark = snoops.mark();
    std::vector<Agent*> held;
    for (int i = 0; i < requesters; i++) {
      Agent* requester = bench.agents[i];
      Agent* target = bench.agents[i + requesters];
      answer_offers(target, i % 3 ? Offer::RULES : Offer::DECLINE);
      if (i % 2) {
        hold_snoops(bench, target, true);
        held.push_back(target);
      }
      uint64_t line = fresh_line(bench, unsigned(400 + 8 * round + i));
      queue_stash(requester, line, i % 2 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED,
                  unsigned(target->id()));
      IoBurst burst = write_lines(bench, unsigned(i), fresh_run(bench, 2), 2, i % 4 ? ~0ULL : partial_strobe(bench.random()));
      stash_to(burst, unsigned(bench.agents[2 * requesters + i]->id()));
      bench.io[i % IO_PORTS]->submit(burst);
    }
    uint64_t delay = uint64_t(bench.random().range(30, 150));
    if (!bench.run(delay)) return false;
    if (snoops.total(mark) == 0) {
      checker().error("round %d: no stash had sent a snoop %llu cycles in, so the reset did not hit one", round,
                      (unsigned long long)delay);
      return false;
    }
    printf("reset %llu cycles into a stash mix, after %zu snoops\n", (unsigned long long)delay, snoops.total(mark));

    // First access right after the reset
    for (Agent* agent : held) hold_snoops(bench, agent, false);
    MeshConfig mesh = MeshConfig::plain(4);
    mesh.req.latency = 0;
    mesh.rsp_out.latency = 0;
    bench.configure(mesh);
    bench.stop_traffic();
    bench.reset(int(bench.random().range(1, 12)));

    uint32_t cross = bench.apb_read(REG_STASH_CROSS);
    if (cross != 0) checker().error("round %d: STASH_CROSS reads %08x after reset, expected 0", round, cross);
    for (int partition = 0; partition < PARTITIONS; partition++) {
      StashCounts counts = read_counts(bench, partition);
      if (counts.placed || counts.declined || counts.dropped)
        checker().error("round %d: partition %d stash counters read %ld, %ld and %ld after reset, expected 0", round,
                        partition, counts.placed, counts.declined, counts.dropped);
    }
    if (checker().failed()) return false;

    mark = snoops.mark();
    std::vector<std::pair<Agent*, uint64_t>> placed;
    for (int i = 0; i < requesters; i++) {
      Agent* target = bench.agents[i + requesters];
      answer_offers(target, Offer::ACCEPT);
      uint64_t line = fresh_line(bench, unsigned(500 + 8 * round + i));
      queue_stash(bench.agents[i], line, i % 2 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED,
                  unsigned(target->id()));
      placed.push_back({target, line});
    }
    Agent* io_target = bench.agents[3 * requesters];
    answer_offers(io_target, Offer::ACCEPT);
    uint64_t io_line = fresh_line(bench, unsigned(600 + round));
    IoBurst burst = write_lines(bench, 0x77, io_line, 1, ~0ULL);
    stash_to(burst, unsigned(io_target->id()));
    bench.io[round % IO_PORTS]->submit(burst);
    if (!bench.run_until([&] { return bench.quiet(); }, SWEEP_CYCLES + 3000, "stashes queued before the ports open"))
      return false;
    bench.configure(MeshConfig::plain(4));

    for (auto& [target, line] : placed)
      if (!expect_holding(target, line, Moesi::E, bench.memory.read_line(pa(bench, line)), "a stash after reset"))
        return false;
    if (!expect_holding(io_target, io_line, Moesi::M, burst.data[0], "a write stash after reset")) return false;
    StashCounts counts = read_counts(bench, 0);
    if (counts.placed != requesters + 1 || counts.declined || counts.dropped)
      checker().error("round %d: partition 0 counted %ld placed, %ld declined and %ld dropped after reset, expected "
                      "%d, 0 and 0", round, counts.placed, counts.declined, counts.dropped, requesters + 1);
    if (checker().failed()) return false;
  }
  return bench.drain();
}

// STASH COUNTERS OVER APB
// A known mix of stashes in four partitions: placed, declined, dropped for each reason, a failed partial write and
// a target that names no agent. Each partition's counters must show exactly its own requests, a write stash once
// per line, and the counters must ignore writes.
bool stash_counters(Testbench& bench, const Options& options) {
  (void)options;
  if (!start(bench)) return false;
  SnoopLog snoops(bench);
  Random& random = bench.random();
  for (int agent = 8; agent < 16; agent++) set_partition(bench, agent, 1);
  for (int agent = 16; agent < 24; agent++) set_partition(bench, agent, 2);
  bench.apb_write(REG_IO_MAP, 3u << 4);  // port 1 in partition 3
  bench.apb_write(REG_STASH_CROSS, 0xffffff04);
  uint32_t cross = bench.apb_read(REG_STASH_CROSS);
  if (cross != 0x04) checker().error("STASH_CROSS reads %08x after a write of ffffff04, expected 00000004", cross);
  if (bench.apb_read(REG_IO_MAP) != 3u << 4) checker().error("IO_MAP does not read back as written");
  if (checker().failed()) return false;

  std::vector<StashCounts> expected(PARTITIONS);
  Agent* requester = bench.agents[8];
  auto stash = [&](Agent* from, ReqOp kind, Agent* target, Offer answer, const char* what) {
    uint64_t line = fresh_line(bench, unsigned(random.range(0, FILTER_SETS - 1)));
    answer_offers(target, answer);
    queue_stash(from, line, kind, unsigned(target->id()));
    return settle_all(bench, what);
  };

  // Partition 1
  if (!stash(requester, ReqOp::STASH_ONCE_SHARED, bench.agents[9], Offer::ACCEPT, "a placed stash")) return false;
  expected[1].placed++;
  if (!stash(requester, ReqOp::STASH_ONCE_UNIQUE, bench.agents[10], Offer::DECLINE, "a declined stash")) return false;
  expected[1].declined++;
  if (!stash(requester, ReqOp::STASH_ONCE_SHARED, requester, Offer::ACCEPT, "a stash to its requester")) return false;
  expected[1].dropped++;
  if (!stash(requester, ReqOp::STASH_ONCE_UNIQUE, bench.agents[16], Offer::ACCEPT, "a stash across partitions"))
    return false;
  expected[1].dropped++;
  uint64_t held = fresh_line(bench, 50);
  if (!directed(bench, bench.agents[11], held, ReqOp::READ_SHARED, "a read by the target")) return false;
  queue_stash(requester, held, ReqOp::STASH_ONCE_SHARED, unsigned(bench.agents[11]->id()));
  if (!settle_all(bench, "a stash to a target that holds the line")) return false;
  expected[1].dropped++;
  queue_stash(requester, fresh_line(bench, 51), ReqOp::STASH_ONCE_SHARED, unsigned(AGENTS) + 1);
  if (!settle_all(bench, "a stash that names no agent")) return false;

  // Partition 2 may stash across partitions
  if (!stash(bench.agents[16], ReqOp::STASH_ONCE_SHARED, bench.agents[0], Offer::ACCEPT, "a cross-partition stash"))
    return false;
  expected[2].placed++;

  // Port 1 in partition 3 without STASH_CROSS, and port 0 in partition 0
  IoBurst crossing = write_lines(bench, 1, fresh_run(bench, 3), 3, ~0ULL);
  stash_to(crossing, 3);
  bench.io[1]->submit(crossing);
  expected[3].dropped += 3;
  answer_offers(bench.agents[1], Offer::ACCEPT);
  IoBurst placed = write_lines(bench, 2, fresh_run(bench, 2), 2, ~0ULL);
  stash_to(placed, 1);
  bench.io[0]->submit(placed);
  expected[0].placed += 2;
  if (!settle_all(bench, "write stash bursts")) return false;
  uint64_t failing = fresh_line(bench, 52);
  IoBurst failed = write_lines(bench, 3, failing, 1, partial_strobe(random));
  stash_to(failed, 1);
  bench.memory.inject_read_error(pa(bench, failing), AXI_SLVERR);
  bench.io[0]->submit(failed);
  expected[0].dropped++;
  if (!settle_all(bench, "a partial write stash whose read fails")) return false;

  // Writes to the counters are ignored
  for (uint32_t base : {REG_STASH_PLACED, REG_STASH_DECLINED, REG_STASH_DROPPED}) bench.apb_write(base + 4, 0x1234);

  for (int partition = 0; partition < PARTITIONS; partition++) {
    StashCounts counts = read_counts(bench, partition);
    const StashCounts& want = expected[partition];
    if (counts.placed != want.placed || counts.declined != want.declined || counts.dropped != want.dropped)
      checker().error("partition %d counted %ld placed, %ld declined and %ld dropped, expected %ld, %ld and %ld",
                      partition, counts.placed, counts.declined, counts.dropped, want.placed, want.declined,
                      want.dropped);
    printf("partition %d: STASH_PLACED %ld, STASH_DECLINED %ld, STASH_DROPPED %ld\n", partition, counts.placed,
           counts.declined, counts.dropped);
  }
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | 0xffe);
  return !checker().failed() && bench.drain();
}

// I/O WRITE-STASH STREAM
// One port streams 16-line write stashes of whole idle lines under four IDs, each burst to the next agent in turn,
// against a 120-cycle memory with no backpressure and BREADY always high. The rate is an informative figure with no
// target. Every stashed line is read back through a port and checked against the reference.
bool io_stash_stream(Testbench& bench, const Options& options) {
  constexpr int burst_lines = 16;
  constexpr size_t bursts_open = 16;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 120);
  bench.reset();
  if (!open_ports(bench)) return false;
  keep_stashes(bench);
  for (Agent* agent : bench.agents) answer_offers(agent, Offer::RULES);
  IoMaster* port = bench.io[0];
  port->ready_chance = 1.0;

  long written = 0, requested = 0;
  std::vector<uint64_t> firsts;
  auto reference_done = port->on_write_done;
  port->on_write_done = [&](int number, const std::map<uint64_t, std::pair<uint64_t, LineData>>& done) {
    written += long(done.size());
    reference_done(number, done);
  };
  unsigned next = 0;
  auto feed = [&] {
    while (port->busy() < bursts_open) {
      uint64_t first = fresh_run(bench, burst_lines);
      firsts.push_back(first);
      IoBurst burst = write_lines(bench, next % 4, first, burst_lines, ~0ULL);
      stash_to(burst, next % unsigned(AGENTS));
      port->submit(burst);
      next++;
      requested += burst_lines;
    }
  };
  auto run_fed = [&](uint64_t cycles) {
    for (uint64_t cycle = 0; cycle < cycles && !checker().failed(); cycle++) {
      feed();
      bench.cycle();
    }
    return !checker().failed();
  };

  const uint64_t window = options.cycles ? options.cycles : 10000;
  feed();
  if (!bench.run_until([&] { return port->aw_taken > 0; }, 2000, "the first address of the write-stash stream") ||
      !run_fed(1000))
    return false;
  const long start_count = written;
  if (!run_fed(window)) return false;
  printf("I/O write-stash stream on one port: %.3f lines per cycle over a window of %llu cycles (%ld lines)\n",
         double(written - start_count) / double(window), (unsigned long long)window, written - start_count);
  if (written == start_count) checker().error("no line of the write-stash stream was done in the window");
  if (!bench.run_until([&] { return port->busy() == 0; }, 20000, "the write-stash stream draining")) return false;
  port->on_write_done = reference_done;
  if (written != requested) checker().error("%ld of the %ld lines written were answered", written, requested);
  StashCounts counts = read_counts(bench, 0);
  printf("stashes placed %ld, declined %ld, dropped %ld (%ld for no free way)\n", counts.placed, counts.declined,
         counts.dropped, bench.reference().stash_reason("no free way"));
  if (!bench.check_stash_counters()) return false;
  if (counts.placed + counts.declined + counts.dropped != requested)
    checker().error("the stash counters add up to %ld, expected one per line (%ld)",
                    counts.placed + counts.declined + counts.dropped, requested);
  if (checker().failed()) return false;

  // Every stashed line read back, from the targets' caches or from memory
  for (size_t burst = 0; burst < firsts.size(); burst++) {
    IoBurst read;
    read.id = unsigned(burst % 4);
    read.addr = pa(bench, firsts[burst]);
    read.len = burst_lines - 1;
    port->submit(read);
  }
  if (!bench.run_until([&] { return ports_idle(bench); }, 40 * firsts.size() * burst_lines,
                       "reading back the stashed lines"))
    return false;
  printf("read back %ld stashed lines\n", requested);
  return bench.drain();
}

}  // namespace rb
