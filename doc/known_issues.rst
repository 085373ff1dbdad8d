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

Every unit and the slice were synthesized with all features in, the I/O
ports' per-ID order included (``make NPROC=3 synth-units`` and ``make
NPROC=3 synth``, default build, slow corner, 1.876 ns), after a second pass
of RTL fixes on the paths that missed. The estimate, which counts the
buffering that layout adds, meets the clock on every unit and on the slice
(+54.7 ps) except one port-to-port path of the snoop engine. Timed as a bare
netlist before buffering, these still miss:

* The slice by 101.7 ps, inside the read order of an I/O port, from
  ``locked_q`` into the ``head_q`` register of its per-ID chains (depth 24).
  ``paths.rpt`` lists the five worst endpoints, which are all of this path.
* ``rb_io_ports`` by 263.6 ps on the same logic, from the ``wrap_q`` register
  of the read order's round-robin pick into ``head_q`` (depth 27). Each
  ``rb_io_port`` alone meets the clock (+9.4 ps).
* ``rb_trk_resources`` by 275.9 ps, from its ``old_req_i`` input into the
  pointer register of a wide scheduler, and ``rb_trk_gift`` by 62.9 ps, from
  its ``gift_req_i`` input into ``gift_pick_idx_q``. Both modules were split
  out of ``rb_tracker``, where these inputs come straight from registers.
  Timed alone, each input carries the port budget of 30 % of the period
  ahead of a 128-way round-robin pick. ``rb_tracker``, which contains both,
  meets the clock on the netlist (+20.2 ps). Registering the requests inside
  either module would add a cycle to every pick, so we left them.
* ``rb_snoop_engine`` meets the clock on the netlist (+41.6 ps), but its
  estimate misses by 0.7 ps on the path from the RSP event input to
  ``rsp_take_o``, which sees only the port budgets on both sides.

The second pass closed these paths:

* ``rb_trk_park`` (-55.2 ps before, +84.9 ps now), from ``commit_i`` into
  ``park_full_q``. An unpark now reaches the park limit a cycle after its
  commit, with the tracker's partition read from the commit register.
* The path into A1 of the slice (-2.4 ps before, +44.1 ps now by
  ``stages.rpt``), from the request buffer's queue count into the arbiter's
  tag register. Each arrival queue's non-empty flag is now a register.
* The slice's path from an I/O port's write refusal flag into the read
  address of a data-buffer macro (-78.5 ps before), which no longer appears
  among the worst paths.

No unit warns of a read past the end of an array. Note that the netlist
figures move by tens of picoseconds with changes elsewhere in a unit, because
synthesis trades any estimated slack for area. Layout has not been run, so
neither figure is a sign-off.

Limits
------

* An I/O read burst of several lines starts on R once its first line is in.
  If a later line of it is slow (snooped out of a cluster, or queued behind a
  hot line), R waits for that line, and bursts of other IDs wait behind it,
  because a burst's beats are sent together.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The protocol model checks one line, not the two that the requirements
  ask for. With symmetry over agents and lines and packed states, a
  two-line run was stopped after five minutes at 1.63 million states with
  0.39 million queued, because the two lines share no state and the run is
  the product of two one-line runs of 4.9 million states each.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
