#include "scrub_cases.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_STATUS = 0x000, REG_ERR_FIRST = 0x008, REG_ERR_INFO = 0x00C, REG_ERR_COUNT = 0x010,
                   REG_ECC_INJECT = 0x014, REG_SCRUB_CTRL = 0x018, REG_SCRUB_INTERVAL = 0x01C,
                   REG_SCRUB_SET = 0x020, REG_SCRUB_PASSES = 0x024;
constexpr unsigned ERR_ECC_CORRECTED = 1, ERR_ECC_FATAL = 2;
constexpr uint32_t INFO_SCRUB = 1u << 24;
constexpr uint32_t ERR_CLEAR = 1u << 31, ERR_PENDING = 0xffeu;
constexpr uint32_t INJECT_ARM = 1u;
constexpr uint32_t INTERVAL_RESET = 256;

// SCRUB TIMING
constexpr uint64_t FORCE_AGE = 64;  // an owed scrub is forced once raised this long ago
constexpr uint64_t LOG_DELAY = 10;  // a scrub's error is in the log this soon after the scrub issues

// Where a poll of SCRUB_SET first sees the scrub raised in cycle R of an idle slice. The scrub issues in the cycle
// its raise makes it owed or the next, the pointer moves in the cycle after the issue, an APB read may return the
// register as it was in the cycle before its access phase, and back-to-back reads sample every other cycle.
constexpr uint64_t SEEN_EARLIEST = 1, SEEN_LATEST = 5;

uint64_t effective(uint32_t interval) { return interval < 16 ? 16 : interval; }

constexpr uint32_t inject_word(bool two_bits, unsigned way, unsigned bit, unsigned set) {
  return uint32_t(two_bits) << 1 | (way & 15) << 4 | (bit & 127) << 8 | (set & 0x7ff) << 16;
}

constexpr uint32_t ecc_info(unsigned code, unsigned set, unsigned way, bool scrub) {
  return code << 28 | (scrub ? INFO_SCRUB : 0) | (way & 0xff) << 16 | (set & 0xffff);
}

uint64_t length(const Options& options, uint64_t fallback) { return options.cycles ? options.cycles : fallback; }

void fixed_memory(Testbench& bench, uint64_t latency) {
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = latency;
}

// LINES
// New lines, taken round the sets or in a given set
class LinePicker {
 public:
  explicit LinePicker(Testbench& bench) : bench_(bench) {}
  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = bench_.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
      if (!bench_.reference().known(line) && used_.insert(line).second) return line;
    }
  }
  uint64_t next() { return in_set(unsigned(set_++ % FILTER_SETS)); }
  std::vector<uint64_t> take(int count) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < count; i++) lines.push_back(next());
    return lines;
  }

 private:
  Testbench& bench_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

void shuffle(Testbench& bench, std::vector<uint64_t>& lines) {
  for (size_t i = lines.size(); i > 1; i--) std::swap(lines[i - 1], lines[bench.random().range(0, long(i - 1))]);
}

void stream(Agent* agent, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) agent->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_SHARED});
}

bool read_line(Testbench& bench, Agent* agent, uint64_t line, const char* what) {
  agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  return bench.run_until([&] { return agent->queued() == 0 && agent->outstanding() == 0; }, 3000, what);
}

// REGISTER ACCESS
// A write takes effect in the cycle after its access phase, which is the cycle apb_write returns in
uint64_t write_register(Testbench& bench, uint32_t address, uint32_t value) {
  bench.apb_write(address, value);
  return bench.now();
}

struct Sample {
  uint64_t cycle = 0;  // access phase of the read
  uint32_t value = 0;
};

Sample read_register(Testbench& bench, uint32_t address) {
  Sample sample;
  sample.value = bench.apb_read(address);
  sample.cycle = bench.now() - 1;
  return sample;
}

uint32_t scrub_set(Testbench& bench) { return bench.apb_read(REG_SCRUB_SET); }

// Scrubs issued since reset, from SCRUB_PASSES and SCRUB_SET read until a wrap does not fall between them
uint64_t scrub_position(Testbench& bench, uint64_t& cycle) {
  for (;;) {
    uint32_t passes = bench.apb_read(REG_SCRUB_PASSES);
    Sample set = read_register(bench, REG_SCRUB_SET);
    if (bench.apb_read(REG_SCRUB_PASSES) != passes) continue;
    cycle = set.cycle;
    return uint64_t(passes) * FILTER_SETS + set.value;
  }
}

bool expect_register(Testbench& bench, uint32_t address, uint32_t expected, const char* name, const char* when) {
  uint32_t read = bench.apb_read(address);
  if (read != expected) checker().error("%s: %s reads %08x, expected %08x", when, name, read, expected);
  return !checker().failed();
}

// Reads SCRUB_SET back to back until it leaves `from`, which must be by one set, and returns the access cycle of
// the read that saw it
bool next_scrub(Testbench& bench, uint32_t from, uint64_t limit, uint64_t& seen, const char* what) {
  const uint64_t start = bench.now();
  for (;;) {
    Sample sample = read_register(bench, REG_SCRUB_SET);
    if (checker().failed()) return false;
    if (sample.value != from) {
      seen = sample.cycle;
      uint32_t expected = (from + 1) % FILTER_SETS;
      if (sample.value != expected)
        checker().error("%s: SCRUB_SET went from %u to %u, expected %u", what, from, sample.value, expected);
      return !checker().failed();
    }
    if (bench.now() - start > limit) {
      checker().error("%s: SCRUB_SET stayed at %u for %llu cycles", what, from, (unsigned long long)limit);
      return false;
    }
  }
}

