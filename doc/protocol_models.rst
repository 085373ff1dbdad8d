Protocol models
===============

We model-check the coherence protocol and the filter pipeline in Murphi
before their RTL is written. Both models are checked with rumur. ``make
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
SnpUniqueFwd, SnpOnce, SnpUnique and SnpUniqueData. The sharer picked for a
forward or for SnpUniqueData is free, so the model tries every sharer that
the table allows.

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
* a back-invalidation that writes dirty data to memory.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* The run has one line. No rule reads the state of two lines, so a two-line
  run is the product of two one-line runs and checks nothing more. A
  two-line run did not finish in five minutes (it had passed 9.4 million
  states). Anything that couples lines in the design, such as the tracker
  pool, request-buffer entries, credits, data buffers and link buffers, is
  not modeled here.
* Request credits, link credits, parking, the filter capacity and the choice
  of victim are not modeled. A back-invalidation may start at any time the
  line has a valid entry and an idle tracker.
* Atomic opcodes, sizes and error completions are one operation on the low
  bit. The byte mask is one fixed half of the line.
* Error responses, misaddressed requests and resets are not modeled.
* The I/O requester has at most one request per line, and ordering per AXI
  ID is not modeled.

Results
^^^^^^^

As measured by ``dv/murphi/run_model.sh protocol`` on the 8-core build
machine, while other jobs shared it (load average about 24). The time is
the verifier's own run time. Translation and compilation take about 40 s
more, and the whole script took 122 s.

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
     - 83 s

Every invariant held and every cover point was hit. We also checked, once and
outside ``make model``, that from every reachable state a state with no open
transaction, no queued request and no message in flight is reachable. That
liveness run found no error over the same 4,883,940 states and took ten
minutes, too long for ``make model``.

Cases found
^^^^^^^^^^^

The decision tables held. Each case below is a directed test.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Trace
     - Rule
   * - Agent A holds S and sends CleanUnique, then drops the line silently.
       The home decides with A's bit set (r = 1) and sends Comp(E). A has
       no copy to upgrade.
     - An agent keeps its copy while its CleanUnique waits. It may still
       lose it to a snoop, and the home then serves the request as a
       ReadUnique.
   * - Agent A holds E and sends Atomic. The home snoops every holder but A,
       executes on memory and leaves A's copy stale. Found with the
       requester left out of the snoops on purpose.
     - The Atomic snoops the requester when its bit is set, and the
       requester answers that snoop while its Atomic is outstanding.
   * - The I/O requester sends ReadOnce to U(A). A answers SnpOnce with data
       and keeps E, then stores before the home completes the read.
     - A ReadOnce returns the line as it was when the holder answered. Later
       stores by the holder are not seen, and a test must not expect them.
