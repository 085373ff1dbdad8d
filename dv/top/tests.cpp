#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <string>

#include "bi_cases.h"
#include "closure_cases.h"
#include "cover_cases.h"
#include "directed.h"
#include "fault_cases.h"
#include "io_cases.h"
#include "model_cases.h"
#include "options.h"
#include "regulate_cases.h"
#include "scrub_cases.h"
#include "stash_cases.h"
#include "storm_cases.h"
#include "testbench.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace rb;

namespace {

uint64_t length(const Options& options, uint64_t fallback) { return options.cycles ? options.cycles : fallback; }

// LINE SETS
// Lines go round the filter sets so that no set holds more than its share
class LineSource {
 public:
  explicit LineSource(Random& random) : random_(random) {}
  uint64_t next() {
    for (;;) {
      uint64_t tag = random_.next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set_++ % FILTER_SETS);
      if (used_.insert(line).second) return line;
    }
  }
  std::vector<uint64_t> take(int count) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < count; i++) lines.push_back(next());
    return lines;
  }
  // A new line in the given filter set
  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = random_.next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | set;
      if (used_.insert(line).second) return line;
    }
  }

 private:
  Random& random_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

// Lines per agent that keep the whole set within half the filter
int fitting_lines(int wanted, int agents_sharing = AGENTS) {
  return std::max(1, std::min(wanted, FILTER_SETS * FILTER_WAYS / (2 * agents_sharing)));
}

void private_traffic(Testbench& bench, LineSource& source, int lines_per_agent) {
  for (Agent* agent : bench.agents) {
    agent->lines = source.take(fitting_lines(lines_per_agent));
    agent->config = AgentConfig();
    agent->config.request_rate = 0.05;
    agent->config.store_rate = 0.05;
    agent->config.drop_rate = 0.01;
    agent->config.queue_limit = 6;
  }
}

bool enough(Testbench& bench, long minimum) {
  if (bench.reference().completions() < minimum)
    checker().error("only %ld requests completed, the test needs at least %ld", bench.reference().completions(),
                    minimum);
  return !checker().failed();
}

// REGISTERS
constexpr uint32_t REG_STATUS = 0x000, REG_IRQ_ENABLE = 0x004, REG_ERR_FIRST = 0x008, REG_ERR_INFO = 0x00C,
                   REG_ERR_COUNT = 0x010, REG_ECC_INJECT = 0x014, REG_PART_WEIGHT = 0x040, REG_PART_CAP = 0x060,
                   REG_AGENT_MAP = 0x080, REG_COUNTERS = 0x100;
constexpr unsigned ERR_ECC_CORRECTED = 1, ERR_ECC_FATAL = 2, ERR_MEM_READ = 3, ERR_MEM_WRITE = 4, ERR_CREDIT = 5,
                   ERR_WRONG_SLICE = 8, ERR_BAD_STASH = 11;
constexpr uint32_t IRQ_ENABLE_RESET = 0x14;
constexpr uint32_t ERR_CLEAR = 1u << 31;

// The error log must show code as pending, and as the first error when nothing else was logged
void expect_logged(Testbench& bench, unsigned code, bool first, long at_least) {
  uint32_t count = bench.apb_read(REG_ERR_COUNT);
  if (!((count >> code) & 1)) checker().error("error code %u not pending in ERR_COUNT (%08x)", code, count);
  if (long((count >> 16) & 0xfff) < at_least)
    checker().error("ERR_COUNT counts %u errors, expected at least %ld", (count >> 16) & 0xfff, at_least);
  if (first) {
    uint32_t logged = bench.apb_read(REG_ERR_FIRST);
    if (logged >> 28 != code) checker().error("ERR_FIRST holds code %u, expected %u", logged >> 28, code);
  }
}

// MAIN PATH
bool random_main(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  private_traffic(bench, source, 48);

  // A few StashOnce requests into random agents, which accept most offers
  for (Agent* agent : bench.agents) {
    agent->config.weight_stash = 2;
    agent->config.decline_rate = 0.2;
  }
  if (!bench.run(length(options, 20000))) return false;
  if (!bench.drain() || !enough(bench, 1000)) return false;
  Reference& reference = bench.reference();
  printf("stashes: %ld placed, %ld declined, %ld dropped\n", reference.stash_total(StashCount::PLACED),
         reference.stash_total(StashCount::DECLINED), reference.stash_total(StashCount::DROPPED));
  return bench.check_stash_counters();
}

bool random_init(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  private_traffic(bench, source, 32);
  if (!bench.run(length(options, 8000))) return false;
  return bench.drain() && enough(bench, 300);
}

// Every agent has a read queued before the ports open, so each first request goes out the cycle its credit lands
bool queue_first_reads(Testbench& bench, LineSource& source) {
  for (Agent* agent : bench.agents) {
    QueuedRequest request;
    request.line = source.next();
    request.automatic = false;
    request.op = ReqOp::READ_SHARED;
    agent->enqueue(request);
  }
  bool ok = bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 3000, "first reads after reset");
  uint64_t earliest = UINT64_MAX;
  for (Agent* agent : bench.agents) earliest = std::min(earliest, agent->first_grant);
  printf("first request credit %llu cycles after reset\n", (unsigned long long)(earliest - bench.reset_done));
  return ok;
}

bool first_access(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  MeshConfig mesh = MeshConfig::plain(4);
  mesh.req.latency = 0;
  mesh.rsp_out.latency = 0;
  bench.configure(mesh);
  bench.reset();

  // The register port works from the first cycle and shows the sweep end in time
  uint32_t enable = bench.apb_read(REG_IRQ_ENABLE);
  if (enable != 0x14) checker().error("IRQ_ENABLE reads %08x after reset, expected 00000014", enable);
  uint32_t status = bench.apb_read(REG_STATUS);
  if (((status >> 4) & 15) != bench.slice()) checker().error("STATUS.SLICE_ID reads %u, expected %u", (status >> 4) & 15, bench.slice());
  while (!(status & 1) && !checker().failed()) {
    if (bench.now() > bench.reset_done + SWEEP_CYCLES + 8)
      checker().error("STATUS.SWEEP_DONE still 0 %llu cycles after reset, limit %d",
                      (unsigned long long)(bench.now() - bench.reset_done), SWEEP_CYCLES + 8);
    status = bench.apb_read(REG_STATUS);
  }
  if (checker().failed()) return false;

  if (!queue_first_reads(bench, source)) return false;
  bench.configure(MeshConfig::plain(4));
  private_traffic(bench, source, 16);
  if (!bench.run(2000)) return false;
  return bench.drain() && enough(bench, AGENTS + 50);
}

bool reset_traffic(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  random_memory(bench);
  for (int round = 0; round < 3; round++) {
    bench.configure(MeshConfig::congested(4));
    bench.reset(round == 0 ? 8 : int(bench.random().range(1, 12)));
    private_traffic(bench, source, 24);
    if (round == 2) break;
    if (!bench.run(length(options, 3000) + uint64_t(bench.random().range(0, 500)))) return false;
    printf("reset in traffic at cycle %llu with %ld requests completed\n", (unsigned long long)bench.now(),
           bench.reference().completions());

    // First access right after the reset below
    MeshConfig mesh = MeshConfig::plain(4);
    mesh.req.latency = 0;
    mesh.rsp_out.latency = 0;
    bench.configure(mesh);
    bench.stop_traffic();
    bench.reset(int(bench.random().range(1, 12)));
    if (!queue_first_reads(bench, source)) return false;
  }
  if (!bench.run(3000)) return false;
  return bench.drain() && enough(bench, 200);
}

// A read queued behind a WriteBack must see the written data although AW and W are held off
bool writeback_read(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const int writers = std::min(8, AGENTS / 2);
  std::vector<uint64_t> lines = source.take(writers);

  for (int i = 0; i < writers; i++) {
    Agent* writer = bench.agents[i];
    writer->config = AgentConfig();
    writer->lines = {lines[i]};
    writer->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_UNIQUE});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 3000, "ReadUnique of the lines")) return false;

  // Make every line dirty
  for (int i = 0; i < writers; i++) {
    Agent* writer = bench.agents[i];
    writer->config.store_rate = 1.0;
    if (!bench.run_until([&] { return writer->state(lines[i]) == Moesi::M; }, 100, "store")) return false;
    writer->config.store_rate = 0;
  }

  // Write back, then read once the WriteBack is ahead, by the writer itself or by another agent
  bench.memory.hold_aw_until = bench.now() + 400;
  bench.memory.hold_w_until = bench.now() + 500;
  for (int i = 0; i < writers; i++) bench.agents[i]->enqueue(QueuedRequest{lines[i], false, ReqOp::WRITE_BACK});
  if (!bench.run(10)) return false;
  for (int i = 0; i < writers; i++) {
    Agent* reader = i % 2 ? bench.agents[writers + i] : bench.agents[i];
    reader->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, 5000, "reads behind the WriteBacks")) return false;
  if (bench.memory.writes < writers) checker().error("only %ld memory writes for %d WriteBacks", bench.memory.writes, writers);
  return bench.drain() && enough(bench, 3 * writers);
}

// ERRORS
bool read_error(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  std::vector<uint64_t> lines = source.take(AGENTS);
  for (int i = 0; i < AGENTS; i++) {
    if (i % 3 == 0) bench.memory.inject_read_error(pa_of(lines[i], bench.slice()), i % 2 ? AXI_SLVERR : AXI_DECERR);
    bench.agents[i]->enqueue(QueuedRequest{lines[i], false, i % 2 ? ReqOp::READ_SHARED : ReqOp::READ_UNIQUE});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 4000, "reads with errors")) return false;
  if (bench.memory.read_errors != (AGENTS + 2) / 3)
    checker().error("%ld read errors returned, expected %d", bench.memory.read_errors, (AGENTS + 2) / 3);

  expect_logged(bench, ERR_MEM_READ, true, (AGENTS + 2) / 3);

  // The poisoned lines were dropped, and reading them again gives good data
  for (int i = 0; i < AGENTS; i += 3) bench.agents[i]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
  return bench.drain() && enough(bench, AGENTS + AGENTS / 3);
}

