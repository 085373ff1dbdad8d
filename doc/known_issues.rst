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
  cycle in its window goes idle. With 24 BI entries instead of 16 the stream
  completed 4,999 lines in the 10,000 cycles, one short of the threshold.

Targets with little margin
--------------------------

* The miss stream meets its target with little margin: 0.818 lines per cycle
  against 0.80 (``miss_stream``).

Timing
------

The synthesis figure that must meet the clock is the estimate, which counts
the buffering that layout adds. In ``make synth-units`` of the release RTL
(default build, slow corner, 1.876 ns) it meets the clock on every unit and
on the slice (+61.5 ps). The slack of the bare netlist, which takes the
clock as ideal and wires by fan-out alone, is given for information only.
In that run it was negative for these:

* The slice, -225.3 ps inside the two-level write order pick of an I/O
  port (depth 30). Earlier runs put its worst netlist path in the snoop
  engine's take register (-219.2 ps) and in the atomic unit's data
  register (-264.7 ps).
* ``rb_snoop_engine``, -187.6 ps from ``snp_ready_i`` into the job
  queue's count (depth 17, estimate +12.4 ps). The same engine with a
  saturating wait counter, which adds nothing to that path, gave +17.0 ps
  (estimate +23.2 ps), so the figure moved by about 200 ps between two
  synthesis runs of nearly the same logic.
* ``rb_filter``, -63.4 ps from ``f4_hit_way_q`` into ``f5_row_q`` (depth
  27), the same as before the split into ``rb_filter_commit``.
* ``rb_tracker``, -55.2 ps from the commit input into an I/O machine's
  state (depth 19).
* ``rb_req_lists`` synthesized alone, -43.0 ps from the commit input
  through the owner-tail read into ``link_addr_q`` (depth 16). Inside
  ``rb_req_buffer`` the same logic gives +45.0 ps.
* ``rb_io_port``, -31.4 ps inside the two-level order pick of its write
  order (depth 24).
* ``rb_tracker`` synthesized alone on the mended RTL, -143.1 ps from
  ``commit_owner_i`` into a tracker's drain count (depth 22, estimate
  +23.6 ps). It routes clean at trackers32_ways8.

Each of these units routes with positive setup and hold slack at both
corners (see Layout).

Two passes were also made on the ingress path of the slice, from the REQ
link head into the partition charge registers. The first registered the
grant gates a cycle ahead and cost a cycle of pool room after every return.
The second held the link head in a register of its own and gave each
requester its own copy of the cap test. It closed the charge path but left
the grant pick into the per-requester copies at -51.8 ps in the slice and
``rb_ingress`` alone at -39.7 ps on the netlist, against +19.3 ps before,
so neither was taken.

The tracker's schedulers and its way hand-over now pick in two levels from
registered group flags, which closed ``rb_trk_resources`` (+105.2 ps, was
-275.9 ps) and ``rb_trk_gift`` (+97.8 ps, was -62.9 ps). The snoop engine
judges each RSP event a cycle ahead, so ``rsp_take_o`` comes from a register
and no path crosses the unit from its RSP input. The netlist figures move by
tens of picoseconds with changes elsewhere in a unit, and the slice's by
more than a hundred, because synthesis trades estimated slack for area, so
a unit within about 30 ps of zero can change sign between runs.

At the agents64 build, whose request buffer has 384 entries, ``make elab``
warns that eight array reads in ``rb_req_buffer`` can pass the end, because
their 9-bit indices reach 511. The indices come from the buffer's own lists,
which hand out entries 0 to 383 only. The assertions ``AllocEntryInRange``,
``CommitEntryInRange``, ``QueuePopInRange`` and ``LookupEntryInRange``
check every such index in simulation.

Layout
------

