Protocol models
===============

We model-check the coherence protocol, the filter pipeline and stashing in
Murphi before their RTL is written. The models are checked with rumur. ``make
model`` runs them through ``dv/murphi/run_model.sh NAME``, which translates
``dv/murphi/NAME.m``, compiles the verifier with ``cc -O2 -mcx16 -pthread``,
runs it and prints the state count. The script fails when rumur is missing,
when the verifier reports an error, a failed invariant, a cover point that
was never hit or a deadlock, and when the verifier ends without its summary.
Its build folder is ``$BUILD_DIR``, by default ``build/model``. These runs
are not part of CI.

Protocol model
--------------

``dv/murphi/protocol.m`` holds three caching agents, the I/O requester and
the home, for one line. The home keeps the filter entry of the line (state
I, S, O or U, owner and sharer bits), a pending queue in arrival order, one
tracker, memory and a golden copy of the line. Every decision follows the
tables in the interface specification, section "Filter states and
decisions", and the agents follow its section "Agent rules and snoop
answers".

Normal operation runs as follows.

* An agent request is appended to the line's pending queue when it is sent.
  The head of the queue is decided when the tracker is idle, so one
  transaction per line is open at the home and the rest wait in arrival
  order. An I/O request enters the same queue.
* The decision writes the new filter entry at once, from the request and the
  old entry only, and sends the snoops, the DataPull or the first response.
* The tracker holds the transient state: snoop answers still owed, the
  forward target, the grant for a memory fallback, the snooped data, and
  whether it waits for a CompAck, a CopyBack or an atomic operand.
* Agents hold MOESI with one request per line. A WriteBack moves the line
  into a writeback buffer, which answers snoops until the DataPull or Comp
  arrives. Clean lines are dropped silently or by Evict, stores turn E or M
  into M, and an Atomic may be sent from any state.
* Back-invalidation stands for a filter victim. It may start on any line
  with a valid entry and an idle tracker, ahead of requests that have
  arrived but not been decided, and it snoops every holder with SnpUnique.

Every transaction type of the specification is modeled: ReadShared,
ReadUnique, CleanUnique, WriteBack with its data pull, Evict, Atomic,
ReadOnce, WriteUniqueFull and WriteUniquePtl, with the snoops SnpSharedFwd,
SnpUniqueFwd, SnpOnce, SnpUnique and SnpUniqueData. The snoop paths follow
the interface specification as it now stands.

* A successful forward sends nothing to the home and is retired by the
  requester's CompAck.
* A forward to a holder that dropped the line is answered with SnpResp and
  ``fwd_failed``, after which the home reads memory.
* A ReadUnique under S with several other holders sends SnpUniqueData to one
  sharer and SnpUnique to the rest.
* A CleanUnique whose bit is gone (r = 0) is served as a ReadUnique.
* A WriteBack that crosses a snoop is closed by Comp when the snoop took its
  bit, and is pulled with the downgraded state when the snoop left the bit.
* Agents answer snoops from the writeback buffer while their WriteBack
  waits, and from the cache while any other request of theirs waits.

The specification picks the first sharer in *others* above the requester for
a forward under S and for SnpUniqueData. Agents are a scalarset in the model,
so they have no order, and the model tries every sharer that the table
allows. Every pick the design can make is therefore checked, the specified
one included.

Data is a value of two bits. Agent stores and atomics flip the low bit. The
I/O byte mask is taken to cover exactly the high bit, and an I/O write
always flips the bits it covers. A partial write that drops the owner's
dirty data then leaves a stale low bit, and one that lets the owner's data
win leaves a stale high bit, so both merge faults are visible. The golden
copy is updated on every store, atomic and I/O write.

Channels
^^^^^^^^

Each message class has one slot per agent and line. A send into a full slot
is an error, which also shows that the protocol never needs two messages of
one class in flight for a line. Delivery takes any full slot, so the model
assumes no ordering between messages, within a channel or across channels.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Channel
     - Slot
     - Messages
   * - REQ
     - pending queue
     - Every request. A send is its arrival at the queue, because the
       interleaving of sends already gives every arrival order.
   * - SNP
     - home to agent
     - SnpSharedFwd, SnpUniqueFwd, SnpOnce, SnpUnique, SnpUniqueData
   * - RSP, DAT
     - home or forwarder to agent
     - Comp, CompData, DataPull
   * - RSP, DAT
     - agent to home
     - SnpResp, SnpResp with ``fwd_failed``, SnpRespData
   * - RSP
     - agent to home
     - CompAck
   * - DAT
     - agent to home
     - CopyBack (dirty, clean, invalid) and the atomic operand

Any message that its receiver does not expect in its current state stops the
run with an error. This covers a response with no request outstanding, a
Comp for an upgrade that has lost its copy, a CompAck, snoop answer or
CopyBack that the tracker does not wait for, and a second DataPull.

Checks
^^^^^^

The invariants are checked in every state.

* At most one agent holds the line in M or E, and then no other agent holds
  it, in its cache or in its writeback buffer. At most one copy is dirty.
* Every valid copy, cached or in a writeback buffer, equals the golden copy.
  Every memory read that serves a requester returns the golden copy, and an
  atomic executes on it.
* Every agent that holds the line has its bit in the filter, or is the
  requester, a snoop target or the forward target of the live transaction.
* The filter entry is well formed, and memory is current when the tracker is
  idle and the entry is I or S.
* An observer logs arrivals per line. Each requester's completion (its
  CompData, its Comp, or the DataPull of a WriteBack) must be the oldest
  logged arrival, so completions follow arrival order and each request
  completes exactly once.
