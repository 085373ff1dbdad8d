Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Snoop engine and direct transfer: a plan that needs snoops stops at the
  trackers' assertion ``a_no_snoop_plan``, so only traffic on lines that no
  other agent holds is served.
* Back-invalidation engine: a valid victim moves into a BI entry that never
  frees, and its reserved handover tracker stays reserved.
* Atomics and their ALU: an Atomic with a good size and alignment has no state
  machine; a bad one gets its error Comp.
* I/O ports: the four AXI slaves hold every READY low and answer nothing.
* The wait-cycle counters of the register block read zero, because the
  request buffer does not yet report occupancy per partition.
* Coverage, formal proofs and ``make pnr`` are not set up.

Failing tests
-------------

* ``miss_stream``: 0.771 lines per cycle against the target of 0.80. A tracker
  lives about 166 cycles on a miss and the target needs 160 or less.
* ``bad_atomic``: the error Comp is sent, but ``ERR_BAD_ATOMIC`` is never
  written to the error log.
* ``random_shared``, ``hot_line``, ``upgrade_race``, ``writeback_snoop``,
  ``filter_hit``, ``partition_order``: need the snoop engine.
* ``full_sets``, ``hot_set``: need back-invalidation and snoops.
* ``atomics``, ``atomic_hot``: need atomics.
* ``io_coherent``: needs the I/O ports.

Targets not yet measured
------------------------

* Filter-hit reads (0.9 accepted per cycle) and the hot line (spread within
  5 % of the mean) need the snoop engine. ``stale_hit``, which re-reads the
  requester's own stale entries without snoops, holds the 0.9 bar as a check
  of the pipeline only.

Timing
------

* The first synthesis (``make synth-units``) meets the clock on every unit by
  the synthesis estimate, but the netlist timed before buffering misses it in
  ``rb_req_buffer`` (-434 ps), ``rb_ingress`` (-124 ps), ``rb_filter_wq``
  (-108 ps), ``rb_trk_park`` (-54 ps), ``rb_filter`` (-35 ps) and into A1
  (-25 ps). Layout has not been run, so neither figure is a sign-off.
* Synthesis warns of reads past the end of arrays of 144 entries in the
  request buffer, the filter and the schedulers; simulation asserts that no
  such index is used.

Limits
------

* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
