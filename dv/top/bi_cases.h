#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Back-invalidation and parking cases
bool partition_conflict(Testbench& bench, const Options& options);
bool evict_stream(Testbench& bench, const Options& options);
bool victim_request(Testbench& bench, const Options& options);
bool victim_writeback(Testbench& bench, const Options& options);
bool full_filter(Testbench& bench, const Options& options);

}  // namespace rb