// SCRUB_SET must hold its value for the given number of cycles
bool pointer_holds(Testbench& bench, uint32_t expected, uint64_t cycles, const char* what) {
  const uint64_t end = bench.now() + cycles;
  while (bench.now() < end && !checker().failed()) {
    Sample sample = read_register(bench, REG_SCRUB_SET);
    if (sample.value != expected) {
      checker().error("%s: SCRUB_SET moved from %u to %u in cycle %llu", what, expected, sample.value,
                      (unsigned long long)sample.cycle);
      return false;
    }
  }
  return !checker().failed();
}

bool expect_between(uint64_t seen, uint64_t low, uint64_t high, uint64_t origin, const char* what) {
  if (seen < low || seen > high)
    checker().error("%s: seen %lld cycles after the reference point, expected %lld to %lld", what,
                    (long long)(seen - origin), (long long)(low - origin), (long long)(high - origin));
  return !checker().failed();
}

// Runs until the scrubber has moved at least to the given pointer value, polling now and then
bool pointer_reaches(Testbench& bench, uint32_t set, uint64_t limit, const char* what) {
  const uint64_t start = bench.now();
  for (;;) {
    uint32_t now_at = scrub_set(bench);
    if (checker().failed()) return false;
    if (now_at >= set) return true;
    if (bench.now() - start > limit) {
      checker().error("%s: SCRUB_SET is %u after %llu cycles, expected %u", what, now_at, (unsigned long long)limit,
                      set);
      return false;
    }
    uint64_t gap = (set - now_at) > 4 ? 8 * (set - now_at) : 0;
    if (!bench.run(std::min<uint64_t>(gap, 2000))) return false;
  }
}

// ERROR LOG
struct Log {
  uint32_t pending = 0;  // bit c for code c
  unsigned count = 0;
  uint32_t first = 0, latest = 0;
};

Log read_log(Testbench& bench) {
  Log log;
  uint32_t status = bench.apb_read(REG_ERR_COUNT);
  log.pending = status & ERR_PENDING;
  log.count = (status >> 16) & 0xfff;
  log.first = bench.apb_read(REG_ERR_FIRST);
  log.latest = bench.apb_read(REG_ERR_INFO);
  return log;
}

bool expect_log(Testbench& bench, uint32_t pending, unsigned count, uint32_t first, uint32_t latest,
                const char* when) {
  Log log = read_log(bench);
  if (log.pending != pending)
    checker().error("%s: ERR_COUNT.PENDING is %03x, expected %03x", when, log.pending >> 1, pending >> 1);
  if (log.count != count) checker().error("%s: ERR_COUNT.COUNT is %u, expected %u", when, log.count, count);
  if (log.first != first) checker().error("%s: ERR_FIRST is %08x, expected %08x", when, log.first, first);
  if (log.latest != latest) checker().error("%s: ERR_INFO is %08x, expected %08x", when, log.latest, latest);
  return !checker().failed();
}

void clear_log(Testbench& bench) { bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | ERR_PENDING); }

// Arms the injection and sends one read of a new line, whose row write carries the error. The scrubber must be off.
bool inject(Testbench& bench, Agent* agent, uint64_t line, bool two_bits, unsigned way, unsigned bit) {
  const uint32_t word = inject_word(two_bits, way, bit, set_of(line));
  bench.apb_write(REG_ECC_INJECT, word | INJECT_ARM);
  if (!read_line(bench, agent, line, "read that carries the injected error")) return false;
  return expect_register(bench, REG_ECC_INJECT, word, "ECC_INJECT", "after the row write");
}

bool sweep_done(Testbench& bench) {
  return bench.run_until([&] { return (bench.apb_read(REG_STATUS) & 1) != 0; }, SWEEP_CYCLES + 100, "sweep end");
}

bool idle_start(Testbench& bench) {
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 20);
  bench.reset();
  return open_ports(bench) && sweep_done(bench);
}

