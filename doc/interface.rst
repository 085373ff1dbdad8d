Riverbank-HN slice interface
============================

A Riverbank-HN slice is the home node for one sixteenth of physical memory
on a mesh of caching agents (clusters). It keeps an inclusive snoop filter
with a full sharer vector per line, answers every request it has credited
without a retry, and serves the requests for one line in the order they
arrived. Agents hold lines in MOESI states. Four credit-based mesh channels
connect the slice to the agents (REQ, SNP, RSP and DAT), a 512-bit AXI4
master connects it to memory, four 512-bit AXI4 slaves bring I/O-coherent
traffic in, and an APB slave holds the registers. Everything below is what
can be seen at those ports. The unit structure behind them is described in
the Riverbank-HN microarchitecture notes.

A producer can also stash a line into the cache of a named agent, the
target T, so that T's first read of the line hits in its own cache. A stash
is a hint. The home or T may drop it, and a dropped stash leaves the line as
the plain request would.

A background scrubber reads every filter row in turn and writes back the
rows that hold a correctable error, so that an error in a set that no
request reads is corrected before a second one makes it uncorrectable. It
is disabled at reset.

A bandwidth regulator per partition can limit the lines that the
partition's transactions move through the memory port, so that one tenant's
miss stream cannot take the memory bandwidth of the others. Every
regulator is disabled at reset.

The slice has one clock and one active-low asynchronous reset for all of its
logic and every port. The target clock is 533 MHz.


Parameters and builds
---------------------

Build parameters are set by preprocessor defines (``RB_AGENTS`` and so on)
read by the package. The others are fixed.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Parameter
     - Default
     - Meaning
   * - ``AGENTS``
     - 32
     - Caching agents, and the width of a sharer vector. ``AGENT_W`` is
       log2(``AGENTS``).
   * - ``TRACKERS``
     - 128
     - Transaction trackers.
   * - ``REQ_ENTRIES``
     - 256
     - Request-buffer entries, each backed by one request credit.
   * - ``FILTER_SETS``
     - 2048
     - Snoop-filter sets. ``SET_W`` is log2(``FILTER_SETS``).
   * - ``FILTER_WAYS``
     - 16
     - Snoop-filter ways.
   * - ``FILTER_BANKS``
     - 8
     - Filter RAM banks. ``BANK_W`` is log2(``FILTER_BANKS``).
   * - ``BI_ENTRIES``
     - 16
     - Back-invalidation entries.
   * - ``PARTITIONS``
     - 8
     - Partitions for credit caps, arbitration weights and counters.
   * - ``IO_PORTS``
     - 4
     - AXI4 I/O slave ports.
   * - ``RESERVED_CREDITS``
     - 4
     - Reserved request credits per agent.
   * - ``SHARED_POOL``
     - 128
     - ``REQ_ENTRIES`` - 4 x ``AGENTS``, the shared credits.
   * - ``LINK_CREDITS``
     - 16
     - Receive buffer, in flits, of every mesh channel.
   * - ``MEM_READS``
     - 112
     - Memory reads outstanding at most, min(112, ``TRACKERS``).
   * - ``HTID_W``
     - 8
     - Width of a home transaction id (HTID), log2(``TRACKERS`` +
       ``BI_ENTRIES``) rounded up. 6 at trackers32 and trackers32_ways8, 7 at
       trackers64.
   * - ``TXN_W``
     - 8
     - Width of an agent transaction id.
   * - ``STASH_TGT_W``
     - 9
     - Width of a stash target. It is the same at every build, so that a
       target beyond the build's agents is seen as an error, not aliased.
   * - ``IO_USER_W``
     - 10
     - Width of an I/O port's AWUSER, ``STASH_TGT_W`` + 1.

We ship the default build and run the others in CI. Each has a file list in
``rtl/builds``.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 14 10 10 20

   * - Build
     - Agents
     - Trackers
     - Entries
     - Filter
     - Banks
     - BI entries
     - Shared pool
   * - default
     - 32
     - 128
     - 256
     - 2048 x 16
     - 8
     - 16
     - 128
   * - agents8
     - 8
     - 128
     - 256
     - 2048 x 16
     - 8
     - 16
     - 224
   * - agents16
     - 16
     - 128
     - 256
     - 2048 x 16
     - 8
     - 16
     - 192
   * - agents64
     - 64
     - 128
     - 384
     - 2048 x 16
     - 8
     - 16
     - 128
   * - trackers32
     - 32
     - 32
     - 256
     - 2048 x 16
     - 8
     - 4
     - 128
   * - trackers64
     - 32
     - 64
     - 256
     - 2048 x 16
     - 8
     - 16
     - 128
   * - ways8
     - 32
     - 128
     - 256
     - 256 x 8
     - 4
     - 16
     - 128
   * - ways16
     - 32
     - 128
     - 256
     - 64 x 16
     - 2
     - 16
     - 128
   * - trackers32_ways8
     - 32
     - 32
     - 256
     - 256 x 8
     - 4
     - 4
     - 128

The layout build is a reduced one from the same configuration, and the
README names it.


Address map
-----------

Physical addresses are 48 bits and lines are 64 bytes. Slices interleave on
4 KiB granules, so a legal AXI burst, which never crosses 4 KiB, stays in
one slice.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Bits
     - Use
   * - Offset
     - PA[5:0]
     - Byte in the line. Used only by atomics.
   * - Slice
     - PA[15:12]
     - Must equal ``slice_id_i``, otherwise the request is misaddressed.
   * - Line (``LINE``)
     - {PA[47:16], PA[11:6]}
     - Slice-local line address, 38 bits.
   * - Set
     - ``LINE[SET_W-1:0]``
     - LINE[10:0] at the default build.
   * - Bank
     - set[``BANK_W``-1:0]
     - set[2:0], which is PA[8:6], at the default build.
   * - Row
     - set[``SET_W``-1:``BANK_W``]
     - Row within the bank, set[10:3] at the default build.
   * - Tag
     - ``LINE[37:SET_W]``
     - 27 bits at the default build (PA[47:21]).

Only the line address matters to coherence. Two requests are to the same
line when their PA[47:6] are equal.


Ports
-----