bool write_error(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  uint64_t line = source.next();
  Agent* agent = bench.agents[1];
  agent->enqueue(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
  if (!bench.run_until([&] { return agents_idle(bench); }, 3000, "ReadUnique")) return false;
  agent->config.store_rate = 1.0;
  agent->lines = {line};
  if (!bench.run_until([&] { return agent->state(line) == Moesi::M; }, 100, "store")) return false;
  agent->config.store_rate = 0;
  if (bench.irq) checker().error("interrupt raised before any error");

  bench.memory.inject_write_error(pa_of(line, bench.slice()), AXI_SLVERR);
  agent->enqueue(QueuedRequest{line, false, ReqOp::WRITE_BACK});
  if (!bench.run_until([&] { return bench.reference().write_error_responses() > 0; }, 3000, "write error response"))
    return false;
  if (!bench.run_until([&] { return bench.irq; }, 200, "error interrupt after the write error")) return false;
  expect_logged(bench, ERR_MEM_WRITE, true, 1);

  // Clearing the pending bit drops the interrupt
  bench.apb_write(REG_ERR_COUNT, 1u << ERR_MEM_WRITE);
  if (!bench.run(2)) return false;
  if (bench.irq) checker().error("interrupt still raised after its pending bit was cleared");
  return bench.drain();
}

// A request with no credit behind it is dropped and never answered
bool credit_overflow(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  private_traffic(bench, source, 8);
  std::vector<int> offenders = {2, AGENTS - 1};
  for (Agent* agent : bench.agents) agent->config.request_rate = 0.02;
  for (int index : offenders) bench.agents[index]->config.request_rate = 0;
  if (!bench.run(SWEEP_CYCLES + 500)) return false;

  // Agents that never asked for shared credits spend one they do not hold
  for (int index : offenders) {
    Agent* agent = bench.agents[index];
    if (agent->shared_credits() != 0) checker().error("agent %d holds shared credits; the test needs none", index);
    QueuedRequest request;
    request.line = source.next();
    request.automatic = false;
    request.op = ReqOp::READ_SHARED;
    request.credited = false;
    agent->enqueue(request);
  }
  if (!bench.run(3000)) return false;
  for (int index : offenders)
    if (bench.agents[index]->queued())
      checker().error("agent %d never sent its request without a credit", index);
  expect_logged(bench, ERR_CREDIT, true, long(offenders.size()));
  return bench.drain() && enough(bench, 100);
}

bool wrong_slice(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  private_traffic(bench, source, 8);
  for (int round = 0; round < 4; round++) {
    for (int i = round; i < AGENTS; i += 4) {
      QueuedRequest request;
      request.line = source.next();
      request.automatic = false;
      request.op = i % 2 ? ReqOp::READ_SHARED : ReqOp::READ_UNIQUE;
      request.wrong_slice = true;
      bench.agents[i]->enqueue(request);
    }
    if (!bench.run(1500)) return false;
  }
  expect_logged(bench, ERR_WRONG_SLICE, true, AGENTS);
  return bench.drain() && enough(bench, AGENTS + 100);
}

// The mesh returns one RSP credit too many after reset, which the home must ignore and log
bool link_credit_error(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  bench.extra_link_credits(0, 1, 0);
  bench.reset();
  private_traffic(bench, source, 16);
  if (!bench.run(length(options, 3000))) return false;
  uint32_t logged = bench.apb_read(REG_ERR_FIRST);
  if (logged != ((6u << 28) | (1u << 4)))
    checker().error("ERR_FIRST reads %08x, expected a link-credit error on RSP out (%08x)", logged, (6u << 28) | (1u << 4));
  return bench.drain() && enough(bench, 200);
}

// Each agent runs a chain of transactions on its own line, sending the next one a fixed 0 to 15 cycles after the
// previous completes, so the next request reaches the home just before or after the previous close
bool line_reuse(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const ReqOp chain[] = {ReqOp::READ_SHARED, ReqOp::WRITE_BACK, ReqOp::READ_UNIQUE, ReqOp::EVICT,
                         ReqOp::READ_SHARED, ReqOp::EVICT,      ReqOp::READ_UNIQUE, ReqOp::WRITE_BACK};
  const int steps = int(length(options, 3 * 8));
  std::vector<uint64_t> lines = source.take(AGENTS);
  std::vector<int> step(AGENTS, 0);
  std::vector<uint64_t> idle_since(AGENTS, 0);
  std::vector<bool> idle(AGENTS, true);
  uint64_t limit = bench.now() + SWEEP_CYCLES + uint64_t(steps) * 600;
  for (;;) {
    bool finished = true;
    for (Agent* agent : bench.agents) {
      int a = agent->id();
      if (step[a] >= steps) continue;
      finished = false;
      bool now_idle = agent->queued() == 0 && agent->outstanding() == 0;
      if (now_idle && !idle[a]) idle_since[a] = bench.now();
      idle[a] = now_idle;
      if (now_idle && bench.now() >= idle_since[a] + uint64_t(a % 16)) {
        agent->enqueue(QueuedRequest{lines[a], false, chain[step[a] % 8]});
        step[a]++;
        idle[a] = false;
      }
    }
    if (finished) break;
    if (bench.now() > limit) {
      checker().error("line reuse chains did not finish in %llu cycles", (unsigned long long)limit);
      return false;
    }
    if (!bench.run(1)) return false;
  }
  return bench.drain() && enough(bench, long(AGENTS) * steps);
}

// TARGETS
bool report(const char* what, double measured, double target, const char* unit) {
  printf("%s: %.3f %s (target %.2f)\n", what, measured, unit, target);
  if (measured < target) checker().error("%s %.3f %s is below the target of %.2f", what, measured, unit, target);
  return !checker().failed();
}

// The window opens 1,000 cycles after the first request and lasts at least 10,000 cycles
constexpr uint64_t TARGET_WINDOW = 10000;

bool open_window(Testbench& bench) {
  bool first = bench.run_until(
      [&] {
        for (Agent* agent : bench.agents)
          if (agent->issued) return true;
        return false;
      },
      SWEEP_CYCLES + 2000, "first request of the measurement");
  return first && bench.run(1000);
}

// Lines per agent for a stream of at most one request per cycle over the warm-up and the window
int stream_lines(uint64_t window) { return fitting_lines(int((window + SWEEP_CYCLES + 2000) * 1.2 / AGENTS) + 64); }

bool starved(Testbench& bench) {
  for (Agent* agent : bench.agents)
    if (agent->queued() == 0) {
      checker().error("agent %d ran out of requests inside the window, so the measurement is void", agent->id());
      return true;
    }
  return false;
}

void stream(Testbench& bench, Agent* agent, const std::vector<uint64_t>& lines, ReqOp op) {
  for (uint64_t line : lines) agent->backlog.push_back(QueuedRequest{line, false, op});
}

bool miss_stream(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 120;
  bench.reset();
  const uint64_t window = length(options, TARGET_WINDOW);
  const int per_agent = stream_lines(window);
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    stream(bench, agent, source.take(per_agent), ReqOp::READ_SHARED);
  }
  if (!open_window(bench)) return false;
  long start = bench.comp_data, occupancy = bench.memory.read_occupancy;
  if (!bench.run(window) || starved(bench)) return false;
  double rate = double(bench.comp_data - start) / double(window);
  printf("memory reads outstanding: mean %.1f, most %ld (MEM_READS %d)\n",
         double(bench.memory.read_occupancy - occupancy) / double(window), bench.memory.most_reads, MEM_READS);
  if (!report("miss stream", rate, 0.8, "lines per cycle")) return false;
  return bench.drain();
}

// Fills the filter with lines the agents read once, then gives each agent the lines to read again
bool fill_filter(Testbench& bench, LineSource& source, int per_agent, std::vector<std::vector<uint64_t>>& lines) {
  lines.assign(AGENTS, {});
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    lines[agent->id()] = source.take(per_agent);
    stream(bench, agent, lines[agent->id()], ReqOp::READ_SHARED);
  }
  return bench.run_until([&] { return agents_idle(bench); }, 400000, "filling the filter");
}

void shuffle(Testbench& bench, std::vector<uint64_t>& lines) {
  for (size_t i = lines.size() - 1; i > 0; i--) std::swap(lines[i], lines[bench.random().range(0, long(i))]);
}

// Re-reads of silently dropped lines hit the requester's own stale entry and need no snoop
bool stale_hit(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 20;
  bench.reset();
  const uint64_t window = length(options, 4000);
  std::vector<std::vector<uint64_t>> lines;
  if (!fill_filter(bench, source, stream_lines(window), lines)) return false;
  for (Agent* agent : bench.agents) {
    agent->drop_clean_lines();
    agent->issued = 0;
    shuffle(bench, lines[agent->id()]);
    stream(bench, agent, lines[agent->id()], ReqOp::READ_SHARED);
  }
  if (!open_window(bench)) return false;
  long start = bench.requests_accepted;
  if (!bench.run(window) || starved(bench)) return false;
  double rate = double(bench.requests_accepted - start) / double(window);
  if (!report("stale-hit reads", rate, 0.9, "accepted requests per cycle")) return false;
  return bench.drain();
}

// Every line of one filter bank, so each decision's row write meets the next read in the same bank
bool same_bank(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 20;
  bench.reset();
  const uint64_t window = length(options, 1500);
  const int per_agent = fitting_lines(int((window + 2000) / AGENTS) + 32, AGENTS * FILTER_BANKS);
  std::vector<std::vector<uint64_t>> lines(AGENTS);
  unsigned set = 0;
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    for (int i = 0; i < per_agent; i++) {
      lines[agent->id()].push_back(source.in_set(set));
      set = (set + FILTER_BANKS) % FILTER_SETS;
    }
    stream(bench, agent, lines[agent->id()], ReqOp::READ_SHARED);
  }
  if (!open_window(bench)) return false;
  long start = bench.requests_accepted;
  if (!bench.run(window)) return false;
  printf("same-bank misses: %.3f accepted requests per cycle\n", double(bench.requests_accepted - start) / window);

  // Re-read the dropped lines, which hit their own entries in the same bank
  for (Agent* agent : bench.agents) agent->backlog.clear();
  if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "same-bank misses")) return false;
  for (Agent* agent : bench.agents) {
    agent->drop_clean_lines();
    shuffle(bench, lines[agent->id()]);
    stream(bench, agent, lines[agent->id()], ReqOp::READ_SHARED);
  }
  start = bench.requests_accepted;
  if (!bench.run(window)) return false;
  printf("same-bank hits: %.3f accepted requests per cycle\n", double(bench.requests_accepted - start) / window);
  return bench.drain() && enough(bench, long(window / 2));
}

// SNOOPING
void shared_traffic(Testbench& bench, LineSource& source, int lines) {
  std::vector<uint64_t> pool = source.take(lines);
  for (Agent* agent : bench.agents) {
    agent->lines = pool;
    agent->config = AgentConfig();
    agent->config.request_rate = 0.03;
    agent->config.store_rate = 0.05;
    agent->config.drop_rate = 0.01;
    agent->config.queue_limit = 4;
  }
}

bool random_shared(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  shared_traffic(bench, source, 96);
  if (!bench.run(length(options, 20000))) return false;
  return bench.drain() && enough(bench, 1000);
}

bool hot_line(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  uint64_t line = source.next();
  for (Agent* agent : bench.agents) {
    agent->lines = {line};
    agent->config = AgentConfig();
    agent->config.request_rate = 1.0;
    agent->config.queue_limit = 1;
    agent->config.weight_read_shared = 0;
    agent->config.weight_write_back = 0;
    agent->config.weight_evict = 0;
    agent->config.weight_clean_unique = 0;
  }
  if (!bench.run(SWEEP_CYCLES + 200)) return false;
  std::vector<long> start;
  for (Agent* agent : bench.agents) start.push_back(agent->completed);
  uint64_t window = length(options, 20000);
  if (!bench.run(window)) return false;
  long total = 0, low = LONG_MAX, high = 0;
  for (Agent* agent : bench.agents) {
    long done = agent->completed - start[agent->id()];
    total += done;
    low = std::min(low, done);
    high = std::max(high, done);
  }
  double mean = double(total) / AGENTS;
  double below = mean > 0 ? 100.0 * (mean - double(low)) / mean : 0.0;
  double above = mean > 0 ? 100.0 * (double(high) - mean) / mean : 0.0;
  printf("hot line: %d agents, %llu cycles, %ld completions, per agent min %ld, max %ld, mean %.1f, "
         "spread -%.1f %% to +%.1f %% of the mean (limit 5 %%), home share H %.1f cycles\n",
         AGENTS, (unsigned long long)window, total, low, high, mean, below, above,
         bench.reference().handoff_mean());
  if (total < 640) checker().error("hot line: %ld completions, target at least 640", total);
  if (low < 0.95 * mean || high > 1.05 * mean)
    checker().error("hot line: per-agent completions %ld to %ld are not within 5%% of the mean %.1f", low, high, mean);
  if (checker().failed()) return false;
  return bench.drain();
}

// Sharers all upgrade at once, so every upgrade but the first loses its copy in flight
bool upgrade_race(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  bench.reset();
  std::vector<uint64_t> lines = source.take(8);
  for (int round = 0; round < 6; round++) {
    for (uint64_t line : lines)
      for (Agent* agent : bench.agents)
        if (agent->state(line) == Moesi::I) agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 20000, "sharing the lines")) return false;
    for (uint64_t line : lines)
      for (Agent* agent : bench.agents)
        if (agent->state(line) == Moesi::S || agent->state(line) == Moesi::O)
          agent->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
    if (!bench.run_until([&] { return agents_idle(bench); }, 40000, "upgrades")) return false;
  }
  return bench.drain() && enough(bench, 100);
}

