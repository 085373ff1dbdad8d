#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Memory bandwidth regulators
bool regulate(Testbench& bench, const Options& options);
bool regulate_change(Testbench& bench, const Options& options);
bool regulate_writeback(Testbench& bench, const Options& options);
bool regulate_zero(Testbench& bench, const Options& options);
bool regulate_same_line(Testbench& bench, const Options& options);
bool regulate_io_credit(Testbench& bench, const Options& options);
bool regulate_atomic(Testbench& bench, const Options& options);
bool regulate_reset(Testbench& bench, const Options& options);

}  // namespace rb
