Riverbank-HN microarchitecture notes
====================================

A slice is the home for the lines whose PA[15:12] match its slice id. Every
request for one of those lines enters through the ingress against a credit,
waits in the request buffer, and makes exactly one pass through the filter
pipeline per attempt. The ingress fixes the order of each line's requests.
The decision stage of the pipeline is the one place where a line changes
hands: it starts a tracker, links the request behind the line's live owner,
or parks it. Trackers then run the transaction with the snoop engine, the
memory port and the data buffer, and the line stays closed to later requests
until the transaction has finished.

::

   mesh REQ ----+
                +--> ingress --> request buffer --> arbiter --> filter pipeline --> trackers
   I/O AXI x4 --+                (pending lists)    (replay)     A0 A1 F1..F5        BI entries
                                                                                        |
                     +------------------+-------------------+--------------------------+
                     |                  |                   |
                     v                  v                   v
                snoop engine       memory port           egress
                     |                  |                   |
                     v                  v                   v
                 mesh SNP          AXI4 master       mesh RSP, DAT out

   mesh RSP, DAT in --> mesh in --> trackers, BI entries, data buffer
   APB --> registers

The whole slice runs on one 533 MHz clock (1.876 ns) with one active-low
asynchronous reset, ports included. The reset reaches every flop directly,
with no synchronizer, so its release must be synchronous to the clock and is
timed like any other input. Everything seen at the ports is in the
Riverbank-HN slice interface. These notes cover how the units produce it.


Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ingress
     - Mesh REQ sink, request-credit accounting, partition caps, shared
       grants, the line CAM over queued chain heads.
   * - request buffer
     - ``REQ_ENTRIES`` entries, free list, chains, per-line pending lists.
   * - arbiter
     - Replay queue first, then weighted round robin over the partition
       arrival queues, one issue per cycle.
   * - filter
     - Banked filter RAM, SECDED, write queue, line CAM, victim choice and
       the decision.
   * - trackers
     - ``TRACKERS`` entries, one state machine per transaction type, the
       tracker pool and the owner view.
   * - back-invalidation
     - ``BI_ENTRIES`` victim owners with their reserved handover trackers.
   * - snoop engine
     - Expands target vectors into snoop flits and counts answers per HTID.
   * - data buffer
     - One line per HTID, byte-masked writes.
   * - memory port
     - AXI4 master, read IDs by HTID, write IDs by line, read-after-write
       hold.
   * - mesh in and egress
     - Inbound RSP and DAT sinks, outbound SNP, RSP and DAT with link
       credits.
   * - I/O ports
     - Four AXI4 slaves that split bursts into per-line internal requests.
   * - atomics
     - Operand slots and the ALU that works on a data-buffer line.
   * - registers
     - APB block, error log, maps, weights, caps and counters.
   * - scrubber
     - Set pointer, pass count, interval down-counter and owed scrubs. Asks
       the arbiter for pipeline slots to scrub filter rows.
   * - regulators
     - A token bucket per partition for its memory lines, the gates of the
       trackers' memory schedulers and the wait flags.

Besides its own unit (``rb_filter_scrub``), the scrubber touches the
arbiter (the scrub grant), the filter (the scrub through F1 to F5, the row
write apart from the commit, the freed-way event), the park queue (a second
free input) and the registers.

Besides their own unit (``rb_regulator``), the bandwidth regulators touch
the tracker schedulers (the gate, the charges and the waited bits), the
Atomic state machine (the payment before the slot), the back-invalidation
engine (the recorded partition and its write charge), the arbiter (the
issue gate), the ingress (the grant stop) and the registers.

Request path
------------

The ingress takes one request per cycle, from mesh REQ or from one of the
four I/O ports in round robin. It checks the credit the request spends, its
opcode, its slice and the target of a StashOnce, then writes the payload into a free request-buffer
entry and charges the entry as reserved or shared. Arrival order is fixed
when the ingress registers the request (I1). The entry is written a cycle
later (I2), so allocation takes two cycles. A request without a credit is
dropped and logged. A misaddressed one, or a StashOnce whose target names no
agent of the build, takes no entry and is answered with an error Comp.

The ingress also fixes line order. A CAM over the line addresses of queued
chain heads (requests that have not yet committed at F5) finds an older
queued request for the same line. The new entry is then chained behind that
head's youngest follower rather than entering a partition queue. Otherwise
it joins its partition's arrival queue as a new chain head. When a head
commits, its chain becomes the front of the line's pending list, or the
whole list of the tracker it starts, so a line's requests are served in
arrival order whatever their partitions.

The CAM compares at I1, so the matched head may commit before the entry is
written at I2.

* If the head commits in the same cycle as I2, the arrival joins that commit
  as the new chain tail and lands in the owner's pending list.
* If the head committed earlier, the stale match is dropped. The arrival
  becomes a new chain head and links to the owner when it reaches the
  decision.

Credits
^^^^^^^

Each agent has four reserved entries and the rest form the shared pool.
Agents mark every request with the credit it spends and with a demand bit
that says more requests are queued. The ingress grants at most one shared
credit per cycle, round robin over every requester with demand, the I/O
ports included, while the pool has room and the requester's partition is
under its cap. Grants to one agent are coalesced into CreditGrant flits of
up to 15. An agent whose queue empties returns its unused shared credits
with a CreditReturn, which takes no entry, so credits are not stranded with
an idle agent.

An I/O port shows the ingress its queued requests with ``req_valid`` and
``req_next`` (a second request waits behind the first). The port is granted
a credit for each of these two requests and holds at most two. A grant
reaches the port's credit count a cycle after the pick, so a port that held
a single credit could send a request only every other cycle. With two, the
grant for the second request arrives as the first is taken, and a port
sends one request per cycle while it wins every grant and source turn.

A grant reaches the pool count and its partition's charge a cycle after the
pick, so the pick and the adders sit in separate cycles. The pool's room
test counts the grant still on its way. Each partition's cap test is made a
cycle ahead, from the charge, the additions of that cycle and the grant of
that cycle. A return, a release or a move out of a partition therefore
frees room under its cap a cycle later than in the pool. The test can hold a
grant back for a cycle but never passes one over a cap. A cap write counts
from the next cycle, and the requester to move on a map write is picked a
cycle ahead of the move.

An entry frees as soon as its request owns a tracker, so entries measure
waiting requests only. Its credit is returned one cycle after the commit
that freed it. A reserved entry owes the credit to its agent, and a shared
one goes back to the pool.

Partition caps count the shared entries in use and the unused shared credits
held by the partition's members. We keep the unused count per requester and
move it with the requester when its map entry changes, because otherwise
credits granted under the old partition would be spent under the new one
and never come back to the old one. Map changes are applied one requester
per cycle, lowest first. That requester is kept out of grants and of source
selection in its cycle, so the count it carries is exact. An entry stays
charged to the partition it was charged to.

The credit logic is split in two modules. ``rb_ingress`` keeps the
per-agent counts, the I/O port credits, the grant pick and the CreditGrant
flits. ``rb_ingress_charges`` keeps the partition map in force, the pool
count, the partition charges and their cap tests. It takes the grant after
the pick, the CreditReturns, the shared releases and the unused counts that
a move carries. It gives back the map, the requester being moved, the pool's
room test and the registered cap test of each partition. Each of these
comes from a register or a short compare of registers, so the grant pick
still starts from flops.

The ingress counts the REQ link credits that the mesh holds, the pulses it
has sent less the flits it has taken, and drops a flit that arrives while
that count is zero. Such a flit is logged on an error output of its own,
because the flit errors of the link head can take the other output in the
same cycle and in the cycles after it.

A partition gets no shared grant while its regulator's wait flag is set,
and its agents get none while its gate is closed either (see Bandwidth
regulators). The agents keep their reserved credits. Without this stop, a
throttled partition's entries wait long, and its many agents collect every
credit freed in the pool until the pool is theirs.

Request buffer
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Structure
     - Contents
   * - payload array
     - 1R1W RAM of ``rb_req_t``, one per entry.
   * - line flops
     - The line address of every entry, for the ingress CAM.
   * - next pointers
     - One per entry, in flops. Chains and pending lists are singly linked.
   * - chain tails
     - One per chain head.
   * - free list
     - Entries not in use.
   * - list anchors
     - Valid bit, head and tail of every pending list, indexed by HTID.
   * - replay queue
     - ``HTIDS``-deep FIFO of hand-offs and retries.

An entry is in exactly one place at a time: the free list, a partition
arrival queue as a chain head, a chain behind a queued head, the replay
queue, a pending list, or in flight in the pipeline. The head and tail of a
pending list are held by the tracker or back-invalidation entry that owns
the line.

``rb_req_buffer`` holds the entries, the line CAM, the chains, the arrival
queues and the free list. ``rb_req_lists`` holds the list anchors, applies
list moves and commits to them, and holds the replay queue, whose hand-off
records read the list heads. The buffer works out a commit's new head and
tail from its next pointers and chain tails and passes them in. The lists
return the next-pointer write of a LINK, which comes from a register a
cycle after the commit. The buffer applies it to the next pointers and
forwards it to a replay of the old tail in that cycle.

Arbiter
^^^^^^^

The arbiter issues one request per cycle at A0. The replay queue always goes
first. It holds entry ids (a pending-list head that takes over its owner)
and HTIDs (a parked tracker to retry, or a declined stash to decide again).
These have no entry and replay from the tracker's own copy of the request. New traffic comes from the eight partition
arrival queues by weighted round robin with the weights of the registers.
A turn that is cut short leaves no grants over for the next round. Within a
partition the queue is in arrival order, which is the limit case of
aging.

A new request issues only against a tracker reservation, so the pipeline
never finds the trackers full. A request that ends up linking gives its
reservation back at the decision. Two further rules keep parked trackers
from taking the whole pool.

* A0 may reserve a tracker only while more than ``HANDOVER_RESERVE`` (1)
  free, unreserved trackers remain. That last tracker is kept for
  back-invalidation handovers.
* The arbiter issues no new request from a partition that has
  ``PARK_LIMIT`` (4) or more parked trackers. Replays are never held, so
  this cannot stop a parked tracker from being retried.
* The arbiter issues no new request from a partition whose regulator's
  wait flag is set (see Bandwidth regulators). Replays are never held here
  either, because they keep each line's order across partitions.

The snoop engine can ask for a skipped grant (``skip_grant``, one cycle,
from a register). The arbiter keeps the request in a register until the
next cycle without a hold and issues neither a replay nor a new request in
that cycle, so the request costs exactly one grant. Nothing else changes:
the round-robin turn and the replay queue wait for the next grant. The empty
slot reaches F5 at most ``SKIP_TO_COMMIT`` (7) cycles after the request, and
the waiting job enters in that commit cycle, which starts the engine's count
again. A second request therefore comes at least ``SNOOP_WAIT_LIMIT`` cycles
without a hold after the first (assertion ``SkipGap``), which the proofs of
the replay bound assume.

A scrub takes a slot that the arbiter leaves free. In a cycle without a hold
or a skipped grant, with no replay valid, the scrub is granted when one is
owed and no new request can be granted (none eligible, or ``can_reserve``
low). Once the scrubber marks its oldest owed scrub as forced, the scrub is
granted in place of the new request instead. A replay is never held back
for a scrub, and a skipped grant stays empty, so the replay bound and its
proofs are unchanged.


Filter pipeline
---------------

