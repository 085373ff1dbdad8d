#include "bi_cases.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// HELPERS
// New lines, each used once, in a given set or going round the sets
class Lines {
 public:
  explicit Lines(Random& random) : random_(random) {}
  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = random_.next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
      if (used_.insert(line).second) return line;
    }
  }
  uint64_t next() { return in_set(unsigned(set_++ % FILTER_SETS)); }

 private:
  Random& random_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

uint64_t bit(int agent) { return 1ULL << agent; }

// Measured figures use a window of at least 10,000 cycles, whatever the build's run length
constexpr uint64_t MEASURE_WINDOW = 10000;

void fixed_memory(Testbench& bench, int latency) {
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = latency;
}

bool memory_quiet(Testbench& bench) {
  return bench.run_until([&] { return bench.memory.outstanding() == 0; }, 2000, "memory writes finishing");
}

// Memory reads and write responses per line, counted beside the reference's own hooks
class MemoryWatch {
 public:
  explicit MemoryWatch(Testbench& bench)
      : bench_(bench), read_(bench.memory.on_read_accept), write_(bench.memory.on_write_response) {
    bench.memory.on_read_accept = [this](uint64_t pa) {
      read_(pa);
      reads[line_of(pa)]++;
    };
    bench.memory.on_write_response = [this](uint64_t pa, bool error) {
      write_(pa, error);
      writes[line_of(pa)]++;
    };
  }
  ~MemoryWatch() {
    bench_.memory.on_read_accept = read_;
    bench_.memory.on_write_response = write_;
  }
  std::map<uint64_t, long> reads, writes;

 private:
  Testbench& bench_;
  std::function<void(uint64_t)> read_;
  std::function<void(uint64_t, bool)> write_;
};

// Back-invalidation snoops, told apart from a tracker's snoops by their HTID
struct BiWatch {
  bool seen = false;
  uint64_t line = 0;     // first victim since arm()
  uint64_t cycle = 0;    // its first snoop
  uint64_t targets = 0;  // agents snooped for it
  long snoops = 0;

  void arm() {
    seen = false;
    targets = 0;
  }
};

void watch_bi(Testbench& bench, BiWatch& watch) {
  bench.on_snoop = [&bench, &watch](const SnpFlit& flit) {
    if (flit.htid < unsigned(TRACKERS)) return;
    if (flit.htid >= unsigned(TRACKERS + BI_ENTRIES))
      checker().error("snoop with HTID %u, past the last back-invalidation entry", flit.htid);
    uint64_t line = line_of(flit.addr << OFFSET_W);
    watch.snoops++;
    if (!watch.seen) {
      watch.seen = true;
      watch.line = line;
      watch.cycle = bench.now();
    }
    if (line == watch.line) watch.targets |= bit(int(flit.tgt));
  };
}

// TRACKER CENSUS
// RSP in is held, so no CompAck reaches the home and every tracker that starts stays live. Misses to sets with free
// ways then draw one CompData for each tracker that a new request can take, so a tracker lost earlier shows as one
// CompData fewer.
bool tracker_census(Testbench& bench, Lines& lines, unsigned first_set, unsigned sets, long& count) {
  const int per_agent = TRACKERS / AGENTS + RESERVED_CREDITS;

  // Every close must have reached the home and its tracker drained, or the census counts that tracker as lost
  if (!bench.run_until([&] { return bench.quiet(); }, 10000, "the slice going quiet before the census") ||
      !bench.run(50))
    return false;
  const long start = bench.comp_data;
  unsigned next = 0;
  bench.hold_rsp_in(true);
  for (Agent* agent : bench.agents)
    for (int i = 0; i < per_agent; i++)
      agent->enqueue(QueuedRequest{lines.in_set(first_set + next++ % sets), false, ReqOp::READ_SHARED});
  long seen = -1;
  uint64_t changed = bench.now();
  bool steady = bench.run_until(
      [&] {
        if (bench.comp_data != seen) {
          seen = bench.comp_data;
          changed = bench.now();
        }
        return bench.now() - changed >= 400;
      },
      10000, "the tracker census settling");
  count = bench.comp_data - start;
  bench.hold_rsp_in(false);
  return steady && settle(bench, "the census requests", 10000);
}

