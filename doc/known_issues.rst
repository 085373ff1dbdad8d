Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Back-invalidation engine: a valid victim moves into a BI entry that never
  frees, and its reserved handover tracker stays reserved. So does the line
  of a tracker that hands its way to a parked tracker, even when its entry
  is invalid, so ``way_wait_wake`` keeps its rounds below ``BI_ENTRIES``.
* Atomics and their ALU: an Atomic with a good size and alignment has no state
  machine; a bad one gets its error Comp.
* I/O ports: the four AXI slaves hold every READY low and answer nothing.
* Coverage, formal proofs and ``make pnr`` are not set up.

Failing tests
-------------

* ``full_sets``, ``hot_set``: need back-invalidation, because a valid
  victim never leaves its BI entry.
* ``atomics``, ``atomic_hot``: need atomics.
* ``io_coherent``: needs the I/O ports.
* ``atomic_self_snoop``: needs atomics.
* ``read_once_store``: needs the I/O ports.

Targets with little margin
--------------------------

* The miss stream meets its target with little margin: 0.818 lines per cycle
  against 0.80 (``miss_stream``).

Timing
------

Two passes of RTL fixes were made after the first synthesis. The synthesis
estimate, which counts the buffering that layout adds, meets the 1.876 ns
clock on every unit and on the slice (+4 ps with the snoop engine in,
``make synth``). Timed as a bare netlist before buffering, the clock is
still missed:

* the slice by 244 ps, on a tracker's life state into the way hand-over
  pick (depth 28);
* ``rb_req_buffer`` by 108 ps, commit into the pending-list next pointers;
* ``rb_tracker`` by 112 ps, a tracker's copy-back state into the
  memory-write scheduler's round-robin pick (depth 36), with the snoop
  ports in;
* ``rb_filter`` by 35 ps, the F5 snoop-data agent into the commit register;
* ``rb_trk_park`` by 26 ps, the gift query into the oldest-slot pick.

Layout has not been run, so neither figure is a sign-off. Synthesis also
warns of reads past the end of arrays of 144 entries in the request buffer,
the filter and the schedulers; simulation asserts that no such index is used.

Test gaps
---------

* The request-side test does not check that a shared credit is granted only
  to a requester with demand.
* The two-partition case on conflicting sets (parked-tracker limit) needs
  back-invalidation and is not written.
* Bad CreditReturn counts are not exercised at the top level, and the
  end-of-test check that the shared pool is whole is skipped on the 8-agent
  build, whose agents cannot hold the whole pool.

Limits
------

* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