Outputs end in ``_o`` and inputs in ``_i``. The I/O ports are packed arrays
``[IO_PORTS-1:0]`` of each field, so port *p* uses element *p*.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width or type
     - Use
   * - ``clk_i``
     - in
     - 1
     - Slice clock.
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low. Asserted asynchronously, released synchronously
       to ``clk_i`` (see Reset).
   * - ``slice_id_i``
     - in
     - 4
     - Strap, compared with PA[15:12]. Must be stable out of reset.
   * - ``req_valid_i``
     - in
     - 1
     - REQ flit present this cycle.
   * - ``req_flit_i``
     - in
     - ``rb_req_flit_t``
     - REQ flit.
   * - ``req_lcrd_o``
     - out
     - 1
     - One REQ link credit returned.
   * - ``rsp_in_valid_i``
     - in
     - 1
     - Inbound RSP flit present.
   * - ``rsp_in_flit_i``
     - in
     - ``rb_rsp_flit_t``
     - Inbound RSP flit.
   * - ``rsp_in_lcrd_o``
     - out
     - 1
     - One inbound RSP link credit returned.
   * - ``dat_in_valid_i``
     - in
     - 1
     - Inbound DAT flit present.
   * - ``dat_in_flit_i``
     - in
     - ``rb_dat_flit_t``
     - Inbound DAT flit.
   * - ``dat_in_lcrd_o``
     - out
     - 1
     - One inbound DAT link credit returned.
   * - ``snp_valid_o``
     - out
     - 1
     - SNP flit present.
   * - ``snp_flit_o``
     - out
     - ``rb_snp_flit_t``
     - SNP flit.
   * - ``snp_lcrd_i``
     - in
     - 1
     - One SNP link credit returned to the slice.
   * - ``rsp_out_valid_o``
     - out
     - 1
     - Outbound RSP flit present.
   * - ``rsp_out_flit_o``
     - out
     - ``rb_rsp_flit_t``
     - Outbound RSP flit.
   * - ``rsp_out_lcrd_i``
     - in
     - 1
     - One outbound RSP link credit returned.
   * - ``dat_out_valid_o``
     - out
     - 1
     - Outbound DAT flit present.
   * - ``dat_out_flit_o``
     - out
     - ``rb_dat_flit_t``
     - Outbound DAT flit.
   * - ``dat_out_lcrd_i``
     - in
     - 1
     - One outbound DAT link credit returned.
   * - ``mem_awvalid_o``, ``mem_awready_i``
     - out, in
     - 1, 1
     - Memory write address handshake.
   * - ``mem_awid_o``
     - out
     - ``MEM_ID_W`` = ``HTID_W``
     - Write ID, folded from the line address (see Memory port).
   * - ``mem_awaddr_o``
     - out
     - 48
     - Line address, PA[5:0] zero.
   * - ``mem_awlen_o``, ``mem_awsize_o``, ``mem_awburst_o``
     - out
     - 8, 3, 2
     - Always 0, 6 and INCR (2'b01).
   * - ``mem_wvalid_o``, ``mem_wready_i``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``mem_wdata_o``
     - out
     - 512
     - Line data, byte *k* in bits [8k+7:8k].
   * - ``mem_wstrb_o``
     - out
     - 64
     - Byte strobes.
   * - ``mem_wlast_o``
     - out
     - 1
     - Always 1.
   * - ``mem_bvalid_i``, ``mem_bready_o``
     - in, out
     - 1, 1
     - Write response handshake.
   * - ``mem_bid_i``, ``mem_bresp_i``
     - in
     - ``MEM_ID_W``, 2
     - Write response ID and status.
   * - ``mem_arvalid_o``, ``mem_arready_i``
     - out, in
     - 1, 1
     - Memory read address handshake.
   * - ``mem_arid_o``
     - out
     - ``MEM_ID_W``
     - Read ID, the HTID of the reader.
   * - ``mem_araddr_o``
     - out
     - 48
     - Line address, PA[5:0] zero.
   * - ``mem_arlen_o``, ``mem_arsize_o``, ``mem_arburst_o``
     - out
     - 8, 3, 2
     - Always 0, 6 and INCR.
   * - ``mem_rvalid_i``, ``mem_rready_o``
     - in, out
     - 1, 1
     - Read data handshake.
   * - ``mem_rid_i``, ``mem_rdata_i``, ``mem_rresp_i``, ``mem_rlast_i``
     - in
     - ``MEM_ID_W``, 512, 2, 1
     - Read data. RLAST must be 1.
   * - ``io_awvalid_i``, ``io_awready_o``
     - in, out
     - [4] x 1
     - I/O write address handshake.
   * - ``io_awid_i``, ``io_awaddr_i``, ``io_awlen_i``, ``io_awsize_i``, ``io_awburst_i``, ``io_awlock_i``
     - in
     - [4] x 8, 48, 8, 3, 2, 1
     - I/O write address (``IO_ID_W`` = 8).
   * - ``io_awuser_i``
     - in
     - [4] x ``IO_USER_W``
     - Stash request of the write burst (see I/O ports).
   * - ``io_wvalid_i``, ``io_wready_o``
     - in, out
     - [4] x 1
     - I/O write data handshake.
   * - ``io_wdata_i``, ``io_wstrb_i``, ``io_wlast_i``
     - in
     - [4] x 512, 64, 1
     - I/O write data.
   * - ``io_bvalid_o``, ``io_bready_i``
     - out, in
     - [4] x 1
     - I/O write response handshake.
   * - ``io_bid_o``, ``io_bresp_o``
     - out
     - [4] x 8, 2
     - I/O write response.
   * - ``io_arvalid_i``, ``io_arready_o``
     - in, out
     - [4] x 1
     - I/O read address handshake.
   * - ``io_arid_i``, ``io_araddr_i``, ``io_arlen_i``, ``io_arsize_i``, ``io_arburst_i``, ``io_arlock_i``
     - in
     - [4] x 8, 48, 8, 3, 2, 1
     - I/O read address.
   * - ``io_rvalid_o``, ``io_rready_i``
     - out, in
     - [4] x 1
     - I/O read data handshake.
   * - ``io_rid_o``, ``io_rdata_o``, ``io_rresp_o``, ``io_rlast_o``
     - out
     - [4] x 8, 512, 2, 1
     - I/O read data.
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB control.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address.
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32, 32
     - APB data.
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1, 1
     - APB completion and error.
   * - ``irq_o``
     - out
     - 1
     - Error interrupt, level, active high.

The AXI ports carry no cache, protection, QoS or region signals. Memory
attributes are the system's concern.


Mesh channels and link credits
------------------------------

A mesh channel port moves at most one flit per cycle. A flit is transferred
in every cycle its ``valid`` is 1. There is no ready signal. Flow control is
by link credits, counted per channel and per direction.

* The receiver has a buffer of ``LINK_CREDITS`` (16) flits and returns one
  credit, as a one-cycle pulse on ``lcrd``, for every flit that leaves that
  buffer. It returns at most one credit per cycle.
* The sender starts with no credits, adds one per ``lcrd`` pulse, takes one
  per flit sent, and sends only while its count is above zero. A credit can
  be used from the cycle after its pulse.
* After reset the receiver returns all 16 credits, one per cycle. The slice
  does so on REQ, RSP in and DAT in only after the filter sweep has ended
  (see Reset).
* The slice counts credit pulses on SNP, RSP out and DAT out from the first
  cycle after reset. Its counters saturate at 16. A pulse that would take a
  counter above 16 is a link-credit error, which is logged and ignored.
* A flit that reaches a slice input while its sender holds no credit is
  dropped and logged as a link-credit error, whether or not the buffer has
  room at that moment.

Inbound RSP and DAT are always sunk, because a tracker reserves the buffer
space for every response and data flit it can receive before it asks for
them. Inbound REQ is sunk because a request needs a request credit. The slice
therefore keeps returning link credits on its inputs whatever its outputs
are doing, and the mesh must do the same for SNP, RSP and DAT into the
agents.

The slice makes no assumption about order between channels. A forwarded
CompData can reach the requester before or after any home message.


Flit formats
------------

Flits are packed structs from the package ``rb_pkg``. A packed struct puts
its first field at the most significant end. The tables give each field's
bits at the default build (``AGENT_W`` = 5, ``HTID_W`` = 8) and, in the last
column, as a function of A = ``AGENT_W`` and H = ``HTID_W``. Only the agent
and HTID fields change width between builds, so the widths are 71 + A for
REQ, 53 + 2A + H for SNP, 21 + A + H for RSP, and 527 + A + H for DAT (76,
71, 34 and 540 bits at the default build).

Every flit the slice sends carries zero in the fields its message does not
use. The slice ignores the unused fields of a flit it receives, and agents
should send them as zero.

The two stash fields (``stash_tgt`` and ``stash_accept``) take bits that the
messages carrying them leave unused, so stashing changes no flit width. In
``rb_pkg`` they are read through functions over those bits
(``req_stash_tgt`` and ``rsp_stash_accept``).

REQ flit (``rb_req_flit_t``, agent to home)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 18 36

   * - Field
     - Width
     - Default bits
     - Bits
     - Meaning
   * - ``opcode``
     - 4
     - [75:72]
     - [A+70:A+67]
     - Request opcode.
   * - ``src``
     - A
     - [71:67]
     - [A+66:67]
     - Sending agent.
   * - ``txn_id``
     - 8
     - [66:59]
     - [66:59]
     - Agent transaction id, echoed in every answer.
   * - ``addr``
     - 48
     - [58:11]
     - [58:11]
     - Physical address. Bits [5:0] matter only for an Atomic.
   * - ``shared_credit``
     - 1
     - [10]
     - [10]
     - 1 spends a shared credit, 0 a reserved one.
   * - ``demand``
     - 1
     - [9]
     - [9]
     - 1 while the agent has further requests queued.
   * - ``atomic_op``
     - 3
     - [8:6]
     - [8:6]
     - Atomic operation.
   * - ``atomic_size``
     - 2
     - [5:4]
     - [5:4]
     - Atomic size, log2 of bytes.
   * - ``count``
     - 4
     - [3:0]
     - [3:0]
     - Credits returned by a CreditReturn.
   * - ``stash_tgt``
     - 9
     - [8:0]
     - [8:0]
     - Target T of a StashOnce. Shares its bits with ``atomic_op``,
       ``atomic_size`` and ``count``.

SNP flit (``rb_snp_flit_t``, home to agent)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 18 36

   * - Field
     - Width
     - Default bits
     - Bits
     - Meaning
   * - ``opcode``
     - 3
     - [70:68]
     - [2A+H+52:2A+H+50]
     - Snoop opcode.
   * - ``tgt``
     - A
     - [67:63]
     - [2A+H+49:A+H+50]
     - Snooped agent.
   * - ``htid``
     - H
     - [62:55]
     - [A+H+49:A+50]
     - HTID to answer to.
   * - ``addr``
     - 42
     - [54:13]
     - [A+49:A+8]
     - PA[47:6] of the line.
   * - ``fwd_agent``
     - A
     - [12:8]
     - [A+7:8]
     - Requester that a forward serves.
   * - ``fwd_txn_id``
     - 8
     - [7:0]
     - [7:0]
     - Requester's ``txn_id`` for the forwarded CompData.

RSP flit (``rb_rsp_flit_t``, both directions)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 18 36

   * - Field
     - Width
     - Default bits
     - Bits
     - Meaning
   * - ``opcode``
     - 3
     - [33:31]
     - [A+H+20:A+H+18]
     - Response opcode.
   * - ``agent``
     - A
     - [30:26]
     - [A+H+17:H+18]
     - Sender on the way in, target on the way out.
   * - ``htid``
     - H
     - [25:18]
     - [H+17:18]
     - Home transaction id.
   * - ``txn_id``
     - 8
     - [17:10]
     - [17:10]
     - Agent transaction id.
   * - ``state``
     - 3
     - [9:7]
     - [9:7]
     - Granted state on Comp, holder's final state on SnpResp.
   * - ``fwd_failed``
     - 1
     - [6]
     - [6]
     - SnpResp to a forward that the holder could not serve.
   * - ``err``
     - 1
     - [5]
     - [5]
     - Error completion.
   * - ``shared_credit``
     - 1
     - [4]
     - [4]
     - Credit type of a CreditGrant, 1 for shared.
   * - ``stash_accept``
     - 1
     - [4]
     - [4]
     - 1 in a SnpResp that accepts a stash offer. Shares its bit with
       ``shared_credit``.
   * - ``count``
     - 4
     - [3:0]
     - [3:0]
     - Credits granted, 1 to 15.

DAT flit (``rb_dat_flit_t``, both directions)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The DAT flit is the header ``rb_dat_hdr_t`` (15 + A + H bits, 28 at the
default build)
above 512 bits of line data. Byte *k* of the line sits in ``data[8k+7:8k]``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 18 36

   * - Field
     - Width
     - Default bits
     - Bits
     - Meaning
   * - ``hdr.opcode``
     - 2
     - [539:538]
     - [A+H+526:A+H+525]
     - Data opcode.
   * - ``hdr.agent``
     - A
     - [537:533]
     - [A+H+524:H+525]
     - Sender into the home, target otherwise.
   * - ``hdr.htid``
     - H
     - [532:525]
     - [H+524:525]
     - Home transaction id.
   * - ``hdr.txn_id``
     - 8
     - [524:517]
     - [524:517]
     - Agent transaction id.
   * - ``hdr.state``
     - 3
     - [516:514]
     - [516:514]
     - Granted state on CompData, holder's state otherwise.
   * - ``hdr.dirty``
     - 1
     - [513]
     - [513]
     - Data differs from memory.
   * - ``hdr.poison``
     - 1
     - [512]
     - [512]
     - A memory read error lies behind this data.
   * - ``data``
     - 512
     - [511:0]
     - [511:0]
     - Line data.

Encodings
^^^^^^^^^

.. list-table:: REQ opcodes (``rb_req_op_e``)
   :header-rows: 1
   :widths: 12 32 56

   * - Code
     - Name
     - Use
   * - 0
     - ``REQ_READ_SHARED``
     - ReadShared, read for a shared copy.
   * - 1
     - ``REQ_READ_UNIQUE``
     - ReadUnique, read for a unique copy.
   * - 2
     - ``REQ_CLEAN_UNIQUE``
     - CleanUnique, upgrade of a held copy without data.
   * - 3
     - ``REQ_WRITE_BACK``
     - WriteBack of an M, O or E line.
   * - 4
     - ``REQ_EVICT``
     - Evict, optional notice of a dropped clean line.
   * - 5
     - ``REQ_ATOMIC``
     - Far atomic.
   * - 6
     - ``REQ_CREDIT_RETURN``
     - CreditReturn of unused shared credits. Takes no entry.
   * - 8
     - ``REQ_READ_ONCE``
     - I/O read, internal only.
   * - 9
     - ``REQ_WRITE_UNIQUE_FULL``
     - I/O full-line write, internal only.
   * - 10
     - ``REQ_WRITE_UNIQUE_PTL``
     - I/O partial write with a byte mask, internal only.
   * - 11
     - ``REQ_STASH_ONCE_SHARED``
     - StashOnceShared, place a shared copy in T's cache.
   * - 12
     - ``REQ_STASH_ONCE_UNIQUE``
     - StashOnceUnique, place a unique copy in T's cache.
   * - 13
     - ``REQ_WRITE_UNIQUE_FULL_STASH``
     - I/O full-line write stashed to T, internal only.
   * - 14
     - ``REQ_WRITE_UNIQUE_PTL_STASH``
     - I/O partial write stashed to T, internal only.

Codes 7 and 15, and the internal codes 8 to 10, 13 and 14, are not valid on
the mesh. A write stash's code is its plain write's code plus 4.

.. list-table:: SNP opcodes (``rb_snp_op_e``)
   :header-rows: 1
   :widths: 12 32 56

   * - Code
     - Name
     - Use
   * - 1
     - ``SNP_SHARED_FWD``
     - Forward a shared copy to ``fwd_agent``, keep a copy.
   * - 2
     - ``SNP_UNIQUE_FWD``
     - Forward a unique copy to ``fwd_agent``, invalidate.
   * - 3
     - ``SNP_ONCE``
     - Send the data to the home, keep the state.
   * - 4
     - ``SNP_UNIQUE``
     - Invalidate, dirty data to the home.
   * - 5
     - ``SNP_UNIQUE_DATA``
     - Invalidate, data to the home even if clean.
   * - 6
     - ``SNP_STASH_SHARED``
     - SnpStashShared, offer of a StashOnceShared.
   * - 7
     - ``SNP_STASH_UNIQUE``
     - SnpStashUnique, offer of a StashOnceUnique or a write stash.

Code 0 (``SNP_NONE``) is never sent.

.. list-table:: RSP opcodes (``rb_rsp_op_e``)
   :header-rows: 1
   :widths: 12 32 20 36

   * - Code
     - Name
     - Direction
     - Use
   * - 0
     - ``RSP_COMP_ACK``
     - agent to home
     - CompAck, closes a transaction.
   * - 1
     - ``RSP_SNP_RESP``
     - agent to home
     - SnpResp, snoop answer without data.
   * - 2
     - ``RSP_COMP``
     - home to agent
     - Comp, completion without data.
   * - 3
     - ``RSP_DATA_PULL``
     - home to agent
     - DataPull, asks for copy-back data or an atomic operand.
   * - 4
     - ``RSP_CREDIT_GRANT``
     - home to agent
     - CreditGrant of request credits.
   * - 5
     - ``RSP_STASH_DONE``
     - home to agent
     - StashDone, completion of a StashOnce. Grants nothing.

.. list-table:: DAT opcodes (``rb_dat_op_e``)
   :header-rows: 1
   :widths: 12 32 20 36

   * - Code
     - Name
     - Direction
     - Use
   * - 0
     - ``DAT_COMP_DATA``
     - home or holder to requester
     - CompData, the line for a read.
   * - 1
     - ``DAT_COPY_BACK``
     - agent to home
     - CopyBack, pulled WriteBack data. Closes the transaction.
   * - 2
     - ``DAT_SNP_RESP_DATA``
     - agent to home
     - SnpRespData, snoop answer with data.
   * - 3
     - ``DAT_ATOMIC_DATA``
     - agent to home
     - AtomicData, pulled atomic operand.

.. list-table:: MOESI states (``rb_moesi_e``)
   :header-rows: 1
   :widths: 12 20 68

   * - Code
     - State
     - Meaning at the agent
   * - 0
     - ``ST_I``
     - Invalid.
   * - 1
     - ``ST_S``
     - Shared, clean or owned by another agent.
   * - 2
     - ``ST_E``
     - Exclusive, clean.
   * - 3
     - ``ST_O``
     - Owned, may differ from memory, other copies may exist.
   * - 4
     - ``ST_M``
     - Modified, the only copy.

.. list-table:: Atomic operations (``rb_atomic_op_e``)
   :header-rows: 1
   :widths: 12 20 68

   * - Code
     - Name
     - Value written
   * - 0
     - ``AOP_ADD``
     - old + operand, modulo the size
   * - 1
     - ``AOP_SMIN``
     - signed minimum of old and operand
   * - 2
     - ``AOP_SMAX``
     - signed maximum
   * - 3
     - ``AOP_UMIN``
     - unsigned minimum
   * - 4
     - ``AOP_UMAX``
     - unsigned maximum
   * - 5
     - ``AOP_SWAP``
     - operand
   * - 6
     - ``AOP_CAS``
     - operand if old equals the compare value, else old

MOESI codes 5 to 7 and atomic code 7 are not valid.


Message set
-----------

The table lists every message with the fields it uses. Other fields are zero
as stated above. R is the requester, *h* the HTID the home gave the
transaction, and *t* the requester's ``txn_id``. In a stash, T is the target
and *u* the ``txn_id`` that T returns when it accepts the offer.

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 56

   * - Message
     - Channel
     - From, to
     - Fields
   * - ReadShared, ReadUnique, CleanUnique, WriteBack, Evict
     - REQ
     - R, home
     - ``src`` = R, ``txn_id`` = t, ``addr``, ``shared_credit``, ``demand``
   * - Atomic
     - REQ
     - R, home
     - as above, plus ``atomic_op``, ``atomic_size``, and ``addr[5:0]`` the
       byte offset
   * - StashOnceShared, StashOnceUnique
     - REQ
     - R, home
     - ``src`` = R, ``txn_id`` = t, ``addr``, ``shared_credit``, ``demand``,
       ``stash_tgt`` = T
   * - CreditReturn
     - REQ
     - agent, home
     - ``src``, ``count`` (1 to 15)
   * - Snoop
     - SNP
     - home, holder
     - ``tgt``, ``htid`` = h, ``addr``. Forwards also ``fwd_agent`` = R,
       ``fwd_txn_id`` = t
   * - Comp
     - RSP
     - home, R
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t, ``state`` = grant,
       ``err``. An error Comp has ``htid`` 0 and state I
   * - Stash offer (SnpStashShared, SnpStashUnique)
     - SNP
     - home, T
     - ``tgt`` = T, ``htid`` = h, ``addr``
   * - StashDone
     - RSP
     - home, R
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t
   * - DataPull
     - RSP
     - home, R
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t
   * - CreditGrant
     - RSP
     - home, agent
     - ``agent``, ``shared_credit``, ``count`` (1 to 15)
   * - CompAck
     - RSP
     - R, home
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t
   * - SnpResp
     - RSP
     - holder, home
     - ``agent`` = holder, ``htid`` = snoop's HTID, ``state`` = holder's
       state after the snoop, ``fwd_failed``
   * - SnpResp to a stash offer
     - RSP
     - T, home
     - ``agent`` = T, ``htid`` = h, ``state`` = I, ``stash_accept``, and
       ``txn_id`` = u when ``stash_accept`` is 1
   * - CompData from the home
     - DAT
     - home, R
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t, ``state`` = grant,
       ``dirty`` = 1 exactly when the grant is M, ``poison``, ``data``
   * - CompData forwarded
     - DAT
     - holder, R
     - ``agent`` = R, ``htid`` = snoop's HTID, ``txn_id`` = snoop's
       ``fwd_txn_id``, ``state`` = grant, ``dirty`` = 1 exactly when the
       grant is M, ``data``
   * - CopyBack
     - DAT
     - R, home
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t, ``state`` = R's state
       of the line when it answers the DataPull, ``dirty``, ``data``
   * - SnpRespData
     - DAT
     - holder, home
     - ``agent`` = holder, ``htid`` = snoop's HTID, ``state`` = holder's
       state after the snoop, ``dirty``, ``data``
   * - AtomicData
     - DAT
     - R, home
     - ``agent`` = R, ``htid`` = h, ``txn_id`` = t, ``data`` = operand

A stash that T accepts sends T a CompData from the home or by a forward, and
T answers it with a CompAck. In these messages and in the forward's snoop, T
takes R's place and *u* takes the place of *t*, so ``agent`` = T,
``fwd_agent`` = T and ``txn_id`` or ``fwd_txn_id`` = u. The home cannot use
R's *t* or its own HTID for this, because T may have a request of its own
open with R's ``txn_id``, and an HTID is unique within one slice only while
T may have offers from several slices open.

HTIDs are the home's choice. Trackers use 0 to ``TRACKERS``-1 and
back-invalidation entries use ``TRACKERS`` to ``TRACKERS`` +
``BI_ENTRIES``-1. A reference model must not predict them, only check that
every answer carries the HTID it was given. An agent must not reuse a
``txn_id`` while a transaction with it is open. It may reuse it once it has
sent the transaction's CompAck or CopyBack, or has received its error Comp.


Request credits
---------------

A request enters the slice only against a request credit, and each credit
stands for one request-buffer entry, so a credited request always has a
place to wait and is never refused. Credits are end to end between the home
and each agent, separate from the link credits.

Reserved and shared credits
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each agent owns ``RESERVED_CREDITS`` (4) reserved credits. The other
``SHARED_POOL`` entries form a shared pool for the agents and the I/O ports.
The I/O ports draw only from the pool, and they have no reserved credits.

* When the filter sweep has ended, the home sends each agent one
  CreditGrant with ``shared_credit`` = 0 and ``count`` = 4.
* Every request names the credit it spends in ``shared_credit``. Agents
  should spend reserved credits first.
* An entry frees when its request takes ownership of a tracker, not when the
  transaction completes, so entries count only waiting requests. A reserved
  entry then owes its agent one reserved credit, and a shared entry goes back
  to the pool.
* Credits owed to one agent are coalesced. A CreditGrant carries one type
  and a count from 1 to 15, and the home may send several.

Demand and shared grants
^^^^^^^^^^^^^^^^^^^^^^^^

The home keeps a demand flag per requester. For an agent, it is the
``demand`` bit of the latest request from that agent. A CreditReturn clears
it, and it is 0 after reset. For an I/O port, it is 1 while one of the
first two line requests in the port's queue has no credit yet.

The home hands out at most one shared credit per cycle. It goes to the next
requester, in round-robin order over the agents and the I/O ports, that has
its demand flag set, while the pool has room, that requester's partition
is below its cap and the partition's regulator does not stop its grants (see
Memory bandwidth regulators, Throttled partitions). An agent holds at most
15 unused shared credits, and one at that limit is passed over. An I/O port
holds at most two, and never more than the line requests in its queue, so
one port can send a line request every cycle. An agent's shared credits
are sent in CreditGrants with ``shared_credit`` = 1. The number of shared
credits an agent collects therefore depends on timing, and a reference
model should check the conservation rules below rather than exact grants.

