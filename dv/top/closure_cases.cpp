#include "closure_cases.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <utility>
#include <vector>

#include "check.h"
#include "directed.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_COUNTERS = 0x100;
constexpr unsigned ERR_CREDIT = 5, ERR_LINK_CREDIT = 6;
constexpr uint32_t LINK_CHANNEL_REQ = 1;

// LINES
// New lines going round the filter sets, none of them known to the reference
class Lines {
 public:
  explicit Lines(Testbench& bench) : bench_(bench) {}

  uint64_t next() {
    for (;;) {
      uint64_t tag = bench_.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set_++ % FILTER_SETS);
      if (fresh(line)) return line;
    }
  }

  // A new line in the given filter set
  uint64_t in_set(unsigned set) {
    for (;;) {
      uint64_t tag = bench_.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
      if (fresh(line)) return line;
    }
  }

  // The first of count consecutive new lines inside one 4 KiB page, for an I/O burst
  uint64_t page_run(int count) {
    constexpr int page_lines = 1 << (SLICE_LSB - OFFSET_W);
    for (;;) {
      uint64_t first = bench_.random().next() & ((1ULL << LINE_W) - 1);
      first -= first % uint64_t(count);
      if (int(first % page_lines) + count > page_lines) continue;
      bool all = true;
      for (int i = 0; i < count; i++) all = all && fresh(first + uint64_t(i));
      if (!all) continue;
      for (int i = 0; i < count; i++) used_.insert(first + uint64_t(i));
      return first;
    }
  }

 private:
  bool fresh(uint64_t line) {
    if (bench_.reference().known(line) || used_.count(line)) return false;
    used_.insert(line);
    return true;
  }

  Testbench& bench_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

// HELPERS
bool everything_idle(Testbench& bench) {
  for (IoMaster* port : bench.io)
    if (port->busy()) return false;
  return agents_idle(bench);
}

bool settle_all(Testbench& bench, const char* what, uint64_t limit = 20000) {
  if (!bench.run_until([&] { return everything_idle(bench); }, limit, what)) return false;
  // The last CompAcks are still on their way to the home
  return bench.run(40);
}

bool directed(Testbench& bench, Agent* agent, uint64_t line, ReqOp op, const char* what) {
  agent->enqueue(QueuedRequest{line, false, op});
  return settle_all(bench, what, 3000);
}

// Stores until the copy is M
bool make_dirty(Testbench& bench, Agent* agent, uint64_t line) {
  agent->lines = {line};
  agent->config.store_rate = 1.0;
  bool done = bench.run_until([&] { return agent->state(line) == Moesi::M; }, 100, "a store");
  agent->config.store_rate = 0;
  agent->lines.clear();
  return done;
}

void fixed_memory(Testbench& bench) {
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 20;
}

IoBurst line_read(unsigned id, uint64_t pa, unsigned len) {
  IoBurst burst;
  burst.id = id;
  burst.addr = pa;
  burst.len = len;
  return burst;
}

IoBurst line_write(Random& random, unsigned id, uint64_t pa, bool full) {
  IoBurst burst = line_read(id, pa, 0);
  burst.write = true;
  LineData data;
  for (auto& word : data) word = random.next();
  burst.data.push_back(data);
  burst.strobe.push_back(full ? ~0ULL : (random.next() | 1));
  return burst;
}

// COMPLETIONS summed over the partitions
uint64_t all_completions(Testbench& bench) {
  uint64_t sum = 0;
  for (int partition = 0; partition < PARTITIONS; partition++) {
    uint32_t base = REG_COUNTERS + 16 * uint32_t(partition);
    uint64_t low = bench.apb_read(base);
    uint64_t high = bench.apb_read(base + 4) & 0xffff;
    sum += high << 32 | low;
  }
  return sum;
}

// The whole log against one expected error
void expect_only_error(const ErrorLog& log, unsigned code, uint32_t info, const char* when) {
  uint32_t expected = code << 28 | info;
  if (((log.status >> 1) & 0x3ff) != 1u << (code - 1))
    checker().error("%s: ERR_COUNT.PENDING is %03x, expected code %u alone (%03x)", when, (log.status >> 1) & 0x3ff,
                    code, 1u << (code - 1));
  if (((log.status >> 16) & 0xfff) != 1)
    checker().error("%s: ERR_COUNT.COUNT is %u, expected 1", when, (log.status >> 16) & 0xfff);
  if (log.first != expected) checker().error("%s: ERR_FIRST is %08x, expected %08x", when, log.first, expected);
  if (log.latest != expected) checker().error("%s: ERR_INFO is %08x, expected %08x", when, log.latest, expected);
}

// HELD BURSTS
// The done_wait tests hold trackers on up to three channels and then release them together, so that their done
// reports queue while requests linked behind them run: WriteBacks of clean lines at their CopyBacks in the inbound
// DAT channel, Atomics of a bad size at their error Comps in the outbound RSP channel, and reads at their CompAcks
// in the inbound RSP channel.
class HeldBurst {
 public:
  using AgentOf = std::function<Agent*(size_t)>;

