Verification
============

The slice is verified at two levels. The hardest units have SystemVerilog
testbenches of their own, and the whole slice runs in a C++ harness against
32 caching-agent models, an AXI4 memory model, four AXI4 I/O masters and a
transaction-level reference model written from the interface specification.
Cover points bound into the RTL show that the tests reach the cases the
requirements name. Murphi models check the protocol and the filter pipeline,
proofs check the properties that simulation misses most easily, and planted
faults show that the tests catch real bugs.

Every test, unit or top-level, is self-checking and runs on a fixed seed in
``make test``. Top-level tests run on the default build unless their name
carries a build (``NAME@BUILD``). Expected values come from the reference
model or from the test's own reading of the specification, never from the
RTL.

Testbenches
-----------

Unit tests
^^^^^^^^^^

Each unit test compiles ``dv/NAME/tb.f`` with top ``tb_rb_NAME`` and starts
the listed modules from random two-state values.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``ram``
     - RAM wrappers: read data, write-then-read, idle cycles.
   * - ``mem_side``
     - Memory port, data buffer, mesh inbound and egress: random traffic,
       writes held off before reads of the same line, memory errors, a
       failed read and a failed write taken zero to four cycles apart in
       either order (each logged once), the read limit, link credits on
       every outbound channel and overflow, and the stash fields of
       StashDone, offers, forwards and SnpResps compared bit for bit through
       the egress and the mesh input.
   * - ``req_side``
     - Ingress, request buffer and arbiter: random traffic, weighted round
       robin, replay first, same-line order across partitions, commit races,
       credit overflow, wrong slice, caps and remap, tracker pressure,
       handover and victim list moves, reset in mid-traffic, and a LINK to a
       handover tracker in the cycle its list moves there, directed and in
       random traffic. StashOnce targets of the build and beyond it, a bad
       target hidden by a failed credit or slice check, write-stash codes
       refused on the mesh, and stashes in random traffic. Skip requests
       from a snoop-engine model at random, each of which must cost exactly
       one grant. The hold is asserted in reset, as the filter's is, and
       once it lasts from reset until requests have queued, so that the
       first cycle without a hold must grant. The scrubber runs beside the
       arbiter against a model of its owed scrubs, pointer and passes, and
       the scrub grant is checked in every cycle: passes idle at an
       ``INTERVAL`` of 0 and 100 and under a saturated stream at 16 against
       ``FILTER_SETS`` × E + 64, a reset in mid-pass, random traffic,
       forced scrubs behind replays, skipped grants and a hold, ``INTERVAL``
       lowered and raised in mid-count, and a disable with a scrub owed.
       The regulator flags: a partition with its wait flag set gets no new
       grant while its replays and retries go on, and is granted again in
       the first eligible cycle after the flag clears. No shared credit goes
       to the agents of a partition whose wait flag is set or whose gate is
       closed, or to an I/O port of a partition whose wait flag is set,
       while the agents' reserved credits keep coming back. REQ flits sent
       without a link credit during the sweep, while all 16 credits are
       owed, into a full buffer and into a place freed but not yet
       credited, two of them in a row beside the flit errors of the
       buffered requests: each is dropped and logged, and exactly 16
       credits come back.
   * - ``filter``
     - Filter pipeline against a row model: sweep and first access, random
       decisions, same-set hazards, single and double ECC errors, a full write
       queue, way-wait and BI-wait parking, reset in mid-traffic, and
       requests to one line at every owner forwarding distance. Every row of
       the stash tables accepted and then declined with its replay, each
       drop reason alone, stashes into full sets, a decline replay that
       misses after an uncorrectable error, and stashes in random traffic
       with map and ``STASH_CROSS`` writes. ``scrub_stage_hazards``: a scrub
       with a same-set request at every distance from one to five stages
       ahead and behind it, on a clean row, a corrected and an uncorrectable
       one, and with scrubs held by a full write queue.
   * - ``regs``
     - Register file: reset values and decode, access types, partition set-up,
       interrupt latency and W1C, simultaneous errors, a read error and a
       write error in one cycle on an empty log, clear races, ECC
       injection, counters under traffic and at wrap, reset under traffic,
       ``STASH_CROSS``, the stash counters against a model under random
       events and at wrap, two drops in one cycle, and code 11. The scrubber
       registers: reset values, ``INTERVAL`` below 16 read back as written,
       the interval write strobe, the read-only ``SCRUB_SET`` and
       ``SCRUB_PASSES``, a scrub's error with ``INFO`` bit 24, and writes in
       the first cycle after reset. The regulator registers: ``BW_CTRL``
       reset values, fields read back as written at both ends of their range,
       unused bits, the output in the cycle after the access phase, and the
       line and throttle counters read through from the regulators.
   * - ``regulator``
     - The eight token buckets against a model of the level, gate, wait flag
       and counters, checked every cycle: a gate closing and reopening at
       ``RATE`` 8, ``RATE`` 0 and values above 512, ``BURST`` 0, 1 and 1023
       with ``RATE`` 512 (no wrap), back-invalidation writes down to the
       floor, every field changed while charges come and trackers wait, an
       enable that changes ``BURST``, random charges and fields, the counters
       at wrap, and reset in mid-traffic with an enable in the first cycle
       after it. In the pick phases a line is charged only after a cycle with
       the gate open, and every window of unchanged fields is held to
       B + W × R / 256 + 5 lines.
   * - ``tracker``
     - Tracker array with a decision model: random transactions,
       write-then-read, handoff chains, the drain race, parking, a scrub
       free waking the way-wait trackers of its own set only, BI handover,
       the tracker pool, unexpected answers, I/O transactions. The regulator
       gates and enables are driven directly. Reads and writes are held by
       a gate closed from the start and by one that closes while the
       scheduler is picking, in which flagged read groups lose every
       request. The partition's waiting output must drop in the cycle after
       the last grant and at once after a disable. Atomics on I and on O or
       U, with and without dirty snoop data and with a failed read, must
       ask for a slot only after their lines are paid while enabled and at
       once while disabled, pay two lines at one read grant or one at a
       charge-only grant that never reaches the memory port, and write past
       a closed gate. In every test the lines charged to each partition
       must come no later than the port accesses and match them once the
       traffic drains. Many trackers finish in one cycle so that their done
       reports queue while hand-offs and new requests of other partitions
       take the same trackers, and every done report must name the
       partition of the request that finished.
   * - ``snoop_engine``
     - Snoop fan-out and answer counting: latency, two transactions finishing
       together, long streams, late jobs beside BI jobs, offers answered,
       accepted and declined, stash forwards retired by T's CompAck, and data
       or a failed answer to an offer refused. The testbench models the
       arbiter and the filter stages from A0 to F5, so a skip request frees
       the commit slot seven cycles later, or later under a hold. A last
       phase puts a tracker job in every full slot while BI jobs, late jobs
       and then both wait, without and then with random holds, and every
       side job must enter within the bound of the interface specification.
       In every cycle out of reset, ``skip_grant`` must be high exactly in
       the cycle in which the unbroken wait of side jobs reaches
       ``SNOOP_WAIT_LIMIT`` cycles.
   * - ``atomic_alu``
     - Every operation and size at every offset, edge operand pairs, random
       operands.
   * - ``atomic``
     - Operand slots and ALU sequencing: the slot limit, a sweep of
       operations, stalled writes.
   * - ``io_port``
     - One I/O port against an AXI master model: first access after reset and
       random bursts, a third of the writes with a stash request, some to
       targets beyond the build, directed AWUSER cases at both ends of the
       target range, and stash bursts that cross lines, wrap or stream.
   * - ``bi_engine``
     - Back-invalidation entries: random victims, concurrent entries, LINKs
       late in the drain window, reset in mid-traffic. Every write is charged
       in the cycle the port takes it, to the partition of the commit that
       chose its victim, and a gifted way to the parked tracker's partition
       rather than the giver's.

Top-level harness
^^^^^^^^^^^^^^^^^

The harness (``dv/top``) is built with the simulator as ``make harness`` and
runs one test per call. Agents keep their own MOESI state, evict and write
back at random and answer snoops from their writeback buffers. The mesh model
adds latency, random delay and withheld link credits where a test asks for a
congested mesh. The memory model has random latency and backpressure on
every AXI channel and can return errors. A test can add a stand-in home of
another slice, which offers agents stashes of its own lines and takes their
answers to those offers, as a mesh routes an answer to the home that sent the
snoop.

The reference model is told of every request, answer, snoop, memory access
and agent state change, and checks the following:

* Every credited request completes exactly once, with the answer kind, grant
  and data that the decision table gives for the filter entry at its
  decision, and requests to one line complete in arrival order.
* Every snoop goes to the targets that the decision table names, with the
  right kind and HTID, and no snoop reaches an agent with an open transaction
  on the line except for its own Atomic.
* Data returned to an agent or an I/O master equals the golden memory,
  including merged partial writes and the results of atomics.
* The three invariants hold over every line after every cycle: one writer or
  many readers, every held line has its bit in the filter or a live tracker,
  and nothing completes twice.
* Credits are conserved every cycle: the shared pool, unused and in-flight
  shared credits and shared entries add up to ``SHARED_POOL``, and each
  agent's reserved credits to four.
* A stash is decided on the entry that the reference holds at its
  decision, with the drop rules and the partition check read from the
  registers the model has seen written. R's state changes only by the
  stash's snoops, T gets the grant and data of the table, and a decline
  leaves the entry and memory as the specification gives them. Tests that
  check the stash counters compare them with the model's own count.
* Scrubs are not modeled, because they change no coherence state. The
  scrubber tests check the error log, ``SCRUB_SET`` and ``SCRUB_PASSES``
  against their own reading of the specification.
* The regulators are not modeled either, because they change only when
  transactions move, never their outcome or order. The regulator tests
  check lines, counters and waits against their own reading of the
  specification.
