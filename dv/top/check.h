#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace rb {

// Collects failures. A test fails on the first one and stops at the end of that cycle
class Checker {
 public:
  uint64_t now = 0;
  bool verbose = false;

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    char text[1024];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    if (messages_.size() < 20) {
      messages_.push_back(text);
      printf("ERROR cycle %llu: %s\n", (unsigned long long)now, text);
    }
    count_++;
  }

  void note(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (!verbose) return;
    va_list args;
    va_start(args, format);
    printf("[%llu] ", (unsigned long long)now);
    vprintf(format, args);
    printf("\n");
    va_end(args);
  }

  bool failed() const { return count_ > 0; }
  long count() const { return count_; }
  const std::string& first() const { return messages_.front(); }

 private:
  std::vector<std::string> messages_;
  long count_ = 0;
};

Checker& checker();

class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint64_t next() { return engine_(); }
  bool chance(double probability) {
    if (probability <= 0) return false;
    if (probability >= 1) return true;
    return std::uniform_real_distribution<double>(0, 1)(engine_) < probability;
  }
  // Uniform in [low, high]
  long range(long low, long high) {
    if (high <= low) return low;
    return std::uniform_int_distribution<long>(low, high)(engine_);
  }

 private:
  std::mt19937_64 engine_;
};

}  // namespace rb
