Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Back-invalidation engine: a valid victim moves into a BI entry that never
  frees, and its reserved handover tracker stays reserved.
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
* ``bad_credit_return``: a CreditReturn of 0, or of more than the agent's
  unused shared credits, is logged and ignored but still clears the agent's
  demand flag. No shared credit follows when its partition's cap is raised,
  although the interface asks for the return to be ignored as a whole.

Targets with little margin
--------------------------

* The miss stream meets its target with little margin: 0.818 lines per cycle
  against 0.80 (``miss_stream``).

Timing
------

Two passes of RTL fixes were made after the first synthesis. The synthesis
estimate, which counts the buffering that layout adds, meets the 1.876 ns
clock on every unit and on the slice (+61 ps, ``make synth``). Timed as a
bare netlist before buffering, the clock is still missed:

* the slice by 236 ps, on a tracker's copy-back state into the memory-write
  scheduler's round-robin pick (depth 36);
* ``rb_req_buffer`` by 108 ps, commit into the pending-list next pointers;
* ``rb_tracker`` by 69 ps, an entry's state into the way hand-over pick;
* ``rb_filter`` by 35 ps, the F5 snoop-data agent into the commit register;
* ``rb_trk_park`` by 26 ps, the gift query into the oldest-slot pick.

Layout has not been run, so neither figure is a sign-off. Synthesis also
warns of reads past the end of arrays of 144 entries in the request buffer,
the filter and the schedulers; simulation asserts that no such index is used.

Test gaps
---------

* The request-side test does not check that a shared credit is granted only
  to a requester with demand.
* The cases found by the pipeline model have no directed tests of their own
  yet; the filter's same-set case and the tracker's drain race cover them in
  part. The pipeline model has not been rerun since the trackers replaced
  their linger by the drain.
* The two-partition case on conflicting sets (parked-tracker limit) needs
  back-invalidation and is not written.

Limits
------

* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