// Each line is read unique by a rotating owner, who then stores to it at store_rate
bool own_lines(Testbench& bench, const std::vector<uint64_t>& lines, int round, double store_rate) {
  for (size_t i = 0; i < lines.size(); i++) {
    Agent* owner = bench.agents[(i + round) % AGENTS];
    if (owner->state(lines[i]) == Moesi::I) owner->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_UNIQUE});
    owner->lines = {lines[i]};
    owner->config.store_rate = store_rate;
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 20000, "ReadUnique")) return false;
  return bench.run(20);
}

// A WriteBack meets a snoop: the reader's request reaches the home first and the writer answers from its buffer
bool writeback_snoop(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  std::vector<uint64_t> lines = source.take(AGENTS / 2);
  for (int round = 0; round < 8; round++) {
    if (!own_lines(bench, lines, round, 0.5)) return false;
    for (size_t i = 0; i < lines.size(); i++) {
      Agent* writer = bench.agents[(i + round) % AGENTS];
      Agent* reader = bench.agents[(i + round + AGENTS / 2) % AGENTS];
      writer->config.store_rate = 0;
      reader->enqueue(QueuedRequest{lines[i], false, round % 2 ? ReqOp::READ_SHARED : ReqOp::READ_UNIQUE});
      writer->enqueue(QueuedRequest{lines[i], false, ReqOp::WRITE_BACK});
    }
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "WriteBacks against reads")) return false;
  }
  return bench.drain() && enough(bench, 100);
}

// The filter-hit target: each agent reads lines its neighbour holds, which the neighbour forwards
bool filter_hit(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 120;
  bench.reset();
  const uint64_t window = length(options, TARGET_WINDOW);
  std::vector<std::vector<uint64_t>> lines;
  if (!fill_filter(bench, source, stream_lines(window), lines)) return false;
  for (Agent* agent : bench.agents) {
    std::vector<uint64_t> other = lines[(agent->id() + 1) % AGENTS];
    shuffle(bench, other);
    agent->issued = 0;
    stream(bench, agent, other, ReqOp::READ_SHARED);
  }
  if (!open_window(bench)) return false;
  long start = bench.requests_accepted;
  if (!bench.run(window) || starved(bench)) return false;
  long accepted = bench.requests_accepted - start;
  double rate = double(accepted) / double(window);
  printf("filter-hit reads: %ld requests accepted in %llu cycles\n", accepted, (unsigned long long)window);
  if (!report("filter-hit reads", rate, 0.9, "accepted requests per cycle")) return false;
  return bench.drain();
}

// Answers that no transaction waits for, first on an idle slice and then mixed into shared traffic with HTIDs past
// the last one. Each is dropped and logged once, and the traffic around them completes with the right data.
uint32_t unexpected_info(unsigned opcode, unsigned agent, unsigned htid, bool dat) {
  return (7u << 28) | (dat ? 1u << 19 : 0u) | (opcode << 16) | ((agent & 0xff) << 8) | (htid & 0xff);
}

bool stray_answers(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  if (!bench.run(SWEEP_CYCLES + 50)) return false;
  long logged = 0;
  auto check_latest = [&](uint32_t expected, const char* what) {
    if (!bench.run(40)) return false;
    logged++;
    uint32_t info = bench.apb_read(REG_ERR_INFO);
    uint32_t count = (bench.apb_read(REG_ERR_COUNT) >> 16) & 0xfff;
    if (info != expected) checker().error("%s: ERR_INFO reads %08x, expected %08x", what, info, expected);
    if (count != uint32_t(logged)) checker().error("%s: %u errors logged, expected %ld", what, count, logged);
    return !checker().failed();
  };

  // Idle slice: no tracker and no snoop job for any HTID
  Meta meta;
  RspFlit snoop_answer;
  snoop_answer.opcode = RspOp::SNP_RESP;
  snoop_answer.agent = 3;
  snoop_answer.htid = 5;
  bench.send_rsp(3, snoop_answer, meta);
  if (!check_latest(unexpected_info(1, 3, 5, false), "SnpResp with no job")) return false;
  snoop_answer.agent = 6;
  snoop_answer.htid = 9;
  snoop_answer.fwd_failed = true;
  bench.send_rsp(6, snoop_answer, meta);
  if (!check_latest(unexpected_info(1, 6, 9, false), "failed forward with no job")) return false;
  RspFlit ack;
  ack.agent = 2;
  ack.htid = 4;
  bench.send_rsp(2, ack, meta);
  if (!check_latest(unexpected_info(0, 2, 4, false), "CompAck with no transaction")) return false;
  DatFlit data;
  data.opcode = DatOp::SNP_RESP_DATA;
  data.agent = 4;
  data.htid = 6;
  data.dirty = true;
  bench.send_dat(4, data, meta);
  if (!check_latest(unexpected_info(2, 4, 6, true), "SnpRespData with no job")) return false;
  data.opcode = DatOp::COPY_BACK;
  data.agent = 1;
  data.htid = 7;
  data.dirty = false;
  bench.send_dat(1, data, meta);
  if (!check_latest(unexpected_info(1, 1, 7, true), "CopyBack with no WriteBack")) return false;

  // Shared traffic with strays to HTIDs that no transaction can hold
  const unsigned first_free = TRACKERS + BI_ENTRIES;
  const unsigned last = (1u << HTID_W) - 1;
  if (first_free <= last) {
    shared_traffic(bench, source, 64);
    uint64_t end = bench.now() + length(options, 8000);
    while (bench.now() < end) {
      if (!bench.run(uint64_t(bench.random().range(20, 200)))) return false;
      unsigned agent = unsigned(bench.random().range(0, AGENTS - 1));
      unsigned htid = unsigned(bench.random().range(first_free, last));
      if (bench.random().chance(0.5)) {
        RspFlit stray;
        stray.opcode = bench.random().chance(0.5) ? RspOp::SNP_RESP : RspOp::COMP_ACK;
        stray.agent = agent;
        stray.htid = htid;
        bench.send_rsp(int(agent), stray, meta);
      } else {
        DatFlit stray;
        stray.opcode = DatOp::SNP_RESP_DATA;
        stray.agent = agent;
        stray.htid = htid;
        bench.send_dat(int(agent), stray, meta);
      }
      logged++;
    }
    if (!bench.drain()) return false;
    uint32_t count = (bench.apb_read(REG_ERR_COUNT) >> 16) & 0xfff;
    if (count != uint32_t(logged)) checker().error("%u errors logged for %ld stray answers", count, logged);
    if ((bench.apb_read(REG_ERR_FIRST) >> 28) != 7) checker().error("ERR_FIRST is not the first stray answer");
    if (checker().failed()) return false;
    return enough(bench, 300);
  }
  return bench.drain();
}

bool atomics(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  shared_traffic(bench, source, 48);
  for (Agent* agent : bench.agents) agent->config.weight_atomic = 20;
  if (!bench.run(length(options, 15000))) return false;
  return bench.drain() && enough(bench, 500);
}

// Partition A streams misses against partition B, weights 3 and 1
bool partition_run(Testbench& bench, LineSource& source, bool b_saturated, uint64_t window) {
  const int b_first = AGENTS - AGENTS / 4;
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 120;
  bench.reset();
  for (int word = 0; word < (AGENTS + 7) / 8; word++) {
    uint32_t map = 0;
    for (int k = 0; k < 8; k++)
      if (8 * word + k >= b_first) map |= 1u << (4 * k);
    bench.apb_write(0x080 + 4 * word, map);
  }
  bench.apb_write(0x040, 3);
  bench.apb_write(0x044, 1);

  const int per_agent = fitting_lines(int((window + 2000) * 0.9 / AGENTS) + 64);
  std::vector<std::vector<uint64_t>> lines(AGENTS);
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    lines[agent->id()] = source.take(per_agent);
    if (agent->id() < b_first || b_saturated) stream(bench, agent, lines[agent->id()], ReqOp::READ_SHARED);
  }

  // Unsaturated B asks for half its share of a 0.8 lines per cycle stream
  const double b_rate = 0.5 * 0.25 * 0.8 / (AGENTS - b_first);
  std::vector<size_t> next(AGENTS, 0);
  long b_demand = 0;
  auto feed = [&](bool count) {
    if (b_saturated) return;
    for (int a = b_first; a < AGENTS; a++)
      if (bench.random().chance(b_rate) && next[a] < lines[a].size()) {
        bench.agents[a]->backlog.push_back(QueuedRequest{lines[a][next[a]++], false, ReqOp::READ_SHARED});
        if (count) b_demand++;
      }
  };
  uint64_t start_cycle = bench.now();
  while (bench.now() < start_cycle + SWEEP_CYCLES + 1000 && !checker().failed()) {
    feed(false);
    bench.cycle();
  }
  std::vector<long> before;
  for (Agent* agent : bench.agents) before.push_back(agent->completed);
  for (uint64_t i = 0; i < window && !checker().failed(); i++) {
    feed(true);
    bench.cycle();
  }
  if (checker().failed()) return false;
  long a_lines = 0, b_lines = 0;
  for (Agent* agent : bench.agents) {
    long done = agent->completed - before[agent->id()];
    (agent->id() < b_first ? a_lines : b_lines) += done;
  }
  double share = 0.25 * double(a_lines + b_lines);
  double bound = b_saturated ? share : std::min(share, double(b_demand));
  printf("partitions, B %s: A %ld lines, B %ld lines, B demand %s, B share %.0f, bound %.0f\n",
         b_saturated ? "saturated" : "below its share", a_lines, b_lines,
         b_saturated ? "unlimited" : std::to_string(b_demand).c_str(), share, bound);
  if (b_lines < 0.9 * bound)
    checker().error("partition B completed %ld lines, below 90%% of %.0f", b_lines, bound);
  return bench.drain();
}

bool partitions(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  uint64_t window = length(options, TARGET_WINDOW);
  return partition_run(bench, source, true, window) && partition_run(bench, source, false, window);
}

// I/O
// Bursts go to a few 4 KiB granules, and never to a line that another burst in flight touches
bool random_burst(Testbench& bench, const std::vector<uint64_t>& granules, const std::set<uint64_t>& busy,
                  IoBurst& burst) {
  Random& random = bench.random();
  burst = IoBurst();
  burst.write = random.chance(0.5);
  burst.id = unsigned(random.range(0, 3));
  burst.lock = random.chance(0.1);
  burst.size = unsigned(random.range(0, 6));
  uint64_t bytes = 1ULL << burst.size;
  uint64_t base = pa_of(granules[random.range(0, long(granules.size()) - 1)] << 6, bench.slice());
  if (random.chance(0.2)) {
    burst.burst = AXI_WRAP;
    burst.len = unsigned((2 << random.range(0, 3)) - 1);
    burst.addr = base + uint64_t(random.range(0, long(4096 / bytes) - 1)) * bytes;
  } else if (random.chance(0.1)) {
    burst.burst = AXI_INCR;
    burst.size = 6;
    burst.len = 63;
    burst.addr = base;
    bytes = 64;
  } else {
    burst.burst = AXI_INCR;
    burst.len = unsigned(random.range(0, 15));
    uint64_t span = (burst.len + 1) * bytes;
    burst.addr = base + (span >= 4096 ? 0 : uint64_t(random.range(0, long((4096 - span) / bytes))) * bytes);
  }

  // Refused bursts
  if (random.chance(0.1)) {
    burst.refused = true;
    switch (random.range(0, 4)) {
      case 0: burst.burst = AXI_FIXED; break;
      case 1: burst.size = 7; break;
      case 2: burst.burst = AXI_WRAP; burst.len = 2; break;
      case 3:
        burst.burst = AXI_INCR;
        burst.size = 6;
        burst.len = 3;
        burst.addr = base + 4096 - 128;
        break;
      default: burst.addr ^= uint64_t(1 + random.range(0, 14)) << SLICE_LSB; break;
    }
  } else {
    for (uint64_t line : IoMaster::lines_of(burst))
      if (busy.count(line)) return false;
  }

  if (burst.write) {
    for (unsigned beat = 0; beat <= burst.len; beat++) {
      LineData data;
      for (auto& word : data) word = random.next();
      uint64_t strobe = 0;
      if (!burst.refused) {
        uint64_t pa = IoMaster::beat_address(burst, int(beat));
        int offset = int(pa & (LINE_BYTES - 1));
        for (uint64_t byte = 0; byte < bytes; byte++)
          if (random.chance(0.8)) strobe |= 1ULL << (offset + byte);
      }
      burst.data.push_back(data);
      burst.strobe.push_back(strobe);
    }
  }
  return true;
}

