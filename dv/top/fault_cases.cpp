#include "fault_cases.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <utility>
#include <vector>

#include "check.h"
#include "directed.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_ERR_COUNT = 0x010, REG_AGENT_MAP = 0x080, REG_IO_MAP = 0x0C0, REG_COUNTERS = 0x100;
constexpr unsigned ERR_MEM_READ = 3, ERR_MEM_WRITE = 4, ERR_CREDIT = 5, ERR_LINK_CREDIT = 6;
constexpr uint32_t LINK_REQ = 1, LINK_DAT_IN = 4;
constexpr uint32_t ERR_CLEAR = 1u << 31, PENDING_ALL = 0xffe;

void print_log(const ErrorLog& log, const char* when) {
  printf("%s: ERR_COUNT %08x (COUNT %u, PENDING %03x), ERR_FIRST %08x, ERR_INFO %08x\n", when, log.status,
         log.count(), log.pending(), log.first, log.latest);
}

constexpr uint32_t entry(unsigned code, uint32_t info) { return code << 28 | info; }

void expect_log(const ErrorLog& log, uint32_t pending, unsigned count, uint32_t first, uint32_t latest,
                const char* when) {
  if (log.pending() != pending)
    checker().error("%s: ERR_COUNT.PENDING is %03x, expected %03x", when, log.pending(), pending);
  if (log.count() != count) checker().error("%s: ERR_COUNT.COUNT is %u, expected %u", when, log.count(), count);
  if (log.first != first) checker().error("%s: ERR_FIRST is %08x, expected %08x", when, log.first, first);
  if (log.latest != latest) checker().error("%s: ERR_INFO is %08x, expected %08x", when, log.latest, latest);
}

bool clear_log(Testbench& bench) {
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | PENDING_ALL);
  if (!bench.run(2)) return false;
  uint32_t status = bench.apb_read(REG_ERR_COUNT);
  if (status != 0) checker().error("ERR_COUNT reads %08x after a clear, expected 0", status);
  return !checker().failed();
}

uint64_t read_completions(Testbench& bench, int partition) {
  uint32_t base = REG_COUNTERS + 16 * uint32_t(partition);
  uint64_t low = bench.apb_read(base);
  uint64_t high = bench.apb_read(base + 4) & 0xffff;
  return high << 32 | low;
}

// LINES
// New lines, none of them known to the reference or handed out before
class Lines {
 public:
  explicit Lines(Testbench& bench) : bench_(bench) {}

  uint64_t next() { return in_set(unsigned(set_++ % FILTER_SETS)); }

  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = bench_.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
      if (!bench_.reference().known(line) && used_.insert(line).second) return line;
    }
  }

  // count new lines in each of the given filter sets
  std::vector<uint64_t> in_sets(const std::vector<unsigned>& sets, int count) {
    std::vector<uint64_t> lines;
    for (unsigned set : sets)
      for (int i = 0; i < count; i++) lines.push_back(in_set(set));
    return lines;
  }

 private:
  Testbench& bench_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

bool run_to(Testbench& bench, uint64_t cycle) {
  return cycle > bench.now() ? bench.run(cycle - bench.now()) : !checker().failed();
}

// The sweep has ended by this cycle, whatever the build
uint64_t sweep_bound(Testbench& bench) { return bench.reset_done + SWEEP_CYCLES + 8; }

// REQ LINK CREDITS
// A ReadShared that spends a shared credit agent 3 was never granted, so a home that took it as a request would
// log a credit overflow
ReqFlit stray_request(Testbench& bench, uint64_t line) {
  ReqFlit flit;
  flit.opcode = ReqOp::READ_SHARED;
  flit.src = 3;
  flit.txn_id = 0x21;
  flit.addr = pa_of(line, bench.slice());
  flit.shared_credit = true;
  return flit;
}

// Each inbound channel must have pulsed 16 times plus once per flit sent against a credit
void expect_link_credits(Testbench& bench, const char* when) {
  using Inbound = Testbench::Inbound;
  const std::pair<Inbound, const char*> channels[] = {
      {Inbound::REQ, "req_lcrd_o"}, {Inbound::RSP, "rsp_in_lcrd_o"}, {Inbound::DAT, "dat_in_lcrd_o"}};
  for (auto& [channel, port] : channels) {
    long pulses = bench.credits_returned(channel), credited = bench.credited_flits(channel);
    printf("%s: %s pulsed %ld times for %ld credited flits and %ld flits with no credit\n", when, port, pulses,
           credited, bench.past_credit_flits(channel));
    if (pulses - credited != LINK_CREDITS)
      checker().error("%s: %s pulsed %ld times for %ld credited flits, expected %ld", when, port, pulses, credited,
                      credited + LINK_CREDITS);
  }
}