* No request waits longer than an age limit (20,000 cycles by default), and
  the harness fails if no completion happens for 4,000 cycles while requests
  wait.

A test ends with a drain, after which every agent returns its shared credits
and the pool must be whole.

Test plan
---------

The table gives, for each part of the interface specification, the tests
that exercise it and the cover points that show its cases were reached. Cover
points are named by their label in ``dv/cover`` and grouped by the bind
module that holds them.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Feature
     - Tests
     - Cover points
   * - Builds and parameters
     - ``random_main`` on every build; ``layout@BUILD`` checks the flit layout
       of the C++ models against the package on every build
     - none
   * - Address map
     - ``wrong_slice``; ``io_refusals``; ``req_side``
     - ``LoggedWrongSlice``, ``IoReadRefusedForSlice``,
       ``IoWriteRefusedForSlice``
   * - Mesh channels and link credits
     - ``random_main`` and ``random_shared`` with a congested mesh;
       ``link_credit_error``, ``req_link_overrun``,
       ``req_link_no_credit`` (also on trackers32_ways8); ``mem_side``
     - ``LoggedLinkCredit``, ``ReqFlitPastLinkCredit``,
       ``ReqDroppedInSweep``, ``ReqDroppedWithRoom``, ``ReqDroppedWhenFull``
   * - Request credits, partitions and caps
     - ``credit_overflow``, ``reserved_overflow``, ``bad_credit_return``,
       ``remap``, ``partitions``, ``partition_caps``, ``io_credit_wait``;
       ``req_side``
     - ``ReservedCreditsAllInUse``, ``SharedPoolEmpty``,
       ``Partition0AtCap`` to ``Partition7AtCap``, ``LoggedCredit``
   * - Filter states and decisions
     - ``random_main``, ``random_shared``, ``stale_hit``, ``filter_hit``,
       ``upgrade_race``, ``upgrade_sole_sharer``, ``atomics``,
       ``io_coherent``, ``io_full_held``, ``io_read_dropped_owner``,
       ``victim_writeback``, ``victim_request``; ``filter``, ``tracker``
     - ``ReadSharedOnI`` to ``WriteUniquePtlOnU``, one per request type and
       filter state at the decision, 35 in all, and ``UpgradeWithoutSnoop``
   * - Allocation and back-invalidation
     - ``full_sets`` (three more seeds, and on trackers32, ways8 and ways16),
       ``hot_set``, ``way_wait_wake``, ``drain_free_way``,
       ``victim_request``, ``victim_writeback``,
       ``full_filter@trackers32_ways8``, ``evict_stream@ways8``;
       ``bi_engine``, ``filter``, ``tracker``
     - ``SetWithEveryWayLive``, ``ParkedOnFullSet``,
       ``ParkedOnFullSetWoken``, ``WokenWithGiftedWay``,
       ``ParkedForBackInvalidation``, ``VictimBackInvalidated``,
       ``BackInvalidationHandsListOver``
   * - Snoop answers and direct transfer
     - ``random_shared``, ``filter_hit``, ``hot_line``, ``io_coherent``,
       ``io_full_held``, ``read_once_store``, ``io_read_dropped_owner``,
       ``stray_answers``, ``reset_snoop``; ``snoop_engine``
     - ``SharedFwdServed``, ``SharedFwdFailed``, ``UniqueFwdServed``,
       ``UniqueFwdFailed``, and with and without data for each of
       ``Once``, ``Unique`` and ``UniqueData``
   * - Atomics
     - ``atomics``, ``atomic_hot``, ``atomic_counter``, ``atomic_owner``,
       ``atomic_writeback``, ``atomic_self_snoop``, ``atomic_read_error``,
       ``bad_atomic``; ``atomic_alu``, ``atomic``
     - ``AddOf8Bits`` to ``CompareAndSwapOf64Bits`` (every operation at every
       size), ``CompareAndSwapMatches``, ``CompareAndSwapMisses``,
       ``LoggedBadAtomic``
   * - Memory port
     - ``writeback_read``, ``read_error``, ``write_error``, ``miss_stream``,
       ``drain_writeback``; ``mem_side``
     - ``LoggedMemoryRead``, ``LoggedMemoryWrite``
   * - I/O ports
     - ``io_coherent``, ``io_partial_owned``, ``io_full_held``,
       ``io_id_order``, ``io_refusals``, ``io_credit_wait``, ``io_reset``,
       ``read_once_store``, ``io_stream``, ``io_write_stream``; ``io_port``
     - ``IoPartialWriteMeetsDirtyCopy``, ``IoFullWriteMeetsDirtyCopy``,
       ``ReadOnceMeetsDirtyCopy``, a read and a write point for each refusal
       reason (``IoReadRefusedForBurstType`` and so on), ``LoggedIo``
   * - Ordering and collisions
     - ``partition_order``, ``hot_line``, ``writeback_snoop``,
       ``upgrade_race``, ``upgrade_lost_copy``, ``victim_writeback``,
       ``io_partial_owned``, ``atomic_hot``, ``writeback_read``,
       ``line_reuse``, ``drain_link``, ``drain_writeback``, ``done_burst``,
       ``done_wait``, ``done_wait_atomic``, ``done_wait_io``,
       ``done_wait_writeback``; ``req_side``
     - ``WritebackCrossesSharedSnoop``,
       ``WritebackCrossesInvalidatingSnoop``,
       ``WritebackCrossesBackInvalidation``,
       ``WriteBackAfterCopySnoopedAway``, ``UpgradeCopyInvalidatedInFlight``,
       ``UpgradeCopyBackInvalidatedInFlight``, ``UpgradeServedAsReadUnique``,
       ``ReplayAheadOfNewTraffic``, ``RetryAheadOfNewTraffic``
   * - Filter pipeline hazards
     - ``same_bank``, ``same_set_commit``, ``filter_hit``, ``stale_hit``,
       ``ecc_inject``; ``filter``
     - ``RowFromF5IntoF2``, ``RowFromHistoryIntoF2``, ``RowFromF5IntoF3``,
       ``OwnerFromOlderDecision``, ``SameSetOneAhead``, ``SameLineOneAhead``,
       ``HitWayEvictedOneAhead``, and in the write queue
       ``QueuedRowOverlaysRead``, ``SameSetRowsMerged``,
       ``MergeIntoDrainingRow``, ``DrainWaitsForBankRead``,
       ``SeveralBanksDrainAtOnce``, ``QueueFull``, ``QueueFullHoldsPipeline``
   * - Stashing
     - The stash tests below, ``random_stash`` on four builds; ``filter``,
       ``snoop_engine``, ``io_port``, ``regs``
     - ``StashOnceSharedOnI`` to ``WriteUniquePtlStashOnU``, one per stash
       request and filter state when offered, the drop points of
       ``rb_cover_stash_decide``, the decline points of
       ``rb_cover_stash_filter``, and the stash machine points (see Stash
       tests)
   * - Filter scrubber
     - The scrubber tests below; ``scrub_stage_hazards`` in ``filter``
     - ``ScrubFoundCorrected``, ``ScrubFoundFatal``,
       ``ScrubForcedAheadOfTraffic``, ``ScrubDecidedOnForwardedRow``,
       ``ScrubHeldByFullQueue``, ``ScrubPassWrapped``
   * - Memory bandwidth regulators
     - The regulator tests below; the target tests, which run with every
       regulator disabled; ``regulator``, ``regs``; proofs ``regulator`` and
       ``regulator_guarantee``
     - ``RegulatorGateCloses``, ``RegulatorHoldsRead``,
       ``RegulatorHoldsWrite``, ``RegulatorHoldsNewRequests``,
       ``RegulatorStopsSharedGrant``, ``RegulatorLevelAtFloor``,
       ``BackInvalidationTakesLevelBelowZero``,
       ``RegulatorEnabledUnderTraffic``, ``RegulatorDisabledWhileWaiting``,
       ``RateChangedWhileWaiting``, ``BurstChangedWhileWaiting``,
       ``BurstCutsLevel``, ``EnableChangesBurst``,
       ``LargestBurstAtTopRate``, ``RegulatorPaysAtomic``,
       ``RegulatorChargeOnlyPick``
   * - Reset
     - ``random_init``, ``first_access``, ``reset_traffic``, ``reset_snoop``,
       ``io_reset``, ``stash_reset``, ``scrub_reset``, ``regulate_reset``;
       a reset case in most unit tests
     - none
   * - Registers
     - ``counters``, ``remap``, ``ecc_inject``, ``partitions``,
       ``stash_counters``, ``stash_cross_partition``,
       ``scrub_interval_change``, ``scrub_disable``, ``regulate_change``,
       ``completions_partition``, ``mem_error_same_cycle``; ``regs``
     - none beyond the error log points and the regulator points
   * - Errors
     - ``read_error``, ``write_error``, ``credit_overflow``, ``wrong_slice``,
       ``link_credit_error``, ``req_link_overrun``, ``stray_answers``,
       ``bad_atomic``, ``ecc_inject``, ``io_refusals``, ``bad_credit_return``,
       ``stash_bad_target``, ``stash_read_error``, ``req_link_no_credit``,
       ``mem_error_same_cycle``
     - ``LoggedEccCorrected`` to ``LoggedBadStash``, one per error code,
       ``CorrectedErrorUnderSameSetUpdate``, ``UncorrectableError``
   * - Performance targets
     - ``filter_hit``, ``filter_hit_scrub``, ``miss_stream``, ``hot_line``,
       ``partitions``, ``partition_conflict``, ``evict_stream@ways8``,
       ``stale_hit``, ``scrub_pass_time@ways16``;
       ``io_stash_stream`` reports an informative rate
     - none

Three of these tests aim at one rule each:

