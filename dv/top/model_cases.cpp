#include "model_cases.h"

#include <algorithm>
#include <cstdio>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// HELPERS
// A line no test has used yet, in the given filter set
uint64_t fresh_line(Testbench& bench, unsigned set) {
  for (;;) {
    uint64_t tag = bench.random().next() & ((1ULL << (LINE_W - SET_W)) - 1);
    uint64_t line = (tag << SET_W) | (set % FILTER_SETS);
    if (!bench.reference().known(line)) return line;
  }
}

bool directed(Testbench& bench, Agent* agent, uint64_t line, ReqOp op, const char* what) {
  agent->enqueue(QueuedRequest{line, false, op});
  return settle(bench, what);
}

// Stores until the copy is M and returns the stored line
bool make_dirty(Testbench& bench, Agent* agent, uint64_t line, LineData& data) {
  agent->lines = {line};
  agent->config.store_rate = 1.0;
  bool done = bench.run_until([&] { return agent->state(line) == Moesi::M; }, 100, "a store");
  agent->config.store_rate = 0;
  agent->lines.clear();
  data = bench.reference().coherent(line);
  return done;
}

void fixed_memory(Testbench& bench) {
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 20;
}

}  // namespace

// PROTOCOL MODEL CASES
// Two sharers upgrade a few cycles apart. The later CleanUnique loses its copy to the earlier one's SnpUnique while
// it waits, so it must be served as a ReadUnique with CompData. The second read leaves O(first), so the earlier
// upgrade is granted M and the later one gets M by a forward from it.
bool upgrade_lost_copy(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  bench.reset();
  if (!open_ports(bench)) return false;

  int raced = 0;
  for (int gap = 0; gap <= 8; gap++) {
    Agent* first = bench.agents[gap % 2 ? 1 : 0];
    Agent* second = bench.agents[gap % 2 ? 0 : 1];
    uint64_t line = fresh_line(bench, unsigned(gap));
    if (!directed(bench, first, line, ReqOp::READ_SHARED, "first read") ||
        !directed(bench, second, line, ReqOp::READ_SHARED, "forwarded read"))
      return false;
    if (!expect_state(first, line, Moesi::S, "before the upgrades") ||
        !expect_state(second, line, Moesi::S, "before the upgrades"))
      return false;

    long mark = next_request(bench);
    first->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
    if (!bench.run(uint64_t(gap))) return false;
    second->enqueue(QueuedRequest{line, false, ReqOp::CLEAN_UNIQUE});
    if (!settle(bench, "both upgrades")) return false;

    // Arrival order picks the winner. The loser's CompData came from the winner by a forward, so the winner ends
    // with nothing
    const RefRequest* one = find_request(bench, mark, first->id(), line);
    const RefRequest* other = find_request(bench, mark, second->id(), line);
    if (!one || !other || !one->completed || !other->completed) {
      checker().error("gap %d: an upgrade never completed", gap);
      return false;
    }
    bool first_wins = one->arrival < other->arrival;
    Agent* winner = first_wins ? first : second;
    Agent* loser = first_wins ? second : first;
    raced += (first_wins ? other : one)->flit.opcode == ReqOp::CLEAN_UNIQUE;
    if (!expect_state(winner, line, Moesi::I, "after both upgrades") ||
        !expect_state(loser, line, Moesi::M, "after both upgrades"))
      return false;
  }
  printf("upgrades that lost their copy in flight: %d of 9\n", raced);
  if (raced == 0) checker().error("no CleanUnique was sent while its copy was still valid, so the case was not hit");
  return !checker().failed() && bench.drain();
}