An agent whose request queue is empty returns every shared credit it still
holds with a CreditReturn. The CreditReturn takes no entry and spends no
request credit. It does use a REQ link credit.

Partition charging
^^^^^^^^^^^^^^^^^^

Each agent and each I/O port belongs to a partition through the map
registers. The home counts, per agent, the shared credits granted and not yet
used or returned, and charges them to the agent's partition. When a request
spends a shared credit, that count falls by one and the new entry is charged
to the same partition until it frees. A partition's charge is its charged
entries plus the unused shared credits of its members. A shared credit is
granted only while the charge is below the partition's cap.

* Map changes are applied one requester per cycle, lowest first, with the
  agents numbered before the I/O ports. The requester being moved gets no
  grant and has no request taken in that cycle, and its unused shared count
  moves with it to the new partition. A full remap takes effect within
  ``AGENTS`` + ``IO_PORTS`` cycles of the write (36 at the default build).
  Entries already charged stay with the partition they were charged to.
* A cap lowered below the charge stops new grants to that partition and takes
  nothing back.
* Caps reset to ``SHARED_POOL``. A partition that holds an I/O port must have
  a cap of at least 1, or that port can be starved. The hardware does not
  check this.
* Reserved entries are never charged against caps.

These counts are conserved at all times. The pool's free count plus every
unused shared credit plus every shared entry in use equals ``SHARED_POOL``,
and for each agent the reserved entries in use, the reserved credits owed,
in flight and held add up to 4.

Credit return racing a grant
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A shared grant can be on its way to an agent while that agent's CreditReturn
is on its way to the home. Nothing is lost. The home counted the grant as
held when it made it, so the returned count is always within what it
expects. The agent, whose queue is empty, receives the late grant and
returns it with a further CreditReturn.

Overflow
^^^^^^^^

The home counts a credit as the agent's from the cycle its CreditGrant is
sent. A request is a credit overflow if it spends a reserved credit while
the agent's reserved entries in use plus the reserved credits still owed to
it reach four, or a shared credit while the agent has no unused shared
credit that has been sent. It is dropped, takes no entry, gets no answer,
and is logged. A CreditReturn with a ``count`` of 0, or above the agent's
sent and unused shared credits, is logged and ignored as a whole. A credit
that is still in flight counts as held, so an agent that spends one before
it arrives is not caught.


Filter states and decisions
---------------------------

The filter holds one entry per line held by any agent, with only stable
states. Transient state lives in the tracker that owns the line. The sharer
vector holds every holder, the owner included. Agents may drop clean lines
(S and E) without notice, so a sharer bit can be stale. An agent that
holds a line always has its bit in the entry, unless a live transaction on
the line is taking the copy away.

.. list-table::
   :header-rows: 1
   :widths: 10 8 42 40

   * - State
     - Code
     - Meaning
     - Data for a read
   * - I
     - 0
     - No entry. No agent holds the line.
     - memory
   * - S
     - 1
     - One or more clean holders. Memory is current.
     - forward from one sharer, memory if it has dropped the line
   * - O
     - 2
     - Sharers plus one designated owner P that may be dirty.
     - forward from P, memory if P has dropped the line
   * - U
     - 3
     - One holder P, in E or M.
     - forward from P, memory if P has dropped the line

Only the owner can be dirty, so when a forward fails memory is current.

Each request is decided once, from the request and the filter entry alone,
when the line's previous transaction has finished. The new entry is written
at that moment and does not depend on the snoop answers. A requester is never
granted more than the new entry allows. A reference model can therefore
update its directory copy when it decides a request, in arrival order per
line.

In the tables, R is the requester, r is R's sharer bit, H is the sharer
vector, P the owner, and *others* is H without R. "Memory" as a fallback
means the home reads memory after the snoop answers show that no holder
supplied the data. Where no snoop can supply data, memory is read at once.
Where a table snoops one sharer in *others* (a forward under S, or
SnpUniqueData), the home picks the first agent in *others* above R, wrapping
from the highest agent to agent 0. Grants are S, E or M. O is never
granted.

ReadShared
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 16 8 20

   * - Entry
     - Case
     - Snoops
     - Data, fallback
     - Grant
     - New entry
   * - I
     -
     - none
     - memory
     - E
     - U(R)
   * - S
     - *others* empty
     - none
     - memory
     - E
     - U(R)
   * - S
     - *others* not empty
     - SnpSharedFwd to one sharer in *others*
     - forwarded, memory
     - S
     - S(H + R)
   * - O(P)
     - R is not P
     - SnpSharedFwd to P
     - forwarded, memory
     - S
     - O(P)(H + R)
   * - O(P)
     - R is P
     - none
     - memory
     - S
     - unchanged
   * - U(P)
     - R is not P
     - SnpSharedFwd to P
     - forwarded, memory
     - S
     - O(P){P, R}
   * - U(R)
     -
     - none
     - memory
     - E
     - U(R)

A U holder that forwards a shared copy goes from E to S or from M to O. The
new entry is O(P) in both cases, because the decision cannot know which.

ReadUnique
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 16 8 20

   * - Entry
     - Case
     - Snoops
     - Data, fallback
     - Grant
     - New entry
   * - I
     -
     - none
     - memory
     - E
     - U(R)
   * - S, O, U
     - *others* empty
     - none
     - memory
     - E
     - U(R)
   * - S, O, U
     - *others* is one agent Q
     - SnpUniqueFwd to Q
     - forwarded, memory
     - E, or M if Q's copy is dirty. E on fallback
     - U(R)
   * - S
     - two or more in *others*
     - SnpUniqueData to one sharer in *others*, SnpUnique to the rest of
       *others*
     - from the home, data from the SnpUniqueData answer, memory
     - E
     - U(R)
   * - O(P)
     - two or more in *others*
     - SnpUnique to every agent in *others*
     - from the home, dirty data from P, memory
     - M if dirty data arrived, else E
     - U(R)

A forward is used only with a single target. With several holders the home
invalidates them all, collects the data itself and sends CompData.

CleanUnique
^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 16 8 20

   * - Entry
     - Case
     - Snoops
     - Answer
     - Grant
     - New entry
   * - any
     - r = 0
     - as ReadUnique
     - CompData as ReadUnique
     - as ReadUnique
     - U(R)
   * - S, U
     - r = 1
     - SnpUnique to every agent in *others*
     - Comp
     - E
     - U(R)
   * - O(P)
     - r = 1
     - SnpUnique to every agent in *others*
     - Comp
     - M
     - U(R)

With r = 1 the home drops any data that the snoop answers carry. Under O the
requester's copy equals the owner's, which may be dirty, so the grant is M.
A CleanUnique whose copy was invalidated while it waited (r = 0) is served
as a ReadUnique and gets CompData.

WriteBack and Evict
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Request
     - Case
     - Outcome
   * - WriteBack
     - r = 1
     - DataPull to R. R answers with CopyBack. Dirty data (``dirty`` = 1) is
       written to memory as a full line. The CopyBack closes the transaction
       and no CompAck follows. R is removed from the entry.
   * - WriteBack
     - r = 0
     - Comp with state I and no DataPull. R sends CompAck. The entry is
       unchanged.
   * - Evict
     - any
     - Comp with state I. R sends CompAck. If r = 1, R is removed.

Removing R from an entry gives:

* U(R) becomes I.
* S(H) becomes S(H - R), or I if that is empty.
* O(P) with R = P becomes S(H - R), or I if that is empty.
* O(P) with R not P becomes O(P)(H - R).

Atomic
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Entry
     - Outcome
   * - any
     - SnpUnique to every agent in H, R included when r = 1, and a DataPull
       to R. The line comes from dirty snoop data if any arrived, else from
       memory. The home executes the operation, writes the full line to
       memory, and sends CompData with state I and the old value. The new
       entry is I.

I/O internal requests
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Request
     - Entry
     - Outcome
   * - ReadOnce
     - I, S
     - Memory read. Entry unchanged.
   * - ReadOnce
     - O(P), U(P)
     - SnpOnce to P, which keeps its state. Data from P, memory if P
       answers without data. Entry unchanged.
   * - WriteUniqueFull
     - any
     - SnpUnique to every agent in H. Snoop data is dropped. Full-line
       memory write. New entry I.
   * - WriteUniquePtl
     - any
     - SnpUnique to every agent in H. If dirty data arrives, the write bytes
       are merged over it (I/O bytes win) and the full line is written.
       Otherwise memory is written with the byte mask as WSTRB. New entry I.

Stash requests
^^^^^^^^^^^^^^

A stash is decided in its line's arrival order like any request, with T as
the grantee. The decision writes the new entry with T in it before T
has seen the offer, so the filter is never written from a snoop answer. Four
conditions drop a stash:

* T's bit is already set. This applies to StashOnceShared and
  StashOnceUnique only. A write stash snoops T as it snoops every other
  holder.
* T is R.
* The entry is I and the set has no free way without a live transaction. A
  stash never takes a victim, so one partition's stashes never
  back-invalidate another partition's lines.
* T is in a partition other than the requester's, and the requester's
  partition has its bit in ``STASH_CROSS`` clear.

T's bit and the set are read at the decision. The partition check samples
``AGENT_MAP``, ``IO_MAP`` and ``STASH_CROSS`` one cycle before the decision,
as the request enters it. A register write that completes in the cycle
before a stash's decision is therefore not yet seen by that stash, and a
write applies to every stash decided from the second cycle after it.

A dropped stash runs as its plain form. A StashOnce gets its StashDone and
nothing else, and a write stash is decided as a WriteUniqueFull or
WriteUniquePtl, so the entry ends as the plain request leaves it. A stash
that is not dropped sends T an offer, which T accepts or declines (see Agent
rules and snoop answers).