The filter has ``FILTER_BANKS`` banks selected by the low bits of the set.
A bank row is a set, ``FILTER_WAYS`` entries read and written whole, so no
write mask is needed. An entry is tag, state, owner and sharer vector (66
bits at the default build) plus 8 SECDED check bits, 74 bits in all, and a
row is 1184 bits. At full size a bank is 256 rows on five 256 x 256
single-port macros, 40 macros in all.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - A0
     - Arbiter grant and tracker reservation. A retry reads its request and
       partition from the tracker table here, so A1 has its line.
   * - A1
     - Payload read from the request buffer. Bank address sent to the macro.
   * - F1
     - RAM read and bank select, overlay of a queued write for the same set,
       raw row registered. Line CAM compare starts.
   * - F2
     - SECDED correction and detection on every way. Line CAM (144 entries)
       resolved.
   * - F3
     - Tag compare, busy-way mask, victim choice, forwarding from older
       requests still in flight.
   * - F4
     - Decision: action, new row (unencoded), snoop plan, grant state,
       tracker pool takes.
   * - F5
     - ECC encode and commit: write queue, tracker or BI start or link,
       request-buffer update.

The decision samples the tracker side at fixed stages: the owner view in the
last F1 cycle, pins in F2, way gifts in F3, and the tracker pool and BI
inputs in F4.

The ``hold`` output of the filter, driven from a flop, stops the arbiter and
freezes A1 and F1. It is high from reset through the sweep and whenever the
write queue will be full in the next cycle. A1 does not read the RAM during
hold, so every bank can drain a row.

The filter is built from these modules:

* ``rb_filter`` holds the sweep and hold, the banks (``rb_filter_bank``),
  the write queue (``rb_filter_wq``), the line CAM and stages F1 to F3 with
  their forwarding.
* ``rb_filter_commit`` holds F4 and F5. It registers the F3 result, makes
  the last forwarding step, runs the three decisions, and keeps the F5
  commit, the rotate pointer, the BI handover trackers and the encoders.
* ``rb_filter_decide`` makes one decision, with the victim choice in
  ``rb_filter_victim``.

Pipeline registers keep their stage prefix (``f1_`` to ``f5_``) in both
modules, so the synthesis stage report finds F4 and F5 under ``u_commit``.
The records that pass between the two halves (``rb_filter_owned_t``,
``rb_filter_fwd_t``, ``rb_filter_owner_t`` and ``rb_filter_ecc_t``) and the
numbering of the F4 cases (``F4_CASE_*``) are declared once in the package.

Write queue and same-set hazards
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every decision rewrites its row. Decisions leave F5 at up to one per cycle
into a shared write queue of ``WQ_ROWS`` (8) rows. A new row for a set that
is already queued replaces it, so a set has at most one queued row. The
queue drains out of order, one row into every bank that is not read in that
cycle. Hold is the only stall after the sweep.

A request decides on the newest row. That is the RAM data, overridden by the
write queue as of the read cycle and then by any older request that
committed after the read, forwarded unencoded. Line hazards are handled the
same way against the committed owner tables. The CAM result is corrected at
F3 and F4 against the older requests still in flight, including the victim
line of an older decision, which must be seen as owned by its new BI entry.

The last forwarding step, from the request one ahead that decided in the
previous cycle, falls in F4 itself. Its flags select the row, the hit and
the owner for the whole decision, which is too wide a fan-out to sit in front
of it. We therefore make the F4 decision three times in parallel, once for
each case, and let the registered flags pick the result:

* the request one ahead used another set,
* it used this set for another line, so its row and its pinned way apply,
* it used this line, so its pinned entry and its new owner apply.

The requester's one-hot bit and the mask of agents above it are registered
at F3 for the snoop target pick. Neither change moves a commit by a cycle.

The forwarding into F1 to F3 sits in ``rb_filter``, and the F4 step in
``rb_filter_commit``. The commit module returns its F4 line for the
same-set compares of F1 and F2, and its F5 row, encoded row and the lines
that the F5 decision gave an owner. The register of the cycle after F5,
which F2 also reads, stays in ``rb_filter``.

ECC and the sweep
^^^^^^^^^^^^^^^^^

A single-bit error is corrected for the decision, and the corrected row is
always written back, even when the decision changes nothing. A double-bit
error logs set and way, raises the interrupt, and the way is treated as
invalid and rewritten. Coherence of that line is lost. ECC injection flips
the requested bits of the requested way in the next RAM write of the
requested set, whatever operation wrote the row.

Only the operation that decoded the row as read from the RAM logs its error.
F2 drops its ECC result when forwarding replaces the row, and F3 and F4 drop
it again at their own forwarding steps, so an operation that decides on a
forwarded row logs nothing. A row overlaid from the write queue was encoded
at F5 and decodes clean. An operation that logs always writes its row, which
takes the error out of the RAM.

An invalid entry is stored as all zeros, check bits included, so a row stuck
at zero is not detected. This is a known limit.

Reset clears flops only. After reset the filter sweeps every row to invalid
with good check bits, all banks in parallel, which takes
``FILTER_SETS`` / ``FILTER_BANKS`` cycles (256 at full size). Its
``sweep_done`` flop gates every visible start: no request or link credits
and no I/O READY until it is set.

Scrubs
^^^^^^

The scrubber (``rb_filter_scrub``) sits beside the arbiter and reads the
filter through the pipeline. It runs while ``ENABLE`` is set and
``sweep_done`` is set. It keeps these registers:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - State
     - Use
   * - down-counter
     - Cycles left to the next raise. E is the interval from the register,
       or 16 when that is smaller. While the scrubber does not run, the
       counter is kept loaded with E, so it holds while disabled and the
       first raise comes E cycles after a start. While it runs, it counts
       down every cycle, raises one owed scrub when it reaches 1 and reloads
       with E. A write of ``INTERVAL`` while it runs loads E - 1, because
       the cycle of the write counts, as the first cycle of a start does. A
       raise due in the cycle of the write is dropped.
   * - owed count
     - 0 to 2. A raise at 2 is lost, unless the oldest scrub issues in that
       cycle, and a disable clears it.
   * - raise ages
     - One per owed scrub, 0 in the cycle the raise is seen, counting up to
       64 and stopping there. When the oldest issues, the second age moves
       into its place.
   * - set pointer
     - ``SET_W`` bits, advanced by one at each issue and wrapping to 0.
   * - pass count
     - 32 bits, stepped when the pointer wraps. A second register holds the
       count plus one, so the late grant only selects between flops.

It gives the arbiter ``scrub_owed`` and ``scrub_forced`` from flops, the
second set when two are owed or the oldest age has reached 64. Both are
gated by ``ENABLE``, so no scrub issues in the cycle a disable takes effect.
The arbiter grants by the rule under Arbiter and answers with
``scrub_issue``. With nothing else to issue, a scrub therefore issues in the
cycle its raise is seen.

A scrub travels as a pipe tag of a fifth kind, ``PK_SCRUB``, so
``rb_pipe_kind_e`` grows to three bits. The tag carries the set in the set
bits of its line, the other line bits zero, and no entry or HTID. A1 reads no
payload, and ``f1_req`` is zero for a scrub. Through the stages:

* F1 addresses the bank and overlays the write queue as for a request. The
  tracker line compare runs, but nothing uses its result for a scrub.
* F2 decodes and takes forwarded rows as for a request. The line CAM hit
  and the owner forwards are masked for a scrub, and its pins are not used.
* F3 masks the tag compare, so a scrub never hits, and the owner forward
  from F5 is masked. A scrub gets no gift, because only a retry does. Its
  row forwarding step runs as usual.
* F4 runs the decision module on the scrub with the scrub's kind, which
  allocates nothing on a miss, so the decided row is the base row of its
  forwarding case. The line case never applies, because a scrub has no
  line. The scrub writes only if its ECC result is still valid after the
  last forwarding step, that is, if its own RAM decode found an error and no
  newer row replaced it. In that case no forwarding took place, and the row
  written is its own corrected row.
* F5 encodes the row and reports the error with ``INFO`` bit 24 set.

``rb_filter_commit`` registers two stage flags at F4 from the F3 kind,
``f4_valid_q`` for a request and ``f4_scrub_q`` for a scrub. The pool
takes, the BI claim, the rotate pointer and ``commit_valid`` keep their
gating on ``f4_valid_q`` and its F5 copy, so no scrub gating sits on the F4
to F5 paths. The row write is ``f4_write``, the request flag or a scrub
whose ECC result survived the F4 step, built from registers only.

F5 keeps the row write apart from the commit. A request raises both, and a
scrub only the row write, only when it logs. The write-queue insert, the F5
and history row forwarding into F1 to F4, and every same-set compare key on
the row write. The owner forwards and the tracker line compare of F1 key on
the commit. ``commit_valid``, the pool takes, the BI claim and the rotate
pointer never see a scrub. A scrub that writes nothing is therefore not a
forwarding source, and the operation behind it decides on its own read. If
that operation took the scrub's row instead, an error injected into the RAM
between the two reads would be corrected by its write and never logged.

When a scrub's row write invalidates an uncorrectable way, the filter raises
``scrub_free_valid`` with the set in the cycle after the row write. It is
raised whether or not the way held an entry before the error. The park
queue takes it as it takes a tracker that frees: every way-wait tracker of
the set wakes, and the set enters the free history of the commit window. It
has a port of its own, because a tracker may free in the same cycle, and a
free history of its own beside the trackers' one, of the same depth.


Victims, parking and back-invalidation
--------------------------------------

Victim choice considers only ways that no tracker pins. The lowest invalid
way is taken first. Otherwise the victim is the first valid way at or after
a rotating pointer, one for the whole filter, which then moves to the victim
plus one. A tracker pins the way its line hit or was given. A way pinned only
by trackers of the request's own line is free to that request once its entry
is I (as after an Evict), because those trackers have finished or are being
taken over. Each tracker's line is compared with the request's line in F1,
to keep the compare off the pin mask in F2. The victim's tag
and sharers move into a free BI entry in the same commit that gives the way
to the new line, and that commit also reserves a tracker for the BI entry's
later handover. If every way is pinned, or no BI entry or handover tracker
is free, the request still takes its tracker, which parks as way-wait or
BI-wait. The parked tracker owns the line, so later requests link behind it,
and it is replayed by HTID.

A tracker that frees wakes every way-wait tracker of its set, and their
retries go oldest first. A scrub that invalidates an uncorrectable way wakes
them in the same way (see Scrubs). A park that commits within the pipeline
window after such a free wakes at once.

BI-wait trackers wake oldest first while a handover tracker is free. Several
can be in flight at once, as long as fewer have been woken without
committing than BI entries are free or draining. A draining entry counts
because it frees in about the time that a woken retry takes to reach F4. A
new request can still take the entry first, and the woken tracker then parks
again. Woken one at a time, the waiters would take one entry per retry,
and a retry needs about 12 cycles from its wake to F4.

A set full of hot lines would otherwise never free a way, because each
finishing tracker hands its line to the next request in its list. So while a
set has a parked tracker, the next tracker of that set to finish keeps its
way pinned and hands it to the oldest parked tracker of the set, even with a
non-empty pending list. The parked tracker's retry takes that way as its
victim. The finished line's record and pending list move into a BI entry in
the same commit, and the finished tracker becomes that entry's reserved
handover tracker.

The gift is decided when a tracker finishes, one gift at a time, and only a
tracker that holds a way the filter placed can give one. A receiver that
starts without the way releases the giver, which goes back to handoff or
drains and makes no further gift in that transaction. A tracker whose retry
starts in the cycle of the promise still looks parked, so it is skipped and
the giver is released the same way. Otherwise the promise would outlive the
transaction and reach the tracker's next one, in another set.