* Deadlock freedom. Every message handler always fires, and a decision is
  always possible for an idle tracker with a waiting request. A deadlock is
  therefore a busy tracker with no message in flight, or a busy agent whose
  request is neither queued nor tracked, and both are invariants. rumur's
  own deadlock check cannot see such a state, because stores and new
  requests stay enabled in it.

Cover points make the cases below reachable, and a cover point that is never
hit fails the run:

* a snoop that crosses a WriteBack and is answered from the writeback
  buffer, a dirty line forwarded from that buffer, and a WriteBack closed by
  Comp because its bit was taken;
* an upgrade whose copy was invalidated in flight, and an upgrade from O
  granted M;
* a forward to a holder that dropped the line, and a dirty owner forwarding a
  shared copy;
* a ReadUnique with several holders that takes dirty data, and one that takes
  clean data by SnpUniqueData;
* a partial I/O write merged over dirty data, a full I/O write that drops
  dirty data, and a ReadOnce served with dirty data by SnpOnce;
* an atomic whose requester holds the line dirty and gives it up to the
  home's SnpUnique while its Atomic is outstanding;
* a back-invalidation that writes dirty data to memory;
* a forward retired by the requester's CompAck, a ReadUnique that snoops
  several holders under S, and a WriteBack pulled after a snoop downgraded
  its copy.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* The run has one line, where the requirements ask for two. No rule reads
  the state of two lines, so a two-line run is the product of two one-line
  runs and checks nothing more. Even with the lines as a scalarset it has
  about 1.2 × 10\ :sup:`13` states, half the square of the one-line count, and
  it does not finish in five minutes (see Results). Anything that couples
  lines in the design, such as the tracker pool, request-buffer entries,
  credits, data buffers and link buffers, is not modeled here.
* Request credits, link credits, parking, the filter capacity and the choice
  of victim are not modeled. A back-invalidation may start at any time the
  line has a valid entry and an idle tracker.
* Atomic opcodes, sizes and error completions are one operation on the low
  bit. The byte mask is one fixed half of the line.
* Error responses, misaddressed requests and resets are not modeled.
* The I/O requester has at most one request per line, and ordering per AXI
  ID is not modeled.
* The sharer pick is not the specified one but every allowed one (see above).

Results
^^^^^^^

As measured by ``make model`` on the 8-core build machine while other jobs
shared it (load average about 12). The time is the verifier's own run time.
Translation and compilation of both models took about 80 s more.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Configuration
     - States
     - Rules fired
     - Time
   * - 3 agents, I/O requester, 1 line
     - 4,883,940
     - 15,091,380
     - 89 s
   * - 2 lines, heuristic symmetry
     - over 1,630,000
     -
     - stopped after 300 s
   * - 2 lines, exhaustive symmetry
     - over 410,000
     -
     - stopped after 300 s

Checked against the specification as it now stands, the model needed no
change in its rules. We added the last three cover points above, so the
state count is that of the earlier run. The same run took 73 s with little
other load and 278 s at a load average of about 40. The last ``make
model`` run, on all eight threads at a load average of about 6, gave the
same state count in 32 s.

The two-line runs were made by hand on the same model with ``LINE_COUNT``
set to 2, so agents and lines are both scalarsets, and with rumur's packed
state, on three threads at a load average of about 26. With the default
heuristic symmetry 0.39 million states were still queued when the run was
stopped, and the queue was growing. Exhaustive symmetry canonicalizes more
states but expanded a quarter as many in the same time. Neither run found an
error up to where it was stopped. Their progress lines give each thread's
own count of rules fired, which is why that column is left empty.

Every invariant held and every cover point was hit. We also checked, once and
outside ``make model``, that from every reachable state a state with no open
transaction, no queued request and no message in flight is reachable. That
liveness run found no error over the same 4,883,940 states and took ten
minutes, too long for ``make model``.

Cases found
^^^^^^^^^^^

The decision tables held. Each case below has a directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 42 38 20

   * - Trace
     - Rule
     - Test
   * - Agent A holds S and sends CleanUnique, then drops the line silently.
       The home decides with A's bit set (r = 1) and sends Comp(E). A has
       no copy to upgrade.
     - An agent keeps its copy while its CleanUnique waits. It may still
       lose it to a snoop, and the home then serves the request as a
       ReadUnique.
     - ``upgrade_lost_copy``
   * - Agent A holds E and sends Atomic. The home snoops every holder but A,
       executes on memory and leaves A's copy stale. Found with the
       requester left out of the snoops on purpose.
     - The Atomic snoops the requester when its bit is set, and the
       requester answers that snoop while its Atomic is outstanding.
     - ``atomic_self_snoop``
   * - The I/O requester sends ReadOnce to U(A). A answers SnpOnce with data
       and keeps E, then stores before the home completes the read.
     - A ReadOnce returns the line as it was when the holder answered. Later
       stores by the holder are not seen, and a test must not expect them.
     - ``read_once_store``

``upgrade_lost_copy`` passes with the snoop engine, ``atomic_self_snoop``
with atomics and ``read_once_store`` with the I/O ports.

The reference model of the top-level testbench compared an I/O read with the
line as it stood when the read beat arrived, which is the expectation the
third rule forbids. It now takes the data of the SnpOnce answer when the
holder answered with data.

Pipeline model
--------------