// A request that reached the credit check, or got an answer, was taken from the link
void expect_no_request(const ErrorLog& log, long comp_data, uint64_t completions, const char* when) {
  if ((log.status >> ERR_CREDIT) & 1)
    checker().error("%s: the REQ flit with no link credit was taken as a request (ERR_CREDIT logged)", when);
  if (comp_data != 0) checker().error("%s: %ld CompData sent with no request credited", when, comp_data);
  if (completions != 0)
    checker().error("%s: partition 0 counts %llu completions with no request credited", when,
                    (unsigned long long)completions);
}

}  // namespace

// REQ LINK NO CREDIT
// Flits that reach an inbound channel while the mesh holds no link credit for it. In the first reset, one flit on
// each of REQ, RSP in and DAT in arrives during the filter sweep. In the second, a REQ flit arrives in the first
// cycle the slice returns a REQ credit, while it still owes all 16. The mesh counts a pulse from the cycle after
// it, so that flit too has no credit behind it. Every such flit must be dropped and logged with its channel bit,
// and each channel must return exactly 16 credits. Normal traffic then runs and drains.
bool req_link_no_credit(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.count_inbound_credits();
  using Inbound = Testbench::Inbound;

  // Flits into the sweep
  bench.reset();
  uint64_t start = bench.reset_done;
  RspFlit ack;
  ack.opcode = RspOp::COMP_ACK;
  ack.agent = 3;
  DatFlit copy;
  copy.opcode = DatOp::COPY_BACK;
  copy.agent = 3;
  for (auto& word : copy.data) word = bench.random().next();
  bench.send_past_credit(3, stray_request(bench, lines.next()), start + 21);
  bench.send_past_credit(3, ack, start + 25);
  bench.send_past_credit(3, copy, start + 29);
  if (!run_to(bench, sweep_bound(bench) + 100)) return false;
  for (Inbound channel : {Inbound::REQ, Inbound::RSP, Inbound::DAT})
    if (bench.past_credit_flits(channel) != 1)
      checker().error("%ld flits offered with no link credit on inbound channel %d, the test sends one",
                      bench.past_credit_flits(channel), int(channel));
  ErrorLog log = read_error_log(bench);
  uint64_t completions = read_completions(bench, 0);
  print_log(log, "flits during the sweep");
  expect_link_credits(bench, "flits during the sweep");
  expect_no_request(log, bench.comp_data, completions, "flits during the sweep");
  expect_log(log, 1u << ERR_LINK_CREDIT, 3, entry(ERR_LINK_CREDIT, LINK_REQ), entry(ERR_LINK_CREDIT, LINK_DAT_IN),
             "flits during the sweep");
  if (checker().failed()) return false;

  // A REQ flit in the first cycle of the credit return
  bench.reset();
  if (!bench.run_until([&] { return bench.req_credit_output(); }, SWEEP_CYCLES + 40, "the first REQ link credit"))
    return false;
  if (bench.credits_returned(Inbound::REQ) != 0 || bench.req_link_credits() != 0)
    checker().error("the mesh holds %d REQ link credits before the slice returned one", bench.req_link_credits());
  uint64_t offered = bench.now();
  bench.send_past_credit(3, stray_request(bench, lines.next()), offered);
  if (!bench.run(1)) return false;
  if (bench.past_credit_flits(Inbound::REQ) != 1)
    checker().error("the REQ flit with no link credit was not offered in cycle %llu", (unsigned long long)offered);
  if (!bench.run(100)) return false;
  log = read_error_log(bench);
  completions = read_completions(bench, 0);
  print_log(log, "REQ flit at the first credit");
  expect_link_credits(bench, "REQ flit at the first credit");
  expect_no_request(log, bench.comp_data, completions, "REQ flit at the first credit");
  expect_log(log, 1u << ERR_LINK_CREDIT, 1, entry(ERR_LINK_CREDIT, LINK_REQ), entry(ERR_LINK_CREDIT, LINK_REQ),
             "REQ flit at the first credit");
  if (checker().failed()) return false;

  // Normal traffic afterwards
  for (Agent* agent : bench.agents) {
    agent->lines.clear();
    for (int i = 0; i < 8; i++) agent->lines.push_back(lines.next());
    agent->config = AgentConfig();
    agent->config.request_rate = 0.05;
    agent->config.store_rate = 0.05;
    agent->config.drop_rate = 0.01;
    agent->config.queue_limit = 6;
  }
  if (!bench.run(3000) || !bench.drain()) return false;
  expect_link_credits(bench, "after normal traffic");
  if (bench.reference().completions() < 200)
    checker().error("only %ld requests completed after the dropped flits, the test needs at least 200",
                    bench.reference().completions());
  return !checker().failed();
}