``make pnr`` lays out the units one by one at the trackers32_ways8 build.
Every unit routes clean, with no DRC violation and no negative setup, hold,
recovery or removal slack at either corner, and ``make pnr-equiv`` proves
every routed netlist equal to its RTL. The figures are in the README. The
hold slack of ``rb_io_port`` at the slow corner is the smallest margin of
the run (4.9 ps), and the removal slack of ``rb_mesh_in`` at the slow
corner the smallest of the reset checks (18.3 ps).

The layout runs before this one gave the reset no port delay, so they timed
data pins only and showed no recovery or removal check. Their figures in
the README are kept with that note.

The reset has no synchronizer in the slice. Its release must be synchronous
to ``clk_i``, and the removal checks assume the 5 % minimum port delay of
the constraints, so an integration must meet that budget at every unit. The
reset's distribution from the slice's port to the units is timed only by
synthesis of the slice, like the other paths between units.

The register files of ``rb_data_buffer``, ``rb_io_port`` and
``rb_req_buffer`` are placed by a script, with the via layer above their
pins blocked over the strip behind each pin edge. Without it the router
reached pins through vias whose M4 enclosure lands within spacing of the
macros' own supply stripes. ``rb_req_buffer`` had routed clean without the
script until its last RTL change, and then left 276 such violations.

The equivalence check of ``rb_io_port`` and ``rb_mem_port`` gave no answer
while their three-entry FIFOs read past their last entry, which the RTL left
as x. The FIFO now pads its entries with zeros to every head value, and both
prove.

The slice is not laid out as a whole, so the paths between units, the
arbitration of ``rb_io_ports`` between its four ports and the small amount
of logic in ``rb_home_slice`` itself are timed only by synthesis.

Coverage
--------

* ``make coverage`` in the ``.ci/run`` of the release, on a fresh clone,
  gave 100.0 % (3967 of 3967) of lines and 99.9 % (1798 of 1799) of
  branches over ``rtl/``, with 38 points excluded by the 19 rows of the
  exclusion list, and reached all 207 cover points. The one missed branch
  is the arm of ``rb_trk_io`` in which the decline replay of a write stash
  finishes while the done report of the tracker's previous request waits.
* The pick above the group's pointer in ``pick_in_group`` of ``rb_io_pick``
  is excluded from line coverage. The line is an ``if`` whose arm returns
  from the function. The coverage build turns the return into a jump and
  places the arm's counter after it, where it is never reached, so the arm
  counts zero however often it runs. We saw this on a small example and in
  the ``io_port`` unit test under coverage, where the write pick's function
  body counted 690,084 calls and its else arm 688,531, so the if arm ran
  1,553 times but counted none.
* A tracker state machine waits in DONE when it finishes while the done
  report of the tracker's previous request has not yet been granted.
  ``done_wait`` takes the read, upgrade and copy-back machines there,
  ``done_wait_atomic`` the atomic machine and ``done_wait_io`` the I/O
  machine. Each holds about 128 trackers on three channels and releases
  them in one cycle, so that reports queue while the requests behind them
  finish. The atomic case is narrow: one Atomic waits four cycles in DONE
  on seed 1, and the result moved with the position of its tracker in the
  round robin.
* The copy-back machine enters DONE from its wait for CompAck in
  ``done_wait``. Only ``done_wait_writeback`` takes it there from its wait
  for a clean CopyBack and from its wait for the memory port to take a
  dirty one. On seed 1 that is 12 and 8 of its 256 WriteBacks behind held
  reads, so a change in the mesh or memory timing of the test can lose
  either arm. ``make coverage`` then lists the lost arm among its misses.
* The victim arms of the request buffer's commit owner and owner read were
  removed, because a way gift rides only on the retry of a parked tracker,
  never on a commit aimed at the giver or at the BI entry that takes its
  list. ``VictimMoveOnRetry`` asserts this in every simulation, and
  ``buffer_lists`` assumes it.
* The ``tracker`` unit test is left out of ``make coverage``, because
  Verilator takes about 17 minutes to translate its testbench.