``dv/murphi/pipeline.m`` follows one slice's request path from the arbiter
grant to the commit, one rule firing per clock cycle. A request passes A0
(grant and tracker reservation), A1, and F1 to F5. F1 reads the set row from
the RAM, overlays the write-queue row of the same set and looks the line up
in the line CAM. F2 is a register stage, because SECDED is abstracted away.
F4 decides on the view it carries, and F5 commits the row into the write
queue, allocates or links in the tracker and BI tables and updates the
request buffer. The tables are the ones the RTL keeps: request-buffer
entries with their chains, one arrival queue per partition, the replay
queue, trackers with pending lists, the BI entries, the park queue, the RAM
rows and the write queue.

Normal operation in the model runs as follows.

* An arrival takes its requester's reserved entry. The ingress CAM chains it
  behind an older request for the same line that has not committed,
  whatever its partition, and otherwise appends it to its partition queue.
* A0 grants the replay queue first. A new request is granted only while more
  than one tracker is free, and it reserves one of them. The arbiter choice
  between two partitions is free.
* A request with no owner that hits takes its reserved tracker and pins the
  way. A miss takes an invalid unpinned way, or the lowest valid unpinned way
  as victim. A valid victim needs a free BI entry and a free handover
  tracker, both claimed at F4, and the commit moves the victim line into the
  BI entry.
* A request whose line has an owner links behind it and gives its tracker
  back. The chain behind the request moves into the pending list with it.
* A tracker finishes at any cycle after its commit. With a pending list it
  pushes the head onto the replay queue, and the head takes the same tracker
  over at F4. With an empty list it leaves the owner view in the next cycle
  and drains for ``DRAIN_CYCLES``, keeping its way pinned. A LINK from a
  request that saw it as owner sends it to handoff, visible again. At the
  end of the drain it frees and releases its pin. A BI entry finishes the
  same way, and its head replays as a miss on the handover tracker.
* Each row written by a decision is kept in a golden copy. The write queue
  merges rows of one set and drains every row whose bank F1 is not reading.

Parking works as the architecture describes. A miss parks with its tracker
when every way is pinned (way-wait), or when a victim needs a BI entry and
none is free or a tracker already waits for one (BI-wait). A tracker of a set
with a parked tracker that finishes hands its way to the oldest parked
tracker of the set. That tracker wakes when a BI entry is free, its replay
installs into the handed way, and the finished line and its pending list
move into the BI entry, with the finished tracker as the handover tracker. A
draining tracker hands nothing. A tracker that frees wakes every way-wait
tracker of its set, oldest first, and a way-wait park that commits within
``COMMIT_WINDOW`` cycles after a free of its set wakes at once. The oldest
BI-wait tracker wakes when a BI entry and a free tracker are both there, and
gives back what its replay does not use.

Scrubs run beside the requests, because a scrub is one more operation that
reads and writes rows under the same forwarding rules. A scrub takes an A0
slot that no replay takes, either a free one or in place of a new request,
and carries its set instead of a line. It reads the RAM row and the
write-queue row at F1 and takes the F5 commit of its set at every stage, as
a request does, but it has no line, owner, pin or tracker and decides
nothing at F4. The RAM row of set 1 may start with a correctable error,
which the next RAM write of the row removes. An operation logs the error
when it decides on its own RAM read of it, with no write-queue row or later
commit in its place. An operation that logs always writes its row, and a
scrub writes its row only then. A commit that writes no row is not taken by
the stages behind it.

Sizes
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Model
     - Note
   * - Requesters and partitions
     - 2
     - one reserved entry each, no shared pool
   * - Request-buffer entries
     - 2
     - 3 with a shared entry, not run to the end (below)
   * - Trackers
     - 3
     - one kept as the handover reserve
   * - BI entries
     - 1
     -
   * - Sets and banks
     - 2
     - one set per bank
   * - Ways
     - 2
     -
   * - Lines
     - 4
     - three in set 0, one in set 1
   * - Write-queue rows
     - 2
     -
   * - ``DRAIN_CYCLES``
     - 4 cycles
     - 6 in the RTL
   * - ``COMMIT_WINDOW``
     - 3 cycles
     - 6 in the RTL
   * - Scrubs
     - set 1, one in flight
     - no pointer, interval or owed count
   * - Errors
     - one, correctable
     - in the RAM row of set 1 at reset, or none

Abstractions
^^^^^^^^^^^^

* A transaction is a tracker that stays running for any number of cycles.
  Snoops, memory, data and CompAck are not modeled.
* A filter entry is a valid bit and a tag. States, owners and sharers are
  left out, and so is SECDED. Links and parks write no row.
* By default a hit keeps its line valid. Setting ``DROPS`` lets a hit or a
  takeover leave the way invalid (an Evict or Atomic), so a takeover
  reinstalls its line into its own pinned way. The RTL also lets any request
  take an I way that only trackers of its own line pin, as when it follows a
  draining tracker on that line. The model leaves this case out.
* By default the victim is the lowest valid unpinned way. Setting
  ``VICTIM_CHOICE`` tries both, which stands for the rotating pick.
* At most one transaction finishes per cycle. Credits, partition weights and
  caps, and the parked limit per partition are not modeled.
* Pins are sampled in F2, as in the RTL, and F2 to F4 add the way of every
  commit that pins one. The owner view is read in F1. The model's window
  from the F1 read to the commit is therefore 4 cycles and from the pin
  sample 3, so ``make model`` runs a drain of 4 and a window of 3, the
  shortest that the model's pipeline allows. The RTL's 6 and 6 cover its
  longer paths. A longer drain only accepts LINKs longer and delays frees,
  and a longer window only adds wake-ups whose retries park again. The run
  with 6 and 6, made by hand, is listed under Results.
* A gift goes only to a parked tracker whose retry is not in flight, so a
  receiver never starts without the handed way. The RTL case in which a
  receiver starts elsewhere and releases the giver is not modeled.