// ERROR FOUND BY A SCRUB
// The injected line's set is read only by the scrubber, which runs two passes at INTERVAL 16
bool scrub_found(Testbench& bench, bool two_bits) {
  if (!idle_start(bench)) return false;
  LinePicker picker(bench);
  const unsigned code = two_bits ? ERR_ECC_FATAL : ERR_ECC_CORRECTED;
  const unsigned set = FILTER_SETS / 2 + 7, way = 0;
  Agent* holder = bench.agents[1];
  Agent* reader = bench.agents[2];
  const uint64_t line = picker.in_set(set);

  if (!expect_register(bench, REG_SCRUB_CTRL, 0, "SCRUB_CTRL", "after reset") ||
      !expect_register(bench, REG_SCRUB_INTERVAL, INTERVAL_RESET, "SCRUB_INTERVAL", "after reset") ||
      !expect_register(bench, REG_SCRUB_SET, 0, "SCRUB_SET", "after reset") ||
      !expect_register(bench, REG_SCRUB_PASSES, 0, "SCRUB_PASSES", "after reset"))
    return false;
  if (!inject(bench, holder, line, two_bits, way, two_bits ? 9 : 5)) return false;
  if (!expect_state(holder, line, Moesi::E, "after the injected read")) return false;
  if (!expect_log(bench, 0, 0, 0, 0, "before the scrubber runs")) return false;

  // Up to the scrub of the set nothing is logged
  const uint32_t interval = 16;
  bench.apb_write(REG_SCRUB_INTERVAL, interval);
  const uint64_t start = write_register(bench, REG_SCRUB_CTRL, 1);
  if (!pointer_reaches(bench, set - 2, (set + 2) * interval + 200, "pointer short of the injected set")) return false;
  if (!expect_log(bench, 0, 0, 0, 0, "before the scrub of the set")) return false;
  uint32_t at = scrub_set(bench);
  uint64_t seen = 0;
  while (at != set + 1 && !checker().failed()) {
    if (!next_scrub(bench, at, 4 * interval, seen, "scrubs up to the injected set")) return false;
    at = (at + 1) % FILTER_SETS;
  }
  if (!bench.run(LOG_DELAY)) return false;
  const uint32_t info = ecc_info(code, set, way, true);
  if (!expect_log(bench, 1u << code, 1, info, info, "after the scrub of the set")) return false;
  if (two_bits) {
    bench.reference().entry_lost(line);
    if (!bench.irq) checker().error("irq_o is low after an uncorrectable error, whose interrupt is on at reset");
  } else if (bench.irq) {
    checker().error("irq_o is high after a corrected error, whose interrupt is off at reset");
  }

  // First pass, timed from the enable
  const uint64_t pass_cycles = uint64_t(FILTER_SETS) * interval;
  while (bench.now() < start + pass_cycles - 100 && !checker().failed()) {
    if (bench.apb_read(REG_SCRUB_PASSES) != 0) {
      checker().error("SCRUB_PASSES counted a wrap %llu cycles after the enable, before %u scrubs could issue",
                      (unsigned long long)(bench.now() - start), FILTER_SETS);
      return false;
    }
    bench.run(std::min<uint64_t>(1000, start + pass_cycles - 100 - bench.now()));
  }
  Sample passes;
  do {
    passes = read_register(bench, REG_SCRUB_PASSES);
  } while (passes.value == 0 && passes.cycle < start + pass_cycles + 2 * FORCE_AGE && !checker().failed());
  if (passes.value != 1) {
    checker().error("SCRUB_PASSES reads %u %llu cycles after the enable, expected 1", passes.value,
                    (unsigned long long)(passes.cycle - start));
    return false;
  }
  printf("first pass of %d sets at INTERVAL %u seen %llu cycles after the enable (bound %llu)\n", FILTER_SETS,
         interval, (unsigned long long)(passes.cycle - start), (unsigned long long)(pass_cycles + FORCE_AGE));
  if (!expect_between(passes.cycle, start + pass_cycles + SEEN_EARLIEST, start + pass_cycles + FORCE_AGE + 3, start,
                      "end of the first pass"))
    return false;
  if (!expect_register(bench, REG_SCRUB_SET, 0, "SCRUB_SET", "at the wrap")) return false;
  if (!bench.run(LOG_DELAY)) return false;
  if (!expect_log(bench, 1u << code, 1, info, info, "after the first pass")) return false;

  // The next request to the line: decided on the corrected entry, or a miss after the lost one
  const long reads = bench.memory.reads;
  long holder_snoops = 0;
  bench.on_snoop = [&](const SnpFlit& flit) {
    if (line_of(flit.addr << OFFSET_W) == line && int(flit.tgt) == holder->id()) holder_snoops++;
  };
  if (!read_line(bench, reader, line, "read of the scrubbed line")) return false;
  bench.on_snoop = nullptr;
  if (two_bits) {
    if (!expect_state(reader, line, Moesi::E, "read after the lost entry") ||
        !expect_state(holder, line, Moesi::E, "holder after the lost entry"))
      return false;
    if (holder_snoops != 0) checker().error("the holder of the lost entry was snooped %ld times", holder_snoops);
    if (bench.memory.reads != reads + 1)
      checker().error("the read after the lost entry made %ld memory reads, expected 1", bench.memory.reads - reads);

    // The holder's copy is outside the filter now, so it is dropped before the drain
    holder->drop_clean_lines();
  } else {
    if (holder_snoops != 1)
      checker().error("the read of the corrected line snooped its holder %ld times, expected 1", holder_snoops);
  }
  if (checker().failed()) return false;

  // Second pass finds nothing
  const uint64_t second_end = start + 2 * pass_cycles + FORCE_AGE + 100;
  while (bench.apb_read(REG_SCRUB_PASSES) < 2 && !checker().failed()) {
    if (bench.now() > second_end) {
      checker().error("the second pass did not end within %llu cycles of the enable",
                      (unsigned long long)(second_end - start));
      return false;
    }
    bench.run(500);
  }
  if (!bench.run(LOG_DELAY)) return false;
  if (!expect_log(bench, 1u << code, 1, info, info, "after the second pass")) return false;
  bench.apb_write(REG_SCRUB_CTRL, 0);
  return bench.drain();
}

// FILTER-HIT STREAMS
// Every agent reads lines of its own, which then hold filter entries for the streams below
bool fill_filter(Testbench& bench, LinePicker& picker, int per_agent, std::vector<std::vector<uint64_t>>& lines) {
  lines.assign(AGENTS, {});
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    lines[agent->id()] = picker.take(per_agent);
    stream(agent, lines[agent->id()]);
  }
  return bench.run_until([&] { return agents_idle(bench); }, 400000, "filling the filter");
}

// Round r reads the lines of the agent r places up, shuffled, so each request hits an entry held by others
void hit_rounds(Testbench& bench, const std::vector<std::vector<uint64_t>>& lines, int rounds) {
  for (Agent* agent : bench.agents) {
    agent->issued = 0;
    for (int round = 1; round <= rounds; round++) {
      std::vector<uint64_t> other = lines[(agent->id() + round) % AGENTS];
      shuffle(bench, other);
      stream(agent, other);
    }
  }
}

bool stream_started(Testbench& bench) {
  bool first = bench.run_until(
      [&] {
        for (Agent* agent : bench.agents)
          if (agent->issued) return true;
        return false;
      },
      2000, "first request of the stream");
  return first && bench.run(1000);
}