bool census_unchanged(long before, long after) {
  printf("tracker census: %ld trackers taken before the cases, %ld after\n", before, after);
  if (after != before)
    checker().error("%ld trackers could be taken after the cases against %ld before, so trackers were lost", after,
                    before);
  return !checker().failed();
}

// PARTITION CONFLICT
// Partition A's agents miss on new lines of one filter set, so A's trackers park waiting for ways while partition B
// runs misses spread over the filter
struct ConflictResult {
  long a_lines = 0, b_lines = 0, b_demand = 0;
  double share = 0, bound = 0;
};

bool conflict_run(Testbench& bench, Lines& lines, bool b_saturated, double b_rate, uint64_t window,
                  ConflictResult& result) {
  const int b_first = AGENTS - AGENTS / 4;
  const unsigned conflict_set = 7;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 120);
  bench.reset();
  for (int word = 0; word < (AGENTS + 7) / 8; word++) {
    uint32_t map = 0;
    for (int k = 0; k < 8; k++)
      if (8 * word + k >= b_first) map |= 1u << (4 * k);
    bench.apb_write(0x080 + 4 * word, map);
  }
  bench.apb_write(0x040, 3);
  bench.apb_write(0x044, 1);
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 8;
  }

  auto spread_line = [&] {
    for (;;) {
      uint64_t line = lines.next();
      if (set_of(line) != conflict_set) return line;
    }
  };
  auto feed = [&](bool count) {
    for (int a = 0; a < AGENTS; a++) {
      Agent* agent = bench.agents[a];
      if (a < b_first) {
        while (agent->backlog.size() < 4)
          agent->backlog.push_back(QueuedRequest{lines.in_set(conflict_set), false, ReqOp::READ_SHARED});
      } else if (b_saturated) {
        while (agent->backlog.size() < 4)
          agent->backlog.push_back(QueuedRequest{spread_line(), false, ReqOp::READ_SHARED});
      } else if (bench.random().chance(b_rate / (AGENTS - b_first))) {
        agent->backlog.push_back(QueuedRequest{spread_line(), false, ReqOp::READ_SHARED});
        if (count) result.b_demand++;
      }
    }
  };

  // The window opens 1,000 cycles after the first request
  uint64_t first = 0;
  while (!checker().failed() && (first == 0 || bench.now() < first + 1000)) {
    feed(false);
    bench.cycle();
    if (first == 0)
      for (Agent* agent : bench.agents)
        if (agent->issued) first = bench.now();
    if (bench.now() > bench.reset_done + SWEEP_CYCLES + 2000 && first == 0) {
      checker().error("no request issued after reset");
      return false;
    }
  }
  std::vector<long> before;
  for (Agent* agent : bench.agents) before.push_back(agent->completed);
  for (uint64_t i = 0; i < window && !checker().failed(); i++) {
    feed(true);
    bench.cycle();
  }
  if (checker().failed()) return false;
  for (Agent* agent : bench.agents) {
    long done = agent->completed - before[agent->id()];
    (agent->id() < b_first ? result.a_lines : result.b_lines) += done;
  }
  result.share = 0.25 * double(result.a_lines + result.b_lines);
  result.bound = b_saturated ? result.share : std::min(result.share, double(result.b_demand));
  printf("partition conflict, B %s: A %ld lines (%.3f per cycle), B %ld lines (%.3f per cycle), B demand %s, "
         "B share %.0f, bound %.0f, B at %.0f%% of its bound\n",
         b_saturated ? "saturated" : "below its share", result.a_lines, double(result.a_lines) / double(window),
         result.b_lines, double(result.b_lines) / double(window),
         b_saturated ? "unlimited" : std::to_string(result.b_demand).c_str(), result.share, result.bound,
         result.bound > 0 ? 100.0 * double(result.b_lines) / result.bound : 100.0);
  if (result.a_lines == 0) checker().error("partition A completed nothing, so the window saw no conflict misses");
  if (double(result.b_lines) < 0.9 * result.bound)
    checker().error("partition B completed %ld lines, below 90%% of %.0f", result.b_lines, result.bound);
  return !checker().failed() && bench.drain(100000);
}