  explicit HeldBurst(Testbench& bench) : bench_(bench) {}

  // A fixed memory, set before the reset. The fast one answers a read in two cycles and a write in one.
  static bool open(Testbench& bench, int mesh_latency, bool fast_memory) {
    bench.configure(MeshConfig::plain(mesh_latency));
    if (fast_memory) {
      bench.memory.config = MemoryConfig();
      bench.memory.config.fixed = true;
      bench.memory.config.fixed_latency = 2;
      bench.memory.config.write_latency_min = 1;
      bench.memory.config.write_latency_max = 1;
    } else {
      fixed_memory(bench);
    }
    bench.reset();
    return open_ports(bench);
  }

  // Reads of new lines, which leave each reader in E. The extra reads go out in the same settle.
  bool read_clean(const std::vector<uint64_t>& lines, const AgentOf& agent_of,
                  const std::vector<std::pair<Agent*, uint64_t>>& extra = {}) {
    for (size_t i = 0; i < lines.size(); i++)
      agent_of(i)->enqueue(QueuedRequest{lines[i], false, ReqOp::READ_SHARED});
    for (auto& [agent, line] : extra) agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
    if (!settle_all(bench_, "reading the lines to write back")) return false;
    for (size_t i = 0; i < lines.size(); i++)
      if (!expect_state(agent_of(i), lines[i], Moesi::E, "before the WriteBack")) return false;
    return true;
  }

  // Completions are counted from here
  void mark() {
    before_ = bench_.reference().completions();
    counted_ = all_completions(bench_);
  }

  bool hold_writebacks(const std::vector<uint64_t>& lines, const AgentOf& agent_of, uint64_t cycles) {
    bench_.hold_dat_in(true);
    for (size_t i = 0; i < lines.size(); i++)
      agent_of(i)->enqueue(QueuedRequest{lines[i], false, ReqOp::WRITE_BACK});
    return bench_.run(cycles);
  }

  bool hold_bad_atomics(const std::vector<uint64_t>& lines, const AgentOf& agent_of, uint64_t cycles) {
    bench_.hold_rsp_out(true);
    for (size_t i = 0; i < lines.size(); i++) {
      QueuedRequest request{lines[i], false, ReqOp::ATOMIC};
      request.bad_atomic = true;
      agent_of(i)->enqueue(request);
    }
    return bench_.run(cycles);
  }

  // Reads, or Evicts where op_of says so
  bool hold_acks(const std::vector<uint64_t>& lines, const AgentOf& agent_of, uint64_t cycles,
                 const std::function<ReqOp(size_t)>& op_of = nullptr) {
    bench_.hold_rsp_in(true);
    for (size_t i = 0; i < lines.size(); i++)
      agent_of(i)->enqueue(QueuedRequest{lines[i], false, op_of ? op_of(i) : ReqOp::READ_SHARED});
    return bench_.run(cycles);
  }

  // The CompAcks follow the other two channels after ack_delay cycles
  bool release(uint64_t ack_delay) {
    bench_.hold_dat_in(false);
    bench_.hold_rsp_out(false);
    if (ack_delay && !bench_.run(ack_delay)) return false;
    bench_.hold_rsp_in(false);
    return settle_all(bench_, "the release of the held requests");
  }

  // Agent requests completed since the mark, as the reference counts them
  long expect_completed(int round, long expected) {
    long done = bench_.reference().completions() - before_;
    if (done != expected)
      checker().error("round %d: %ld agent requests completed, expected %ld", round, done, expected);
    return done;
  }

  // The last done reports can still be queued when the agents go idle, so the counters are read 400 cycles later
  bool expect_counted(int round, long expected) {
    if (!bench_.run(400)) return false;
    uint64_t counted = all_completions(bench_) - counted_;
    if (counted != uint64_t(expected))
      checker().error("round %d: COMPLETIONS grew by %llu over the partitions, expected %ld", round,
                      (unsigned long long)counted, expected);
    return true;
  }

 private:
  Testbench& bench_;
  long before_ = 0;
  uint64_t counted_ = 0;
};

}  // namespace