* ``req_link_no_credit`` offers a flit with no link credit on REQ, RSP in
  and DAT in during the filter sweep, and a REQ flit in the first cycle of
  the credit return while all 16 credits are still owed. Each flit must be
  dropped and logged as ``ERR_LINK_CREDIT`` with its channel bit, no request
  is taken, and each inbound channel returns 16 credits plus one per flit
  sent against a credit. Normal traffic then runs and drains.
* ``mem_error_same_cycle`` has the memory model hold the R of a ReadShared
  miss and the B of a WriteBack, both with SLVERR, and hand them over in one
  cycle and 1 to 4 cycles apart in either order. Both errors must count and
  set their pending bits, the one-cycle case must show ``ERR_MEM_READ`` with
  the reader's HTID in ``ERR_FIRST`` and ``ERR_INFO``, and the reader gets
  poisoned CompData. It runs on the default and trackers32_ways8 builds.
* ``completions_partition`` maps agent a to partition a mod 8 and the I/O
  ports to the odd partitions. For 4,000 cycles all agents share 400 lines
  in 200 sets with reserved credits only (ReadShared, then a WriteBack or
  Evict of lines they read), memory answers in 50 to 400 cycles and each
  port keeps four single-line bursts open. Once all have finished,
  ``COMPLETIONS`` of every partition must equal the requests the testbench
  counted for it.

Corner cases of the requirements
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Tests
     - Cover points
   * - A writeback crossing a snoop
     - ``writeback_snoop``, ``random_shared``, ``atomic_writeback``,
       ``victim_writeback``, ``full_sets``, ``reset_snoop``
     - ``WritebackCrossesSharedSnoop``,
       ``WritebackCrossesInvalidatingSnoop``,
       ``WritebackCrossesBackInvalidation``,
       ``WriteBackAfterCopySnoopedAway``
   * - An upgrade from a sharer whose copy is invalidated in flight
     - ``upgrade_race``, ``upgrade_lost_copy``, ``random_shared``,
       ``victim_request``, ``full_sets``
     - ``UpgradeCopyInvalidatedInFlight``,
       ``UpgradeCopyBackInvalidatedInFlight``, ``UpgradeServedAsReadUnique``
   * - A set whose 16 ways all have live trackers, with a request parked on
       it and woken
     - ``hot_set``, ``full_sets``, ``partition_conflict``,
       ``way_wait_wake``
     - ``SetWithEveryWayLive``, ``ParkedOnFullSet``, ``ParkedOnFullSetWoken``,
       ``WokenWithGiftedWay``
   * - An I/O partial write to a line dirty in a cluster
     - ``io_partial_owned``, ``io_coherent``, ``io_id_order``
     - ``IoPartialWriteMeetsDirtyCopy``, ``WriteUniquePtlOnU``,
       ``WriteUniquePtlOnO``
   * - A corrected single-bit error under back-to-back same-set updates
     - ``ecc_inject``
     - ``CorrectedErrorUnderSameSetUpdate``, ``LoggedEccCorrected``

Stash tests
^^^^^^^^^^^

The directed stash tests run on the default build with a plain mesh and a
fixed memory latency of 20 cycles, unless the table says otherwise. The
target answers an offer by the agent rules, or always accepts or always
declines where the case needs it. Most of the tests also check that the
stash counters of their partitions step exactly as the case requires.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case and expected outcome
   * - ``stash_decline_upgrade``
     - Two agents share a line and an I/O write stash, full or partial,
       names one of them (T). T sends CleanUnique when the stash's SnpUnique
       reaches it and declines the offer. The upgrade is served as a
       ReadUnique with CompData(E) holding the I/O data, and memory holds
       the I/O data.
   * - ``stash_decline_dirty_owner``
     - Q and T share a line. Q upgrades and stores, a StashOnceShared to T
       follows, and T's CleanUnique waits behind it. T declines, no forward
       is sent, and T's upgrade is forwarded by Q in M with Q's data. Memory
       is not written.
   * - ``stash_open_offers``
     - Four stashes name one T while T's snoops are held, so four offers are
       open under four HTIDs. Every line is placed in E with its data.
   * - ``stash_two_slices``
     - A StashOnceShared, a StashOnceUnique and a write stash name T, and a
       stand-in home of another slice offers T lines with the same line
       numbers under the same HTIDs while the slice's offers are open. The
       foreign offers reach T behind the slice's (T's snoops held) or ahead
       of them. T accepts all six and ends with every line in its granted
       state and data. Each home gets only T's answers to its own offers,
       the counters step by three placed, and no error is logged.
   * - ``stash_forward_txn``
     - R and T have the same next ``txn_id``. T's own read waits on a
       1,500-cycle memory while R's StashOnceShared is forwarded to T by a
       holder in E, S or M. The forward names T and a ``txn_id`` other than
       R's.
   * - ``stash_write_slow_holder``, ``stash_write_stale_target``
     - T holds the line in E, or has dropped it silently. A write stash names
       T while T's snoops are held for 300 cycles. No offer leaves before T
       has answered its SnpUnique. T ends in M with the written line and
       memory is not written.
   * - ``stash_from_owner``
     - R holds M and stashes shared or unique, and T accepts or declines. R
       changes state only by the stash's snoops (O after a forward, M after
       a declined shared stash, I after a unique one), and the dirty data
       reaches T, or memory on a declined unique stash.
   * - ``stash_cross_partition``
     - R and T are in different partitions. R's StashOnceShared waits behind
       a read whose forward is held, and ``STASH_CROSS`` is cleared or set
       meanwhile. The stash follows the bit as the partition check samples it.
   * - ``stash_self_target``
     - Both StashOnce kinds name their requester, from I, S, E, O and M.
       StashDone only, no snoop, and no state changes.
   * - ``stash_read_error``
     - The memory read of a partial write stash fails. No offer is sent,
       memory holds the masked write, ``ERR_MEM_READ`` is logged once, and
       the stash counts as dropped.
   * - ``stash_unique_held_owner``
     - A2 holds M and A0's StashOnceUnique names A1 while A2's snoops are
       held. R's StashDone comes meanwhile and no offer leaves before A2's
       answer. A1 gets CompData(M) with A2's data, or on a decline memory
       gets it. Memory is not read.
   * - ``stash_write_held_owner``
     - A1 holds M and a write stash names A2 while A1's snoops are held. No
       offer leaves before A1's answer. A2 ends in M with the I/O bytes over
       A1's data, and memory is neither read nor written.
   * - ``stash_dropped_owner``
     - A1 holds M and sends a StashOnce naming itself, or an agent of another
       partition with ``STASH_CROSS`` clear. A1 keeps M, and a later read is
       forwarded by A1.
   * - ``stash_shared_owner_slow``
     - A1 holds M and stashes to A2 while A1's snoops are held, so the
       StashDone arrives first. A1 keeps M until the snoop, then ends in O
       (shared) or I (unique).
   * - ``stash_full_set``
     - Every way of a set holds a line. StashOnce of both kinds and full and
       partial write stashes to new lines of the set are dropped, with no
       snoop and no back-invalidation, and the writes reach memory. After an
       Evict frees a way, a stash takes it. Needs ``AGENTS`` of at least
       ``FILTER_WAYS`` + 3.
   * - ``stash_handoff_free_way``
     - Every way of a set holds a line in E (ways8 build). One holder sends
       Evict and keeps its CompAck back, and a StashOnceShared, a
       StashOnceUnique, a ReadShared or a ReadUnique for that line from
       another agent waits behind it. Once the Evict finishes, the stash is
       offered to T and placed in E, or the read gets E, in the freed way.
       No line of the set is back-invalidated and no stash is dropped.
   * - ``stash_double_compack``
     - A StashOnceShared from R is placed in T from I. R sends its CompAck
       twice while T's is held, and then T sends its own twice while R's is
       held. The copy is logged once as ``ERR_UNEXPECTED`` with its agent
       and HTID, and a ReadShared behind the stash gets no snoop until the
       held CompAck arrives. T ends in E, and the read is then forwarded by
       T.
   * - ``stash_bad_target``
     - StashOnce targets at ``AGENTS``, at ``AGENTS`` + 37 and at 511 get an
       error Comp, return the credit and log ``ERR_BAD_STASH`` with the
       ``INFO`` fields of the specification. Write bursts naming no agent
       are written plainly and logged once per burst, a burst with
       ``STASH`` clear logs nothing, and a refused one logs ``ERR_IO``
       only. The interrupt follows code 11 once it is enabled. Nothing is
       counted.
   * - ``stash_io_partial_dirty``
     - A partial write stash to a line in M or O. The I/O bytes are merged
       over the owner's data and go to T in M, or to memory as a full line
       on a decline. Memory is not read.
   * - ``stash_reset``
     - Three resets in the middle of a mix of stashes with held snoops, on a
       memory with random latency.
       ``STASH_CROSS`` and the counters read 0 after each, and stashes
       queued before the ports open are placed.
   * - ``stash_counters``
     - A known mix in four partitions: placed, declined, each drop reason,
       a bad target, write bursts with and without the cross bit and a
       failed partial write. Every counter matches, writes to the counters
       are ignored, and ``STASH_CROSS`` keeps only its eight bits.
   * - ``io_stash_stream``
     - One port streams 16-line write stashes of idle lines under four IDs
       against a 120-cycle memory. The rate is informative. The counters
       add up to one per line, and every line read back matches.
   * - ``random_stash``, on the default, agents8, ways8 and
       trackers32_ways8 builds
     - Agents in four partitions stash into each other among their own
       traffic, with the cross bit set for two partitions, and I/O bursts
       stash at random while the agents are quiet. One agent always
       declines and one always accepts. A last phase fills one set and
       stashes into it. Every drop reason, an accept and a decline must
       occur, and the counters must equal the model's.
   * - ``snoop_storm``, on the default and ways8 builds
     - Sixteen agents stream ReadShared and ReadUnique, with stores, over
       512 shared lines, so that nearly every decision snoops a clean or
       dirty holder. Four agents keep four filter sets full with lines of
       their own, so that every fill back-invalidates one holder. A feeder
       keeps 16 StashOnceShared and StashOnceUnique requests open from four
       agents to four targets, and the I/O ports send write-stash bursts of
       one to four lines to four other targets. The mesh is plain and the
       memory random. Over a window of 15,000 cycles, SNP must carry a
       flit in at least 0.6 of the cycles, and we need at least one
       back-invalidation snoop sent and answered and one offer per 50
       cycles, one placed stash per 100 cycles, and an answer for every
       fill except those still in the slice. No request may wait 4,000
       cycles for its completion, nor a StashOnce for its offer, nor a
       burst for its B. The figures are printed.

