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

* ``evict_stream@ways8``: a sustained miss stream into a full filter, in
  which every miss back-invalidates a line, completes 0.494 lines per cycle
  (seed 1) against the 0.5 lines per cycle that the interface gives for such
  a stream. Each line costs two inbound RSP flits (the victim's SnpResp and
  the new line's CompAck), and that channel is busy in 98.8% of the cycles,
  so the test can pass only if no RSP cycle in its window goes idle. With 24
  BI entries instead of 16 the stream completed 4,999 lines in the 10,000
  cycles, one short of the threshold.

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

* The slice by 402 ps, from the filter's F4 same-line flag into the tracker
  pool's allocation register (depth 36). Into F5 it misses by 206 ps and
  into A1 by 37 ps. The misses grew as back-invalidation, atomics and the
  I/O ports added requesters; one pass of RTL fixes was made on the five
  paths listed before, and the slice's worst paths have moved since.
* ``rb_filter`` by 67 ps, its F4 same-line flag into the F5 row (depth 20).
  It met the clock (+92.5 ps) before the commit carried the new line owner.
* ``rb_snoop_engine`` meets the clock on the netlist (+41.6 ps), but its
  estimate misses by 0.7 ps on the path from the RSP event input to
  ``rsp_take_o``, which sees only the port budgets on both sides.

The I/O units were synthesized again one at a time after the address intake
was registered (``make synth UNIT=rb_io_ports``, and the same for each
``rb_io_`` module). Each meets the clock on the netlist and by the estimate.
``rb_io_ports`` has +29.1 ps on the netlist and +85.6 ps by the estimate,
where it had missed by 75 ps from an I/O port's AW size into its address
queue. The slice was not synthesized again.

The park unit, the tracker and the ingress were fixed in the RTL since and
now meet the clock on the netlist as well. Each was synthesized alone with
``make synth UNIT=<unit>`` at the default build, and none of the three
warns of a read past the end of an array.

================= =========== =========== ========== ==========
Unit              slack_est   slack_est   wns before wns after
                  before (ps) after (ps)  (ps)       (ps)
================= =========== =========== ========== ==========
``rb_trk_park``          25.0        18.8       -6.2       55.7
``rb_tracker``            5.5         2.4     -105.5       52.5
``rb_ingress``            3.0         8.1      -26.0       54.3
================= =========== =========== ========== ==========

The slice and the other units were not synthesized again after these
fixes. Note that the netlist figures move by tens of picoseconds with
changes elsewhere in a unit, because synthesis trades any estimated slack
for area. Layout has not been run, so neither figure is a sign-off.

Limits
------

* Each I/O port returns R and B in the order it accepted the bursts, across
  all IDs. This keeps AXI order per ID, but one slow line holds up later
  bursts of other IDs.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