bool starved(Testbench& bench) {
  for (Agent* agent : bench.agents)
    if (agent->queued() == 0) {
      checker().error("agent %d ran out of requests inside the window, so the measurement is void", agent->id());
      return true;
    }
  return false;
}

int fitting_lines(int wanted) { return std::max(1, std::min(wanted, FILTER_SETS * FILTER_WAYS / (2 * AGENTS))); }

// PASS TIME
// Enables the scrubber and times the first three wraps of SCRUB_PASSES from the enable
bool time_passes(Testbench& bench, uint32_t interval, const char* load) {
  bench.apb_write(REG_SCRUB_INTERVAL, interval);
  const uint64_t start = write_register(bench, REG_SCRUB_CTRL, 1);
  const uint64_t pass = uint64_t(FILTER_SETS) * effective(interval);
  for (uint32_t k = 1; k <= 3; k++) {
    const uint64_t earliest = start + k * pass + SEEN_EARLIEST, latest = start + k * pass + FORCE_AGE + 3;
    Sample passes;
    do {
      passes = read_register(bench, REG_SCRUB_PASSES);
    } while (passes.value < k && passes.cycle <= latest + 200 && !checker().failed());
    if (checker().failed()) return false;
    if (passes.value != k) {
      checker().error("%s at INTERVAL %u: SCRUB_PASSES reads %u %llu cycles after the enable, expected %u", load,
                      interval, passes.value, (unsigned long long)(passes.cycle - start), k);
      return false;
    }
    printf("%s at INTERVAL %u: pass %u seen %llu cycles after the enable (bound %llu)\n", load, interval, k,
           (unsigned long long)(passes.cycle - start), (unsigned long long)(k * pass + FORCE_AGE));
    std::string what = std::string(load) + ", wrap " + std::to_string(k);
    if (!expect_between(passes.cycle, earliest, latest, start, what.c_str())) return false;
  }
  bench.apb_write(REG_SCRUB_CTRL, 0);
  return true;
}

}  // namespace

bool scrub_single_bit(Testbench& bench, const Options& options) {
  (void)options;
  return scrub_found(bench, false);
}

bool scrub_double_bit(Testbench& bench, const Options& options) {
  (void)options;
  return scrub_found(bench, true);
}

// A scrub and a read of a new line of the same erroneous set, the read sent one cycle later each round, so that
// its RAM read moves from well before the scrub's to well after it. Exactly one of the two logs the error.
bool scrub_adjacent_read(Testbench& bench, const Options& options) {
  (void)options;
  if (!idle_start(bench)) return false;
  LinePicker picker(bench);
  const uint32_t interval = 100;
  const int first_offset = -36, last_offset = 8;
  Agent* injector = bench.agents[0];
  Agent* racer = bench.agents[1];
  Agent* later = bench.agents[2];
  bench.apb_write(REG_SCRUB_INTERVAL, interval);

  std::vector<int> found_by_scrub;
  for (int offset = first_offset; offset <= last_offset; offset++) {
    const uint32_t set = scrub_set(bench);
    clear_log(bench);
    if (!inject(bench, injector, picker.in_set(set), false, 0, 5)) return false;
    const uint64_t line = picker.in_set(set);

    const uint64_t start = write_register(bench, REG_SCRUB_CTRL, 1);
    if (!bench.run(start + interval + offset - bench.now())) return false;
    racer->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    uint64_t seen = 0;
    if (!next_scrub(bench, set, interval + FORCE_AGE, seen, "scrub beside the read")) return false;
    bench.apb_write(REG_SCRUB_CTRL, 0);
    if (!expect_between(seen, start + interval + SEEN_EARLIEST, start + interval + FORCE_AGE + SEEN_LATEST, start,
                        "scrub beside the read"))
      return false;
    if (!settle(bench, "read beside the scrub") || !bench.run(LOG_DELAY)) return false;

    Log log = read_log(bench);
    const uint32_t info = ecc_info(ERR_ECC_CORRECTED, set, 0, false);
    if (log.count != 1 || log.first != log.latest || (log.latest & ~INFO_SCRUB) != info) {
      checker().error("send offset %d: %u errors logged, first %08x, latest %08x, expected one of %08x with or "
                      "without the scrub bit",
                      offset, log.count, log.first, log.latest, info);
      return false;
    }
    found_by_scrub.push_back((log.latest & INFO_SCRUB) != 0);

    // The row was written back corrected
    if (!read_line(bench, later, picker.in_set(set), "later read of the row")) return false;
    if (!expect_log(bench, log.pending, 1, log.first, log.latest, "after a later read of the row")) return false;
  }

  // The scrub logs once the read comes late enough, and from then on
  std::string pattern;
  for (int found : found_by_scrub) pattern += found ? 'S' : 'R';
  printf("logged by the read (R) or the scrub (S), send offsets %d to %d: %s\n", first_offset, last_offset,
         pattern.c_str());
  size_t crossing = pattern.find('S');
  if (crossing == std::string::npos || pattern.find('R', crossing) != std::string::npos)
    checker().error("the scrub bit does not switch once from the read to the scrub as the read comes later");
  else if (crossing < 8 || pattern.size() - crossing < 9)
    checker().error("the crossing at send offset %d leaves fewer than 8 rounds on one side",
                    first_offset + int(crossing));
  if (checker().failed()) return false;
  return bench.drain();
}

