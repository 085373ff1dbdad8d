Design review
=============

We reviewed the plan before design work by working concrete cases through
it, recomputing its budgets, and keeping only faults that a case showed. A
second pass on the fixed plan found four more. Each row gives the failing
case and its severity, the fix taken into the design, and the tests or runs
that cover it.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A WriteBack's CopyBack closes its tracker while the memory write still
       waits for AWREADY. The next request for the line reads old data from
       memory, or the freed buffer line is overwritten before the W beat.
     - serious
     - A tracker finishes only once the memory port has taken every write
       it owes (address queued, data read out of the buffer).
     - ``writeback_read`` at the top level; the write-then-read cases of the
       tracker and memory-side unit tests
   * - With 32 trackers and 4 BI entries, misses into full sets park every
       tracker waiting for a BI entry, while each BI entry waits for a free
       tracker to hand its list to. The slice deadlocks.
     - serious
     - The evicting commit reserves the handover tracker together with the
       BI entry, or the request parks. A freed BI entry goes to the oldest
       tracker waiting for one.
     - ``full_sets@trackers32`` (32 trackers, 4 BI entries) and
       ``full_sets`` at the top level; ``full_filter@trackers32_ways8``, in
       which every set is full and 64 misses queue behind hits, and all
       complete; pipeline model
   * - Eight hot lines fill an 8-way set and each keeps a non-empty pending
       list. Handoffs keep every way pinned, and a new line in the set waits
       forever.
     - serious
     - While a set has a parked tracker, the next tracker of the set to
       finish hands its way to the oldest parked tracker. The finished line
       and its list move into a BI entry, with the finished tracker as its
       handover tracker.
     - ``way_wait`` in the filter test and the parking case of the tracker
       test; ``way_wait_wake``, ``hot_set@ways8`` (eight hot lines in an
       8-way set) and ``hot_set`` at the top level
   * - Agent a (partition 1, backlog of 40) sends ReadUnique L, and agent b
       (partition 2, idle) sends ReadUnique L a cycle later. Weighted round
       robin issues b first, so b completes first.
     - serious
     - The ingress CAM over queued chain heads chains a same-line arrival
       behind the older queued request, whatever its partition.
     - The same-line order case of the request-side test;
       ``partition_order`` at the top level
   * - Q's request matches a BI entry in the CAM. The holder's no-data answer
       arrives, the entry's list is empty and it frees. Q then links to a
       freed or reused entry and is lost.
     - serious
     - Every line owner with an empty list, tracker or BI entry, keeps
       taking LINKs for the pipeline depth after it leaves the owner view,
       and only then frees.
     - The drain race of the tracker test, and ``line_reuse``,
       ``drain_link`` and ``drain_writeback`` at the top level for trackers.
       For BI entries, the LINKs at the end of the window and during the
       drain in the back-invalidation engine's unit test, ``full_sets``, and
       ``victim_request`` (24 requests for a victim line from 0 to 30 cycles
       after its first BI snoop, each served from I). Pipeline model

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An agent holding 8 unused shared credits charged to partition 0 is
       moved to partition 1 and spends them there. Partition 0 never gets
       them back.
     - serious
     - The home counts unused shared credits per agent, and a map write
       moves that count between partitions, one requester per cycle, with
       that requester kept out of grants while its count moves.
     - The caps-and-remap case of the request-side test; ``remap`` at the
       top level, which checks credit conservation every cycle while the map
       and caps change; ``partition_caps``, in which every partition fills
       to its cap and no further
   * - A partition's agents finish a burst holding shared credits granted
       for demand that has gone. The partition sits at its cap and an I/O
       port's DMA write in it never enters.
     - serious
     - Agents return unused shared credits with a CreditReturn that takes no
       entry. Pool grants go round robin over every requester with demand,
       I/O ports included. A partition with an I/O port needs a cap of at
       least one.
     - ``io_coherent``, ``io_credit_wait``
   * - Reset clears flops only. Uninitialised filter rows decode as
       uncorrectable in most sets and as random valid entries in others, and
       a reset in mid-traffic leaves entries for agents that were reset.
     - serious
     - A sweep writes every row invalid with good check bits after reset.
       No credits and no READY are given until it ends, and a status bit
       shows it.
     - ``sweep_first_cycle`` and ``reset_mid_traffic`` of the filter test;
       ``random_init``, ``first_access``, ``reset_traffic`` and
       ``reset_snoop`` at the top level

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Every hit rewrites its row. Holding four write-queue rows for the
       writes in flight from A0 to F5 allows 4 writes per 7 cycles, which
       caps filter-hit reads at 0.57 per cycle.
     - serious
     - Eight rows, same-set rows merged, out-of-order drain into every bank
       F1 is not reading. When full, the oldest row takes its bank and F1
       and earlier stages hold a cycle.
     - ``queue_full`` and ``same_set`` of the filter test, ``same_bank`` at
       the top level; ``filter_hit``, 1.000 accepted per cycle
   * - Once caches or the filter are full, each miss also costs an Evict,
       WriteBack or back-invalidation. That doubles REQ or inbound RSP
       traffic and caps the stream at 0.5 lines per cycle.
     - serious
     - The target is defined on lines that fit in the caches and the filter.
       The README states the 0.5 limit for sustained miss-and-evict streams.
     - ``miss_stream``: 0.818 lines per cycle;
       ``evict_stream@ways8``: 0.495 lines per cycle into a full filter,
       just below the 0.5 limit, a known failure
   * - 640 completions in 20,000 cycles allow 31 cycles per hot-line handoff,
       and a handoff costs H + 3L + 2t. The loop closes only for a mesh
       latency of 5 or less.
     - serious
     - The home share H is budgeted at 11 cycles, and the target tests fix
       L = 4 and t = 1. If the test still misses, the head is replayed while
       its tracker waits only for CompAck.
     - ``hot_line``: 714 completions in 20,000 cycles, per-agent counts 22
       to 23, H = 14 cycles
   * - F4 held the CAM correction, the forward mux, the decision and a
       66-bit SECDED encode, about two add delays. F2 was marginal.
     - serious
     - Encode moved to F5 with unencoded forwarding. The raw RAM row is
       registered in F1 and F2 only decodes. The 144-entry CAM spans F1 and
       F2.
     - ``make synth-units``: F2 to F5 meet the clock in the netlist
       timing; A1 misses by 25 ps

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - New requests reserve every free tracker, and every tracker then parks
       waiting for a handover tracker. No handover tracker can appear, so the
       slice hangs.
     - serious
     - One tracker is kept for handovers only (``HANDOVER_RESERVE`` = 1) and
       is refilled before A0 may reserve again. The oldest BI-wait tracker
       wakes when a BI entry and a handover tracker are both available.
     - The pool case of the tracker test (127 reservations at 128
       trackers); ``full_sets`` and ``full_sets@trackers32``;
       ``full_filter@trackers32_ways8``, with 31 of 32 trackers live on hits
       at once; pipeline model
   * - With slices interleaved on PA[9:6], every I/O burst longer than one
       line runs into another slice's addresses.
     - serious
     - Slices interleave on PA[15:12], so a legal burst, which never crosses
       4 KiB, stays in one slice.
     - ``wrong_slice`` at the top level and in the request-side test, on
       PA[15:12]; ``io_coherent``, ``io_refusals``
   * - One partition's set conflicts park tracker after tracker until nearly
       all are parked, and the other partitions starve.
     - serious
     - No new request of a partition is issued while it has ``PARK_LIMIT``
       (4) or more parked trackers. Replays are never held.
     - The ``park_full`` check of the tracker test; ``partition_conflict``,
       in which B completes 346 % of its bound when saturated and 100 %
       below its share
   * - An Atomic must snoop its own requester to collect a dirty copy, but
       the CompAck rule forbids snooping a requester whose transaction is
       open. An agent that waits for its result before answering deadlocks.
     - serious
     - An agent with an Atomic outstanding must answer snoops to that line
       until it receives the result.
     - Protocol model with atomics; ``atomic_hot`` and
       ``atomic_self_snoop`` at the top level