The park queue applies a commit to its age-ordered slots a cycle after the
commit, so that the decoded action and the HTID match reach the slots from
registers. The retry, BI-wait and gift picks read the slots with the waiting
commit applied, so every output of the queue keeps the cycle it would have
had if the commit had reached the slots at once. The limit test behind
``park_full`` takes a new park in its own cycle and an unpark a cycle later,
because the unparked tracker's partition is read by its HTID from the commit
register. An unpark can therefore hold a partition's new requests back for
one more cycle, never let one through early. The gift query's set
is registered inside the park queue, and the tracker hands it over a cycle
ahead of the query.

Back-invalidation engine
^^^^^^^^^^^^^^^^^^^^^^^^

Each of the ``BI_ENTRIES`` entries owns one victim line from the commit that
gave its way away until its pending list has been handed over. An entry runs
these steps.

#. Take: F4 claims the lowest free entry, and the commit brings the victim
   line, its filter entry, the reserved handover tracker and the partition
   of the committing request, to which the entry's memory write is charged.
   With ``victim_from_valid`` the finished tracker's pending list moves to
   the entry in the same cycle.
#. Snoop: one job to the snoop engine, SnpUnique to every agent in the
   victim's sharer vector. An entry with no sharers skips this step.
#. Write: if the snoop engine reports dirty data, the entry writes the line
   from its own data-buffer line to memory and waits until the memory port
   has taken the write. The write is charged to the recorded partition at
   the engine's write grant and is never held back by a regulator.
#. Hand over: with a non-empty list (or a LINK that has just arrived), the
   entry pushes the head of its own list on the replay queue and stays the
   visible owner, taking LINKs, until the head's replay commits. That replay
   carries the entry's HTID. The filter sees the line as owned by the
   handover tracker from F4 on, the commit starts the handover tracker, and
   in the same cycle the list anchors move from the entry to that tracker,
   so the commit's pop and every later LINK land on the tracker's list. The
   entry frees with that commit. With an empty list the entry leaves the
   owner view and drains for ``DRAIN_CYCLES``, still taking a LINK, which
   sends it to hand-over. After the drain it frees, and the reserved
   handover tracker goes back to the pool.

A BI entry sends no completion message. Up to ``BI_ENTRIES`` entries run at
once, so a sustained miss stream into a full filter keeps them all busy. In
such a stream an entry with a clean victim lives about 27 cycles: 2 to hand
its job over, 16 for the snoop and its answer, 6 to drain, and 3 for the take
and the return of its handover tracker. Sixteen entries therefore cover about 0.59 lines per
cycle.
The entry is matchable as a line owner from its commit to the end of its
drain, exactly as a tracker is.

The engine sits in the tracker unit. Its memory writes and handoffs share
the trackers' ports to the memory port and the request buffer, and the two
sides take turns when both wait. The handover trackers it gives back reach
the pool through a port of their own, because a tracker may free in the
same cycle.

A holder's WriteBack or Evict that crosses the SnpUnique links behind the
entry. It is replayed after the hand-over, finds the line in state I and is
answered with Comp(I) and no DataPull.

.. list-table:: Back-invalidation engine interface
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``take_bi``, ``bi_free_ok``, ``bi_free_id``
     - F4 claims the entry offered, which is the lowest free one, registered.
   * - ``bi_free_soon``
     - Count of entries that are free, draining or returning their handover
       tracker, a cycle behind the entries. The parked trackers wake BI-wait
       trackers against it.
   * - ``commit``
     - Victim record, and LINKs aimed at a BI entry.
   * - ``owner_valid``, ``owner_line``
     - Owner view of the victim lines, per entry.
   * - ``list_nonempty``
     - Per entry, from the request side.
   * - ``bi_job_valid``, ``bi_job_ready``, ``bi_job``
     - Snoop job to the snoop engine.
   * - ``snp_done``, ``snp_dirty``
     - Per entry, from the snoop engine.
   * - ``mwr``, ``mwr_taken``
     - Memory write of dirty victim data, ready when the memory port
       accepts the address; taken once the data has left the buffer.
   * - ``list_move_valid``, ``list_move_from``, ``list_move_to``
     - Entry to handover tracker, in the cycle of the replay commit that
       takes the line over. The request buffer moves a way gift's list from
       the commit itself.
   * - ``handoff_valid``, ``handoff_htid``, ``handoff_ready``
     - Push the head of the entry's own list on the replay queue.
   * - ``free_valid``, ``free_htid``
     - The reserved handover tracker of a drained entry goes back to the
       pool.


Trackers, pending lists and handoff
-----------------------------------

A tracker holds its line, its pinned way, a copy of the request, the
transaction type and a state machine per type (read, read-unique and
upgrade, copy-back and evict, atomic, I/O read and write, stash). Its HTID indexes
its data-buffer line, its snoop counter and its memory read ID. BI entries
take the HTIDs above the trackers. Trackers ask for shared resources (memory
read, memory write, RSP out, DAT out, I/O data) through round-robin
schedulers, one grant per resource per cycle. The memory read and write
schedulers also take the gates of the bandwidth regulators (see Bandwidth
regulators). Snoops need no scheduler, because the job goes to the snoop
engine with the START commit. Only a stash asks for a snoop later (see
Stashing).

Each scheduler picks in two levels, over groups of 16 trackers. The group is
picked round robin from a registered flag per group, and the tracker is then
picked round robin among the live requests of that group. The flags are known
early in the cycle, so a request goes through a 16-way pick only. A flag is
set when its group has a request left for the next cycle. The tracker granted
in a cycle still shows its request in the next one, so it is left out, and a
winning group keeps its flag only if it has a second request. A flag is
therefore never stale, and a busy scheduler grants once per cycle.

* While no flag is up, the lowest group with a request wins at once and the
  pointers stay put. A request to an idle scheduler is picked in its first
  cycle and granted in the next.
* While other groups hold flags, a request in a group without one waits a
  cycle for its flag. This changes the order of grants but not their rate.

The way hand-over pick of ``rb_trk_gift`` uses the same arbiter. Builds with
16 trackers or fewer pick in one level.

A tracker that snoops waits for the engine's ``done`` and then reads its
flags.

* A forward that succeeds ends the transaction at ``done``, because the
  requester's CompAck went to the engine.
* A failed forward, or several holders that sent no data, reads memory and
  sends CompData with the plan's grant.
* Snoop data is sent from the tracker's own buffer line, granted M when it
  is dirty and the plan allows M, else with the plan's grant.
* An upgrade sends its Comp after ``done`` and leaves any snoop data unread.

A tracker finishes on CompAck (or the CopyBack), on its last snoop answer
where it snooped, and only once the memory port has taken every write it
owes. Taken means the address is queued at the port and the data has been
read out of the data buffer. The port's same-line read check therefore sees
the write, and the buffer line can be reused. A read also waits until its
CompData has left the buffer. A tracker that answers with an error Comp
finishes once the Comp is queued for the egress.

* With an empty pending list the tracker leaves the owner view in the next
  cycle and drains for ``DRAIN_CYCLES``, then frees. A draining tracker still
  accepts a LINK from a request that saw it as owner and keeps its way
  pinned, releasing the pin in the first cycle after the drain. A LINK while
  it drains sends it to handoff.
* With a waiting list it moves to handoff. The head is pushed on the replay
  queue, and when that request reaches F4 it takes over the same tracker and
  pops itself from the list. New requests keep linking at the tail.

``DRAIN_CYCLES`` is 6, more than the four cycles from the owner-view read in
F1 to the commit. A finished tracker never becomes visible again except
through such a LINK, which is why a gift is decided at finish and never
while the tracker drains.

Every finish also raises the tracker's done report, which feeds the
completion counter of its partition. The reports are granted round robin,
one a cycle, so a report can wait behind those of many trackers that
finished at about the same time. The tracker does not wait for its report,
so the report keeps the partition of the request that finished in a register
of its own, and a later commit to the tracker cannot change it.
After a handoff the next request can therefore start and finish before the
earlier report is taken. Its state machine then waits in DONE, with the
tracker still active and its handoff or drain not yet begun, until the
report is taken and the second finish can be reported. The ``done_wait``
test reaches this in the read, upgrade and copy-back machines,
``done_wait_atomic`` in the atomic machine and ``done_wait_io`` in the I/O
machine. The copy-back machine enters DONE from each of its three waits
(CopyBack, memory port, CompAck), and ``done_wait_writeback`` reaches the
first two with WriteBacks queued behind held reads of their own lines.

A new request may hit the way of a draining tracker and start a new tracker
on it. Later requests see the new owner, because the pipeline is in order,
so the draining tracker takes no further LINK.

A BI entry whose list is empty drains the same way before it frees. The
handover tracker that it gives back goes from reserved to idle in the same
cycle as it returns to the pool.

An inbound DAT flit is judged on its header while its data is presented to
the buffer. A tracker takes a CopyBack while it waits for one, unless the
event of an earlier CopyBack for the same HTID is in that cycle, and the
engine takes snoop data. AtomicData is taken the same way, and only from the
agent that was pulled. Only a taken flit is written, AtomicData into its
operand slot and every other flit into the HTID's buffer line. Inbound RSP is judged
at its event, and one that neither the engine nor a waiting tracker takes is
logged by the trackers.

The tracker unit is built from these modules:

* ``rb_tracker`` holds the table of ``rb_trk_entry`` instances and decodes
  each commit and inbound event for every tracker.
* ``rb_trk_resources`` holds the schedulers, the I/O mask stage, the turns
  with the BI engine and the snoop job of a START commit.
* ``rb_trk_gift`` picks a finishing tracker for a way hand-over and keeps
  the flag of each tracker whose set has a way-wait tracker.
* ``rb_trk_park`` keeps the parked trackers in age order, and
  ``rb_tracker_pool`` the free ones.
* ``rb_trk_check`` judges inbound DAT headers and reports unexpected RSPs
  and bad atomics to the error log.
* ``rb_bi_engine`` runs the BI entries.

I/O transactions
^^^^^^^^^^^^^^^^

An I/O request names its port in the low bits of ``src`` and its port slot
in ``txn_id``. The tracker talks to the port through one command scheduler
shared by the four ports (``rb_io_cmd_t``, a write or read command with the
port, slot, HTID and error flag). I/O requests get no CompAck.

A ReadOnce works as follows:

* Under O or U the plan sends SnpOnce to the owner with the START commit. If
  the answer carries data, that line is already in the tracker's buffer
  line. If the owner answers without data, or the entry is I or S, the
  tracker reads memory into the line.
* The tracker then sends ``rdata_cmd`` to the port, with ``err`` set when
  the memory read returned an error.
* It finishes when the port has read the line out of the buffer, which the
  top reports from the port's ``buf_rd`` handshake a cycle later.

A WriteUniqueFull or WriteUniquePtl works as follows:

* The plan sends SnpUnique to every holder with the START commit. After
  ``done`` the tracker sends ``wdata_cmd``, and the port writes its bytes
  under the byte mask into the buffer line.
* The top reports the ``buf_wr`` handshake a cycle later with its mask, and
  the tracker then asks for the memory write.
* If snoop data arrived, the I/O bytes landed over the owner's line and the
  full line is written. Otherwise a WriteUniquePtl writes with its byte mask
  as WSTRB, and a WriteUniqueFull with every strobe set.
* The tracker finishes when the memory port has taken the write. The top
  sends ``wdone`` for the slot a cycle later, so the port's B follows only
  when every line of the burst has been taken.

Masks are not held per tracker. The landed mask is written into a
``TRACKERS`` x 64 RAM at the tracker's HTID. A register stage after the
trackers' write scheduler, ahead of the turn with the back-invalidation
engine, reads it as a masked write enters, which adds one cycle to every
tracker's memory write. The mask RAM is not read again
while the write waits in the stage, so its output stays valid.

Note that the snoop data of a write must be in the line before the port's
bytes. This holds because ``wdata_cmd`` is sent only after ``done``, and
``done`` follows the event of the last snoop data.


