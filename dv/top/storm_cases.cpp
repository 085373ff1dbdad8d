#include "storm_cases.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// WINDOW AND THRESHOLDS
// The window is at least this long, whatever the build's run length
constexpr uint64_t STORM_WINDOW = 15000;
constexpr uint64_t WARM_UP = 1000;

// Every read to a line held by another agent sends at least one snoop, and the filter-hit target asks for 0.9 such
// reads per cycle. Fills, stashes and write stashes bring in more RSP flits than they send snoops, and RSP in also
// carries one flit per cycle, so we ask for a snoop flit in two thirds of that figure's cycles.
constexpr double SNOOP_SHARE_MIN = 0.6;

// Four fillers with four reserved credits each finish about one fill per 10 cycles against the random memory
// model, and the feeder keeps 16 StashOnce requests open. We ask for a fifth of that many back-invalidations and
// offers, and for half as many stashes placed as offers.
constexpr uint64_t CYCLES_PER_BI = 50;
constexpr uint64_t CYCLES_PER_OFFER = 50;
constexpr uint64_t CYCLES_PER_PLACED = 100;

// TRAFFIC SHAPE
constexpr int FILL_SETS = 4;
constexpr int GRANULES = 8;     // shared by readers and StashOnce
constexpr int IO_GRANULES = 2;  // write stashes only
constexpr int GRANULE_LINES = 1 << (SLICE_LSB - OFFSET_W);
constexpr int SET_BLOCKS = FILTER_SETS / GRANULE_LINES;  // a granule covers one block of sets
constexpr size_t STASHES_OPEN = 16;
constexpr size_t PORT_BURSTS = 2;
constexpr int BURST_LINES_MAX = 4;
constexpr int ROLE_AGENTS = 4;
constexpr int READERS_MIN = 8;

struct Roles {
  std::vector<Agent*> readers, fillers, stashers, targets, io_targets;
};

// A StashOnce from the feeder until its offer, or until it is seen to have ended without one
struct FedStash {
  Agent* requester = nullptr;
  Agent* target = nullptr;
  ReqOp op = ReqOp::STASH_ONCE_SHARED;
  uint64_t arrival = 0;  // 0 until the home takes it
};

struct Figures {
  long snoop_cycles = 0;
  long snoop_run = 0, snoop_run_max = 0;  // back-to-back SNP flits
  uint64_t last_snoop = 0;
  long bi_sent = 0, bi_answered = 0;
  long fill_requests = 0;
  long offers = 0, io_offers = 0, accepted = 0, declined = 0, placed = 0;
  long stash_requests = 0;
  long requests = 0;
  long rsp_in = 0, comp_acks = 0, snoop_answers = 0, failed_forwards = 0;
};

// Hooks on the bench that point into this test's locals, cleared on every way out
class Hooks {
 public:
  explicit Hooks(Testbench& bench) : bench_(bench) {
    for (IoMaster* port : bench.io) burst_done_.push_back(port->on_burst_done);
  }
  ~Hooks() {
    bench_.on_snoop = nullptr;
    bench_.on_request = nullptr;
    bench_.on_rsp_in = nullptr;
    bench_.on_dat_in = nullptr;
    for (size_t port = 0; port < bench_.io.size(); port++) bench_.io[port]->on_burst_done = burst_done_[port];
  }

 private:
  Testbench& bench_;
  std::vector<std::function<void(int, const IoBurst&)>> burst_done_;
};

bool bi_htid(unsigned htid) { return htid >= unsigned(TRACKERS); }

uint64_t random_tag(Random& random) { return random.next() & ((1ULL << (LINE_W - SET_W)) - 1); }

template <class T>
const T& pick(Random& random, const std::vector<T>& items) {
  return items[size_t(random.range(0, long(items.size()) - 1))];
}

bool is_read(ReqOp op) { return op == ReqOp::READ_SHARED || op == ReqOp::READ_UNIQUE; }

