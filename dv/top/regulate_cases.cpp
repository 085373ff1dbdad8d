#include "regulate_cases.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_AGENT_MAP = 0x080, REG_IO_MAP = 0x0C0, REG_COUNTERS = 0x100, REG_BW_CTRL = 0x200,
                   REG_BW_READS = 0x220, REG_BW_WRITES = 0x240, REG_BW_THROTTLED = 0x260;
constexpr uint32_t BW_CTRL_RESET = 0x00202000;

// PARTITIONS
// Agents 0 to 23 form partition A and agents 24 to 31 partition B. Only A's regulator is ever enabled.
constexpr int PART_A = 0, PART_B = 1, PART_PORT = 2;
constexpr int B_FIRST = 24;
constexpr uint32_t ONLY_A = 1u << PART_A;

constexpr uint64_t WINDOW = 10000;
constexpr uint64_t WARM_UP = 1000;  // first request to the start of a window

uint32_t bw_ctrl(bool enable, uint32_t rate, uint32_t burst) {
  return uint32_t(enable) | (rate & 0x3ff) << 4 | (burst & 0x3ff) << 16;
}

double rate_lines(uint32_t rate) { return double(rate == 0 ? 1 : std::min<uint32_t>(rate, 512)) / 256; }

double burst_lines(uint32_t burst) { return double(std::max<uint32_t>(burst, 32)); }

int partition_of(int agent) { return agent < B_FIRST ? PART_A : PART_B; }

uint64_t length(const Options& options, uint64_t fallback) { return options.cycles ? options.cycles : fallback; }

bool default_build() {
  if (AGENTS != 32) checker().error("the regulator tests need the 32 agents of the default build, not %d", AGENTS);
  return !checker().failed();
}

// LINES
// New lines round the filter sets, skipping the sets a test keeps for itself
class LinePicker {
 public:
  explicit LinePicker(Testbench& bench) : bench_(bench) {}
  void keep_out(unsigned set) { kept_.insert(set % FILTER_SETS); }
  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = bench_.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
      if (!bench_.reference().known(line) && used_.insert(line).second) return line;
    }
  }
  // The first of count lines in a row in one 4 KiB page of the slice
  uint64_t in_page(int count) {
    constexpr int page_w = SLICE_LSB - OFFSET_W;
    for (;;) {
      const uint64_t first = (bench_.random().next() & ((1ULL << (LINE_W - page_w)) - 1)) << page_w;
      bool free = true;
      for (int i = 0; i < count; i++)
        free &= !bench_.reference().known(first + i) && !used_.count(first + i) && !kept_.count(set_of(first + i));
      if (!free) continue;
      for (int i = 0; i < count; i++) used_.insert(first + i);
      return first;
    }
  }
  uint64_t next() {
    unsigned set;
    do set = unsigned(set_++ % FILTER_SETS);
    while (kept_.count(set));
    return in_set(set);
  }

 private:
  Testbench& bench_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
  std::set<unsigned> kept_;
};

// MEMORY LINES PER PARTITION
// Every line a test sends is given the partition it is charged to, and the memory model's AR and AW handshakes are
// counted against it. A back-invalidation write is charged to the partition that chose the victim, so such lines
// get a write owner of their own.
class MemoryTally {
 public:
  explicit MemoryTally(Testbench& bench) : bench_(bench) { attach(); }
  ~MemoryTally() { detach(); }

  void attach() {
    bench_.memory.watch_read = [this](uint64_t pa) { seen(pa, false); };
    bench_.memory.watch_write = [this](uint64_t pa) { seen(pa, true); };
  }
  void detach() {
    bench_.memory.watch_read = nullptr;
    bench_.memory.watch_write = nullptr;
  }
  void clear() {
    reads.fill(0);
    writes.fill(0);
  }
  void own(uint64_t line, int partition) { owner_[line] = partition; }
  void own_write(uint64_t line, int partition) { write_owner_[line] = partition; }

  std::array<long, PARTITIONS> reads{}, writes{};
  std::function<void(uint64_t line, bool write)> on_access;

 private:
  void seen(uint64_t pa, bool write) {
    const uint64_t line = line_of(pa);
    auto owner = write_owner_.find(line);
    if (!write || owner == write_owner_.end()) owner = owner_.find(line);
    if (owner == owner_.end()) {
      checker().error("memory %s of line %010llx, which the test charged to no partition", write ? "write" : "read",
                      (unsigned long long)line);
      return;
    }
    (write ? writes : reads)[owner->second]++;
    if (on_access) on_access(line, write);
  }

  Testbench& bench_;
  std::unordered_map<uint64_t, int> owner_, write_owner_;
};

// STREAMS
// Keeps the backlog of every streaming agent topped up with ReadShared misses of new lines
class Streams {
 public:
  Streams(Testbench& bench, LinePicker& picker, MemoryTally& tally) : bench_(bench), picker_(picker), tally_(tally) {}

  void start(int first, int last) {
    for (int a = first; a <= last; a++) {
      Agent* agent = bench_.agents[a];
      agent->config = AgentConfig();
      agent->config.queue_limit = 16;
      agent->hold_issue = false;
      streaming_.insert(a);
    }
  }
  void stop(int first, int last) {
    for (int a = first; a <= last; a++) {
      streaming_.erase(a);
      bench_.agents[a]->backlog.clear();
    }
  }
  void stop_all() { stop(0, AGENTS - 1); }
  std::function<void()> also;  // another feeder, called every cycle
  void feed() {
    if (also) also();
    for (int a : streaming_) {
      Agent* agent = bench_.agents[a];
      while (agent->backlog.size() < 8) {
        const uint64_t line = picker_.next();
        tally_.own(line, partition_of(a));
        agent->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_SHARED});
      }
    }
  }
  bool run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !checker().failed(); i++) {
      feed();
      bench_.cycle();
    }
    return !checker().failed();
  }
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    const uint64_t start = bench_.now();
    while (!done()) {
      if (checker().failed()) return false;
      if (bench_.now() - start >= limit) {
        checker().error("%s did not happen within %llu cycles", what, (unsigned long long)limit);
        return false;
      }
      feed();
      bench_.cycle();
    }
    return !checker().failed();
  }
  // Waits for the first request of the given agents, and then the warm-up
  bool warm_up(int first, int last) {
    auto started = [&] {
      for (int a = first; a <= last; a++)
        if (bench_.agents[a]->issued) return true;
      return false;
    };
    return run_until(started, SWEEP_CYCLES + 2000, "first request of the stream") && run(WARM_UP);
  }

 private:
  Testbench& bench_;
  LinePicker& picker_;
  MemoryTally& tally_;
  std::set<int> streaming_;
};

// SET-UP
// The setting of every regulator test: a plain mesh, a 120-cycle memory without backpressure, B's agents mapped
void start_run(Testbench& bench, MemoryTally& tally) {
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 120;
  bench.reset();
  tally.clear();
  tally.attach();
}

void map_partitions(Testbench& bench) {
  uint32_t map = 0;
  for (int k = 0; k < 8; k++) map |= uint32_t(PART_B) << (4 * k);
  bench.apb_write(REG_AGENT_MAP + 4 * (B_FIRST / 8), map);
}

uint64_t write_ctrl(Testbench& bench, int partition, uint32_t value) {
  bench.apb_write(REG_BW_CTRL + 4 * partition, value);
  return bench.now() - 1;
}

// LINE COUNTERS
struct Counters {
  uint32_t reads = 0, writes = 0;
  uint64_t first = 0, last = 0;  // access phases of the two reads
};

Counters read_lines(Testbench& bench, int partition) {
  Counters counters;
  counters.reads = bench.apb_read(REG_BW_READS + 4 * partition);
  counters.first = bench.now() - 1;
  counters.writes = bench.apb_read(REG_BW_WRITES + 4 * partition);
  counters.last = bench.now() - 1;
  return counters;
}