* The cover point ``c_list_from_link`` of the BI engine is reached only by
  the ``bi_engine`` unit test, in a phase that links an entry in the cycle
  of its clean snoop end (18 times at seed 1). Its random phases reached it
  once before the stash opcodes changed their random draws, and then not at
  all.
* Under coverage the unit tests start from zeros instead of random state,
  because Verilator's random start also reaches the testbench, whose checks
  then see random outputs before reset.
* ``make coverage`` repeats the top-level tests of the default and ways8
  builds only, so a branch that only another build reaches is not counted.

Limits
------

* One I/O port streams reads of idle lines at 0.864 lines per cycle
  (``io_stream``). A read holds its port slot from its request until its
  line leaves for R, about 147 cycles against the 120-cycle memory, and a
  port has 128 slots, as the slice has 128 trackers. With 8 bursts open
  instead of 16, the master's own window set the rate to 0.776. Before the
  I/O credit change a port held one credit and streamed 0.500.
* One I/O port streams whole-line writes at 0.726 lines per cycle
  (``io_write_stream``). The memory port keeps at most 16 writes
  outstanding, as the interface allows, and the memory model answers each
  after 2 to 30 cycles, so each write holds its slot for about 22 cycles. A
  run by hand with a 2-cycle write latency streamed 1.003 lines per cycle
  over 3,000 cycles. Before the memory port's W stage grew from two lines to
  three, the stream was 0.650 lines per cycle, because the stage took two
  writes in three cycles.
* One I/O port streams write stashes of whole idle lines at 0.499 lines per
  cycle (``io_stash_stream``), against 0.726 for plain whole-line writes.
  For each line the inbound RSP channel carries two flits, the target's
  answer to the offer and its CompAck, so one RSP channel limits the stream
  to about 0.5 lines per cycle.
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
  step had not finished after 25 minutes, and the R step took 265 s.
* An invalid filter entry is stored as all zeros, so a row stuck at zero is
  not detected by SECDED.
* No top-level test sends a snoop job from a committing request in every
  cycle, so the wait bound of BI and late jobs is checked at its limit only
  by the ``snoop_engine`` unit test (and by ``SideWaitBounded`` in every
  simulation). In ``snoop_storm`` every snooping request needs a CompAck on
  the one inbound RSP channel, which fills and stashes also use, so
  decisions ran at about 0.59 per cycle and SNP flits left in 0.73 of the
  cycles (seed 1).
* The snoop engine counts a SnpResp from any target still owed, so an answer
  that comes before its snoop has left is taken. This relies on the rule
  that an agent answers only a snoop it has received.
* The protocol model checks one line, not the two that the requirements
  ask for. With symmetry over agents and lines and packed states, a
  two-line run was stopped after five minutes at 1.63 million states with
  0.39 million queued, because the two lines share no state and the run is
  the product of two one-line runs of 4.9 million states each.
* The stashing model leaves out Atomic, ReadOnce, plain I/O writes,
  back-invalidation, agent ReadUnique and more than one stash per line, to
  finish within five minutes. A run by hand with back-invalidation and agent
  ReadUnique found no error in 401 s, and a run with several stashes per line
  was stopped after 20 minutes with no error found.
* ``make model`` runs the pipeline model with a drain of 4 cycles and a
  commit window of 3, the shortest its pipeline allows, not the RTL's 6 and
  6; a run by hand with 6 and 6 found no error in 568 s. At its
  size the model is not expected to reach a way-wait tracker woken by a
  free, which only ``way_wait_wake`` checks.
* The pipeline model's scrubs read one set, one at a time, only where they
  can meet the error or an operation of their set, and never while a
  tracker is parked or a BI entry is in use. Its one error is correctable
  and sits in the RAM from reset. With scrubs it took 504 s on three
  threads (223 s without) and was not timed on all threads.
* The reference model of the top-level testbench applies a stash's
  decision when it first sees the StashDone, snoop or offer of the stash,
  so it reads its copies of the partition maps and ``STASH_CROSS`` a few
  cycles after the home does. A test must not write those registers in that
  window, and ``stash_cross_partition`` writes them only while its stash
  is held behind another request.