Snoop engine
------------

The snoop engine sends every snoop of the slice and keeps account of the
answers. It takes at most one job per cycle and sends at most one snoop flit
per cycle. A job (``rb_snp_job_t``) names the HTID, the snoop opcode, the
target vector, an optional agent that gets SnpUniqueData instead, the line,
and for a forward the requester and its ``txn_id``.

Trackers hand over a job in the cycle of the START commit whose plan
snoops, so a tracker needs no copy of the target vector. These jobs are
never refused. Each HTID has at most one job at a time, so a queue of
``HTIDS`` jobs cannot overflow. BI entries hand over their jobs through a
second port with a ready, and wait while the queue is busy. A third port
with a ready takes the late jobs of stashes, which are single-target jobs
that a tracker sends after its first job has finished.

BI and late jobs (side jobs) enter only in a cycle without a tracker job.
Tracker jobs have no ready, so a commit stream with a snoop job in every
cycle would keep them out, and a back-invalidation would hold its line, its
pending list and a full set meanwhile. We make the free cycle upstream:

* The engine counts, in a register, the cycles in which a side job waits
  untaken. The count restarts when a side job is taken or none waits.
* When the count reaches ``SNOOP_WAIT_LIMIT`` (8), the engine raises
  ``skip_grant`` for one cycle and the arbiter leaves out one grant.
* The empty slot runs through A1 and F1 to F5. Without a hold, the commit
  seven cycles after the request has no tracker job, and the waiting side
  job enters in it.

A hold cannot fill the empty slot. It stalls A1 and F1 with their contents,
empty or not, and sends an empty slot into F2 in every held cycle, so a hold
only adds free commit cycles (four cycles after each held one). A free
commit cycle therefore comes at most seven cycles after every request. The
sweep after reset holds the pipeline throughout, and no side job exists
then. Replays, retries and decline replays are grants like any other and are
skipped the same way. A commit that starts no snoop (a LINK, a PARK, a
decline or a plan without snoops) leaves its cycle free as well. The
resulting wait bounds are under Progress bounds in the slice interface.

The job at the head of the queue is expanded into unicast flits, one per
cycle while the SNP link has a credit. Targets go out in increasing agent
order from a start agent that moves up by one after every job, so no agent
is always snooped first. The agent named for SnpUniqueData gets that opcode
and the others get the job's.

Answers are counted with a pending vector per HTID, one bit per agent whose
answer is still owed. The vector is set when the job is taken, before any of
its flits can leave.

* A SnpResp or SnpRespData from a pending agent clears its bit. SnpRespData
  sets the HTID's data flag, and its ``dirty`` bit the dirty flag.
* A forward has a single target. The requester's CompAck with the forward's
  HTID clears it, because a forward that succeeds sends nothing to the home.
  A SnpResp with ``fwd_failed`` clears it and sets the failed flag.
* When the vector becomes empty the engine pulses ``done`` for the HTID and
  holds the data, dirty and failed flags until the HTID's next job.
* An answer from an agent that is not pending, for an HTID with no job, or
  of a kind the job cannot get (data to a forward, a SnpResp without
  ``fwd_failed`` to a forward) is not taken. It is logged as
  ``ERR_UNEXPECTED`` and dropped.

A few finer points of the accounting:

* A CompAck retires a forward only when it comes from the forward's
  requester.
* When a SnpResp and a SnpRespData header from one agent for one HTID arrive
  in the same cycle, the SnpResp is taken and the data is refused. A second
  answer from an agent whose data header was taken in the previous cycle is
  refused too, although its pending bit clears only at the data's event.
* Tracker jobs win over BI and late jobs. ``bi_job_ready`` and
  ``late_job_ready`` are low while a tracker job is presented and in the
  first cycle after reset. When a BI job and a late job both wait, they take
  turns. Neither ready reads its own valid. Jobs from every port are
  expanded in the order they were taken, and the start agent is 0 after
  reset.
* The pending vectors are flops although they hold more than 4,096 bits
  (``HTIDS`` x ``AGENTS``), because they need a reset and take up to three
  updates per cycle. The job queue is a RAM.

The engine judges a DAT flit on its header a cycle before the flit's event,
in the cycle its data is presented to the data buffer. The mesh inbound unit
writes the data only when the engine or a tracker takes the flit, so an
unexpected flit never overwrites a line in use.

RSP flits are judged a cycle before their event too, from the flit that is
entering the mesh inbound register (``rsp_next``), and the verdict is
registered as ``rsp_take``. The judgement reads the records as they stand in
that cycle and corrects them for what changes before the event arrives, by
comparing flits rather than by reading the updated vectors:

* a data event of the same HTID and agent removes that agent's bit;
* a CompAck taken for the same HTID ends the HTID, and a SnpResp taken for
  it removes its agent's bit (on a forward it also ends the HTID, whose only
  target it was);
* a job taken for the HTID starts it with the job's targets;
* a data header taken from the same agent for the same HTID refuses the
  SnpResp, as above.

We judge a cycle early because the take went from the RSP event through
every HTID's record to the tracker logic within one cycle, and that path
missed the clock. The verdict is the one the engine would make on the event
itself, and an assertion checks this in every simulation. An RSP flit is
still taken in the cycle of its event, one per cycle, so responses stay
always sinkable and no answer is delayed.

Snoop data always lands in the owner's data-buffer line. Memory is read
only after the done pulse shows that no data came, so snoop data and memory
data of one transaction are never in flight together.

.. list-table:: Snoop engine interface
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``job_valid``, ``job``
     - Job from a tracker's START commit. Never refused.
   * - ``bi_job_valid``, ``bi_job_ready``, ``bi_job``
     - Job from a BI entry.
   * - ``late_job_valid``, ``late_job_ready``, ``late_job``
     - Offer or stash forward from a tracker, one target, held until taken.
   * - ``skip_grant``
     - To the arbiter, from a register. One cycle per grant to leave out,
       raised when a BI or late job has waited ``SNOOP_WAIT_LIMIT`` cycles.
   * - ``snp_valid``, ``snp_ready``, ``snp``
     - Snoop flit to the egress, which takes it while the SNP link has a
       credit.
   * - ``rsp_next``
     - The RSP flit that the mesh inbound unit registers in this cycle.
   * - ``rsp_ev``, ``rsp_take``
     - Inbound RSP event and, in the same cycle and from a register, whether
       the engine takes it. ``rsp_take`` is read only with ``rsp_ev_valid``.
   * - ``dat_hdr``, ``dat_take``
     - Header of an inbound DAT flit a cycle before its event, and in the same
       cycle whether the engine takes it.
   * - ``dat_ev``
     - A taken DAT flit, in the cycle its data is written.
   * - ``done``, ``data``, ``dirty``, ``fwd_failed``
     - Per HTID. ``done`` is a one-cycle pulse from a register. The flags
       hold until the HTID's next job.

A forward that succeeds sends nothing to the home. The requester's CompAck
retires the forward, so a read served by a forward costs one inbound RSP
flit, the CompAck. A failed forward adds its SnpResp, and a transaction that
snoops k holders adds k answers. Forwards go to a single target only. With several holders the
tracker invalidates them all and sends CompData itself.


Data, memory, I/O, atomics and registers
----------------------------------------

* Data buffer. One line per HTID in a 1R1W RAM with a byte write mask. One
  line is written and one read per cycle, and a write reaches the RAM the
  cycle after it is presented. The events that tell a tracker a line is in
  the buffer come in that same cycle, so its first read of the line is a
  cycle later still. Writers are mesh DAT in (first, with a small
  skid), memory R (by RREADY backpressure), I/O write data and the atomic
  result. Readers are mesh DAT out, memory W, I/O read data and the atomic
  operand read. A merge under a byte mask is a full-line write followed by
  the masked write. For an I/O partial write to a dirty line, the owner's
  data goes in first and the I/O bytes over it. Memory data and snoop data
  for one transaction are never in flight together, because memory is read
  only after every snoop answer shows that no data came.
* Memory port. ARID is the HTID, so reads return in any order. AWID is the
  line address XOR-folded to the ID width, so writes to one line stay in
  order. A read waits while an older write to the same line is queued or
  outstanding. A write never meets an older read of its line, and an
  assertion checks that. At most ``MEM_READS`` reads are outstanding,
  counted from the cycle an AR is loaded into the output register. Each
  write request and each B response is registered before use, and every
  outstanding write holds one of ``WR_SLOTS`` write slots. Write data waits
  for W in a three-line stage. A line is read out of the data buffer only
  while the stage has room without counting the W handshake of that cycle,
  which keeps WREADY off the buffer's read request, and three lines are
  what such a stage needs to send one write per cycle. Failed reads and
  failed writes are logged through two error sources, because an R
  response can leave the read stage in the cycle that a failed B is
  matched.
* I/O ports. INCR and WRAP bursts split into one internal request per line,
  and beats within one line merge into one partial write. Each port stages
  write and read data in its own line buffers, so trackers finish without
  waiting for the AXI master, and R and B return in order per ID.
* Atomics. ``ATOMIC_SLOTS`` (8) operand slots and a three-stage ALU on the
  data-buffer line. The result is written back into the line, which then
  goes to memory (see Atomic sequence).
* Registers. APB, 32-bit. A register change applies to the next decision or
  grant. The scrubber's enable and interval go to the scrubber, and its set
  pointer and pass count are read back from it. The fields of ``BW_CTRL``
  go to the regulators, whose charges and wait flags step the line and
  throttle counters. Error reports from every unit (``err_valid_o``,
  ``err_o``) are merged into one log. Up to two unexpected-message errors
  can be logged per cycle.

Atomic sequence
^^^^^^^^^^^^^^^

An Atomic runs in one tracker (``rb_trk_atomic``), which gathers the operand
and the line in parallel. The operand goes into an operand slot of the atomic
unit (``rb_atomic``), and the line into the tracker's own buffer line. The
unit holds ``ATOMIC_SLOTS`` (8) slots of 128 bits, found by HTID, and runs the
ALU. Trackers reach it through three schedulers (slot, run and old value),
one request of each per cycle.

#. The START commit hands the snoop job (SnpUnique to every holder, the
   requester included when r = 1) to the snoop engine, as for reads. An entry
   in I or S also asks for its memory read at once, because no holder can
   return dirty data.
#. The tracker asks for a slot and waits until the unit reports it taken.
   Only then does it send the DataPull, so AtomicData always has a place to
   land. While the partition's regulator is enabled, the slot request waits
   until a memory grant has paid for the Atomic's lines (see Bandwidth
   regulators). While every slot is in use the request waits in the
   scheduler's queue.
#. AtomicData is written into the slot. An entry in O or U waits for the
   snoop engine's ``done`` and reads memory unless dirty snoop data came.
#. Once the operand, the line and every snoop answer are in, the tracker
   asks for a run. The unit reads the buffer line as the lowest-priority
   reader, registers it and starts the ALU. The old value goes back into the
   slot. The aligned 64-bit word that holds the new bytes goes into a
   four-entry result queue and is written into the buffer line under a byte
   mask over the operand bytes.
#. The tracker sends a full-line memory write of the buffer line. Once the
   port has taken it, the unit writes the old-value line over the buffer
   line and frees the slot.
#. CompData(I) leaves from the buffer line, and the CompAck ends the
   transaction.

The unit's write events (new bytes written, old value written) are
registered pulses in the cycle of the RAM write, so a tracker's next read of
its line is always a cycle later. The unit writes through the masked write
port after I/O data, results ahead of old-value lines, and accepts a run only
while fewer than four are in flight between its read and the result queue.
The queue therefore never overflows, and runs in flight always drain.