// REQ LINK OVERRUN
// Reads on all four I/O ports take turns at the ingress from mesh REQ, so a burst of agent requests fills the REQ
// link buffer and the mesh runs out of link credits. One more request is then offered with no link credit. It
// comes from an agent that holds no shared credit and names one, so a home that took it would log a credit
// overflow. The home must drop it at the link, log a link-credit error on REQ alone, return no link credit for it
// and never answer it, while every other request completes.
bool req_link_overrun(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  // I/O reads and agent requests
  for (int port = 0; port < IO_PORTS; port++)
    for (int burst = 0; burst < 24; burst++)
      bench.io[port]->submit(line_read(unsigned(burst % 4), pa_of(lines.page_run(4), bench.slice()), 3));
  Agent* offender = bench.agents[AGENTS - 1];
  for (Agent* agent : bench.agents)
    if (agent != offender)
      for (int i = 0; i < 12; i++) agent->backlog.push_back(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});

  // The request past the credit goes once the mesh has held no REQ link credit for a few cycles
  int empty = 0, longest = 0;
  bool queued = false;
  for (uint64_t i = 0; i < 3000 && !queued; i++) {
    if (!bench.run(1)) return false;
    empty = bench.req_link_credits() == 0 && bench.req_pending() > 0 ? empty + 1 : 0;
    longest = std::max(longest, empty);
    if (empty >= 4) {
      if (offender->shared_credits() != 0)
        checker().error("agent %d holds shared credits; the test needs none", offender->id());
      QueuedRequest request{lines.next(), false, ReqOp::READ_SHARED};
      request.credited = false;
      request.past_link_credit = true;
      offender->enqueue(request);
      queued = true;
    }
  }
  if (!queued) {
    checker().error("the REQ link buffer never filled: the mesh was out of link credits for at most %d cycles",
                    longest);
    return false;
  }
  if (!bench.run_until([&] { return bench.req_overruns() == 1; }, 500, "a REQ flit with no link credit"))
    return false;
  if (!settle_all(bench, "the traffic around the dropped flit")) return false;

  // The log is judged after the drain, so that a wrong log entry does not hide what happened to the traffic
  ErrorLog log = read_error_log(bench);
  printf("REQ flit offered with no link credit after %d cycles without one\n", empty);
  if (!bench.drain()) return false;
  if ((log.status >> ERR_CREDIT) & 1) checker().error("the flit past its link credit reached the credit check");
  expect_only_error(log, ERR_LINK_CREDIT, LINK_CHANNEL_REQ, "after a REQ flit past its link credit");
  return !checker().failed();
}

// DONE BURST
// Many short transactions of every kind finish in the same few cycles while the outbound RSP and DAT channels are
// short of link credits: every agent's WriteBack, upgrade, Atomic and read, followers queued behind the WriteBacks
// and Atomics, and I/O writes on all four ports. The inbound RSP and DAT channels are held while the burst starts,
// so the CompAcks and CopyBacks then arrive back to back. In odd rounds each agent's lines share one of four unused
// filter sets, whose ways the WriteBack and upgrade lines fill, so the Atomics and reads park for a way and take the
// ways of the finishing trackers. The reference checks every completion.
bool done_burst(Testbench& bench, const Options& options) {
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Random& random = bench.random();
  const int rounds = int(options.cycles ? options.cycles : 4);
  const int n = AGENTS;

  long finished = 0;
  for (int round = 0; round < rounds; round++) {
    std::vector<uint64_t> writeback(n), upgrade(n), atomic(n), read(n);
    const bool crowded = round % 2;
    for (int a = 0; a < n; a++) {
      const unsigned set = unsigned(FILTER_SETS - 1 - 4 * round - a % 4);
      auto take = [&] { return crowded ? lines.in_set(set) : lines.next(); };
      writeback[a] = take();
      upgrade[a] = take();
      atomic[a] = take();
      read[a] = take();
    }

    // Dirty lines to write back, and lines shared with the next agent to upgrade
    for (int a = 0; a < n; a++) {
      bench.agents[a]->enqueue(QueuedRequest{writeback[a], false, ReqOp::READ_UNIQUE});
      bench.agents[a]->enqueue(QueuedRequest{upgrade[a], false, ReqOp::READ_SHARED});
    }
    if (!settle_all(bench, "setting up the burst")) return false;
    for (int a = 0; a < n; a++) {
      bench.agents[a]->lines = {writeback[a]};
      bench.agents[a]->config.store_rate = 1.0;
    }
    if (!bench.run(20)) return false;
    for (int a = 0; a < n; a++) {
      bench.agents[a]->config.store_rate = 0;
      bench.agents[a]->lines.clear();
      if (!expect_state(bench.agents[a], writeback[a], Moesi::M, "before the burst")) return false;
      bench.agents[(a + 1) % n]->enqueue(QueuedRequest{upgrade[a], false, ReqOp::READ_SHARED});
    }
    if (!settle_all(bench, "sharing the lines to upgrade")) return false;

    // The burst
    MeshConfig mesh = MeshConfig::plain(4);
    mesh.rsp_out.withhold_chance = mesh.dat_out.withhold_chance = 0.7;
    mesh.rsp_out.stall_chance = mesh.dat_out.stall_chance = 0.3;
    bench.configure(mesh);
    bench.hold_rsp_in(true);
    bench.hold_dat_in(true);
    long before = bench.reference().completions();
    for (int a = 0; a < n; a++) {
      Agent* agent = bench.agents[a];
      agent->enqueue(QueuedRequest{writeback[a], false, ReqOp::WRITE_BACK});
      agent->enqueue(QueuedRequest{upgrade[a], false, ReqOp::CLEAN_UNIQUE});
      agent->enqueue(QueuedRequest{atomic[a], false, ReqOp::ATOMIC});
      agent->enqueue(QueuedRequest{read[a], false, round % 2 ? ReqOp::READ_UNIQUE : ReqOp::READ_SHARED});
    }
    for (int a = 0; a < n; a++) {
      bench.agents[(a + 3) % n]->enqueue(QueuedRequest{writeback[a], false, ReqOp::READ_SHARED});
      bench.agents[(a + 5) % n]->enqueue(QueuedRequest{atomic[a], false, ReqOp::READ_UNIQUE});
    }
    for (int port = 0; port < IO_PORTS; port++)
      for (int i = 0; i < 6; i++)
        bench.io[port]->submit(
            line_write(random, unsigned(i), pa_of(lines.next(), bench.slice()), (i + port + round) % 2 == 0));
    if (!bench.run(uint64_t(150 + 50 * round))) return false;
    bench.hold_rsp_in(false);
    bench.hold_dat_in(false);
    if (!settle_all(bench, "the burst of short transactions", 40000)) return false;
    bench.configure(MeshConfig::plain(4));

    long done = bench.reference().completions() - before;
    if (done != 6L * n) checker().error("round %d: %ld agent requests completed, expected %d", round, done, 6 * n);
    // In a crowded set an upgraded line can be back-invalidated for a later miss, so it may end in I there
    for (int a = 0; a < n; a++) {
      Agent* agent = bench.agents[a];
      if (!expect_state(agent, writeback[a], Moesi::I, "after the burst") ||
          !expect_state(agent, atomic[a], Moesi::I, "after the burst"))
        return false;
      if (!(crowded && agent->state(upgrade[a]) == Moesi::I) &&
          !expect_state(agent, upgrade[a], Moesi::M, "after the burst"))
        return false;
    }
    finished += done;
  }
  printf("short transactions completed in bursts: %ld agent requests and %d I/O writes\n", finished,
         rounds * IO_PORTS * 6);
  return bench.drain();
}