A StashOnceShared is decided as a ReadShared by T. T takes R's place in that
table, including the pick of a sharer above T, and *others* is all of H
because T's bit is clear. The offer is sent first, and the forward or the
memory read is used only once T has accepted. The home may issue the memory
read before the offer is answered and drops its data on a decline. R may be
the sharer or owner that gets the forward.

.. list-table::
   :header-rows: 1
   :widths: 14 30 18 10 28

   * - Entry
     - Snoops after acceptance
     - Data, fallback
     - Grant to T
     - New entry
   * - I
     - none
     - memory
     - E
     - U(T)
   * - S
     - SnpSharedFwd to one sharer in H
     - forwarded, memory
     - S
     - S(H + T)
   * - O(P)
     - SnpSharedFwd to P
     - forwarded, memory
     - S
     - O(P)(H + T)
   * - U(P)
     - SnpSharedFwd to P
     - forwarded, memory
     - S
     - O(P){P, T}

A StashOnceUnique takes every copy away and gives T the only one. Its offer
is sent once every snoop answer is in. Memory is read only when no dirty
data arrived, and the read may be issued before the offer is answered.
Dirty data goes to T in M and reaches memory only on a decline.

.. list-table::
   :header-rows: 1
   :widths: 14 30 18 10 28

   * - Entry
     - Snoops before the offer
     - Data, fallback
     - Grant to T
     - New entry
   * - I
     - none
     - memory
     - E
     - U(T)
   * - S, O, U
     - SnpUnique to every agent in H, R included when its bit is set
     - dirty data from the answers, memory
     - M if dirty data arrived, else E
     - U(T)

A write stash is decided as its plain write, and T gets the written line
instead of memory. Its offer is sent once every snoop answer is in, so it
never overtakes the SnpUnique to T, and once the whole line is at the home.
A partial write stash without dirty data reads the rest of the line from
memory for this. If that read fails, no offer is sent, the stash is handled
as declined and the plain masked write is made.
The new entry is U(T), and I once a decline has been replayed.

.. list-table::
   :header-rows: 1
   :widths: 16 20 22 18 24

   * - Request
     - Snoops before the offer
     - Line at the home
     - Accepted
     - Declined
   * - WriteUniqueFullStash
     - SnpUnique to every agent in H, T included
     - the I/O data. Snoop data is dropped.
     - CompData(M) to T. No memory write.
     - full-line memory write
   * - WriteUniquePtlStash
     - SnpUnique to every agent in H, T included
     - the I/O bytes merged over dirty snoop data, or over the line read
       from memory when none arrived
     - CompData(M) to T. No memory write.
     - the full line when dirty data arrived, else the I/O bytes with the
       byte mask as WSTRB

Stash declines
^^^^^^^^^^^^^^

When T declines, the tracker replays the request once by its HTID before it
finishes, which is the one case of a transaction decided twice. The second
decision removes T from the entry as an Evict by T would, and a way whose
entry becomes I is freed. The line stays with the stash's transaction until
then, so no later request is decided on an entry that still holds T.
Without the replay, a CleanUnique or WriteBack of T's waiting behind the
stash would be answered as if T still held the line. A reference model
removes T when it sees the decline, before it decides the next request for
the line. The replay waits in the replay queue as a parked tracker's retry
does, and the replay bound under Progress bounds covers it.

A decline leaves memory as current as the plain request would. A
StashOnceUnique writes the dirty data it collected as a full line, because
the line ends in I, and a write stash makes the write given as declined in
the table above. A StashOnceShared has moved no data and writes nothing.
After the replay the entry is:

* I for a StashOnceUnique, a write stash, and a StashOnceShared from I.
* The entry before the stash for a StashOnceShared from S or O.
* O(P){P} for a StashOnceShared from U(P). It holds the same agent as U(P)
  but is decided by the O(P) rows, so a later ReadShared from P gets S.

A partial write stash whose memory read failed is replayed in the same way.

The B of a declined write stash is sent once memory has taken its line
write, before the replay. The line stays with the stash's transaction until
the replay, so a request that arrives after the B waits for the replay and
then sees the written data.

Allocation and back-invalidation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Only a ReadShared, ReadUnique or CleanUnique to a line in state I, or a
stash to such a line that is not dropped, takes a new filter way. A way whose
entry becomes I is freed. A new line takes the lowest free way with no live
transaction. When there is none, the victim is the first valid way with no
live transaction at or after a rotating pointer, counting up and wrapping. A
stash never takes a victim. The filter has one pointer, which is 0 after
reset and moves to the way after each victim. The victim's holders each get a
SnpUnique from a back-invalidation entry (HTID of ``TRACKERS`` or above),
and dirty data is written to memory as a full line. Requests that arrive for
the victim line meanwhile wait and are then served in arrival order. No
completion message belongs to a back-invalidation. An agent can therefore
receive a SnpUnique for any line it holds, at any time it has no open
transaction on that line, and also while its own request for the line is
queued at the home and not yet decided.


Agent rules and snoop answers
-----------------------------

Agents must follow these rules, and the testbench's agent models do.

* An agent has at most one request outstanding per line. It sends
  ReadShared or ReadUnique only for a line it holds in I, CleanUnique only
  from S or O, WriteBack only from M, O or E, and Evict only from S or E.
  An Atomic or a StashOnce may be sent from any state.
* A dirty line (M or O) leaves the cache only by WriteBack or by a snoop.
* An agent answers every snoop, and never makes a snoop answer wait for one
  of its own requests. While its WriteBack waits, it answers from the
  written-back copy as if the line were still in its cache.
* Every Comp, StashDone and CompData is answered with a CompAck, except an
  error Comp, which changes nothing at the agent. A WriteBack's CopyBack
  takes the place of the CompAck.
* StashDone grants nothing, so a StashOnce changes R's copy of the line
  only through the snoops R receives, which can come before or after the
  StashDone.
* An agent keeps its copy while its CleanUnique waits and loses it only to
  a snoop. A silent drop would leave the agent's bit set, and the home would
  grant E or M for a copy that is gone.
* A CleanUnique may be answered with Comp (the copy was kept) or with
  CompData (the copy was invalidated while the request waited). This
  includes a back-invalidation SnpUnique that arrives while the CleanUnique
  is queued at the home, after which the request is served as a ReadUnique.
  Requests are matched to answers by ``txn_id``, because a forwarded
  CompData comes from another agent.
* An agent returns its unused shared credits once its request queue is
  empty.

A stash offer always finds T in I, because T's bit was clear at the
decision or T has just answered the transaction's own SnpUnique. T answers
the offer at once and never makes the answer wait for anything. It may
accept only when both of these hold, and may decline at any time for any
reason:

* T has no request of its own open for the line, a waiting WriteBack or
  Evict included.
* T has room for the line and a free ``txn_id``.

An accepted stash is an open transaction of T's on the line, under the
``txn_id`` *u* that T returned, until T's CompAck. T sends no request for the
line and does not reuse *u* until then. When the CompData arrives, from the
home or from a forwarding holder, T installs the line in the granted state
and answers with CompAck.

A snoop is answered according to the agent's state when it arrives.

.. list-table::
   :header-rows: 1
   :widths: 18 12 50 20

   * - Snoop
     - State
     - Answer
     - New state
   * - SnpSharedFwd
     - M, O
     - CompData(S) to ``fwd_agent``
     - O
   * - SnpSharedFwd
     - E, S
     - CompData(S) to ``fwd_agent``
     - S
   * - SnpSharedFwd, SnpUniqueFwd
     - I
     - SnpResp(I) with ``fwd_failed`` = 1 to the home
     - I
   * - SnpUniqueFwd
     - M, O
     - CompData(M), ``dirty`` = 1, to ``fwd_agent``
     - I
   * - SnpUniqueFwd
     - E, S
     - CompData(E) to ``fwd_agent``
     - I
   * - SnpOnce
     - M, O, E, S
     - SnpRespData with ``state`` unchanged and ``dirty`` = 1 for M or O
     - unchanged
   * - SnpUnique
     - M, O
     - SnpRespData(I), ``dirty`` = 1
     - I
   * - SnpUnique
     - E, S, I
     - SnpResp(I)
     - I
   * - SnpUniqueData
     - M, O, E, S
     - SnpRespData(I), ``dirty`` = 1 for M or O
     - I
   * - SnpOnce, SnpUniqueData
     - I
     - SnpResp(I)
     - I
   * - SnpStashShared, SnpStashUnique
     - I, accepting
     - SnpResp(I) with ``stash_accept`` = 1 and ``txn_id`` = u
     - I, then the grant of the CompData
   * - SnpStashShared, SnpStashUnique
     - I, declining
     - SnpResp(I) with ``stash_accept`` = 0
     - I

A successful forward sends nothing to the home. The requester's CompAck,
which carries the snoop's HTID, tells the home that the forward is done. In
a stash the requester of the forward is T.

A ReadOnce returns the line as it was when the holder answered SnpOnce.
Stores that the holder makes after its answer are not seen, and a test must
not expect them.


Transactions
------------

Each sequence lists the messages in order. Steps on one line may overlap
where the text says so. Memory traffic is shown as AR/R and AW/W/B.

Reads
^^^^^

Read served from memory (ReadShared, ReadUnique, or CleanUnique with r = 0):

#. R sends the request on REQ.
#. The home issues AR for the line and receives R.
#. The home sends CompData(grant) to R.
#. R sends CompAck. The transaction is closed.

Read served by a forward:

#. R sends ReadShared or ReadUnique.
#. The home sends SnpSharedFwd or SnpUniqueFwd to the holder.
#. The holder sends CompData to R and changes state.
#. R sends CompAck, with the snoop's HTID, to the home.

If the holder has dropped the line, step 3 is a SnpResp(I, ``fwd_failed``)
to the home, which then reads memory and sends CompData(grant) itself before
R's CompAck.

ReadUnique with several holders:

#. R sends ReadUnique.
#. The home sends SnpUnique (and SnpUniqueData to one sharer under S) to every
   agent in *others*, one flit per target.
#. Each target answers with SnpResp or SnpRespData.
#. When every answer has arrived, the home reads memory if no data came.
#. The home sends CompData(E or M) to R, and R sends CompAck.

Upgrade
^^^^^^^

#. R sends CleanUnique.
#. With r = 1, the home sends SnpUnique to every agent in *others* and waits
   for every answer.
#. The home sends Comp(E or M) to R.
#. R sends CompAck.

Copy-back and evict
^^^^^^^^^^^^^^^^^^^

#. R sends WriteBack.
#. With r = 1, the home sends DataPull.
#. R sends CopyBack with its current state of the line and then holds
   nothing. The CopyBack closes the transaction.
#. If ``dirty`` = 1, the home writes the line to memory.

With r = 0 the home sends Comp(I) at step 2, and R sends CompAck. An Evict
is always answered with Comp(I) and CompAck.

Atomic
^^^^^^

#. R sends Atomic with ``atomic_op``, ``atomic_size`` and the offset in
   ``addr[5:0]``.
#. The home sends DataPull to R and SnpUnique to every holder, R included if
   r = 1. These can reach R in either order.
#. R sends AtomicData with the operand, and each holder answers its snoop.
#. The home reads memory if no dirty data arrived, executes the operation
   and writes the full line to memory.
#. The home sends CompData(I) with the old value to R.
#. R sends CompAck.

The operand layout is fixed. Let n = 2^``atomic_size`` bytes and o =
``addr[5:0]``, which must be a multiple of n.

* The operation works on line bytes o to o + n - 1, little-endian.
* The operand is AtomicData ``data[8n-1:0]``. For CAS this is the swap value,
  and the compare value is ``data[64+8n-1:64]``. Other data bits are
  ignored.
* The old value is returned in CompData ``data[8n-1:0]``, with every other
  data bit zero.
* Every operation writes the line, including a CAS whose compare fails and
  leaves the bytes unchanged.

I/O transactions
^^^^^^^^^^^^^^^^

I/O requests are internal, so only their snoops and memory traffic appear on
the slice's ports. A ReadOnce sends at most one SnpOnce, and a WriteUnique
sends a SnpUnique to every holder and one AW/W to memory.

Stashes
^^^^^^^

StashOnce:

#. R sends StashOnceShared or StashOnceUnique with ``stash_tgt`` = T.
#. The home decides the request and sends StashDone to R, which answers
   with CompAck. This pair waits for none of the steps below, and the
   StashDone can reach R before or after any snoop of the transaction.
#. A StashOnceUnique sends SnpUnique to every holder and waits for every
   answer.
#. The home sends SnpStashShared or SnpStashUnique to T, and T answers with
   SnpResp.
#. On acceptance, the home sends CompData(grant) to T. A StashOnceShared
   with a holder sends SnpSharedFwd to that holder instead, which sends
   CompData(S) to T. T sends CompAck.
#. On a decline, the home writes any dirty data it holds to memory and
   replays the request to remove T.

A dropped StashOnce ends after step 2. A forward to a holder that has
dropped the line fails as for a read, and the home then reads memory and
sends CompData(S) to T itself. A memory read error gives T a CompData with
``poison`` = 1, as a read of T's own would get.

Write stash:

#. An I/O write burst arrives with the ``STASH`` bit of AWUSER set. Each
   line it writes becomes a WriteUniqueFullStash or WriteUniquePtlStash to
   T.
#. The home sends SnpUnique to every holder, T included, and waits for
   every answer.
#. The I/O bytes land at the home. A partial line without dirty data is
   completed by a memory read.
#. The home sends SnpStashUnique to T, and T answers with SnpResp.
#. On acceptance, the home sends CompData(M) to T and writes nothing to
   memory. T sends CompAck.
