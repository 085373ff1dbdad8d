Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Coverage, formal proofs and ``make pnr`` are not set up.

Failing tests
-------------

No test is expected to fail.

Targets with little margin
--------------------------

* The miss stream meets its target with little margin: 0.818 lines per cycle
  against 0.80 (``miss_stream``).

Timing
------

The synthesis estimate, which counts the buffering that layout adds, meets
the 1.876 ns clock on every unit and on the slice. Timed as a bare netlist
before buffering, the clock is still missed. Each figure below is the netlist
``wns`` of ``make synth UNIT=<unit>`` at the default build.

* The slice misses by 226 ps with the back-invalidation engine in, from the
  ingress's partition charges into the held partition of its grant (depth
  35). Its five worst paths are all in the ingress, and its estimate is
  +21.7 ps. It predates the atomic unit.
* ``rb_tracker`` misses by 113 ps with the engine and the atomic state
  machines in, from the commit into the parked-tracker slots of its park
  unit (depth 15). Its estimate meets the clock by 3.6 ps, on the
  AtomicData accept, which compares the sender with the requester. With the
  engine alone it missed by 50 ps, a parked slot into the BI-wait pick of
  its park unit (depth 32).
* ``rb_trk_park`` misses by 6 ps, the gift query set into the oldest-slot
  pick. The query set drives a compare in every slot.
* ``rb_ingress`` misses by 3 ps, the partition charges through the shared
  credit pick into the held partition.

``rb_req_buffer`` (+73.7 ps) and ``rb_atomic`` (+0.1 ps, on the low-half adder
of the ALU's stage 2) meet the clock on the netlist. ``rb_filter``
measured +92.5 ps before the engine was wired in, but -67.2 ps (from its F4
same-line flag into the F5 row) with the engine's owner output added, and
-59.4 ps without it in a rerun of the earlier version. Note that the netlist figures move by tens of picoseconds with
changes elsewhere in a unit, because synthesis trades any estimated slack for
area. Across versions of the round-robin arbiter, for example,
``rb_tracker`` measured between -118 ps and -28 ps.

The figures for the slice and ``rb_tracker`` were taken before the I/O
wiring went in. ``rb_tracker`` with its I/O command scheduler and mask stage,
``rb_io_ports`` and the slice have not been synthesized since.

Layout has not been run, so neither figure is a sign-off. Synthesis still
warns of two reads past the end of the ingress's 36-entry partition map.

Test gaps
---------

* The trackers' I/O transactions and the four-port wiring are tested only at
  the top level (``io_coherent``, ``read_once_store``). The tracker unit test
  sends no I/O request, so no mutant row covers them yet.
* The atomic unit has no testbench of its own, so it has no mutant rows. The
  top-level tests ``atomics``, ``atomic_hot``, ``atomic_self_snoop``,
  ``atomic_owner``, ``atomic_writeback`` and ``atomic_read_error`` cover it.
* The two-partition case on conflicting sets (parked-tracker limit) is not
  written.
* A sustained miss stream into a full filter, in which every miss evicts,
  is not measured against the 0.5 lines per cycle limit.
* A request for a victim line while its back-invalidation runs, and a
  victim whose holder's WriteBack crosses the BI snoop, have no directed
  top-level tests. ``full_sets`` reaches both at random.
* The I/O ports have no directed top-level tests for a partial write to a
  line held in M, per-ID order with several IDs outstanding, a burst that
  waits for credits, and a reset in mid-burst. The port's unit test covers
  the refusals, the order and the reset at the port.

Limits
------

* Each I/O port returns R and B in the order it accepted the bursts, across
  all IDs. This keeps AXI order per ID, but one slow line holds up later
  bursts of other IDs.
* ``rb_tracker.sv`` and ``rb_io_port.sv`` have grown past the size at which
  a module is split, and are to be split.

* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