The stash machines carry cover points of their own in the RTL:

* ``rb_trk_stash``: ``c_forward_served``, ``c_forward_failed``,
  ``c_dirty_to_target``, ``c_memory_to_target`` (an accepted StashOnce whose
  CompData carries a line read from memory, after no forward or a failed
  one), ``c_dirty_declined`` and ``c_requester_acks_last``.
* ``rb_trk_io``: ``c_offer_accepted``, ``c_offer_accepted_merged`` and
  ``c_offer_declined_merged`` (a partial write stash whose I/O bytes were
  merged over dirty snoop data, accepted or declined),
  ``c_stash_read_failed`` and ``c_stash_line_read``.
* The snoop engine: ``SideJobsBothWait``.
* The arbiter: ``SkipTaken`` (a grant skipped for the snoop engine while a
  replay or a new request was due).

Scrubber tests
^^^^^^^^^^^^^^

The scrubber tests run on the default build unless their name gives
another, with a plain mesh and a fixed memory latency of 20 cycles. E is the
effective interval. With the slice otherwise idle a scrub issues when it is
raised, so a test can place requests around a scrub of a known set. Errors
are injected with the scrubber disabled, by arming ``ECC_INJECT`` and sending
one request to a line of the set, whose row write then carries the error.
No request reads that set afterwards unless the case says so. Each test
also checks that ``ERR_COUNT`` counts exactly the errors the case expects.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case and expected outcome
   * - ``scrub_single_bit``
     - A single-bit error is injected into one way of a set. The scrubber is
       enabled with ``INTERVAL`` 16 and runs two full passes. The first pass
       logs ``ERR_ECC_CORRECTED`` once, with the set, the way and ``INFO``
       bit 24. The second logs nothing. A request to the line afterwards is
       decided as the tables give and logs nothing. The first pass must end
       within ``FILTER_SETS`` × E + 64 cycles of the enable.
   * - ``scrub_double_bit``
     - As ``scrub_single_bit`` with a double-bit error. ``ERR_ECC_FATAL`` is
       logged once with bit 24 and the interrupt rises. The line's next
       request is served as a miss with one memory read and no snoop, while
       the holder keeps its copy, which the home no longer snoops. A second
       pass logs nothing.
   * - ``scrub_adjacent_read``
     - A single-bit error in a set, and a ReadShared to a line of the set
       timed so that its RAM read comes from 8 cycles before to 8 cycles
       after the scrub's, one round per cycle, with a new error injected
       for each round. Every round logs the error exactly once, with bit 24
       set exactly when the scrub read first, and a later read of the row
       logs nothing.
   * - ``scrub_way_wait``
     - Every way of a set holds a line whose transaction is kept open (its
       CompAck held), and two misses to the set park. The second one's row
       write carries a double-bit error in one way, because a parked miss
       writes its row. The scrubber finds the error and logs it once with
       bit 24, and both misses stay parked while the invalidated way's
       transaction lives. The held transactions are released one at a time,
       with the tracker of the invalidated way released first in one round
       and last in another. The older miss takes the freed way with no
       back-invalidation in the first round, and a victim after the first
       release in the second. Every request completes in arrival order.
   * - ``filter_hit_scrub``
     - The filter-hit target with the scrubber enabled and ``INTERVAL``
       written as 0, which acts as 16. At least 0.9 requests per cycle are
       accepted, and ``SCRUB_SET`` advances by the window over 16, within 3
       (two owed scrubs at either end and one raise of rounding).
   * - ``scrub_pass_time@ways16``
     - 64 sets. Idle at an ``INTERVAL`` of 16 and of 100, and under the
       saturated filter-hit stream at 16, the k-th wrap of ``SCRUB_PASSES``
       comes no later than k × 64 × E + 64 cycles after the enable, for k =
       1 to 3. The measured pass times are printed.
   * - ``scrub_interval_change``
     - On an idle slice, ``INTERVAL`` is lowered from 1,000 to 16 in
       mid-count, and the next scrub issues 16 cycles after the write takes
       effect instead of at the old count. It is raised from 16 to 1,000
       just after a scrub, and the next scrub issues 1,000 cycles after the
       write. A rewrite of the same value, in mid-count and just after a
       scrub, reloads the count, and a value of 5 reads back as 5 and acts
       as 16. Under one request every 8 cycles, each scrub issues within 16
       cycles of its raise instead of waiting to be forced. The test follows
       the scrubs by polling ``SCRUB_SET`` and allows 1 to 5 cycles from a
       raise to the read that sees it.
   * - ``scrub_disable``
     - Under a miss stream at an ``INTERVAL`` of 100, the scrubber is
       disabled while a scrub is owed and not yet issued. ``SCRUB_SET`` and
       ``SCRUB_PASSES`` keep their values, no scrub issues while disabled,
       and after the enable the next scrub reads the set that was owed, no
       earlier than the first raise. A scrub that had issued before the
       disable, on a set with an injected error, completes and logs it.
   * - ``scrub_reset``
     - Three resets in mid-pass with the scrubber enabled at 16 under
       traffic. After each, ``SCRUB_CTRL``, ``SCRUB_INTERVAL``,
       ``SCRUB_SET`` and ``SCRUB_PASSES`` read their reset values, and no
       scrub issues until an enable. The first access after each reset, in
       the first cycle out of reset, is the enable or a read of
       ``SCRUB_SET``, in turn. The first scrub after the sweep reads set 0.
       The first reset comes after a full pass, and an error planted ahead
       of the pointer before each reset is not found after it.

Regulator tests
^^^^^^^^^^^^^^^

The regulator tests run on the default build with L = 4 and t = 1 and a
memory that answers after 120 cycles without backpressure, unless the table
says otherwise. Partition A holds agents 0 to 23 and partition B agents 24
to 31. Weights and caps are at their reset values, and every regulator but
A's is disabled. Both partitions stream ReadShared misses to lines that fit
in the agents' caches and the filter, so nothing is evicted unless the case
says so.