// DONE WAIT
// A finished tracker's done report can wait behind the reports of trackers that finished before it, one report a
// cycle, while the tracker hands off and runs the request queued behind it. Trackers are taken lowest first and the
// reports are granted round robin, so each round fills the low trackers with requests held at their last message
// and the high ones with requests held at their CompAcks. Both groups are released four cycles apart, and the
// reports of the low trackers hold back those of the high ones while the requests queued behind these run.
//
// The rounds take three kinds in turn:
// - Atomics of a bad size, whose error Comps wait in the outbound RSP channel, then reads. Behind each read queues
//   an I/O ReadOnce, whose SnpOnce the reader answers with data, or a read by the next agent, served by a forward.
// - WriteBacks of clean lines, whose CopyBacks wait in the inbound DAT channel, then reads, each with the reader's
//   Evict behind it.
// - The same WriteBacks, then reads with Evicts behind them as before, alternating with Evicts of lines that the
//   next agent shares, each with that agent's CleanUnique behind it, which finds the agent the only sharer.
// The reference checks every completion and read beat, and the completion counters must count each request once.
bool done_wait(Testbench& bench, const Options& options) {
  enum Kind { BAD_ATOMICS, READ_EVICTS, SHARED_EVICTS };
  // In a round of SHARED_EVICTS only the odd lines are shared
  auto shared = [](Kind kind, int i) { return kind == SHARED_EVICTS && i % 2; };
  Lines lines(bench);
  if (!HeldBurst::open(bench, 4, false)) return false;
  const int rounds = int(options.cycles ? options.cycles : 4);
  const int n = AGENTS;
  const int per_port = 2 * n / IO_PORTS;
  auto owner = [&](size_t i) { return bench.agents[i / 2]; };

  long finished = 0;
  int io_reads = 0;
  for (int round = 0; round < rounds; round++) {
    const Kind kind = Kind(round % 3);
    std::vector<uint64_t> low(2 * n), high(2 * n);
    for (auto& line : low) line = lines.next();
    for (auto& line : high) line = lines.next();
    auto next = [&](int i) { return bench.agents[(i / 2 + 1) % n]; };
    HeldBurst burst(bench);

    // Clean lines to write back, and lines that two agents share
    if (kind != BAD_ATOMICS) {
      std::vector<std::pair<Agent*, uint64_t>> first_sharers;
      for (int i = 1; i < 2 * n; i += 2)
        if (shared(kind, i)) first_sharers.push_back({owner(size_t(i)), high[i]});
      if (!burst.read_clean(low, owner, first_sharers)) return false;
      for (int i = 1; i < 2 * n; i += 2)
        if (shared(kind, i)) next(i)->enqueue(QueuedRequest{high[i], false, ReqOp::READ_SHARED});
      if (!settle_all(bench, "sharing the lines to evict")) return false;
    }
    burst.mark();

    // Low trackers held at their last message, then high ones held at their CompAcks
    bool held = kind == BAD_ATOMICS ? burst.hold_bad_atomics(low, owner, 60) : burst.hold_writebacks(low, owner, 60);
    if (!held) return false;
    auto high_op = [&](size_t i) { return shared(kind, int(i)) ? ReqOp::EVICT : ReqOp::READ_SHARED; };
    if (!burst.hold_acks(high, owner, 150, high_op)) return false;

    // Requests behind the high trackers
    for (int i = 0; i < 2 * n; i++) {
      if (shared(kind, i)) {
        next(i)->enqueue(QueuedRequest{high[i], false, ReqOp::CLEAN_UNIQUE});
      } else if (kind != BAD_ATOMICS) {
        bench.agents[i / 2]->enqueue(QueuedRequest{high[i], false, ReqOp::EVICT});
      } else if (i % 2) {
        next(i)->enqueue(QueuedRequest{high[i], false, ReqOp::READ_SHARED});
      } else {
        bench.io[i / per_port]->submit(line_read(unsigned(i % per_port), pa_of(high[i], bench.slice()), 0));
        io_reads++;
      }
    }
    if (!bench.run(150)) return false;
    if (!burst.release(4)) return false;

    // Every agent request and every ReadOnce took a request-buffer entry, so each is counted once
    long done = burst.expect_completed(round, kind == BAD_ATOMICS ? 5L * n : 6L * n);
    if (!burst.expect_counted(round, 6L * n)) return false;

    for (int i = 0; i < 2 * n; i++) {
      Agent* agent = bench.agents[i / 2];
      bool right = kind == BAD_ATOMICS || expect_state(agent, low[i], Moesi::I, "after the WriteBack");
      if (shared(kind, i)) {
        right = right && expect_state(agent, high[i], Moesi::I, "after the Evict of a shared line") &&
                expect_state(next(i), high[i], Moesi::E, "after the CleanUnique");
      } else if (kind != BAD_ATOMICS) {
        right = right && expect_state(agent, high[i], Moesi::I, "after the Evict");
      } else if (i % 2) {
        right = expect_state(agent, high[i], Moesi::S, "after the forwarded read") &&
                expect_state(next(i), high[i], Moesi::S, "after the forwarded read");
      } else {
        right = expect_state(agent, high[i], Moesi::E, "after the ReadOnce");
      }
      if (!right) return false;
    }
    finished += done;
  }
  printf("done reports behind a burst: %ld agent requests and %d I/O reads\n", finished, io_reads);
  return bench.drain();
}