// A double-bit error in a set whose every way has a live transaction (CompAck held) and two misses parked on it. The
// scrub invalidates the way, whose transaction keeps it until it finishes. In the first round that transaction is
// released first and the older miss takes its way, in the second it is released last and the older miss takes a
// victim.
bool scrub_way_wait(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 2) {
    checker().error("scrub_way_wait needs %d agents, the build has %d", FILTER_WAYS + 2, AGENTS);
    return false;
  }
  if (!idle_start(bench)) return false;
  LinePicker picker(bench);
  const unsigned way = 5;
  const uint32_t interval = 16;
  bench.apb_write(REG_SCRUB_INTERVAL, interval);

  long bi_snoops = 0;
  int bi_target = -1;
  bench.on_snoop = [&](const SnpFlit& flit) {
    if (flit.htid >= unsigned(TRACKERS)) {
      bi_snoops++;
      bi_target = int(flit.tgt);
    }
  };

  for (int round = 0; round < 2; round++) {
    const uint32_t set = (scrub_set(bench) + 2) % FILTER_SETS;
    clear_log(bench);
    std::vector<uint64_t> lines;
    for (int i = 0; i < FILTER_WAYS; i++) {
      lines.push_back(picker.in_set(set));
      bench.agents[i]->hold_acks = true;
    }
    for (int i = 0; i < FILTER_WAYS; i++)
      if (!read_line(bench, bench.agents[i], lines[i], "filling the set")) return false;

    // A miss parks on the full set. A second one parks behind it, and its row write is the last one to the set, so
    // it carries the error and no request reads the set after it.
    Agent* parked = bench.agents[FILTER_WAYS];
    Agent* second = bench.agents[FILTER_WAYS + 1];
    const uint64_t miss = picker.in_set(set), second_miss = picker.in_set(set);
    parked->enqueue(QueuedRequest{miss, false, ReqOp::READ_SHARED});
    if (!bench.run(100)) return false;
    const uint32_t word = inject_word(true, way, 9, set);
    bench.apb_write(REG_ECC_INJECT, word | INJECT_ARM);
    second->enqueue(QueuedRequest{second_miss, false, ReqOp::READ_SHARED});
    if (!bench.run(100)) return false;
    if (!expect_register(bench, REG_ECC_INJECT, word, "ECC_INJECT", "after the second miss parked")) return false;
    if (!expect_log(bench, 0, 0, 0, 0, "with the misses parked")) return false;
    if (!bench.run(200)) return false;
    if (parked->outstanding() == 0 || second->outstanding() == 0) {
      checker().error("round %d: a miss completed while every way of its set had a live transaction", round);
      return false;
    }

    // The scrub finds the error
    bench.apb_write(REG_SCRUB_CTRL, 1);
    if (!bench.run_until([&] { return ((bench.apb_read(REG_ERR_COUNT) >> 16) & 0xfff) != 0; }, 6 * interval + 200,
                         "scrub of the set"))
      return false;
    bench.apb_write(REG_SCRUB_CTRL, 0);
    const uint32_t info = ecc_info(ERR_ECC_FATAL, set, way, true);
    if (!expect_log(bench, 1u << ERR_ECC_FATAL, 1, info, info, "after the scrub")) return false;
    bench.reference().entry_lost(lines[way]);

    // The invalidated way still has its transaction, so the misses stay parked
    if (!bench.run(300)) return false;
    if (parked->outstanding() == 0 || second->outstanding() == 0) {
      checker().error("round %d: the miss took the invalidated way while its transaction was live", round);
      return false;
    }

    std::vector<int> order;
    if (round == 0) order.push_back(int(way));
    for (int i = 0; i < FILTER_WAYS; i++)
      if (i != int(way)) order.push_back(i);
    if (round == 1) order.push_back(int(way));
    const long bi_before = bi_snoops;
    bench.agents[order[0]]->hold_acks = false;
    if (!bench.run_until([&] { return parked->outstanding() == 0 && parked->queued() == 0; }, 600,
                         "parked miss after the first release"))
      return false;
    if (!expect_state(parked, miss, Moesi::E, "parked miss")) return false;
    if (round == 0 && bi_snoops != bi_before)
      checker().error("round 0: the parked miss back-invalidated a line although the scrubbed way was free");
    if (round == 1 && (bi_snoops != bi_before + 1 || bi_target != order[0]))
      checker().error("round 1: %ld back-invalidation snoops, the last to agent %d, expected one to agent %d",
                      bi_snoops - bi_before, bi_target, order[0]);
    if (checker().failed()) return false;
    for (size_t i = 1; i < order.size(); i++) {
      bench.agents[order[i]]->hold_acks = false;
      if (!bench.run(20)) return false;
    }
    if (!settle(bench, "released transactions")) return false;

    // The holder of the lost entry is no longer snooped, so its copy goes before the next round
    bench.agents[way]->drop_clean_lines();
    if (!expect_log(bench, 1u << ERR_ECC_FATAL, 1, info, info, "after the releases")) return false;
  }
  bench.on_snoop = nullptr;
  return bench.drain();
}