bool io_coherent(Testbench& bench, const Options& options) {
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  std::vector<uint64_t> granules, pool;
  for (int granule = 0; granule < 4; granule++) {
    uint64_t high = bench.random().next() & ((1ULL << (LINE_W - 6)) - 1);
    granules.push_back(high);
    for (uint64_t line = 0; line < 64; line++) pool.push_back((high << 6) | line);
  }
  long refused = 0;
  const int rounds = int(length(options, 5));
  for (int round = 0; round < rounds; round++) {
    // Agents take lines, make some dirty, then go quiet
    for (Agent* agent : bench.agents) {
      agent->lines = pool;
      agent->config = AgentConfig();
      agent->config.request_rate = 0.03;
      agent->config.store_rate = 0.05;
      agent->config.queue_limit = 4;
    }
    if (!bench.run(3000)) return false;
    bench.stop_traffic();
    for (Agent* agent : bench.agents) agent->config.store_rate = agent->config.drop_rate = 0;
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "agents going quiet")) return false;

    // Bursts from every port
    for (uint64_t cycle = 0; cycle < 3000 && !checker().failed(); cycle++) {
      for (IoMaster* master : bench.io) {
        if (master->busy() >= 4 || !bench.random().chance(0.2)) continue;
        std::set<uint64_t> busy;
        for (IoMaster* other : bench.io)
          for (uint64_t line : other->lines_in_use()) busy.insert(line);
        IoBurst burst;
        if (!random_burst(bench, granules, busy, burst)) continue;
        refused += burst.refused;
        master->submit(burst);
      }
      bench.cycle();
    }
    if (!bench.run_until(
            [&] {
              for (IoMaster* master : bench.io)
                if (master->busy()) return false;
              return true;
            },
            20000, "I/O bursts finishing"))
      return false;
  }
  long done = 0;
  for (IoMaster* master : bench.io) done += master->reads_done + master->writes_done;
  printf("I/O: %ld bursts, %ld refused\n", done, refused);
  if (refused) expect_logged(bench, 10, false, refused);
  return bench.drain() && enough(bench, 500);
}

// STASHING
// Agents stash into each other over shared and private lines, and I/O write bursts stash into agents while the
// agents are quiet. Agent a sits in partition a % 4 and port p in partition p, and only partitions 0 and 1 may
// stash across, so stashes are dropped for a target in another partition as well as for a target that holds
// the line or is the requester. A few targets name no agent, and each phase must have logged them. A last phase
// fills one filter set and stashes new lines into it.
bool random_stash(Testbench& bench, const Options& options) {
  Random& random = bench.random();
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  for (int word = 0; word < (AGENTS + 7) / 8; word++) {
    uint32_t map = 0;
    for (int k = 0; k < 8; k++) map |= uint32_t((8 * word + k) % 4) << (4 * k);
    bench.apb_write(REG_AGENT_MAP + 4 * word, map);
  }
  bench.apb_write(Testbench::REG_IO_MAP, 0x3210);
  bench.apb_write(Testbench::REG_STASH_CROSS, 0x03);

  // The full set stays out of every other line's way
  const unsigned full_set = unsigned(random.range(0, FILTER_SETS - 1));
  const uint64_t block_mask = uint64_t(FILTER_SETS - 1) & ~uint64_t(63);
  std::vector<uint64_t> granules, pool;
  while (granules.size() < 4) {
    uint64_t high = random.next() & ((1ULL << (LINE_W - 6)) - 1);
    if (((high << 6) & block_mask) == (full_set & block_mask)) continue;
    granules.push_back(high);
    for (uint64_t line = 0; line < 64; line++) pool.push_back((high << 6) | line);
  }
  LineSource source(random);
  for (Agent* agent : bench.agents) {
    agent->lines = pool;
    while (int(agent->lines.size()) < int(pool.size()) + fitting_lines(16)) {
      uint64_t line = source.next();
      if (set_of(line) != full_set) agent->lines.push_back(line);
    }
  }
  bench.agents[3 % AGENTS]->offer_policy = OfferPolicy::DECLINE;
  bench.agents[5 % AGENTS]->offer_policy = OfferPolicy::ACCEPT;
  for (IoMaster* master : bench.io) {
    master->stash_rate = 0.4;
    master->stash_bad_target = 0.05;
  }

  // Each phase that named a target outside the build must have logged it, and the log is cleared after
  long agent_bad = 0, port_bad = 0;
  auto check_bad_targets = [&](const char* phase) {
    long agents_now = 0, ports_now = 0;
    for (Agent* agent : bench.agents) agents_now += agent->bad_stash_targets;
    for (IoMaster* master : bench.io) ports_now += master->bad_target_bursts;
    long named = agents_now - agent_bad + ports_now - port_bad;
    agent_bad = agents_now;
    port_bad = ports_now;
    if (named == 0 || checker().failed()) return;
    uint32_t count = bench.apb_read(REG_ERR_COUNT);
    if (!((count >> ERR_BAD_STASH) & 1) || long((count >> 16) & 0xfff) < named)
      checker().error("%s named %ld stash targets outside the build, ERR_COUNT reads %08x", phase, named, count);
    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (1u << ERR_BAD_STASH));
  };

  const int rounds = options.cycles ? std::max(1, int(options.cycles / 3000)) : 4;
  for (int round = 0; round < rounds; round++) {
    // Agents with StashOnce among their requests
    for (Agent* agent : bench.agents) {
      agent->config = AgentConfig();
      agent->config.request_rate = 0.05;
      agent->config.store_rate = 0.05;
      agent->config.drop_rate = 0.01;
      agent->config.queue_limit = 6;
      agent->config.weight_stash = 12;
      agent->config.stash_bad_target = 0.02;
      agent->config.decline_rate = 0.2;
    }
    if (!bench.run(3000)) return false;
    bench.stop_traffic();
    for (Agent* agent : bench.agents) agent->config.store_rate = agent->config.drop_rate = 0;
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "agents going quiet")) return false;
    check_bad_targets("agent traffic");

    // Write bursts, many of them stashes, while agents only answer snoops and offers
    for (uint64_t cycle = 0; cycle < 2000 && !checker().failed(); cycle++) {
      for (IoMaster* master : bench.io) {
        if (master->busy() >= 4 || !random.chance(0.2)) continue;
        std::set<uint64_t> busy;
        for (IoMaster* other : bench.io)
          for (uint64_t line : other->lines_in_use()) busy.insert(line);
        IoBurst burst;
        if (!random_burst(bench, granules, busy, burst)) continue;
        master->submit(burst);
      }
      bench.cycle();
    }
    if (!bench.run_until(
            [&] {
              for (IoMaster* master : bench.io)
                if (master->busy()) return false;
              return agents_idle(bench);
            },
            20000, "I/O bursts finishing"))
      return false;
    check_bad_targets("I/O traffic");
  }

  // One agent fills a set, then stashes to new lines of it are dropped with no victim taken
  Agent* holder = bench.agents[0];
  holder->config = AgentConfig();
  std::vector<uint64_t> filled;
  for (int way = 0; way < FILTER_WAYS; way++) {
    filled.push_back(source.in_set(full_set));
    holder->enqueue(QueuedRequest{filled.back(), false, ReqOp::READ_SHARED});
  }
  if (!settle(bench, "filling one set")) return false;
  const int same = 4 % AGENTS;  // partition 0, as agent 0

  // A target that holds the line, and a requester that names itself
  QueuedRequest held{filled[0], false, ReqOp::STASH_ONCE_SHARED};
  held.stash_target = 0;
  bench.agents[same]->enqueue(held);
  QueuedRequest self{filled[1], false, ReqOp::STASH_ONCE_UNIQUE};
  self.stash_target = unsigned(same);
  bench.agents[same]->enqueue(self);
  if (!settle(bench, "stashes that must be dropped")) return false;
  for (int i = 0; i < 4; i++) {
    QueuedRequest stash{source.in_set(full_set), false, i % 2 ? ReqOp::STASH_ONCE_UNIQUE : ReqOp::STASH_ONCE_SHARED};
    stash.stash_target = unsigned(same);
    holder->enqueue(stash);
  }
  IoBurst burst;
  burst.write = true;
  burst.addr = pa_of(source.in_set(full_set), bench.slice());
  burst.stash = true;
  burst.target = unsigned(same);
  LineData data;
  for (auto& word : data) word = random.next();
  burst.data.push_back(data);
  burst.strobe.push_back(~0ULL);
  bench.io[0]->submit(burst);
  if (!bench.run_until(
          [&] { return agents_idle(bench) && !bench.io[0]->busy(); }, 20000, "stashes into a full set finishing"))
    return false;

  // Every drop reason, acceptance and decline occurred, and the counters agree
  Reference& reference = bench.reference();
  const char* reasons[] = {"target holds the line", "target is the requester", "target in another partition",
                           "no free way"};
  printf("stashes: %ld placed, %ld declined, %ld dropped (", reference.stash_total(StashCount::PLACED),
         reference.stash_total(StashCount::DECLINED), reference.stash_total(StashCount::DROPPED));
  for (const char* reason : reasons) printf("%s%s %ld", reason == reasons[0] ? "" : ", ", reason, reference.stash_reason(reason));
  printf(")\n");
  for (const char* reason : reasons)
    if (reference.stash_reason(reason) == 0) checker().error("no stash was dropped because its %s", reason);
  if (reference.stash_total(StashCount::PLACED) == 0) checker().error("no stash was placed");
  if (reference.stash_total(StashCount::DECLINED) == 0) checker().error("no stash was declined");

  printf("stash targets naming no agent: %ld from agents, %ld from I/O bursts\n", agent_bad, port_bad);
  if (agent_bad + port_bad == 0) checker().error("no stash named a target outside the build");
  if (checker().failed() || !bench.check_stash_counters()) return false;
  return bench.drain() && enough(bench, 500);
}

// Lines crowd a few sets, so victims are back-invalidated while requests for them arrive and snoop answers are slow
bool full_sets(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  MeshConfig mesh = MeshConfig::congested(4);
  mesh.rsp_in.extra_chance = mesh.dat_in.extra_chance = 0.6;
  mesh.rsp_in.extra_max = mesh.dat_in.extra_max = 60;
  bench.configure(mesh);
  random_memory(bench);
  bench.reset();
  std::vector<uint64_t> pool;
  for (unsigned set = 0; set < 4; set++)
    for (int i = 0; i < 3 * FILTER_WAYS; i++) pool.push_back(source.in_set(set * 5));
  for (Agent* agent : bench.agents) {
    agent->lines = pool;
    agent->config = AgentConfig();
    agent->config.request_rate = 0.05;
    agent->config.store_rate = 0.05;
    agent->config.queue_limit = 4;
  }
  if (!bench.run(length(options, 15000))) return false;
  return bench.drain() && enough(bench, 500);
}