// MEMORY ERRORS IN ONE CYCLE
// A WriteBack of a dirty line X and a ReadShared miss to line Y both get SLVERR. The memory holds R of Y and B of
// X and then offers them so that B is taken offset cycles after R, for offsets -4 to 4. Both errors must be logged
// in every case. When they are taken in one cycle the log takes ERR_MEM_READ, the lower code, with the reader's
// HTID. The reader gets CompData with poison set.
bool mem_error_same_cycle(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.reset();
  if (!open_ports(bench)) return false;
  Agent* writer = bench.agents[1];
  Agent* reader = bench.agents[2];

  uint64_t x = 0, y = 0;
  uint64_t read_taken = 0, write_taken = 0;
  unsigned reader_htid = 0, writer_htid = 0;
  bool writer_seen = false;
  long comp_data = 0;
  bool poisoned = false;
  bench.memory.watch_read_data = [&](uint64_t pa, unsigned id, unsigned) {
    if (pa == pa_of(y, bench.slice())) {
      read_taken = bench.now();
      reader_htid = id;
    }
  };
  bench.memory.watch_write_response = [&](uint64_t pa, unsigned, unsigned) {
    if (pa == pa_of(x, bench.slice())) write_taken = bench.now();
  };
  bench.on_dat_in = [&](const DatFlit& flit, const Meta&) {
    if (flit.opcode == DatOp::COPY_BACK && flit.agent == unsigned(writer->id())) {
      writer_htid = flit.htid;
      writer_seen = true;
    }
  };
  bench.on_dat_out = [&](const DatFlit& flit) {
    if (flit.opcode == DatOp::COMP_DATA && flit.agent == unsigned(reader->id())) {
      comp_data++;
      poisoned = flit.poison;
    }
  };
  ErrorLog empty = read_error_log(bench);
  expect_log(empty, 0, 0, 0, 0, "before the first case");

  for (int offset : {0, 1, 2, 3, 4, -1, -2, -3, -4}) {
    char when[64];
    snprintf(when, sizeof(when), "B taken %d cycles after R", offset);

    // X dirty in the writer
    x = lines.next();
    y = lines.next();
    writer->enqueue(QueuedRequest{x, false, ReqOp::READ_UNIQUE});
    if (!settle(bench, "the ReadUnique of X")) return false;
    writer->lines = {x};
    writer->config.store_rate = 1.0;
    if (!bench.run_until([&] { return writer->state(x) == Moesi::M; }, 100, "a store to X")) return false;
    writer->config.store_rate = 0;
    writer->lines.clear();

    // Both accesses held at the memory
    read_taken = write_taken = 0;
    writer_seen = false;
    comp_data = 0;
    poisoned = false;
    bench.memory.hold_r_until = bench.memory.hold_b_until = UINT64_MAX;
    bench.memory.inject_write_error(pa_of(x, bench.slice()), AXI_SLVERR);
    bench.memory.inject_read_error(pa_of(y, bench.slice()), AXI_SLVERR);
    writer->enqueue(QueuedRequest{x, false, ReqOp::WRITE_BACK});
    reader->enqueue(QueuedRequest{y, false, ReqOp::READ_SHARED});
    if (!bench.run_until(
            [&] {
              return bench.memory.read_open(pa_of(y, bench.slice())) && bench.memory.write_open(pa_of(x, bench.slice()));
            },
            2000, "the read of Y and the write of X at the memory"))
      return false;

    // Released together, or offset cycles apart, once both are due in the memory model
    uint64_t release = bench.now() + uint64_t(bench.memory.config.read_latency_max) + 4;
    bench.memory.hold_r_until = release + uint64_t(offset < 0 ? -offset : 0);
    bench.memory.hold_b_until = release + uint64_t(offset > 0 ? offset : 0);
    if (!bench.run_until([&] { return read_taken && write_taken; }, 200, "R of Y and B of X")) return false;
    if (long(write_taken) - long(read_taken) != offset) {
      checker().error("%s: R taken in cycle %llu and B in cycle %llu, which the test cannot use", when,
                      (unsigned long long)read_taken, (unsigned long long)write_taken);
      return false;
    }
    if (!bench.run(30)) return false;
    ErrorLog log = read_error_log(bench);
    if (!settle(bench, "the reader's CompData")) return false;
    print_log(log, when);
    printf("%s: reader HTID %u, writer HTID %u, %ld CompData to the reader, poison %d\n", when, reader_htid,
           writer_htid, comp_data, poisoned);

    if (!writer_seen) checker().error("%s: no CopyBack from the writer", when);
    if (comp_data != 1 || !poisoned)
      checker().error("%s: the reader got %ld CompData, poison %d, expected one poisoned", when, comp_data, poisoned);
    uint32_t read_entry = entry(ERR_MEM_READ, reader_htid & 0xff);
    uint32_t write_entry = entry(ERR_MEM_WRITE, writer_htid & 0xff);
    uint32_t both = 1u << ERR_MEM_READ | 1u << ERR_MEM_WRITE;
    if (offset == 0) {
      expect_log(log, both, 2, read_entry, read_entry, when);
    } else {
      // Each is logged when its path gets there, so either can come first, or both in one cycle
      expect_log(log, both, 2, log.first, log.latest, when);
      bool apart = (log.first == read_entry && log.latest == write_entry) ||
                   (log.first == write_entry && log.latest == read_entry);
      bool together = log.first == read_entry && log.latest == read_entry;
      if (!apart && !together)
        checker().error("%s: ERR_FIRST %08x and ERR_INFO %08x, expected %08x and %08x in either order", when,
                        log.first, log.latest, read_entry, write_entry);
    }
    if (checker().failed() || !clear_log(bench)) return false;
  }
  bench.memory.hold_r_until = bench.memory.hold_b_until = 0;
  return bench.drain();
}