// VICTIM SETS
// Every line of a full set is set up the same way, so whichever way is taken as the victim, the case is the same.
// Way w's line is owned by agent w and, where a sharer is wanted, shared by agent FILTER_WAYS + w.
struct FilledSet {
  std::vector<uint64_t> lines;
  std::vector<LineData> data;
};

int owner_of(int way) { return way; }
int sharer_of(int way) { return FILTER_WAYS + way; }

bool make_dirty(Testbench& bench, const FilledSet& filled) {
  for (int way = 0; way < FILTER_WAYS; way++) {
    Agent* owner = bench.agents[owner_of(way)];
    owner->lines = {filled.lines[way]};
    owner->config.store_rate = 1.0;
  }
  bool stored = bench.run_until(
      [&] {
        for (int way = 0; way < FILTER_WAYS; way++)
          if (bench.agents[owner_of(way)]->state(filled.lines[way]) != Moesi::M) return false;
        return true;
      },
      200, "stores to every line of the set");
  for (int way = 0; way < FILTER_WAYS; way++) {
    bench.agents[owner_of(way)]->config.store_rate = 0;
    bench.agents[owner_of(way)]->lines.clear();
  }
  return stored;
}

// Owners take the lines unique, and with dirty set they store to them. With shared set a second agent then reads
// each line, which leaves the owner in O.
bool fill_set(Testbench& bench, Lines& lines, unsigned set, bool dirty, bool shared, FilledSet& filled) {
  filled.lines.clear();
  filled.data.assign(FILTER_WAYS, LineData{});
  for (int way = 0; way < FILTER_WAYS; way++) {
    filled.lines.push_back(lines.in_set(set));
    bench.agents[owner_of(way)]->enqueue(
        QueuedRequest{filled.lines[way], false, dirty ? ReqOp::READ_UNIQUE : ReqOp::READ_SHARED});
  }
  if (!settle(bench, "the owners' reads")) return false;
  if (dirty && !make_dirty(bench, filled)) return false;
  for (int way = 0; way < FILTER_WAYS; way++) filled.data[way] = bench.reference().coherent(filled.lines[way]);
  if (!shared) return true;
  for (int way = 0; way < FILTER_WAYS; way++)
    bench.agents[sharer_of(way)]->enqueue(QueuedRequest{filled.lines[way], false, ReqOp::READ_SHARED});
  if (!settle(bench, "the sharers' reads")) return false;
  for (int way = 0; way < FILTER_WAYS; way++) {
    if (!expect_state(bench.agents[owner_of(way)], filled.lines[way], dirty ? Moesi::O : Moesi::S, "set filled") ||
        !expect_state(bench.agents[sharer_of(way)], filled.lines[way], Moesi::S, "set filled"))
      return false;
  }
  return true;
}

// A miss to a new line of the full set, which must back-invalidate one of the set's lines
bool evict_one(Testbench& bench, Lines& lines, BiWatch& watch, unsigned set, Agent* requester,
               const FilledSet& filled, int& way) {
  watch.arm();
  requester->enqueue(QueuedRequest{lines.in_set(set), false, ReqOp::READ_SHARED});
  if (!bench.run_until([&] { return watch.seen; }, 1000, "a back-invalidation for the miss to a full set"))
    return false;
  auto found = std::find(filled.lines.begin(), filled.lines.end(), watch.line);
  if (found == filled.lines.end()) {
    checker().error("back-invalidation of line %010llx, which is not in the full set %u",
                    (unsigned long long)watch.line, set);
    return false;
  }
  way = int(found - filled.lines.begin());
  return true;
}

bool run_to(Testbench& bench, uint64_t cycle) { return bench.now() >= cycle || bench.run(cycle - bench.now()); }

enum class VictimCase { OTHER_READ, SHARER_UPGRADE, OWNER_UPGRADE, OTHER_AND_SHARER };

const char* describe(VictimCase kind) {
  switch (kind) {
    case VictimCase::OTHER_READ: return "ReadShared from another agent";
    case VictimCase::SHARER_UPGRADE: return "CleanUnique from the sharer";
    case VictimCase::OWNER_UPGRADE: return "CleanUnique from the owner";
    case VictimCase::OTHER_AND_SHARER: return "ReadUnique from another agent, then CleanUnique from the sharer";
  }
  return "?";
}

}  // namespace

