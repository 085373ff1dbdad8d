#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

bool partition_caps(Testbench& bench, const Options& options);

}  // namespace rb