// The lines between two reads of the counters. The two counters are read a few cycles apart, so the window is
// taken as the longest span that either could have counted for the upper bounds and the shortest for the lower.
struct Window {
  long reads = 0, writes = 0, lines = 0;
  uint64_t longest = 0, shortest = 0;
};

Window window_of(const Counters& start, const Counters& end) {
  Window window;
  window.reads = long(uint32_t(end.reads - start.reads));
  window.writes = long(uint32_t(end.writes - start.writes));
  window.lines = window.reads + window.writes;
  window.longest = end.last - start.first;
  window.shortest = end.first - start.last;
  return window;
}

// B + W × R / 256 + c, the most A's trackers may be charged over W cycles
long guarantee(uint64_t cycles, uint32_t rate, uint32_t burst, int constant) {
  return long(std::floor(burst_lines(burst) + double(cycles) * rate_lines(rate) + constant));
}

// 95 % of W × R / 256, the least a partition that asks for more than its rate must get
long rate_share(uint64_t cycles, uint32_t rate) { return long(std::ceil(0.95 * double(cycles) * rate_lines(rate))); }

bool expect_lines(const char* what, const Window& window, long low, long high) {
  printf("%s: %ld lines (%ld read, %ld written) in %llu cycles, expected %ld to %ld\n", what, window.lines,
         window.reads, window.writes, (unsigned long long)window.longest, low, high);
  if (window.lines < low || window.lines > high)
    checker().error("%s: %ld lines, expected %ld to %ld", what, window.lines, low, high);
  return !checker().failed();
}

uint32_t throttled(Testbench& bench, int partition) { return bench.apb_read(REG_BW_THROTTLED + 4 * partition); }

// COMPLETION COUNTERS
struct Service {
  uint32_t completions = 0, wait = 0;  // low words of COMPLETIONS and WAIT
};

Service read_service(Testbench& bench, int partition) {
  Service service;
  service.completions = bench.apb_read(REG_COUNTERS + 16 * partition);
  service.wait = bench.apb_read(REG_COUNTERS + 16 * partition + 8);
  return service;
}

// Mean cycles from arrival to completion of a partition's requests that completed between two cycles
double mean_latency(Testbench& bench, long first_request, int partition, uint64_t from, uint64_t to, long& count) {
  double total = 0;
  count = 0;
  for (long id = first_request; const RefRequest* request = bench.reference().request(id); id++) {
    if (partition_of(request->agent) != partition || !request->completed || !request->arrived) continue;
    if (request->completion <= from || request->completion > to) continue;
    total += double(request->completion - request->arrival);
    count++;
  }
  return count ? total / double(count) : 0;
}

// Mean cycles a partition's requests spent after the request buffer over a window, their latency less the mean
// wait for a tracker that WAIT / COMPLETIONS gives
double time_after_buffer(Testbench& bench, long first_request, int partition, uint64_t from, uint64_t to,
                         const Service& start, const Service& end, long& completed) {
  const double latency = mean_latency(bench, first_request, partition, from, to, completed);
  const uint32_t done = end.completions - start.completions;
  const double wait = done ? double(uint32_t(end.wait - start.wait)) / double(done) : 0;
  return latency - wait;
}

// END OF A RUN
// Every line counter must equal what the memory saw for its partition, and every regulator that stayed disabled
// must show no throttled cycle. A's regulator is disabled first, so that its trackers drain at once.
bool finish_run(Testbench& bench, MemoryTally& tally, Streams& streams, uint32_t enabled) {
  streams.stop_all();
  streams.also = nullptr;
  bench.stop_traffic();
  for (Agent* agent : bench.agents) agent->hold_issue = false;
  for (int partition = 0; partition < PARTITIONS; partition++)
    if ((enabled >> partition) & 1) bench.apb_write(REG_BW_CTRL + 4 * partition, BW_CTRL_RESET);
  if (!bench.run_until([&] { return bench.quiet(); }, 40000, "the slice going quiet")) return false;
  if (!bench.run(50)) return false;
  for (int partition = 0; partition < PARTITIONS; partition++) {
    const uint32_t reads = bench.apb_read(REG_BW_READS + 4 * partition);
    const uint32_t writes = bench.apb_read(REG_BW_WRITES + 4 * partition);
    const uint32_t waited = throttled(bench, partition);
    if (reads || writes || waited)
      printf("partition %d: BW_READS %u, BW_WRITES %u, BW_THROTTLED %u; the memory saw %ld reads and %ld writes\n",
             partition, reads, writes, waited, tally.reads[partition], tally.writes[partition]);
    if (reads != uint32_t(tally.reads[partition]) || writes != uint32_t(tally.writes[partition]))
      checker().error("partition %d: BW_READS %u and BW_WRITES %u, but the memory saw %ld reads and %ld writes",
                      partition, reads, writes, tally.reads[partition], tally.writes[partition]);
    if (!((enabled >> partition) & 1) && waited != 0)
      checker().error("partition %d: BW_THROTTLED reads %u, but its regulator was never enabled", partition, waited);
  }
  if (checker().failed()) return false;
  tally.detach();
  return bench.drain();
}

// A's requests are all ReadShared misses of new lines, so every one that has arrived and has not been read at AR is
// still to be charged
class PendingReads {
 public:
  PendingReads(Testbench& bench, const MemoryTally& tally) : bench_(bench), tally_(tally) {
    bench.on_request = [this](const ReqFlit& flit, const Meta&) {
      if (partition_of(int(flit.src)) == PART_A && flit.opcode == ReqOp::READ_SHARED) arrivals_++;
    };
  }
  ~PendingReads() { bench_.on_request = nullptr; }
  long pending() const { return arrivals_ - tally_.reads[PART_A]; }
  bool none() const { return pending() == 0 && bench_.req_pending() == 0; }

 private:
  Testbench& bench_;
  const MemoryTally& tally_;
  long arrivals_ = 0;
};

void hold_partition_a(Testbench& bench, bool hold) {
  for (int a = 0; a < B_FIRST; a++) bench.agents[a]->hold_issue = hold;
}

// Runs until the access phase of the next APB access can be no earlier than the given cycle
bool run_to(Streams& streams, Testbench& bench, uint64_t cycle) {
  return bench.now() + 1 >= cycle || streams.run(cycle - 1 - bench.now());
}

// BACK-INVALIDATION BURST
// B fills sets kept out of every stream with dirty lines. A's misses into those sets then choose every victim, so
// every back-invalidation write is charged to A.
constexpr int BI_SETS = 8, BI_MISSES = 40;
constexpr unsigned BI_FIRST_SET = 1000;
constexpr uint64_t BI_WRITE_LIMIT = 32;  // B's dirty SnpRespData at the home to the write's AW

void keep_bi_sets(LinePicker& picker) {
  for (int set = 0; set < BI_SETS; set++) picker.keep_out(BI_FIRST_SET + unsigned(set));
}