// The filter-hit target with the scrubber at its shortest interval, written as 0
bool filter_hit_scrub(Testbench& bench, const Options& options) {
  LinePicker picker(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 120);
  bench.reset();
  const uint64_t window = length(options, 10000);
  const int per_agent = fitting_lines(int((window + SWEEP_CYCLES + 2000) * 1.2 / AGENTS) + 64);
  std::vector<std::vector<uint64_t>> lines;
  if (!fill_filter(bench, picker, per_agent, lines)) return false;

  bench.apb_write(REG_SCRUB_INTERVAL, 0);
  if (!expect_register(bench, REG_SCRUB_INTERVAL, 0, "SCRUB_INTERVAL", "after a write of 0")) return false;
  bench.apb_write(REG_SCRUB_CTRL, 1);
  hit_rounds(bench, lines, 1);
  if (!stream_started(bench)) return false;

  uint64_t first_cycle = 0, last_cycle = 0;
  const uint64_t first = scrub_position(bench, first_cycle);
  const long start = bench.requests_accepted;
  if (!bench.run(window) || starved(bench)) return false;
  const long accepted = bench.requests_accepted - start;
  const uint64_t last = scrub_position(bench, last_cycle);

  // Raises come every 16 cycles, and up to two may be owed at either end of the window
  const double expected = double(last_cycle - first_cycle) / 16.0;
  const double rate = double(accepted) / double(window);
  printf("filter-hit reads with scrubs: %ld requests accepted in %llu cycles, %.3f per cycle (target 0.90)\n",
         accepted, (unsigned long long)window, rate);
  printf("scrubs: SCRUB_SET and SCRUB_PASSES moved by %llu in %llu cycles, expected %.1f\n",
         (unsigned long long)(last - first), (unsigned long long)(last_cycle - first_cycle), expected);
  if (std::fabs(double(last - first) - expected) >= 3.0)
    checker().error("the scrubber issued %llu scrubs in %llu cycles at INTERVAL 16, expected %.1f within 3",
                    (unsigned long long)(last - first), (unsigned long long)(last_cycle - first_cycle), expected);
  if (rate < 0.9) checker().error("filter-hit reads with scrubs %.3f per cycle is below the target of 0.90", rate);
  if (checker().failed()) return false;
  bench.apb_write(REG_SCRUB_CTRL, 0);
  return bench.drain();
}

// Pass time at a small filter, idle at two intervals and under a saturated filter-hit stream
bool scrub_pass_time(Testbench& bench, const Options& options) {
  (void)options;
  for (uint32_t interval : {16u, 100u}) {
    if (!idle_start(bench) || !time_passes(bench, interval, "idle")) return false;
    if (!bench.drain()) return false;
  }

  LinePicker picker(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 120);
  bench.reset();
  if (!sweep_done(bench)) return false;
  std::vector<std::vector<uint64_t>> lines;
  if (!fill_filter(bench, picker, fitting_lines(FILTER_SETS * FILTER_WAYS), lines)) return false;

  // Enough rounds to outlast three passes at 16 with a request every cycle
  const int per_round = AGENTS * int(lines[0].size());
  const int rounds = std::min(AGENTS - 1, int(3 * FILTER_SETS * 16 + 2000) / per_round + 1);
  hit_rounds(bench, lines, rounds);
  if (!stream_started(bench)) return false;
  const long start = bench.requests_accepted;
  const uint64_t begin = bench.now();
  if (!time_passes(bench, 16, "saturated") || starved(bench)) return false;
  printf("saturated stream: %.3f accepted requests per cycle while timed\n",
         double(bench.requests_accepted - start) / double(bench.now() - begin));
  return bench.drain();
}

// INTERVAL lowered and raised in mid-count on an idle slice, and a value below 16
bool scrub_interval_change(Testbench& bench, const Options& options) {
  (void)options;
  if (!idle_start(bench)) return false;
  uint64_t seen = 0;

  // Lowered from 1,000 to 16 with 600 cycles of the old count left
  bench.apb_write(REG_SCRUB_INTERVAL, 1000);
  const uint64_t enabled = write_register(bench, REG_SCRUB_CTRL, 1);
  if (!pointer_holds(bench, 0, 400 - (bench.now() - enabled), "old count of 1,000")) return false;
  uint64_t written = write_register(bench, REG_SCRUB_INTERVAL, 16);
  uint32_t set = 0;
  for (int n = 1; n <= 4; n++) {
    if (!next_scrub(bench, set, 1000, seen, "after the lowering")) return false;
    const uint64_t raise = written + 16 * uint64_t(n);
    std::string what = "scrub " + std::to_string(n) + " after the lowering";
    if (!expect_between(seen, raise + SEEN_EARLIEST, raise + SEEN_LATEST, written, what.c_str())) return false;
    set++;
  }

  // Raised from 16 to 1,000 just after a scrub
  written = write_register(bench, REG_SCRUB_INTERVAL, 1000);
  for (int n = 1; n <= 2; n++) {
    if (!next_scrub(bench, set, 1100, seen, "after the raise")) return false;
    const uint64_t raise = written + 1000 * uint64_t(n);
    std::string what = "scrub " + std::to_string(n) + " after the raise";
    if (!expect_between(seen, raise + SEEN_EARLIEST, raise + SEEN_LATEST, written, what.c_str())) return false;
    set++;
  }

  // Rewritten with the same value in mid-count, which reloads the count as any write does
  if (!bench.run(400)) return false;
  written = write_register(bench, REG_SCRUB_INTERVAL, 1000);
  if (!next_scrub(bench, set, 1100, seen, "after a rewrite of 1,000")) return false;
  if (!expect_between(seen, written + 1000 + SEEN_EARLIEST, written + 1000 + SEEN_LATEST, written,
                      "scrub after a rewrite of 1,000 in mid-count"))
    return false;
  set++;
  written = write_register(bench, REG_SCRUB_INTERVAL, 1000);
  if (!next_scrub(bench, set, 1100, seen, "after a rewrite of 1,000")) return false;
  if (!expect_between(seen, written + 1000 + SEEN_EARLIEST, written + 1000 + SEEN_LATEST, written,
                      "scrub after a rewrite of 1,000 just after a scrub"))
    return false;
  set++;

  // A value below 16 reads back as written and acts as 16
  written = write_register(bench, REG_SCRUB_INTERVAL, 5);
  if (!expect_register(bench, REG_SCRUB_INTERVAL, 5, "SCRUB_INTERVAL", "after a write of 5")) return false;
  for (int n = 1; n <= 3; n++) {
    if (!next_scrub(bench, set, 1000, seen, "at INTERVAL 5")) return false;
    const uint64_t raise = written + 16 * uint64_t(n);
    std::string what = "scrub " + std::to_string(n) + " at INTERVAL 5";
    if (!expect_between(seen, raise + SEEN_EARLIEST, raise + SEEN_LATEST, written, what.c_str())) return false;
    set++;
  }
  printf("scrubs followed the interval through %u sets\n", set);

  // Under light traffic a raised scrub takes a free slot and does not wait to be forced. With a new request at
  // most every 8 cycles, a scrub owed for 16 cycles has passed at least 14 slots with nothing else to issue.
  LinePicker picker(bench);
  Agent* reader = bench.agents[3];
  written = write_register(bench, REG_SCRUB_INTERVAL, 100);
  uint64_t last_request = 0;
  uint64_t slowest = 0;
  for (int n = 1; n <= 6; n++) {
    const uint64_t raise = written + 100 * uint64_t(n);
    for (;;) {
      if (bench.now() >= last_request + 8 && reader->queued() == 0) {
        reader->enqueue(QueuedRequest{picker.next(), false, ReqOp::READ_SHARED});
        last_request = bench.now();
      }
      Sample sample = read_register(bench, REG_SCRUB_SET);
      if (checker().failed()) return false;
      if (sample.value != set) {
        seen = sample.cycle;
        break;
      }
      if (bench.now() > raise + 2 * FORCE_AGE) {
        checker().error("no scrub %llu cycles after a raise under light traffic", (unsigned long long)(2 * FORCE_AGE));
        return false;
      }
    }
    set = (set + 1) % FILTER_SETS;
    slowest = std::max(slowest, seen - raise);
    std::string what = "scrub " + std::to_string(n) + " under light traffic";
    if (!expect_between(seen, raise + SEEN_EARLIEST, raise + 16 + SEEN_LATEST, written, what.c_str())) return false;
  }
  printf("under light traffic the slowest scrub was seen %llu cycles after its raise\n", (unsigned long long)slowest);
  if (!settle(bench, "light traffic")) return false;
  bench.apb_write(REG_SCRUB_CTRL, 0);
  if (!expect_log(bench, 0, 0, 0, 0, "at the end")) return false;
  return bench.drain();
}