// Reads at full rate, with no upgrade, writeback or eviction
AgentConfig reader_config(int weight_read_shared, int weight_read_unique) {
  AgentConfig config;
  config.request_rate = 1.0;
  config.queue_limit = 16;
  config.weight_read_shared = weight_read_shared;
  config.weight_read_unique = weight_read_unique;
  config.weight_clean_unique = 0;
  config.weight_write_back = 0;
  config.weight_evict = 0;
  return config;
}

void make_stash_target(Agent* agent, int stash_room, double release_rate) {
  agent->lines.clear();
  agent->config = AgentConfig();
  agent->config.decline_rate = 0.1;
  agent->config.stash_room = stash_room;
  agent->config.stash_release_rate = release_rate;
  agent->offer_policy = OfferPolicy::RANDOM;
}

uint64_t partial_strobe(Random& random) {
  uint64_t strobe = random.next();
  if (strobe == 0 || strobe == ~0ULL) strobe = 0x0f0f0f0f0f0f0f0fULL;
  return strobe;
}

}  // namespace

// SNOOP STORM
// Readers stream ReadShared and ReadUnique over a shared pool, so that nearly every decision snoops. Fillers keep
// four filter sets full with lines of their own, so every fill takes a victim with one holder. A feeder keeps
// StashOnce requests open from four stashers to four targets over the pool. The I/O ports write-stash into lines of
// their own, because the reference model needs each I/O request to be alone on its line, and their targets keep
// every stashed line, so that no agent request meets a burst.
bool snoop_storm(Testbench& bench, const Options& options) {
  if (AGENTS < 5 * ROLE_AGENTS + READERS_MIN || SET_BLOCKS < 2) {
    checker().error("snoop_storm needs %d agents and %d filter sets, the build has %d and %d",
                    5 * ROLE_AGENTS + READERS_MIN, 2 * GRANULE_LINES, AGENTS, FILTER_SETS);
    return false;
  }
  Random& random = bench.random();
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  Hooks hooks(bench);
  Reference& reference = bench.reference();
  reference.age_limit = bench.watchdog;

  // Roles
  Roles roles;
  for (Agent* agent : bench.agents) {
    int id = agent->id();
    if (id >= AGENTS - ROLE_AGENTS)
      roles.targets.push_back(agent);
    else if (id >= AGENTS - 2 * ROLE_AGENTS)
      roles.io_targets.push_back(agent);
    else if (id >= AGENTS - 3 * ROLE_AGENTS)
      roles.stashers.push_back(agent);
    else if (id >= AGENTS - 4 * ROLE_AGENTS)
      roles.fillers.push_back(agent);
    else
      roles.readers.push_back(agent);
  }
  std::set<Agent*> fillers(roles.fillers.begin(), roles.fillers.end());

  // Fill sets sit in the first block of sets, and each pool granule in one of the other blocks
  std::vector<unsigned> fill_sets;
  for (int k = 0; k < FILL_SETS; k++) fill_sets.push_back(unsigned(k * (GRANULE_LINES / FILL_SETS) + 3));
  std::set<uint64_t> used;
  auto new_line = [&](unsigned set) {
    for (;;) {
      uint64_t line = (random_tag(random) << SET_W) | set;
      if (used.insert(line).second) return line;
    }
  };
  std::vector<uint64_t> granules, pool;
  for (int k = 0; k < GRANULES + IO_GRANULES; k++) {
    uint64_t block = uint64_t(1 + k % (SET_BLOCKS - 1));
    for (;;) {
      uint64_t granule = random_tag(random) * uint64_t(SET_BLOCKS) + block;
      if (std::find(granules.begin(), granules.end(), granule) != granules.end()) continue;
      granules.push_back(granule);
      break;
    }
    for (int i = 0; i < GRANULE_LINES; i++) {
      uint64_t line = granules.back() * GRANULE_LINES + uint64_t(i);
      used.insert(line);
      if (k < GRANULES) pool.push_back(line);
    }
  }
  const std::vector<uint64_t> io_granules(granules.begin() + GRANULES, granules.end());

  // Readers
  for (Agent* agent : roles.readers) {
    agent->lines = pool;
    agent->config = reader_config(2, 4);
    agent->config.store_rate = 0.05;
  }

  // Fillers hold only clean lines and never give one back, so a way frees only by a victim
  for (Agent* agent : roles.fillers) {
    agent->lines.clear();
    for (unsigned set : fill_sets)
      for (int i = 0; i < std::max(1, FILTER_WAYS / 2); i++) agent->lines.push_back(new_line(set));
    agent->config = reader_config(1, 1);
  }

  // Stashers send only what the feeder queues, and targets only give stashed lines back
  for (Agent* agent : roles.stashers) {
    agent->lines.clear();
    agent->config = AgentConfig();
  }
  for (Agent* agent : roles.targets) make_stash_target(agent, 64, 0.05);
  for (Agent* agent : roles.io_targets) make_stash_target(agent, IO_GRANULES * GRANULE_LINES, 0);

  // PORT WATCH
  Figures figures;
  bool counting = false;
  std::map<uint64_t, FedStash> fed;
  std::map<ReqOp, std::pair<long, long>> offer_waits;  // total cycles and count, per StashOnce kind
  long no_offer = 0;
  uint64_t offer_wait_max = 0;
  std::vector<long> reads;  // reference ids of the readers' requests taken in the window

  bench.on_snoop = [&](const SnpFlit& flit) {
    uint64_t line = line_of(flit.addr << OFFSET_W);
    if (is_offer(flit.opcode)) {
      auto found = fed.find(line);
      if (found != fed.end() && found->second.target->id() == int(flit.tgt)) {
        if (found->second.arrival) {
          uint64_t wait = bench.now() - found->second.arrival;
          std::pair<long, long>& sum = offer_waits[found->second.op];
          sum.first += long(wait);
          sum.second++;
          offer_wait_max = std::max(offer_wait_max, wait);
        }
        fed.erase(found);
      } else if (counting) {
        figures.io_offers++;
      }
    }
    if (!counting) return;
    figures.snoop_cycles++;
    figures.snoop_run = figures.last_snoop + 1 == bench.now() ? figures.snoop_run + 1 : 1;
    figures.snoop_run_max = std::max(figures.snoop_run_max, figures.snoop_run);
    figures.last_snoop = bench.now();
    if (bi_htid(flit.htid)) figures.bi_sent++;
    if (is_offer(flit.opcode)) figures.offers++;
  };
  bench.on_request = [&](const ReqFlit& flit, const Meta& meta) {
    if (is_stash_once(flit.opcode)) {
      auto found = fed.find(meta.line);
      if (found != fed.end() && !found->second.arrival) found->second.arrival = bench.now();
    }
    if (!counting) return;
    figures.requests++;
    Agent* agent = bench.agents[size_t(meta.src)];
    if (fillers.count(agent) && is_read(flit.opcode)) figures.fill_requests++;
    if (is_stash_once(flit.opcode)) figures.stash_requests++;
    if (!fillers.count(agent) && is_read(flit.opcode)) reads.push_back(meta.request);
  };
  bench.on_rsp_in = [&](const RspFlit& flit, const Meta& meta) {
    if (!counting) return;
    figures.rsp_in++;
    figures.comp_acks += flit.opcode == RspOp::COMP_ACK;
    figures.snoop_answers += flit.opcode == RspOp::SNP_RESP;
    figures.failed_forwards += flit.opcode == RspOp::SNP_RESP && flit.fwd_failed;
    if (flit.opcode == RspOp::SNP_RESP && bi_htid(flit.htid)) figures.bi_answered++;
    if (flit.opcode == RspOp::SNP_RESP && meta.offer) (flit.stash_accept ? figures.accepted : figures.declined)++;
    if (flit.opcode == RspOp::COMP_ACK && meta.stash_target) figures.placed++;
  };
  bench.on_dat_in = [&](const DatFlit& flit, const Meta&) {
    if (counting && flit.opcode == DatOp::SNP_RESP_DATA && bi_htid(flit.htid)) figures.bi_answered++;
  };

  // Write bursts are told apart by port and ID, and each ID keeps its order
  std::vector<std::map<unsigned, std::vector<uint64_t>>> bursts_open(bench.io.size());
  std::vector<unsigned> next_id(bench.io.size(), 0);
  uint64_t burst_max = 0;
  for (IoMaster* port : bench.io) {
    auto chained = port->on_burst_done;
    port->on_burst_done = [&, chained](int number, const IoBurst& burst) {
      if (chained) chained(number, burst);
      std::vector<uint64_t>& open = bursts_open[size_t(number)][burst.id];
      if (open.empty()) {
        checker().error("I/O port %d finished a burst with ID %u that it did not start", number, burst.id);
        return;
      }
      burst_max = std::max(burst_max, bench.now() - open.front());
      open.erase(open.begin());
    };
  }

  // FEEDERS
  bool feeding = true;
  size_t next_stasher = 0;
  auto lines_busy = [&] {
    std::set<uint64_t> busy;
    for (IoMaster* port : bench.io)
      for (uint64_t address : port->lines_in_use()) busy.insert(line_of(address));
    for (auto& [line, stash] : fed) busy.insert(line);
    return busy;
  };

  auto feed_stashes = [&] {
    std::set<uint64_t> busy = lines_busy();
    for (int tries = 0; tries < 8 && fed.size() < STASHES_OPEN; tries++) {
      uint64_t line = pick(random, pool);
      Agent* stasher = roles.stashers[next_stasher % roles.stashers.size()];
      Agent* target = pick(random, roles.targets);
      if (busy.count(line) || stasher->busy(line) || reference.stash_active(line)) continue;
      if (target->state(line) != Moesi::I || target->busy(line) || target->stash_open(line)) continue;
      FedStash stash;
      stash.requester = stasher;
      stash.target = target;
      stash.op = random.chance(0.5) ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED;
      QueuedRequest request{line, false, stash.op};
      request.stash_target = unsigned(target->id());
      stasher->enqueue(request);
      fed[line] = stash;
      busy.insert(line);
      next_stasher++;
    }
  };

  auto feed_bursts = [&] {
    for (IoMaster* port : bench.io) {
      if (port->busy() >= PORT_BURSTS || !random.chance(0.1)) continue;
      std::set<uint64_t> busy = lines_busy();
      int count = int(random.range(1, BURST_LINES_MAX));
      uint64_t granule = pick(random, io_granules);
      uint64_t first = granule * GRANULE_LINES + uint64_t(random.range(0, GRANULE_LINES - count));
      bool free = true;
      for (int i = 0; i < count; i++) {
        uint64_t line = first + uint64_t(i);
        free &= !busy.count(line) && !reference.stash_active(line);
        for (Agent* agent : roles.io_targets) free &= !agent->busy(line);
      }
      if (!free) continue;
      IoBurst burst;
      burst.write = true;
      burst.id = next_id[size_t(port->port())]++ % 4;
      burst.addr = pa_of(first, bench.slice());
      burst.len = unsigned(count - 1);
      burst.size = 6;
      burst.burst = AXI_INCR;
      burst.stash = true;
      burst.target = unsigned(pick(random, roles.io_targets)->id());
      bool partial = random.chance(0.3);
      for (int beat = 0; beat < count; beat++) {
        LineData data;
        for (auto& word : data) word = random.next();
        burst.data.push_back(data);
        burst.strobe.push_back(partial ? partial_strobe(random) : ~0ULL);
      }
      bursts_open[size_t(port->port())][burst.id].push_back(bench.now());
      port->submit(burst);
    }
  };

  // A fed StashOnce that ends without an offer was dropped, which the feeder's choice of target should prevent
  auto check_open = [&] {
    const uint64_t now = bench.now();
    for (auto it = fed.begin(); it != fed.end();) {
      FedStash& stash = it->second;
      if (stash.arrival && !stash.requester->busy(it->first) && !reference.stash_active(it->first)) {
        no_offer++;
        it = fed.erase(it);
        continue;
      }
      if (stash.arrival && now - stash.arrival > bench.watchdog) {
        checker().error("%s of line %010llx from agent %d to agent %d reached the home at cycle %llu and has had no "
                        "offer for %llu cycles",
                        name(stash.op), (unsigned long long)it->first, stash.requester->id(), stash.target->id(),
                        (unsigned long long)stash.arrival, (unsigned long long)(now - stash.arrival));
        return;
      }
      ++it;
    }
    for (size_t number = 0; number < bursts_open.size(); number++)
      for (auto& [id, open] : bursts_open[number])
        if (!open.empty() && now - open.front() > bench.watchdog) {
          checker().error("I/O port %zu: write-stash burst with ID %u submitted at cycle %llu has not finished after "
                          "%llu cycles",
                          number, id, (unsigned long long)open.front(), (unsigned long long)(now - open.front()));
          return;
        }
  };

  auto ports_idle = [&] {
    for (IoMaster* port : bench.io)
      if (port->busy()) return false;
    return true;
  };

  auto step = [&] {
    if (feeding) {
      feed_stashes();
      feed_bursts();
    }
    bench.cycle();
    check_open();
    return !checker().failed();
  };

  // The load counts the lines with an entry and those with requests waiting
  auto full_sets = [&](const char* when) {
    std::vector<int> load = reference.filter_load();
    for (unsigned set : fill_sets)
      if (load[set] < FILTER_WAYS)
        checker().error("%s: fill set %u holds %d lines, so it is not full", when, set, load[set]);
    return !checker().failed();
  };

  // STORM
  for (uint64_t cycle = 0; cycle < SWEEP_CYCLES + WARM_UP; cycle++)
    if (!step()) return false;
  if (!full_sets("start of the window")) return false;
  const uint64_t window = std::max<uint64_t>(options.cycles, STORM_WINDOW);
  const uint64_t start = bench.now();
  const long completions = reference.completions();
  counting = true;
  for (uint64_t cycle = 0; cycle < window; cycle++)
    if (!step()) return false;
  counting = false;
  if (!full_sets("end of the window")) return false;

  // FIGURES
  const double share = double(figures.snoop_cycles) / double(window);
  const uint64_t bi_floor = window / CYCLES_PER_BI;
  const uint64_t offer_floor = window / CYCLES_PER_OFFER;
  const uint64_t placed_floor = window / CYCLES_PER_PLACED;
  printf("snoop storm: cycles %llu to %llu, %ld requests taken (%.3f per cycle), %ld completed, %ld RSP flits in "
         "(%.3f per cycle)\n",
         (unsigned long long)start, (unsigned long long)bench.now(), figures.requests,
         double(figures.requests) / double(window), reference.completions() - completions, figures.rsp_in,
         double(figures.rsp_in) / double(window));
  printf("snoop storm: RSP in carried %ld CompAck and %ld SnpResp, %ld of them failed forwards\n", figures.comp_acks,
         figures.snoop_answers, figures.failed_forwards);
  printf("snoop storm: SNP flits in %ld of %llu cycles (%.3f, threshold %.2f), at most %ld cycles back to back\n",
         figures.snoop_cycles, (unsigned long long)window, share, SNOOP_SHARE_MIN, figures.snoop_run_max);
  printf("snoop storm: %ld fill requests, %ld back-invalidation snoops sent and %ld answered (minimum %llu)\n",
         figures.fill_requests, figures.bi_sent, figures.bi_answered, (unsigned long long)bi_floor);
  printf("snoop storm: %ld StashOnce requests taken, %ld offers sent (%ld for write stashes, minimum %llu), %ld "
         "accepted, %ld declined, %ld stashes placed (minimum %llu)\n",
         figures.stash_requests, figures.offers, figures.io_offers, (unsigned long long)offer_floor,
         figures.accepted, figures.declined, figures.placed, (unsigned long long)placed_floor);
  auto mean_wait = [&](ReqOp op) {
    const std::pair<long, long>& sum = offer_waits[op];
    return sum.second ? double(sum.first) / double(sum.second) : 0.0;
  };
  long read_cycles = 0, reads_done = 0;
  for (long id : reads) {
    const RefRequest* request = reference.request(id);
    if (!request || !request->completed) continue;
    read_cycles += long(request->completion - request->arrival);
    reads_done++;
  }
  printf("snoop storm: REQ in to offer %.1f cycles mean for StashOnceShared and %.1f for StashOnceUnique, %llu most, "
         "%ld ended without an offer; REQ in to completion %.1f cycles mean for the readers' reads; slowest "
         "write-stash burst %llu cycles\n",
         mean_wait(ReqOp::STASH_ONCE_SHARED), mean_wait(ReqOp::STASH_ONCE_UNIQUE), (unsigned long long)offer_wait_max,
         no_offer, reads_done ? double(read_cycles) / double(reads_done) : 0.0, (unsigned long long)burst_max);

  if (share < SNOOP_SHARE_MIN)
    checker().error("SNP flits in %.3f of the window's cycles, below %.2f", share, SNOOP_SHARE_MIN);
  if (figures.bi_sent < long(bi_floor) || figures.bi_answered < long(bi_floor))
    checker().error("%ld back-invalidation snoops sent and %ld answered in the window, expected at least %llu each",
                    figures.bi_sent, figures.bi_answered, (unsigned long long)bi_floor);

  // Every fill takes a victim with one holder, so only the fills still in the slice may lack their answer
  const long fill_slack = long(roles.fillers.size()) * (RESERVED_CREDITS + SHARED_HELD_MAX) + BI_ENTRIES;
  if (figures.bi_answered < figures.fill_requests - fill_slack)
    checker().error("%ld back-invalidation answers for %ld fill requests into full sets", figures.bi_answered,
                    figures.fill_requests);
  auto check_floor = [&](long count, uint64_t floor, const char* what) {
    if (count < long(floor))
      checker().error("%ld %s in the window, expected at least %llu", count, what, (unsigned long long)floor);
  };
  check_floor(figures.offers, offer_floor, "stash offers");
  check_floor(figures.placed, placed_floor, "stashes placed");
  if (no_offer) checker().error("%ld StashOnce requests of the feeder were dropped", no_offer);
  if (checker().failed()) return false;

  // DRAIN
  // Targets keep their stashed lines, so that nothing is sent after the drain has found the slice quiet
  feeding = false;
  bench.stop_traffic();
  for (Agent* agent : bench.agents) agent->config.store_rate = agent->config.stash_release_rate = 0;
  for (uint64_t cycle = 0; !fed.empty() || !ports_idle(); cycle++) {
    if (cycle == 20000) {
      checker().error("%zu StashOnce requests without an offer and %s 20000 cycles after the storm", fed.size(),
                      ports_idle() ? "no burst open" : "bursts still open");
      return false;
    }
    if (!step()) return false;
  }
  if (!bench.drain()) return false;
  printf("stashes: %ld placed, %ld declined, %ld dropped\n", reference.stash_total(StashCount::PLACED),
         reference.stash_total(StashCount::DECLINED), reference.stash_total(StashCount::DROPPED));
  return bench.check_stash_counters();
}

}  // namespace rb
