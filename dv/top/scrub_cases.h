#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Filter scrubber
bool scrub_single_bit(Testbench& bench, const Options& options);
bool scrub_double_bit(Testbench& bench, const Options& options);
bool scrub_adjacent_read(Testbench& bench, const Options& options);
bool scrub_way_wait(Testbench& bench, const Options& options);
bool filter_hit_scrub(Testbench& bench, const Options& options);
bool scrub_pass_time(Testbench& bench, const Options& options);
bool scrub_interval_change(Testbench& bench, const Options& options);
bool scrub_disable(Testbench& bench, const Options& options);
bool scrub_reset(Testbench& bench, const Options& options);

}  // namespace rb