// Eight hot lines keep one set busy while another agent keeps asking for new lines of that set
bool hot_set(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const unsigned set = 3;
  std::vector<uint64_t> hot;
  for (int i = 0; i < FILTER_WAYS; i++) hot.push_back(source.in_set(set));
  for (Agent* agent : bench.agents) {
    agent->lines = hot;
    agent->config = AgentConfig();
    agent->config.request_rate = 0.5;
    agent->config.queue_limit = 2;
    agent->config.weight_read_shared = 0;
    agent->config.weight_evict = 0;
    agent->config.weight_clean_unique = 0;
  }
  Agent* newcomer = bench.agents[AGENTS - 1];
  newcomer->config.request_rate = 0;
  uint64_t worst = 0;
  for (int round = 0; round < 20 && !checker().failed(); round++) {
    if (!bench.run(500)) return false;
    QueuedRequest request{source.in_set(set), false, ReqOp::READ_SHARED};
    newcomer->enqueue(request);
    uint64_t start = bench.now();
    if (!bench.run_until([&] { return newcomer->state(request.line) != Moesi::I; }, bench.watchdog,
                         "new line in a set of hot lines"))
      return false;
    worst = std::max(worst, bench.now() - start);
    newcomer->enqueue(QueuedRequest{request.line, false, ReqOp::EVICT});
  }
  printf("hot set: slowest new line took %llu cycles\n", (unsigned long long)worst);
  return bench.drain() && enough(bench, 200);
}

// Same line from two partitions: the agent with a long backlog asks first and must be served first
bool partition_order(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  Agent* busy = bench.agents[0];
  Agent* idle = bench.agents[1];
  bench.apb_write(0x080, 0x21);  // agent 0 in partition 1, agent 1 in partition 2
  for (int round = 0; round < 10 && !checker().failed(); round++) {
    stream(bench, busy, source.take(40), ReqOp::READ_SHARED);
    uint64_t line = source.next();
    busy->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
    if (!bench.run_until([&] { return busy->queued() == 0; }, 20000, "backlog issued")) return false;
    if (!bench.run(5)) return false;
    idle->enqueue(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "both ReadUniques")) return false;
    busy->enqueue(QueuedRequest{line, false, ReqOp::WRITE_BACK});
    idle->enqueue(QueuedRequest{line, false, ReqOp::WRITE_BACK});
    busy->drop_clean_lines();
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "clean-up")) return false;
  }
  return bench.drain() && enough(bench, 400);
}

// Partition map and cap writes under traffic, with credit conservation checked every cycle
bool remap(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  private_traffic(bench, source, 24);
  for (Agent* agent : bench.agents) agent->config.request_rate = 0.2;
  uint64_t end = bench.now() + length(options, 15000);
  while (bench.now() < end && !checker().failed()) {
    if (!bench.run(uint64_t(bench.random().range(50, 400)))) return false;
    int word = int(bench.random().range(0, (AGENTS + 7) / 8 - 1));
    uint32_t map = 0;
    for (int k = 0; k < 8; k++) map |= uint32_t(bench.random().range(0, PARTITIONS - 1)) << (4 * k);
    bench.apb_write(0x080 + 4 * word, map);
    if (bench.random().chance(0.3))
      bench.apb_write(0x060 + 4 * uint32_t(bench.random().range(0, PARTITIONS - 1)),
                      uint32_t(bench.random().range(1, SHARED_POOL)));
  }
  for (int partition = 0; partition < PARTITIONS; partition++) bench.apb_write(0x060 + 4 * partition, SHARED_POOL);
  return bench.drain() && enough(bench, 1000);
}

bool atomic_hot(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  shared_traffic(bench, source, 1);
  for (Agent* agent : bench.agents) {
    agent->config.request_rate = 0.2;
    agent->config.weight_atomic = 50;
  }
  if (!bench.run(length(options, 10000))) return false;
  return bench.drain() && enough(bench, 50);
}

// Every agent adds to one counter; the line in memory must end as the start plus every operand
bool atomic_counter(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  const uint64_t line = source.next();
  const uint64_t pa = pa_of(line, bench.slice());
  const uint64_t start = bench.memory.read_line(pa)[0];
  for (Agent* agent : bench.agents) {
    agent->lines = {line};
    agent->config = AgentConfig();
    agent->config.request_rate = 0.2;
    agent->config.queue_limit = 1;
    agent->config.weight_atomic = 100;
    agent->config.counter_atomics = true;
  }
  if (!bench.run(length(options, 10000))) return false;
  if (!bench.drain()) return false;
  uint64_t added = 0;
  long atomics = 0;
  for (Agent* agent : bench.agents) {
    added += agent->counter_added;
    atomics += agent->completed;
  }
  const uint64_t seen = bench.memory.read_line(pa)[0];
  printf("atomic counter: %ld Atomics, counter %llu to %llu\n", atomics, (unsigned long long)start,
         (unsigned long long)seen);
  if (seen != start + added)
    checker().error("atomic counter: memory holds %llu, expected %llu plus %llu added", (unsigned long long)seen,
                    (unsigned long long)start, (unsigned long long)added);
  return !checker().failed() && enough(bench, 50);
}

// An Atomic from the line's M owner, and from a sharer of a line another agent owns in O
bool atomic_owner(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  std::vector<uint64_t> lines = source.take(AGENTS / 2);
  for (int round = 0; round < 4; round++) {
    if (!own_lines(bench, lines, round, 1.0)) return false;

    // Odd rounds add a sharer, so the owner goes to O and the sharer sends the Atomic
    for (size_t i = 0; i < lines.size(); i++) {
      Agent* owner = bench.agents[(i + round) % AGENTS];
      owner->config.store_rate = 0;
      if (round % 2) bench.agents[(i + round + 1) % AGENTS]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
    }
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "ReadShared of a dirty line")) return false;
    for (size_t i = 0; i < lines.size(); i++) {
      Agent* owner = bench.agents[(i + round) % AGENTS];
      if (round % 2 == 0 && owner->state(lines[i]) != Moesi::M)
        checker().error("agent %d holds line %010llx in %s before its Atomic, expected M", owner->id(),
                        (unsigned long long)lines[i], name(owner->state(lines[i])));
      Agent* requester = round % 2 ? bench.agents[(i + round + 1) % AGENTS] : owner;
      requester->enqueue(QueuedRequest{lines[i], false, ReqOp::ATOMIC});
    }
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "Atomics of holders")) return false;
    for (size_t i = 0; i < lines.size(); i++)
      for (Agent* agent : bench.agents)
        if (agent->state(lines[i]) != Moesi::I)
          checker().error("agent %d still holds line %010llx in %s after an Atomic", agent->id(),
                          (unsigned long long)lines[i], name(agent->state(lines[i])));
  }

  // The results reached memory: each line is read back from it
  for (size_t i = 0; i < lines.size(); i++)
    bench.agents[(i + 7) % AGENTS]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
  return bench.drain() && enough(bench, 5 * long(lines.size()));
}

// An Atomic racing a WriteBack of the same line from its M owner, in both orders
bool atomic_writeback(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::congested(4));
  random_memory(bench);
  bench.reset();
  std::vector<uint64_t> lines = source.take(AGENTS / 2);
  for (int round = 0; round < 8; round++) {
    if (!own_lines(bench, lines, round, 0.5)) return false;
    for (size_t i = 0; i < lines.size(); i++) {
      Agent* writer = bench.agents[(i + round) % AGENTS];
      Agent* requester = bench.agents[(i + round + AGENTS / 2) % AGENTS];
      writer->config.store_rate = 0;
      if (round % 2) {
        requester->enqueue(QueuedRequest{lines[i], false, ReqOp::ATOMIC});
        writer->enqueue(QueuedRequest{lines[i], false, ReqOp::WRITE_BACK});
      } else {
        writer->enqueue(QueuedRequest{lines[i], false, ReqOp::WRITE_BACK});
        requester->enqueue(QueuedRequest{lines[i], false, ReqOp::ATOMIC});
      }
    }
    if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "Atomics against WriteBacks")) return false;
  }
  for (size_t i = 0; i < lines.size(); i++)
    bench.agents[(i + 3) % AGENTS]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
  return bench.drain() && enough(bench, 24 * long(lines.size()));
}

// Atomics whose memory read fails, on idle lines and behind a clean owner, get poisoned CompData and write nothing
bool atomic_read_error(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  std::vector<uint64_t> lines = source.take(AGENTS);

  // Odd lines have a clean E owner, which answers the Atomic's SnpUnique without data
  for (int i = 1; i < AGENTS; i += 2)
    bench.agents[(i + 1) % AGENTS]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_UNIQUE});
  if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 4000, "ReadUnique")) return false;

  int injected = 0;
  for (int i = 0; i < AGENTS; i++) {
    if (i % 4 < 2) {
      bench.memory.inject_read_error(pa_of(lines[i], bench.slice()), i % 2 ? AXI_SLVERR : AXI_DECERR);
      injected++;
    }
    bench.agents[i]->enqueue(QueuedRequest{lines[i], false, ReqOp::ATOMIC});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, 6000, "Atomics with read errors")) return false;
  if (bench.memory.read_errors != injected)
    checker().error("%ld read errors returned, expected %d", bench.memory.read_errors, injected);
  expect_logged(bench, ERR_MEM_READ, true, injected);

  // A poisoned Atomic left memory unchanged, and a good one wrote its result
  for (int i = 0; i < AGENTS; i++)
    bench.agents[(i + 5) % AGENTS]->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
  return bench.drain() && enough(bench, 2 * AGENTS + AGENTS / 2);
}

bool bad_atomic(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  private_traffic(bench, source, 8);
  for (int round = 0; round < 3; round++) {
    for (int i = round; i < AGENTS; i += 3) {
      QueuedRequest request;
      request.line = source.next();
      request.automatic = false;
      request.op = ReqOp::ATOMIC;
      request.bad_atomic = true;
      bench.agents[i]->enqueue(request);
    }
    if (!bench.run(1000)) return false;
  }
  expect_logged(bench, 9, true, AGENTS);
  return bench.drain() && enough(bench, AGENTS + 50);
}

// ERROR LOG
// The whole log against what a test expects: pending bits, count, and the first and latest errors
void expect_log(Testbench& bench, uint32_t pending, unsigned count, uint32_t first, uint32_t latest,
                const char* when) {
  uint32_t status = bench.apb_read(REG_ERR_COUNT);
  uint32_t logged_first = bench.apb_read(REG_ERR_FIRST);
  uint32_t logged_latest = bench.apb_read(REG_ERR_INFO);
  if (((status >> 1) & 0x3ff) != pending >> 1)
    checker().error("%s: ERR_COUNT.PENDING is %03x, expected %03x", when, (status >> 1) & 0x3ff, pending >> 1);
  if (((status >> 16) & 0xfff) != count)
    checker().error("%s: ERR_COUNT.COUNT is %u, expected %u", when, (status >> 16) & 0xfff, count);
  if (status & ~((0x3ffu << 1) | (0xfffu << 16)))
    checker().error("%s: ERR_COUNT has reserved or CLEAR bits set (%08x)", when, status);
  if (logged_first != first) checker().error("%s: ERR_FIRST is %08x, expected %08x", when, logged_first, first);
  if (logged_latest != latest) checker().error("%s: ERR_INFO is %08x, expected %08x", when, logged_latest, latest);
}

// irq_o must settle to the level within two cycles and then hold it
bool expect_irq(Testbench& bench, bool level, uint64_t hold, const char* when) {
  if (!bench.run(2)) return false;
  for (uint64_t i = 0; i <= hold && !checker().failed(); i++) {
    if (bench.irq != level) {
      checker().error("%s: irq_o is %d, expected %d", when, bench.irq, level);
      return false;
    }
    if (i < hold) bench.cycle();
  }
  return !checker().failed();
}

bool run_directed(Testbench& bench, Agent* agent, uint64_t line, ReqOp op, const char* what) {
  agent->enqueue(QueuedRequest{line, false, op});
  return bench.run_until([&] { return agent->queued() == 0 && agent->outstanding() == 0; }, 3000, what);
}