* A memory read that returns an error poisons the transaction. The ALU does
  not run and memory is not written. The tracker still waits for the
  AtomicData, frees the slot with a release that writes nothing, and sends
  the buffer line as CompData with ``poison`` set.
* A CAS whose compare fails writes the line all the same, with its bytes
  unchanged.
* Atomics to one line queue on the line's pending list and run one at a
  time in arrival order, without retries.

.. list-table:: Atomic unit interface
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``slot_valid``, ``slot_ready``, ``slot_htid``
     - Slot reservation for an HTID, ready while a slot is free.
   * - ``slot_done_valid``, ``slot_done_htid``
     - The slot is taken, a cycle after the handshake.
   * - ``operand_valid``, ``operand_htid``, ``operand_data``
     - AtomicData accepted on its header, with the flit's data.
   * - ``run_valid``, ``run_ready``, ``run``
     - ALU run (``rb_atomic_run_t``), ready while the buffer read port is
       free and fewer than four runs are in flight.
   * - ``line_done_valid``, ``line_done_htid``
     - The new bytes are in the buffer line.
   * - ``old_valid``, ``old_ready``, ``old_htid``, ``old_write``
     - Old-value write and slot release, or release alone when
       ``old_write`` is 0.
   * - ``old_done_valid``, ``old_done_htid``
     - The old-value line is in the buffer and the slot is free.

Atomic ALU
^^^^^^^^^^

``rb_atomic_alu`` takes one operation per cycle and never stalls. Its
results appear exactly three cycles after ``valid_i``, in issue order, with
the tag given at the input. The operands follow the layout of the Atomic
transaction in the interface specification.

* Stage 1 picks the old value out of the line by the offset and shifts it to
  bit 0. The old value and the operand (for CAS, the compare value) are
  sign-extended to 64 bits for SMIN and SMAX, and zero-extended otherwise.
* Stage 2 adds and compares the low and high 32-bit halves apart. The carry
  out of the low half and the less and equal flags of both halves are
  registered.
* Stage 3 adds the carry into the high half, picks the result and merges it
  into the line under a byte mask. A signed order is taken from the sign
  bits where they differ.

Bytes outside the operand leave the unit unchanged, and a CAS that fails
writes back the old value. Opcode 7 and a misaligned offset never reach the
unit, since the filter turns them into ``TXN_ERROR``, and assertions check
this. Synthesis of the unit alone meets the 1.876 ns clock on the netlist
with 50 ps to spare, on the high-half adder of stage 2.

.. list-table:: Atomic ALU ports
   :header-rows: 1
   :widths: 16 10 74

   * - Port
     - Width
     - Meaning
   * - ``valid_i``
     - 1
     - An operation is presented.
   * - ``op_i``
     - 3
     - ``rb_atomic_op_e``.
   * - ``size_i``
     - 2
     - Log2 of the operand bytes n.
   * - ``offset_i``
     - 6
     - Byte offset o in the line, a multiple of n.
   * - ``tag_i``, ``tag_o``
     - ``HTID_W``
     - HTID, carried alongside the operation.
   * - ``line_i``
     - 512
     - The line before the operation.
   * - ``data_i``
     - 512
     - The AtomicData line. Only bytes 0 to 15 are read.
   * - ``valid_o``
     - 1
     - The result is valid, three cycles after ``valid_i``.
   * - ``line_o``
     - 512
     - The line after the operation.
   * - ``old_o``
     - 512
     - The old value in bytes 0 to n - 1, every other bit zero, as
       CompData carries it.


I/O port
^^^^^^^^

Each I/O port is one ``rb_io_port``. Its read and write sides each take a
burst address into an intake register, check the burst a cycle later as it
enters a two-address queue, and walk the burst at the queue head. The read
side emits one line visit per cycle, and the write side takes one W beat per
cycle and gathers the beats of a line under their strobes, limited to the
lanes AXI gives the beat. Every line that makes a request holds a slot, and
the slot number is the request's ``txn_id``. Slots are line buffers in a
``IO_SLOTS`` x 512 store on the 1R1W RAM wrapper, with a second
``IO_SLOTS`` x 64 store for write byte masks. At ``IO_SLOTS`` = 128 these are
eight and one 128 x 64 register files.

The port is built from these modules:

.. list-table:: I/O port modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``rb_io_intake``
     - Intake register, burst check (``rb_io_check``), first-visit length
       and the address queue. The read and write sides each have one.
   * - ``rb_io_read``
     - Read burst state and line visits, read refusal log.
   * - ``rb_io_write``
     - Write burst state, beat lanes, line gather and segment register,
       write refusal log.
   * - ``rb_io_slot_pool``
     - Free slots, a candidate register and two reserve registers, one of
       which is offered.
   * - ``rb_io_order``
     - Line entries chained per ID, the extra entries and the pick of ready
       chain heads. The read and write sides each have one.
   * - ``rb_io_read_out``
     - Read order (``rb_io_order``) and its registered pick, ``rdata_cmd``
       and ``buf_rd``, loaded and error flags per slot, the two-line R queue
       and the R channel.
   * - ``rb_io_line_store``
     - Line and mask stores, the store read turn, ``wdata_cmd`` and the
       copies on ``buf_wr``.
   * - ``rb_io_write_retire``
     - Write order (``rb_io_order``), ``wdone`` flags per slot, the B staging
       register and the three-entry B queue.

``rb_io_port`` itself holds the segment turn, the request queue and the
merge of slot frees and refusal reports. The request queue has three
entries. The ingress grants credits to the first two, and the third lets a
new request in while the second waits behind the one being taken.

The intake register adds one cycle between an address handshake and the
first request of its burst. We added it because the address inputs arrive
with 30 % of the period already spent, and the burst check from them into the
queue missed the clock. READY depends only on the intake register and the
queue count. The register hands its address to the queue in the next cycle
whenever the queue has room and takes a new address in that same cycle, so a
side still takes one address per cycle and a long burst still makes one
request per cycle. Each side holds up
to three addresses, one in the register and two in the queue.

* Reads. A line visit takes the free slot picked a cycle earlier and queues a
  ReadOnce. When a tracker names the slot on ``rdata_cmd``, the port reads
  the data-buffer line through ``buf_rd`` and writes it into the slot, with
  the error flag. R lines leave the store in order per ID (see I/O order per
  ID), each into a two-line output queue that presents every beat of the
  line with the whole line on the bus. The slot frees when its line leaves
  the store.
* Writes. A finished line moves to a segment register, takes a slot, is
  written into the store and queues WriteUniqueFull or WriteUniquePtl. A
  line with no strobed byte takes no slot and makes no request. On
  ``wdata_cmd`` the slot's line and mask are read and offered on ``buf_wr``.
  The slot is held until its ``wdone``, because ``wdone`` names only the
  slot.
* B. Write lines retire one per cycle, each once its ``wdone`` has arrived
  and every older line of its ID has retired. The last line of a burst, or a
  slotless entry for a burst that ended with no request, queues its B
  through a staging register, which adds a cycle before the B is offered.
* Refusals. A refused burst takes no slot. Its write beats are accepted and
  dropped, and a refused read sends ``len`` + 1 zero beats with SLVERR. The
  ERR_IO report is registered, and the write side's goes first when both
  sides refuse in one cycle.

We made these choices where the interface leaves the order free:

* Bursts are split one at a time in the order their addresses were
  accepted, reads and writes separately. Bursts of different IDs are answered
  as their lines finish, and ready bursts are taken in round-robin order of
  their entries.
* A WRAP burst that starts inside a line and spans more than one line visits
  its first line again at its end. A read requests that line once and serves
  both visits from its slot. A write line is complete only at the last beat,
  so its request follows those of the other lines. Write requests are
  therefore in the order of each line's last beat and read requests in the
  order of each line's first beat.
* A burst that fails several checks is logged with the first reason in the
  order the interface lists them: type, size, WRAP, 4 KiB, slice.
* Exclusive accesses are not tracked, so ``awlock`` and ``arlock`` are not
  read.

The read and write sides share the slot pick and the request queue, and a
turn bit alternates them when both are ready. Data returned by ``buf_rd``
always takes the store's write port in the cycle it arrives. A write line
turned away by it sets a register that holds back ``buf_rd`` in the next
cycle, so the write waits at most two cycles. We register the hold because
the write segment checks reached the data-buffer read address too late. R lines and copies
to the data buffer share the read port under a second turn bit. Frees reach
the slot pool a cycle late, which keeps the 128-entry pick out of the
retire paths.

The slot pool searches its free set for the lowest free slot in groups of
16 and across the groups, and the result goes into a candidate register.
From there a slot moves into one of two reserve registers, and one reserve
register is offered as the pick. An allocation only moves the offer to the
other reserve register, which the late segment decision can drive in time.
The emptied register is refilled from the candidate in the next cycle and
the candidate from the free set in the same cycle, so the port can still
take a slot every cycle. The cost is latency when the pool has run dry: a
freed slot is offered three cycles after its free instead of two. No target
depends on it, because a port that waits for slots is limited by its
outstanding lines, not by that cycle.

``IO_SLOTS`` is 128. A read holds its slot from its request to its R line,
about 140 cycles of memory and internal latency, so one line per cycle would
need about 140 slots. The slice's 128 trackers sustain at most 0.88 lines per
cycle on misses, so a port with more than 128 lines in flight cannot go
faster, and 128 matches the register-file depth. Writes need no memory
read, so they hold their slots for less time.

The four ports sit in ``rb_io_ports``, which connects them to the rest of
the slice as follows:

* Each port's ``req`` goes to its own input of the ingress, which sets
  ``req.io`` and ``req.src`` again.
* ``buf_wr`` requests share the data buffer's ``io_wr`` port under a round
  robin, and ``buf_rd`` requests share ``io_rd`` the same way. Read data
  returns on the shared read bus the cycle after the grant, and only the
  granted port takes it.
* Commands from the trackers are steered to the named port's ``wdata_cmd``
  or ``rdata_cmd``. A port whose command queue is full holds back the
  commands behind it until its queue drains.
* The ``buf_wr`` and ``buf_rd`` handshakes are registered and reported to
  the trackers. A data-buffer line read for an I/O read may be reused once
  its ``buf_rd`` handshake has happened, and a copied write line is in the
  buffer the cycle after its ``buf_wr`` handshake.
* Each port logs its refusals and its bad stash targets through its own
  error source.
* ``open_i`` is the filter's ``sweep_done``, so READY stays low until the
  sweep ends.

.. list-table:: I/O port parameters
   :header-rows: 1
   :widths: 22 12 66

   * - Parameter
     - Default
     - Meaning
   * - ``PORT``
     - 0
     - Port number, logged in ERR_IO ``INFO[1:0]``.
   * - ``IO_SLOTS``
     - 128
     - Line slots, 3 to 2\ :sup:`TXN_W`. A WRAP burst that visits its first
       line twice holds that slot, and a read and a write can do so at once.