* A scrub may take any slot that no replay takes, so the scrubber's issue
  rules are left out. Scrubs read set 1 only, at most one is in flight, and
  one issues only while the error is in the RAM or an operation of set 1 is
  in the pipeline or an arrival queue. Anywhere else a scrub reads the
  committed row, writes nothing and is no different from an idle slot. In
  the slice two scrubs in flight always read different sets.
* No scrub issues while a tracker is parked or a BI entry is in use. Only
  set 0 can fill and take victims, so these states add nothing to what a
  scrub of set 1 meets. At this size the model does not reach a scrub held
  by a full write queue, which ``scrub_stage_hazards`` checks.
* While the error is in the RAM only requests of set 1 arrive. Once it has
  left the RAM and no operation carries it, the log count is cleared, so
  that the state joins those of a run without the error. Uncorrectable
  errors, the wake-up from a way that a scrub frees and the fields of the
  log are not modeled.

Checks
^^^^^^

Idle fields are undefined. The checks are the following.

* The F4 view equals the committed tables after the F5 commit of the same
  cycle: the row equals the golden row and the line CAM result names the
  live owner. A new request may instead name an owner that is still draining
  its line, and its LINK must find that owner still draining.
* A line has at most one live owner (tracker or BI entry), and a filter row
  never holds one tag twice.
* RAM and write queue together hold the golden rows, with one queued row per
  set.
* A way pinned by a tracker that is not draining holds its line or is
  invalid, each way has at most one such tracker, and an owned line in the
  filter sits in its owner's way. A new request may hit the way of a
  draining tracker of its own line and start on it, so a draining tracker
  may share its way.
* Every buffer entry in use is in exactly one place: a partition queue, a
  chain, a pending list or in flight as a new request. Each live request
  holds a ticket equal to the number of older live requests of its line,
  the tickets of a line are distinct and match the count of issued but not
  completed requests, and a tracker completes only with ticket 0.
* A replayed head is the head of its owner's list, a link finds the owner it
  decided on, and a request that takes a new way passes no parked tracker of
  its set.
* A scrub decides on the committed row and writes back that row unchanged.
  The error is logged at most once, and once a scrub that read it from the
  RAM has committed, the RAM row holds no error or the write queue holds a
  row of its set.
* Progress is checked by draining. From any state with an empty pipeline
  the model may stop arrivals and finish the lowest running transaction
  every cycle. The drain must reach a slice with no tracker, BI entry or
  entry in use, and 16 cycles without a completion, a commit that is not a
  re-park, or a freed tracker or BI entry is an error.

We planted three faults to see the checks fire: no wake-up for BI-wait
trackers (caught by the drain check), no chaining for the second partition
(out of order), and a victim line left out of the commit snoop (line CAM
view). For the drain we planted three more, listed under Results.

Results
^^^^^^^

``make model`` runs the default sizes with the drain. The default run was
timed by ``make model`` and the run with the RTL's values by hand, both at
a load average of about 12. The planted runs were made while other jobs
loaded the machine far more (load average 20 to 50), which made them three
to four times slower. The run with the RTL's values is not part of ``make
model`` because it takes longer than five minutes.

The last ``make model`` run, on all eight threads at a load average of
about 6, gave the default run's 4,000,667 states in 93 s. On two threads
(``MODEL_THREADS=2``) at a load average of about 7 the same run took
374 s, past the five minutes, so ``make model`` is meant to run on all
threads.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Run
     - States
     - Time
     - Result
   * - Default, drain 4, window 3
     - 4,000,667
     - 184 s
     - no error, every cover point hit
   * - Drain 6, window 6, as in the RTL
     - 12,528,165
     - 568 s
     - no error, every cover point hit
   * - Planted: drain 3
     - 20,935
     - 7 s
     - link to an owner that has freed
   * - Planted: no wake-up on a free, drain 4, window 3
     - over 820,000
     - stopped after 7 min
     - no error up to there
   * - Planted: window 0, drain 4
     - over 820,000
     - stopped after 7 min
     - no error up to there

Scrubs and the correctable error are part of the default run since the
scrubber was specified. On all eight threads, as ``make model`` runs it,
its 5,658,202 states took 240 s, within the five minutes, with other jobs
on the machine at a load average of about 5. The same run took 314 s while
a layout run shared the machine, and 504 s on three threads
(``MODEL_THREADS=3``), against 223 s for the 4,000,667 states of the run
without scrubs on those three threads. Setting ``SCRUBS`` and ``ERRORS`` to
false gives back the run without them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Run, with scrubs and the error
     - States
     - Time
     - Result
   * - Default, eight threads
     - 5,658,202
     - 240 s
     - no error, every cover point hit
   * - Default, three threads
     - 5,658,202
     - 504 s
     - no error, every cover point hit
   * - Scrubs also while a tracker is parked or a BI entry is in use
     - 8,946,112
     - 1218 s
     - no invariant failed, no scrub held by a full write queue
   * - Scrubs of both sets, the error striking either row at any cycle
     - over 4,460,000
     - stopped after 9 min
     - no error up to there, 1.1 million states queued
   * - Planted: a scrub keeps its error when a newer row replaces its own
     - 865
     - 1 s
     - error logged twice
   * - Planted: a request keeps its error when a newer row replaces its own
     - 743
     - 0 s
     - error logged twice
   * - Planted: a scrub that logs writes nothing
     - 707
     - 0 s
     - error a scrub has read stays in the RAM
   * - Planted: a scrub takes no forwarded row
     - 767
     - 0 s
     - scrub row is not the newest row