// ECC INJECTION
constexpr uint32_t ecc_inject(bool arm, bool two_bits, unsigned way, unsigned bit, unsigned set) {
  return uint32_t(arm) | uint32_t(two_bits) << 1 | (way & 15) << 4 | (bit & 127) << 8 | (set & 0x7ff) << 16;
}

constexpr uint32_t ecc_info(unsigned code, unsigned set, unsigned way) {
  return code << 28 | (way & 0xff) << 16 | (set & 0xffff);
}

bool ecc_inject(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const unsigned corrected_set = FILTER_SETS - 3, fatal_set = FILTER_SETS - 6, quiet_set = FILTER_SETS - 9;

  // Background traffic away from the three sets
  const int directed = 12;
  std::vector<uint64_t> background;
  while (background.size() < size_t(8 * (AGENTS - directed))) {
    uint64_t line = source.next();
    unsigned set = set_of(line);
    if (set != corrected_set && set != fatal_set && set != quiet_set) background.push_back(line);
  }
  for (int a = 0; a < AGENTS; a++) {
    Agent* agent = bench.agents[a];
    agent->config = AgentConfig();
    if (a < directed) continue;
    agent->lines.assign(background.begin() + 8 * (a - directed), background.begin() + 8 * (a - directed + 1));
    agent->config.request_rate = 0.02;
    agent->config.store_rate = 0.05;
    agent->config.queue_limit = 4;
  }
  if (!bench.run_until([&] { return (bench.apb_read(REG_STATUS) & 1) != 0; }, SWEEP_CYCLES + 100, "sweep end"))
    return false;
  if (!bench.run(300)) return false;

  // Single-bit error in way 0, stored by the first line of the set
  const uint32_t single = ecc_inject(true, false, 0, 5, corrected_set);
  bench.apb_write(REG_ECC_INJECT, single);
  uint32_t armed = bench.apb_read(REG_ECC_INJECT);
  if (armed != single) checker().error("ECC_INJECT reads %08x after the write of %08x", armed, single);
  Agent* writer = bench.agents[0];
  uint64_t corrupted = source.in_set(corrected_set);
  if (!run_directed(bench, writer, corrupted, ReqOp::READ_SHARED, "first read of the ECC set")) return false;
  uint32_t done = bench.apb_read(REG_ECC_INJECT);
  if (done != (single & ~1u)) checker().error("ECC_INJECT reads %08x after the row write, expected %08x", done, single & ~1u);
  expect_log(bench, 0, 0, 0, 0, "before the corrupted row is read");

  // Back-to-back reads of new lines in the set: only the first decodes the bad row from the RAM
  std::vector<uint64_t> neighbours;
  for (int a = 1; a <= 6; a++) {
    neighbours.push_back(source.in_set(corrected_set));
    bench.agents[a]->enqueue(QueuedRequest{neighbours.back(), false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until(
          [&] {
            for (int a = 1; a <= 6; a++)
              if (bench.agents[a]->queued() || bench.agents[a]->outstanding()) return false;
            return true;
          },
          3000, "same-set reads after the injection"))
    return false;
  const uint32_t corrected = ecc_info(ERR_ECC_CORRECTED, corrected_set, 0);
  expect_log(bench, 1u << ERR_ECC_CORRECTED, 1, corrected, corrected, "after the corrected error");
  if (!expect_irq(bench, false, 20, "corrected error with its interrupt disabled")) return false;

  // The corrected entry still names the writer: its WriteBack is pulled and a later reader sees the data
  writer->lines = {corrupted};
  writer->config.store_rate = 1.0;
  if (!bench.run_until([&] { return writer->state(corrupted) == Moesi::M; }, 100, "store")) return false;
  writer->config.store_rate = 0;
  writer->lines.clear();
  if (!run_directed(bench, writer, corrupted, ReqOp::WRITE_BACK, "WriteBack of the corrected line")) return false;
  if (!run_directed(bench, bench.agents[7], corrupted, ReqOp::READ_SHARED, "read of the written-back line"))
    return false;
  for (int a = 1; a <= 6; a++)
    if (!run_directed(bench, bench.agents[a], neighbours[a - 1], ReqOp::EVICT, "Evict in the corrected set"))
      return false;
  expect_log(bench, 1u << ERR_ECC_CORRECTED, 1, corrected, corrected, "after more traffic to the corrected set");

  // Interrupt enable, W1C and CLEAR
  bench.apb_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET | 1u << ERR_ECC_CORRECTED);
  if (!expect_irq(bench, true, 10, "corrected error pending and enabled")) return false;
  bench.apb_write(REG_ERR_COUNT, 1u << ERR_ECC_CORRECTED);
  if (!expect_irq(bench, false, 10, "corrected pending bit cleared")) return false;
  expect_log(bench, 0, 1, corrected, corrected, "after the W1C of the pending bit");
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR);
  expect_log(bench, 0, 0, 0, 0, "after CLEAR");
  bench.apb_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET);
  if (checker().failed()) return false;

  // Double-bit error: the way is lost, so the next request for its line is a miss
  const uint32_t two_bits = ecc_inject(true, true, 0, 9, fatal_set);
  bench.apb_write(REG_ECC_INJECT, two_bits);
  Agent* holder = bench.agents[8];
  uint64_t lost = source.in_set(fatal_set);
  if (!run_directed(bench, holder, lost, ReqOp::READ_SHARED, "first read of the fatal set")) return false;
  done = bench.apb_read(REG_ECC_INJECT);
  if (done != (two_bits & ~1u)) checker().error("ECC_INJECT reads %08x after the row write, expected %08x", done, two_bits & ~1u);

  // The holder drops its clean copy, so losing the entry leaves no copy unsnooped
  holder->drop_clean_lines();
  bench.reference().entry_lost(lost);
  if (!run_directed(bench, bench.agents[9], lost, ReqOp::READ_SHARED, "read of the lost line")) return false;
  const uint32_t fatal = ecc_info(ERR_ECC_FATAL, fatal_set, 0);
  expect_log(bench, 1u << ERR_ECC_FATAL, 1, fatal, fatal, "after the uncorrectable error");
  if (!expect_irq(bench, true, 10, "uncorrectable error, enabled at reset")) return false;
  bench.apb_write(REG_IRQ_ENABLE, 0);
  if (!expect_irq(bench, false, 10, "every interrupt disabled")) return false;
  bench.apb_write(REG_IRQ_ENABLE, IRQ_ENABLE_RESET);
  if (!expect_irq(bench, true, 10, "interrupt enable restored")) return false;

  // The way was rewritten, so the set reads clean from now on
  if (!run_directed(bench, bench.agents[10], source.in_set(fatal_set), ReqOp::READ_SHARED, "read in the fatal set"))
    return false;
  if (!run_directed(bench, bench.agents[9], lost, ReqOp::EVICT, "Evict of the lost line")) return false;
  expect_log(bench, 1u << ERR_ECC_FATAL, 1, fatal, fatal, "after more traffic to the fatal set");
  bench.apb_write(REG_ERR_COUNT, 1u << ERR_ECC_FATAL);
  if (!expect_irq(bench, false, 10, "uncorrectable pending bit cleared")) return false;
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR);

  // A bit number past the stored word flips nothing
  const uint32_t outside = ecc_inject(true, false, 0, 127, quiet_set);
  bench.apb_write(REG_ECC_INJECT, outside);
  if (!run_directed(bench, bench.agents[11], source.in_set(quiet_set), ReqOp::READ_SHARED, "first read of the third set"))
    return false;
  done = bench.apb_read(REG_ECC_INJECT);
  if (done != (outside & ~1u)) checker().error("ECC_INJECT reads %08x after the row write, expected %08x", done, outside & ~1u);
  if (!run_directed(bench, bench.agents[10], source.in_set(quiet_set), ReqOp::READ_SHARED, "second read of the third set"))
    return false;
  expect_log(bench, 0, 0, 0, 0, "after an injection past the word");
  if (checker().failed()) return false;
  return bench.drain() && enough(bench, 150);
}

// CREDIT OVERFLOW
// A fifth reserved request while the home can send no CreditGrant, so all four credits are in entries or owed
bool reserved_overflow(Testbench& bench, const Options& options) {
  (void)options;
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const int offender = 3;
  if (!bench.run_until([&] { return (bench.apb_read(REG_STATUS) & 1) != 0; }, SWEEP_CYCLES + 100, "sweep end"))
    return false;

  // Sixteen agents take a clean line each, whose Evicts later use up the home's RSP link credits
  std::vector<int> evicting;
  std::vector<uint64_t> evicted;
  for (int a = 0; a < AGENTS && evicting.size() < size_t(LINK_CREDITS); a++) {
    if (a == offender) continue;
    evicting.push_back(a);
    evicted.push_back(source.next());
    bench.agents[a]->enqueue(QueuedRequest{evicted.back(), false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, 3000, "reads before the hold")) return false;
  if (int(evicting.size()) < LINK_CREDITS) checker().error("the build has too few agents for this test");
  if (!bench.run_until([&] { return bench.agents[offender]->reserved_credits() == RESERVED_CREDITS; }, 1000,
                       "reserved credits of the offender"))
    return false;

  bench.hold_rsp_out(true);
  for (size_t i = 0; i < evicting.size(); i++)
    bench.agents[evicting[i]]->enqueue(QueuedRequest{evicted[i], false, ReqOp::EVICT});
  if (!bench.run_until([&] { return bench.rsp_out_home_credits() == 0; }, 1000, "RSP link credits used up"))
    return false;

  // Four reads on reserved credits, then a fifth with none left
  Agent* agent = bench.agents[offender];
  for (int i = 0; i < RESERVED_CREDITS; i++) agent->enqueue(QueuedRequest{source.next(), false, ReqOp::READ_SHARED});
  QueuedRequest fifth{source.next(), false, ReqOp::READ_SHARED};
  fifth.credited = false;
  fifth.claims_reserved = true;
  agent->enqueue(fifth);
  if (!bench.run_until([&] { return agent->queued() == 0 && agent->outstanding() == 0; }, 2000,
                       "reads of the offender"))
    return false;
  if (!bench.run(100)) return false;
  const uint32_t credit_error = ERR_CREDIT << 28 | unsigned(offender);
  expect_log(bench, 1u << ERR_CREDIT, 1, credit_error, credit_error, "after the fifth reserved request");
  if (!expect_irq(bench, false, 10, "credit error with its interrupt disabled")) return false;

  // The held Comps and grants go out and traffic runs on
  bench.hold_rsp_out(false);
  if (!bench.run_until([&] { return agents_idle(bench) && agent->reserved_credits() == RESERVED_CREDITS; }, 2000,
                       "release of the held RSP flits"))
    return false;
  private_traffic(bench, source, 8);
  if (!bench.run(3000)) return false;
  bench.stop_traffic();
  if (!bench.run_until([&] { return agents_idle(bench); }, 20000, "traffic after the overflow")) return false;
  if (!bench.run_until([&] { return agent->shared_credits() == 0; }, 2000, "credit return of the offender"))
    return false;

  // A shared credit it does not hold
  QueuedRequest unheld{source.next(), false, ReqOp::READ_SHARED};
  unheld.credited = false;
  agent->enqueue(unheld);
  if (!bench.run(500)) return false;
  expect_log(bench, 1u << ERR_CREDIT, 2, credit_error, credit_error, "after the unheld shared credit");
  if (checker().failed()) return false;
  return bench.drain() && enough(bench, 100);
}

// PARTITION COUNTERS
// COMPLETIONS counts every request that took an entry: credited requests to this slice, whatever their answer.
// Misaddressed and uncredited requests and CreditReturns take no entry. WAIT is bounded from above by the cycles
// from each request's arrival to its completion, and from below by the requests that cannot all hold a tracker:
// the REQ input buffer and a few pipeline stages hold the rest.
constexpr int INGRESS_SLACK = LINK_CREDITS + 8;

struct CounterPhase {
  std::vector<int> partition;  // per agent
  long first = 0, last = 0;    // request ids
};

uint64_t read_counter(Testbench& bench, int partition, uint32_t offset) {
  uint32_t base = REG_COUNTERS + 16 * uint32_t(partition) + offset;
  uint64_t low = bench.apb_read(base);
  uint64_t high = bench.apb_read(base + 4);
  if (high >> 16) checker().error("COUNTERS[%d] + %x has reserved bits set (%08llx)", partition, offset + 4,
                                  (unsigned long long)high);
  return (high & 0xffff) << 32 | low;
}

void set_map(Testbench& bench, const std::vector<int>& partition) {
  for (int word = 0; word < (AGENTS + 7) / 8; word++) {
    uint32_t map = 0;
    for (int k = 0; k < 8 && 8 * word + k < AGENTS; k++) map |= uint32_t(partition[8 * word + k]) << (4 * k);
    bench.apb_write(0x080 + 4 * word, map);
  }
}

bool counter_phase(Testbench& bench, LineSource& source, CounterPhase& phase, uint64_t cycles) {
  set_map(bench, phase.partition);
  if (!bench.run(AGENTS + IO_PORTS + 10)) return false;
  phase.first = next_request(bench);

  // A miss stream that keeps more requests waiting than there are trackers, with stray requests mixed in
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    agent->lines = source.take(fitting_lines(12));
    agent->config.request_rate = 0.02;
    agent->config.store_rate = 0.05;
    agent->config.drop_rate = 0.01;
    stream(bench, agent, source.take(fitting_lines(40)), ReqOp::READ_SHARED);
  }
  uint64_t end = bench.now() + cycles;
  while (bench.now() < end && !checker().failed()) {
    if (!bench.run(250)) return false;
    Agent* agent = bench.agents[bench.random().range(0, AGENTS - 1)];
    QueuedRequest stray{source.next(), false, ReqOp::READ_UNIQUE};
    stray.wrong_slice = true;
    agent->enqueue(stray);
  }
  if (!bench.drain()) return false;
  phase.last = next_request(bench);
  return true;
}

