Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Features not built
------------------

* Formal proofs and ``make pnr`` are not set up.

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
(+10.8 ps) except one port-to-port path of the snoop engine. Timed as a bare
netlist before buffering, these still miss:

* The slice by 78.5 ps (it missed by 402 ps before the second pass), from an
  I/O port's write refusal flag into the read address of a data-buffer macro
  (depth 17). The path into A1, from the request buffer's queue count into
  the arbiter's tag register, misses by 2.4 ps (depth 31).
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

Coverage
--------

* ``make coverage`` has not yet been run end to end in one call. Its test
  runs were made target by target, while the machine was shared. The default
  build's 56 top-level tests and the unit tests ``ram``, ``atomic_alu``,
  ``mem_side``, ``regs``, ``atomic``, ``io_port``, ``bi_engine`` and
  ``snoop_engine`` gave 99.5 % of lines and 98.8 % of branches over
  ``rtl/`` and reached all 18 cover points. The ways8 harness and the
  ``filter`` and ``tracker`` unit tests had not finished building.
* ``req_side`` does not pass under Verilator. Its random phase makes no
  hand-over commit there (seeds 1 to 3 tried), so the test's own check that
  the phase moved a pending list fails, and the unit is left out of the
  coverage run. The lines it would add in ``rb_req_buffer`` (the owner and
  pending-list bypass of a moved or victim tracker) stay missed.
* The cover point ``c_list_from_link`` of the BI engine is reached once,
  by the ``bi_engine`` unit test alone.
* Under coverage the unit tests start from zeros instead of random state,
  because Verilator's random start also reaches the testbench, whose checks
  then see random outputs before reset.
* No test sends a REQ flit without a link credit, so the ingress never logs
  a link-credit error on REQ. The mesh model of the agents has no way yet to
  send without a credit.
* The tracker state machines never wait in their DONE state in any test.
  That needs a tracker to start a new transaction while the done report of
  its previous one is still waiting for its grant.
* The coverage harness of one build took about an hour of CPU time to
  compile at -O2 on the shared machine, so ``make coverage`` repeats the
  top-level tests of the default and ways8 builds only.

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