The second and third runs were made under a load average of 20 to 40. The
cover points of the scrubs are a scrub that writes a corrected row (31
hits), a scrub that decides on a newer row while the error is in the RAM
(20) and a request that logs the error (38). The scrub runs found no
counterexample, so no test comes from them.

The cover points of the drain are a LINK to a draining owner and a new
tracker on the way of a draining one. A way-wait tracker woken by a free,
and a park woken by the window, have no cover point, because we expect
neither at this size. A new request issues only while two of the three
trackers are free, one being kept for handovers, so it cannot find both
ways of its set pinned by others. A way-wait park then needs a parked
tracker already in the set, which the next tracker of the set to finish
hands its way. The two planted faults on these rules found nothing up to
where they were stopped. ``way_wait_wake`` checks both rules at the top
level, with 16 ways and 17 trackers.

The drain 3 run fails on the second case below: a request sees the owner
at F1 in the cycle it finishes, and the owner frees before the LINK
commits.

The runs below were made with the linger, before the drain, and have not
been repeated. The default run does not check a hit that drops its line,
nor a shared entry.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Run, with the linger
     - States
     - Time
     - Result
   * - Default
     - 3,000,165
     - 134 s
     - no error
   * - ``DROPS``
     - 10,240,028
     - 526 s
     - no error
   * - ``DROPS`` and ``VICTIM_CHOICE``
     - 11,520,242
     - 428 s
     - no error
   * - Three entries with a shared one, ``DROPS``
     - over 3,600,000
     - stopped after 5 min
     - no error up to there

Decisions
^^^^^^^^^

The model fixes the following points, which the RTL must follow.

* F1 reads the RAM, the write queue and the line CAM as they stand at the
  start of the cycle. The F5 commit of the same cycle reaches F1 through the
  commit snoop below, not through the write queue.
* Every stage from F1 to F4 compares its set and line with the F5 commit of
  each cycle and takes over the new row and the new owner. A commit carries
  at most two owner changes: the request's own line, and a victim line that
  is now owned by its BI entry.
* In a cycle the write queue drains first and the F5 row enters afterwards.
  A row drains only into a bank that F1 does not read. When the queue is
  full at the start of a cycle, every row drains and F1, A1 and A0 hold.
  A merged row keeps its place in the queue.
* An arrival in the cycle its chain head commits joins the chain, and the
  commit carries it into the pending list.
* The F4 decision claims the BI entry and the handover tracker in its own
  cycle, and the wake logic of that cycle sees the claim.
* A tracker that finishes with an empty list is out of the owner view from
  the next cycle and frees ``DRAIN_CYCLES`` cycles after its done cycle. A
  LINK committed in the last drain cycle wins, and the owner hands off
  instead. A LINK to a draining owner is also a commit-snoop owner change,
  so younger stages see the owner again.
* A new request that finds no owner may hit the way of a draining tracker
  of its line. It starts its own tracker on that way, and both pin it until
  the drain ends.
* A finishing tracker hands its way to the oldest parked tracker of its set
  that has no way yet. When that tracker is already woken and replaying,
  nothing is handed and the finishing tracker hands off or drains. A
  draining tracker never hands its way.
* A tracker that frees at the end of its drain wakes every way-wait tracker
  of its set. A way-wait park that commits up to ``COMMIT_WINDOW`` cycles
  after a free of its set wakes at once, because its pins were sampled
  before that free. A woken way-wait tracker that needs a victim claims a
  BI entry like a new miss, or parks BI-wait.
* A miss parks way-wait when its set has any parked tracker, and BI-wait
  when any tracker waits for a BI entry, so parked trackers are never
  overtaken. A handed replay always needs a BI entry, even when the handed
  way is invalid.
* A takeover uses the pinned way of its tracker, whether or not the line
  is still valid there.
* Only the operation that decided on its own RAM read of an error logs it,
  and it writes its row even when its decision changes nothing (a LINK or a
  park). A scrub writes its row exactly when it logs.
* A scrub that writes no row is not a forwarding source, and the operation
  behind it decides on its own read. The model cannot show why, because its
  error is there from reset: in the RTL an injection can corrupt the RAM
  row between the two reads, and the operation behind would then correct
  the error by its write without logging it.

Cases found
^^^^^^^^^^^

Cycles count from the first one shown. The first three cases were found
with the linger. The second and third are about the window that the drain
now covers, and the drain 3 run shows the LINK check still catching the
second. The last row is the rule of the drain that the model does not
reach at its size (see Results), so its test was written from the
architecture notes.

.. list-table::
   :header-rows: 1
   :widths: 44 36 20

   * - Trace
     - Rule
     - Test
   * - A new request A for line 0 decides at F4 in cycle 1 to install into
       way 0, and B for line 1 reads the empty row at F1 in the same cycle.
       A commits in cycle 2 while B is in F2. With the commit taken only at
       F3 and F4, B decides in cycle 4 on a row without line 0.
     - Every stage from F1 to F4 takes the F5 commit of its set and line.
     - ``same_set_commit``
   * - Line 3's tracker finishes with an empty list in cycle 1, in which a
       new request for line 3 matches it at F1. With a linger of 4 cycles the
       tracker frees at the end of cycle 5 and the request links to no owner
       in cycle 6.
     - A finished owner takes a LINK for as long as a request that saw it
       can take to commit, 4 cycles in the model and ``DRAIN_CYCLES`` in
       the RTL.
     - ``drain_link``
   * - Line 0's tracker finishes in cycle 1 and lingers. A new request for
       line 0 matches it at F1 in cycle 4. The tracker frees at the end of
       cycle 6, and the request reaches F4 in cycle 7 with an owner that is
       gone.
     - With the linger an F1 hit restarted the count. With the drain the
       owner is out of view from cycle 2, and the request starts a new
       tracker on the way the draining owner still pins.
     - ``drain_writeback``
   * - Every way of a set is pinned and a miss to the set parks way-wait. The
       trackers finish with empty lists while the miss is still in the
       pipeline, so none hands it a way, and they drain and free.
     - A freed tracker wakes every way-wait tracker of its set, and a park
       that commits within the window after such a free wakes at once.
     - ``way_wait_wake``

