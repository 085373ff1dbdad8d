#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// I/O port cases
bool io_partial_owned(Testbench& bench, const Options& options);
bool io_full_held(Testbench& bench, const Options& options);
bool io_id_order(Testbench& bench, const Options& options);
bool io_id_overtake(Testbench& bench, const Options& options);
bool io_stream(Testbench& bench, const Options& options);
bool io_write_stream(Testbench& bench, const Options& options);
bool io_refusals(Testbench& bench, const Options& options);
bool io_credit_wait(Testbench& bench, const Options& options);
bool io_reset(Testbench& bench, const Options& options);

}  // namespace rb