* That R's state changes only by snoops is checked through the reference
  model, which requires the StashDone to grant I and keeps R's filter bit
  unless R was snooped. No separate check compares R's copy before and
  after its own StashOnce.
* Stashes dropped for a set without a free way come only from the last
  phase of ``random_stash`` (five in a run at seed 1) and from
  ``stash_full_set``. The random phases never fill a set.
* The bound of 31 cycles for a BI or late job that waits beside a job of
  the other kind is loose, because the wait count starts again after each
  take. A skip can also be asked for when a free commit cycle would have
  come anyway, which costs at most one grant in every nine cycles while
  side jobs wait. No test measures that cost under sustained snooping.
* The reference model of the top-level testbench cannot order an I/O write
  against an agent request to the same line, so ``snoop_storm`` gives its
  I/O write stashes lines of their own.

Error log
---------

* An I/O port logs read and write refusals through one error source. A read
  refusal that meets a write refusal waits one cycle in its own register,
  and a run of single-beat refused writes can hold it longer, so
  ``ERR_FIRST`` can name a write refusal that came after it. Both are
  logged and counted.
* The mesh inbound and egress units log a link-credit overflow of several
  channels in one cycle as one error, with a bit per channel in ``INFO``
  as the interface defines it, so ``COUNT`` steps once for them.

Top-level tests of the fault mends
----------------------------------

* ``completions_partition`` reproduced the miscount of ``COMPLETIONS`` only
  when all agents share the same 400 lines, so that requests of one
  partition queue behind those of another on a line. With each agent on
  lines of its own it passed on the unmended RTL at every mix tried. It
  runs about 90 s.
* While ``completions_partition`` was written, the reference model rejected
  the data of an I/O read that raced a write of the same line on the same
  port under another AXI ID, an order the interface leaves free. The test
  keeps a port off a line it is still using, and the model's handling of
  that race was not looked into further.

Filter scrubber
---------------

* No top-level test fills the write queue while scrubs run. A scrub held by
  a full write queue is reached only by ``scrub_stage_hazards`` in the
  ``filter`` unit test (cover point ``ScrubHeldByFullQueue``).
* No test checks that a scrub owed under traffic stays owed across a write
  of ``INTERVAL``. ``scrub_interval_change`` runs idle.
* The pass bound is checked under a saturated stream at 64 sets only
  (``scrub_pass_time@ways16``). At the default build a pass is timed idle
  only (``scrub_single_bit``).
* Under a miss stream of about 0.73 accepted requests per cycle, owed scrubs
  at ``INTERVAL`` 100 issued only when forced, 64 to 71 cycles after their
  raise (``scrub_disable``). The interface allows this, because the arbiter
  leaves no free slot while new requests wait and the pipeline is often
  held, but no test measures how often a scrub finds a free slot under
  load.

CI run
------

* ``.ci/run`` took 2,001 s on a fresh clone of the regulators' RTL, past the
  half-hour aim. It took 2,410 s with the scrubber alone, before the filter
  testbench's coverage build was shortened and the coverage harnesses were
  compiled at -O1. The eight regulator tests simulate 8,000 to 79,000
  cycles each at 32 agents and run twice, once under coverage.

Bandwidth regulators
--------------------

* The planted faults on the regulators (m101 to m114) leave out the
  arbiter's issue gate, the level's floor and enable load, the line
  counters, the trackers' charge outputs and waited bits, and the
  partition that a back-invalidation entry records. The draw script's
  operators give no row on those lines, or only rows that cannot change
  behaviour. They are checked by the ``regulator``, ``tracker``,
  ``req_side`` and ``bi_engine`` unit tests and the regulator proofs only.
* The window guarantee is proved (``regulator_guarantee``) for a regulator
  whose tracker lines come only in a cycle right after one with its gate
  open. That the schedulers keep this rule is checked in simulation only,
  by the ``tracker`` unit test and the assertion ``WindowWithinGuarantee``.