bool partition_conflict(Testbench& bench, const Options& options) {
  Lines lines(bench.random());
  const uint64_t window = std::max<uint64_t>(options.cycles, MEASURE_WINDOW);
  ConflictResult saturated, below;
  if (!conflict_run(bench, lines, true, 0, window, saturated)) return false;

  // B's share is a quarter of A and B together, so a demand under a third of A's rate stays below it
  const double a_rate = double(saturated.a_lines) / double(window);
  return conflict_run(bench, lines, false, 0.5 * a_rate / 3, window, below);
}

// Once the filter is full, every miss to a new line takes a victim, so each line costs a back-invalidation
bool evict_stream(Testbench& bench, const Options& options) {
  Lines lines(bench.random());
  BiWatch watch;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 120);
  bench.reset();
  watch_bi(bench, watch);
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
  }

  // Fill every way of every set
  const int capacity = FILTER_SETS * FILTER_WAYS;
  for (int k = 0; k < capacity; k++)
    bench.agents[k % AGENTS]->backlog.push_back(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});
  if (!bench.run_until([&] { return agents_idle(bench); }, 40L * capacity, "filling the filter")) return false;
  std::vector<int> load = bench.reference().filter_load();
  for (unsigned set = 0; set < unsigned(FILTER_SETS); set++)
    if (load[set] != FILTER_WAYS) {
      checker().error("set %u holds %d lines after the fill, expected %d", set, load[set], FILTER_WAYS);
      return false;
    }
  if (watch.snoops) checker().error("%ld back-invalidation snoops while the filter was filling", watch.snoops);

  // Stream of misses to new lines, going round the sets
  auto feed = [&] {
    for (Agent* agent : bench.agents)
      while (agent->backlog.size() < 8)
        agent->backlog.push_back(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});
  };
  const uint64_t window = std::max<uint64_t>(options.cycles, MEASURE_WINDOW);
  for (int i = 0; i < 1000 && !checker().failed(); i++) {
    feed();
    bench.cycle();
  }
  const long start = bench.comp_data, snoops = watch.snoops, occupancy = bench.memory.read_occupancy;
  const long accepted = bench.requests_accepted;
  long open = 0;
  for (uint64_t i = 0; i < window && !checker().failed(); i++) {
    feed();
    bench.cycle();
    open += bench.reference().outstanding();
  }
  if (checker().failed()) return false;
  const long lines_done = bench.comp_data - start, invalidations = watch.snoops - snoops;
  const double rate = double(lines_done) / double(window);
  printf("evict stream: %.3f lines per cycle against the 0.50 limit, %ld lines and %ld back-invalidation snoops in "
         "%llu cycles\n",
         rate, lines_done, invalidations, (unsigned long long)window);
  printf("requests accepted: %.3f per cycle, credited requests open: mean %.1f, memory reads outstanding: mean %.1f\n",
         double(bench.requests_accepted - accepted) / double(window), double(open) / double(window),
         double(bench.memory.read_occupancy - occupancy) / double(window));

  // Each line of the full filter has one holder, so every miss costs exactly one back-invalidation snoop
  const long slack = TRACKERS + BI_ENTRIES;
  if (invalidations < lines_done - slack || invalidations > lines_done + slack)
    checker().error("%ld back-invalidation snoops for %ld misses, so not every miss evicted", invalidations,
                    lines_done);
  load = bench.reference().filter_load();
  for (unsigned set = 0; set < unsigned(FILTER_SETS); set++)
    if (load[set] < FILTER_WAYS) {
      checker().error("set %u holds %d lines at the end of the window, so the filter was not full", set, load[set]);
      break;
    }
  if (rate < 0.5) checker().error("evict stream %.3f lines per cycle is below 0.50", rate);
  if (checker().failed()) return false;
  return bench.drain(100000);
}