// DONE WAIT ON WRITEBACKS
// The WriteBack rounds of done_wait, with the reader's WriteBack in place of its Evict behind each held read. The
// copy-back machine then finishes while the read's done report is still queued: at the CopyBack for a clean line, and
// for a dirty one when the memory port has taken the write. Each reader stores to its odd line while the CompAck is
// held, unless that read still waits for a tracker. The reference checks every completion, the completion counters
// must count each request once, and memory must hold the stored data after each dirty WriteBack.
bool done_wait_writeback(Testbench& bench, const Options& options) {
  Lines lines(bench);
  if (!HeldBurst::open(bench, 4, false)) return false;
  const int rounds = int(options.cycles ? options.cycles : 4);
  const int n = AGENTS;
  auto owner = [&](size_t i) { return bench.agents[i / 2]; };

  long finished = 0, dirty = 0;
  for (int round = 0; round < rounds; round++) {
    std::vector<uint64_t> low(2 * n), high(2 * n);
    for (auto& line : low) line = lines.next();
    for (auto& line : high) line = lines.next();
    HeldBurst burst(bench);
    if (!burst.read_clean(low, owner)) return false;
    burst.mark();
    if (!burst.hold_writebacks(low, owner, 60)) return false;
    if (!burst.hold_acks(high, owner, 150)) return false;

    // Stores to the odd lines while their CompAcks are held. A read still waiting for a tracker is left clean.
    for (int a = 0; a < n; a++) {
      bench.agents[a]->lines = {high[2 * a + 1]};
      bench.agents[a]->config.store_rate = 1.0;
    }
    if (!bench.run(10)) return false;
    std::vector<LineData> written(2 * n);
    std::vector<bool> stored(2 * n);
    for (int i = 0; i < 2 * n; i++) {
      Agent* agent = owner(size_t(i));
      agent->lines.clear();
      agent->config.store_rate = 0;
      if (agent->busy(high[i]) && agent->state(high[i]) == Moesi::I) continue;
      if (!expect_state(agent, high[i], i % 2 ? Moesi::M : Moesi::E, "before the WriteBack behind the read"))
        return false;
      stored[i] = i % 2;
      written[i] = agent->data(high[i]);
      dirty += i % 2;
    }

    // WriteBacks behind the high trackers
    for (int i = 0; i < 2 * n; i++) owner(size_t(i))->enqueue(QueuedRequest{high[i], false, ReqOp::WRITE_BACK});
    if (!bench.run(150)) return false;
    if (!burst.release(4)) return false;

    long done = burst.expect_completed(round, 6L * n);
    if (!burst.expect_counted(round, 6L * n)) return false;
    for (int i = 0; i < 2 * n; i++) {
      Agent* agent = owner(size_t(i));
      if (!expect_state(agent, low[i], Moesi::I, "after the WriteBack") ||
          !expect_state(agent, high[i], Moesi::I, "after the WriteBack behind the read"))
        return false;
      if (stored[i] && !memory_holds(bench, high[i], written[i], "after the dirty WriteBack behind the read"))
        return false;
    }
    finished += done;
  }
  printf("done reports behind a burst: %ld agent requests, %ld of them dirty WriteBacks behind held reads\n", finished,
         dirty);
  return bench.drain();
}