bool fill_bi_sets(Testbench& bench, LinePicker& picker, MemoryTally& tally) {
  std::vector<std::vector<uint64_t>> lines(AGENTS - B_FIRST);
  for (int set = 0; set < BI_SETS; set++)
    for (int way = 0; way < FILTER_WAYS; way++) {
      const uint64_t line = picker.in_set(BI_FIRST_SET + unsigned(set));
      tally.own(line, PART_B);
      tally.own_write(line, PART_A);
      lines[size_t(set * FILTER_WAYS + way) % lines.size()].push_back(line);
    }
  for (size_t k = 0; k < lines.size(); k++) {
    Agent* agent = bench.agents[B_FIRST + int(k)];
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    for (uint64_t line : lines[k]) agent->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
  }
  if (!settle(bench, "B taking the lines of the full sets", 5000)) return false;
  for (size_t k = 0; k < lines.size(); k++) {
    Agent* agent = bench.agents[B_FIRST + int(k)];
    agent->lines = lines[k];
    agent->config.store_rate = 1.0;
  }
  auto dirty = [&] {
    for (size_t k = 0; k < lines.size(); k++)
      for (uint64_t line : lines[k])
        if (bench.agents[B_FIRST + int(k)]->state(line) != Moesi::M) return false;
    return true;
  };
  const bool done = bench.run_until(dirty, 3000, "B storing to every line of the full sets");
  for (size_t k = 0; k < lines.size(); k++) {
    Agent* agent = bench.agents[B_FIRST + int(k)];
    agent->config.store_rate = 0;
    agent->lines.clear();
  }
  return done;
}

// Every back-invalidation write must reach AW soon after its dirty data reaches the home
class BiWatch {
 public:
  BiWatch(Testbench& bench, MemoryTally& tally) : bench_(bench), tally_(tally) {
    bench.on_snoop = [this](const SnpFlit& flit) { snoops += flit.htid >= unsigned(TRACKERS); };
    bench.on_dat_in = [this](const DatFlit& flit, const Meta& meta) {
      if (flit.opcode == DatOp::SNP_RESP_DATA && flit.dirty && flit.htid >= unsigned(TRACKERS)) {
        answered_[meta.line] = bench_.now();
        answers++;
      }
    };
    tally.on_access = [this](uint64_t line, bool write) {
      auto found = answered_.find(line);
      if (!write || found == answered_.end()) return;
      const uint64_t delay = bench_.now() - found->second;
      worst = std::max(worst, delay);
      writes++;
      if (delay > BI_WRITE_LIMIT)
        checker().error("back-invalidation write of line %010llx reached AW %llu cycles after its dirty data, more "
                        "than %llu", (unsigned long long)line, (unsigned long long)delay,
                        (unsigned long long)BI_WRITE_LIMIT);
      answered_.erase(found);
    };
  }
  ~BiWatch() {
    bench_.on_snoop = nullptr;
    bench_.on_dat_in = nullptr;
    tally_.on_access = nullptr;
  }
  long snoops = 0, answers = 0, writes = 0;  // back-invalidation snoops, dirty answers, and their writes at AW
  uint64_t worst = 0;

 private:
  Testbench& bench_;
  MemoryTally& tally_;
  std::unordered_map<uint64_t, uint64_t> answered_;
};

// The misses go out in one cycle, spread over the given agents and the full sets. The one victim pointer moves on
// round the ways, and a way of an earlier miss whose transaction has closed is a candidate like any other. The
// misses' CompAcks are held until every write is seen, so that every victim is one of B's dirty lines.
void send_bi_misses(Testbench& bench, LinePicker& picker, MemoryTally& tally, int first, int last) {
  for (int a = first; a <= last; a++) {
    Agent* agent = bench.agents[a];
    agent->config = AgentConfig();
    agent->config.queue_limit = 16;
    agent->hold_acks = true;
  }
  for (int miss = 0; miss < BI_MISSES; miss++) {
    const uint64_t line = picker.in_set(BI_FIRST_SET + unsigned(miss % BI_SETS));
    tally.own(line, PART_A);
    bench.agents[first + miss % (last - first + 1)]->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  }
}

void release_acks(Testbench& bench) {
  for (Agent* agent : bench.agents) agent->hold_acks = false;
}

// PORT STREAM
// I/O port 0 keeps 16 ReadOnce bursts of 16 idle lines open under four IDs
class PortStream {
 public:
  static constexpr int BURST_LINES = 16;
  static constexpr size_t OPEN = 16;

  PortStream(Testbench& bench, LinePicker& picker, MemoryTally& tally)
      : bench_(bench), picker_(picker), tally_(tally), port_(bench.io[0]), reference_beat_(port_->on_read_beat) {
    port_->on_read_beat = [this](int port, uint64_t pa, int bytes, const LineData& data, bool first) {
      if (++lines == BURST_LINES) first_burst_done = bench_.now();
      reference_beat_(port, pa, bytes, data, first);
    };
  }
  ~PortStream() { port_->on_read_beat = reference_beat_; }

  void start() {
    port_->ready_chance = 1.0;
    lines = 0;
    first_burst_done = 0;
    started = bench_.now();
    reads_before_ = port_->ar_taken;
    running_ = true;
  }
  bool reading() const { return port_->ar_taken > reads_before_; }
  void stop() { running_ = false; }
  void feed() {
    while (running_ && port_->busy() < OPEN) {
      const uint64_t first = picker_.in_page(BURST_LINES);
      for (int i = 0; i < BURST_LINES; i++) tally_.own(first + uint64_t(i), PART_PORT);
      IoBurst burst;
      burst.id = next_id_++ % 4;
      burst.addr = pa_of(first, bench_.slice());
      burst.len = BURST_LINES - 1;
      port_->submit(burst);
    }
  }
  IoMaster* port() { return port_; }

  long lines = 0;  // read beats, one line each
  uint64_t started = 0, first_burst_done = 0;

 private:
  Testbench& bench_;
  LinePicker& picker_;
  MemoryTally& tally_;
  IoMaster* port_;
  std::function<void(int, uint64_t, int, const LineData&, bool)> reference_beat_;
  bool running_ = false;
  unsigned next_id_ = 0;
  long reads_before_ = 0;
};

void map_port(Testbench& bench) { bench.apb_write(REG_IO_MAP, PART_PORT); }

long shared_granted(Testbench& bench) {
  long granted = 0;
  for (int a = 0; a < B_FIRST; a++) granted += bench.agents[a]->shared_granted;
  return granted;
}

// Shared credits charged to A as its agents count them: granted, less returned and less freed by completions
long shared_charge(Testbench& bench) {
  long charge = 0;
  for (int a = 0; a < B_FIRST; a++) {
    const Agent* agent = bench.agents[a];
    charge += agent->shared_granted - agent->shared_returned - agent->shared_done;
  }
  return charge;
}

}  // namespace