* A retry's pipeline tag carried partition 0 until the regulators needed
  it, and now carries its tracker's partition. The same field decides the
  partition whose ``STASH_DROPPED`` counts a stash dropped at a retry's
  decision. The request-side testbench checks the tag, but no top-level
  test drops a stash at a retry.
* A partition's full bucket at an enable pays for a burst of its Atomics,
  which can then hold every operand slot for a memory round trip. In
  ``regulate_atomic`` another partition's Atomic waited up to 167 cycles for
  its DataPull when it started together with A's, against 27 with A idle.
  The interface allows this, and the test starts B's Atomics 1,000 cycles
  after A's first wait, where the 32-cycle allowance holds.
* The unit ports that carry the regulators' fields, gates, wait flags and
  enables are timed with the minimum port delay, because registers drive
  them in the slice. Without that exception ``rb_ingress`` missed by
  144.1 ps and ``rb_regulator`` by 158.5 ps on the bare netlist.
* ``rb_trk_resources`` synthesized alone misses by 9.6 ps on the bare
  netlist (estimate +41.4 ps), in the regulator gate of its schedulers.
  ``rb_tracker``, which holds it, routes clean (see Layout in the README).

Planted faults
--------------

Two of the mutant rows drawn on the stash lines survive their test and are
waived in the waiver list of the mutant table, which allows two rows at
most:

* m057 changes the M grant of a StashOnceUnique to follow snoop data or a
  dirty flag instead of both. They differ only when a SnpUnique answer
  brings clean data, which the agent rules never send.
* m059 sets ``accept_q`` instead of clearing it at start. The flag is read
  only together with ``answered_q``, which start clears and which is only
  ever set together with ``accept_q``, so the row is equivalent. A run of
  the equivalence checker from reset on the synthesized fault, outside the
  project, found it equal.

Limits of the proofs
--------------------

* The request-buffer proof (``buffer_lists``) is unbounded at 4 entries, 2
  trackers and 2 BI entries only. Its replay task moves a BI entry's list
  only in the cycle of the replay commit that takes the line over and gifts
  only the list of an owner with nothing in the replay queue, and moves a
  victim list only with the retry of a parked tracker other than the giver,
  so a tracker side that broke these rules would not be caught by it.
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
  entry's list head, a decline replay, a way gift or an ECC error, which
  only ``OwnerViewExclusive`` checks in simulation.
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

Code
----

* ``f3_owner_pinned_i`` of ``rb_filter_commit`` exists for
  ``NewHitIsNotOwned`` only, because that check sees the pins in F2 of
  ``rb_filter`` and the hit in F4. Synthesis removes the logic behind it.
* The package's prefix functions work on ``PREFIX_W`` bits (128 at the
  default build) for every caller, so simulation pays for the widest
  caller. The ``io_port`` unit test ran about 10 % faster with the steps at
  each caller's width (median of ten runs each, on a loaded machine). No
  form with one shared set kept both that and the same netlists, so the
  functions are left as they are:

  - A parameterized class with static functions passed lint, simulation and
    synthesis, but the proofs' front end stopped on an internal assertion
    whenever two widths of the class were used in one design.
  - A macro that declares the two functions at the caller's width inside
    each module gave the same ``rb_io_pick`` netlist, but
    ``rb_trk_resources`` came out at 54,133 cells with an estimate of
    +81.6 ps (54,135 and +133.8 ps now) and ``rb_io_order`` at 24,700 cells
    (24,749 now).
  - The same macro with the steps at twice the caller's width matched
    ``rb_trk_resources`` but not ``rb_io_order``.
  - Stepping at ``PREFIX_W`` for synthesis only would make the simulated
    text differ from the synthesized one, which we do not accept.
* The synthesis summary script fails when the estimate report holds more
  than one module section, which an earlier form of the prefix functions
  caused by building two schedulers of ``rb_trk_resources`` apart.