.. list-table:: I/O port signals
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Slice clock and reset.
   * - ``slice_id_i``
     - in
     - Compared with PA[15:12].
   * - ``open_i``
     - in
     - Sweep done. READY rises the cycle after it.
   * - ``aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - in, out
     - One port's AXI4 slave signals as in the slice's ``io_*`` ports.
   * - ``req_valid_o``, ``req_o``, ``req_ready_i``
     - out, in
     - Internal request (``rb_req_t``) to the ingress, from a three-entry
       queue.
   * - ``req_next_o``
     - out
     - A second request waits behind ``req_o``. The flag never falls
       before the head is taken, and that second request is then the head.
   * - ``wdata_cmd_valid_i``, ``wdata_cmd_ready_o``
     - in, out
     - A tracker asks for a write line to be copied.
   * - ``wdata_cmd_slot_i``, ``wdata_cmd_htid_i``
     - in
     - The line's slot (``TXN_W`` bits) and the data-buffer line to write.
   * - ``buf_wr_valid_o``, ``buf_wr_ready_i``
     - out, in
     - Data-buffer write, to ``io_wr`` through the top's arbiter.
   * - ``buf_wr_htid_o``, ``buf_wr_strb_o``, ``buf_wr_data_o``
     - out
     - Line, byte mask and data.
   * - ``rdata_cmd_valid_i``, ``rdata_cmd_ready_o``
     - in, out
     - A tracker has a slot's read data in the data buffer.
   * - ``rdata_cmd_slot_i``, ``rdata_cmd_htid_i``, ``rdata_cmd_err_i``
     - in
     - Slot, data-buffer line, and SLVERR for that line's beats.
   * - ``buf_rd_valid_o``, ``buf_rd_ready_i``, ``buf_rd_htid_o``
     - out, in, out
     - Data-buffer read, to ``io_rd``.
   * - ``buf_rd_data_i``
     - in
     - Line data, the cycle after the read is granted.
   * - ``wdone_valid_i``, ``wdone_slot_i``
     - in
     - The slot's line write has finished at the home.
   * - ``err_valid_o``, ``err_o``
     - out
     - ERR_IO report of a refused burst, or ERR_BAD_STASH of a stash burst
       whose target names no agent, at most one per cycle.

The unit test (``io_port``) drives random INCR and WRAP bursts of every size
and refused bursts of every reason against a home model that answers in any
order, and resets the port in mid-traffic. We measured these results.

.. list-table:: I/O port results
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Result
   * - 64-line INCR burst, no backpressure
     - 64 requests in 64 cycles, reads and writes (required)
   * - The same read burst on R
     - 64 beats in 71 cycles, with home answers spread over 4 cycles
   * - 256 reads against 130 cycles of home latency
     - 266 cycles from first to last request (the test requires at most 301)
   * - Synthesis at 1.876 ns, default build
     - 71,238 cells, 13,475 registers, 12,767 um\ :sup:`2` with the nine
       register-file macros, netlist wns -14.6 ps (missed, inside the order
       pick), estimate +2.2 ps (``make synth UNIT=rb_io_port``)


I/O order per ID
^^^^^^^^^^^^^^^^

Each side of a port keeps its line entries in an ``rb_io_order``. An entry
stands for one read line visit or one write line. A line that holds a slot
uses the entry of the same number, so the slot's loaded or ``wdone`` flag is
the entry's ready flag with no mux. A refused burst, the second visit of a
wrap's start line and a write burst that ends with no request each take one
of four extra entries, which are ready when pushed. While all four are in
use, such a segment waits.

Entries of one ID form a chain in push order:

* A push compares its ID with every tail entry at once, links behind the one
  that matches, and otherwise starts a chain as its head. A tail that leaves
  in the same cycle does not count.
* One ready chain head leaves per cycle. The successor of the entry that
  left is offered in the next cycle from a register, beside a round-robin
  arbiter over the other heads, and a turn bit alternates the two when both
  have one. One ID can therefore leave an entry per cycle, and the arbiter's
  grant never reaches the head flags.
* The arbiter (``rb_io_pick``) picks in two levels. Each group of 16
  entries registers one candidate, and the grant is a round-robin pick among
  the groups' candidates, whose fields are then read from the entries. The
  next candidate of a group is its first requester in round-robin order that
  neither arbiter grants in the cycle, so a group can supply a grant every
  cycle. Only the group's own candidate and the other arbiter's can be
  granted, so the search is made four ways side by side and the grants only
  choose the result. A grant that is not used (because the successor went
  instead) only delays its entry by a cycle. A ready head therefore waits
  one cycle longer for the arbiter than before, while the successor register
  still hands one ID an entry per cycle.
* A burst's lines are pushed back to back, so they are consecutive in their
  ID's chain.

The write side takes any ready head, and the last line of a burst queues its
B. The B waits a cycle in a staging register before it enters the B queue,
which keeps the queue's write and count logic off the end of the pick. A
last line is offered only while a register says the staging register and
the three-entry B queue together will have room, so the queue count stays
out of the pick. Three entries keep one B per cycle at full load with the
staging register in front. The pick is made
twice, with and without last lines, by two arbiters with pointers of their
own, and that register only chooses between the results, so it reaches no
request. Each arbiter loads its pointer a cycle after a pick, from the
registered grant, so the pick's use drives one register rather than every
pointer bit. This is fair because a picked entry leaves at once.

The read side keeps each burst whole on R. Once a burst's first line is
picked, only the next line of that burst is offered until its last line is
picked. The pick is registered before the line store is read, so the entry
mux stays out of the store address path. At ``IO_SLOTS`` = 128 each side
has 132 entries in flops, each with its ID, an 8-bit link and a few flags.

A read burst is picked as soon as its first line is in the store. If a later
line of it is slow, R waits for that line and every other burst waits behind
it. We do not wait for all of a burst's lines, because a burst can have more
lines than the port has slots.

A wrap that visits its start line twice keeps that line's entry from being
picked until the second visit has been pushed. Without this, R could commit
to the burst while its remaining lines wait for slots that only older bursts
of other IDs hold, and the port would deadlock.

Bandwidth regulators
^^^^^^^^^^^^^^^^^^^^

The regulators (``rb_regulator``) sit beside the tracker unit and keep one
token bucket per partition, with these registers:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Use
   * - level
     - 19 bits, two's complement, in 1/256 line. Loaded with 256 × B in
       every cycle in which the regulator is disabled, and with the new B
       in the cycle an enable takes effect, ahead of that cycle's gain and
       charges. The next level is summed in 20 bits and then limited.
   * - gate
     - Registered from the next level. Open while disabled or at one line
       or more.
   * - wait flag
     - Set while a tracker of the partition waits on the gate, registered.
       Cleared by a disable.

A line is charged in the cycle of its grant. ``rb_trk_resources`` ANDs the
registered one-hot grants of the read and write schedulers with a
membership mask per partition, built from the trackers' partition
registers, and the BI engine reports its write grant with the partition
that the entry recorded. An Atomic pays for its write at the read
scheduler, so a second mask, of the Atomics whose read-scheduler grant
pays their write, adds a write line to those grants and takes their later
write grants out of the write charge. At most four lines reach one
partition in a cycle. The regulator registers the charges again for the
line counters in the registers, which count them whether or not the
regulator is enabled.

The gate is applied to each tracker's ``mrd_req`` and ``mwr_req`` ahead of
the two schedulers, by an 8-to-1 select of the registered gates with the
tracker's partition register. An Atomic's ``mwr_req`` is left ungated,
because its line was paid at the read scheduler. The masked requests
therefore settle as early as the requests themselves. A pick in cycle n is
granted and charged in n + 1, and the gate of n + 2 is the first to see
that charge, so the picks of n and n + 1 can both pass on one line of
level. That is the overshoot of the interface specification, six lines at
most, and four for a partition that sends no Atomic.

The gate breaks a rule that ``rb_group_arb`` relies on, that a request is
held until it is granted. A gate that closes removes requests without a
grant, so a group flag raised in the previous cycle can name a group with
no request left. The read and write schedulers must raise valid only for a
group that still has a request, and their held-request checks apply to
ungated requests only. The cost is one empty pick in the cycle a gate
closes. A pick already made is granted whatever the gate does next, because
the grant comes from a register.

``rb_trk_resources`` keeps a waited bit per tracker. It is set when the
tracker's memory request is held back by a closed gate and stays set
until that request drops after its grant or the regulator is disabled, so
a tracker that the gate let through but the scheduler has not yet picked
still counts as waiting. The bits are reduced per partition into
``bw_waiting``, which the regulator registers as the wait flag while the
regulator is enabled. The holds of the current cycle are ORed in beside the
bits, so the flag is set in the cycle after the first hold. A tracker's request drops a cycle after its grant, so
when the last waiting tracker of a partition is picked in cycle g, the wait
flag clears in g + 3. A new request issued at A0 in g + 3 commits at F5 in
g + 9, and its tracker asks for memory in g + 10.

That loop sets the smallest BURST. Between the pick of the last waiting
tracker and the pick of the next new request of the partition, the level
gains at most 12 × R / 256 lines, counting the cycle of the pick and the
one before it. At the highest rate that is 24 lines. A burst of 32 lines
holds it with four cycles to spare for holds and skipped grants, so no
token is lost while the partition's requests keep coming. A smaller burst
loses the tokens above it at every reopening.

The arbiter takes the wait flags as it takes ``park_full``, and a partition
with its flag set is not eligible for a new grant. The ingress takes the
wait flags and the gates from registers beside ``part_open``, so its grant
pick still starts from flops. An agent's grant request needs its
partition's wait flag clear and its gate open, and an I/O port's needs the
wait flag clear only.

``rb_trk_atomic`` holds back its slot request while its partition's
regulator is enabled and its lines are not yet paid. An Atomic that reads
memory pays both lines at its read grant. One that got dirty snoop data
raises ``mrd_req`` with ``mrd_charge_only`` set while the regulator is
enabled, and ``rb_trk_resources`` drops that grant after the read scheduler
instead of sending a read. A slot or charge-only request, once raised, is
held until its grant whatever the enable does next. An Atomic whose dirty
data came while the regulator was disabled has nothing paid ahead, so it
asks for its slot even if the regulator is enabled before it does, and its
write is then gated and charged at its own grant.
We added this because a throttled partition's Atomics otherwise took every
operand slot between their read and their write, which needs a later
opening of the gate, and other partitions' Atomics then waited for slots
at the throttled rate.

A throttled partition with a steady demand holds the trackers of the lines
in flight after the gate, about R / 256 times a miss's tracker life, plus
those waiting at the gate. Each release lets the arbiter issue its new
requests for the eight cycles before the wait flag sets again, and with one
other partition at the same weight about four of them issue and wait. At a
``RATE`` of 8 (1/32 line per cycle) that is about 7 trackers, and at 32
(1/8) about 20 (see Budgets).

Stashing
--------

A stash is one transaction in one tracker. It is decided once at F4 with the
target T in the requester's place, and the commit writes the new entry with
T in it before T has seen the offer. The tracker then offers the line to T.
On an accept it sends T the line, and on a decline it replays itself once to
take T out of the entry. No unit writes the filter from a snoop answer.

Ingress and I/O ports
^^^^^^^^^^^^^^^^^^^^^

The ingress takes StashOnceShared and StashOnceUnique from REQ and reads the
target through ``req_stash_tgt``. The target is compared with ``AGENTS`` in
parallel with the credit, opcode and slice checks, and only the error code
follows their order. A target out of range refuses the request as a
misaddressed one is refused: no entry, the credit back at once, an error
Comp, and ERR_BAD_STASH with agent, ``txn_id`` and target. An accepted
StashOnce carries T in ``rb_req_t.stash_tgt``, which is zero for every other
mesh request.

An I/O port registers AWUSER with the write address. The intake decodes it
into two flags per burst, a stash to an agent of the build or a bad target,
and keeps the target in the address queue.

* Every line of a stash burst becomes a WriteUniqueFullStash or
  WriteUniquePtlStash, by the same full-mask test as the plain writes, with
  T in ``stash_tgt``.
* A burst with a bad target is written as plain lines and logged once as
  ERR_BAD_STASH, through the same log register as the refusals.
* A refused burst is logged for its refusal alone.

The read side ties its AWUSER input to zero.

Decision
^^^^^^^^