// SHARE OF THE MEMORY PORT
// B streams alone, then beside A at RATE 8 and at RATE 32. A must move its rate within the guarantee, and at
// RATE 8 B must keep 90 % of the lines it moved alone.
bool regulate(Testbench& bench, const Options& options) {
  if (!default_build()) return false;
  const uint64_t window_cycles = length(options, WINDOW);
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);

  long b_reference = 0;
  double b_after_buffer = 0;
  const uint32_t rates[] = {0, 8, 32};
  for (uint32_t rate : rates) {
    start_run(bench, tally);
    map_partitions(bench);
    const uint32_t burst = 32;
    if (rate) write_ctrl(bench, PART_A, bw_ctrl(true, rate, burst));
    const long first_request = next_request(bench);
    streams.start(B_FIRST, AGENTS - 1);
    if (rate) streams.start(0, B_FIRST - 1);
    if (!streams.warm_up(0, AGENTS - 1)) return false;

    // Window, with A's line counters read next to its ends so that A's span stays close to the window
    const Counters b_start = read_lines(bench, PART_B);
    const Service a_service_start = read_service(bench, PART_A), b_service_start = read_service(bench, PART_B);
    const uint32_t a_waited = throttled(bench, PART_A);
    const Counters a_start = read_lines(bench, PART_A);
    const uint64_t from = bench.now();
    if (!streams.run(window_cycles)) return false;
    const uint64_t to = bench.now();
    const Counters a_end = read_lines(bench, PART_A), b_end = read_lines(bench, PART_B);
    const Service a_service_end = read_service(bench, PART_A), b_service_end = read_service(bench, PART_B);
    const uint32_t a_waited_end = throttled(bench, PART_A);
    const Window a = window_of(a_start, a_end), b = window_of(b_start, b_end);

    if (!rate) {
      long completed = 0;
      b_reference = b.lines;
      b_after_buffer =
          time_after_buffer(bench, first_request, PART_B, from, to, b_service_start, b_service_end, completed);
      printf("B alone: %ld lines in %llu cycles, %.1f cycles after the request buffer over %ld requests\n", b.lines,
             (unsigned long long)b.longest, b_after_buffer, completed);
      if (a.lines != 0) checker().error("A moved %ld lines while idle", a.lines);
      if (b_reference == 0) checker().error("B moved no line alone, so the reference is void");
    } else {
      std::string what = "A at RATE " + std::to_string(rate);
      if (!expect_lines(what.c_str(), a, rate_share(a.shortest, rate), guarantee(a.longest, rate, burst, 3)))
        return false;
      printf("A waited on its regulator for %u cycles of the window\n", a_waited_end - a_waited);
      if (a_waited_end == a_waited) checker().error("BW_THROTTLED of A did not step while A streamed at RATE %u", rate);
      if (rate == 8) {
        const long b_floor = long(std::ceil(0.9 * double(b_reference)));
        printf("B beside A at RATE 8: %ld lines, at least %ld (90 %% of %ld alone)\n", b.lines, b_floor, b_reference);
        if (b.lines < b_floor)
          checker().error("B moved %ld lines beside A at RATE 8, below 90 %% of the %ld it moved alone", b.lines,
                          b_reference);
      } else {
        // B's figure against the trackers that A leaves it, which is printed but not checked
        long completed = 0;
        const double a_after_buffer =
            time_after_buffer(bench, first_request, PART_A, from, to, a_service_start, a_service_end, completed);
        const double a_trackers = double(completed) / double(to - from) * a_after_buffer;
        const double budget =
            b_after_buffer > 0 ? (TRACKERS - a_trackers) / b_after_buffer * double(b.longest) : 0;
        printf("B beside A at RATE %u: %ld lines; A holds %.1f trackers on average, which leaves B a tracker budget "
               "of %.0f lines ((%d - %.1f) / %.1f per cycle)\n",
               rate, b.lines, a_trackers, budget, TRACKERS, a_trackers, b_after_buffer);
      }
    }
    if (checker().failed()) return false;
    if (!finish_run(bench, tally, streams, rate ? ONLY_A : 0)) return false;
  }
  return true;
}

// WRITES OF BW_CTRL
// A streams alone. B stays idle, because only A's figures are checked and the first phase alone takes half the
// filter. The window that starts on the enable begins with A's agents held until every request of A has been
// read, so that no unregulated line falls into it.
bool regulate_change(Testbench& bench, const Options& options) {
  (void)options;
  if (!default_build()) return false;
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);
  start_run(bench, tally);
  map_partitions(bench);
  PendingReads pending(bench, tally);
  const uint64_t watchdog = bench.watchdog;
  auto drained = [&](const char* when) {
    if (!pending.none())
      checker().error("%s: %ld requests of A still to be read, so the window would start with old charges", when,
                      pending.pending());
    return !checker().failed();
  };
  auto held_drain = [&](uint64_t limit, const char* what) {
    hold_partition_a(bench, true);
    bool done = streams.run_until([&] { return pending.none(); }, limit, what) && streams.run(20);
    return done && drained(what);
  };
  // A's lines in the first 1,000 cycles after its agents resume at RATE 8
  auto resume_and_measure = [&](const char* what, long lowest, uint32_t burst) {
    const Counters before = read_lines(bench, PART_A);
    hold_partition_a(bench, false);
    if (!streams.run(1000)) return false;
    const Window resumed = window_of(before, read_lines(bench, PART_A));
    return expect_lines(what, resumed, lowest, guarantee(resumed.longest, 8, burst, 3));
  };

  // Unregulated
  streams.start(0, B_FIRST - 1);
  if (!streams.warm_up(0, B_FIRST - 1)) return false;
  Counters start = read_lines(bench, PART_A);
  if (!streams.run(20000)) return false;
  Counters end = read_lines(bench, PART_A);
  const Window free_run = window_of(start, end);
  const double free_rate = double(free_run.lines) / double(free_run.longest);
  printf("A unregulated: %ld lines in %llu cycles, %.3f lines per cycle\n", free_run.lines,
         (unsigned long long)free_run.longest, free_rate);
  uint32_t waited = throttled(bench, PART_A);
  if (waited != 0) checker().error("BW_THROTTLED of A reads %u after 20,000 cycles with its regulator disabled", waited);
  if (checker().failed()) return false;

  // Enable with a raised BURST
  if (!held_drain(3000, "A's reads before the enable")) return false;
  start = read_lines(bench, PART_A);
  uint64_t written = write_ctrl(bench, PART_A, bw_ctrl(true, 8, 64));
  hold_partition_a(bench, false);
  if (!run_to(streams, bench, written + 1 + 5000)) return false;
  end = read_lines(bench, PART_A);
  Window window = window_of(start, end);
  const long bucket_and_rate = 64 + long(std::floor(0.95 * double(window.shortest) * rate_lines(8)));
  if (!expect_lines("A after an enable at RATE 8 and BURST 64", window, bucket_and_rate,
                    guarantee(window.longest, 8, 64, 3)))
    return false;

  // RATE while A waits
  const uint32_t rates[] = {32, 8};
  for (uint32_t rate : rates) {
    waited = throttled(bench, PART_A);
    if (waited == 0) checker().error("A never waited on its regulator at RATE 8");
    start = read_lines(bench, PART_A);
    written = write_ctrl(bench, PART_A, bw_ctrl(true, rate, 64));
    if (!run_to(streams, bench, written + 1 + 5000)) return false;
    end = read_lines(bench, PART_A);
    window = window_of(start, end);
    if (throttled(bench, PART_A) == waited) checker().error("A stopped waiting on its regulator at RATE %u", rate);
    const std::string what = "A after RATE written to " + std::to_string(rate) + " while A waits";
    if (!expect_lines(what.c_str(), window, rate_share(window.shortest, rate), guarantee(window.longest, rate, 64, 3)))
      return false;
  }

  // BURST raised while A waits, then a pause that fills the bucket. A pause keeps requests queued in the agents,
  // so the watchdog is given the pause's length.
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 200));
  bench.watchdog = 12000;
  hold_partition_a(bench, true);
  if (!streams.run(10000) || !drained("after a pause of 10,000 cycles")) return false;
  if (!resume_and_measure("A in the first 1,000 cycles after a pause at BURST 200", 190, 200)) return false;

  // BURST lowered in a pause, which cuts the full bucket
  hold_partition_a(bench, true);
  if (!streams.run(8000)) return false;
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 40));
  if (!streams.run(2000) || !drained("after a pause of 10,000 cycles")) return false;
  if (!resume_and_measure("A in the first 1,000 cycles after BURST lowered to 40 in a pause", 40, 40)) return false;
  bench.watchdog = watchdog;

  // The largest burst at the highest rate. A asks for less than two lines per cycle, so only a level that wrapped
  // could close the gate.
  write_ctrl(bench, PART_A, bw_ctrl(true, 512, 1023));
  hold_partition_a(bench, true);
  if (!streams.run(2000)) return false;
  waited = throttled(bench, PART_A);
  start = read_lines(bench, PART_A);
  hold_partition_a(bench, false);
  if (!streams.run(5000)) return false;
  end = read_lines(bench, PART_A);
  window = window_of(start, end);
  const uint32_t waited_after = throttled(bench, PART_A);
  printf("A at RATE 512 and BURST 1023: %ld lines in %llu cycles, BW_THROTTLED stepped by %u\n", window.lines,
         (unsigned long long)window.longest, waited_after - waited);
  if (waited_after != waited)
    checker().error("BW_THROTTLED of A stepped by %u at RATE 512 and BURST 1023", waited_after - waited);
  if (checker().failed()) return false;

  // Disable while A's trackers wait
  waited = throttled(bench, PART_A);
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 40));
  if (!streams.run_until([&] { return throttled(bench, PART_A) != waited; }, 2000, "A waiting at RATE 8")) return false;
  written = write_ctrl(bench, PART_A, bw_ctrl(false, 8, 40));
  if (!run_to(streams, bench, written + 10)) return false;
  waited = throttled(bench, PART_A);
  start = read_lines(bench, PART_A);
  if (!streams.run(2000)) return false;
  end = read_lines(bench, PART_A);
  window = window_of(start, end);
  const uint32_t waited_end = throttled(bench, PART_A);
  const long least = long(std::ceil(0.9 * free_rate * double(window.shortest)));
  printf("A after the disable: %ld lines in %llu cycles, at least %ld (90 %% of %.3f lines per cycle)\n", window.lines,
         (unsigned long long)window.longest, least, free_rate);
  if (waited_end != waited)
    checker().error("BW_THROTTLED of A stepped by %u from 10 cycles after the disable", waited_end - waited);
  if (window.lines < least)
    checker().error("A moved %ld lines in 2,000 cycles after the disable, below 90 %% of its unregulated rate",
                    window.lines);
  if (checker().failed()) return false;
  return finish_run(bench, tally, streams, ONLY_A);
}