The directed tests reach these windows through the slice's ports. Each one
sweeps the cycle at which the second request is sent over about 20 cycles
around the end of the first transaction, with fixed mesh and memory
latencies, so that every alignment between the two is hit. ``drain_link``
ends the first transaction with an Evict and ``drain_writeback`` with a
dirty WriteBack whose memory write is still outstanding. ``way_wait_wake``
pins the 16 ways of a set with Evicts whose Comps are held back, and sends
the miss from 40 cycles before to 12 cycles after their release.
``drain_free_way`` checks that the pin a draining tracker keeps does not
show at the ports: a miss that arrives 1 to 12 cycles after the CompAck of
an Evict in a full set takes the Evict's empty way, and no other line of
the set becomes a victim.

How the RTL takes these rules
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The trackers keep no visible linger. A tracker that finishes with an empty
list leaves the owner view in the next cycle and drains for
``DRAIN_CYCLES`` (6), accepting a LINK from any request that saw it as owner.
Since a request can match only while the owner is visible, the drain counts
from the last cycle a request could have matched, which is what the restart
rule of the linger gave. A draining tracker hands no way over, and a freed
tracker wakes every way-wait tracker of its set instead. The model now
follows these rules.

Stashing model
--------------

``dv/murphi/stash.m`` checks stashing into a named agent's cache. It carries
the protocol model's rules for one line and adds the three stash requests,
the offer to the target and the home's drop and decline rules. A producer R
names a target agent T. The home decides the stash once, with T as the
grantee, and offers the line to T with SnpStash. T answers with SnpResp and
an accept bit, at once.

Normal operation runs as follows.

* StashOnceShared and StashOnceUnique come from an agent in any state, with
  a target. The home sends R a StashDone, which grants nothing, at the
  decision. R's state changes only by snoops, and R may be snooped for the
  line while its request is open, before or after its StashDone.
* A StashOnceShared is decided as a ReadShared by T. Its offer goes at the
  decision, and only once T has accepted does the home send the forward
  (SnpSharedFwd with T as forward target) or read memory. T's CompAck
  retires the forward.
* A StashOnceUnique sends SnpUnique to every holder, R included, and
  collects the data at home. The new entry is U(T). Once every answer is
  in, the offer goes, and an accepting T gets CompData(M) with dirty data
  that came home, else CompData(E) from memory.
* The I/O requester sends WriteUniqueFullStash and WriteUniquePtlStash.
  Every holder, T included, gets SnpUnique. Once every answer is in, the
  line is whole at home and the offer goes. An accepted write stash sends
  CompData(M) to T and writes no memory.
* T accepts only with the line in I and no request of its own open for the
  line, a waiting WriteBack included, and it may always decline. From its
  accepting answer until its CompAck, the stash is an open request of T's,
  so T sends no request for the line and gets no snoop for it.
* On a decline the home makes memory current (the dirty data of a
  StashOnceUnique, the line of a write stash). A replay step of the tracker
  then removes T from the entry as an Evict by T would. The tracker keeps
  the line until that step.
* The B of a declined write stash goes in the step in which memory takes
  the line, ahead of the replay. The I/O requester may then send its next
  write, which waits in the pending queue for the replay.
* A StashOnce is dropped when T is R or T's bit is already set. The home
  may also drop any stash at its decision, which stands for a set with no
  free way and for a target outside R's partition. A dropped StashOnce is
  its StashDone alone, and a dropped write stash runs as the plain
  WriteUnique.

The transaction finishes on R's CompAck, the offer's answer, T's CompAck
when T accepted, the replay when T declined, and every snoop answer.

Size and what the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The model has three agents, the I/O requester and one line. That is the
smallest size at which a stash from R meets both a third holder and a
request of T's own, such as a ReadShared, CleanUnique or WriteBack of T's
that waits behind the open stash. To finish within five minutes the model leaves
out the following, which the protocol model checks without stashing.

* Atomic, ReadOnce and the plain I/O writes. A plain WriteUnique is run only
  as a dropped write stash.
* ReadUnique from an agent. Its decision rows are still reached by a
  CleanUnique whose copy was invalidated in flight.
* Back-invalidation.
* More than one stash per line. A stash is sent only while no other stash
  is queued or open on the line, so T never declines because a stash of
  its own waits. The one exception is the I/O requester's next write stash
  after the B of a declined one, which may be sent before the replay.

It also leaves out what needs more than one slice, or registers.

* ``txn_id`` values are not modeled, so the home's use of the ``txn_id``
  that T returns when it accepts is not checked. A mix-up needs offers from
  two slices, or a forward whose ``txn_id`` equals one of T's own, and the
  testbench covers both (``stash_two_slices``, ``stash_forward_txn``).
* Sets, partitions and the cross-partition stash bit are only the free drop
  above. The counters are not modeled.
* A failed memory read in a partial write stash, a target that names no
  agent, and the other error cases.

Checks
^^^^^^

