#pragma once

#include <cstdint>

#include "agent.h"
#include "flits.h"
#include "reference.h"
#include "testbench.h"

namespace rb {

// Helpers shared by the directed top-level tests
bool agents_idle(Testbench& bench);
bool settle(Testbench& bench, const char* what, uint64_t limit = 3000);  // until every agent is idle
bool open_ports(Testbench& bench);  // quiet agents, then past the reset sweep
void random_memory(Testbench& bench);

// Requests get ids in the order agents send them
long next_request(Testbench& bench);
const RefRequest* find_request(Testbench& bench, long from, int agent, uint64_t line);

bool expect_state(Agent* agent, uint64_t line, Moesi expected, const char* when);

// The error log as read at one moment
struct ErrorLog {
  uint32_t status = 0, first = 0, latest = 0;  // ERR_COUNT, ERR_FIRST, ERR_INFO

  uint32_t pending() const { return status & 0xffe; }
  unsigned count() const { return (status >> 16) & 0xfff; }
};

ErrorLog read_error_log(Testbench& bench);
// A write may still be on its way from the home when its requester is done
bool memory_holds(Testbench& bench, uint64_t line, const LineData& data, const char* when);

}  // namespace rb