void check_counters(Testbench& bench, const std::vector<CounterPhase>& phases) {
  std::vector<uint64_t> completions(PARTITIONS, 0), wait_high(PARTITIONS, 0);
  uint64_t wait_low = 0;
  for (const CounterPhase& phase : phases) {
    std::map<uint64_t, long> open;
    for (long id = phase.first; id < phase.last; id++) {
      const RefRequest* request = bench.reference().request(id);
      if (!request->credited || request->refused) continue;
      if (!request->completed || !request->arrived || request->emitted < request->arrival) {
        checker().error("request %ld of agent %d has no arrival or completion to count", id, request->agent);
        continue;
      }
      int partition = phase.partition[request->agent];
      completions[partition]++;
      wait_high[partition] += request->emitted - request->arrival + 1;
      open[request->arrival]++;
      open[request->emitted]--;
    }
    long level = 0;
    uint64_t previous = 0;
    for (auto& [cycle, change] : open) {
      if (level > TRACKERS + INGRESS_SLACK) wait_low += uint64_t(level - TRACKERS - INGRESS_SLACK) * (cycle - previous);
      level += change;
      previous = cycle;
    }
  }

  uint64_t wait_total = 0;
  for (int partition = 0; partition < PARTITIONS; partition++) {
    uint64_t counted = read_counter(bench, partition, 0);
    uint64_t wait = read_counter(bench, partition, 8);
    wait_total += wait;
    printf("partition %d: COMPLETIONS %llu (expected %llu), WAIT %llu (at most %llu)\n", partition,
           (unsigned long long)counted, (unsigned long long)completions[partition], (unsigned long long)wait,
           (unsigned long long)wait_high[partition]);
    if (counted != completions[partition])
      checker().error("COMPLETIONS[%d] is %llu, expected %llu", partition, (unsigned long long)counted,
                      (unsigned long long)completions[partition]);
    if (wait > wait_high[partition])
      checker().error("WAIT[%d] is %llu, more than the %llu cycles its requests spent between arrival and completion",
                      partition, (unsigned long long)wait, (unsigned long long)wait_high[partition]);
  }
  printf("WAIT over all partitions: %llu (at least %llu)\n", (unsigned long long)wait_total,
         (unsigned long long)wait_low);
  if (wait_low == 0) checker().error("the traffic never kept more requests waiting than trackers, so WAIT is unchecked");
  if (wait_total < wait_low)
    checker().error("WAIT over all partitions is %llu, below the %llu entry-cycles of requests that had no tracker",
                    (unsigned long long)wait_total, (unsigned long long)wait_low);
}

bool counters(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 200;
  bench.reset();
  std::vector<CounterPhase> phases(2);
  for (int a = 0; a < AGENTS; a++) {
    phases[0].partition.push_back(1 + a % 3);
    phases[1].partition.push_back(a < AGENTS / 4 ? 6 : 3);
  }
  for (CounterPhase& phase : phases)
    if (!counter_phase(bench, source, phase, length(options, 2500))) return false;

  // Partitions 0, 2, 4, 5 and 7 end with no traffic of the second phase, and 0, 4, 5 and 7 had none at all
  check_counters(bench, phases);
  uint64_t again = read_counter(bench, 3, 0);
  if (!bench.run(200)) return false;
  if (read_counter(bench, 3, 0) != again) checker().error("COMPLETIONS[3] changed while the slice was idle");
  return !checker().failed() && enough(bench, 1000);
}

// RESET UNDER SNOOPS
// Lines set up so that the reset meets snoops of every kind: a multi-target SnpUnique on a line with several
// sharers, a forward from a dirty owner, and a WriteBack crossing a SnpUniqueFwd
bool start_snoops(Testbench& bench, LineSource& source, int round) {
  const int first = (5 * round) % AGENTS;
  auto agent = [&](int offset) { return bench.agents[(first + offset) % AGENTS]; };
  for (int i = 0; i < 9; i++) {
    agent(i)->config.request_rate = 0;
    agent(i)->lines.clear();
  }
  auto settled = [&] {
    for (int i = 0; i < 9; i++)
      if (agent(i)->queued() || agent(i)->outstanding()) return false;
    return true;
  };
  uint64_t shared = source.next(), owned = source.next(), written = source.next();

  for (int i = 0; i < 4; i++) {
    agent(i)->enqueue(QueuedRequest{shared, false, ReqOp::READ_SHARED});
    if (!bench.run_until(settled, SWEEP_CYCLES + 3000, "sharing a line")) return false;
  }
  agent(4)->enqueue(QueuedRequest{owned, false, ReqOp::READ_UNIQUE});
  agent(5)->enqueue(QueuedRequest{written, false, ReqOp::READ_UNIQUE});
  if (!bench.run_until(settled, 3000, "owners of two lines")) return false;
  for (int i : {4, 5}) {
    uint64_t line = i == 4 ? owned : written;
    agent(i)->lines = {line};
    agent(i)->config.store_rate = 1.0;
    if (!bench.run_until([&] { return agent(i)->state(line) == Moesi::M; }, 100, "store")) return false;
    agent(i)->config.store_rate = 0;
    agent(i)->lines.clear();
  }

  agent(6)->enqueue(QueuedRequest{shared, false, ReqOp::READ_UNIQUE});
  agent(7)->enqueue(QueuedRequest{owned, false, ReqOp::READ_SHARED});
  agent(8)->enqueue(QueuedRequest{written, false, ReqOp::READ_UNIQUE});
  agent(5)->enqueue(QueuedRequest{written, false, ReqOp::WRITE_BACK});
  return bench.run_until([&] { return bench.snoops_in_flight() > 0; }, 2000, "snoops in flight");
}

// Registers read right after reset, in the first cycle the APB port takes an access
void expect_reset_registers(Testbench& bench) {
  uint32_t status = bench.apb_read(REG_STATUS);
  uint32_t expected = bench.slice() << 4;
  if (status != expected) checker().error("STATUS reads %08x right after reset, expected %08x", status, expected);
  uint32_t enable = bench.apb_read(REG_IRQ_ENABLE);
  if (enable != IRQ_ENABLE_RESET)
    checker().error("IRQ_ENABLE reads %08x after reset, expected %08x", enable, IRQ_ENABLE_RESET);
  uint32_t weight = bench.apb_read(REG_PART_WEIGHT + 4);
  if (weight != 1) checker().error("PART_WEIGHT[1] reads %08x after reset, expected 00000001", weight);
  uint32_t cap = bench.apb_read(REG_PART_CAP + 8);
  if (cap != uint32_t(SHARED_POOL))
    checker().error("PART_CAP[2] reads %08x after reset, expected %08x", cap, uint32_t(SHARED_POOL));
  expect_log(bench, 0, 0, 0, 0, "right after reset");
}

// The neighbour's line needs a forward, and a third reader then needs a SnpUnique to both holders
bool share_again(Testbench& bench, LineSource& source) {
  std::vector<uint64_t> lines(AGENTS);
  for (Agent* agent : bench.agents) {
    lines[agent->id()] = source.next();
    agent->enqueue(QueuedRequest{lines[agent->id()], false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return agents_idle(bench); }, SWEEP_CYCLES + 3000, "first reads after reset")) return false;
  for (Agent* agent : bench.agents)
    agent->enqueue(QueuedRequest{lines[(agent->id() + 1) % AGENTS], false, ReqOp::READ_SHARED});
  if (!bench.run_until([&] { return agents_idle(bench); }, 5000, "reads of the neighbour's line")) return false;
  for (Agent* agent : bench.agents)
    agent->enqueue(QueuedRequest{lines[(agent->id() + 2) % AGENTS], false, ReqOp::READ_UNIQUE});
  return bench.run_until([&] { return agents_idle(bench); }, 10000, "ReadUnique of lines with two holders");
}

bool reset_snoop(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  random_memory(bench);
  bench.configure(MeshConfig::congested(4));
  bench.probe_reset = true;
  bench.reset();
  for (int round = 0; round < 3; round++) {
    // Registers away from their reset values, which the reset must restore
    bench.apb_write(REG_PART_WEIGHT + 4, 5);
    bench.apb_write(REG_PART_CAP + 8, 7);
    bench.apb_write(REG_IRQ_ENABLE, 0x7fe);

    shared_traffic(bench, source, 32);
    for (Agent* agent : bench.agents) agent->config.request_rate = 0.01;
    if (!bench.run(length(options, 2000))) return false;
    if (!start_snoops(bench, source, round)) return false;
    if (!bench.run(uint64_t(bench.random().range(0, 12)))) return false;
    printf("reset with %ld snoops or forwards in flight at cycle %llu, %ld requests completed\n",
           bench.snoops_in_flight(), (unsigned long long)bench.now(), bench.reference().completions());

    // Reset, then the first APB access and the first requests as soon as the ports take them
    MeshConfig mesh = MeshConfig::plain(4);
    mesh.req.latency = 0;
    mesh.rsp_out.latency = 0;
    bench.configure(mesh);
    bench.stop_traffic();
    for (Agent* agent : bench.agents) agent->config = AgentConfig();
    bench.reset(int(bench.random().range(1, 12)));
    expect_reset_registers(bench);
    if (checker().failed()) return false;
    if (!queue_first_reads(bench, source)) return false;
    if (!share_again(bench, source)) return false;
    expect_log(bench, 0, 0, 0, 0, "after the first snoops following reset");
    if (checker().failed()) return false;
    bench.configure(MeshConfig::congested(4));
  }

  shared_traffic(bench, source, 48);
  if (!bench.run(length(options, 4000))) return false;
  return bench.drain() && enough(bench, 400);
}