// COPY-BACKS AND BACK-INVALIDATIONS
// A's agents take lines with ReadUnique, store to them and write them back, so that about half of A's lines are
// copy-back writes. Then A's misses into B's full dirty sets choose 40 victims, whose writes are never held back.
bool regulate_writeback(Testbench& bench, const Options& options) {
  if (!default_build()) return false;
  const uint64_t window_cycles = length(options, WINDOW);
  LinePicker picker(bench);
  keep_bi_sets(picker);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);
  start_run(bench, tally);
  map_partitions(bench);
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 32));

  long writebacks = 0;
  bench.on_request = [&](const ReqFlit& flit, const Meta&) {
    writebacks += partition_of(int(flit.src)) == PART_A && flit.opcode == ReqOp::WRITE_BACK;
  };
  for (int a = 0; a < B_FIRST; a++) {
    Agent* agent = bench.agents[a];
    agent->config = AgentConfig();
    agent->config.request_rate = 0.05;
    agent->config.store_rate = 1.0;
    agent->config.queue_limit = 4;
    agent->config.weight_read_shared = 0;
    agent->config.weight_read_unique = 1;
    agent->config.weight_clean_unique = 0;
    agent->config.weight_write_back = 1;
    agent->config.weight_evict = 0;
    agent->lines.clear();
    for (int i = 0; i < 6; i++) {
      agent->lines.push_back(picker.next());
      tally.own(agent->lines.back(), PART_A);
    }
  }
  streams.start(B_FIRST, AGENTS - 1);
  if (!streams.warm_up(0, AGENTS - 1)) return false;
  Counters start = read_lines(bench, PART_A);
  if (!streams.run(window_cycles)) return false;
  Counters end = read_lines(bench, PART_A);
  const Window window = window_of(start, end);
  if (!expect_lines("A's reads and copy-backs at RATE 8", window, 0, guarantee(window.longest, 8, 32, 3)))
    return false;
  const double written = window.lines ? double(window.writes) / double(window.lines) : 0;
  if (written < 0.3 || written > 0.7)
    checker().error("copy-backs are %.2f of A's lines, not about half, so the case is void", written);
  if (checker().failed()) return false;

  // Quiet, then B's full sets
  for (int a = 0; a < B_FIRST; a++) bench.agents[a]->config = AgentConfig();
  streams.stop_all();
  if (!settle(bench, "A's copy-backs and B's stream draining", 20000)) return false;
  bench.on_request = nullptr;
  printf("%ld WriteBacks of A sent and completed\n", writebacks);
  if (!fill_bi_sets(bench, picker, tally) || !bench.run(3000)) return false;

  // The burst of victims
  BiWatch watch(bench, tally);
  start = read_lines(bench, PART_A);
  send_bi_misses(bench, picker, tally, 0, B_FIRST - 1);
  if (!settle(bench, "A's misses into the full sets", 10000)) return false;
  for (int cycle = 0; cycle < 1000 && watch.writes < BI_MISSES; cycle++)
    if (!bench.run(1)) return false;
  release_acks(bench);
  end = read_lines(bench, PART_A);
  const Window burst = window_of(start, end);
  printf("back-invalidations chosen by A: %ld snoops, %ld dirty answers, %ld writes at AW, at most %llu cycles after "
         "their dirty data (limit %llu); BW_READS of A grew by %ld and BW_WRITES by %ld\n",
         watch.snoops, watch.answers, watch.writes, (unsigned long long)watch.worst, (unsigned long long)BI_WRITE_LIMIT, burst.reads, burst.writes);
  if (watch.writes != BI_MISSES) checker().error("%ld back-invalidation writes, expected %d", watch.writes, BI_MISSES);
  if (burst.writes != BI_MISSES)
    checker().error("BW_WRITES of A grew by %ld over the burst, expected %d", burst.writes, BI_MISSES);
  if (checker().failed()) return false;
  return finish_run(bench, tally, streams, ONLY_A);
}

// ZERO FIELDS
// ENABLE alone leaves RATE and BURST at 0, which act as 1 and 32. A burst of 48 misses and 8 dirty WriteBacks then
// passes 32 lines at once and the rest at 1/256 line per cycle.
bool regulate_zero(Testbench& bench, const Options& options) {
  (void)options;
  if (!default_build()) return false;
  constexpr int OWNERS = 8, MISSES = 48, LINES = MISSES + OWNERS;
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);
  start_run(bench, tally);
  map_partitions(bench);
  if (!open_ports(bench)) return false;

  // Dirty lines with the regulator disabled
  std::vector<uint64_t> owned;
  for (int a = 0; a < OWNERS; a++) {
    owned.push_back(picker.next());
    tally.own(owned.back(), PART_A);
    bench.agents[a]->enqueue(QueuedRequest{owned.back(), false, ReqOp::READ_UNIQUE});
  }
  if (!settle(bench, "A's agents taking the lines to write back")) return false;
  for (int a = 0; a < OWNERS; a++) {
    Agent* agent = bench.agents[a];
    agent->lines = {owned[a]};
    agent->config.store_rate = 1.0;
  }
  if (!bench.run_until(
          [&] {
            for (int a = 0; a < OWNERS; a++)
              if (bench.agents[a]->state(owned[a]) != Moesi::M) return false;
            return true;
          },
          200, "stores to the lines to write back"))
    return false;
  for (int a = 0; a < OWNERS; a++) {
    bench.agents[a]->config.store_rate = 0;
    bench.agents[a]->lines.clear();
  }

  // Every request in one cycle
  write_ctrl(bench, PART_A, bw_ctrl(true, 0, 0));
  const Counters start = read_lines(bench, PART_A);
  const long first_request = next_request(bench);
  for (int a = 0; a < OWNERS; a++)
    bench.agents[a]->enqueue(QueuedRequest{owned[a], false, ReqOp::WRITE_BACK});
  for (int miss = 0; miss < MISSES; miss++) {
    const uint64_t line = picker.next();
    tally.own(line, PART_A);
    bench.agents[miss % B_FIRST]->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  }

  // The first wait comes only once the bucket of 32 lines has been charged. THROTTLED is read ahead of the line
  // counters, so lines charged after the first wait can only add to the figure, never hide a wait that came early.
  Window seen;
  for (;;) {
    const uint32_t waited = throttled(bench, PART_A);
    seen = window_of(start, read_lines(bench, PART_A));
    if (checker().failed()) return false;
    if (waited) {
      printf("BW_THROTTLED of A first read %u with %ld lines charged since the enable (at least 32)\n", waited,
             seen.lines);
      if (seen.lines < 32)
        checker().error("BW_THROTTLED of A stepped with only %ld lines charged, below the burst of 32", seen.lines);
      break;
    }
    if (seen.lines >= LINES) {
      checker().error("all %d lines were charged and A never waited at RATE 1", LINES);
      break;
    }
    if (bench.now() > start.last + 3000) {
      checker().error("A did not wait on its regulator within 3,000 cycles of the burst");
      break;
    }
  }
  if (checker().failed()) return false;

  // Completion of the last one
  if (!settle(bench, "every request of the burst", 12000)) return false;
  uint64_t first_arrival = UINT64_MAX, last_completion = 0;
  long requests = 0;
  for (long id = first_request; const RefRequest* request = bench.reference().request(id); id++) {
    if (!request->completed) {
      checker().error("request %ld of agent %d never completed", id, request->agent);
      continue;
    }
    first_arrival = std::min(first_arrival, request->arrival);
    last_completion = std::max(last_completion, request->completion);
    requests++;
  }
  const uint64_t elapsed = last_completion - first_arrival;
  const uint64_t earliest = (LINES - 35) * 256, latest = (LINES - 32 + 4) * 256 + 1000;
  printf("%ld requests: the last completed %llu cycles after the first arrived, expected %llu to %llu\n", requests,
         (unsigned long long)elapsed, (unsigned long long)earliest, (unsigned long long)latest);
  if (requests != LINES) checker().error("%ld requests in the burst, expected %d", requests, LINES);
  if (elapsed < earliest || elapsed > latest)
    checker().error("the last request completed %llu cycles after the first, expected %llu to %llu",
                    (unsigned long long)elapsed, (unsigned long long)earliest, (unsigned long long)latest);
  if (checker().failed()) return false;
  return finish_run(bench, tally, streams, ONLY_A);
}

