#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Sustained snooping with back-invalidations and stashes
bool snoop_storm(Testbench& bench, const Options& options);

}  // namespace rb