// BAD CREDIT RETURNS
// A CreditReturn of zero, or of more than the agent's sent and unused shared credits, is logged and ignored as a
// whole. The offender sits alone in a partition whose cap stops it at five credits, so a return taken even in part
// would let the home grant again, and a demand flag cleared by it would stop the grants when the cap rises.
bool bad_credit_return(Testbench& bench, const Options& options) {
  LineSource source(bench.random());
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  const int offender = 2, bystander = AGENTS - 3, partition = 1, first_cap = 5, second_cap = 8;
  Agent* agent = bench.agents[offender];
  if (!bench.run_until([&] { return (bench.apb_read(REG_STATUS) & 1) != 0; }, SWEEP_CYCLES + 100, "sweep end"))
    return false;
  std::vector<int> map(AGENTS, 0);
  map[offender] = partition;
  set_map(bench, map);
  bench.apb_write(REG_PART_CAP + 4 * partition, first_cap);
  if (!bench.run(AGENTS + IO_PORTS + 10)) return false;

  agent->hold_shared = true;
  agent->enqueue(QueuedRequest{source.next(), false, ReqOp::READ_SHARED});
  if (!bench.run_until([&] { return agents_idle(bench) && agent->shared_credits() == first_cap; }, 2000,
                       "shared credits up to the cap"))
    return false;
  auto expect_held = [&](int credits, uint64_t cycles, const char* when) {
    for (uint64_t i = 0; i < cycles && !checker().failed(); i++) {
      bench.cycle();
      if (agent->shared_credits() != credits)
        checker().error("agent %d holds %d shared credits %s, expected %d", offender, agent->shared_credits(), when,
                        credits);
    }
    return !checker().failed();
  };
  if (!expect_held(first_cap, 200, "under its partition's cap")) return false;

  const uint32_t offender_error = ERR_CREDIT << 28 | unsigned(offender);
  const uint32_t bystander_error = ERR_CREDIT << 28 | unsigned(bystander);
  bench.send_bad_credit_return(offender, 0);
  if (!expect_held(first_cap, 100, "after a CreditReturn of zero")) return false;
  expect_log(bench, 1u << ERR_CREDIT, 1, offender_error, offender_error, "after a CreditReturn of zero");
  bench.send_bad_credit_return(offender, first_cap + 1);
  if (!expect_held(first_cap, 100, "after a CreditReturn of one more than it holds")) return false;
  expect_log(bench, 1u << ERR_CREDIT, 2, offender_error, offender_error,
             "after a CreditReturn of one more than the agent holds");
  bench.send_bad_credit_return(bystander, 1);
  if (!bench.run(100)) return false;
  expect_log(bench, 1u << ERR_CREDIT, 3, offender_error, bystander_error,
             "after a CreditReturn from an agent with no shared credit");
  bench.send_bad_credit_return(offender, 15);
  if (!expect_held(first_cap, 100, "after a CreditReturn of 15")) return false;
  expect_log(bench, 1u << ERR_CREDIT, 4, offender_error, offender_error, "after a CreditReturn of 15");
  if (!expect_irq(bench, false, 10, "credit errors with their interrupt disabled")) return false;

  // The demand flag survived the ignored returns, so a higher cap brings exactly the difference
  bench.apb_write(REG_PART_CAP + 4 * partition, second_cap);
  if (!bench.run_until([&] { return agent->shared_credits() == second_cap; }, 500, "grants up to the raised cap"))
    return false;
  if (!expect_held(second_cap, 200, "under the raised cap")) return false;

  // A return of everything it holds is good and logs nothing
  agent->hold_shared = false;
  if (!bench.run_until([&] { return bench.quiet(); }, 2000, "good CreditReturn")) return false;
  if (!bench.run(100)) return false;
  expect_log(bench, 1u << ERR_CREDIT, 4, offender_error, offender_error, "after a good CreditReturn");
  bench.apb_write(REG_PART_CAP + 4 * partition, SHARED_POOL);
  if (checker().failed()) return false;

  // Traffic goes on, and the drain finds the pool whole
  private_traffic(bench, source, 8);
  if (!bench.run(length(options, 3000))) return false;
  return bench.drain() && enough(bench, 100);
}

struct Test {
  const char* name;
  bool (*run)(Testbench&, const Options&);
  bool later;  // needs a unit the home does not have yet
};

const Test tests[] = {
    {"random_main", random_main, false},
    {"random_init", random_init, false},
    {"first_access", first_access, false},
    {"reset_traffic", reset_traffic, false},
    {"writeback_read", writeback_read, false},
    {"read_error", read_error, false},
    {"write_error", write_error, false},
    {"credit_overflow", credit_overflow, false},
    {"wrong_slice", wrong_slice, false},
    {"link_credit_error", link_credit_error, false},
    {"line_reuse", line_reuse, false},
    {"miss_stream", miss_stream, false},
    {"stale_hit", stale_hit, false},
    {"same_bank", same_bank, false},
    {"ecc_inject", ecc_inject, false},
    {"reserved_overflow", reserved_overflow, false},
    {"counters", counters, false},
    {"bad_credit_return", bad_credit_return, false},
    {"random_shared", random_shared, false},
    {"hot_line", hot_line, false},
    {"upgrade_race", upgrade_race, false},
    {"writeback_snoop", writeback_snoop, false},
    {"filter_hit", filter_hit, false},
    {"atomics", atomics, false},
    {"bad_atomic", bad_atomic, false},
    {"partitions", partitions, false},
    {"io_coherent", io_coherent, true},
    {"random_stash", random_stash, false},
    {"full_sets", full_sets, true},
    {"hot_set", hot_set, true},
    {"partition_order", partition_order, false},
    {"stray_answers", stray_answers, false},
    {"remap", remap, false},
    {"atomic_hot", atomic_hot, false},
    {"atomic_counter", atomic_counter, false},
    {"reset_snoop", reset_snoop, false},
    {"upgrade_lost_copy", upgrade_lost_copy, false},
    {"atomic_self_snoop", atomic_self_snoop, false},
    {"read_once_store", read_once_store, true},
    {"same_set_commit", same_set_commit, false},
    {"drain_link", drain_link, false},
    {"drain_writeback", drain_writeback, false},
    {"way_wait_wake", way_wait_wake, false},
    {"drain_free_way", drain_free_way, false},
    {"atomic_owner", atomic_owner, false},
    {"atomic_writeback", atomic_writeback, false},
    {"atomic_read_error", atomic_read_error, false},
    {"partition_conflict", partition_conflict, false},
    {"evict_stream", evict_stream, false},
    {"victim_request", victim_request, false},
    {"victim_writeback", victim_writeback, false},
    {"full_filter", full_filter, false},
    {"io_partial_owned", io_partial_owned, false},
    {"io_full_held", io_full_held, false},
    {"io_id_order", io_id_order, false},
    {"io_id_overtake", io_id_overtake, false},
    {"io_stream", io_stream, false},
    {"io_refusals", io_refusals, false},
    {"io_credit_wait", io_credit_wait, false},
    {"io_reset", io_reset, false},
    {"partition_caps", partition_caps, false},
    {"io_write_stream", io_write_stream, false},
    {"req_link_overrun", req_link_overrun, false},
    {"done_burst", done_burst, false},
    {"done_wait", done_wait, false},
    {"done_wait_atomic", done_wait_atomic, false},
    {"done_wait_io", done_wait_io, false},
    {"done_wait_writeback", done_wait_writeback, false},
    {"io_read_dropped_owner", io_read_dropped_owner, false},
    {"upgrade_sole_sharer", upgrade_sole_sharer, false},
    {"stash_decline_upgrade", stash_decline_upgrade, false},
    {"stash_decline_dirty_owner", stash_decline_dirty_owner, false},
    {"stash_open_offers", stash_open_offers, false},
    {"stash_two_slices", stash_two_slices, false},
    {"stash_forward_txn", stash_forward_txn, false},
    {"stash_write_stale_target", stash_write_stale_target, false},
    {"stash_from_owner", stash_from_owner, false},
    {"stash_cross_partition", stash_cross_partition, false},
    {"stash_self_target", stash_self_target, false},
    {"stash_read_error", stash_read_error, false},
    {"stash_write_slow_holder", stash_write_slow_holder, false},
    {"stash_unique_held_owner", stash_unique_held_owner, false},
    {"stash_write_held_owner", stash_write_held_owner, false},
    {"stash_dropped_owner", stash_dropped_owner, false},
    {"stash_shared_owner_slow", stash_shared_owner_slow, false},
    {"stash_full_set", stash_full_set, false},
    {"stash_handoff_free_way", stash_handoff_free_way, false},
    {"stash_double_compack", stash_double_compack, false},
    {"stash_bad_target", stash_bad_target, false},
    {"stash_io_partial_dirty", stash_io_partial_dirty, false},
    {"stash_reset", stash_reset, false},
    {"stash_counters", stash_counters, false},
    {"io_stash_stream", io_stash_stream, false},
    {"snoop_storm", snoop_storm, false},
    {"scrub_single_bit", scrub_single_bit, false},
    {"scrub_double_bit", scrub_double_bit, false},
    {"scrub_adjacent_read", scrub_adjacent_read, false},
    {"scrub_way_wait", scrub_way_wait, false},
    {"filter_hit_scrub", filter_hit_scrub, false},
    {"scrub_pass_time", scrub_pass_time, false},
    {"scrub_interval_change", scrub_interval_change, false},
    {"scrub_disable", scrub_disable, false},
    {"scrub_reset", scrub_reset, false},
    {"regulate", regulate, false},
    {"regulate_change", regulate_change, false},
    {"regulate_writeback", regulate_writeback, false},
    {"regulate_zero", regulate_zero, false},
    {"regulate_same_line", regulate_same_line, false},
    {"regulate_io_credit", regulate_io_credit, false},
    {"regulate_atomic", regulate_atomic, false},
    {"regulate_reset", regulate_reset, false},
    {"req_link_no_credit", req_link_no_credit, false},
    {"mem_error_same_cycle", mem_error_same_cycle, false},
    {"completions_partition", completions_partition, false},
};

}  // namespace

int main(int argc, char** argv) {
  Options options;
  std::string name = "random_main";
  for (int i = 1; i < argc; i++) {
    std::string argument = argv[i];
    auto value = [&](const char* key) -> const char* {
      size_t size = strlen(key);
      return argument.compare(0, size, key) == 0 ? argv[i] + size : nullptr;
    };
    if (const char* text = value("+test=")) name = text;
    if (const char* text = value("+seed=")) options.seed = strtoull(text, nullptr, 0);
    if (const char* text = value("+cycles=")) options.cycles = strtoull(text, nullptr, 0);
    if (const char* text = value("+slice=")) options.slice = unsigned(strtoul(text, nullptr, 0)) & 15;
    if (argument == "+verbose") checker().verbose = true;
    if (argument == "--list") {
      for (const Test& test : tests) printf("%s%s\n", test.name, test.later ? " later" : "");
      return 0;
    }
  }

  const Test* test = nullptr;
  for (const Test& candidate : tests)
    if (name == candidate.name) test = &candidate;
  if (!test) {
    printf("FAIL %s: no such test\n", name.c_str());
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed(int(options.seed));
  // A failed design assertion is reported as a test failure with the cycle, not as an abort
  context->fatalOnError(false);
  // Random initial state for every flop and memory, so the design must not rely on initial values
  if (name == "random_init") context->randReset(2);

  bool pass;
  uint64_t cycles;
  {
    Testbench bench(context.get(), options.seed, options.slice);
    pass = test->run(bench, options) && !checker().failed();
    cycles = bench.now();

    // Coverage goes to coverage.dat or to +verilator+coverage+file+PATH, whatever the result. The counters live in
    // the model, so they are written before the bench deletes it.
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }
  if (checker().failed()) pass = false;
  printf("%s %s seed=%llu agents=%d cycles=%llu%s%s\n", pass ? "PASS" : "FAIL", test->name,
         (unsigned long long)options.seed, AGENTS, (unsigned long long)cycles, pass ? "" : ": ",
         pass ? "" : (checker().failed() ? checker().first().c_str() : "no check passed"));
  return pass ? 0 : 1;
}