// An Atomic from a holder of the line, clean or dirty, alone or beside a sharer. The home must snoop the requester
// itself and execute on its dirty data.
bool atomic_self_snoop(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  for (int round = 0; round < 8; round++) {
    Agent* requester = bench.agents[2 + round % 3];
    Agent* sharer = bench.agents[6];
    bool dirty = round & 1, shared = round & 2;
    uint64_t line = fresh_line(bench, unsigned(round));
    if (!directed(bench, requester, line, ReqOp::READ_UNIQUE, "ReadUnique")) return false;
    LineData data;
    if (dirty && !make_dirty(bench, requester, line, data)) return false;
    if (shared && !directed(bench, sharer, line, ReqOp::READ_SHARED, "a second sharer")) return false;

    long mark = next_request(bench);
    if (!directed(bench, requester, line, ReqOp::ATOMIC, "Atomic from a holder")) return false;
    const RefRequest* atomic = find_request(bench, mark, requester->id(), line);
    if (!atomic || !atomic->completed || !atomic->pulled)
      checker().error("round %d: the Atomic did not complete with its operand pulled", round);
    if (!expect_state(requester, line, Moesi::I, "after its own Atomic") ||
        !expect_state(sharer, line, Moesi::I, "after the Atomic"))
      return false;
    if (!memory_holds(bench, line, bench.reference().golden(line), "after the Atomic")) return false;
  }
  return bench.drain();
}

// An I/O ReadOnce of a line that an agent keeps storing to. The read returns the line as the holder answered its
// SnpOnce, and the holder keeps its copy.
bool read_once_store(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  IoMaster* port = bench.io[0];
  auto reference_beat = port->on_read_beat;
  LineData seen{};
  port->on_read_beat = [&](int number, uint64_t pa, int bytes, const LineData& data, bool first) {
    seen = data;
    reference_beat(number, pa, bytes, data, first);
  };

  int later = 0;
  for (int round = 0; round < 4; round++) {
    Agent* holder = bench.agents[3];
    uint64_t line = fresh_line(bench, unsigned(round));
    if (!directed(bench, holder, line, ReqOp::READ_UNIQUE, "ReadUnique")) return false;

    // The holder stores in every cycle it has no request on the line
    holder->lines = {line};
    holder->config.store_rate = 1.0;
    IoBurst burst;
    burst.id = unsigned(round);
    burst.addr = pa_of(line, bench.slice());
    port->submit(burst);
    bool done = bench.run_until([&] { return port->busy() == 0; }, 3000, "ReadOnce of a line in use");
    holder->config.store_rate = 0;
    holder->lines.clear();
    if (!done) return false;
    if (!expect_state(holder, line, Moesi::M, "after the ReadOnce")) return false;
    later += seen != bench.reference().coherent(line);
  }
  if (later == 0) checker().error("the holder made no store after answering SnpOnce, so the case was not hit");
  return !checker().failed() && bench.drain();
}

// PIPELINE MODEL CASES
// Misses to new lines of one set, a few cycles apart, so a decision meets the commits of the misses ahead of it.
// Each line must keep its own way, which the WriteBacks show: every one must be pulled.
bool same_set_commit(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  const int count = std::min(4, FILTER_WAYS);

  for (int gap = 0; gap <= 5; gap++) {
    unsigned set = unsigned(17 * gap + 3);
    std::vector<uint64_t> lines;
    for (int i = 0; i < count; i++) lines.push_back(fresh_line(bench, set));

    // The same staggering for the misses and for the WriteBacks
    auto staggered = [&](ReqOp op, const char* what) {
      for (int step = 0; step <= gap * (count - 1); step++) {
        for (int i = 0; i < count; i++)
          if (step == gap * i) bench.agents[i]->enqueue(QueuedRequest{lines[i], false, op});
        if (!bench.run(1)) return false;
      }
      return settle(bench, what);
    };

    if (!staggered(ReqOp::READ_SHARED, "misses to one set")) return false;
    std::vector<LineData> data(count);
    for (int i = 0; i < count; i++) {
      if (!expect_state(bench.agents[i], lines[i], Moesi::E, "after the misses")) return false;
      if (!make_dirty(bench, bench.agents[i], lines[i], data[i])) return false;
    }
    if (!staggered(ReqOp::WRITE_BACK, "WriteBacks to one set")) return false;
    for (int i = 0; i < count; i++) {
      if (!expect_state(bench.agents[i], lines[i], Moesi::I, "after the WriteBacks")) return false;
      if (!memory_holds(bench, lines[i], data[i], "after the WriteBacks")) return false;
    }
  }
  return bench.drain();
}