// A disable just after a scrub has issued, which still logs its error, and a disable under traffic with a scrub
// owed, which is dropped. The pointer and pass count stay, no scrub issues while disabled, and the enable resumes
// from the pointer with its first raise a full interval later.
bool scrub_disable(Testbench& bench, const Options& options) {
  (void)options;
  if (!idle_start(bench)) return false;
  LinePicker picker(bench);

  // Issued before the disable
  const uint32_t interval = 16;
  const uint32_t set = scrub_set(bench);
  if (!inject(bench, bench.agents[0], picker.in_set(set), false, 0, 5)) return false;
  bench.apb_write(REG_SCRUB_INTERVAL, interval);
  bool issued = false;
  for (uint64_t delay = 0; delay <= 4 && !issued; delay++) {
    const uint64_t start = write_register(bench, REG_SCRUB_CTRL, 1);
    if (!bench.run(start + interval + delay - bench.now())) return false;
    bench.apb_write(REG_SCRUB_CTRL, 0);
    const uint32_t after = scrub_set(bench);
    issued = after != set;
    if (issued && after != set + 1) checker().error("SCRUB_SET went from %u to %u across a disable", set, after);
    if (!issued && !expect_log(bench, 0, 0, 0, 0, "disable before the scrub issued")) return false;
  }
  if (!issued) {
    checker().error("no scrub issued within 4 cycles of its raise on an idle slice");
    return false;
  }
  if (!bench.run(LOG_DELAY)) return false;
  const uint32_t info = ecc_info(ERR_ECC_CORRECTED, set, 0, true);
  if (!expect_log(bench, 1u << ERR_ECC_CORRECTED, 1, info, info, "scrub issued before the disable")) return false;
  if (!pointer_holds(bench, set + 1, 10 * interval, "idle and disabled")) return false;
  clear_log(bench);

  // A miss stream keeps the arbiter busy, so a raised scrub can wait
  const uint32_t slow = 100;
  bench.apb_write(REG_SCRUB_INTERVAL, slow);
  for (Agent* agent : bench.agents) {
    agent->config.queue_limit = 16;
    stream(agent, picker.take(400));
  }
  if (!stream_started(bench)) return false;
  int tries = 0;
  bool caught = false;
  uint64_t enabled = write_register(bench, REG_SCRUB_CTRL, 1);
  uint64_t raise = enabled + slow;
  while (!caught && tries++ < 40 && !checker().failed()) {
    while (raise < bench.now() + 2) raise += slow;
    const uint32_t before = scrub_set(bench);
    if (!bench.run(raise + 1 - bench.now())) return false;
    if (scrub_set(bench) != before) {
      raise += slow;
      continue;
    }
    bench.apb_write(REG_SCRUB_CTRL, 0);
    const uint32_t after = scrub_set(bench);
    if (after != before) {
      enabled = write_register(bench, REG_SCRUB_CTRL, 1);
      raise = enabled + slow;
      continue;
    }
    caught = true;
    const uint32_t passes = bench.apb_read(REG_SCRUB_PASSES);
    if (!pointer_holds(bench, before, 3 * slow, "disabled with a scrub owed")) return false;
    if (!expect_register(bench, REG_SCRUB_PASSES, passes, "SCRUB_PASSES", "while disabled")) return false;
    enabled = write_register(bench, REG_SCRUB_CTRL, 1);
    uint64_t seen = 0;
    if (!next_scrub(bench, before, slow + 2 * FORCE_AGE, seen, "first scrub after the enable")) return false;
    if (seen < enabled + slow + SEEN_EARLIEST)
      checker().error("the first scrub after the enable came %llu cycles after it, before its raise at %u, so the "
                      "owed scrub was not dropped",
                      (unsigned long long)(seen - enabled), slow);
    if (checker().failed()) return false;
    printf("owed scrub dropped at set %u on try %d, the next came %llu cycles after the enable\n", before, tries,
           (unsigned long long)(seen - enabled));
  }
  if (!caught) {
    checker().error("no scrub was still owed when the disable took effect in %d tries", tries - 1);
    return false;
  }
  if (starved(bench) || !bench.drain()) return false;
  return expect_log(bench, 0, 0, 0, 0, "after the stream");
}