R is the effective ``RATE`` and B the effective ``BURST`` of A. A window of
W cycles starts at least 1,000 cycles after the first request, and a
partition's lines in it are the growth of ``BW_READS`` and ``BW_WRITES``
between two reads at its ends. The guarantee of the interface
specification is then B + W × R / 256 + 3 lines for A's trackers, and
B + W × R / 256 + 5 in the runs in which A sends Atomics. Every
test also checks at its end that each line counter equals the reads and
writes that the memory model saw for the partition's transactions, and
that ``BW_THROTTLED`` of every disabled regulator is 0.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case and expected outcome
   * - ``regulate``
     - Three runs on one seed. In the first, B streams with A idle, which
       gives B's reference lines. In the second, A streams beside B with
       ``RATE`` 8 (1/32 line per cycle) and ``BURST`` at reset (32). Over
       10,000 cycles A moves at least 297 lines (95 % of W × R / 256) and
       at most 347 (the guarantee), and B moves at least 90 % of its
       reference. ``BW_THROTTLED`` of A steps. The third run uses ``RATE``
       32 (1/8). A moves at least 1,188 and at most 1,285 lines. B's lines
       are printed beside the tracker budget (128 - n) / T, where n is the
       trackers that A holds on average, from A's completions per cycle
       times their mean time after the request buffer (latency less
       ``WAIT`` / ``COMPLETIONS``), and T is B's mean time after the
       request buffer in the first run. B's figure is not checked at this
       rate, because A then holds about 20 trackers.
   * - ``regulate_change``
     - A streams with its regulator disabled for 20,000 cycles, and
       ``BW_THROTTLED`` of A stays 0. The regulator is then enabled with
       ``RATE`` 8 and ``BURST`` 64 in one write, which raises ``BURST``
       from 32, and in the next 5,000 cycles A moves at least 212 lines (the
       full bucket of 64 and 95 % of the rate) and at most 223. ``RATE``
       is raised to 32 while A waits, and A moves 594 to 692 lines in the
       next 5,000 cycles, then lowered to 8 again, with 149 to 223. ``BURST`` is raised to 200 while A waits, A's agents pause for
       10,000 cycles and resume, and A moves at least 190 and at most 234
       lines in the first 1,000 cycles. They pause again for 10,000 cycles,
       ``BURST`` is lowered to 40, and in the first 1,000 cycles after they
       resume A moves at least 40 and at most 74 lines. ``BURST`` 1023 and
       ``RATE`` 512 are then written, A's agents pause for 2,000 cycles so
       that the level reaches 1,023 lines, and in the 5,000 cycles after
       they resume ``BW_THROTTLED`` of A does not step. A asks for less
       than two lines per cycle, so only a wrapped level could close its
       gate. ``RATE`` 8 and ``BURST`` 40 are written again, and once
       ``BW_THROTTLED`` of A steps, the regulator is disabled while A's
       trackers wait. ``BW_THROTTLED`` of A no longer steps from 10 cycles
       after the write, and over the next 2,000 cycles A moves at least
       90 % of its lines per cycle in the first phase.
   * - ``regulate_writeback``
     - ``RATE`` 8. First A's agents take lines with ReadUnique, store to
       them and write them back, so that about half of A's lines are
       copy-back writes. Every WriteBack completes, and over 10,000 cycles
       A's reads and writes stay within the guarantee. Then B fills 8 sets
       with dirty lines, A idles for 3,000 cycles so that its level is back
       at B, and A sends 40 ReadShared misses into those sets at once. A's
       agents hold their CompAcks until every back-invalidation write has
       been seen, so that no miss of A completes and becomes a victim before
       the last of the 40 issues. Every victim is then a line of B chosen by
       A, so every back-invalidation write counts for A.
       Each reaches AW within 32 cycles of B's dirty SnpRespData, whatever
       A's level, and ``BW_WRITES`` of A grows by 40. The writes take the
       level to the floor (``RegulatorLevelAtFloor``). Every request
       completes in arrival order.
   * - ``regulate_zero``
     - B is idle. A's agents take 8 lines in M with the regulator
       disabled. A's ``BW_CTRL`` is then written with ``ENABLE`` alone, so
       ``RATE`` and ``BURST`` are 0 and act as 1 and 32, and A's agents send
       48 ReadShared misses and the 8 WriteBacks at once. ``BW_THROTTLED``
       of A does not step before A's counters have grown by 32 lines.
       Every request completes. The last one does so at least 5,376 cycles
       ((56 - 35) × 256) and at most 8,168 cycles ((56 - 32 + 4) × 256 +
       1,000) after the first request.
   * - ``regulate_io_credit``
     - A streams at ``RATE`` 8 while I/O port 0, in partition 2, streams
       16-line ReadOnce bursts of idle lines under four IDs and B is idle.
       A reference run has A idle. Over 10,000 cycles the port moves at
       least 90 % of its reference lines, A stays within the guarantee, and
       A's agents receive no CreditGrant with ``shared_credit`` = 1 in the
       window. Grants before it are allowed, because the bucket is full
       at the enable and the gate is open until it empties. In a
       second run the port starts only after A holds the pool. A streams
       unregulated with B and the port idle until A's charge, which the
       agent models count from their shared grants, returns and completed
       requests, reaches 128. A's regulator is then enabled at ``RATE`` 8,
       and the port starts 1,000 cycles later. From 7,168 cycles
       ((4 × 24 + 128) × 256 / R) after the port starts, it moves at least
       90 % of its reference lines over 10,000 cycles. The cycles to its
       first 16 lines are printed beside that figure.
   * - ``regulate_same_line``
     - Two cases. In the first, ``RATE`` 32, agents 1 to 23 send four
       misses each to idle lines, so A is throttled with most of them
       queued, and then agent 0 sends ReadShared for line X (P). Agent 24
       of B sends ReadShared for X 20 cycles later (Q). Q completes after
       P, and no later than (m + 3) × 256 / R + 400 cycles after it
       arrives. Here m, A's misses sent before P and not yet completed when
       P arrived plus one for P, bounds n + w of the interface
       specification, and ℓ is -3 or above because A sends no Atomic and
       no back-invalidation write is charged to it. The 400 cycles cover P's and Q's own
       transactions.

       The second case repeats the second phase of ``regulate_writeback``
       at ``RATE`` 8, with its back-invalidation writes charged to A before
       Q arrives. B fills 8 sets with dirty lines, A idles for 3,000
       cycles, and agents 1 to 23 send 40 ReadShared misses into those sets
       at once, with their CompAcks held as in ``regulate_writeback``.
       Once every back-invalidation write has reached AW, agent 0
       sends P and agent 24 sends Q 20 cycles later, both for an idle line
       X in another set. Q completes after P, and no later than
       (m + 32) × 256 / R + 400 cycles after it arrives, with m counted as
       above, ℓ taken at the floor and v = 0.

       In both cases the measured wait is printed beside the figure.
   * - ``regulate_atomic``
     - B's agents other than 24 are idle. A's agents send AtomicAdds to
       distinct idle lines, two outstanding each, and agent 24 sends 100
       AtomicAdds in turn to its own line Y, each after the CompData of the
       one before. Three runs on one seed: A idle, which gives B's
       reference, then A at ``RATE`` 1 and at ``RATE`` 8. In the
       throttled runs agent 24 starts 1,000 cycles after A's first wait on
       its gate, once the burst that the full bucket paid has left the
       operand slots. A's Atomics hold no operand slot while they wait on
       A's gate, so from then on the time from each of B's Atomics to its
       DataPull exceeds the
       longest such time in the reference by at most 32 cycles. The 32
       cycles cover the arbitration and slot grants that A's few paid
       Atomics take. Over 10,000 cycles A's lines stay within the
       guarantee with the constant 5, and every old value and the final
       memory match the reference model. In a last phase at ``RATE`` 8,
       A's Atomics go to lines that other agents of A hold in M, so that
       the line comes with the snoop data and a charge-only grant pays the
       write. The same bounds hold.
   * - ``regulate_reset``
     - Three resets in mid-traffic while A is throttled at ``RATE`` 8 and
       its trackers wait. After each, every ``BW_CTRL`` reads 0x0020_2000
       and every regulator counter reads 0. After one reset A's ``BW_CTRL``
       is written in the first cycle after reset, and A's lines over the
       next 10,000 cycles stay within the guarantee. After the others A
       streams unregulated for 2,000 cycles, with ``BW_THROTTLED`` of A at
       0, before the enable.

Check-only records
------------------

Two modules of the request side keep records for their assertions alone.
Both are left out of synthesis, and each follows only its own module's
inputs and state, so no assertion reads a signal inside another module.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Module
     - Record
     - Assertions
   * - ``rb_req_buffer``
     - The place of every entry: free, in an arrival queue, behind a chain
       head, in flight, or in a pending list. A listed entry stays listed
       while its replay waits and goes in flight when the arbiter pops its
       replay record.
     - ``StructuresCoverBuffer``, ``FreeMatches``, ``QueuedMatches``,
       ``NonemptyMatches``, ``ChainMatches``, ``AllocIsFree``,
       ``PopIsQueued``, ``ReplayPopIsListed``, ``CommitIsInFlight``,
       ``LinkWriteListed``
   * - ``rb_req_lists``
     - The list membership of every entry: not listed, listed, or handed
       off until its replay commits. An entry joins as a LINK's own entry,
       as the first follower or the tail of a chain, or as the new head
       after a replay. It leaves when its replay commits.
     - ``HandoffHeadListed``, ``ListAnchorsListed``,
       ``ReplayCommitHandedOff``

``HandoffHeadListed`` and ``ListAnchorsListed`` moved from the buffer into
the lists with the membership record, because the hand-off and the anchors
are state of the lists. The buffer cannot see which entry a hand-off
queues, so its record lost the replay state that it used to have. We
dropped ``ReplayMatches`` with it, and ``ReplayPopIsQueued`` became
``ReplayPopIsListed``. A second hand-off of one head is now caught by
``HandoffHeadListed`` against the handed-off state of the lists.

Note that the lists never see the inner followers of a chain, so such an
entry enters the membership record only when a replay makes it the head.
A wrong new head from the buffer at a replay is therefore recorded rather
than flagged by ``ListAnchorsListed``. The list walk of the ``req_side``
testbench and the ``buffer_lists`` proof, whose harness follows every
entry itself, still catch it. ``ReplayCommitHandedOff`` is new and checks
that every replay commit is of a head that was handed off. In a copy with
the head left in place by a replay, ``ListAnchorsListed`` and then
``HandoffHeadListed`` failed in ``req_side``, and with the replay record
taken from the list tail, ``ReplayCommitHandedOff`` failed.

Cover points
------------

Cover points are concurrent ``cover property`` statements in bind modules
under ``dv/cover``, listed in ``dv/cover/rb_cover.f``. Binding keeps them out
of the RTL and lets them read internal signals. Each has a label that names
its case. They are written without ``or``, ``within`` or ``[->N]``, which the
coverage simulator does not check, and each one is hit by at least one
top-level test of the default build.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Bind module
     - Bound to
     - Points
   * - ``rb_cover_filter_lookup``
     - ``rb_filter``
     - Rows and owners forwarded into F2 and F3, a set with every way pinned,
       and scrubs held by a full write queue
   * - ``rb_cover_filter``
     - ``rb_filter_commit``
     - Request type against filter state at the decision, copies lost in
       flight, forwarding into F4, ECC, full sets and parking, and
       scrubs that found an error or decided on a forwarded row
   * - ``rb_cover_filter_wq``
     - ``rb_filter_wq``
     - Write-queue overlay, merges, drains and the full queue
   * - ``rb_cover_ingress``
     - ``rb_ingress``
     - Partitions at their caps, an agent's reserved credits all in use, and
       a shared grant that only a regulator stops
   * - ``rb_cover_arbiter``
     - ``rb_arbiter``
     - A partition with a queued request kept from a new grant by its wait
       flag
   * - ``rb_cover_ingress_charges``
     - ``rb_ingress_charges``
     - The empty shared pool
   * - ``rb_cover_atomic_alu``
     - ``rb_atomic_alu``
     - Every operation at every size, CAS matching and not
   * - ``rb_cover_stash_filter``
     - ``rb_filter_commit``
     - Stash request against filter state when offered, a forward from the
       requester, a write stash that snoops T, a stash across partitions,
       and decline replays by state, by kind, freeing a way or keeping an O
       owner
   * - ``rb_cover_stash_decide``
     - ``rb_filter_decide``
     - Each stash drop reason alone
   * - ``rb_cover_slice``
     - ``rb_home_slice``
     - Snoop answers by kind, snoops crossing undecided WriteBacks and
       CleanUniques, I/O writes meeting dirty copies, replay ahead of new
       traffic, BI list handover, every error code and I/O refusal reason,
       an upgrade with no snoop, a REQ flit past its link credit, a scrub
       forced ahead of new traffic and a wrap of the scrub pointer
   * - ``rb_cover_regulator``
     - ``rb_regulator``
     - A gate closing, the floor, a back-invalidation write taking the level
       below zero, each field of ``BW_CTRL`` written under traffic, an
       enable that changes ``BURST``, and the largest burst at the top rate
   * - ``rb_cover_trk_resources``
     - ``rb_trk_resources``
     - A tracker's read or write held back by a closed gate, an Atomic's two
       lines paid at one read grant, and a charge-only grant