Changes after release review
----------------------------

The I/O credit handshake changed after the plan's reviews, so we worked
cases through it in the same way. Each port may now hold two shared
credits, one for each of the first two requests in its queue (the
microarchitecture notes give the handshake). No case showed a fault, and the
rows below are the cases that could have.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Case worked
     - Outcome
     - Why it holds
     - Test or run
   * - A port holding two credits is moved to another partition.
     - no fault
     - The move carries the port's credit count into the new partition's
       charge, as it does an agent's unused credits.
     - ``ingress_credits`` and ``ingress_charges`` proofs (one I/O port);
       ``remap``, ``partition_caps``
   * - A port's partition is one credit below its cap with two requests
       queued.
     - no fault
     - Each credit is a separate grant with its own cap test, so the second
       request waits until the first credit is spent and charged back.
     - ``ingress_charges`` proof; ``partition_caps``
   * - A port's queue drains while it holds a credit for its second
       request.
     - no fault
     - A credit is asked only for a queued request and is spent by it, so a
       port never holds more credits than queued requests
       (``IoCreditsBacked``), and an idle port holds none.
     - ``IoCreditsBacked`` in every test; the end-of-test pool check of the
       I/O tests
   * - All four ports stream at once while agents ask for shared credits.
     - no fault
     - The ports hold at most eight credits of the pool between them, and
       the grant stays one per cycle, round robin over every requester.
     - ``io_coherent``, ``io_stream``, ``io_write_stream``