#. On a decline, the home makes the memory write of the plain write and
   replays the request to remove T.

A stash brings in these RSP flits: the SnpResp of every snooped holder that
sends no data, the answer to the offer, T's CompAck when T accepted, R's
CompAck for a StashOnce, and one SnpResp more when a forward fails. A
transaction gets at most ``AGENTS`` + 1 snoop answers. That many come in a
write stash to a line that every agent holds, because T answers both its
SnpUnique and the offer.

When a transaction finishes
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The next transaction on a line starts only after the current one has
finished. A transaction finishes when every message it expects has arrived
(CompAck, CopyBack, every snoop answer), any CompData the home sends has
been read out of the line buffer, and the memory port has taken every write
it owes, which means the address has been accepted by the port's queue and
the data read out of the line buffer. The memory write may still be
outstanding on AXI. A stash also waits for the answer to its offer, for T's
CompAck when T accepted, and for the replay that removes T when T declined.


Memory port
-----------

Every memory access is one 64-byte beat (length 0, size 6, INCR) at the
line's physical address, built from the line address and ``slice_id_i``.

* Reads use the HTID as ARID. IDs of outstanding reads are distinct, at most
  ``MEM_READS`` are outstanding, and R may return in any order. A read counts
  as outstanding from the cycle its ARVALID is raised.
* At most 16 writes are outstanding. A write counts as outstanding from the
  cycle its AWVALID is raised until its B handshake.
* The AWID of a write is the line address folded into ``MEM_ID_W`` bits.
  AWID bit i is the XOR of every ``LINE`` bit b with b mod ``MEM_ID_W`` = i.
  Writes to one line therefore share an ID and stay in order. WLAST is
  always 1.
* A read of a line is not issued while a write to that line issued earlier
  has not received its B response. A write of a line is never issued while a
  read of that line is outstanding.
* RREADY and BREADY may be held low. The memory must wait.
* An RRESP or BRESP other than OKAY is an error.
* The regulator of a partition can hold its transactions' reads and writes
  back before they reach the port (see Memory bandwidth regulators). The
  rules above apply to what reaches the port.


I/O ports
---------

Each I/O port is an AXI4 slave with 512-bit data. A burst is split into one
internal request per line it touches, in beat order.

* A read burst becomes one ReadOnce per line. R beats return in burst order
  with data on the byte lanes that AXI assigns to each beat.
* A write burst collects its beats per line. A line whose 64 bytes are all
  strobed by the burst becomes a WriteUniqueFull, and any other line a
  WriteUniquePtl with the burst's strobes as byte mask. A line with no
  strobed byte makes no request.
* A write burst whose AWUSER has ``STASH`` set stashes every line it writes
  to the agent in ``TARGET``. Those lines become WriteUniqueFullStash and
  WriteUniquePtlStash requests, which are decided as described under Stash
  requests. A burst with ``STASH`` clear ignores ``TARGET``.
* A stash burst whose ``TARGET`` names no agent of the build (a value at or
  above ``AGENTS``) is written as plain WriteUniqueFull and WriteUniquePtl
  requests and gets OKAY. It is logged once per burst with
  ``ERR_BAD_STASH``. A refused burst is not checked for this.
* B is sent once every line write of the burst has finished at the home.
  After that, any request that reaches the slice sees the written data.
* R and B keep AXI order per ID, and nothing more. Once a burst's own lines
  have finished and every older burst of its ID has been answered, its B is
  sent, or its R beats start, without waiting for older bursts of other IDs.
  A read burst may still wait for another read burst whose beats are already
  under way on R. Between a port's reads and writes there is no order, as in
  AXI.
* The R beats of one burst are sent together, never interleaved with beats of
  another burst.
* Exclusive accesses (``awlock`` or ``arlock`` = 1) are done as normal
  accesses and get OKAY.
* The ports accept addresses and write data only once the filter sweep has
  ended. They draw request credits from the shared pool under their
  partition's cap, and a port that waits for credits or line buffers may
  hold its READY signals low for as long as it needs.

.. list-table:: AWUSER fields (``io_awuser_i``)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``STASH``
     - [0]
     - 1 asks for a write stash of every line of the burst.
   * - ``TARGET``
     - [9:1]
     - Target agent T, ``STASH_TGT_W`` bits.

Refused bursts get SLVERR, make no internal request and are logged as I/O
errors. A refused write accepts and drops its data beats. A refused read
returns ``len`` + 1 beats of zero data with SLVERR. A burst is refused for
any of these reasons:

* burst type FIXED, or the reserved type 2'b11
* size above 6, wider than the data bus
* a WRAP burst with a length other than 2, 4, 8 or 16 beats, or a start
  address not aligned to the size
* a burst that crosses a 4 KiB boundary
* a start address whose PA[15:12] differs from ``slice_id_i``

When a burst has several, the first in this list is logged.


Filter scrubber
---------------

A single-bit error in a filter row is corrected only when an operation reads
the row, so a row of a set that no request reads can collect a second error
and become uncorrectable. The scrubber reads every row of the filter in
turn through the filter pipeline, using pipeline slots that requests leave
free, and writes back the rows that hold an error. It has no path of its own
into the RAMs.

Scrubs
^^^^^^

A scrub is a pipeline operation with a set index and nothing else. It has no
request, request-buffer entry, line or tracker. It passes A0, A1 and F1 to
F5 as a request does and decides on the newest row of its set by the same
hazard rules: the RAM row, overridden by the write queue's row for the set
as of the read and then by the row of any older operation that wrote the set
after the read. A scrub is not looked up in the line CAM, reserves no
tracker, reads no payload, never takes a victim and commits nothing to the
trackers or the request buffer. It sends no message and makes no memory
access.

At its decision a scrub changes nothing. What it writes at F5 depends on its
own decode of the RAM row.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Row the scrub decided on
     - Write into the write queue
     - Logged
   * - Its own RAM read, no error
     - nothing
     - nothing
   * - Its own RAM read, single-bit errors only
     - the corrected row
     - ``ERR_ECC_CORRECTED``
   * - Its own RAM read, an uncorrectable way
     - the corrected row with that way invalid, as a request writes it
     - ``ERR_ECC_FATAL``
   * - A row forwarded from an older operation or overlaid from the write
       queue
     - nothing
     - nothing

A scrub logs by the rule of every operation (see Errors), with ``INFO``
bit 24 set. A way that a scrub invalidates is a freed way like one freed by
a transaction, so a request parked on its full set is woken by it.

Issue and rate
^^^^^^^^^^^^^^

The scrubber keeps a set pointer (``SCRUB_SET``), a count of completed
passes (``SCRUB_PASSES``), a down-counter and a count of owed scrubs. Let E
be the effective interval, which is ``INTERVAL``, or 16 when ``INTERVAL`` is
below 16.

* The scrubber runs while ``ENABLE`` is 1 and the filter sweep has ended.
  While it runs, the down-counter raises one owed scrub every E cycles. The
  first raise comes E cycles after the scrubber starts to run, or after the
  last write of ``INTERVAL`` if that is later.
* The owed count saturates at 2. A raise that finds two scrubs owed is lost.
* A scrub issues at A0 while one is owed, in a cycle with no hold and no
  skipped grant in which the arbiter issues nothing else: no replay, and no
  new request, because none is eligible or no tracker can be reserved.
* A scrub is forced once two are owed or the oldest owed scrub was raised 64
  or more cycles ago. A forced scrub issues ahead of new requests, in the
  first cycle with no hold, no skipped grant and no replay. It never goes
  ahead of a replay.
* A scrub reads the set that ``SCRUB_SET`` names when it issues, and
  ``SCRUB_SET`` then advances by one, from ``FILTER_SETS`` - 1 back to 0.
  ``SCRUB_PASSES`` counts each wrap, in the cycle after the scrub of the
  last set issues. That scrub's error, if it finds one, is in the log at
  most 10 cycles later, not counting held cycles.

When every forced scrub issues in the cycle it is forced, the n-th scrub
issues no later than n × E + min(E, 64) cycles after the scrubber starts to
run (or after the last ``INTERVAL`` write). A pass of ``FILTER_SETS`` scrubs
therefore ends within ``FILTER_SETS`` × E + 64 cycles. Every cycle that a
forced scrub waits behind a hold, a skipped grant or a replay adds one cycle
to both bounds. A raise can be lost only when a forced scrub waits E cycles
or more, so the bounds hold under any load that leaves replays their usual
share of the slots. At the default build and an E of 16 a pass takes at most
32,832 cycles.

Scrubs take at most ⌈T / E⌉ + 2 of any T consecutive pipeline slots, one
slot in E over a long run. At the shortest interval the filter-hit reads
therefore keep at least 15/16 of the slots.

Enable, interval and reset
^^^^^^^^^^^^^^^^^^^^^^^^^^

* Reset leaves the scrubber disabled, with ``INTERVAL`` at 256, the pointer
  at set 0, the pass count at 0 and nothing owed. Enabled, it starts from
  set 0 once the sweep has ended.
* Writing ``ENABLE`` to 0 drops the owed scrubs and stops the down-counter.
  ``SCRUB_SET`` and ``SCRUB_PASSES`` keep their values, and a scrub that has
  already issued completes with its write and its log. Writing 1 again
  resumes from ``SCRUB_SET``, with the first raise E cycles later. Writing 1
  while the scrubber is enabled changes nothing.
* A write of ``INTERVAL`` reloads the down-counter with the new E, whether
  the scrubber is enabled or not, so the next raise comes E cycles after the
  write. Owed scrubs stay owed.
* A reset in mid-pass clears the pointer and the pass count with every
  other register.

A scrub changes no coherence state. It changes no filter entry other than
by the correction above, sends nothing and moves no request's order or
outcome, so a reference model can ignore scrubs. Only the errors it logs,
the values of ``SCRUB_SET`` and ``SCRUB_PASSES``, and the slots it takes can
be seen. An uncorrectable error found by a scrub loses the coherence of its
line exactly as one found by a request does.


Memory bandwidth regulators
---------------------------

One partition's miss stream can take the whole memory port and raise the
memory latency that every other partition sees. A regulator per partition
limits the lines that the partition's transactions read and write through
the memory port to a rate and a burst set in ``BW_CTRL``. It frees memory
bandwidth for the other partitions, not trackers. A throttled partition
keeps the trackers that its waiting transactions hold, within the bound
given under Progress bounds. Every regulator is disabled after reset, and a
disabled regulator changes nothing that can be seen at the ports apart from
its counters.

A transaction belongs to the partition its request was charged to at
arrival, as for the completion counters, and a later map write does not
move it.

Token bucket
^^^^^^^^^^^^

Each partition has a level, a signed number of lines with eight fraction
bits. It is held as a 19-bit two's-complement count of 1/256 lines, so a
count of 256 is one line. The fields of ``BW_CTRL`` are used as follows.

* The rate R is ``RATE`` in units of 1/256 line per cycle, an unsigned
  number with eight fraction bits, so 256 is one line per cycle. A
  ``RATE`` of 0 acts as 1 (1/256 line per cycle), and a value above 512
  acts as 512 (two lines per cycle).
* The burst B is ``BURST`` in whole lines. A value below 32, zero included,
  acts as 32, the smallest burst that holds what the level gains while the
  gate reopens (see Gate and guarantee).

While a regulator is enabled, every line that the memory port reads or
writes for a transaction is charged to the transaction's partition. That
covers each line of a miss, of
a failed forward, of an I/O read or write, of a copy-back with dirty data,
of a stash, and both the read and the write of an Atomic. A line of a
tracker is charged in the cycle the tracker is granted its turn at the
memory port, before the access reaches AR or AW. An Atomic's write is the
exception. It is charged together with the Atomic's read, or at a pick of
its own when the Atomic reads nothing (see Atomics). A back-invalidation
write is charged to the partition of the request whose decision chose the
victim (see Back-invalidation writes).

While the regulator is enabled, the level gains R and loses 256 for each
line charged in that cycle, and is then limited to 256 × B above and to the
floor below. In counts of 1/256 line, with c the lines charged in the
cycle (0 to 4), the next level is::

   max(-8192, min(256 × B, level + R - 256 × c))

The sum is formed in 20 bits before the limits are applied. A 19-bit sum
would wrap at a ``BURST`` of 1023 and an R of 256 or more, because
256 × 1023 + 256 is 2^18.

While the regulator is disabled, nothing is charged and the level stays at
256 × B, so an enable always starts from a full bucket, however long the
partition ran unregulated. In the cycle an enabling write takes effect, the
level is loaded with 256 × B of the new fields before that cycle's gain and
charges, so the bucket is full at the new burst even when the same write
changes ``BURST``.

The floor is -32 lines (-8192). The trackers' own charges never take the
level below -5 lines, or -3 lines for a partition that sends no Atomic
(see Gate and guarantee). Only back-invalidation writes, which are never
held back, can take it further, and the floor stops them there. A charge that the floor cuts off is not paid for. The
floor keeps the count from wrapping and limits the time for which a burst
of back-invalidation writes can hold the partition back to 33 × 256 / R
cycles, 8,448 cycles at the lowest rate.

Gate and guarantee
^^^^^^^^^^^^^^^^^^

Trackers reach the memory port through a read scheduler and a write
scheduler, each of which picks one tracker per cycle and grants it a cycle
later. A tracker whose partition has its regulator enabled is eligible at
either scheduler only while the partition's gate is open. The gate is a
flag registered from the level. It is open in a cycle when, at the end of
the previous cycle, the regulator was disabled or the level was one line or
more.

A pick in cycle n therefore sees the charges of the picks up to n - 2, but
not the charge of the pick of n - 1, which lands in cycle n. The picks of
two cycles, one read and one write in each, can follow the last level of
one line or more. A read pick charges two lines when it pays for an
Atomic and one otherwise, and a write pick at most one, so the trackers'
charges take the level at most 6 lines down from one line, to -5 lines.
For a partition that sends no Atomic they take it at most 4 lines down, to
-3 lines. A pick that has been made is granted and charged even if the
gate has closed in the meantime.