// Requests for a victim line while its back-invalidation runs. Each links behind the BI entry and is served from
// state I in arrival order, with memory data that holds the owner's dirty data.
bool victim_request(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < 2 * FILTER_WAYS) {
    checker().error("victim_request needs %d agents, the build has %d", 2 * FILTER_WAYS, AGENTS);
    return false;
  }
  const int snoop_latency = 12;
  MeshConfig mesh = MeshConfig::plain(4);
  mesh.snp.latency = snoop_latency;
  bench.configure(mesh);
  fixed_memory(bench, 20);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench.random());
  MemoryWatch memory(bench);
  BiWatch watch;
  watch_bi(bench, watch);
  const unsigned census_sets = FILTER_SETS / 2;
  long census_before = 0, census_after = 0;
  if (!tracker_census(bench, lines, census_sets, census_sets, census_before)) return false;

  const VictimCase kinds[] = {VictimCase::OTHER_READ, VictimCase::SHARER_UPGRADE, VictimCase::OWNER_UPGRADE,
                              VictimCase::OTHER_AND_SHARER};
  const int delays[] = {0, 3, 6, 9, 16, 30};
  int round = 0, crossed = 0;
  for (int delay : delays) {
    for (VictimCase kind : kinds) {
      const unsigned set = unsigned(11 + 37 * round) % census_sets;
      FilledSet filled;
      if (!fill_set(bench, lines, set, true, true, filled)) return false;
      int way = 0;
      if (!evict_one(bench, lines, watch, set, bench.agents[(3 * round + 1) % AGENTS], filled, way)) return false;
      const uint64_t victim = filled.lines[way];
      const uint64_t snooped = watch.cycle;
      Agent* owner = bench.agents[owner_of(way)];
      Agent* sharer = bench.agents[sharer_of(way)];
      Agent* other = bench.agents[(owner_of(way) + 1 + round % (FILTER_WAYS - 2)) % AGENTS];
      const long reads = memory.reads[victim];
      const long mark = next_request(bench);

      if (!run_to(bench, snooped + uint64_t(delay))) return false;
      std::vector<Agent*> requesters;
      switch (kind) {
        case VictimCase::OTHER_READ:
          requesters = {other};
          other->enqueue(QueuedRequest{victim, false, ReqOp::READ_SHARED});
          break;
        case VictimCase::SHARER_UPGRADE:
          requesters = {sharer};
          sharer->enqueue(QueuedRequest{victim, false, ReqOp::CLEAN_UNIQUE});
          break;
        case VictimCase::OWNER_UPGRADE:
          requesters = {owner};
          owner->enqueue(QueuedRequest{victim, false, ReqOp::CLEAN_UNIQUE});
          break;
        case VictimCase::OTHER_AND_SHARER:
          requesters = {other, sharer};
          other->enqueue(QueuedRequest{victim, false, ReqOp::READ_UNIQUE});
          if (!bench.run(1)) return false;
          sharer->enqueue(QueuedRequest{victim, false, ReqOp::CLEAN_UNIQUE});
          break;
      }
      if (!settle(bench, "requests for the victim line", 5000)) return false;

      if (watch.targets != (bit(owner->id()) | bit(sharer->id())))
        checker().error("round %d: back-invalidation of line %010llx snooped agents %016llx, expected %d and %d", round,
                        (unsigned long long)victim, (unsigned long long)watch.targets, owner->id(), sharer->id());
      const RefRequest* first = nullptr;
      const RefRequest* last = nullptr;
      for (Agent* agent : requesters) {
        const RefRequest* request = find_request(bench, mark, agent->id(), victim);
        if (!request || !request->completed) {
          checker().error("round %d: %s never completed", round, describe(kind));
          return false;
        }
        if (!first || request->arrival < first->arrival) first = request;
        if (!last || request->arrival > last->arrival) last = request;
      }

      // The holders' answers reach the home no earlier than this
      if (first->arrival < snooped + uint64_t(snoop_latency) + 1 + 4) crossed++;
      if (memory.reads[victim] == reads)
        checker().error("round %d: line %010llx was served with no memory read after its back-invalidation", round,
                        (unsigned long long)victim);

      // The first request is served from I and the second, if any, takes the line from the first
      for (Agent* agent : {owner, sharer, other})
        if (!expect_state(agent, victim, agent->id() == last->agent ? Moesi::E : Moesi::I, describe(kind)))
          return false;
      if (!memory_holds(bench, victim, filled.data[way], "after the back-invalidation")) return false;
      printf("round %2d, %s %d cycles after the first BI snoop: served %llu cycles after it arrived\n", round,
             describe(kind), delay, (unsigned long long)(last->completion - first->arrival));
      round++;
    }
  }
  printf("requests that reached the home before the holders' answers: %d of %d\n", crossed, round);
  if (crossed == 0) checker().error("no request reached the home while the back-invalidation waited for its answers");
  if (!tracker_census(bench, lines, census_sets, census_sets, census_after)) return false;
  if (!census_unchanged(census_before, census_after)) return false;
  bench.on_snoop = nullptr;
  return bench.drain();
}