// SAME LINE BEHIND A THROTTLED PARTITION
// P of A and then Q of B read one idle line while A's arrival queue is full of misses. Q is served after P, and
// waits about A's rate per line queued ahead of P.
namespace {

// m: A's misses sent before P that had not completed when P arrived, and P itself
long lines_ahead(Testbench& bench, long first_request, const RefRequest& p) {
  long lines = 1;
  for (long id = first_request; const RefRequest* request = bench.reference().request(id); id++) {
    if (request->id == p.id || partition_of(request->agent) != PART_A) continue;
    if (request->sent < p.sent && (!request->completed || request->completion > p.arrival)) lines++;
  }
  return lines;
}

bool same_line_pair(Testbench& bench, LinePicker& picker, MemoryTally& tally, long first_request, uint32_t rate,
                    int level_lines, const char* what) {
  Agent* p_agent = bench.agents[0];
  Agent* q_agent = bench.agents[B_FIRST];
  const uint64_t line = picker.next();
  tally.own(line, PART_A);
  const long mark = next_request(bench);
  p_agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  if (!bench.run_until([&] { return p_agent->issued > 0; }, 200, "P leaving its agent") || !bench.run(20)) return false;
  q_agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  if (!settle(bench, "P and Q", 40000)) return false;

  const RefRequest* p = find_request(bench, mark, p_agent->id(), line);
  const RefRequest* q = find_request(bench, mark, q_agent->id(), line);
  if (!p || !q || !p->completed || !q->completed) {
    checker().error("%s: P or Q did not complete", what);
    return false;
  }
  const long ahead = lines_ahead(bench, first_request, *p);
  const uint64_t wait = q->completion - q->arrival;
  const uint64_t bound = uint64_t(double(ahead + level_lines) / rate_lines(rate)) + 400;
  printf("%s: Q waited %llu cycles behind P with m = %ld, bound %llu ((m + %d) x 256 / %u + 400)\n", what,
         (unsigned long long)wait, ahead, (unsigned long long)bound, level_lines, rate);
  if (q->completion <= p->completion)
    checker().error("%s: Q of B completed in cycle %llu, not after P of A in cycle %llu", what,
                    (unsigned long long)q->completion, (unsigned long long)p->completion);
  if (wait > bound)
    checker().error("%s: Q waited %llu cycles, more than %llu", what, (unsigned long long)wait,
                    (unsigned long long)bound);
  return !checker().failed();
}

}  // namespace

bool regulate_same_line(Testbench& bench, const Options& options) {
  (void)options;
  if (!default_build()) return false;
  LinePicker picker(bench);
  keep_bi_sets(picker);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);

  // A throttled at RATE 32 with most of its misses queued
  start_run(bench, tally);
  map_partitions(bench);
  write_ctrl(bench, PART_A, bw_ctrl(true, 32, 32));
  if (!open_ports(bench)) return false;
  long first_request = next_request(bench);
  for (int a = 1; a < B_FIRST; a++) {
    for (int miss = 0; miss < 4; miss++) {
      const uint64_t line = picker.next();
      tally.own(line, PART_A);
      bench.agents[a]->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    }
  }
  if (!bench.run_until([&] { return throttled(bench, PART_A) != 0; }, 2000, "A waiting at RATE 32")) return false;
  if (!same_line_pair(bench, picker, tally, first_request, 32, 3, "behind queued misses at RATE 32")) return false;
  if (!finish_run(bench, tally, streams, ONLY_A)) return false;

  // A's level at the floor after its back-invalidation writes
  start_run(bench, tally);
  map_partitions(bench);
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 32));
  if (!open_ports(bench)) return false;
  if (!fill_bi_sets(bench, picker, tally) || !bench.run(3000)) return false;
  first_request = next_request(bench);
  {
    BiWatch watch(bench, tally);
    send_bi_misses(bench, picker, tally, 1, B_FIRST - 1);
    for (int cycle = 0; cycle < 3000 && watch.writes < BI_MISSES; cycle++)
      if (!bench.run(1)) return false;
    release_acks(bench);
    printf("%ld back-invalidation snoops, %ld dirty answers and %ld writes at AW before P, at most %llu cycles after "
           "their dirty data\n", watch.snoops, watch.answers, watch.writes, (unsigned long long)watch.worst);
    if (watch.writes != BI_MISSES)
      checker().error("%ld back-invalidation writes within 3,000 cycles of the misses, expected %d", watch.writes,
                      BI_MISSES);
    if (checker().failed()) return false;
  }
  if (!same_line_pair(bench, picker, tally, first_request, 8, 32, "behind back-invalidations at RATE 8")) return false;
  return finish_run(bench, tally, streams, ONLY_A);
}