// A read arrives from a few cycles before to a few cycles after the CompAck that ends an Evict of the same line.
// Depending on the cycle it links behind the live owner, links to the draining owner, or starts a new tracker on
// the way the draining owner still pins. Each outcome must serve it from memory and leave it the only holder.
bool drain_link(Testbench& bench, const Options& options) {
  (void)options;
  MeshConfig mesh = MeshConfig::plain(4);
  mesh.rsp_in.latency = 10;
  bench.configure(mesh);
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  for (int delay = 0; delay < 20; delay++) {
    Agent* owner = bench.agents[4 + delay % 2];
    Agent* reader = bench.agents[8 + delay % 3];
    uint64_t line = fresh_line(bench, unsigned(100 + delay));
    if (!directed(bench, owner, line, ReqOp::READ_SHARED, "first read")) return false;
    if (!expect_state(owner, line, Moesi::E, "after the first read")) return false;

    owner->enqueue(QueuedRequest{line, false, ReqOp::EVICT});
    if (!bench.run_until([&] { return owner->queued() == 0 && owner->outstanding() == 0; }, 1000, "Evict"))
      return false;
    if (!bench.run(uint64_t(delay))) return false;
    long mark = next_request(bench);
    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "read racing the drain")) return false;
    const RefRequest* read = find_request(bench, mark, reader->id(), line);
    if (!read || !read->completed) {
      checker().error("delay %d: the read did not complete", delay);
      return false;
    }
    if (!expect_state(reader, line, Moesi::E, "after the read") ||
        !expect_state(owner, line, Moesi::I, "after the read"))
      return false;

    // The new entry must be U(reader), so its WriteBack is pulled
    if (!directed(bench, reader, line, ReqOp::WRITE_BACK, "WriteBack of the read line")) return false;
    if (!expect_state(reader, line, Moesi::I, "after the WriteBack")) return false;
  }
  return bench.drain();
}

// As drain_link, but the ending transaction is a dirty WriteBack whose memory write is still outstanding. A read
// that starts on the draining owner's way must wait for the write and return the written data.
bool drain_writeback(Testbench& bench, const Options& options) {
  (void)options;
  MeshConfig mesh = MeshConfig::plain(4);
  mesh.dat_in.latency = 10;
  bench.configure(mesh);
  fixed_memory(bench);
  bench.memory.config.write_latency_min = 40;
  bench.memory.config.write_latency_max = 60;
  bench.reset();
  if (!open_ports(bench)) return false;

  for (int delay = 0; delay < 20; delay++) {
    Agent* writer = bench.agents[12 + delay % 2];
    Agent* reader = bench.agents[16 + delay % 3];
    uint64_t line = fresh_line(bench, unsigned(200 + delay));
    if (!directed(bench, writer, line, ReqOp::READ_UNIQUE, "ReadUnique")) return false;
    LineData data;
    if (!make_dirty(bench, writer, line, data)) return false;

    long writes = bench.memory.writes;
    writer->enqueue(QueuedRequest{line, false, ReqOp::WRITE_BACK});
    if (!bench.run_until([&] { return writer->queued() == 0 && writer->outstanding() == 0; }, 1000, "WriteBack"))
      return false;
    if (!bench.run(uint64_t(delay))) return false;
    if (!directed(bench, reader, line, ReqOp::READ_SHARED, "read racing the drain")) return false;
    if (!expect_state(reader, line, Moesi::E, "after the read")) return false;
    if (!memory_holds(bench, line, data, "after the WriteBack")) return false;
    if (bench.memory.writes != writes + 1)
      checker().error("delay %d: %ld memory writes for one dirty WriteBack", delay, bench.memory.writes - writes);

    if (!directed(bench, reader, line, ReqOp::WRITE_BACK, "WriteBack of the read line")) return false;
    if (!expect_state(reader, line, Moesi::I, "after the second WriteBack")) return false;
  }
  return bench.drain();
}