// DONE WAIT ON ATOMICS
// An Atomic queued behind a held request can finish while that request's done report is still queued, so its
// tracker waits in DONE. The trackers are held on three channels: WriteBacks of clean lines at their CopyBacks in
// the inbound DAT channel, Atomics of a bad size at their error Comps in the outbound RSP channel, and reads at their
// CompAcks in the inbound RSP channel. All three are released in the same cycle, so up to three trackers
// finish a cycle while one report a cycle is granted.
//
// Trackers are taken lowest first, so the WriteBacks hold the lowest ones. The error Comps that leave before the
// channel stops are reported before the release, which leaves the round robin among the bad Atomics' trackers, and
// the reports of the last WriteBacks come near the end of the burst. The next agent queues an Atomic behind each of
// the last three WriteBacks. No agent holds these lines afterwards, so the Atomics need no snoop, and with a fast
// mesh and memory they finish before those reports are taken. The reference checks every completion and the
// completion counters must count each request once.
bool done_wait_atomic(Testbench& bench, const Options& options) {
  Lines lines(bench);
  if (!HeldBurst::open(bench, 1, true)) return false;
  const int rounds = int(options.cycles ? options.cycles : 4);
  const int n = AGENTS;
  const int heads = 3;
  auto agent = [&](size_t i) { return bench.agents[i % size_t(n)]; };

  long finished = 0, atomics = 0;
  for (int round = 0; round < rounds; round++) {
    // The first LINK_CREDITS error Comps leave before the channel stops, so as many more bad Atomics fill their
    // trackers. Even rounds move eight trackers from the reads to the bad Atomics. The agents take the requests of
    // all three groups in turn.
    const size_t moved = round % 2 ? 0 : 8;
    std::vector<uint64_t> writeback(44), bad(32 + LINK_CREDITS + moved), read(36 - moved);
    for (auto& line : writeback) line = lines.next();
    for (auto& line : bad) line = lines.next();
    for (auto& line : read) line = lines.next();
    const size_t first_head = writeback.size() - heads;
    auto bad_agent = [&](size_t i) { return agent(writeback.size() + i); };
    auto read_agent = [&](size_t i) { return agent(writeback.size() + bad.size() + i); };
    HeldBurst burst(bench);
    if (!burst.read_clean(writeback, agent)) return false;
    burst.mark();

    // WriteBacks held at their CopyBacks, and Atomics behind the last of them. The Atomics go before outbound RSP
    // stops, because an agent past its reserved credits waits for a shared credit grant on that channel.
    if (!burst.hold_writebacks(writeback, agent, 60)) return false;
    for (size_t i = first_head; i < writeback.size(); i++)
      agent(i + 1)->enqueue(QueuedRequest{writeback[i], false, ReqOp::ATOMIC});
    if (!bench.run(60)) return false;

    // Every held tracker is released in the same cycle
    if (!burst.hold_bad_atomics(bad, bad_agent, 60) || !burst.hold_acks(read, read_agent, 100) || !burst.release(0))
      return false;

    const long agent_requests = long(writeback.size() + bad.size() + read.size()) + heads;
    long done = burst.expect_completed(round, agent_requests);
    if (!burst.expect_counted(round, agent_requests)) return false;

    for (size_t i = 0; i < writeback.size(); i++) {
      if (!expect_state(agent(i), writeback[i], Moesi::I, "after the WriteBack")) return false;
      if (i >= first_head && !expect_state(agent(i + 1), writeback[i], Moesi::I, "after the Atomic")) return false;
    }
    for (size_t i = 0; i < read.size(); i++)
      if (!expect_state(read_agent(i), read[i], Moesi::E, "after the read")) return false;
    finished += done;
    atomics += heads;
  }
  printf("done reports behind a burst: %ld agent requests, %ld of them Atomics behind held WriteBacks\n", finished,
         atomics);
  return bench.drain();
}