// SHARED POOL AND A THROTTLED PARTITION
// I/O port 0, in a partition of its own, streams reads beside A at RATE 8. The port has no reserved credits, so it
// lives on the shared pool, which a throttled A must not collect. The last run starts the port only once A holds
// the whole pool, and the port must recover once A's entries have freed at A's rate.
bool regulate_io_credit(Testbench& bench, const Options& options) {
  if (!default_build()) return false;
  const uint64_t window_cycles = length(options, WINDOW);
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);
  PortStream port(bench, picker, tally);
  auto port_started = [&] {
    return streams.run_until([&] { return port.reading(); }, SWEEP_CYCLES + 2000, "the port's first read") &&
           streams.run(WARM_UP);
  };

  // Reference with A idle
  start_run(bench, tally);
  map_partitions(bench);
  map_port(bench);
  if (!open_ports(bench)) return false;
  streams.also = [&] { port.feed(); };
  port.start();
  if (!port_started()) return false;
  Counters start = read_lines(bench, PART_PORT);
  if (!streams.run(window_cycles)) return false;
  Counters end = read_lines(bench, PART_PORT);
  const Window alone = window_of(start, end);
  printf("port alone: %ld lines in %llu cycles\n", alone.lines, (unsigned long long)alone.longest);
  if (alone.lines == 0) checker().error("the port moved no line alone, so the reference is void");
  port.stop();
  if (!finish_run(bench, tally, streams, 0)) return false;
  const long least = long(std::ceil(0.9 * double(alone.lines)));

  // Beside A at RATE 8
  start_run(bench, tally);
  map_partitions(bench);
  map_port(bench);
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 32));
  streams.start(0, B_FIRST - 1);
  streams.also = [&] { port.feed(); };
  port.start();
  if (!port_started()) return false;
  const long granted = shared_granted(bench);
  start = read_lines(bench, PART_PORT);
  const Counters a_start = read_lines(bench, PART_A);
  if (!streams.run(window_cycles)) return false;
  const Counters a_end = read_lines(bench, PART_A);
  end = read_lines(bench, PART_PORT);
  const long granted_in_window = shared_granted(bench) - granted;
  const Window a = window_of(a_start, a_end), beside = window_of(start, end);
  if (!expect_lines("A at RATE 8 beside the port", a, 0, guarantee(a.longest, 8, 32, 3))) return false;
  printf("port beside A at RATE 8: %ld lines, at least %ld (90 %% of %ld alone); A's agents were granted %ld shared "
         "credits before the window and %ld in it\n",
         beside.lines, least, alone.lines, granted, granted_in_window);
  if (beside.lines < least) checker().error("the port moved %ld lines beside A, below %ld", beside.lines, least);
  if (granted_in_window != 0)
    checker().error("A's agents were granted %ld shared credits while A streamed at RATE 8", granted_in_window);
  if (checker().failed()) return false;
  port.stop();
  if (!finish_run(bench, tally, streams, ONLY_A)) return false;

  // A holds the pool when it is throttled
  start_run(bench, tally);
  map_partitions(bench);
  map_port(bench);
  streams.start(0, B_FIRST - 1);
  if (!streams.run_until([&] { return shared_charge(bench) >= SHARED_POOL; }, SWEEP_CYCLES + 5000,
                         "A holding the whole shared pool"))
    return false;
  printf("A holds %ld shared credits in cycle %llu\n", shared_charge(bench), (unsigned long long)bench.now());
  write_ctrl(bench, PART_A, bw_ctrl(true, 8, 32));
  if (!streams.run(1000)) return false;
  streams.also = [&] { port.feed(); };
  port.start();
  const uint64_t drain_cycles = uint64_t((4 * B_FIRST + SHARED_POOL) / rate_lines(8));
  if (!streams.run(drain_cycles)) return false;
  start = read_lines(bench, PART_PORT);
  if (!streams.run(window_cycles)) return false;
  end = read_lines(bench, PART_PORT);
  const Window recovered = window_of(start, end);
  printf("port started beside a throttled A that held the pool: first %d lines after %llu cycles; from %llu cycles "
         "after its start, %ld lines, at least %ld\n",
         PortStream::BURST_LINES, (unsigned long long)(port.first_burst_done - port.started),
         (unsigned long long)drain_cycles, recovered.lines, least);
  if (port.first_burst_done == 0) checker().error("the port never finished its first burst");
  if (recovered.lines < least)
    checker().error("the port moved %ld lines from %llu cycles after its start, below %ld", recovered.lines,
                    (unsigned long long)drain_cycles, least);
  if (checker().failed()) return false;
  port.stop();
  return finish_run(bench, tally, streams, ONLY_A);
}