The model keeps every invariant and deadlock check of the protocol model:
one writer or many readers, at most one dirty copy, every copy equal to the
golden value, every holder in the filter or in a live transaction, a well
formed entry, memory current when the line has no owner, completions in
arrival order and exactly once, and no transaction or request that no
message in flight will move. Stashing adds these checks.

* An agent with an accepted stash is the target of the live transaction,
  and has accepted its offer.
* The replay after a decline is the one step a tracker takes with no
  message in flight, and the deadlock invariant allows for it.
* R's StashDone carries no grant. T's CompData grants S or E for a shared offer
  and E or M for a unique one, and it finds T in I.
* No snoop reaches T while its stash is open.
* The offer and its answer use T's snoop and snoop-answer slots, so an
  offer sent while a snoop to T or T's answer is in flight is an error.
* The B of a declined write stash goes only when memory holds the written
  line and the replay is the one step left. Together with the rule that
  the home decides only for an idle tracker, this keeps the line with the
  stash's transaction from the B to the replay, so no request is decided
  in between. The B counts as the write's completion in the arrival-order
  check.

The cover points below must all be hit.

* A StashOnceShared placed from memory and one forwarded by its own
  requester. A stash forward to a holder that dropped the line, and one
  retired by T's CompAck.
* A StashOnceUnique that snoops its own requester, one that places dirty
  data, and a declined one that writes dirty data to memory.
* A full and a partial write stash placed, a partial one merged over dirty
  data, and a write stash to a target that holds the line.
* Each drop: T is R, T's bit is set, and the home's free drop of a StashOnce
  and of a write stash.
* A StashOnce requester snooped before its StashDone, in a dirty state too,
  and one snooped after its StashDone while its next request, a WriteBack,
  waits.
* T declining with its own ReadShared, CleanUnique or WriteBack waiting.
* A decline replay that leaves the line with an O owner.
* An I/O write sent between the B of a declined write stash and its
  replay, and a replay with a request waiting behind that B.

The cover points of the protocol model that the model still reaches are
kept.

Results
^^^^^^^

The first run below is the last ``make model`` run, on all eight threads
at a load average of about 6. On two threads (``MODEL_THREADS=2``) at a
load average of about 7 it took 86 s. The time is the verifier's own run
time.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Configuration
     - States
     - Rules fired
     - Time
   * - 3 agents, I/O requester, 1 line
     - 2,855,148
     - 7,941,936
     - 22 s
   * - The same, with back-invalidation and agent ReadUnique, by hand
     - 8,564,844
     - 24,402,016
     - 401 s
   * - The first, with more than one stash per line, by hand
     - over 37,600,000
     -
     - stopped after 1,200 s

In the first run no invariant failed, no deadlock was found and every
cover point was hit. Before the B of a declined write stash moved ahead of
the replay, the same run had 2,839,452 states. The second and third runs
were made on the model as it was then. The second run was made by hand on
a copy of the model with back-invalidation and agent ReadUnique put back. It found no invariant
failure or deadlock either. Only the cover points of ReadOnce, Atomic and a
second stash, all still left out, were not hit. The run is not part of
``make model`` because it takes longer than five minutes.

The third run was also made by hand, on a copy that lets any number of
stashes wait on the line, so that T can decline because a stash of its own
waits. It was stopped after 20 minutes with over 6 million states still
queued and the queue growing, and it had found no error up to there.

We also ran two planted copies of the current model by hand, which are not
kept. With the B of a write stash sent when the offer goes, the check on
the early B failed at 32 states. With the home allowed to decide a request
while a declined write stash waits for its replay after its B, A1's
CleanUnique behind a write stash that A1 declined was decided on U(A1) and
got a Comp for a copy it had lost (703,134 states, 34 s).

Review findings checked
^^^^^^^^^^^^^^^^^^^^^^^

For each serious finding of the stashing review that a one-slice model can
show, we took the fix out of a copy of the model and ran the copy. The
copies are not kept. Each fault was found, in under half a minute. The
finding that T could not match the stash CompData by HTID needs ``txn_id``
values and two slices, so this model cannot show it.

.. list-table::
   :header-rows: 1
   :widths: 22 22 18 38

   * - Fix taken out
     - Change to the copy
     - Found as
     - Trace
   * - The decline replay removes T
     - The replay step leaves the entry as it is.
     - Comp for an upgrade that lost its copy (577,198 states)
     - A0 and A1 share the line. A write stash names A1, and A1's
       CleanUnique waits behind it. The stash snoops A0 and A1, and A1
       declines the offer because its CleanUnique waits. The entry stays
       U(A1), so the CleanUnique is decided with r = 1 and A1 gets Comp(E)
       for a copy it has lost.
   * - The offer waits for every snoop answer
     - The offer goes as soon as the line is whole. A full write is whole
       at the decision.
     - second snoop in flight (1,471 states)
     - A1 holds E and a write stash names A1. The decision sends A1 both
       its SnpUnique and the offer.
   * - The same, with the offer in a slot of its own
     -
     - every copy holds the golden value (2,127 states)
     - A1 holds E and a write stash names A2. A2 accepts the offer and
       takes CompData(M) with the I/O data while A1's SnpUnique is still
       in flight, so A1 still holds the old line.
   * - The StashOnce completion carries no grant
     - The completion grants I and R takes that state.
     - memory read returns stale data (43,202 states)
     - A1 reads the line and stores, so it holds M. A1 sends a StashOnce
       that the home drops, and drops its dirty copy on the completion. A1's
       next ReadShared is served from stale memory. With the home's free
       drop removed, the same happens to a StashOnce that names A1 itself
       (15,011 states).

