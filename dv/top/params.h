#pragma once

#include <cstdint>

// BUILD PARAMETERS
// The build passes the same RB_* defines to the C++ as to the RTL.
#ifndef RB_AGENTS
#define RB_AGENTS 32
#endif
#ifndef RB_TRACKERS
#define RB_TRACKERS 128
#endif
#ifndef RB_REQ_ENTRIES
#define RB_REQ_ENTRIES 256
#endif
#ifndef RB_FILTER_SETS
#define RB_FILTER_SETS 2048
#endif
#ifndef RB_FILTER_WAYS
#define RB_FILTER_WAYS 16
#endif
#ifndef RB_FILTER_BANKS
#define RB_FILTER_BANKS 8
#endif
#ifndef RB_BI_ENTRIES
#define RB_BI_ENTRIES 16
#endif

namespace rb {

constexpr int clog2(long value) {
  int bits = 0;
  while ((1L << bits) < value) bits++;
  return bits;
}

constexpr int AGENTS = RB_AGENTS;
constexpr int TRACKERS = RB_TRACKERS;
constexpr int REQ_ENTRIES = RB_REQ_ENTRIES;
constexpr int FILTER_SETS = RB_FILTER_SETS;
constexpr int FILTER_WAYS = RB_FILTER_WAYS;
constexpr int FILTER_BANKS = RB_FILTER_BANKS;
constexpr int BI_ENTRIES = RB_BI_ENTRIES;

constexpr int PARTITIONS = 8;
constexpr int IO_PORTS = 4;
constexpr int RESERVED_CREDITS = 4;
constexpr int SHARED_POOL = REQ_ENTRIES - RESERVED_CREDITS * AGENTS;
constexpr int LINK_CREDITS = 16;
constexpr int SWEEP_CYCLES = FILTER_SETS / FILTER_BANKS;

// ADDRESS MAP
constexpr int PA_W = 48;
constexpr int LINE_BYTES = 64;
constexpr int LINE_BITS = 8 * LINE_BYTES;
constexpr int LINE_WORDS = LINE_BITS / 64;
constexpr int OFFSET_W = 6;
constexpr int SLICE_W = 4;
constexpr int SLICE_LSB = 12;
constexpr int LINE_W = PA_W - OFFSET_W - SLICE_W;
constexpr int SET_W = clog2(FILTER_SETS);

// IDENTIFIERS
constexpr int AGENT_W = clog2(AGENTS);
constexpr int TXN_W = 8;
constexpr int HTID_W = clog2(TRACKERS + BI_ENTRIES);
constexpr int COUNT_W = 4;
constexpr int MEM_ID_W = HTID_W;
constexpr int MEM_READS = TRACKERS < 112 ? TRACKERS : 112;
constexpr int SHARED_HELD_MAX = 15;  // unused shared credits an agent can be granted
constexpr int IO_ID_W = 8;

static_assert(AGENTS <= 64, "agent sets are 64-bit masks");

inline uint64_t pa_of(uint64_t line, unsigned slice) {
  const int low_bits = SLICE_LSB - OFFSET_W;
  uint64_t low = line & ((1ULL << low_bits) - 1);
  uint64_t high = line >> low_bits;
  return (high << (SLICE_LSB + SLICE_W)) | (uint64_t(slice) << SLICE_LSB) | (low << OFFSET_W);
}

inline uint64_t line_of(uint64_t pa) {
  const int low_bits = SLICE_LSB - OFFSET_W;
  uint64_t low = (pa >> OFFSET_W) & ((1ULL << low_bits) - 1);
  uint64_t high = pa >> (SLICE_LSB + SLICE_W);
  return (high << low_bits) | low;
}

inline unsigned slice_of(uint64_t pa) { return (pa >> SLICE_LSB) & ((1u << SLICE_W) - 1); }

inline unsigned set_of(uint64_t line) { return line & ((1u << SET_W) - 1); }

// Agents key a line of another slice by its line number, its slice and a flag above both, so that it never meets
// a line of the slice under test
constexpr uint64_t FOREIGN_LINE = 1ULL << 63;

inline uint64_t foreign_line(uint64_t line, unsigned slice) {
  return FOREIGN_LINE | (uint64_t(slice) << LINE_W) | line;
}

inline bool is_foreign(uint64_t line) { return (line & FOREIGN_LINE) != 0; }

inline uint64_t line_key(uint64_t pa, unsigned home_slice) {
  return slice_of(pa) == home_slice ? line_of(pa) : foreign_line(line_of(pa), slice_of(pa));
}

}  // namespace rb