// COMPLETIONS PER PARTITION
// Agent a is in partition a mod 8 and each I/O port in its own odd partition. All agents work on the same 400 lines,
// two in each of 200 filter sets, with reserved credits only, so requests of different partitions queue on one
// line. It reads lines it does not hold with ReadShared and gives back lines it
// read, with a WriteBack (three times in four) or an Evict of the clean copy, for 60% of its requests and always
// once it holds 32. Memory answers in
// 50 to 400 cycles. Each I/O port keeps up to four single-line bursts open, reads and full writes of its own lines.
// The testbench counts every request the slice takes, or every burst, in the partition of its requester, and once
// all have finished, COMPLETIONS of each partition must match exactly.
namespace {

constexpr int HELD_LIMIT = 32;

// The next request of one agent. A queue of one keeps the demand bit clear, so no agent asks for shared credits.
void feed(Testbench& bench, Agent* agent, std::vector<uint64_t>& held) {
  Random& random = bench.random();
  if (agent->queued()) return;
  held.erase(std::remove_if(held.begin(), held.end(),
                            [&](uint64_t line) { return !agent->busy(line) && agent->state(line) == Moesi::I; }),
             held.end());
  std::vector<size_t> ready;
  for (size_t i = 0; i < held.size(); i++)
    if (!agent->busy(held[i])) ready.push_back(i);
  if (!ready.empty() && (random.chance(0.6) || int(held.size()) >= HELD_LIMIT)) {
    size_t index = ready[size_t(random.range(0, long(ready.size()) - 1))];
    agent->enqueue(QueuedRequest{held[index]});
    held.erase(held.begin() + long(index));
    return;
  }
  if (int(held.size()) >= HELD_LIMIT) return;
  uint64_t line = agent->lines[size_t(random.range(0, long(agent->lines.size()) - 1))];
  if (agent->busy(line) || agent->state(line) != Moesi::I) return;
  agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
  held.push_back(line);
}

bool completions_round(Testbench& bench, Lines& lines) {
  bench.configure(MeshConfig::plain(4));
  MemoryConfig memory;
  memory.read_latency_min = memory.write_latency_min = 50;
  memory.read_latency_max = memory.write_latency_max = 400;
  bench.memory.config = memory;
  bench.reset();

  std::vector<int> partition_of_agent(AGENTS), partition_of_port(IO_PORTS);
  for (int word = 0; word < AGENTS / 8; word++) bench.apb_write(REG_AGENT_MAP + 4 * uint32_t(word), 0x76543210);
  for (int a = 0; a < AGENTS; a++) partition_of_agent[a] = a % 8;
  uint32_t io_map = 0;
  for (int port = 0; port < IO_PORTS; port++) {
    partition_of_port[port] = 2 * port + 1;
    io_map |= uint32_t(partition_of_port[port]) << (4 * port);
  }
  bench.apb_write(REG_IO_MAP, io_map);

  std::vector<long> finished(PARTITIONS, 0);
  bench.on_request = [&](const ReqFlit& flit, const Meta& meta) {
    if (meta.src >= 0 && meta.src < AGENTS) finished[partition_of_agent[meta.src]]++;
    (void)flit;
  };

  // Automatic choices from the line state, WriteBack or Evict from E and Evict from S
  std::vector<std::vector<uint64_t>> held(AGENTS);
  std::set<unsigned> chosen;
  while (chosen.size() < 200) chosen.insert(unsigned(bench.random().range(0, FILTER_SETS - 1)));
  std::vector<uint64_t> shared_lines = lines.in_sets(std::vector<unsigned>(chosen.begin(), chosen.end()), 2);
  for (Agent* agent : bench.agents) {
    agent->lines = shared_lines;
    agent->config = AgentConfig();
    agent->config.queue_limit = 1;
    agent->config.weight_clean_unique = 0;
    agent->config.weight_write_back = 3;
    agent->config.weight_evict = 1;
  }
  std::vector<std::vector<uint64_t>> port_lines(IO_PORTS);
  for (int port = 0; port < IO_PORTS; port++)
    for (int i = 0; i < 64; i++) port_lines[port].push_back(lines.next());

  // Traffic, with single-line I/O bursts that each make one request
  const uint64_t stop = sweep_bound(bench) + 4000;
  long bursts = 0;
  while (bench.now() < stop) {
    for (int port = 0; port < IO_PORTS; port++) {
      IoMaster* master = bench.io[port];
      if (master->busy() >= 4) continue;
      IoBurst burst;
      burst.id = unsigned(bench.random().range(0, 3));
      burst.addr = pa_of(port_lines[port][size_t(bench.random().range(0, 63))], bench.slice());
      // A read and a write of one line on one port have no order, so a line waits until the port is done with it
      if (master->lines_in_use().count(burst.addr)) continue;
      if (bench.random().chance(0.5)) {
        burst.write = true;
        LineData data;
        for (auto& word : data) word = bench.random().next();
        burst.data.push_back(data);
        burst.strobe.push_back(~0ULL);
      }
      master->submit(burst);
      finished[partition_of_port[port]]++;
      bursts++;
    }
    for (Agent* agent : bench.agents) feed(bench, agent, held[agent->id()]);
    if (!bench.run(1)) return false;
  }

  // Every request finishes, memory writes included, and the done reports are counted within 2 x TRACKERS cycles
  bench.stop_traffic();
  if (!bench.run_until([&] { return bench.quiet(); }, 20000, "every request finishing")) return false;
  if (!bench.run(40 + 2 * TRACKERS)) return false;
  bench.on_request = nullptr;

  const char* round = "agents and I/O ports";
  std::vector<uint64_t> counted(PARTITIONS);
  for (int partition = 0; partition < PARTITIONS; partition++) counted[partition] = read_completions(bench, partition);
  long total = 0;
  uint64_t counted_total = 0;
  for (int partition = 0; partition < PARTITIONS; partition++) {
    printf("%s: partition %d COMPLETIONS %llu, requests finished %ld\n", round, partition,
           (unsigned long long)counted[partition], finished[partition]);
    total += finished[partition];
    counted_total += counted[partition];
  }
  printf("%s: %llu completions counted for %ld requests, %ld of them from I/O bursts\n", round,
         (unsigned long long)counted_total, total, bursts);
  for (Agent* agent : bench.agents)
    if (agent->shared_granted != 0)
      checker().error("%s: agent %d was granted %ld shared credits; the test runs on reserved credits only", round,
                      agent->id(), agent->shared_granted);
  if (total < 2000) checker().error("%s: only %ld requests finished, the test needs at least 2000", round, total);
  for (int partition = 0; partition < PARTITIONS; partition++)
    if (counted[partition] != uint64_t(finished[partition]))
      checker().error("%s: partition %d COMPLETIONS is %llu, expected %ld", round, partition,
                      (unsigned long long)counted[partition], finished[partition]);
  return !checker().failed();
}

}  // namespace

bool completions_partition(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  return completions_round(bench, lines);
}

}  // namespace rb
