#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

bool req_link_overrun(Testbench& bench, const Options& options);
bool done_burst(Testbench& bench, const Options& options);
bool done_wait(Testbench& bench, const Options& options);
bool done_wait_atomic(Testbench& bench, const Options& options);
bool done_wait_io(Testbench& bench, const Options& options);
bool done_wait_writeback(Testbench& bench, const Options& options);
bool io_read_dropped_owner(Testbench& bench, const Options& options);
bool upgrade_sole_sharer(Testbench& bench, const Options& options);

}  // namespace rb