The copy with the offer in a slot of its own was also run with the copy
checks of the agents left out and the offer's answer in a slot of its own,
to see the data go wrong. A2 holds M, and A0's StashOnceUnique names A1. A1
accepts before A2 has answered its SnpUnique, and the home reads stale
memory for A1 (8,371 states). With StashOnce requests left out as well, a
write stash naming A2 while A1 holds M gives A2 CompData(M) before A1 is
invalidated, and two dirty copies exist (1,288 states).

The review's own trace for the last finding, a completion granting I that
passes the SnpSharedFwd of a placed stash, is a longer path to the same
error.

Decisions
^^^^^^^^^

The architecture notes leave these points open, and the model fixes them.

* The home sends R's StashDone at the decision, so it may pass the stash's
  snoops of R, and R's CompAck may arrive before the offer is answered.
  R may then send its next request for the line, which waits behind the
  stash. A WriteBack sent that way answers the stash's snoop from the
  writeback buffer.
* R must ignore the state field of a StashOnce's StashDone and change its
  state only by snoops. The completion of a dropped StashOnce is the same
  StashDone.
* A StashOnceShared has no snoop before its offer, so the offer goes at the
  decision. The forward or the memory read follows the accepting answer.
* The forward of a StashOnceShared may go to R itself, when R is the owner
  or the chosen sharer. Under S the sharer is chosen as for a ReadShared,
  with T in R's place. The model tries every sharer.
* From its accepting SnpResp until it has sent its CompAck, T treats the
  stash as an open request on the line. It sends no request for the line,
  and the home sends it no snoop for the line.
* The decline replay removes T as an Evict by T would, so a declined
  StashOnceShared from U(P) leaves O(P) with P alone, not U(P). An Evict
  leaves the same entry.
* A declined StashOnceShared has moved no data and writes nothing to
  memory. A declined StashOnceUnique writes the dirty data that came home,
  and a declined write stash writes its line.
* In the model a declined partial write stash writes the whole merged line,
  which the home already holds, so memory ends as the masked write of the
  plain WriteUniquePtl would leave it. The slice writes the whole line only
  when dirty data came, and otherwise makes the masked write of the I/O
  bytes, with the same result in memory.
* The offer and T's answer to it use T's SNP and RSP paths like any snoop.
  Because the offer waits for every other answer, T never has another snoop
  or answer of the same line in flight.
* The B of an accepted I/O write stash is sent once T's CompAck has
  arrived. The B of a declined one is sent once memory has taken the line
  write, before the decline replay, as the slice does. The line stays with
  the transaction until the replay, so a request that arrives after the B,
  the I/O requester's next write included, waits for the replay and then
  sees the written line.

Cases found
^^^^^^^^^^^

The model found no fault in the stashing rules. It stopped once on one of
its own invariants, which required an agent that had accepted an offer to
be the accepted target while the accepting answer was still in flight. The
invariant allows for that answer.

Each trace of the review findings above is run at the slice's ports by a
directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 40 38 22

   * - Stimulus
     - Expected outcome
     - Test
   * - A0 and A1 share the line. An I/O write stash names A1, and A1 sends
       CleanUnique right after it, so that it arrives behind the stash.
     - A1 declines the offer. A1's CleanUnique is served as a ReadUnique
       with CompData(E) holding the I/O data, and A1 never gets a Comp for
       it. Memory holds the I/O data.
     - ``stash_decline_upgrade``
   * - A1 holds E. An I/O write stash names A1, with the SNP path to A1
       slow.
     - The offer reaches A1 only after A1's SnpResp to the SnpUnique. A1
       may accept and then holds M with the I/O data.
     - ``stash_write_slow_holder``
   * - A2 holds M. A0 sends StashOnceUnique naming A1, with A2's snoop
       answer held back.
     - The offer reaches A1 only after A2's SnpRespData. An accepting A1
       gets CompData(M) with A2's data, and memory is not read.
     - ``stash_unique_held_owner``
   * - A1 holds M. An I/O write stash names A2, with A1's snoop answer held
       back.
     - The offer reaches A2 only after A1's answer. An accepting A2 gets
       CompData(M) with the I/O data, and A1 ends in I.
     - ``stash_write_held_owner``
   * - A1 holds M and sends a StashOnce that the home drops (naming A1
       itself, or naming an agent outside its partition).
     - A1 gets a StashDone, keeps M and its data, and a later ReadShared
       from A0 gets A1's data by a forward.
     - ``stash_dropped_owner``
   * - A1 holds M and sends StashOnceShared naming A2, with the SNP path to
       A1 slow, so that the StashDone reaches A1 first.
     - A1 keeps M until the SnpSharedFwd, then forwards to A2 and holds O.
       A2 gets CompData(S) with A1's data.
     - ``stash_shared_owner_slow``

Bandwidth regulators
--------------------

The protocol model is not affected by the memory bandwidth regulators,
because they add no message and change no message or decision, only when a
memory access is made and how long an Atomic's DataPull waits. A DataPull
can already wait for an operand slot, and the model leaves its timing
against the snoops free.

The pipeline model is not affected either. It checks the decision view,
line ownership, the rows, the place and order of every entry and the
progress of a drain, with the choice between partitions left free and
transactions that run for any number of cycles. The arbiter's gate only
keeps a partition's new requests in its arrival queue for longer. A head
held there is in the same place as one that lost the partition choice or
arrived later, both of which the model explores, and a tracker waiting on
its regulator is a transaction that runs longer. Replays, which carry the
hand-offs and retries that the model checks, are never gated. We therefore
left the model unchanged.