// DONE WAIT ON I/O REQUESTS
// The same burst as in done_wait_atomic, with I/O requests in place of the Atomics. Each request behind one of the
// last WriteBacks is an I/O ReadOnce or a full-line I/O write (a WriteUniqueFull, which reads no memory), each on
// a port of its own. No agent holds these lines afterwards, so neither sends a snoop. The ports always take R and
// B at once, because a ReadOnce finishes only when its port has read the line out.
//
// The number of I/O requests and the split between bad Atomics and reads change from round to round, which moves
// the WriteBacks' reports within the burst. The reference checks every completion, R beat and written line, the
// ports check RRESP, BRESP and ID order, and the completion counters must count every request once.
bool done_wait_io(Testbench& bench, const Options& options) {
  Lines lines(bench);
  for (IoMaster* port : bench.io) port->ready_chance = 1.0;
  if (!HeldBurst::open(bench, 1, true)) return false;
  const int rounds = int(options.cycles ? options.cycles : 6);
  const int n = AGENTS;
  auto agent = [&](size_t i) { return bench.agents[i % size_t(n)]; };

  long finished = 0, io_reads = 0, io_writes = 0;
  for (int round = 0; round < rounds; round++) {
    const size_t heads = size_t(2 + round % 3);
    const size_t moved = size_t(4 * (round % 3));
    std::vector<uint64_t> writeback(44), bad(32 + LINK_CREDITS + moved), read(36 - moved);
    for (auto& line : writeback) line = lines.next();
    for (auto& line : bad) line = lines.next();
    for (auto& line : read) line = lines.next();
    const size_t first_head = writeback.size() - heads;
    auto bad_agent = [&](size_t i) { return agent(writeback.size() + i); };
    auto read_agent = [&](size_t i) { return agent(writeback.size() + bad.size() + i); };
    auto is_write = [&](size_t i) { return (i + size_t(round)) % 2 == 0; };
    HeldBurst burst(bench);
    if (!burst.read_clean(writeback, agent)) return false;
    burst.mark();
    std::vector<long> reads_before, writes_before;
    for (IoMaster* port : bench.io) {
      reads_before.push_back(port->reads_done);
      writes_before.push_back(port->writes_done);
    }

    // WriteBacks held at their CopyBacks, and I/O requests behind the last of them
    if (!burst.hold_writebacks(writeback, agent, 60)) return false;
    std::vector<LineData> written(writeback.size());
    long round_reads = 0, round_writes = 0;
    for (size_t i = first_head; i < writeback.size(); i++) {
      const size_t slot = i - first_head;
      IoMaster* port = bench.io[slot % IO_PORTS];
      const uint64_t pa = pa_of(writeback[i], bench.slice());
      if (is_write(i)) {
        IoBurst write = line_write(bench.random(), unsigned(slot), pa, true);
        written[i] = write.data[0];
        port->submit(write);
        round_writes++;
      } else {
        port->submit(line_read(unsigned(slot), pa, 0));
        round_reads++;
      }
    }
    if (!bench.run(60)) return false;

    // Every held tracker is released in the same cycle
    if (!burst.hold_bad_atomics(bad, bad_agent, 60) || !burst.hold_acks(read, read_agent, 100) || !burst.release(0))
      return false;

    const long agent_requests = long(writeback.size() + bad.size() + read.size());
    long done = burst.expect_completed(round, agent_requests);
    long reads_done = 0, writes_done = 0;
    for (size_t port = 0; port < bench.io.size(); port++) {
      reads_done += bench.io[port]->reads_done - reads_before[port];
      writes_done += bench.io[port]->writes_done - writes_before[port];
    }
    if (reads_done != round_reads || writes_done != round_writes)
      checker().error("round %d: %ld I/O reads and %ld I/O writes answered, expected %ld and %ld", round, reads_done,
                      writes_done, round_reads, round_writes);
    if (!burst.expect_counted(round, agent_requests + round_reads + round_writes)) return false;

    for (size_t i = 0; i < writeback.size(); i++) {
      if (!expect_state(agent(i), writeback[i], Moesi::I, "after the WriteBack")) return false;
      if (i < first_head || !is_write(i)) continue;
      const uint64_t pa = pa_of(writeback[i], bench.slice());
      if (bench.memory.read_line(pa) != written[i])
        checker().error("round %d: memory holds %s after the I/O write of %012llx, expected %s", round,
                        hex(bench.memory.read_line(pa)).c_str(), (unsigned long long)pa, hex(written[i]).c_str());
    }
    for (size_t i = 0; i < read.size(); i++)
      if (!expect_state(read_agent(i), read[i], Moesi::E, "after the read")) return false;
    if (checker().failed()) return false;
    finished += done;
    io_reads += round_reads;
    io_writes += round_writes;
  }
  for (IoMaster* port : bench.io) port->ready_chance = 0.7;
  printf("done reports behind a burst: %ld agent requests, and %ld I/O reads and %ld I/O writes behind held "
         "WriteBacks\n",
         finished, io_reads, io_writes);
  return bench.drain();
}