A few points need a note:

* A request's filter state is the state of its line's entry at the F4
  decision, I when the line misses, and only requests that start a
  transaction count. WriteBack against S has no point, because it cannot
  happen: a writer in M, O or E owns a U or O entry until a snoop takes its
  bit, which leaves U, O or I.
* A served forward sends nothing to the home, so it is counted at the
  requester's CompAck for the forward's HTID when no failed answer came
  before it.
* A snoop crosses a WriteBack or CleanUnique when it leaves the home for the
  requester's line while that request holds an entry and has not started.
* A partition is at its cap only while a member wants a shared credit, which
  the ingress knows and the charges unit does not. ``rb_cover_ingress``
  therefore rebuilds each charge from the members' unused credits and the
  shared entries in use, less the grant of the last cycle. The assertion
  ``ChargeConserved`` holds this sum equal to the charge.
  The point is counted per kind of snoop and for back-invalidation snoops.
* The stash points by request and filter state (``StashOnceSharedOnI`` and
  the rest) count a stash whose decision sends an offer, whatever the target
  answers. ``STASH_PLACED`` counts only accepting answers, and the accepts
  and declines are covered by the stash machine points.
* ``ScrubFoundCorrected`` and ``ScrubFoundFatal`` count a scrub's row
  write with a corrected or uncorrectable error. ``ScrubDecidedOnForwardedRow``
  counts a scrub at F4 whose row came from the operation one ahead.
  ``ScrubHeldByFullQueue`` is a hold while a scrub sits in A1 or F1, and
  ``ScrubForcedAheadOfTraffic`` a scrub granted while a new request was
  eligible and a tracker could be reserved. ``ScrubPassWrapped`` counts
  the pointer going from the last set to 0. ``scrub_single_bit``,
  ``scrub_double_bit``, ``scrub_adjacent_read`` and ``filter_hit_scrub``
  reach them on the default build.
* ``RegulatorGateCloses`` is a gate going from open to closed while its
  regulator is enabled. ``RegulatorHoldsRead`` and ``RegulatorHoldsWrite``
  count a tracker's memory request masked by a closed gate.
  ``RegulatorHoldsNewRequests`` is an A0 cycle in which a partition with a
  queued request and fewer than ``PARK_LIMIT`` parked trackers is not
  eligible because of its wait flag. ``RegulatorStopsSharedGrant`` is a
  requester with demand, room in the pool and room under its cap that gets
  no grant request because of its partition's regulator.
  ``RegulatorLevelAtFloor`` counts a cycle whose charges the floor cuts
  short, and ``BackInvalidationTakesLevelBelowZero`` a cycle with a
  back-invalidation charge in which the level goes from zero or above to
  below zero. ``RegulatorEnabledUnderTraffic`` is an enable in a cycle in
  which a line of the partition is charged or was in the cycle before.
  ``RegulatorDisabledWhileWaiting``, ``RateChangedWhileWaiting`` and
  ``BurstChangedWhileWaiting`` count a change of that field while the wait
  flag is set, and ``BurstCutsLevel`` a new ``BURST`` below the level.
  ``EnableChangesBurst`` is an enabling write whose effective ``BURST``
  differs from the one before it. ``LargestBurstAtTopRate`` counts a cycle
  in which an enabled regulator has an effective ``BURST`` of 1023, an R of
  512 and its level at 256 × 1023, so that the sum passes the 19-bit range.
  ``RegulatorPaysAtomic`` is a read grant that charges an Atomic's two
  lines, and ``RegulatorChargeOnlyPick`` a charge-only grant.
  ``regulate``, ``regulate_change``, ``regulate_writeback`` and
  ``regulate_atomic`` reach them on the default build.
* ``UpgradeWithoutSnoop`` is a Comp for a CleanUnique with no snoop sent
  under its HTID since it started. ``ReqFlitPastLinkCredit`` is a REQ flit
  in a cycle when every link credit the slice has returned on REQ is already
  used, counted from the ports alone.

``make coverage`` compiles the list into the coverage harness and reports the
count of every point; a point at zero fails it. Over the default-build tests
of ``make test`` on their fixed seeds every point is above zero.
``partition_caps`` and ``io_full_held`` exist for points that no other test
reached.

Line and branch coverage
------------------------

``make coverage`` builds the C++ harness and the unit testbenches with
Verilator's line, branch and user coverage, runs the top-level tests of the
default and ways8 builds and every unit test but ``tracker`` on their fixed
seeds, merges the data and reports each RTL file.
It fails below 90 % of lines or branches, on a cover point at zero, on a
missing data file, on a failed run that is not a known failure, and on a
line of the data it cannot parse. Branches are the arms of every if, case
and conditional operator.

* The last full run gave 100.0 % of lines (4006 of 4008) and 99.7 % of
  branches (1772 of 1778), with the coverage data of the ``regs`` unit test
  missing (see the known issues). The misses were two arms of the
  copy-back machine into DONE, one line and branch of ``rb_io_pick``, one
  arm of the I/O machine and the default arm of its state case. The default
  arm is excluded since, and ``done_wait_writeback`` was added for the two
  copy-back arms.
* ``done_wait``, ``done_wait_atomic`` and ``done_wait_io`` were each run
  alone under coverage on seed 1 before the last run, and the table gives
  the count of the DONE arm of each tracker state machine over the 128
  trackers, which is the number of cycles spent there. In
  ``done_wait_atomic`` one Atomic waits four cycles in DONE. In
  ``done_wait_io`` every one of its 18 I/O requests (nine ReadOnce and nine
  WriteUniqueFull) finishes into DONE and leaves it when its report is
  taken. ``done_wait`` and ``done_wait_io`` gave the same counts on seed 2.
  ``done_wait_writeback`` was run in the same way after the last run, on
  seeds 1 and 2. On both, its copy-back machine enters DONE 12 times from
  the wait for a clean CopyBack and 8 times from the wait for the memory
  port to take a dirty line, out of 256 WriteBacks behind held reads. When
  the four tests were given a shared set-up, the three older ones were run
  again on seed 1. Each log matched the log before the change line for
  line, cycle count included, and under coverage they gave the counts of
  the table again.

  .. list-table::
     :header-rows: 1

     * - Machine
       - ``done_wait``
       - ``done_wait_atomic``
       - ``done_wait_io``
       - ``done_wait_writeback``
     * - ``rb_trk_read``
       - 711
       - 0
       - 0
       - 0
     * - ``rb_trk_upgrade``
       - 136
       - 0
       - 0
       - 0
     * - ``rb_trk_copy_back``
       - 174
       - 0
       - 0
       - 912
     * - ``rb_trk_atomic``
       - 0
       - 4
       - 0
       - 0
     * - ``rb_trk_io``
       - 0
       - 0
       - 807
       - 0
* ``dv/coverage/exclusions.txt`` lists what is left out, each row with its
  reason: the SRAM macro models, constant functions run only at
  elaboration, the arms of a case that returns from a function (which the
  coverage build does not count), a default arm of a full case, and the zero
  read past a RAM's depth, which an assertion forbids, and the
  assertion-only searches for two owners of one line, among the BI entries
  and in the owner view.
* ``tracker`` is left out because its testbench takes about 17 minutes to
  translate.
* The harnesses and the ``req_side`` testbench are compiled at -O1, the
  ``regs`` testbench at -O2 and the other testbenches without optimisation.
  When they moved from -O0 to -O1, 17 top-level tests of both builds (the
  six longest among them) and ``req_side`` were run on seed 1 at -O1, and
  each gave the same log and the same count at every coverage point of
  ``rtl/`` and ``dv/cover/`` as at -O0.

Proofs
------