As a request leaves F3, the filter registers T's one-hot bit, the mask of
agents above T, whether T is the requester, and the partition check. The
check passes when the requester's partition (from ``AGENT_MAP`` or
``IO_MAP``) equals T's, or when the requester's partition has its bit in
``STASH_CROSS``. It reads the map and ``STASH_CROSS`` a cycle ahead of the
decision, because the two map selects and the compare did not fit in front
of F4.

At F4 a stash is dropped when any of these holds:

* the partition check failed,
* a StashOnce names its own requester,
* a StashOnce finds T's bit set,
* the line misses and the set has no free way.

A dropped StashOnce starts a tracker of type ``TXN_STASH`` with
``plan.stash`` clear, and a dropped write stash is planned as its plain
write. A stash never takes a victim, never parks and never claims a BI entry
(``StashNeverEvicts``). A stash that misses with a free way takes that way
as a read does. The rows placed are these, where H is the entry's sharers.

.. list-table::
   :header-rows: 1
   :widths: 20 34 22 24

   * - Request
     - Snoop job with the START commit
     - Grant
     - New entry
   * - StashOnceShared
     - SnpStashShared to T. On a hit, the plan also names the holder of the
       later forward: the owner under O or U, under S the sharer picked
       above T as for a ReadShared.
     - S on a hit, E on a miss
     - T added, U becomes O, U(T) on a miss
   * - StashOnceUnique
     - SnpUnique to H, the requester too when its bit is set, or on a miss
       SnpStashUnique to T
     - E, or M when dirty data comes
     - U(T)
   * - Write stash
     - SnpUnique to H, T included
     - M
     - U(T)

The plan carries the stash in three fields: ``stash`` (the offer is made),
``stash_fwd`` and ``stash_fwd_agent`` (the forward after an accepted
StashOnceShared and its holder).

A decline replay enters as ``PK_DECLINE`` with the tracker's HTID and reads
its request from the tracker table, as a retry does. At F4 it plans nothing
and rewrites the entry with T's bit cleared, as an Evict by T would. An
entry left without sharers becomes I and frees its way. No stash leaves T as
the owner of an O entry, and an assertion checks this. The commit starts the same HTID on the pinned way and
takes no tracker, reservation, victim or way gift. An entry that no longer
holds T, as after an uncorrectable ECC error, is left as it is.

Tracker machines
^^^^^^^^^^^^^^^^

``rb_trk_stash`` runs StashOnceShared and StashOnceUnique.

#. StashDone is requested at START, for a placed and a dropped stash alike,
   and R's CompAck counts only once the StashDone has been sent. A dropped
   StashOnce waits for that CompAck alone.
#. A StashOnceUnique with holders waits for the snoop engine's ``done``,
   keeps the data and dirty flags (the engine clears its own when the next
   job starts), and asks for the offer as a late job. Every other placed
   StashOnce sent its offer with the START commit.
#. On an accept, a StashOnceShared with a holder sends the forward as a
   late job (SnpSharedFwd with T as ``fwd_agent`` and T's returned
   ``txn_id`` as ``fwd_txn_id``). A served forward ends at the engine's
   ``done``, which T's CompAck gives. A failed forward, or a stash with no
   forward and no snoop data, reads memory. The tracker then sends
   CompData to T under T's ``txn_id``, poisoned if the read failed, and
   waits for T's CompAck and for the data to leave the buffer.
#. On a decline, a StashOnceUnique with dirty data writes it as a full
   line. The tracker then asks for the decline replay and waits for its
   commit.
#. The tracker finishes when T's side is over and R's CompAck is in.

Memory is read only after the accept, so no read data is thrown away on a
decline.

The I/O write machine ``rb_trk_io`` takes the write stashes with an offer
step.

* The snoops and the landing of the I/O bytes are those of the plain write.
  A partial write stash without snoop data first reads memory into its
  buffer line, so the bytes land over the whole line.
* Once the bytes have landed, the tracker asks for SnpStashUnique as a late
  job and waits for the answer.
* On an accept it sends CompData(M) to T, waits for T's CompAck and for the
  data to leave the buffer, and asks for the port's ``wdone`` through a
  scheduler of its own. Memory is not written.
* On a decline it makes the write of the plain request (the full line when
  snoop data came, else under the byte mask) and then asks for the decline
  replay. The ``wdone`` follows the memory port's take, as for a plain
  write, so the port's B can leave before the replay commits.
* If the memory read of a partial write stash fails, the tracker sends no
  offer, makes the masked write, reports the failure for the counters and
  replays as on a decline.

A decline commit reaches only the stash machines, so the tracker stays
active, keeps its pin and keeps its record. R and T both answer with the
tracker's HTID, and the entry tells their CompAcks apart by sender.
``rb_trk_check`` accepts a CompAck for a stash only from R or T.

Decline replays and parked retries reach the request buffer through one
port and take turns when both wait. A running tracker has nothing else in
the replay queue, so each owner still has at most one record there. Offers
and forwards go to the snoop engine through the late-job scheduler, and the
``wdone`` of an accepted write stash waits for a cycle in which the memory
port reports no take.

Snoop engine
^^^^^^^^^^^^

A late job names a tracker HTID and one target: an offer to T, or the
forward to the holder with T as requester. The engine marks an offer so
that only a SnpResp answers it, and refuses data to an offer as unexpected.
The tracker waiting for the offer reads the accept bit and ``txn_id`` from
the RSP event that the engine takes. A stash forward is retired by T's
CompAck, because T is the job's requester.

Each job counts the answers of one HTID, and the offer is a job of its own
after the snoops' job has finished. A pending vector therefore never needs
more than ``AGENTS`` bits, although a write stash to a line that every agent
holds gets ``AGENTS`` + 1 answers, two of them from T.

Counters and errors
^^^^^^^^^^^^^^^^^^^

The registers hold ``STASH_CROSS``, the three counters per partition and the
enable and pending bits of code 11. Every stash event is counted in the
partition that the request had at arrival.

* Placed and declined are counted from the offer answer. Only one RSP event
  arrives per cycle, so the tracker array reports at most one answer per
  cycle, with its tracker's partition, from a register.
* Dropped is counted from two sources: the START commit of a stash with
  ``plan.stash`` clear, taken in the top module, and the failed read of a
  partial write stash, reported by its tracker. Both may name one partition
  in one cycle, so a counter can step by two.
* A decline replay is not counted again, and a bad target is counted
  nowhere.

.. list-table:: Stash signals between units
   :header-rows: 1
   :widths: 32 20 48

   * - Signal
     - From, to
     - Meaning
   * - ``io_awuser``
     - slice port, I/O write side
     - AWUSER (``IO_USER_W`` bits): ``STASH`` in bit 0 and ``TARGET`` above
       it, registered with the address.
   * - ``segment_stash``, ``segment_target``
     - ``rb_io_write``, ``rb_io_port``
     - The line belongs to a stash burst with a good target, and that
       target.
   * - ``req.stash_tgt``
     - ingress and I/O ports, request buffer and trackers
     - T of a stash, ``AGENT_W`` bits.
   * - ``agent_part``, ``io_part``, ``stash_cross``
     - registers, filter
     - Maps and cross bits for the partition check, read as a request
       leaves F3.
   * - ``commit.kind`` = ``PK_DECLINE``
     - filter, request buffer, trackers
     - Commit of a decline replay (see Commit kinds).
   * - ``retry_decline``
     - trackers, request buffer
     - With ``retry_valid``, the record is a decline replay.
   * - ``late_job_valid``, ``late_job_ready``, ``late_job``
     - trackers, snoop engine
     - Offer or stash forward (``rb_snp_job_t``, one target).
   * - ``stash_placed_valid``, ``stash_declined_valid``,
       ``stash_answer_part``
     - trackers, registers
     - One offer answer, accepted or declined, and its partition.
   * - ``stash_dropped_valid[0]``, ``stash_dropped_part[0]``
     - top module, registers
     - A stash dropped at its decision.
   * - ``stash_dropped_valid[1]``, ``stash_dropped_part[1]``
     - trackers, registers
     - The memory read of a partial write stash failed.


Unit interfaces
---------------

The package ``rb_pkg`` holds every type named here. Handshakes are
valid/ready unless the table says otherwise.