Over any W consecutive cycles in which the regulator stays enabled and
``BW_CTRL`` is not written, the lines charged to the partition's trackers,
reads and writes together, are at most::

   B + W × R / 256 + 5

The constant is 3 for a partition that sends no Atomic. An Atomic's write
is the only line charged before its grant, so the lines granted in the
window can exceed the bound only by Atomic writes that were paid before
it. Back-invalidation writes of the partition come on top of this bound.
Each lowers the level by a line, down to the floor, so the trackers' later
lines pay for it.

When the last waiting tracker of a partition is picked, the partition's
next new request reaches the read scheduler 10 cycles later if the arbiter
grants it at once (see the Riverbank-HN microarchitecture notes, section
Bandwidth regulators). At the highest rate the level gains at most 24 lines
in that time, which a burst of 32 holds. A partition that keeps asking for
more than R therefore loses no tokens to that loop and moves close to R
over a long window.

A tracker waits on its regulator from the first cycle in which its read,
write or charge-only pick (see Atomics) is held back by a closed gate until
that request is granted. The partition's wait flag is set in each cycle
that follows a cycle in which one of its trackers waits, and it clears in
the cycle after the regulator is disabled. ``BW_THROTTLED`` counts the
cycles in which the flag is set.

Back-invalidation writes
^^^^^^^^^^^^^^^^^^^^^^^^

A back-invalidation entry records the partition of the request whose
decision chose its victim, which for a way handed to a parked tracker is
the parked tracker's partition. The entry's memory write is charged to that
partition in the cycle after the back-invalidation engine sends it to the
port, since the charge is registered on its way to the regulator.
The write is never held back by a regulator, because the entry holds a line
and a pending list that may carry other partitions' requests, and a full
set may wait for the entry to finish. The charge may take the level below
zero, down to the floor.

Atomics
^^^^^^^

The home keeps an Atomic's operand in one of eight operand slots, which
every partition shares. It sends the Atomic's DataPull only once it holds a
slot, and frees the slot when the Atomic's memory write has been taken. A
slot held across a closed gate would make other partitions' Atomics wait at
the throttled partition's rate. While an Atomic's partition has its
regulator enabled, the Atomic therefore pays for its lines before it asks
for a slot.

* An Atomic that reads memory is charged its read and its write at the
  grant of its read, two lines at one pick. An entry in I or S asks for the
  read at the START commit, and an entry in O or U once every snoop answer
  is in and none brought dirty data.
* An Atomic whose line came with dirty snoop data reads nothing. Once every
  snoop answer is in, it takes a pick of the read scheduler that sends no
  read (a charge-only pick) and is charged its write there.
* Only then does the Atomic ask for a slot. Its memory write passes the
  gate whatever the level and is not charged again.

A throttled partition's Atomics therefore never hold a slot while they wait
on the gate. An Atomic whose memory read returns an error writes nothing,
and the write it paid for stays charged and counted.

While the regulator is disabled, an Atomic asks for its slot without
waiting for its picks and takes no charge-only pick. The line counters
then count an Atomic's write with its read, or at the grant of the write
when the Atomic reads nothing.

Throttled partitions
^^^^^^^^^^^^^^^^^^^^

A throttled partition must not fill the trackers or the shared pool with
requests that wait on its regulator. While the wait flag of a partition is
set:

* The arbiter issues no new request of the partition. Replays, retries and
  decline replays of its requests are issued as usual, because they keep
  each line's order across partitions.
* The ingress grants no shared credit to the partition's agents and I/O
  ports. Reserved credits are returned as usual.

The partition's agents also get no shared credit while its regulator is
enabled and its gate is closed. The wait flag clears for about eight cycles
after the last waiting tracker is granted, until the next request reaches
the gate, and the agents would otherwise collect the pool in those
windows. They keep their reserved credits, which are enough to keep the
partition's arrival queue fed at its rate. The I/O ports have no reserved
credits and follow the wait flag alone.

Shared credits that the partition held when its gate first closed stay
charged to it until its entries free, and its entries free at its rate. A
partition that took the whole pool before it was throttled therefore leaves
the I/O ports of other partitions, which have no reserved credits, with
only the credits that other requesters free. The partition has at most
4 × a + ``CAP`` entries for a agents, and they free within the same-line
bound (see Progress bounds) with n + w counting the lines of all of them.
With one line per entry that is about (4 × a + ``CAP``) × 256 / R cycles,
so the partition's cap is the register that bounds this time. For 24
agents and the cap at reset it is 57,344 cycles at a ``RATE`` of 1 and
7,168 at 8.

Register changes and reset
^^^^^^^^^^^^^^^^^^^^^^^^^^

A write of ``BW_CTRL`` takes effect in the cycle after its access phase, as
every register write does, and the level uses the new fields from that
cycle. The gate and the wait flag follow a cycle later, because they are
registered.

* Enable. The level is loaded with 256 × the new B in the cycle the write
  takes effect, before that cycle's gain and charges, so the partition
  starts with a full bucket even when the same write changes ``BURST``.
* Disable. The level returns to B and nothing more is charged. The gate
  opens and the wait flag clears in the next cycle, so the waiting trackers
  are eligible again and the arbiter and the ingress take the partition's
  requests and grants again two cycles after the access phase.
* ``RATE``. The level keeps its value and gains the new R from the cycle
  the write takes effect.
* ``BURST``. A level above the new B is cut to it in that cycle. A raised
  B lets the level grow on at R.
* A pick made before the write is granted as usual, and its line is charged
  under the fields in force in the cycle of its grant.

Reset leaves every regulator disabled with ``RATE`` at 512 and ``BURST`` at
32, its level at 32 lines, its gate open, its wait flag clear and its
counters at zero. Trackers that were waiting on a regulator are lost with
the rest of the slice's state (see Reset).


Ordering and collisions
-----------------------

Requests for one line are served in the order they arrived at the slice's
REQ input, whatever their agents and partitions. Requests from the I/O ports
take their place in that order by the ingress arbitration, which takes one
request per cycle from REQ or one of the I/O ports in round robin. The order
between an I/O request and a mesh request that reach the slice in the same
few cycles is therefore free. Each line's completions follow that order.
Requests to different lines complete in any order.

The cases below are where requests can meet on one line or one resource.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Outcome
   * - Same line from two partitions
     - Arrival order at the REQ input decides. Weighted arbitration between
       partitions never reorders requests for one line.
   * - WriteBack crossing a snoop
     - The snoop belongs to an earlier request and is answered from the
       written-back copy. If it removed the agent's bit, the WriteBack gets
       Comp(I) without DataPull. If it only downgraded the copy (M to O, E
       to S), the WriteBack gets a DataPull and the CopyBack carries the new
       state.
   * - Upgrade whose copy is invalidated in flight
     - The earlier request's SnpUnique invalidates the copy and clears R's
       bit, so the CleanUnique is served as ReadUnique with CompData. R
       must accept CompData for a CleanUnique.
   * - Forward to a holder that dropped the line
     - The holder answers SnpResp(I, ``fwd_failed``). The home reads memory
       and sends CompData with the grant of the table. The stale bit stays
       in the new entry.
   * - I/O partial write to a dirty line
     - The owner's SnpRespData is merged under the byte mask with the I/O
       bytes winning, and the full line is written. The line ends in I.
   * - Atomics on a hot line
     - Atomics and other requests to the line are served one at a time in
       arrival order, and each Atomic leaves the line I. An agent with an
       Atomic outstanding must answer snoops to that line until it receives
       the Atomic's CompData, because the home snoops the requester itself
       to collect its dirty copy.
   * - Memory read after write
     - A read waits while an older write to the same line is queued or
       outstanding at the memory port, so it returns the written data.
   * - CompAck rule
     - Once the home has answered R's request on a line, it sends R no snoop
       for that line until R's CompAck (or CopyBack) arrives. The
       exceptions are the SnpUnique of R's own Atomic and the SnpSharedFwd
       or SnpUnique of R's own StashOnce. Snoops that reach R before its
       request is answered belong to earlier requests. Once T has accepted
       an offer, the home sends T no snoop for that line until T's CompAck.
   * - Credit return racing a grant
     - No credit is lost. The late grant is returned by a further
       CreditReturn (see Request credits).
   * - Full set
     - A request for a new line in a set whose ways all have live
       transactions waits until a way is handed to it. Its completion is
       delayed but keeps its place in its line's order.
   * - Back-invalidation and a new request for the victim
     - The request waits until the back-invalidation has finished and is
       then served from state I.
   * - Stash and a request of T's own for the line
     - T declines an offer while its own request for the line is open, so
       that request is decided after the decline replay, on an entry without
       T. A ReadShared or ReadUnique is then served as usual. Behind a write
       stash, whose SnpUnique took T's copy, a CleanUnique is served as a
       ReadUnique with CompData, and a WriteBack or Evict gets Comp(I). A
       WriteBack's dirty data has already reached the home in T's answer to
       that SnpUnique. A StashOnce ahead of T's request is dropped when
       T's bit is set and declined otherwise. A request that T sends after
       its CompAck for an accepted stash is decided on the entry that holds
       T.
   * - StashOnce and its requester's next request for the line
     - R may send its next request for the line once it has answered its
       StashDone with CompAck, while the stash is still open. The request
       waits behind the stash and is decided once the stash has finished,
       on the entry that the stash left, or that the replay left when T
       declined. Until then R answers the stash's snoops from its current
       state, and a WriteBack of R's answers them from the written-back
       copy and then ends as under WriteBack crossing a snoop. A
       CleanUnique whose copy the stash's SnpUnique took is served as under
       Upgrade whose copy is invalidated in flight.
   * - Two stashes to one line
     - Arrival order decides. After a placed stash T's bit is set, so a
       later StashOnce to the same T is dropped, and a later write stash
       snoops T and offers the line again. After a decline, the next stash
       is decided on the entry that the replay left. Stashes to one T for
       other lines, or from other slices, are independent, and T accepts
       each under its own ``txn_id``.
   * - Stash and an I/O read
     - Arrival order decides. A ReadOnce behind a stash is decided on the
       entry that the stash left, so it snoops T when that entry is U(T).
   * - Stash and a plain I/O write
     - Arrival order decides. A WriteUniqueFull or WriteUniquePtl behind a
       stash is decided on the entry that the stash, or its decline replay,
       left. It sends SnpUnique to every holder, T included when the stash
       was placed, and leaves the line I. Dirty data from T is dropped by a
       WriteUniqueFull and merged under the byte mask by a WriteUniquePtl,
       as for any other holder. A stash behind a plain write is decided
       from I, and a memory read it makes returns the written data (see
       Memory read after write).
   * - Stash and an Atomic
     - Arrival order decides. An Atomic behind a placed stash snoops T with
       the other holders and leaves the line I. A stash behind an Atomic is
       decided from I. An Atomic of T's own makes T decline, as for any
       request of T's.
   * - Stash into a full set
     - A stash to a line in I whose set has no free way without a live
       transaction is dropped at its decision. It never parks, takes a
       victim or starts a back-invalidation. A stash to a line that has an
       entry uses that line's way, which is not a victim candidate while
       the stash's transaction lives.
   * - Stash and a back-invalidation of the line
     - A stash that arrives while its line is being back-invalidated waits,
       and is decided from I once the back-invalidation has finished. A
       placed line can later be a victim like any other, and T then gets a
       SnpUnique.
   * - Stash and a write to the map or ``STASH_CROSS``
     - The partition check uses the registers as sampled for the stash's
       decision (see Stash requests), so a write also applies to a stash
       that arrived before it and waited behind other requests.
   * - Scrub and a request in the same set
     - The order in which they issue is free. At any distance in the
       pipeline, the request decides on the newest row, and its outcome is
       the one the decision tables give for its entry, as if no scrub had
       run. The scrub decides on the newest row as well, so it never writes
       back a row older than the request's.
   * - Scrub and a request reading one row with an error
     - When both read the row from the RAM, the older of the two logs the
       error once and writes the corrected row. The younger decides on that
       row, forwarded, and logs nothing, and a younger scrub writes nothing.
       When the younger reads after the older's row has entered the write
       queue, it sees that row and logs nothing either.
   * - Scrub that invalidates an uncorrectable way and a request for the
       line in it
     - A request that reads the set after the scrub decides on the row with
       that way invalid and is served as a miss. One that read the RAM row
       before the scrub's row was written found the error itself, logged it
       without the scrub bit, and the scrub logged nothing. A transaction
       already running on that line keeps its way until it finishes, and the
       line's next request is served as a miss.
   * - Scrub and a request parked on its full set
     - A way that the scrub invalidates wakes the parked request, which takes
       the way in arrival order with any other request parked on the set.
   * - Scrub and a full write queue
     - A scrub in A0, A1 or F1 is held with the requests around it and keeps
       its place. The down-counter and the owed count keep running during
       the hold. A scrub's row enters the write queue as a request's does
       and replaces a queued row of its set.
   * - Scrub, replay and skipped grant
     - A replay always goes first, and a skipped grant stays empty. A forced
       scrub issues in the next slot that neither takes.
   * - Scrub and ECC injection
     - An armed injection corrupts the next RAM write of its row whatever
       its source, so it can land on a scrub's corrective write. The
       corruption then stays in the RAM until the next read of the row
       finds it.
   * - Scrub and a write of ``SCRUB_CTRL`` or ``SCRUB_INTERVAL``
     - A scrub that has issued completes, writes and logs whatever is
       written. A disable drops only the scrubs still owed, and an interval
       write restarts the down-counter (see Filter scrubber).
   * - Same line behind a throttled partition
     - Arrival order decides, as for any two partitions. A request that
       arrives behind a queued request of a throttled partition for its line
       waits until that request has been served, which takes about that
       partition's rate per line queued ahead (see Progress bounds).
   * - Copy-back or I/O write of a throttled partition
     - The memory write waits at the gate as a read does, so the tracker
       keeps its line and way and the line's next request, of any partition,
       waits behind it. A later read of the line returns the written data
       (see Memory read after write).
   * - Back-invalidation chosen by a throttled partition
     - The back-invalidation write is never held back, so the victim line and
       the requests waiting for it are not delayed by the chooser's rate. The
       write is charged to the chooser's partition, and its level may go
       below zero, down to the floor.
   * - Full set held by a throttled partition
     - A request parked on a set whose ways are pinned by trackers waiting on
       a regulator gets a way when one of them finishes, so it waits at about
       that partition's rate. Its order on its own line is kept.
   * - Operand slots and a throttled partition
     - An Atomic of a partition whose regulator is enabled asks for an
       operand slot only after its lines have been charged, and its memory
       write is not held back. The throttled partition's Atomics hold no
       slot while they wait on the gate, so another partition's Atomic
       waits for a slot no longer than with that regulator disabled (see
       Memory bandwidth regulators, Atomics).
   * - Shared pool and a throttled partition
     - While the partition's wait flag is set it gets no new shared credit,
       so credits freed in the pool go to the other requesters. Credits it
       already holds stay charged to it until its entries free, which takes
       up to about (4 × a + ``CAP``) × 256 / R cycles for a agents (see
       Memory bandwidth regulators, Throttled partitions).
   * - Regulator and a write of ``BW_CTRL``
     - A pick made before the write takes effect is granted and charged
       under the fields in force at its grant. A disable releases the
       waiting trackers two cycles after the access phase (see Memory
       bandwidth regulators).