// Resets in mid-pass under traffic. The first access after each reset, a read of SCRUB_SET or an enable, comes in the
// first cycle out of reset. The registers read their reset values, no scrub issues before the enable, the first
// scrub reads set 0, and an error planted ahead of the pointer before the reset is not found.
bool scrub_reset(Testbench& bench, const Options& options) {
  (void)options;
  LinePicker picker(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench, 20);
  bench.reset();

  // Traffic stays in the upper half of the filter, away from the planted errors, and the last agent plants them
  Agent* injector = bench.agents[AGENTS - 1];
  std::vector<std::vector<uint64_t>> traffic(AGENTS);
  for (int a = 0; a + 1 < AGENTS; a++)
    for (int i = 0; i < 16; i++) traffic[a].push_back(picker.in_set(FILTER_SETS / 2 + (16 * a + i) % (FILTER_SETS / 2)));
  auto start_traffic = [&] {
    for (Agent* agent : bench.agents) {
      agent->config = AgentConfig();
      if (agent == injector) continue;
      agent->lines = traffic[agent->id()];
      agent->config.request_rate = 0.05;
      agent->config.store_rate = 0.05;
      agent->config.drop_rate = 0.01;
      agent->config.queue_limit = 6;
    }
  };

  uint32_t planted = 0;  // set of the error planted before the last reset, 0 for none
  for (int round = 0; round < 4; round++) {
    if (round > 0) {
      printf("reset %d at SCRUB_SET %u, SCRUB_PASSES %u\n", round, scrub_set(bench),
             bench.apb_read(REG_SCRUB_PASSES));
      bench.reset(int(bench.random().range(1, 12)));
    }
    const bool enable_first = round % 2 == 0;
    if (enable_first) {
      bench.apb_write(REG_SCRUB_CTRL, 1);
      if (!expect_register(bench, REG_SCRUB_SET, 0, "SCRUB_SET", "after reset")) return false;
    } else {
      if (!expect_register(bench, REG_SCRUB_SET, 0, "SCRUB_SET", "first cycle after reset") ||
          !expect_register(bench, REG_SCRUB_CTRL, 0, "SCRUB_CTRL", "after reset"))
        return false;
    }
    if (!expect_register(bench, REG_SCRUB_INTERVAL, INTERVAL_RESET, "SCRUB_INTERVAL", "after reset") ||
        !expect_register(bench, REG_SCRUB_PASSES, 0, "SCRUB_PASSES", "after reset") ||
        !expect_register(bench, REG_ECC_INJECT, 0, "ECC_INJECT", "after reset") ||
        !expect_log(bench, 0, 0, 0, 0, "after reset"))
      return false;
    start_traffic();
    if (!sweep_done(bench)) return false;

    // Disabled at reset, so nothing moves until the enable
    if (!enable_first) {
      if (!pointer_holds(bench, 0, 4 * INTERVAL_RESET, "disabled after reset")) return false;
      bench.apb_write(REG_SCRUB_CTRL, 1);
    }
    const uint64_t written = write_register(bench, REG_SCRUB_INTERVAL, 16);
    uint64_t seen = 0;
    if (!next_scrub(bench, 0, 16 + 2 * FORCE_AGE, seen, "first scrub after reset")) return false;
    if (seen < written + 16 + SEEN_EARLIEST)
      checker().error("the first scrub after reset came %llu cycles after the interval write, before its raise",
                      (unsigned long long)(seen - written));
    if (checker().failed()) return false;

    // The error planted before the reset went with the sweep
    if (planted) {
      if (!pointer_reaches(bench, planted + 2, 16 * (planted + 2) + 500, "pointer past the planted set")) return false;
      if (!bench.run(LOG_DELAY) || !expect_log(bench, 0, 0, 0, 0, "pointer past the error planted before reset"))
        return false;
    }
    if (round == 3) break;

    // A full pass in the first round, so the pass count has something to lose
    if (round == 0 &&
        !bench.run_until([&] { return bench.apb_read(REG_SCRUB_PASSES) >= 1; }, FILTER_SETS * 16 + 1000, "first pass"))
      return false;

    // An error ahead of the pointer, and the reset before the scrubber reaches it
    bench.apb_write(REG_SCRUB_CTRL, 0);
    planted = (scrub_set(bench) + 40) % (FILTER_SETS / 2);
    if (planted < 2) planted += 2;
    if (!inject(bench, injector, picker.in_set(planted), true, 0, 9)) return false;
    bench.apb_write(REG_SCRUB_CTRL, 1);
    const uint32_t stop = planted - uint32_t(bench.random().range(2, 30));
    if (!pointer_reaches(bench, stop, 16 * 40 + 500, "pointer short of the planted set")) return false;
    if (scrub_set(bench) >= planted) {
      checker().error("the pointer passed the planted set before the reset");
      return false;
    }
  }
  bench.apb_write(REG_SCRUB_CTRL, 0);
  return bench.drain();
}

}  // namespace rb