// Every way of a set is pinned by an Evict whose Comp is held back, and a miss to a new line of the set arrives
// before, during or after those trackers finish and drain. It parks way-wait or not, and must be served once the
// Evicts have emptied their ways, whether a finishing tracker hands it a way or a freed tracker wakes it.
bool way_wait_wake(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 1) {
    checker().error("way_wait_wake needs %d agents, the build has %d", FILTER_WAYS + 1, AGENTS);
    return false;
  }
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  // Offsets in cycles of the late miss from the release of the Comps
  const int offsets[] = {-40, -6, 0, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12};
  int round = 0;
  for (int offset : offsets) {
    unsigned set = unsigned(300 + 5 * round++);
    std::vector<uint64_t> lines;
    for (int way = 0; way < FILTER_WAYS; way++) {
      lines.push_back(fresh_line(bench, set));
      bench.agents[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::READ_SHARED});
    }
    if (!settle(bench, "filling the set")) return false;

    bench.hold_rsp_out(true);
    for (int way = 0; way < FILTER_WAYS; way++)
      bench.agents[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::EVICT});
    if (!bench.run(uint64_t(FILTER_WAYS + 40))) return false;

    Agent* late = bench.agents[FILTER_WAYS];
    uint64_t line = fresh_line(bench, set);
    uint64_t start = 0;
    auto send_late = [&] {
      late->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
      start = bench.now();
    };
    if (offset < 0) {
      send_late();
      if (!bench.run(uint64_t(-offset))) return false;
      bench.hold_rsp_out(false);
    } else {
      bench.hold_rsp_out(false);
      if (!bench.run(uint64_t(offset))) return false;
      send_late();
    }
    if (!bench.run_until([&] { return late->queued() == 0 && late->outstanding() == 0; }, 600,
                         "the late miss to the full set"))
      return false;
    printf("offset %d: late miss served %llu cycles after it was queued\n", offset,
           (unsigned long long)(bench.now() - start));
    if (!settle(bench, "the Evicts")) return false;
    if (!expect_state(late, line, Moesi::E, "after the late miss")) return false;
    for (int way = 0; way < FILTER_WAYS; way++)
      if (!expect_state(bench.agents[way], lines[way], Moesi::I, "after the Evicts")) return false;
  }
  return bench.drain();
}

// A full set in which one holder evicts its line, and a miss to a new line of the set that arrives after the Evict's
// CompAck. The Evict's transaction has finished and its way holds no entry, so the miss takes that way and no line
// of the set is back-invalidated. Every other line then stays in the filter and its Evict completes.
bool drain_free_way(Testbench& bench, const Options& options) {
  (void)options;
  if (AGENTS < FILTER_WAYS + 1) {
    checker().error("drain_free_way needs %d agents, the build has %d", FILTER_WAYS + 1, AGENTS);
    return false;
  }
  bench.configure(MeshConfig::plain(4));
  fixed_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  for (int delay = 1; delay <= 12; delay++) {
    unsigned set = unsigned(500 + 7 * delay);
    std::vector<uint64_t> lines;
    for (int way = 0; way < FILTER_WAYS; way++) {
      lines.push_back(fresh_line(bench, set));
      bench.agents[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::READ_SHARED});
    }
    if (!settle(bench, "filling the set")) return false;

    // The CompAck reaches the home 1 + 4 cycles after the Comp reaches the agent, and the miss 1 + 4 after it is
    // queued, so the miss arrives delay cycles after the CompAck
    Agent* evicting = bench.agents[0];
    evicting->enqueue(QueuedRequest{lines[0], false, ReqOp::EVICT});
    if (!bench.run_until([&] { return evicting->queued() == 0 && evicting->outstanding() == 0; }, 1000, "Evict"))
      return false;
    if (!bench.run(uint64_t(delay))) return false;
    Agent* late = bench.agents[FILTER_WAYS];
    uint64_t line = fresh_line(bench, set);
    if (!directed(bench, late, line, ReqOp::READ_SHARED, "miss after the Evict")) return false;
    if (!expect_state(late, line, Moesi::E, "after the miss")) return false;

    // A line taken as victim would wait behind its back-invalidation instead
    for (int way = 1; way < FILTER_WAYS; way++) {
      if (!expect_state(bench.agents[way], lines[way], Moesi::E, "after the miss")) return false;
      bench.agents[way]->enqueue(QueuedRequest{lines[way], false, ReqOp::EVICT});
    }
    late->enqueue(QueuedRequest{line, false, ReqOp::EVICT});
    if (!settle(bench, "Evicts of the other lines of the set", 1000)) {
      printf("delay %d: a line of the set did not complete its Evict\n", delay);
      return false;
    }
  }
  return bench.drain();
}

}  // namespace rb