Every credited request completes exactly once. The completion is the
CompData, Comp or StashDone to the requester, or for a WriteBack with r = 1
the DataPull that the CopyBack answers.

Progress bounds
^^^^^^^^^^^^^^^

Three bounds hold whatever new traffic does. All count cycles of the slice
clock.

* Replays. When the transaction ahead of a pending-list head finishes, its
  owner hands the head off to the replay queue. A parked tracker's retry
  and a declined stash's replay enter the same queue. Each owner has at
  most one hand-off, retry or decline replay queued, and the replay queue
  is served ahead of new requests. The only other cycles without a replay
  grant are the grants skipped for waiting snoop jobs (below), and two of
  those are at least ``SNOOP_WAIT_LIMIT`` (8) cycles without a hold apart.
  Each of the three is therefore issued into the pipeline within
  ``HTIDS`` + 2 + ⌈(``HTIDS`` + 2) / (``SNOOP_WAIT_LIMIT`` - 1)⌉ cycles of
  being offered (167 at the default build), not counting the cycles in
  which the pipeline is held.
* BI and late jobs. A back-invalidation snoop job, or the late job of a
  stash (an offer or a stash forward), enters the snoop engine only in a
  cycle whose commit starts no tracker snoop. Once such a job has waited
  ``SNOOP_WAIT_LIMIT`` cycles, the arbiter skips one grant, and the empty
  slot reaches the commit at most 7 cycles later. A BI or late job
  therefore waits at most ``SNOOP_WAIT_LIMIT`` + 7 cycles (15) from the
  cycle it is first offered, held cycles included. While a job of the other
  kind also waits, the two take turns and the bound is
  2 x (``SNOOP_WAIT_LIMIT`` + 7) + 1 cycles (31).
* Partitions. While a partition has a request in its arrival queue, fewer
  than ``PARK_LIMIT`` parked trackers and its regulator's wait flag clear
  (see Memory bandwidth regulators), every other partition receives
  at most its weight in new-request grants before that partition is
  granted (a weight of 0 counts as 1), as long as no weight is written
  during the wait. Replays are not counted, because they always go first.

Scrubs change none of these bounds. A scrub never takes the slot of a
replay or a skipped grant, and the partition bound counts new-request grants
only, so a forced scrub delays new requests without reordering them.

Apart from the wait flag in the partition bound, the regulators change
none of these bounds. A regulator adds waits of its own, which the bounds
below limit. R is the partition's effective rate, and v the number of its
back-invalidation writes charged during the wait.

* Gate. While a tracker of partition p waits on its regulator, p's gate
  opens within (1 - ℓ + v) × 256 / R cycles of the start of the wait,
  where ℓ is p's level in lines when the wait starts. ℓ is -32 or above,
  and without back-invalidation writes -5 or above (-3 for a partition
  that sends no Atomic), because that is as far as the trackers' charges
  take it. An open gate stays open until a line is charged to p, and the
  scheduler's round robin picks among the waiting trackers while it is
  open. A tracker of a partition whose regulator is disabled never waits.
* Trackers. While p's wait flag stays set, p takes a tracker from the
  pool only for its new requests already between A1 and F5 when the flag
  was raised, at most six. A replay of p takes over the tracker of the
  owner ahead of it or the reserved handover tracker of a BI entry, both
  already held. p therefore holds at most the trackers it held or had
  reserved when the flag was raised, plus one for each of its requests that
  replays during the wait behind an owner of another partition or a BI
  entry.
* Same line. A request Q of another partition that is chained behind a
  queued request P of a throttled partition A for the same line is decided
  after P. A's arrival queue drains at about A's rate, because the arbiter
  issues A's new requests only while A's wait flag is clear. Q's wait
  therefore grows by about (n + w - ℓ + v) × 256 / R cycles, with R and v
  A's and these terms:

  * n counts the lines that P and the requests ahead of P in A's arrival
    queue read or write in memory (one for a miss or a copy-back with
    dirty data, two for an Atomic, none for a hit).
  * w counts the lines of A's trackers that are still waiting for a
    memory grant when Q arrives, because they share A's gate with P.
  * ℓ is A's level in lines when Q arrives, with the limits given under
    Gate above. Back-invalidation writes charged to A before Q arrived
    can leave it at the floor.

  A's entries are at most 4 × (A's agents) + ``CAP`` of A, so A's cap is
  the register that bounds this wait. For 24 agents, the cap at reset and
  one miss per entry, n + w is at most 224, which gives 7,264 cycles at a
  ``RATE`` of 8 (1/32 line per cycle) with ℓ at -3, and 8,192 with ℓ at
  the floor.


Reset
-----

The slice has one clock domain and one reset, so a reset always takes the
whole slice. ``rst_ni`` may fall at any time but must rise synchronously
to ``clk_i``, within the input delay budget of the other inputs. It reaches
the asynchronous clear of every flop directly, with no synchronizer. Cycle 1
after reset begins at the first rising edge of ``clk_i`` at which ``rst_ni``
is high, and the counts below start there. While ``rst_ni`` is low every valid output is 0, every credit
output is 0, every AXI READY is 0, ``apb_pready_o`` is 0 and ``irq_o`` is 0.
No port accepts a transfer. The memory master's ``mem_rready_o`` and
``mem_bready_o`` rise in the first cycle after ``rst_ni`` rises and do not
wait for the sweep.

After ``rst_ni`` rises, the filter writes every row invalid with good check
bits, all banks in parallel. This takes ``FILTER_SETS`` / ``FILTER_BANKS``
cycles, 256 at the default build, 64 at ways8 and trackers32_ways8, and 32
at ways16. During the sweep:

* No link credit is returned on REQ, RSP in or DAT in, no CreditGrant is
  sent, and the I/O READY signals are low.
* The APB port is served normally from the first cycle after reset, and
  register writes take effect, so a test can set up partitions before
  traffic.
* ``STATUS.SWEEP_DONE`` reads 0.

The sweep ends no later than ``FILTER_SETS`` / ``FILTER_BANKS`` + 8 cycles
after ``rst_ni`` rises, and ``STATUS.SWEEP_DONE`` then reads 1. In the same
cycle the slice may start to return the 16 link credits on each inbound
channel, one per cycle, and to raise the I/O READY signals, and it sends the
reserved CreditGrants as RSP link credits allow. None of these happens
earlier. A flit, burst or APB access presented in the first cycle a port can
take it is handled normally.

A reset in mid-traffic loses everything in flight. Requests, credits, filter
contents, trackers, I/O bursts and the error log are gone, and registers
return to their reset values. A memory write that had not completed may or
may not have reached memory. Agents, the mesh, the memory and the I/O
masters must be reset with the slice, since the slice restarts with no link
credits and no knowledge of what agents hold.


Registers
---------

The APB port is a 32-bit APB3 slave with 12-bit byte addresses. Every access
completes without wait states. An access whose address is unmapped or not
word aligned gets PSLVERR, reads 0 and writes nothing. Reserved bits read 0
and ignore writes. A write to a read-only register is ignored without error.
A write takes effect in the cycle after its access phase.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 56

   * - Address
     - Register
     - Access
     - Contents
   * - 0x000
     - ``STATUS``
     - RO
     - Sweep state, interrupt line, slice id.
   * - 0x004
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enable per error code.
   * - 0x008
     - ``ERR_FIRST``
     - RO
     - First error logged since the log was cleared.
   * - 0x00C
     - ``ERR_INFO``
     - RO
     - Latest error logged.
   * - 0x010
     - ``ERR_COUNT``
     - mixed
     - Pending bits, error count and log clear.
   * - 0x014
     - ``ECC_INJECT``
     - RW
     - Filter ECC error injection.
   * - 0x018
     - ``SCRUB_CTRL``
     - RW
     - Filter scrubber enable.
   * - 0x01C
     - ``SCRUB_INTERVAL``
     - RW
     - Cycles between scrubs.
   * - 0x020
     - ``SCRUB_SET``
     - RO
     - Set that the next scrub reads.
   * - 0x024
     - ``SCRUB_PASSES``
     - RO
     - Completed scrub passes.
   * - 0x040 + 4p
     - ``PART_WEIGHT[p]``
     - RW
     - Arbitration weight of partition p, p = 0 to 7.
   * - 0x060 + 4p
     - ``PART_CAP[p]``
     - RW
     - Shared-credit cap of partition p.
   * - 0x080 + 4w
     - ``AGENT_MAP[w]``
     - RW
     - Partitions of agents 8w to 8w + 7, w = 0 to 7.
   * - 0x0C0
     - ``IO_MAP``
     - RW
     - Partitions of the I/O ports.
   * - 0x0C4
     - ``STASH_CROSS``
     - RW
     - Cross-partition stash enable per partition.
   * - 0x100 + 16p
     - ``COUNTERS[p]``
     - RO
     - Completion and wait-cycle counters of partition p, four words.
   * - 0x180 + 4p
     - ``STASH_PLACED[p]``
     - RO
     - Stashes of partition p that T accepted.
   * - 0x1A0 + 4p
     - ``STASH_DECLINED[p]``
     - RO
     - Stashes of partition p that T declined.
   * - 0x1C0 + 4p
     - ``STASH_DROPPED[p]``
     - RO
     - Stashes of partition p that the home dropped.
   * - 0x200 + 4p
     - ``BW_CTRL[p]``
     - RW
     - Bandwidth regulator of partition p: enable, rate and burst.
   * - 0x220 + 4p
     - ``BW_READS[p]``
     - RO
     - Lines read for partition p.
   * - 0x240 + 4p
     - ``BW_WRITES[p]``
     - RO
     - Lines written for partition p.
   * - 0x260 + 4p
     - ``BW_THROTTLED[p]``
     - RO
     - Cycles in which partition p waited on its regulator.