// A victim's holder sends a WriteBack (from M) or an Evict (from E) that crosses the back-invalidation's SnpUnique.
// The snoop removed the holder's bit, so the request is answered with Comp(I) and no DataPull, and only the BI
// writes the dirty data to memory.
bool victim_writeback(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 1) {
    checker().error("victim_writeback needs %d agents, the build has %d", FILTER_WAYS + 1, AGENTS);
    return false;
  }
  const int snoop_latency = 12;
  MeshConfig mesh = MeshConfig::plain(4);
  mesh.snp.latency = snoop_latency;
  bench.configure(mesh);
  fixed_memory(bench, 20);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench.random());
  MemoryWatch memory(bench);
  BiWatch watch;
  watch_bi(bench, watch);
  const unsigned census_sets = FILTER_SETS / 2;
  long census_before = 0, census_after = 0;
  if (!tracker_census(bench, lines, census_sets, census_sets, census_before)) return false;

  int round = 0;
  for (ReqOp op : {ReqOp::WRITE_BACK, ReqOp::EVICT}) {
    const bool dirty = op == ReqOp::WRITE_BACK;
    for (int delay : {0, 2, 4, 6, 8}) {
      const unsigned set = unsigned(5 + 41 * round) % census_sets;
      FilledSet filled;
      if (!fill_set(bench, lines, set, dirty, false, filled)) return false;
      int way = 0;
      Agent* requester = bench.agents[FILTER_WAYS + round % (AGENTS - FILTER_WAYS)];
      if (!evict_one(bench, lines, watch, set, requester, filled, way)) return false;
      const uint64_t victim = filled.lines[way];
      Agent* owner = bench.agents[owner_of(way)];
      const long writes = memory.writes[victim];
      const long mark = next_request(bench);

      if (!run_to(bench, watch.cycle + uint64_t(delay))) return false;
      owner->enqueue(QueuedRequest{victim, false, op});
      if (!settle(bench, "the crossing request", 5000)) return false;
      if (!memory_quiet(bench)) return false;

      const RefRequest* request = find_request(bench, mark, owner->id(), victim);
      if (!request || !request->completed) {
        checker().error("round %d: %s of the victim line never completed", round, name(op));
        return false;
      }
      if (request->sent >= watch.cycle + uint64_t(snoop_latency)) {
        checker().error("round %d: %s left agent %d after the SnpUnique reached it, so it did not cross", round,
                        name(op), owner->id());
        return false;
      }
      if (watch.targets != bit(owner->id()))
        checker().error("round %d: back-invalidation snooped agents %016llx, expected agent %d alone", round,
                        (unsigned long long)watch.targets, owner->id());
      if (!expect_state(owner, victim, Moesi::I, "after the crossing")) return false;
      if (!memory_holds(bench, victim, filled.data[way], "after the crossing")) return false;
      const long written = memory.writes[victim] - writes;
      if (written != (dirty ? 1 : 0))
        checker().error("round %d: %ld memory writes of the victim line, expected %d", round, written, dirty ? 1 : 0);
      printf("round %d, %s %d cycles after the BI snoop: answered, %ld memory write\n", round, name(op), delay,
             written);
      round++;
    }
  }
  if (!tracker_census(bench, lines, census_sets, census_sets, census_after)) return false;
  if (!census_unchanged(census_before, census_after)) return false;
  bench.on_snoop = nullptr;
  return bench.drain();
}

