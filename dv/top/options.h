#pragma once

#include <cstdint>

namespace rb {

struct Options {
  uint64_t seed = 1;
  uint64_t cycles = 0;  // 0: the test's own length
  unsigned slice = 5;
};

}  // namespace rb
