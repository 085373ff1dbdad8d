#include "directed.h"

#include "check.h"

namespace rb {

bool agents_idle(Testbench& bench) {
  for (Agent* agent : bench.agents)
    if (agent->queued() || agent->outstanding()) return false;
  return true;
}

bool settle(Testbench& bench, const char* what, uint64_t limit) {
  return bench.run_until([&] { return agents_idle(bench); }, limit, what);
}

bool open_ports(Testbench& bench) {
  for (Agent* agent : bench.agents) {
    agent->config = AgentConfig();
    agent->lines.clear();
  }
  return bench.run(SWEEP_CYCLES + 40);
}

void random_memory(Testbench& bench) {
  MemoryConfig& memory = bench.memory.config;
  memory = MemoryConfig();
  memory.read_latency_min = 5;
  memory.read_latency_max = 200;
  memory.write_latency_min = 1;
  memory.write_latency_max = 60;
  memory.ar_ready = memory.aw_ready = memory.w_ready = 0.6;
  memory.r_valid = memory.b_valid = 0.7;
}

long next_request(Testbench& bench) {
  long id = 0;
  while (bench.reference().request(id)) id++;
  return id;
}

const RefRequest* find_request(Testbench& bench, long from, int agent, uint64_t line) {
  const RefRequest* found = nullptr;
  for (long id = from; const RefRequest* request = bench.reference().request(id); id++)
    if (request->agent == agent && request->line == line) found = request;
  return found;
}

bool expect_state(Agent* agent, uint64_t line, Moesi expected, const char* when) {
  Moesi state = agent->state(line);
  if (state != expected)
    checker().error("%s: agent %d holds line %010llx in %s, expected %s", when, agent->id(),
                    (unsigned long long)line, name(state), name(expected));
  return !checker().failed();
}

bool memory_holds(Testbench& bench, uint64_t line, const LineData& data, const char* when) {
  const uint64_t pa = pa_of(line, bench.slice());
  for (int cycle = 0; cycle < 500 && !checker().failed(); cycle++) {
    if (bench.memory.read_line(pa) == data) return true;
    bench.cycle();
  }
  checker().error("%s: memory holds %s for line %010llx, expected %s", when, hex(bench.memory.read_line(pa)).c_str(),
                  (unsigned long long)line, hex(data).c_str());
  return false;
}

ErrorLog read_error_log(Testbench& bench) {
  constexpr uint32_t REG_ERR_FIRST = 0x008, REG_ERR_INFO = 0x00C, REG_ERR_COUNT = 0x010;
  ErrorLog log;
  log.status = bench.apb_read(REG_ERR_COUNT);
  log.first = bench.apb_read(REG_ERR_FIRST);
  log.latest = bench.apb_read(REG_ERR_INFO);
  return log;
}

}  // namespace rb
