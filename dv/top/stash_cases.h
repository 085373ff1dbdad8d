#pragma once

#include "options.h"
#include "testbench.h"

namespace rb {

// Stash cases from the design review
bool stash_decline_upgrade(Testbench& bench, const Options& options);
bool stash_decline_dirty_owner(Testbench& bench, const Options& options);
bool stash_open_offers(Testbench& bench, const Options& options);
bool stash_two_slices(Testbench& bench, const Options& options);
bool stash_forward_txn(Testbench& bench, const Options& options);
bool stash_write_stale_target(Testbench& bench, const Options& options);
bool stash_from_owner(Testbench& bench, const Options& options);
bool stash_cross_partition(Testbench& bench, const Options& options);
bool stash_self_target(Testbench& bench, const Options& options);
bool stash_read_error(Testbench& bench, const Options& options);

// Stash cases from the protocol model
bool stash_write_slow_holder(Testbench& bench, const Options& options);
bool stash_unique_held_owner(Testbench& bench, const Options& options);
bool stash_write_held_owner(Testbench& bench, const Options& options);
bool stash_dropped_owner(Testbench& bench, const Options& options);
bool stash_shared_owner_slow(Testbench& bench, const Options& options);

// Other stash cases
bool stash_full_set(Testbench& bench, const Options& options);
bool stash_handoff_free_way(Testbench& bench, const Options& options);
bool stash_double_compack(Testbench& bench, const Options& options);
bool stash_bad_target(Testbench& bench, const Options& options);
bool stash_io_partial_dirty(Testbench& bench, const Options& options);
bool stash_reset(Testbench& bench, const Options& options);
bool stash_counters(Testbench& bench, const Options& options);
bool io_stash_stream(Testbench& bench, const Options& options);

}  // namespace rb