Stashing
--------

Stashing changes the architecture, so its plan was reviewed in the same way
before its RTL was written, with cases of ordinary operation, limits and
budgets together. The review found four serious faults and four minor ones,
and every row below was taken into the plan. Tests named ``stash_*`` and
``random_stash`` run at the top level.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A write stash to S{T} snoops T, and T's CleanUnique links behind it.
       T declines, the CleanUnique replays on U(T) and T gets Comp(E) for a
       copy it has lost. Its later WriteBack overwrites the I/O data. In the
       same way a StashOnceShared from U(Q), with Q dirty, leaves O(Q){Q,T},
       and T's CleanUnique then drops Q's dirty data.
     - serious
     - On a decline the tracker replays the stash once by its HTID before it
       finishes, and that decision takes T out of the entry as an Evict by
       T would.
     - ``stash_decline_upgrade`` (write stash, full and partial, T's upgrade
       served as a ReadUnique); ``stash_decline_dirty_owner`` (entry
       O(Q){Q} after the replay, T's upgrade forwarded by Q); every stash
       row declined in the filter test; stashing model
   * - HTIDs are unique within one slice only, and a forward carries R's
       ``txn_id``, which can equal the ``txn_id`` of a request that T has
       open. T cannot match the stash CompData.
     - serious
     - T takes a ``txn_id`` of its own when it accepts and returns it in the
       accepting SnpResp. The home uses it in the CompData and as
       ``fwd_txn_id`` of the forward.
     - ``stash_two_slices`` (offers from the slice and from a stand-in home
       of another slice open at one T under equal HTIDs, matched by
       ``txn_id`` in the agent model); ``stash_open_offers`` (four offers
       open at one T under four HTIDs); ``stash_forward_txn`` (a forward to
       T while T's own read with R's ``txn_id`` is open)
   * - T drops a clean copy silently and accepts the offer of a write stash
       before the stash's SnpUnique reaches it. T gets CompData(M) and memory
       is not written. T then answers the late SnpUnique with the dirty data,
       which WriteUniqueFull drops, so the I/O data is lost.
     - serious
     - The offer goes only after every snoop answer of the transaction is
       in, and the answer count covers the offer.
     - ``stash_write_stale_target`` and ``stash_write_slow_holder`` (T's
       snoops held, no offer until T has answered); ``stash_write_held_owner``
       and ``stash_unique_held_owner`` (an M holder's answer held); stashing
       model
   * - R holds M and stashes shared to T. A Comp(I) to R overtakes the
       SnpSharedFwd, R drops its M copy, and T gets stale data from memory.
     - serious
     - The StashOnce completion (StashDone) grants nothing. R changes state
       only by snoops, and the CompAck rule lets the stash snoop R.
     - ``stash_from_owner`` (both kinds from M, accepted and declined, R's
       state checked); ``stash_shared_owner_slow`` (StashDone reaches R
       before the snoop); ``stash_dropped_owner``; stashing model
   * - The partition check at the ingress misses a register change made while
       the stash waits behind other requests for its line.
     - minor
     - The check samples the map and ``STASH_CROSS`` one cycle before the
       decision, not at the ingress.
     - ``stash_cross_partition`` (the bit cleared and set while a stash waits
       behind a held read); the map writes under traffic in the filter test
   * - A stash whose target is its own requester has no defined outcome.
     - minor
     - It is dropped.
     - ``stash_self_target`` (both kinds from every state);
       ``stash_counters``
   * - The memory read that completes a partial write stash fails, and the
       plan has no line to offer.
     - minor
     - No offer is sent. The stash is handled as declined and the plain
       masked write is made.
     - ``stash_read_error``; ``stash_counters``
   * - The inbound RSP budget per stash left out the offer's answer and the
       CompAcks of T and R. A write stash to a line that every agent holds
       gets ``AGENTS`` + 1 answers, two of them from T.
     - minor
     - The budget counts the holders' answers, the offer's answer and both
       CompAcks, and one more for a failed forward. The snoop engine counts
       the offer as a job of its own after the snoops, so no pending vector
       needs more than ``AGENTS`` bits.
     - ``stash_write_slow_holder`` (T answers its SnpUnique and the offer);
       the late jobs of the ``snoop_engine`` test

Review of the stashing RTL
--------------------------

We read the stash RTL against the interface before the feature was closed,
and wrote a top-level test from the interface for each fault before its fix.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Case worked
     - Severity
     - Fix
     - Test or run
   * - A stash waits behind an Evict of its line in a full set. When the
       Evict finishes, its way is I but still pinned by the tracker that the
       stash takes over, so the stash is dropped for a full set. A read in
       the same place takes a victim.
     - serious
     - A way pinned only by trackers of the request's own line is free to it
       once its entry is I. The filter compares each tracker's line with the
       request's a stage ahead of the pin mask.
     - ``stash_handoff_free_way`` (stash and read rounds);
       ``stash_freed_way`` case of the ``filter`` unit test
   * - A StashOnce waits for CompAcks from R and T on one flag, so a second
       CompAck from either, sent while the other is owed, is taken silently.
     - minor
     - The stash machine keeps a wait for each party, and a CompAck counts as
       expected only from a party still owed.
     - ``stash_double_compack`` (R repeats, then T repeats)
   * - BI and late jobs enter the snoop engine only in a cycle without a
       tracker job. Commits that start a snoop in every cycle hold a
       back-invalidation, with its line, its pending list and a full set,
       or a stash offer back for as long as the stream lasts.
     - serious
     - A side job that has waited ``SNOOP_WAIT_LIMIT`` cycles makes the
       arbiter skip one grant, and the empty slot frees a commit cycle at
       most seven cycles later. The wait bounds are under Progress bounds.
     - Side-wait phase of the ``snoop_engine`` unit test, which fails on
       the engine without the skip; skip requests in ``req_side``;
       ``replay_progress`` and ``arbiter_share`` proofs

Coverage closure
----------------

Two arms of the copy-back machine that coverage never took were worked
through the RTL to decide whether a legal case reaches them, before a test
was written for them or they were removed.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - A read finishes while the done reports of many trackers wait, and the
       reader's WriteBack, linked behind it, starts on the same tracker. Its
       clean CopyBack, or for a dirty line the memory port's take of the
       write, comes before the read's report is granted, so the copy-back
       machine must wait in DONE. No test took either of these two arms, so
       a fault in them would have gone unseen.
     - minor
     - Both arms are reachable with legal stimulus, so they stay, and a test
       now takes them. No fault was found in them.
     - ``done_wait_writeback``; its coverage run on seed 1 enters DONE 12
       times from the CopyBack wait and 8 times from the memory port wait

Release review
--------------

Before release 1.0 we looked for checks that could not fail and for logic
that no test reaches, and read the changes for the side-job wait bound and
the file splits against the interface.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - ``make pnr-equiv/UNIT`` printed FAIL for a netlist that was not
       proved and still exited 0, as did a layout run whose synthesis or
       flow failed, so a script that reads the exit status passes them.
     - serious
     - Every layout and equivalence run exits non-zero on any result but a
       pass. ``pnr`` and ``pnr-equiv`` try every unit and fail if one did.
     - A copy of the routed ``rb_arbiter`` netlist with one AND2 cell
       changed to OR2 was found not equivalent and the run exited 2
   * - The fault campaign counted a unit test stopped by the wall-clock
       limit as a kill.
     - serious
     - A stopped unit test records TIMEOUT, and the campaign counts that
       row as not run, which fails it.
     - ``make test-unit/regs TEST_TIMEOUT=3`` records TIMEOUT
   * - Synthesis passed with a negative estimate, so a unit that missed the
       clock by the sign-off figure of synthesis was only printed.
     - minor
     - ``make synth`` and ``make synth-units`` fail when an estimate is
       below zero. The bare-netlist slack is given for information.
     - ``make synth-units`` of the release
   * - The first check of the skipped grant restated the grant logic, and
       the proofs of the replay bound assumed a spacing of skip requests
       that no simulation checked.
     - minor
     - ``SkipEmptiesSlot`` checks the arbiter's output after a skip,
       ``NoSkipNoLoss`` that no other grant is lost, and ``SkipGap`` the
       spacing that the proofs assume.
     - Every simulation with the arbiter, ``snoop_storm`` among them
   * - The stashing model sent a declined write stash's B after the decline
       replay, where the slice sends it once memory has taken the write, so
       the model did not check the order that is built.
     - minor
     - The model sends B when memory takes the line and checks that only
       the replay is left. The interface now says the B is sent then.
     - ``make model``; copies of the model that send B with the offer, or
       decide a request before the replay, fail
   * - The pick above the group's pointer in ``rb_io_pick`` counted zero in
       coverage although every such pick runs it.
     - minor
     - The coverage build places the counter of an ``if`` arm that returns
       from a function after the jump, so it never counts. The line is
       excluded with that reason.
     - ``make coverage-unit/io_port``, whose function counts show the arm
       run 1,553 times

Filter scrubber
---------------

The scrubber changes the architecture, so its plan was reviewed in the same
way before its RTL was written. The review found one serious fault and four
minor ones, and every row below was taken into the plan. Tests named
``scrub_*`` and ``filter_hit_scrub`` run at the top level, and
``scrub_stage_hazards`` is a case of the ``filter`` unit test.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With one pending scrub and no count, a filter-hit stream with a
       request in every cycle made each scrub wait its full 64 cycles, and
       the raises at 16, 32 and 48 cycles were lost. At an interval of 16 a
       pass of 2048 sets took 131,072 to 163,840 cycles instead of 32,832.
     - serious
     - A count of owed scrubs that saturates at 2. A scrub issues in any
       free slot while one is owed, and ahead of new traffic once two are
       owed or the oldest has waited 64 cycles.
     - ``scrub_pass_time@ways16``, saturated and idle, against
       ``FILTER_SETS`` × E + 64; ``filter_hit_scrub``
   * - A scrub and a request read the same RAM row in adjacent cycles, and
       both log its error.
     - minor
     - The logging rule is stated for every operation. Only the one that
       decoded the RAM row and decided on it logs, and one that decides on
       a forwarded or overlaid row logs nothing. A scrub that writes nothing
       is not a forwarding source.
     - ``scrub_adjacent_read``; ``scrub_stage_hazards``; pipeline model
   * - A scrub finds an uncorrectable way in a set with a way-wait tracker,
       and nothing says whether the way it frees wakes the tracker.
     - minor
     - The way is a freed way and wakes the set's way-wait trackers by the
       rule for a tracker that frees.
     - ``scrub_way_wait``
   * - ``INTERVAL`` lowered in mid-count took effect only after the old
       count ran out, and a scrub owed at a disable skipped its set.
     - minor
     - A write of ``INTERVAL`` reloads the down-counter, the pointer
       advances only when a scrub issues, and a disable drops the owed
       scrubs.
     - ``scrub_interval_change``, ``scrub_disable``
   * - An armed ECC injection lands on a scrub's corrective write instead of
       the request's write that a test aimed at.
     - minor
     - No change. The injection corrupts the next RAM write of its row,
       whatever its source. Tests that inject aim at rows that the scrubber
       will not write first, or keep it disabled.
     - ``scrub_single_bit`` and ``scrub_double_bit``, which inject with the
       scrubber disabled; ``ecc_inject``, which keeps it at reset

Memory bandwidth regulators
---------------------------

The regulators change the architecture, so their plan was reviewed in the
same way before their RTL was written. The review found five serious
faults, and every row below was taken into the plan. Tests named
``regulate_*`` run at the top level.

The specification then departed from the reviewed plan in two places. A
partition's agents get no shared credit while its gate is closed, and B's
figure beside a partition throttled at 1/8 line per cycle is reported, not
checked. The specification was therefore reviewed again in the same way,
with cases worked by hand from its documents. That second review gives the
last six rows. It found one serious fault and four minor ones, all taken
into the specification, and one case that showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With caps at reset and partition A throttled, A's entries waited
       long, and every freed shared credit went round robin to A's 24
       agents among the other requesters. Within a few hundred cycles A held
       the pool, and another partition's I/O port got about one credit in
       33.
     - serious
     - While a tracker of a partition waits on its regulator, the ingress
       grants the partition no shared credit, as the arbiter issues none of
       its new requests. Its agents, which keep their reserved credits, also
       get none while its gate is closed, so the few cycles between two
       waits give them nothing.
     - ``regulate_io_credit``
   * - A request of partition C for line X chained behind A's queued
       request for X, 200 deep in A's queue, which drains at A's rate. C
       waited about 1,600 cycles at 1/8 line per cycle and far longer at
       1/256, where the plan claimed a wait of one transaction.
     - serious
     - No change of mechanism. Arrival order across partitions stands. The
       specification states the wait, the lines that A's queued requests
       ahead charge over A's rate, and A's cap as the register that bounds
       it.
     - ``regulate_same_line``, which measures the wait against that figure
   * - Trackers bind B, not the memory port. B alone reaches 128 / 145 =
       0.88 lines per cycle, and A at 1/8 holds about 20 trackers, which
       leaves B about 0.74, 84 % of its figure alone. The test's 90 % for B
       could not be met.
     - serious
     - B's 90 % figure is set at 1/32, where A holds about 7 trackers. At
       1/8, A's figures are checked and B's is reported beside the tracker
       budget. The specification states that a regulator frees memory
       bandwidth, not trackers.
     - ``regulate``
   * - With a BURST of 0 the level never reached one line, so every read
       and write of the partition, its copy-backs included, waited forever
       and held their lines and ways. With a BURST of 1 at 1/8, the tokens
       gained while the gate reopened were lost, and A moved 89 % of its
       rate.
     - serious
     - A BURST below 32 lines acts as 32, which holds what the level gains
       in the 10-cycle reopening loop at the highest rate. A RATE of 0 acts
       as 1/256 line per cycle.
     - ``regulate_zero``; ``regulate_writeback``, in which the copy-backs
       of a throttled partition complete; ``regulate``, which needs 95 % of
       the rate; the ``regulator`` unit test at ``BURST`` 0 and 1 and
       ``RATE`` 0
   * - Charged and refilled while disabled, an unregulated stream drove the
       level to about -9,500 lines in 20,000 cycles, and an enable then
       blocked the partition for about 76,000 cycles. A longer run would
       wrap it.
     - serious
     - While a regulator is disabled its level stays at BURST and nothing is
       charged. The level has a floor of -32 lines.
     - ``regulate_change``, with an enable after 20,000 cycles of a disabled
       stream; ``regulate_writeback``, whose back-invalidation writes take
       the level to the floor; ``regulate_reset``; the target tests, which
       run with every regulator disabled; the ``regulator`` unit test and
       proof
   * - Second review. A (agents 0 to 23) is throttled at 1/256 line per
       cycle and sends AtomicAdds to distinct idle lines, and agent 24 of B
       sends one AtomicAdd to its own line Y. After A's last waiting
       tracker is picked in cycle g, the arbiter issues up to eight of A's
       Atomics from g + 3, and they start from g + 9. Each asks for its
       memory read and an operand slot at once, so A holds all eight slots
       before g + 20. A slot frees only after the Atomic's read and then its
       write have passed A's gate, and the write needs a later opening,
       about 512 cycles after the read's. B's Atomic waits about 1,000
       cycles for a slot, about 130 at 1/32, and none with A's regulator
       disabled.
     - serious
     - While its partition's regulator is enabled, an Atomic asks for a slot
       only after its lines have been charged at one gated pick. That is
       its read grant, which pays the read and the write, or a charge-only
       pick that pays the write alone when dirty snoop data makes the read
       unnecessary. Its write then passes the gate.
       One pick can now charge two lines, so the trackers' charges can take
       the level to -5 lines, and the guarantee's constant is 5 (3 for a
       partition that sends no Atomic). The collision table has a row for
       operand slots.
     - ``regulate_atomic``; the ``regulator_guarantee`` proof, with up to
       three tracker lines in a cycle
   * - Second review. The same-line bound left out two parts of the wait: a
       level that back-invalidation writes had lowered before Q arrived,
       and A's trackers already waiting at the gate. In the second phase of
       ``regulate_writeback`` at 1/32 line per cycle, with P and Q added,
       the stated formula gives 128 cycles and the wait is about 1,250.
     - minor
     - The wait is stated as (n + w - ℓ + v) × 256 / R, where ℓ is A's
       level in lines when Q arrives (-32 or above, and without
       back-invalidation writes -5 or above, -3 for a partition that sends
       no Atomic) and w counts the lines of A's trackers still waiting for
       a memory grant. The gate bound becomes (1 - ℓ + v) × 256 / R from
       the start of the wait.
     - ``regulate_same_line``, second case
   * - Second review. A single ``BW_CTRL`` write that enables the regulator
       and changes ``BURST`` gives no full bucket, because in the access
       cycle the level is loaded with 256 times the old ``BURST``.
     - minor
     - In the cycle an enabling write takes effect, the level is loaded
       with 256 times the new ``BURST`` before that cycle's gain and
       charges, and the specification says so.
     - ``regulate_change``, whose enable raises ``BURST`` from 32 to 64 in
       the same write; the ``regulator`` unit test
   * - Second review. The 19-bit level overflows in the sum. At a ``BURST``
       of 1023 and a ``RATE`` of 256, level + R is 262,144 and wraps.
     - minor
     - The sum is formed in 20 bits before the limits, and the
       specification says so.
     - ``LargestBurstAtTopRate`` in ``regulate_change``, with ``BURST``
       1023 and ``RATE`` 512; the ``regulator`` unit test at ``BURST`` 1023
       with ``RATE`` 256, 512 and 1023
   * - Second review. A throttled partition keeps the shared credits it
       held when its gate first closed. If it held the pool, the I/O ports
       of other partitions, which have no reserved credits, are starved for
       up to about (96 + 128) × 256 cycles at 1/256 line per cycle.
     - minor
     - No change of mechanism. The specification states the release time,
       about (4 × agents + ``CAP``) × 256 / R, and names the
       partition's cap as the register that bounds it.
     - ``regulate_io_credit``, second run, in which the port starts only
       after A holds the pool
   * - Second review. B's figure beside A at 1/8 line per cycle is reported
       and never checked.
     - no fault
     - No change. The trackers, not the memory port, bind B at that rate,
       and the only figure to check it against would be derived from the
       design's own tracker holding, not from the requirements or a model.
     - ``regulate``, third run, which prints B's lines beside the tracker
       budget