// Every set of the filter is full and every tracker is live on a hit whose CompAck is slow, while misses to other
// sets queue behind the hits. Each miss needs a victim, a BI entry and a handover tracker, and all must complete.
bool full_filter(Testbench& bench, const Options& options) {
  (void)options;
  const int ack_latency = 400;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 40);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench.random());
  BiWatch watch;
  watch_bi(bench, watch);

  // Fill every way of every set, each line held by one agent in E
  const int capacity = FILTER_SETS * FILTER_WAYS;
  std::vector<std::vector<uint64_t>> held(AGENTS);
  for (Agent* agent : bench.agents) agent->config.queue_limit = 16;
  for (int k = 0; k < capacity; k++) {
    uint64_t line = lines.next();
    held[k % AGENTS].push_back(line);
    bench.agents[k % AGENTS]->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, 40L * capacity, "filling the filter")) return false;
  std::vector<int> load = bench.reference().filter_load();
  for (unsigned set = 0; set < unsigned(FILTER_SETS); set++)
    if (load[set] != FILTER_WAYS) {
      checker().error("set %u holds %d lines after the fill, expected %d", set, load[set], FILTER_WAYS);
      return false;
    }

  // Hits on lines of the lower half of the sets, each read from the agent above the holder
  MeshConfig slow = MeshConfig::plain(4);
  slow.rsp_in.latency = ack_latency;
  bench.configure(slow);
  const long mark = next_request(bench);
  const int hits_per_agent = 2 * TRACKERS / AGENTS + 1;
  std::vector<std::pair<Agent*, uint64_t>> hits, misses;
  for (Agent* agent : bench.agents) {
    const std::vector<uint64_t>& other = held[(agent->id() + AGENTS - 1) % AGENTS];
    int taken = 0;
    for (uint64_t line : other)
      if (set_of(line) < unsigned(FILTER_SETS / 2) && taken < hits_per_agent) {
        hits.push_back({agent, line});
        agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
        taken++;
      }
  }

  // Trackers on hits answered while CompAcks were slow, whose CompAck has not yet reached the home
  int most_live = 0;
  uint64_t slow_until = UINT64_MAX;
  auto sample = [&] {
    int live = 0;
    for (long id = mark; const RefRequest* request = bench.reference().request(id); id++)
      if (request->completed && set_of(request->line) < unsigned(FILTER_SETS / 2) &&
          request->completion < slow_until && bench.now() < request->completion + 1 + uint64_t(ack_latency))
        live++;
    most_live = std::max(most_live, live);
  };
  for (int i = 0; i < 100 && !checker().failed(); i++) {
    bench.cycle();
    sample();
  }

  // Misses to new lines of the upper half, which queue behind the hits
  const long snoops = watch.snoops;
  unsigned next = unsigned(FILTER_SETS / 2);
  for (Agent* agent : bench.agents)
    for (int i = 0; i < 2; i++) {
      uint64_t line = lines.in_set(next);
      next = next + 1 < unsigned(FILTER_SETS) ? next + 1 : unsigned(FILTER_SETS / 2);
      misses.push_back({agent, line});
      agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    }
  for (int i = 0; i < 50 && !checker().failed(); i++) {
    bench.cycle();
    sample();
  }
  long early = 0;
  for (auto& [agent, line] : misses) early += agent->state(line) != Moesi::I;
  bench.configure(MeshConfig::plain(4));
  slow_until = bench.now();
  if (!bench.run_until(
          [&] {
            sample();
            return agents_idle(bench);
          },
          40000, "hits and misses on the full filter"))
    return false;

  printf("full filter: %d trackers live on hits at most (%d trackers), %zu hits, %zu misses, %ld misses served "
         "while the hits held the trackers, %ld back-invalidation snoops\n",
         most_live, TRACKERS, hits.size(), misses.size(), early, watch.snoops - snoops);
  if (most_live < TRACKERS - 1)
    checker().error("at most %d trackers were live on hits at once, so the pool was never taken whole", most_live);
  for (auto& [agent, line] : hits)
    if (!expect_state(agent, line, Moesi::S, "after the hits")) return false;
  for (auto& [agent, line] : misses)
    if (!expect_state(agent, line, Moesi::E, "after the misses")) return false;
  if (watch.snoops - snoops < long(misses.size()))
    checker().error("%ld back-invalidation snoops for %zu misses to full sets", watch.snoops - snoops, misses.size());
  bench.on_snoop = nullptr;
  return !checker().failed() && bench.drain();
}

}  // namespace rb
