Known issues
============

This list is kept current. Each entry is one line with its reason. Tests
named here run in ``make test`` and are reported as known failures, which do
not fail the run.

Failing tests
-------------

* ``evict_stream@ways8``: a sustained miss stream into a full filter, in
  which every miss back-invalidates a line, completes 0.495 lines per cycle
  (seed 1) against the 0.5 lines per cycle that the interface gives for such
  a stream. Each line costs two inbound RSP flits (the victim's SnpResp and
  the new line's CompAck), and that channel was busy in 98.8% of the cycles
  of an earlier run measured by hand, so the test can pass only if no RSP
  cycle in its window goes idle. With 24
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
passes of RTL fixes on the paths that missed. The I/O units and the slice
were run again after the last I/O changes (the two-credit handshake and the
order pick split by the B room flag). The estimate, which counts the
buffering that layout adds, meets the clock on every unit and on the slice
(+57.8 ps in the last run) except ``rb_snoop_engine``, by 0.7 ps on a path
from the RSP event input to ``rsp_take_o`` that sees only the port budgets
on both sides. Timed as a bare netlist before buffering, these still miss:

* The slice by 158.3 ps (``make synth`` on the merged RTL), from the I/O
  state of a tracker entry into the round-robin pointer of the tracker's
  memory-write scheduler (depth 33), the path on which ``rb_trk_resources``
  misses alone (below). Earlier runs of the slice missed by 56.6 ps inside
  the ingress (``part_open_q`` into ``unused_q``), by 399.0 ps in the write
  order pick of an I/O port (before that pick was split by the B room
  flag) and by 48.4 ps in the atomic ALU, so the worst path moves between
  runs.
* ``rb_io_ports`` by 27.8 ps (``make synth UNIT=rb_io_ports``, estimate
  +3.4 ps), inside the slot pool of a port (``pick_q`` into ``pick_q``,
  depth 28), and ``rb_io_port`` by 11.1 ps (``make synth UNIT=rb_io_port``,
  estimate +13.5 ps), from the valid flags of the write order into the B
  queue (depth 29). Before the split of the order pick ``rb_io_ports``
  missed by 160.4 ps on the B room path and ``rb_io_port`` met the clock.
* ``rb_trk_resources`` by 275.9 ps, from its ``old_req_i`` input into the
  pointer register of a wide scheduler, and ``rb_trk_gift`` by 62.9 ps, from
  its ``gift_req_i`` input into ``gift_pick_idx_q``. Both modules were split
  out of ``rb_tracker``, where these inputs come straight from registers.
  Timed alone, each input carries the port budget of 30 % of the period
  ahead of a 128-way round-robin pick. ``rb_tracker``, which contains both,
  met the clock on the netlist (+20.2 ps), but the last run of the slice
  misses on the same scheduler. Reading the hand-over's pick from the
  registered one-hot grant brought ``rb_trk_gift`` to -5.5 ps, but moved
  ``rb_tracker`` onto a back-invalidation path from ``commit_valid_i`` that
  missed by 69.2 ps, so we took it back. A round-robin pointer that follows
  its grant a cycle late brought ``rb_trk_resources`` only to -188.2 ps.
  Registering the requests would add a cycle to every pick.

The third pass split the I/O order pick. The pick is now made twice, with
and without last lines, and the late B room flag only chooses between the
two results, with round-robin pointers that follow their grants a cycle
late. This pass also tried registering the ingress grant gates a cycle
ahead, with a copy of the partition flags for each group of six requesters
and pool room freed a cycle later. That brought the ingress path inside the
slice from -56.6 ps to -7.9 ps, but it cost a cycle of pool room after
every return and the slice as a whole did not improve, so it was not taken.

The second pass closed these paths:

* ``rb_trk_park`` (-55.2 ps before, +84.9 ps now), from ``commit_i`` into
  ``park_full_q``. An unpark now reaches the park limit a cycle after its
  commit, with the tracker's partition read from the commit register.
* The path into A1 of the slice (-2.4 ps before, +290.1 ps in the last run
  by ``stages.rpt``), from the request buffer's queue count into the arbiter's
  tag register. Each arrival queue's non-empty flag is now a register.
* The slice's path from an I/O port's write refusal flag into the read
  address of a data-buffer macro (-78.5 ps before), which no longer appears
  among the worst paths.

No unit warns of a read past the end of an array at the default build. At
the agents64 build, whose request buffer has 384 entries, ``make elab``
warns that five array reads in ``rb_req_buffer`` (``next_q``,
``queue_next_q``, ``line_q``, ``entry_part_q`` and ``entry_shared_q``) can
pass the end, because their 9-bit indices reach 511. The indices come from
the buffer's own lists, which hand out entries 0 to 383 only, so the reads
were left as they are. No assertion checks these indices directly. Note that the netlist
figures move by tens of picoseconds with changes elsewhere in a unit, because
synthesis trades any estimated slack for area. The sign-off figures of the
layout are given in the README.

Layout
------

``make pnr`` lays out the units one by one at the trackers32_ways8 build.
It fails on two of the three units that hold ``fakeregfile_128x64`` macros
(``rb_req_buffer``, with 4 of them, routes clean):

* ``rb_data_buffer``: 728 violations left by the router (8 macros).
* ``rb_io_port``: 441 violations left by the router (9 macros).

Nearly all the violations lie on M4 and M5 at the pin edges of the
register-file macros.
The macro's pins sit 0.024 um from the ends of its own M4 supply stripes,
and its M4 blockage starts 0.1 um inside the pin edge, so the router puts
metal into that strip, next to the supply stripes. We tried, by hand on
copies of the ``rb_data_buffer`` run, a utilization of 25 %, a macro halo of
6 um, routing off the tracks and M4 blockages over the strip (from 0.024,
0.048 or 0.072 um inside the edge). Each left more violations, not fewer,
so none of them is in the configuration. The flow's extraction refuses a
layout with shorts, so these units get no final timing, although their
routed netlists are written and checked by ``make pnr-equiv``. The
``fakeram7_256x256`` macros of the filter route clean.

The slice is not laid out as a whole, so the paths between units, the
arbitration of ``rb_io_ports`` between its four ports and the small amount
of logic in ``rb_home_slice`` itself are timed only by synthesis.

Coverage
--------

* ``make coverage`` passes with 99.7 % of lines and 99.1 % of branches over
  ``rtl/`` and every one of the 160 cover points reached. The 12 lines and
  14 branches it misses are listed below and in ``misses.txt`` of its build
  folder. They lie in ``rb_req_buffer`` and five tracker state machines.
* The tracker state machines (read, upgrade, copy-back, atomic and I/O)
  never wait in their DONE state, which takes a tracker whose done report
  is not granted in the cycle it finishes. ``done_burst`` finishes 192
  agent requests of five kinds and 24 I/O writes in each of its rounds, in
  bursts with the inbound RSP and DAT channels held and then released, the
  outbound ones short of link credits, and in every other round with the
  Atomics and reads parked for ways in four crowded sets. In its coverage
  data the arm of each state machine that would enter DONE was taken 0
  times, against 96 to 128 times for the other arm of the same branch. These
  11 branches stay missed, and we found no stimulus at the ports that delays
  the report.
* ``req_side`` passes under Verilator now and is part of the coverage run,
  but the owner and pending-list bypass of a tracker that is moving or being
  replaced as a victim in the request buffer (12 lines and 3 branches of
  ``rb_req_buffer``) is still not reached there on seed 1.
* The ``tracker`` unit test is left out of ``make coverage``, because
  Verilator takes about 17 minutes to translate its testbench. One run with
  it took 19 m 51 s and gave the same figures.
* The cover point ``c_list_from_link`` of the BI engine is reached once,
  by the ``bi_engine`` unit test alone.
* Under coverage the unit tests start from zeros instead of random state,
  because Verilator's random start also reaches the testbench, whose checks
  then see random outputs before reset.
* ``make coverage`` repeats the top-level tests of the default and ways8
  builds only, so a branch that only another build reaches is not counted.
  Its harnesses are compiled without optimisation to keep the build to a few
  minutes.

Limits
------

* One I/O port streams reads of idle lines at 0.870 lines per cycle
  (``io_stream``). A read holds its port slot from its request until its
  line leaves for R, about 147 cycles against the 120-cycle memory, and a
  port has 128 slots, as the slice has 128 trackers. With 8 bursts open
  instead of 16, the master's own window set the rate to 0.776. Before the
  I/O credit change a port held one credit and streamed 0.500.
* One I/O port streams whole-line writes at 0.728 lines per cycle
  (``io_write_stream``). The memory port keeps at most 16 writes
  outstanding, as the interface allows, and the memory model answers each
  after 2 to 30 cycles, so each write holds its slot for about 22 cycles
  (16 / 0.728). A run by hand with a 2-cycle write latency streamed 1.003 lines
  per cycle over 3,000 cycles. Before the memory port's W stage grew from
  two lines to three, the stream was 0.650 lines per cycle, because the
  stage took two writes in three cycles.
* An I/O read burst of several lines starts on R once its first line is in.
  If a later line of it is slow (snooped out of a cluster, or queued behind a
  hot line), R waits for that line, and bursts of other IDs wait behind it,
  because a burst's beats are sent together.
* No register or port shows the shared credits that an I/O port holds (up
  to two, one for each of the first two requests in its queue). The
  end-of-test pool check sees them through the partition charge: each port
  is moved into a partition of its own with a cap of 1, together with an
  agent that asks for shared credits, and the agent is granted one only if
  the port holds none.
* R and B order per ID of an I/O port are proved unbounded, but at 2 slots,
  1 extra entry and 2 IDs. At 3 slots and 2 extra entries the B induction
  step had not finished after 25 minutes, and the R step took 265 s, more
  than a task is given in CI.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* The snoop engine counts a SnpResp from any target still owed, so an answer
  that comes before its snoop has left is taken. This relies on the rule
  that an agent answers only a snoop it has received.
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

Limits of the proofs
--------------------

* The request-buffer proof (``buffer_lists``) is unbounded at 4 entries, 2
  trackers and 2 BI entries only. Its replay task moves a BI entry's list
  only in the cycle of the replay commit that takes the line over and gifts
  only the list of an owner with nothing in the replay queue, so a tracker
  side that broke these rules would not be caught by it.
* The ingress proofs let at most one flit wait in the REQ link buffer and
  use two agents, one I/O port and two partitions.
* The free FIFO's RAM bound in ``buffer_lists`` (fewer words than entries)
  is a harness assertion only. The FIFO's own ``CountMatches`` and
  ``CountInRange`` check the count in simulation, not this bound.
* The replay bound is proved from the hand-off onwards. The step from a
  finished transaction to its hand-off lies in the tracker pool.
* Exclusive ownership in the owner view is checked to 12 cycles from reset
  on the real filter (``owner_excl``) and to 11 with ideal bank rows
  (``owner_rows``), not proved unbounded. k-induction with invariants that
  tie the filter rows to the tracker pins still failed at depth 8 after 17
  minutes, and PDR had not converged after 20 minutes. Only the job with
  ideal rows reaches a victim, and neither reaches the replay of a BI
  entry's list head, a way gift or an ECC error, which only
  ``OwnerViewExclusive`` checks in simulation.
* The filter's same-line owner forwarding is hardly reached by the
  top-level tests. With the forward from F5 into F2 removed in a copy of
  the filter, ``hot_line``, ``random_main``, ``same_set_commit``,
  ``drain_link`` and ``victim_request`` still passed and only ``hot_set``
  failed (on ``a_link_owner``), and with the owner of an F4 same-line case
  removed ``hot_line`` still passed. The request buffer keeps new requests
  to one line apart before the filter, so these paths are checked mainly
  by the ``filter`` unit test and by ``owner_excl`` and ``owner_rows`` to
  their bounded depths. The unit test sends requests to one line one to
  four commits apart, behind a new owner, an eviction, the replay of a BI
  list head and a way gift. In copies of the filter it failed with the
  forward from F5 into F2, from F5 into F3 or from the history register
  into F2 removed, and with the owner of the F4 same-line or evicted-way
  case dropped, each first at the distance of the removed path.