// ATOMICS AND THE OPERAND SLOTS
// Agent 24 of B sends 100 AtomicAdds in turn to its own line while A's agents keep two AtomicAdds each open.
// A's Atomics pay for their lines before they ask for a slot, so B's wait for its DataPull must stay close to its
// wait with A idle. DataPull is timed by the operand that answers it, which reaches the home a fixed mesh delay
// later in every run.
bool regulate_atomic(Testbench& bench, const Options& options) {
  if (!default_build()) return false;
  constexpr int B_ATOMICS = 100, OPEN_PER_AGENT = 2, OWNED_PER_AGENT = 40;
  constexpr uint64_t SLOT_ALLOWANCE = 32;
  const uint64_t window_cycles = length(options, WINDOW);
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);

  // At RATE 1 each of A's 48 open Atomics takes 512 cycles of tokens, so the last of them waits longer than the
  // default age limit.
  bench.reference().age_limit = 40000;

  struct Phase {
    uint32_t rate;
    bool owned;  // A's Atomics go to lines another agent of A holds in M
    const char* name;
  };
  const Phase phases[] = {{0, false, "A idle"},
                          {1, false, "A at RATE 1"},
                          {8, false, "A at RATE 8"},
                          {8, true, "A at RATE 8 on lines held in M"}};
  uint64_t reference_pull = 0;
  for (const Phase& phase : phases) {
    start_run(bench, tally);
    map_partitions(bench);
    if (!open_ports(bench)) return false;

    // Lines in M for the last phase, taken with the regulator disabled. Agent a's Atomics go to agent a - 1's lines.
    std::vector<std::vector<uint64_t>> targets(B_FIRST);
    if (phase.owned) {
      for (int holder = 0; holder < B_FIRST; holder++) {
        Agent* agent = bench.agents[holder];
        agent->config.queue_limit = 16;
        for (int i = 0; i < OWNED_PER_AGENT; i++) {
          const uint64_t line = picker.next();
          tally.own(line, PART_A);
          targets[(holder + 1) % B_FIRST].push_back(line);
          agent->lines.push_back(line);
          agent->backlog.push_back(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
        }
      }
      if (!settle(bench, "A's agents taking the lines for the Atomics", 10000)) return false;
      for (int holder = 0; holder < B_FIRST; holder++) bench.agents[holder]->config.store_rate = 1.0;
      auto dirty = [&] {
        for (int holder = 0; holder < B_FIRST; holder++)
          for (uint64_t line : bench.agents[holder]->lines)
            if (bench.agents[holder]->state(line) != Moesi::M) return false;
        return true;
      };
      if (!bench.run_until(dirty, 5000, "stores to the lines for the Atomics")) return false;
      for (int holder = 0; holder < B_FIRST; holder++) {
        bench.agents[holder]->config.store_rate = 0;
        bench.agents[holder]->lines.clear();
      }
    }
    if (phase.rate) write_ctrl(bench, PART_A, bw_ctrl(true, phase.rate, 32));

    // B's Atomics, timed from arrival to the operand
    Agent* b_agent = bench.agents[B_FIRST];
    const uint64_t line = picker.next();
    tally.own(line, PART_B);
    const uint64_t counter = bench.memory.read_line(pa_of(line, bench.slice()))[0];
    const uint64_t added = b_agent->counter_added;
    b_agent->config = AgentConfig();
    b_agent->config.counter_atomics = true;
    std::deque<uint64_t> arrivals;
    std::vector<uint64_t> pulls;
    bench.on_request = [&](const ReqFlit& flit, const Meta&) {
      if (int(flit.src) == B_FIRST && flit.opcode == ReqOp::ATOMIC) arrivals.push_back(bench.now());
    };
    bench.on_dat_in = [&](const DatFlit& flit, const Meta&) {
      if (int(flit.agent) != B_FIRST || flit.opcode != DatOp::ATOMIC_DATA) return;
      if (arrivals.empty()) {
        checker().error("operand of agent %d with no Atomic of its own waiting", B_FIRST);
        return;
      }
      pulls.push_back(bench.now() - arrivals.front());
      arrivals.pop_front();
    };

    // A's Atomics, two open per agent
    bool feeding = phase.rate != 0, ran_out = false;
    std::vector<size_t> next_target(B_FIRST, 0);
    for (int a = 0; a < B_FIRST && feeding; a++) {
      bench.agents[a]->config = AgentConfig();
      bench.agents[a]->config.counter_atomics = true;
    }
    streams.also = [&] {
      for (int a = 0; a < B_FIRST && feeding; a++) {
        Agent* agent = bench.agents[a];
        if (agent->queued() + agent->outstanding() >= OPEN_PER_AGENT) continue;
        uint64_t target;
        if (phase.owned) {
          if (next_target[a] == targets[a].size()) {
            ran_out = true;
            continue;
          }
          target = targets[a][next_target[a]++];
        } else {
          target = picker.next();
          tally.own(target, PART_A);
        }
        agent->enqueue(QueuedRequest{target, false, ReqOp::ATOMIC});
      }
    };

    // B starts a warm-up after A first waits on its gate. The full bucket of an enable pays for a burst of A's
    // Atomics at once, and those hold every slot for a memory round trip without waiting on the gate.
    if (phase.rate &&
        (!streams.run_until([&] { return throttled(bench, PART_A) != 0; }, SWEEP_CYCLES + 3000, "A waiting on its gate") ||
         !streams.run(WARM_UP)))
      return false;
    for (int i = 0; i < B_ATOMICS; i++) b_agent->backlog.push_back(QueuedRequest{line, false, ReqOp::ATOMIC});
    if (!streams.run_until([&] { return b_agent->issued > 0; }, SWEEP_CYCLES + 1000, "B's first Atomic") ||
        !streams.run(WARM_UP))
      return false;
    const Counters start = read_lines(bench, PART_A);
    if (!streams.run(window_cycles)) return false;
    const Counters end = read_lines(bench, PART_A);
    const Window window = window_of(start, end);
    if (ran_out) checker().error("%s: A's agents ran out of lines held in M inside the window", phase.name);
    if (phase.rate) {
      const std::string what = std::string(phase.name) + ", Atomics";
      if (!expect_lines(what.c_str(), window, 0, guarantee(window.longest, phase.rate, 32, 5))) return false;
    }
    if (!streams.run_until([&] { return b_agent->completed == B_ATOMICS; }, 100000, "B's Atomics")) return false;
    feeding = false;

    const uint64_t longest = pulls.empty() ? 0 : *std::max_element(pulls.begin(), pulls.end());
    double mean = 0;
    for (uint64_t pull : pulls) mean += double(pull);
    mean = pulls.empty() ? 0 : mean / double(pulls.size());
    if (pulls.size() != size_t(B_ATOMICS))
      checker().error("%s: %zu of B's %d Atomics were answered with a DataPull", phase.name, pulls.size(), B_ATOMICS);
    if (!phase.rate) {
      reference_pull = longest;
      printf("%s: B's Atomics waited %.1f cycles on average and at most %llu from arrival to operand\n", phase.name,
             mean, (unsigned long long)longest);
    } else {
      printf("%s: B's Atomics waited %.1f cycles on average and at most %llu from arrival to operand, limit %llu\n",
             phase.name, mean, (unsigned long long)longest, (unsigned long long)(reference_pull + SLOT_ALLOWANCE));
      if (longest > reference_pull + SLOT_ALLOWANCE)
        checker().error("%s: a DataPull of B came %llu cycles after its Atomic, more than %llu plus %llu with A idle",
                        phase.name, (unsigned long long)longest, (unsigned long long)reference_pull,
                        (unsigned long long)SLOT_ALLOWANCE);
    }
    if (checker().failed()) return false;
    if (!finish_run(bench, tally, streams, phase.rate ? ONLY_A : 0)) return false;
    bench.on_request = nullptr;
    bench.on_dat_in = nullptr;

    // B's counter
    const uint64_t expected = counter + (b_agent->counter_added - added);
    const uint64_t seen = bench.memory.read_line(pa_of(line, bench.slice()))[0];
    if (seen != expected)
      checker().error("%s: B's counter holds %llu in memory, expected %llu", phase.name, (unsigned long long)seen,
                      (unsigned long long)expected);
    if (checker().failed()) return false;
  }
  return true;
}

// RESET
// Three resets while A's trackers wait at RATE 8. The regulator registers must be back at their reset values. The
// last reset is followed by a write of A's BW_CTRL in the first cycle, and the others by an unregulated stream.
bool regulate_reset(Testbench& bench, const Options& options) {
  if (!default_build()) return false;
  const uint64_t window_cycles = length(options, WINDOW);
  LinePicker picker(bench);
  MemoryTally tally(bench);
  Streams streams(bench, picker, tally);
  const uint32_t regulated = bw_ctrl(true, 8, 32);

  auto expect_reset = [&](uint32_t a_ctrl, const char* when) {
    for (int partition = 0; partition < PARTITIONS; partition++) {
      const uint32_t expected = partition == PART_A ? a_ctrl : BW_CTRL_RESET;
      const uint32_t ctrl = bench.apb_read(REG_BW_CTRL + 4 * partition);
      if (ctrl != expected)
        checker().error("%s: BW_CTRL[%d] reads %08x, expected %08x", when, partition, ctrl, expected);
      const uint32_t counters[] = {bench.apb_read(REG_BW_READS + 4 * partition),
                                   bench.apb_read(REG_BW_WRITES + 4 * partition), throttled(bench, partition)};
      const char* names[] = {"BW_READS", "BW_WRITES", "BW_THROTTLED"};
      for (int i = 0; i < 3; i++)
        if (counters[i] != 0)
          checker().error("%s: %s[%d] reads %u, expected 0", when, names[i], partition, counters[i]);
    }
    return !checker().failed();
  };

  start_run(bench, tally);
  for (int round = 0; round < 4; round++) {
    const bool last = round == 3;
    if (round > 0) {
      printf("reset %d with A waiting on its regulator, BW_THROTTLED of A at %u\n", round, throttled(bench, PART_A));
      streams.stop_all();
      bench.reset(int(bench.random().range(1, 12)));
      tally.clear();
    }
    if (last) write_ctrl(bench, PART_A, regulated);
    if (!expect_reset(last ? regulated : BW_CTRL_RESET, "after reset")) return false;
    map_partitions(bench);
    streams.start(0, AGENTS - 1);

    if (last) {
      if (!streams.warm_up(0, B_FIRST - 1)) return false;
      const Counters start = read_lines(bench, PART_A);
      if (!streams.run(window_cycles)) return false;
      const Counters end = read_lines(bench, PART_A);
      const Window window = window_of(start, end);
      if (!expect_lines("A at RATE 8 written in the first cycle after reset", window, 0,
                        guarantee(window.longest, 8, 32, 3)))
        return false;
      break;
    }

    // Unregulated after a reset in traffic, then throttled until the next reset
    if (round > 0) {
      if (!streams.run_until([&] { return bench.agents[0]->issued > 0; }, SWEEP_CYCLES + 2000, "A's first request") ||
          !streams.run(2000))
        return false;
      const uint32_t waited = throttled(bench, PART_A);
      if (waited != 0)
        checker().error("BW_THROTTLED of A reads %u after 2,000 cycles unregulated since reset", waited);
      if (checker().failed()) return false;
    }
    write_ctrl(bench, PART_A, regulated);
    if (!streams.run_until([&] { return throttled(bench, PART_A) != 0; }, SWEEP_CYCLES + 3000, "A waiting at RATE 8") ||
        !streams.run(uint64_t(bench.random().range(200, 800))))
      return false;
  }
  return finish_run(bench, tally, streams, ONLY_A);
}

}  // namespace rb
