#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

bool req_link_no_credit(Testbench& bench, const Options& options);
bool mem_error_same_cycle(Testbench& bench, const Options& options);
bool completions_partition(Testbench& bench, const Options& options);

}  // namespace rb
