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

Every unit and the slice were synthesized with all features in
(``make synth-units``, default build, slow corner, 1.876 ns). The estimate,
which counts the buffering that layout adds, meets the clock on every unit
and on the slice except one port-to-port path of the snoop engine. Timed as
a bare netlist before buffering, the clock is missed:

* The slice by 157 ps, from an I/O port's AW size input into its address
  queue (depth 31), which is the ``rb_io_ports`` path below
  (``make synth UNIT=rb_home_slice``, 738,794 cells, estimate +82.6 ps).
  The paths fixed in the second pass on the filter, the tracker pool and the
  arbiter now meet the clock in that run: into F5 by 242 ps (was -206 ps)
  and into A1 by 63 ps (was -37 ps), by ``stages.rpt``. The path into the
  pool's id registers (was -402 ps) is no longer among the five worst, and
  timed on the written netlist with the same libraries and constraints it
  meets by 156 ps, from the free scheduler rather than from F4. Timed the
  same way, the A1 path misses by 84 ps, because a buffer on the fan-out of
  the queue head select is slower there, so A1 has no real margin yet.
* ``rb_tracker`` by 106 ps, the commit into the parked-tracker slots of its
  park unit (depth 12).
* ``rb_io_ports`` by 75 ps, an I/O port's AW size into its address queue
  (depth 32).
* ``rb_ingress`` by 26 ps, the partition charges into the pool count.
* ``rb_trk_park`` by 6 ps, the gift query set into the oldest-slot pick.
* ``rb_snoop_engine`` meets the clock on the netlist (+41.6 ps), but its
  estimate misses by 0.7 ps on the path from the RSP event input to
  ``rsp_take_o``, which sees only the port budgets on both sides.

``rb_filter`` now meets the clock on the netlist (+62.9 ps, 165,727 cells,
``make synth UNIT=rb_filter``). Other slice runs during the same pass put
the slice's worst path in the ingress (-172 ps) or on an I/O port's write
into the data buffer's read address (-257 ps).

Note that the netlist figures move by tens of picoseconds with changes
elsewhere in a unit, because synthesis trades any estimated slack for area.
The path that ``stages.rpt`` gives for a stage is not always the worst one
into it. Layout has not been run, so neither figure is a sign-off.
Synthesis still warns of two reads past the end of the ingress's 36-entry
partition map.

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