``AGENT_MAP`` words for agents at or above ``AGENTS`` read 0 and ignore
writes.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 18 12 12 12 46

   * - Register
     - Bits
     - Access
     - Reset
     - Field
   * - ``STATUS``
     - [0]
     - RO
     - 0
     - ``SWEEP_DONE``, the filter sweep has ended.
   * - ``STATUS``
     - [1]
     - RO
     - 0
     - ``IRQ``, the level of ``irq_o``.
   * - ``STATUS``
     - [7:4]
     - RO
     - strap
     - ``SLICE_ID``, the value of ``slice_id_i``.
   * - ``IRQ_ENABLE``
     - [10:1]
     - RW
     - 0x0A
     - Bit c enables the interrupt for error code c. The reset value enables
       codes 2 and 4, so the register reads 0x0000_0014.
   * - ``IRQ_ENABLE``
     - [11]
     - RW
     - 0
     - Enables the interrupt for code 11 (``ERR_BAD_STASH``).
   * - ``ERR_FIRST``
     - [31:28]
     - RO
     - 0
     - ``CODE`` of the first error, 0 when the log is empty.
   * - ``ERR_FIRST``
     - [27:0]
     - RO
     - 0
     - ``INFO`` of the first error.
   * - ``ERR_INFO``
     - [31:28]
     - RO
     - 0
     - ``CODE`` of the latest error.
   * - ``ERR_INFO``
     - [27:0]
     - RO
     - 0
     - ``INFO`` of the latest error.
   * - ``ERR_COUNT``
     - [10:1]
     - W1C
     - 0
     - ``PENDING``, bit c is set when an error of code c is logged.
   * - ``ERR_COUNT``
     - [11]
     - W1C
     - 0
     - ``PENDING`` bit of code 11 (``ERR_BAD_STASH``).
   * - ``ERR_COUNT``
     - [27:16]
     - RO
     - 0
     - ``COUNT``, errors logged since the last clear, saturating at 4095.
   * - ``ERR_COUNT``
     - [31]
     - W1
     - 0
     - ``CLEAR``, writing 1 empties ``ERR_FIRST``, ``ERR_INFO`` and
       ``COUNT``. Reads 0.
   * - ``ECC_INJECT``
     - [0]
     - RW
     - 0
     - ``ARM``, corrupt the next RAM write of row ``SET``, whatever its
       source, a scrub's corrective write included. Clears itself when done.
   * - ``ECC_INJECT``
     - [1]
     - RW
     - 0
     - ``DOUBLE``, flip bits ``BIT`` and ``BIT`` + 1 instead of one bit.
   * - ``ECC_INJECT``
     - [7:4]
     - RW
     - 0
     - ``WAY``, the way whose stored word is corrupted. Every bit reads back
       as written. The filter uses the low log2(``FILTER_WAYS``) bits.
   * - ``ECC_INJECT``
     - [14:8]
     - RW
     - 0
     - ``BIT``, bit of the stored word, entry in the low bits and check bits
       above. A value at or above the word width flips nothing.
   * - ``ECC_INJECT``
     - [26:16]
     - RW
     - 0
     - ``SET``, the filter set. Every bit reads back as written. The filter
       uses the low ``SET_W`` bits.
   * - ``SCRUB_CTRL``
     - [0]
     - RW
     - 0
     - ``ENABLE``, the scrubber runs once the sweep has ended.
   * - ``SCRUB_INTERVAL``
     - [15:0]
     - RW
     - 256
     - ``INTERVAL``, cycles between two raised scrubs. A value below 16 acts
       as 16 and reads back as written.
   * - ``SCRUB_SET``
     - [10:0]
     - RO
     - 0
     - ``SET``, the set that the next scrub reads, ``SET_W`` bits used.
   * - ``SCRUB_PASSES``
     - [31:0]
     - RO
     - 0
     - ``PASSES``, wraps of ``SCRUB_SET`` since reset. Wraps at 2^32.
   * - ``PART_WEIGHT[p]``
     - [7:0]
     - RW
     - 1
     - ``WEIGHT``, grants per round of the weighted round robin. 0 acts as 1.
   * - ``PART_CAP[p]``
     - [8:0]
     - RW
     - ``SHARED_POOL``
     - ``CAP``, the most shared credits charged to the partition. A value
       above ``SHARED_POOL`` acts as ``SHARED_POOL``.
   * - ``AGENT_MAP[w]``
     - [4k+2:4k]
     - RW
     - 0
     - Partition of agent 8w + k, k = 0 to 7.
   * - ``IO_MAP``
     - [4p+2:4p]
     - RW
     - 0
     - Partition of I/O port p, p = 0 to 3.
   * - ``COUNTERS[p]`` + 0x0
     - [31:0]
     - RO
     - 0
     - ``COMPLETIONS``, bits [31:0]. The read also captures bits [47:32].
   * - ``COUNTERS[p]`` + 0x4
     - [15:0]
     - RO
     - 0
     - ``COMPLETIONS``, bits [47:32] as captured by the last read of + 0x0.
   * - ``COUNTERS[p]`` + 0x8
     - [31:0]
     - RO
     - 0
     - ``WAIT``, bits [31:0]. The read also captures bits [47:32].
   * - ``COUNTERS[p]`` + 0xC
     - [15:0]
     - RO
     - 0
     - ``WAIT``, bits [47:32] as captured by the last read of + 0x8.
   * - ``STASH_CROSS``
     - [p]
     - RW
     - 0
     - ``CROSS``, partition p may stash into agents of other partitions,
       p = 0 to 7.
   * - ``STASH_PLACED[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, stashes accepted by T.
   * - ``STASH_DECLINED[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, stashes declined by T.
   * - ``STASH_DROPPED[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, stashes dropped by the home.
   * - ``BW_CTRL[p]``
     - [0]
     - RW
     - 0
     - ``ENABLE``, the regulator limits the partition's memory lines.
   * - ``BW_CTRL[p]``
     - [13:4]
     - RW
     - 512
     - ``RATE``, lines per cycle in units of 1/256. 0 acts as 1 and a value
       above 512 as 512. Reads back as written.
   * - ``BW_CTRL[p]``
     - [25:16]
     - RW
     - 32
     - ``BURST``, the largest level in lines. A value below 32 acts as 32.
       Reads back as written.
   * - ``BW_READS[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, lines read for the partition's transactions.
   * - ``BW_WRITES[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, lines written for the partition's transactions and for the
       back-invalidations its requests chose.
   * - ``BW_THROTTLED[p]``
     - [31:0]
     - RO
     - 0
     - ``COUNT``, cycles with the partition's wait flag set.

``irq_o`` is 1 while any bit of ``PENDING`` is set whose bit in
``IRQ_ENABLE`` is also set. When several errors are logged in one cycle,
each sets its pending bit and counts, and ``ERR_FIRST`` and ``ERR_INFO``
take the one with the lowest code. An error logged in the cycle of a clear
is kept.

A request belongs to the partition of its requester when it arrives.
``COMPLETIONS`` counts the partition's requests that finished, one per
request that took a request-buffer entry. ``WAIT`` adds, every cycle, the
number of request-buffer entries that the partition's requests hold, so
``WAIT`` / ``COMPLETIONS`` is the mean time a request waited for a tracker.
The decision that frees an entry is not seen at the ports. It comes after
the transaction ahead of the request on its line has finished and before
the request's first snoop, memory access, answer or I/O response. ``WAIT``
counts each entry from its arrival to that decision, each end a few cycles
late. Both are 48 bits and wrap. A request is counted when the home takes the
done report of its tracker, one report per cycle in round robin over the
trackers, so the count can trail the request's last message by up to
2 × ``TRACKERS`` cycles when many trackers finish together.

The stash counters count every stash request that reaches its decision
exactly once, in the partition the request belongs to. A write stash counts
once per line. ``STASH_PLACED`` counts an accepting answer to the offer and
``STASH_DECLINED`` a declining one. ``STASH_DROPPED`` counts a stash dropped
at its decision and a partial write stash whose memory read failed, neither
of which sends an offer. A stash whose target names no agent is logged as an
error and counted in none of them. The counters are 32 bits and wrap.

``BW_CTRL`` reads 0x0020_2000 after reset. The regulator counters count
whether or not the regulator is enabled. ``BW_READS`` and ``BW_WRITES``
step in the cycle a line is charged, or would be charged if the regulator
were enabled (see Memory bandwidth regulators, Token bucket), so they count
lines granted at the memory port's schedulers, not handshakes at AR and
AW. An Atomic's write is counted at the pick that paid it (see Memory
bandwidth regulators, Atomics). ``BW_WRITES`` can step by three in one
cycle. The counters are 32 bits
and wrap.

A change to a weight or cap applies from the next arbitration or grant
after the write. A map write takes effect as described under Request
credits, Partition charging, a write of the scrubber registers as described
under Filter scrubber, and a write of ``BW_CTRL`` as described under Memory
bandwidth regulators.


Errors
------

Every error is logged in the error log with a code and 28 bits of
information, and none stops the slice. The codes are those of ``rb_err_e``.

.. list-table::
   :header-rows: 1
   :widths: 6 18 40 36

   * - Code
     - Name
     - Cause and outcome
     - ``INFO``
   * - 1
     - ``ERR_ECC_CORRECTED``
     - A single-bit error in a filter way. The decision uses the corrected
       row, and the row is written back corrected even when the decision
       changes nothing. A scrub that finds it writes the corrected row back
       and changes nothing else.
     - [15:0] set, [23:16] way, [24] 1 when a scrub found it
   * - 2
     - ``ERR_ECC_FATAL``
     - An uncorrectable error in a filter way. The way is treated as invalid
       and rewritten. Coherence of that line is lost: agents that hold it are
       no longer snooped, and its next request is served as a miss. A scrub
       that finds it invalidates the way in the same way. Interrupt enabled
       at reset.
     - [15:0] set, [23:16] way, [24] 1 when a scrub found it
   * - 3
     - ``ERR_MEM_READ``
     - A memory read returned an error. The requester gets CompData with
       ``poison`` = 1, and an I/O read gets SLVERR on that line's beats. An
       Atomic whose read failed returns its CompData poisoned and does not
       write the line. A StashOnce's T gets its CompData poisoned. A
       partial write stash makes the plain masked write, and its burst
       gets OKAY.
     - [7:0] HTID of the reader
   * - 4
     - ``ERR_MEM_WRITE``
     - A memory write returned an error. Nothing else happens, and an I/O
       write that caused it has already had OKAY. Interrupt enabled at reset.
     - [7:0] HTID of the writer
   * - 5
     - ``ERR_CREDIT``
     - Credit overflow. The request or CreditReturn is dropped with no
       answer.
     - [7:0] agent
   * - 6
     - ``ERR_LINK_CREDIT``
     - A credit pulse beyond 16 on an output channel (ignored), or a flit
       from a sender with no credit (dropped).
     - [5:0] channels, one bit each
   * - 7
     - ``ERR_UNEXPECTED``
     - A response or data flit with an HTID of ``TRACKERS`` + ``BI_ENTRIES``
       or above, or one that no transaction waits for (CompAck, SnpResp,
       CopyBack, SnpRespData, AtomicData), or an opcode that is not valid
       inbound. It is dropped. A REQ flit with an opcode not valid on the mesh is
       treated as a misaddressed request but logged with this code.
     - [7:0] HTID, [15:8] agent, [18:16] opcode, [19] 1 for DAT, [20] 1
       for REQ
   * - 8
     - ``ERR_WRONG_SLICE``
     - A request whose PA[15:12] differs from ``slice_id_i``. It takes no
       entry, and the credit it spent goes back to R at once in a
       CreditGrant of the same type, which may be coalesced with other
       credits owed to R. A shared credit stays counted as R's unused
       credit. R gets a Comp with ``err`` = 1 and state I, and no CompAck
       follows.
     - [7:0] agent
   * - 9
     - ``ERR_BAD_ATOMIC``
     - An Atomic with ``atomic_op`` 7 or an offset that is not a multiple of
       its size. It is answered with Comp, ``err`` = 1 and state I, with no
       snoop, DataPull or memory change, and no CompAck follows. Its Comp may
       come at any time after arrival. It takes a request-buffer entry and
       counts in ``COMPLETIONS`` like any request.
     - [7:0] agent, [15:8] ``txn_id``
   * - 10
     - ``ERR_IO``
     - A refused I/O burst (see I/O ports).
     - [1:0] port, [4:2] reason, [15:8] AXI ID, [16] 1 for a write
   * - 11
     - ``ERR_BAD_STASH``
     - A stash target at or above ``AGENTS``. A StashOnce is handled as a
       misaddressed request. It takes no entry, its credit goes back at
       once, and R gets an error Comp. An I/O write burst is written
       without stashing (see I/O ports).
     - [7:0] agent or [1:0] port, [15:8] ``txn_id`` or AXI ID, [24:16]
       target, [27] 1 for an I/O burst

The channel bits of a link-credit error are bit 0 REQ, 1 RSP in, 2 DAT in,
3 SNP, 4 RSP out and 5 DAT out. An unexpected REQ flit logs its agent and
bit 20 only. I/O refusal reasons are 1 FIXED or reserved burst type, 2 a
4 KiB crossing, 3 size, 4 WRAP length or alignment, and 5 another slice's
address. Fields of ``INFO`` not listed are zero.

An ECC error is logged once per RAM read of a row, with the lowest failing
way, and an uncorrectable way takes precedence over a corrected one. The
rule is the same for every operation, request or scrub. Only the operation
that decoded the row as read from the RAM, and decided on it, logs the
error. An operation that decides on a newer row, forwarded from an older
operation or overlaid from the write queue, logs nothing, because that row
replaces the RAM row whole when it drains.

Checks run in this order at the REQ input: credit, then opcode, then slice,
then stash target. A request that fails one check is not checked further.


Performance test conditions
---------------------------

The target tests use a one-way mesh latency L = 4 cycles between any two
endpoints, slice and agents alike, and an agent turnaround t = 1 cycle from a
flit's arrival to the answer it causes. Memory latency is counted from the
AR handshake to RVALID. Throughput is counted over a window that starts
1,000 cycles after the first request and lasts at least 10,000 cycles,
except where the table gives the window.

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Target
     - Conditions
     - Required
   * - Filter-hit reads
     - ReadShared to random lines that already have a filter entry held by
       another agent, never two requests for one line in flight. Counted as
       requests crossing the REQ input per cycle, every one completed.
     - at least 0.9 per cycle
   * - Miss stream
     - ReadShared to lines in no cache and no filter entry, on lines that fit
       in the agents' caches and the filter, so nothing leaves a cache or the
       filter in the window. Memory answers after 120 cycles with no
       backpressure. Counted as CompData lines per cycle.
     - at least 0.8 lines per cycle
   * - Hot line
     - All 32 agents send ReadUnique to one line for 20,000 cycles. An agent
       sends its next ReadUnique t cycles after the line is snooped away from
       it, so each agent always has one request waiting or in service.
     - completions in arrival order, and each agent's count within 5% of
       the mean
   * - Partitions
     - Partition A has 24 agents streaming misses, partition B has 8 agents,
       weights 3 and 1, caps at reset. B's weighted share is one quarter of
       the lines completed for A and B together in the window. Run with B's
       demand below and above that share.
     - B's lines at least 90% of the smaller of its demand and its share

A sustained stream in which every miss also evicts a line costs two messages
per line on one channel, so it is limited to 0.5 lines per cycle. An agent's
WriteBack or Evict is a second request on the REQ channel and in the
pipeline, which takes one request per cycle. A back-invalidation adds the
victim holder's SnpResp to the requester's CompAck on the inbound RSP
channel. The miss-stream target does not apply to such a stream.

The filter-hit target must also be met with the scrubber enabled at an
``INTERVAL`` of 16.

The target tests run with every regulator disabled, as after reset.

Stashing has no throughput target. Its RSP flits per stash are listed under
Transactions, Stashes.