.. list-table:: Request side and filter
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``reserve``, ``can_reserve``
     - A0 reserves a tracker for a new request, allowed while
       ``can_reserve`` is 1.
   * - ``a1_valid``, ``a1_tag``
     - Request at A1 (``rb_pipe_tag_t``, with the line from the request
       buffer's flops). The filter addresses its bank from it.
   * - ``f1_req``
     - Payload (``rb_req_t``) of the request that was at A1 a cycle earlier,
       from the payload RAM or, for a retry, from the tracker table read
       port (``retry_rd_htid``, ``retry_rd_req``). The same port gives the
       tracker's partition (``retry_rd_part``), which the retry's tag and
       commit carry, so a victim that a retry chooses is charged to it.
   * - ``hold``
     - From a flop. The arbiter grants nothing and A1 and F1 keep their
       contents.
   * - ``skip_grant``
     - From the snoop engine, a one-cycle request. The arbiter grants
       nothing in its next cycle without a hold.
   * - ``commit_valid``, ``commit``, ``commit_pin``
     - The F5 commit (``rb_commit_t``), at most one per cycle, from a
       register. ``commit_pin`` is set only when the line sits in the
       commit's way (a hit or a new allocation), so a WriteBack, Evict, I/O
       or atomic request that misses pins nothing.
   * - ``commit_owner``
     - From a register, the tracker that takes the line on a START or PARK.
       It is the commit's ``htid``, except on the replay of a BI entry's
       head, where it is that entry's handover tracker.

.. list-table:: Commit kinds
   :header-rows: 1
   :widths: 28 72

   * - Kind and action
     - Effect
   * - new, START or PARK
     - Tracker ``htid`` takes the line. The entry frees and its chain
       becomes the tracker's pending list.
   * - new, LINK
     - The entry and its chain append to owner ``htid``'s list. The
       reservation goes back to the pool.
   * - replay, START or PARK
     - The entry was the head of ``htid``'s list. It is popped and freed,
       and it takes over ``htid``.
   * - retry, START or PARK
     - A parked tracker tries again. No entry is involved.
   * - decline, START
     - The running tracker ``htid`` of a declined stash rewrites the entry
       without T. No entry, reservation or way changes hands, and the
       tracker machines other than the stash machines ignore it.
   * - ``victim_valid``
     - BI entry ``victim_bi`` takes ``victim_line`` and ``victim_entry``
       with ``handover_htid`` reserved. With ``victim_from_valid``, the list
       of ``victim_from_htid`` moves to the BI entry.

A LINK carries plan 0, and a PARK carries the plan of a miss. An Atomic with
a bad opcode or alignment gets ``TXN_ERROR``. List moves apply before a
commit in the same cycle, and a commit aimed at the source list follows the
move.

Owners become visible in the owner view one cycle after their commit, and
the filter corrects its CAM result for every older request between its CAM
compare and its own F4.

.. list-table:: Tracker pool, owner view and handoff
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``alloc_htid``, ``handover_htid``, ``handover_ok``
     - Lowest and highest free tracker, registered each cycle, and whether
       a handover tracker is available.
   * - ``take_alloc``, ``take_handover``, ``drop_reservation``
     - F4 takes, in the cycle of its decision. Ids taken leave the free
       bitmap in the next cycle.
   * - ``free_valid``, ``free_htid``
     - A tracker frees, or a BI entry with an empty list frees its handover
       tracker.
   * - ``owner_valid``, ``owner_line``
     - Per HTID, registered. Live, parked or in handoff.
   * - ``pin_valid``, ``pin_way``
     - Per tracker, the way its line holds. Way-wait trackers pin nothing.
   * - ``list_nonempty``
     - Per HTID, from the request side. Registered, so a LINK or a list move
       shows in the cycle after its commit.
   * - ``handoff_valid``, ``handoff_htid``
     - Push the head of ``htid``'s list onto the replay queue.
   * - ``retry_valid``, ``retry_htid``, ``retry_decline``
     - Push a retry of a parked tracker, or with ``retry_decline`` the
       decline replay of a stash, onto the replay queue.
   * - ``list_move_valid``, ``list_move_from``, ``list_move_to``
     - A BI handover moves the list anchors.
   * - ``park_full``
     - Per partition, ``PARK_LIMIT`` or more parked trackers.

The replay queue is ``HTIDS`` deep, and each owner has at most one replay or
retry queued, so it cannot overflow.

.. list-table:: Filter F3 to F4 boundary (``rb_filter`` to ``rb_filter_commit``)
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``f3_valid``, ``f3_tag``, ``f3_req``
     - The request in F3, from registers.
   * - ``f3_row``, ``f3_owner``, ``f3_busy``, ``f3_valid_ways``
     - Row and owner (``rb_filter_owner_t``) after forwarding from F5, and
       the busy and valid ways.
   * - ``f3_hit``, ``f3_hit_way``, ``f3_ecc``, ``f3_gift_*``
     - Tag compare, the ECC result of F2 (``rb_filter_ecc_t``) and the way
       gift of F3.
   * - ``f3_owner_pinned``
     - Ways that an owning tracker pinned in F2. Only an assertion reads it.
   * - ``f4_valid``, ``f4_line``
     - The request in F4, for the same-set compares of F1 and F2.
   * - ``f5_row``, ``f5_code``
     - The committed row, unencoded for forwarding and encoded for the
       write queue.
   * - ``f5_fwd``
     - The line and victim that the F5 decision gave an owner, its pin and
       its way (``rb_filter_fwd_t``).

The pool takes, the commit and the error report of ``rb_filter_commit`` are
the filter's own ports (see Request side and filter). The filter takes
``commit_pin`` and ``commit_owner`` from ``f5_fwd``.

.. list-table:: Scrubber
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``scrub_enable``, ``scrub_interval``, ``scrub_interval_write``
     - From the registers. The enable, the ``INTERVAL`` field, and a
       one-cycle pulse in the cycle an ``INTERVAL`` write takes effect,
       together with the new value.
   * - ``scrub_set``, ``scrub_passes``
     - To the registers, read-only values.
   * - ``scrub_owed``, ``scrub_forced``
     - To the arbiter, from flops gated by the enable. A scrub is owed, and
       the oldest is forced ahead of new requests.
   * - ``scrub_issue``
     - From the arbiter, the scrub is granted at A0 this cycle. Its set is
       ``scrub_set``.
   * - ``f5_write_valid``
     - Inside the filter. The F5 row goes into the write queue and to the
       forwarding compares. Set for every request and for a scrub that logs.
   * - ``scrub_free_valid``, ``scrub_free_set``
     - From the filter to the park queue, registered. A scrub's row write
       invalidated an uncorrectable way of that set.

.. list-table:: Bandwidth regulators
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``bw_ctrl``
     - From the registers, per partition (``rb_bw_ctrl_t``). The fields of
       ``BW_CTRL`` as written. The regulator applies the smallest and
       largest values, and the trackers take the enable bits
       (``bw_enabled``).
   * - ``bw_open``
     - From the regulator to the trackers and the ingress, registered. The
       gate of each partition.
   * - ``bw_wait``
     - From the regulator to the arbiter and the ingress, registered. The
       wait flag of each partition.
   * - ``bw_waiting``
     - From the trackers, per partition. A tracker of the partition has a
       memory read or write that a closed gate held back and that has not
       been granted yet.
   * - ``bw_rd_line``
     - From the trackers, per partition. The read scheduler granted a read
       of the partition in this cycle.
   * - ``bw_wr_lines``
     - From the trackers, per partition, 0 to 2. Write lines charged in this
       cycle: a write grant other than an Atomic's, and the write that an
       Atomic pays at its read or charge-only grant.
   * - ``bw_bi_charge``, ``bw_bi_charge_part``
     - From the BI engine through a register in the tracker unit. An
       entry's write was sent to the port in the previous cycle, and the
       partition that the entry recorded.
   * - ``bw_reads``, ``bw_writes``, ``bw_throttled``
     - From the regulator to the registers. The counters ``BW_READS``,
       ``BW_WRITES`` and ``BW_THROTTLED``, which count whether or not the
       regulator is enabled.

.. list-table:: Trackers and the data and memory side
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``mrd``, ``mrd_done_valid``, ``mrd_done_htid``, ``mrd_done_err``
     - Memory read request (``rb_mem_rd_t``) and its completion once the
       line is in the data buffer at the HTID's line.
   * - ``mwr``, ``mwr_taken_valid``, ``mwr_taken_htid``
     - Memory write request (``rb_mem_wr_t``), ready when the port accepts
       the address. Taken once the W data has been read out of the buffer.
   * - ``trk_rsp``, ``ing_rsp``
     - RSP out from trackers and from the ingress (grants, error Comps).
   * - ``trk_dat``, ``dat_sent_valid``, ``dat_sent_htid``
     - DAT out header (``rb_dat_hdr_t``). The egress reads the line of
       ``htid`` and reports when it has been read.
   * - ``snp_job``
     - Snoop job to the snoop engine, in the cycle of the START commit.
   * - ``atm_slot``, ``atm_run``, ``atm_old``
     - Requests to the atomic unit, with their done events (see Atomic
       sequence).
   * - ``snp_done``, ``snp_data``, ``snp_dirty``, ``snp_fwd_failed``
     - Per HTID, from the snoop engine (see Snoop engine).
   * - ``rsp_ev``, ``dat_ev``
     - Inbound CompAck, SnpResp and data events. ``dat_ev`` and
       ``mrd_done_valid`` come two cycles after their write is presented to
       the data buffer. Trackers always sink both.
   * - ``dat_hdr``, ``dat_accept``
     - Header of an inbound DAT flit a cycle before its event, and whether a
       tracker or the snoop engine takes it. Only a taken flit is written to
       the data buffer and becomes a ``dat_ev``.
   * - ``sweep_done``
     - From the filter, registered. Gates every credit and READY.

.. list-table:: Inside the ingress and the request buffer
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Meaning
   * - ``part``, ``move_valid``, ``move_idx``
     - From ``rb_ingress_charges``, registered. The partition map in force
       and the requester that moves this cycle.
   * - ``pool_open``, ``part_open``
     - From ``rb_ingress_charges``. The pool's room test, with the held
       grant counted, and the registered cap test per partition.
   * - ``grant_valid``, ``grant``
     - To ``rb_ingress_charges``, the one-hot shared grant of this cycle.
   * - ``return_valid``, ``return_src``, ``return_count``
     - To ``rb_ingress_charges``, a CreditReturn taken from the link.
   * - ``unused``, ``io_credit``
     - To ``rb_ingress_charges``, registered. The unused shared credits
       that a move carries.
   * - ``commit_chain``, ``commit_head``, ``commit_tail``
     - To ``rb_req_lists``, with the commit. Whether the head brings
       followers, and the new head and tail of the owner's list.
   * - ``link_write``, ``link_addr``, ``link_entry``
     - From ``rb_req_lists``, registered. The next pointer of a LINK's old
       tail, written a cycle after the commit.
   * - ``list_valid``
     - From ``rb_req_lists``, registered. The valid bit of every list,
       which the buffer passes on to the trackers and BI entries.


RAMs and macros
---------------

Arrays above 4,096 bits go through the RAM wrappers onto ASAP7 macros.
Smaller arrays are flops.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 20 20

   * - Array
     - Type
     - Full size
     - Macro
     - Count
   * - filter bank
     - single port
     - 256 x 1184
     - 256 x 256
     - 5 per bank, 40
   * - request payload
     - 1R1W
     - 256 x 67
     - 128 x 64 register file
     - 4
   * - data buffer
     - 1R1W, byte mask
     - 144 x 512
     - 128 x 64 register file
     - 16

The filter macros carry no write mask, which suits whole-row writes. The
data buffer needs its mask for partial merges and snoop data.


Protocol model
--------------

The protocol model checks three agents and the I/O requester on one line,
because a two-line run did not finish within five minutes. What it leaves
out is listed in the Protocol models document, section "What the model leaves
out".


Budgets
-------

L is the one-way mesh latency and t the agent turnaround, 4 and 1 cycles in
the target tests.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Item
     - Budget
     - Reason
   * - filter-hit reads
     - one lookup per cycle, at least 0.9 accepted per cycle
     - One pipeline pass per request. A tracker lives about 3L + 15 cycles,
       so 0.9 per cycle needs about 25 trackers of 128.
   * - scrub slots
     - at most one slot in E cycles, E of at least 16
     - Filter-hit reads keep at least 15/16 (0.94) of the slots, above the
       0.9 target. A pass of 2048 sets takes at most 32,832 cycles at E = 16
       and 524,352 cycles (0.98 ms) at the reset interval of 256.
   * - write queue
     - 8 rows
     - Four rows held for the writes in flight from A0 to F5 allowed 4 writes
       per 7 cycles (0.57 per cycle). Merging and out-of-order drain remove
       that limit.
   * - inbound RSP
     - 1 flit per forwarded read
     - A successful forward sends no response to the home, only the
       requester's CompAck comes back. A failed forward or a snoop of k
       holders adds one flit per answer.
   * - miss stream
     - at least 0.8 lines per cycle
     - 96 reads over a 120-cycle memory give 96 / 121 = 0.79 at best, since
       AXI has no combinational path from R to AR and a slot is reused a
       cycle later. ``MEM_READS`` is therefore 112.
   * - trackers on misses
     - 128 / (136 + 2L + t)
     - 0.88 lines per cycle. A tracker's life counts the pipeline, memory,
       DAT out, CompAck and the drain. As built a tracker lives about 154
       cycles on a miss (``miss_stream`` in ``make test``).
   * - data buffer
     - 1 line in and 1 line out per cycle
     - 34 GB/s each way at 533 MHz.
   * - hot line
     - 640 completions in 20,000 cycles
     - FIFO service keeps agents' counts within one, so 5% needs a mean of
       20 per agent, or 31 cycles per handoff. A handoff costs H + 3L + 2t,
       and with the home's share H at most 11 that is about 25 cycles. If the
       test misses, the head is replayed while its tracker waits only for
       CompAck, and its snoop is held until the CompAck.
   * - sustained miss and evict
     - 0.5 lines per cycle
     - Each line costs two requests through a one-request-per-cycle pipeline
       and REQ channel. When the second is a back-invalidation, the limit
       is the inbound RSP channel instead, which carries the victim's
       SnpResp and the new line's CompAck.
   * - regulator loop
     - ``BURST`` of at least 32 lines
     - From the pick of a partition's last waiting tracker to the pick of its
       next new request takes 10 cycles, in which the level gains at most 24
       lines at the highest rate of two lines per cycle.
   * - other partitions' trackers beside a throttled one
     - (128 - n) / (136 + 2L + t)
     - A throttled partition holds n trackers, about 7 at a ``RATE`` of 8
       (1/32 line per cycle) and 20 at 32 (1/8). A partition streaming
       misses beside it then reaches about 0.83 and 0.74 lines per cycle,
       94% and 84% of the 0.88 it reaches alone. A regulator frees memory
       bandwidth, not trackers.
   * - per-stage logic
     - about one 32-bit add
     - 1.1 ns per 32-bit add at the slow corner. SECDED encode sits in F5 and
       decode alone in F2. The 144-entry CAM spans F1 and F2.
