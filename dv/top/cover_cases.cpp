#include "cover_cases.h"

#include <cstdio>
#include <set>
#include <vector>

#include "check.h"
#include "directed.h"

namespace rb {

namespace {

constexpr uint32_t REG_PART_CAP = 0x060, REG_AGENT_MAP = 0x080;

// New lines going round the filter sets
class Lines {
 public:
  explicit Lines(Random& random) : random_(random) {}
  uint64_t next() {
    for (;;) {
      uint64_t tag = random_.next() & ((1ULL << (LINE_W - SET_W)) - 1);
      uint64_t line = (tag << SET_W) | (set_++ % FILTER_SETS);
      if (used_.insert(line).second) return line;
    }
  }

 private:
  Random& random_;
  uint64_t set_ = 0;
  std::set<uint64_t> used_;
};

}  // namespace

// PARTITION CAPS
// Agents go round the eight partitions, and partition p is capped at p + 2 shared credits, far below the pool.
// Agents that keep their shared credits and signal demand must fill each partition to its cap and no further.
// Traffic then runs under the caps, where every agent must still complete requests on its reserved credits.
bool partition_caps(Testbench& bench, const Options& options) {
  Lines lines(bench.random());
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;

  auto partition = [](int agent) { return agent % PARTITIONS; };
  auto cap = [](int part) { return part + 2; };
  for (int word = 0; word < (AGENTS + 7) / 8; word++) {
    uint32_t map = 0;
    for (int k = 0; k < 8 && 8 * word + k < AGENTS; k++) map |= uint32_t(partition(8 * word + k)) << (4 * k);
    bench.apb_write(REG_AGENT_MAP + 4 * word, map);
  }
  for (int part = 0; part < PARTITIONS; part++) bench.apb_write(REG_PART_CAP + 4 * part, uint32_t(cap(part)));

  std::vector<int> members(PARTITIONS, 0);
  for (int a = 0; a < AGENTS; a++) members[partition(a)]++;
  auto held = [&](int part) {
    int total = 0;
    for (Agent* agent : bench.agents)
      if (partition(agent->id()) == part) total += agent->shared_credits();
    return total;
  };
  auto within_caps = [&](const char* when) {
    for (int part = 0; part < PARTITIONS; part++)
      if (held(part) > cap(part))
        checker().error("%s: partition %d holds %d shared credits above its cap of %d", when, part, held(part),
                        cap(part));
    return !checker().failed();
  };

  // Credits collected up to each cap
  for (Agent* agent : bench.agents) {
    agent->hold_shared = true;
    agent->enqueue(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});
  }
  auto full = [&] {
    for (int part = 0; part < PARTITIONS; part++)
      if (members[part] && held(part) != cap(part)) return false;
    return true;
  };
  bool reached = false;
  for (uint64_t i = 0; i < 2000 && !reached; i++) {
    if (!bench.run(1) || !within_caps("collecting credits")) return false;
    reached = full();
  }
  if (!reached) {
    for (int part = 0; part < PARTITIONS; part++)
      if (members[part] && held(part) != cap(part))
        checker().error("partition %d holds %d shared credits after 2000 cycles of demand, expected its cap of %d",
                        part, held(part), cap(part));
    return false;
  }
  for (uint64_t i = 0; i < 200; i++)
    if (!bench.run(1) || !within_caps("holding the caps")) return false;

  // Traffic under the caps
  std::vector<long> before;
  for (Agent* agent : bench.agents) {
    before.push_back(agent->completed);
    for (int k = 0; k < 16; k++) agent->lines.push_back(lines.next());
    agent->config.request_rate = 0.2;
    agent->config.store_rate = 0.05;
    agent->config.queue_limit = 8;
  }
  uint64_t window = options.cycles ? options.cycles : 6000;
  for (uint64_t i = 0; i < window; i++)
    if (!bench.run(1) || !within_caps("traffic under the caps")) return false;
  for (Agent* agent : bench.agents)
    if (agent->completed == before[agent->id()])
      checker().error("agent %d in partition %d completed nothing in %llu cycles under its partition's cap",
                      agent->id(), partition(agent->id()), (unsigned long long)window);
  if (checker().failed()) return false;

  // Caps lifted before the drain, which collects the whole pool
  for (Agent* agent : bench.agents) {
    agent->config.request_rate = 0;
    agent->hold_shared = false;
  }
  for (int part = 0; part < PARTITIONS; part++) bench.apb_write(REG_PART_CAP + 4 * part, uint32_t(SHARED_POOL));
  long done = bench.reference().completions();
  printf("partition caps: every partition filled to its cap, %ld requests completed\n", done);
  return bench.drain();
}

}  // namespace rb