// I/O READ OF A DROPPED LINE
// An agent owns a clean line (U, or O beside a sharer) and drops it without notice. An I/O ReadOnce must send
// exactly one SnpOnce, to the owner, which answers without data, and must then return the line from memory. Half
// the lines were written back dirty before, so memory holds data that no agent has.
bool io_read_dropped_owner(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  uint64_t watched = ~0ULL;
  int target = -1, once = 0, others = 0;
  bench.on_snoop = [&](const SnpFlit& flit) {
    if (line_of(flit.addr << OFFSET_W) != watched) return;
    if (flit.opcode == SnpOp::ONCE && int(flit.tgt) == target) {
      once++;
    } else {
      others++;
    }
  };

  for (int round = 0; round < 8; round++) {
    Agent* owner = bench.agents[(3 * round + 1) % AGENTS];
    Agent* sharer = bench.agents[(3 * round + 2) % AGENTS];
    const bool shared = round & 1, written = round & 2;
    IoMaster* port = bench.io[round % IO_PORTS];
    uint64_t line = lines.next();
    uint64_t pa = pa_of(line, bench.slice());

    if (written) {
      if (!directed(bench, owner, line, ReqOp::READ_UNIQUE, "ReadUnique") || !make_dirty(bench, owner, line) ||
          !directed(bench, owner, line, ReqOp::WRITE_BACK, "WriteBack"))
        return false;
    }
    if (!directed(bench, owner, line, ReqOp::READ_SHARED, "the owner's read")) return false;
    if (!expect_state(owner, line, Moesi::E, "after the owner's read")) return false;
    if (shared) {
      if (!directed(bench, sharer, line, ReqOp::READ_SHARED, "a forwarded read")) return false;
      if (!expect_state(owner, line, Moesi::S, "after the forward")) return false;
    }
    owner->drop_clean_lines();
    if (!expect_state(owner, line, Moesi::I, "after the silent drop")) return false;

    LineData seen{};
    bool beat = false;
    auto reference_beat = port->on_read_beat;
    port->on_read_beat = [&](int number, uint64_t address, int bytes, const LineData& data, bool first) {
      seen = data;
      beat = true;
      reference_beat(number, address, bytes, data, first);
    };
    watched = line;
    target = owner->id();
    once = others = 0;
    port->submit(line_read(unsigned(round), pa, 0));
    bool done = bench.run_until([&] { return port->busy() == 0; }, 3000, "ReadOnce of a dropped line");
    port->on_read_beat = reference_beat;
    if (!done) return false;

    if (once != 1 || others != 0)
      checker().error("round %d: ReadOnce sent %d SnpOnce to the owner and %d other snoops, expected one SnpOnce",
                      round, once, others);
    if (!beat) checker().error("round %d: ReadOnce returned no data beat", round);
    if (seen != bench.memory.read_line(pa))
      checker().error("round %d: ReadOnce returned %s, expected the memory's %s", round, hex(seen).c_str(),
                      hex(bench.memory.read_line(pa)).c_str());
    if (shared && !expect_state(sharer, line, Moesi::S, "after the ReadOnce")) return false;
    if (!expect_state(owner, line, Moesi::I, "after the ReadOnce") || checker().failed()) return false;
  }
  watched = ~0ULL;
  bench.on_snoop = nullptr;
  printf("ReadOnce of a dropped owner's line: 8 rounds, each one SnpOnce answered without data\n");
  return bench.drain();
}

// UPGRADE FROM THE ONLY SHARER
// A CleanUnique from the only agent left in the entry needs no snoop. In even rounds the requester is the last
// sharer of S after the owner evicted (grant E); in odd rounds it is the owner of O after the other sharer evicted
// (grant M). The home must answer with Comp and send no snoop for the line. A later read by a third agent is
// forwarded from the upgraded copy, which checks its data.
bool upgrade_sole_sharer(Testbench& bench, const Options& options) {
  (void)options;
  Lines lines(bench);
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  uint64_t watched = ~0ULL;
  int snoops = 0;
  bench.on_snoop = [&](const SnpFlit& flit) {
    if (line_of(flit.addr << OFFSET_W) == watched) snoops++;
  };

  for (int round = 0; round < 8; round++) {
    Agent* first = bench.agents[(5 * round) % AGENTS];
    Agent* second = bench.agents[(5 * round + 2) % AGENTS];
    Agent* reader = bench.agents[(5 * round + 4) % AGENTS];
    const bool owner_case = round & 1;
    uint64_t line = lines.next();
    Agent* upgrader;
    Moesi grant;
    if (!owner_case) {
      if (!directed(bench, first, line, ReqOp::READ_SHARED, "first read") ||
          !directed(bench, second, line, ReqOp::READ_SHARED, "forwarded read") ||
          !expect_state(first, line, Moesi::S, "after the forward") ||
          !directed(bench, first, line, ReqOp::EVICT, "the first sharer's Evict"))
        return false;
      upgrader = second;
      grant = Moesi::E;
    } else {
      if (!directed(bench, first, line, ReqOp::READ_UNIQUE, "ReadUnique") || !make_dirty(bench, first, line) ||
          !directed(bench, second, line, ReqOp::READ_SHARED, "forwarded read") ||
          !expect_state(first, line, Moesi::O, "after the forward") ||
          !directed(bench, second, line, ReqOp::EVICT, "the sharer's Evict"))
        return false;
      upgrader = first;
      grant = Moesi::M;
    }

    watched = line;
    snoops = 0;
    long mark = next_request(bench);
    if (!directed(bench, upgrader, line, ReqOp::CLEAN_UNIQUE, "CleanUnique from the only sharer")) return false;
    const RefRequest* request = find_request(bench, mark, upgrader->id(), line);
    if (!request || !request->completed || request->flit.opcode != ReqOp::CLEAN_UNIQUE)
      checker().error("round %d: no completed CleanUnique from agent %d", round, upgrader->id());
    if (snoops) checker().error("round %d: %d snoops for a CleanUnique from the only sharer", round, snoops);
    watched = ~0ULL;
    if (checker().failed() || !expect_state(upgrader, line, grant, "after the upgrade")) return false;

    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "a read after the upgrade")) return false;
  }
  bench.on_snoop = nullptr;
  printf("CleanUnique from the only sharer: 8 rounds, answered with Comp and no snoop\n");
  return bench.drain();
}

}  // namespace rb
