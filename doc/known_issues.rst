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
(``make synth-units``, default build, slow corner, 1.876 ns), after two
passes of RTL fixes on the paths that missed. The estimate, which counts the
buffering that layout adds, meets the clock on every unit and on the slice
(+10.8 ps, and +61.3 ps when the slice was run again after the I/O order
rework) except one port-to-port path of the snoop engine. Timed as a bare
netlist before buffering, these still miss:

* The slice by 48.4 ps, from ``s1_arg_q`` into ``s2_sum_high_q`` of the
  atomic ALU (depth 39). The slice was synthesized again (``make synth``)
  after the I/O order rework. Its next paths, by up to 22.9 ps, run from the
  entry flags of an I/O port's read order into ``succ_q``. The path from an
  I/O port's write refusal flag into the read address of a data-buffer
  macro, which missed by 78.5 ps, now starts at a register and is no longer
  among the worst, and the path into A1 meets (+4.5 ps).
* ``rb_io_ports`` by 160.4 ps (``make synth UNIT=rb_io_ports``, estimate
  +8.8 ps), from the B room register of a port's write retire through the
  write order pick into the B queue (depth 27). A run on the RTL before the
  last change to the pick met the clock on the netlist (+30.7 ps), so this
  figure moves by well over 100 ps between close variants.
* ``rb_trk_park`` by 55.2 ps, from its ``commit_i`` input into the
  ``park_full_q`` register (depth 14).
* ``rb_trk_resources`` by 275.9 ps, from its ``old_req_i`` input into the
  pointer register of a wide scheduler, and ``rb_trk_gift`` by 62.9 ps, from
  its ``gift_req_i`` input into ``gift_pick_idx_q``. Both modules were split
  out of ``rb_tracker``. Timed alone, each input carries the port budget of
  30 % of the period. ``rb_tracker``, which contains all three modules, meets
  the clock on the netlist (+53.5 ps).
* ``rb_snoop_engine`` meets the clock on the netlist (+41.6 ps), but its
  estimate misses by 0.7 ps on the path from the RSP event input to
  ``rsp_take_o``, which sees only the port budgets on both sides.

The second pass closed the paths listed before it: the filter's F4 flags
into the tracker pool's allocation (now computed ahead for every take case),
F5 (+160.6 ps by ``stages.rpt``), the tracker's park commit, the ingress
pool count, and the I/O port's AW intake, which is now registered. No unit
warns of a read past the end of an array. Note that the netlist figures move
by tens of picoseconds with changes elsewhere in a unit, because synthesis
trades any estimated slack for area. Layout has not been run, so neither
figure is a sign-off.

Limits
------

* An I/O read burst of several lines starts on R once its first line is in.
  If a later line of it is slow (snooped out of a cluster, or queued behind a
  hot line), R waits for that line, and bursts of other IDs wait behind it,
  because a burst's beats are sent together.
* The formal check of R and B order per ID of an I/O port is bounded. At 3
  slots, 2 extra entries and 2 IDs it covers every trace of up to 11 cycles
  from reset for R and 8 for B, which reach a burst passing a waiting burst of
  another ID (R at cycle 6, B at cycle 4) but not long chains of slot reuse.
  Depths 12 and 9 had not finished after 5 minutes, and unbounded runs (PDR)
  had not converged after 20 minutes for R and 6 for B.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line; a two-line run did not finish within
  five minutes.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