The proofs run in ``make formal``, one SymbiYosys job per folder of
``dv/formal``, at the sizes below. Each job drives the real RTL of its unit
from a small harness whose interface rules are assumptions and whose
properties are immediate assertions, because the prover reads no SVA
sequences or implications. The same properties are written as concurrent
assertions in the units (names in the last column), so every unit and
top-level test checks them in simulation too. Jobs with a ``_cover`` twin
also show that their key cases are reachable, and a cover at zero fails the
target. Each proof was seen to fail on a planted fault in a copy of its unit.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 36

   * - Job
     - Property and size
     - Mode
     - Assertions in the RTL
   * - ``buffer_lists``
     - The free list, arrival queues, chains and pending lists of
       ``rb_req_buffer`` hold every entry exactly once, without cycles, with
       heads and tails that agree. Task ``lists`` moves lists freely and lets
       a replay commit name any list head. Task ``replay`` has the owners
       offer hand-offs and retries, and proves that every record in the
       replay queue and every replay commit carries the head of its owner's
       list. A victim list moves only with the retry of a parked tracker
       other than the giver, as a way gift does in the slice. 4 entries,
       2 trackers, 2 BI entries, 2 partitions.
     - k-induction, depth 1, both tasks
     - ``ListAnchorsListed``, ``LinkWriteListed``,
       ``ReplayRecordIsListHead``, ``CommitReplayIsListHead`` and the
       one-item-per-owner checks
   * - ``ingress_credits``
     - Per agent, reserved credits held, in flight, owed and in use make
       four, and the shared pool balances with unused credits and entries in
       use, across CreditReturns and remaps. The REQ link credits that the
       mesh holds, in flight, buffered and owed make 16 after the sweep, and
       a flit sent without one is dropped. 2 agents, pool of 8, 1 I/O port,
       2 partitions.
     - k-induction, depth 2
     - ``ReservedConserved``, ``SharedConserved``, ``PoolConserved``
   * - ``ingress_charges``
     - The same harness with each partition's charge and its cap.
     - k-induction, depth 1
     - ``ChargeConserved``, ``PoolIsSumOfCharges``, ``GrantUnderCap``,
       ``OpenUnderCap``, ``SpendBecomesEntry``
   * - ``replay_progress``
     - A hand-off or retry offered to the replay queue enters the pipeline
       within HTIDS + 2 + ⌈(HTIDS + 2) / (SNOOP_WAIT_LIMIT - 1)⌉ unheld
       cycles, the bound of the interface specification, with skip requests
       at least ``SNOOP_WAIT_LIMIT`` unheld cycles apart. HTIDS = 6, so the
       bound is 10.
     - k-induction, depth 2
     - ``ReplayWithinBound``
   * - ``arbiter_share``
     - While a partition waits, every other partition gets at most its
       weight in new-request grants, with skip requests spaced as in
       ``replay_progress``. 8 partitions, 8-bit weights.
     - k-induction, depth 3
     - ``WaitWithinWeight``
   * - ``tracker_pool``
     - No tracker is handed out twice, two takes in a cycle differ, and every
       freed tracker returns. 8 trackers.
     - k-induction, depth 3
     - ``a_alloc_taken``, ``a_handover_taken``, ``a_freed_returns``,
       ``a_bi_freed_returns``
   * - ``snoop_answers``
     - The snoop engine counts each owed answer once and finishes a job in
       the cycle after its last answer, against a reference count. 10 HTIDs,
       4 agents.
     - k-induction, depth 2
     - ``DoneWhenAllAnswered``, ``SnpRespTakenOnce``, ``DataTakenOnce``
   * - ``snoop_expansion``
     - Each target of a job gets at most one snoop, of the right kind, and the
       job queue never overflows. 4 HTIDs, 4 agents.
     - k-induction, depth 2
     - ``SnoopToRemainingTarget``
   * - ``bi_owner``
     - No two BI entries own one line, and an owner's line does not change
       while it owns it. 4 BI entries, 8 trackers, 4 agents.
     - k-induction, depth 3
     - ``a_one_owner_per_line``, ``a_victim_line_unheld``
   * - ``line_cam``
     - The line CAM hits exactly when an owner held the line, names that
       owner, and flags two owners of one line. 10 entries.
     - k-induction, depth 2
     - ``OneOwnerPerLine``
   * - ``owner_excl``
     - No two entries of the owner view, trackers and BI entries together,
       own one line. The real ``rb_filter`` runs against a harness that
       keeps the owner view and the pins as the trackers and the BI engine
       do. A commit must name an entry that expects it, a new request may
       take over only an unowned line, a LINK must reach an entry that still
       holds its line, and a victim line must be held by no entry. 4 sets,
       2 ways, 4 trackers, 2 BI entries, 2 agents.
     - bounded, 12 cycles from reset
     - ``OwnerViewExclusive`` in ``rb_home_slice``, ``OneOwnerPerLine``,
       ``a_victim_line_unheld``
   * - ``owner_rows``
     - The same harness and properties, with the banks and the write queue
       cut out. A row that F2 keeps is the last row committed to its set,
       and a set not yet written starts with any row that holds each tag
       once, so victims come within a few cycles.
     - bounded, 11 cycles from reset
     - as ``owner_excl``
   * - ``io_order``
     - ``rb_io_write_retire`` returns B in AXI order per ID, with the order
       chains well formed. 2 slots, 1 extra entry, 2 IDs.
     - k-induction, depth 1
     - ``TakenInIdOrder``, ``OneHeadPerId``, ``EntriesInChains``,
       ``OneChainPerId``, ``ExtraInOneState``, ``ResponseRoomMatchesCount``,
       ``TailFollowsHead``
   * -
     - ``rb_io_read_out`` returns R in AXI order per ID, with each line's
       burst and a refused burst's SLVERR. 2 slots, 1 extra entry, 2 IDs.
     - k-induction, depth 1
     - ``TakenInIdOrder``, ``OneHeadPerId``, ``BurstBeatsTogether``
   * - ``regulator``
     - Every level stays between the floor and 256 × B of the fields that
       computed it and is 256 × B while disabled, the gate follows the level,
       and the wait flag is set only after an enabled cycle. 8 partitions.
     - k-induction, depth 2
     - ``LevelAtOrAboveFloor``, ``LevelWithinBurst``, ``DisabledLevelFull``,
       ``GateFollowsLevel``, ``WaitOnlyWhileEnabled``
   * - ``regulator_guarantee``
     - Over any window in which a regulator stays enabled with unchanged
       fields, the lines charged through ``rd_line_i`` and ``wr_lines_i``
       are at most B + W × R / 256 + 5, when every such line follows a
       cycle in which the gate was open and back-invalidation writes come at
       will. 8 partitions, one window at a time.
     - k-induction, depth 3
     - ``WindowWithinGuarantee``

In one CI run, where the proofs shared 8 cores with the coverage runs and
the tests, the jobs took 123 s (``ingress_charges``), 101 s
(``buffer_lists``), 30 to 32 s (``owner_excl``, ``owner_rows`` and
``ingress_credits``), and 9 s or less each for the others. ``io_order``
took 524 s there, nearly all in the induction step of its B task on Yices,
since the order pick became a two-level pick. That task now runs on
Bitwuzla, and the whole job took 18 s alone. The ``bi_owner`` jobs were
run again after their file list gained the two-level arbiter, in 3 s and
5 s.
``make formal`` prints the run time of every job.

The pool and charge balances are checked in two halves, because the
charges unit does not see the entries that the ingress hands out.
``ChargeConserved`` and ``PoolConserved`` in ``rb_ingress_charges`` count a
shared entry from the cycle after a shared credit leaves a requester's
unused count other than by a CreditReturn. ``SpendBecomesEntry`` in
``rb_ingress`` checks that the I1 register holds exactly those entries, each
in its requester's partition.

Only the two owner jobs are bounded. Their depths and the cases those
depths reach are given below.

The window guarantee holds only for charges that follow an open gate, so
``WindowWithinGuarantee`` in ``rb_regulator`` starts its windows afresh after
a tracker line that does not, as well as after a change of the fields. It
keeps, per partition, the largest excess of tracker lines over W × R / 256
of any window that ends in the cycle.

The proof harness keeps the room left under the bound as a running sum. We
hold it at 2^20 so that the induction cannot wrap it, which only makes the
check stricter. A bounded run with the window length multiplied by R slowed
past step 15. The harness shows that the room covers the level plus five
lines, since a back-invalidation write lowers the level by at least the
room it takes, and three lines for each of the two cycles that picks
already made can still charge. ``regulator_cover`` reaches a window within
two lines of the bound (step 12) and a back-invalidation write below -5
lines inside a window (step 11). With the gate registered from the level
before the charges, in a copy of ``rb_regulator``, the guarantee job fails,
and with the constant of the bound lowered to 4 a bounded run of it fails.

``buffer_lists`` and ``ingress_charges`` close by 1-induction on the
Bitwuzla solver. Their induction steps did not finish in five minutes on
Yices (``buffer_lists``) or Boolector (``ingress_charges``). Each harness
carries strengthening assertions, which are facts of every reachable state
that the induction step cannot derive from the properties alone:

* ``buffer_lists``: an arrival in I2 has an entry and a used partition, each
  arrival queue's flag agrees with its count, the free FIFO's RAM holds
  fewer than 4 words, a pending link write joins two neighbours of one
  pending list, and (task ``replay``) the replay queue holds one record per
  queued owner, with distinct owners, while a popped hand-off still heads
  its owner's list.
* ``ingress_charges``: a partition that the registered cap test holds open
  is below its cap with its held grant.

Without the next-pointer forwarding of ``rb_req_buffer`` both tasks of
``buffer_lists`` fail, and a bounded run of the same harness fails at step
7. With the replay record's entry taken from the list tail instead of the
head, task ``replay`` fails, and a bounded run fails at step 6. With the
cap test made without the grant of the same cycle, ``ingress_charges``
fails, and a bounded run shows a grant past the cap at step 6.

The B order proof of ``io_order`` is inductive because its harness gives
every entry two ghost numbers at its push, its line number and its burst
number within its ID, and asserts how the chains, the B queue and the slot
flags relate to them:

* every ID with entries has one head and one tail, every other entry has
  exactly one link into it, and line numbers rise by one along the links;
* the entries of an ID hold distinct line numbers, and an entry with an
  older line number never has a younger burst;
* the head holds the oldest burst without a queued B, and the tail the
  youngest burst begun;
* the B staging register and the three-entry B queue hold bursts in order,
  each closed, with the error flag of its burst;
* an offered candidate of each order arbiter is one requesting entry;
* a slot is busy exactly while its entry is valid or being freed, and each
  extra entry is valid, on its way back or free.

The B proof runs at 2 slots and 1 extra entry because at 3 slots and 2
extra entries the induction step had not finished after 25 minutes. The
smaller size still holds every kind of entry and reaches every case of the
write order. Its covers show a B passing a waiting burst of another ID
(step 4), a burst of two lines waiting (step 4), a full B queue holding back
a done last line (step 6) and a push behind a tail that leaves in the same
cycle (step 3).

The R order proof uses the same ghost numbers and chain invariants. A line
that has left the order unit keeps its burst number through the head
register, the line in flight and the two-line R queue, and the harness adds:

