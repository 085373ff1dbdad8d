#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Protocol model cases
bool upgrade_lost_copy(Testbench& bench, const Options& options);
bool atomic_self_snoop(Testbench& bench, const Options& options);
bool read_once_store(Testbench& bench, const Options& options);

// Pipeline model cases
bool same_set_commit(Testbench& bench, const Options& options);
bool drain_link(Testbench& bench, const Options& options);
bool drain_writeback(Testbench& bench, const Options& options);
bool way_wait_wake(Testbench& bench, const Options& options);
bool drain_free_way(Testbench& bench, const Options& options);

}  // namespace rb