* a line past the order unit holds the oldest burst of its ID not yet ended
  on R, after the last lines ahead of it, and a line behind one that is not
  last has the same ID;
* the burst lock is set exactly while the youngest line past the order unit,
  or else the R burst under way, is not last, and a chain head is marked
  first unless its ID holds the lock;
* an ID with no entries holds the lock exactly while its burst is still
  being pushed;
* a held wrap line is valid, first in the open burst and not yet freeing its
  slot, and its second visit has the same ID, burst and slot;
* a busy slot has one visit that frees it, or is being freed, beside at most
  one held first visit, and its read data is requested once and stays in the
  line store until the slot is pushed again;
* a queued line carries the data and response of its burst.

The R task runs on Bitwuzla with 3-bit burst numbers, enough at this size
because at most 7 bursts of an ID can be outstanding. On Yices with 4-bit
burst numbers the same step took 501 s. At 3 slots and 2 extra entries the R
task also closes, but it took 265 s beside one other proof, which is more
than a task is given in CI, so the job runs the smaller size.

With the pick offered any ready first entry instead of the head of its ID,
in a copy of ``rb_io_order``, the R task fails, and a bounded run from reset
breaks the chain invariants at step 4. With those invariants left out, the
bounded run sends an R line with the wrong burst at step 7.

The times in the table are from runs of ``make formal/io_order`` on a
machine shared with other runs.

The two owner jobs are bounded because k-induction fails at once without
invariants that tie the filter rows to the tracker pins. Tried by hand on
``owner_rows`` with such invariants (rows against pins, BI handover
trackers, in-flight replays and the payload of each stage), k-induction at
depth 8 still found an unreachable start state after 17 minutes, in which a
draining BI entry's line sits in a forwarded row. PDR had not converged
after 6 minutes on ``owner_excl`` and 20 minutes on ``owner_rows``.

``owner_excl`` reaches two requests to one line in consecutive cycles,
which meet in the F4 forwarding (step 9), a LINK in
the cycle its owner finishes (step 9) and a LINK that reaches a draining
owner (step 10). It fails at step 11 when the F5 owner forward of F2 is
removed. From reset a victim needs about 19 cycles, because a placed line
stays pinned until the drain of its tracker ends, and step 13 alone took
90 s. ``owner_rows`` starts from any filter contents instead, and reaches a
request that links to the victim chosen a cycle before and a victim chosen
in a set where a tracker pinned a way a cycle before (both at step 9). It
fails at step 9 when F4 drops the F5 pin from the eligible ways or stops
naming the BI entry as owner of an evicted hit. Both cover jobs run to 15
cycles, because the commit of a decline replay comes at step 14 at the
earliest.

What the proofs leave out:

* The owner jobs stand a harness in for the trackers and the BI engine, so
  they prove the filter's decisions, not those units. An entry may finish,
  keep a pending list and take its free grant whenever the rules allow, and
  the lists themselves are not kept, so a replay may come for any owner in
  hand-over. Way gifts and ECC errors are held off, and neither job is deep
  enough for the replay that hands a BI entry's list to its handover
  tracker or for a decline replay. At depth 16, step 13 of ``owner_excl``
  alone took 3 minutes. ``owner_rows`` assumes that the banks and the write queue return
  the newest row of a set, which the filter unit test and the pipeline
  model check. ``OwnerViewExclusive`` checks the whole slice in simulation.
* The replay bound starts at the hand-off. The step from a finished
  transaction to its hand-off lies in the tracker pool, which
  ``tracker_pool`` proves safe but not live.
* ``arbiter_share`` holds the weights constant and counts new-request
  grants only, and the waiting partition must stay eligible.
* Both arbiter proofs assume that two skip requests are at least
  ``SNOOP_WAIT_LIMIT`` cycles without a hold apart. The slice gives that
  spacing because the empty slot of a request frees a commit cycle within
  ``SKIP_TO_COMMIT`` cycles, which restarts the engine's count. It is
  checked in simulation only, by ``SkipGap`` in the arbiter, and the
  engine's own bound by ``SideWaitBounded``.
* Task ``replay`` of ``buffer_lists`` lets a hand-over move a list only in
  the cycle of the replay commit that takes the line over, and a gift take
  only the list of an owner with nothing in the replay queue, as the tracker
  interface specifies. The ingress jobs let one flit wait in the REQ link
  buffer.
* The snoop expansion proof does not show that every target gets its snoop,
  and it leaves out the forward fields and the address.

Protocol models
---------------

``make model`` runs the three Murphi models described in the protocol models
notes: the message protocol with three agents and one line, the filter
pipeline cycle by cycle with scrubs and a correctable error, and stashing
with the offer to a named target. The
traces of the stashing model are kept as ``stash_decline_upgrade``,
``stash_write_slow_holder``, ``stash_unique_held_owner``,
``stash_write_held_owner``, ``stash_dropped_owner`` and
``stash_shared_owner_slow``. Each counterexample of the other two is kept
as a top-level test (``upgrade_lost_copy``, ``atomic_self_snoop``,
``read_once_store``, ``same_set_commit``, ``drain_link``,
``drain_writeback``, ``way_wait_wake``, ``drain_free_way``).

Planted faults
--------------

``dv/mutants/table.tsv`` holds the deliberate test bugs, one line each, with
the old and new text and the test that must catch it. ``make mutants``
applies each to a copy of the RTL and runs its test, which must fail.
``dv/mutants/draw.sh`` draws the lines once with ``shuf`` across the units
and picks each fault from a fixed list of operators. Later draws only add
rows. With ``--since`` a draw keeps to the lines added or changed after a
given commit, which is how the rows of the stash RTL were drawn. With
``--match`` it keeps to the lines whose text matches a pattern. The rows on
the skipped grant and the side-job wait count (``m084`` to ``m090``) were
drawn this way, from the arbiter for ``req_side`` and from the snoop engine
for ``snoop_engine``.

The rows on the filter scrubber (``m091`` to ``m100``) were drawn the same
way. The scrubber file was drawn whole for ``req_side``, and the lines that
name a scrub were drawn from the arbiter for ``req_side``, from the filter
for ``filter``, from the park queue for ``tracker`` and from the registers
for ``regs``. We ran each of the ten rows alone against its unit test, not
in a full ``make mutants`` run, and all ten were killed.

The rows on the memory bandwidth regulators (``m101`` to ``m114``) were
drawn with ``--match`` as well: five from the regulator for ``regulator``,
two each from the tracker's resource and Atomic files for ``tracker``, two
from the ingress for ``req_side``, one from the back-invalidation engine for
``bi_engine`` and two from the registers for ``regs``. They plant faults in
the bucket's ``RATE`` of 0, ceiling, charge sum, gate compare and wait
flag, in the trackers' gate, in the paid Atomic write and the slot after
payment, in the shared-credit requests of agents and I/O ports, in the BI
write charge and in the ``BW_CTRL`` write. We ran each of the fourteen rows
alone against its unit test, and all fourteen were killed.

Some regulator lines have no row. The arbiter's issue gate, the enable load
and line counters of the bucket, the trackers' charge outputs and the
partition recorded by the back-invalidation engine hold no operator of the
fixed list. Every fault that the list makes in the floor
and ceiling compares, or in the limits of ``RATE`` and ``BURST``, is
equivalent, because at equality the limited value is the same. Those lines
were kept out of the draw.

A row that survives and that no legal stimulus can catch goes into
``dv/mutants/waived.tsv`` with its reason. ``make mutants`` counts such a
row as waived rather than failed, and fails if the list holds more than two
rows. The two waived rows are described in the known issues.

What is not covered
-------------------

* Cover points are counted on the default build only. The other builds run
  the same tests at other sizes, but nothing shows which cases they reach.
* WriteBack against an S entry has no point, as explained above.
* Some cases are reached by one directed test and a handful of events:
  Atomic against S (``atomics``), a corrected error under same-set updates
  and an uncorrectable error (``ecc_inject``), SnpOnce answered without data
  (``io_full_held`` and ``io_read_dropped_owner``), a full I/O write over a
  dirty copy (``io_full_held``), and a
  back-invalidation snoop crossing a WriteBack (``victim_writeback`` and
  ``full_sets``). Random tests do not reach them.
* ``Partition0AtCap`` is reached in most tests only when the drain collects
  the whole pool under the reset cap. Small caps are exercised by
  ``partition_caps``, ``remap`` and ``bad_credit_return``.
* The crossing points hold at most four undecided WriteBacks and
  CleanUniques per agent, so a crossing beyond that is not counted.
* A cover point shows that a case was reached, not that its outcome was
  right. Outcomes are checked by the reference model and the unit tests.
* Line and branch coverage is counted on the default and ways8 builds only.
* The protocol model checks one line, and the pipeline model runs with a
  shorter drain and commit window than the RTL (see the known issues).
* Reset is tested for the whole slice only, because the slice has one clock
  domain and one reset.
* The second home of ``stash_two_slices`` is a model that only offers
  stashes. Requests, snoops and forwards for other slices are not modeled.
* ``stash_full_set`` runs on the default build only, because it needs more
  agents than a set has ways.
* The pass-time bound of the scrubber is measured at 64 sets only
  (``scrub_pass_time@ways16``). At the default build a pass is timed only
  idle, by ``scrub_single_bit`` and ``scrub_double_bit``.
* No test fills the write queue while scrubs run, and no test checks that a
  scrub owed under traffic stays owed across an ``INTERVAL`` write.
* At the top level the level, the floor and the gate are seen through the
  line counters, the memory ports and the cover points only, and the floor
  is reached by ``regulate_writeback`` alone. The ``regulator`` unit test
  checks the level itself in every cycle, but its charges come from the
  testbench and not from the trackers and the BI engine.
* B's figure beside a partition throttled at 1/8 line per cycle is reported,
  not checked, because the trackers and not the memory port bind B there.
