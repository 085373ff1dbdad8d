// Request ingress: mesh and I/O request sinks, request credits and credit grants.

`include "rb_assert.svh"

module rb_ingress
  import rb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               sweep_done_i,

    // MESH REQ
    input  logic         req_valid_i,
    input  rb_req_flit_t req_flit_i,
    output logic         req_lcrd_o,

    // I/O PORT REQUESTS
    input  logic    [IO_PORTS-1:0] io_req_valid_i,
    input  logic    [IO_PORTS-1:0] io_req_next_i,   // a second request waits behind io_req_i
    input  rb_req_t [IO_PORTS-1:0] io_req_i,
    output logic    [IO_PORTS-1:0] io_req_ready_o,

    // REGISTERS
    input logic [    AGENTS-1:0][PART_W-1:0] agent_part_i,
    input logic [  IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input logic [PARTITIONS-1:0][ CAP_W-1:0] part_cap_i,

    // REGULATORS
    input logic [PARTITIONS-1:0] bw_wait_i,
    input logic [PARTITIONS-1:0] bw_open_i,

    // REQUEST BUFFER
    output logic                  alloc_valid_o,
    output rb_req_t               alloc_req_o,
    output logic    [ PART_W-1:0] alloc_part_o,
    output logic                  alloc_shared_o,
    input  logic                  release_valid_i,
    input  logic                  release_shared_i,
    input  logic    [ PART_W-1:0] release_part_i,
    input  logic                  release_io_i,
    input  logic    [AGENT_W-1:0] release_src_i,

    // CREDIT GRANTS AND ERROR COMPS
    output logic         ing_rsp_valid_o,
    output rb_rsp_flit_t ing_rsp_o,
    input  logic         ing_rsp_ready_i,

    output logic    err_valid_o,
    output rb_err_t err_o,
    output logic    link_err_valid_o,  // REQ flits sent without a link credit
    output rb_err_t link_err_o
);

  localparam int SOURCES = IO_PORTS + 1;  // mesh REQ is source 0
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int LINK_W = $clog2(LINK_CREDITS + 1);
  localparam logic [27:0] LINK_ERR_REQ = 28'd1;  // channel bit of REQ in a link-credit error
  localparam int ERRQ_DEPTH = 4;
  localparam logic [COUNT_W-1:0] UNUSED_MAX = '1;  // shared credits an agent may hold

  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn_id;
  } err_comp_t;

  // REGISTERED STATE
  logic                                        sweep_seen_q;
  logic         [  LINK_W-1:0]                 lcrd_owed_q;
  logic                                        lcrd_q;
  logic         [  LINK_W-1:0]                 lcrd_held_q;  // link credits the mesh holds
  logic                                        lcrd_none_q;
  logic         [  AGENTS-1:0]                 demand_q;
  logic         [  AGENTS-1:0][   COUNT_W-1:0] unused_q;
  logic         [  AGENTS-1:0][RESERVED_W-1:0] reserved_used_q;
  logic         [  AGENTS-1:0][   COUNT_W-1:0] grant_reserved_q;
  logic         [  AGENTS-1:0][   COUNT_W-1:0] grant_shared_q;
  logic         [IO_PORTS-1:0][ IO_HELD_W-1:0] io_credit_q;
  logic         [SOURCE_W-1:0]                 source_ptr_q;
  logic                                        rsp_valid_q;
  rb_rsp_flit_t                                rsp_q;
  logic                                        err_valid_q;
  rb_err_t                                     err_q;
  logic                                        link_err_valid_q;
  logic                                        alloc_valid_q;
  rb_req_t                                     alloc_req_q;
  logic         [  PART_W-1:0]                 alloc_part_q;
  logic                                        alloc_shared_q;

  // LINK BUFFER
  // A flit is judged by the credits the mesh holds rather than by the buffer's
  // fill, because a flit sent without a credit may still find room.
  logic                                        link_head_valid;
  rb_req_flit_t                                link_head;
  logic                                        link_push;
  logic                                        link_pop;
  logic                                        link_overflow;
  logic         [  LINK_W-1:0]                 link_count;
  logic         [  LINK_W-1:0]                 lcrd_held_next;

  assign link_push = req_valid_i && !lcrd_none_q;
  assign link_overflow = req_valid_i && lcrd_none_q;
  assign lcrd_held_next = lcrd_held_q + LINK_W'(lcrd_q) - LINK_W'(link_push);

  rb_ram_fifo #(
      .DEPTH(LINK_CREDITS),
      .WIDTH($bits(rb_req_flit_t))
  ) u_link (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (link_push),
      .push_data_i (req_flit_i),
      .full_o      (),
      .pop_i       (link_pop),
      .head_valid_o(link_head_valid),
      .head_o      (link_head),
      .count_o     (link_count)
  );

  // ERROR COMP QUEUE
  logic      errq_full;
  logic      errq_valid;
  err_comp_t errq_head;
  logic      errq_push;
  err_comp_t errq_push_data;
  logic      errq_pop;

  rb_ram_fifo #(
      .DEPTH(ERRQ_DEPTH),
      .WIDTH($bits(err_comp_t))
  ) u_errq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (errq_push),
      .push_data_i (errq_push_data),
      .full_o      (errq_full),
      .pop_i       (errq_pop),
      .head_valid_o(errq_valid),
      .head_o      (errq_head),
      .count_o     ()
  );

  // SHARED POOL AND PARTITION CHARGES
  logic [REQUESTERS-1:0][PART_W-1:0] part_map;
  logic                              move_valid;
  logic [     REQ_W-1:0]             move_idx;
  logic                              pool_open;
  logic [PARTITIONS-1:0]             part_open;
  logic                              grant_valid;
  logic [REQUESTERS-1:0]             grant_onehot;
  logic                              mesh_return_take;

  rb_ingress_charges u_charges (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .agent_part_i    (agent_part_i),
      .io_part_i       (io_part_i),
      .part_cap_i      (part_cap_i),
      .part_o          (part_map),
      .move_valid_o    (move_valid),
      .move_idx_o      (move_idx),
      .unused_i        (unused_q),
      .io_credit_i     (io_credit_q),
      .grant_valid_i   (grant_valid),
      .grant_i         (grant_onehot),
      .pool_open_o     (pool_open),
      .part_open_o     (part_open),
      .return_valid_i  (mesh_return_take),
      .return_src_i    (link_head.src),
      .return_count_i  (link_head.count),
      .release_valid_i (release_valid_i),
      .release_shared_i(release_shared_i),
      .release_part_i  (release_part_i)
  );

  // SOURCE SELECTION
  logic [ SOURCES-1:0] source_req;
  logic                source_any;
  logic [SOURCE_W-1:0] source_sel;

  always_comb begin
    logic                found_high;
    logic [SOURCE_W-1:0] pick_low;
    logic [SOURCE_W-1:0] pick_high;
    source_req[0] = sweep_seen_q && link_head_valid && !errq_full &&
        !(move_valid && move_idx == REQ_W'(link_head.src));
    for (int i = 0; i < IO_PORTS; i++) begin
      source_req[1+i] = io_req_valid_i[i] && (io_credit_q[i] != '0) &&
          !(move_valid && move_idx == REQ_W'(AGENTS + i));
    end
    found_high = 1'b0;
    pick_low   = '0;
    pick_high  = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (source_req[s]) begin
        pick_low = SOURCE_W'(s);
        if (SOURCE_W'(s) >= source_ptr_q) begin
          pick_high  = SOURCE_W'(s);
          found_high = 1'b1;
        end
      end
    end
    source_any = |source_req;
    source_sel = found_high ? pick_high : pick_low;
  end

  // MESH FLIT CHECKS
  logic                   take_mesh;
  logic [   IO_PORTS-1:0] take_io;
  logic [    AGENT_W-1:0] mesh_src;
  logic                   mesh_return;
  logic                   mesh_bad_op;
  logic [    COUNT_W-1:0] mesh_held_shared;
  logic                   mesh_has_credit;
  logic                   mesh_return_ok;
  logic                   mesh_wrong_slice;
  logic                   mesh_stash;
  logic [STASH_TGT_W-1:0] mesh_stash_tgt;
  logic                   mesh_bad_stash;
  logic                   mesh_flit_bad;
  logic                   mesh_no_credit;  // credit overflow, flit dropped
  logic                   mesh_refused;  // credit given back with an error Comp
  logic                   mesh_accept;

  assign take_mesh = source_any && (source_sel == '0);
  assign mesh_src = link_head.src;
  assign mesh_return = (link_head.opcode == REQ_CREDIT_RETURN);
  assign mesh_stash = is_stash_once(link_head.opcode);
  assign mesh_bad_op = !mesh_return && (link_head.opcode > REQ_ATOMIC) && !mesh_stash;
  // Credits still waiting in a grant are not yet the agent's to spend.
  assign mesh_held_shared = unused_q[mesh_src] - grant_shared_q[mesh_src];
  assign mesh_has_credit = link_head.shared_credit ? (mesh_held_shared != '0) :
      ((COUNT_W'(reserved_used_q[mesh_src]) + grant_reserved_q[mesh_src]) <
       COUNT_W'(RESERVED_CREDITS));
  assign mesh_return_ok = (link_head.count != '0) && (link_head.count <= mesh_held_shared);
  assign mesh_wrong_slice = slice_of(link_head.addr) != slice_id_i;

  // The target is compared in parallel with the other checks, so only the
  // error code follows the check order.
  assign mesh_stash_tgt = req_stash_tgt(link_head);
  assign mesh_bad_stash = mesh_stash && (mesh_stash_tgt >= STASH_TGT_W'(AGENTS));
  assign mesh_flit_bad = mesh_bad_op || mesh_wrong_slice || mesh_bad_stash;

  assign mesh_no_credit = take_mesh && (mesh_return ? !mesh_return_ok : !mesh_has_credit);
  assign mesh_refused = take_mesh && !mesh_return && mesh_has_credit && mesh_flit_bad;
  assign mesh_accept = take_mesh && !mesh_return && mesh_has_credit && !mesh_flit_bad;
  assign mesh_return_take = take_mesh && mesh_return && mesh_return_ok;

  assign link_pop = take_mesh;

  always_comb begin
    for (int i = 0; i < IO_PORTS; i++) begin
      take_io[i] = source_any && (source_sel == SOURCE_W'(1 + i));
    end
  end

  assign io_req_ready_o = take_io;

  assign errq_push = mesh_refused;
  assign errq_push_data = '{agent: mesh_src, txn_id: link_head.txn_id};

  // SHARED CREDIT GRANTS
  // One shared credit per cycle, round robin over every requester with demand,
  // while the pool has room and the requester's partition is under its cap.
  // A partition's agents also need its wait flag clear and its gate open, and
  // its I/O ports the wait flag alone, because they have no reserved credits.
  logic [REQUESTERS-1:0] grant_req;
  logic [  IO_PORTS-1:0] io_want;
  logic [PARTITIONS-1:0] agent_open;
  logic [PARTITIONS-1:0] io_open;

  assign agent_open = part_open & ~bw_wait_i & bw_open_i;
  assign io_open    = part_open & ~bw_wait_i;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      grant_req[a] = demand_q[a] && (unused_q[a] != UNUSED_MAX) && agent_open[part_map[a]];
    end
    // A port asks for a credit for each of its first two queued requests. A
    // grant reaches io_credit_q a cycle after the pick, and with one credit
    // per port the port could send only every other cycle.
    for (int i = 0; i < IO_PORTS; i++) begin
      io_want[i] = (io_credit_q[i] == IO_HELD_W'(0)) ? io_req_valid_i[i] :
          (io_credit_q[i] == IO_HELD_W'(1)) && io_req_next_i[i];
      grant_req[AGENTS+i] = io_want[i] && io_open[part_map[AGENTS+i]];
    end
    if (move_valid) begin
      grant_req[move_idx] = 1'b0;
    end
    if (!sweep_seen_q || !pool_open) begin
      grant_req = '0;
    end
  end

  rb_rr_arb #(
      .N(REQUESTERS)
  ) u_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (grant_req),
      .advance_i(1'b1),
      .valid_o  (grant_valid),
      .grant_o  (grant_onehot),
      .idx_o    ()
  );

  // RSP OUT SELECTION
  // Error Comps go first. Grants for one agent coalesce, and a flit carries
  // every credit of one type that is waiting for that agent.
  logic               rsp_load;
  logic [ AGENTS-1:0] grant_waiting;
  logic [ AGENTS-1:0] reserved_waiting;
  logic               grant_any;
  logic [ AGENTS-1:0] grant_agent_onehot;
  logic [AGENT_W-1:0] grant_agent;
  logic [ AGENTS-1:0] send_reserved;
  logic [ AGENTS-1:0] send_shared;
  logic               reserved_pick;
  logic [COUNT_W-1:0] grant_count;

  assign rsp_load = !rsp_valid_q || ing_rsp_ready_i;
  assign errq_pop = rsp_load && errq_valid;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      reserved_waiting[a] = grant_reserved_q[a] != '0;
      grant_waiting[a] = reserved_waiting[a] || (grant_shared_q[a] != '0);
    end
  end

  rb_rr_arb #(
      .N(AGENTS)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (grant_waiting),
      .advance_i(rsp_load && !errq_valid),
      .valid_o  (grant_any),
      .grant_o  (grant_agent_onehot),
      .idx_o    (grant_agent)
  );

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      send_reserved[a] = rsp_load && !errq_valid && grant_agent_onehot[a] && reserved_waiting[a];
      send_shared[a]   = rsp_load && !errq_valid && grant_agent_onehot[a] && !reserved_waiting[a];
    end
  end

  // The flit's type and count come from the pick alone, so the ready input
  // only enables the register.
  always_comb begin
    reserved_pick = 1'b0;
    grant_count   = '0;
    for (int a = 0; a < AGENTS; a++) begin
      reserved_pick = reserved_pick || (grant_agent_onehot[a] && reserved_waiting[a]);
      grant_count = grant_count | (!grant_agent_onehot[a] ? '0 :
          reserved_waiting[a] ? grant_reserved_q[a] : grant_shared_q[a]);
    end
  end

  // PER-AGENT CREDIT STATE
  logic [AGENTS-1:0][   COUNT_W-1:0] unused_d;
  logic [AGENTS-1:0][RESERVED_W-1:0] reserved_used_d;
  logic [AGENTS-1:0][   COUNT_W-1:0] grant_reserved_d;
  logic [AGENTS-1:0][   COUNT_W-1:0] grant_shared_d;
  logic [AGENTS-1:0]                 demand_d;
  logic                              sweep_rise;

  assign sweep_rise = sweep_done_i && !sweep_seen_q;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      logic               is_mesh;
      logic               is_grant;
      logic               is_release;
      logic               shared_refund;
      logic [COUNT_W-1:0] unused_taken;
      logic [COUNT_W-1:0] unused_less;
      logic [COUNT_W-1:0] unused_more;
      logic [COUNT_W-1:0] shared_kept;
      logic [COUNT_W-1:0] shared_base;
      logic [COUNT_W-1:0] shared_more;
      is_mesh = take_mesh && (mesh_src == AGENT_W'(a));
      is_grant = grant_onehot[a];
      is_release = release_valid_i && !release_io_i && !release_shared_i &&
          (release_src_i == AGENT_W'(a));

      // The grant pick arrives last, so it only selects between two sums, here
      // and for the credits waiting to be sent.
      unused_taken = '0;
      if (is_mesh && mesh_accept && link_head.shared_credit) begin
        unused_taken = COUNT_W'(1);
      end
      if (is_mesh && mesh_return_take) begin
        unused_taken = link_head.count;
      end
      unused_less = unused_q[a] - unused_taken;
      unused_more = (unused_q[a] + 1'b1) - unused_taken;
      unused_d[a] = is_grant ? unused_more : unused_less;

      reserved_used_d[a] = reserved_used_q[a];
      if (is_mesh && mesh_accept && !link_head.shared_credit) begin
        reserved_used_d[a] = reserved_used_d[a] + 1'b1;
      end
      if (is_release) begin
        reserved_used_d[a] = reserved_used_d[a] - 1'b1;
      end

      grant_reserved_d[a] = grant_reserved_q[a];
      if (send_reserved[a]) begin
        grant_reserved_d[a] = '0;
      end
      if (sweep_rise) begin
        grant_reserved_d[a] = COUNT_W'(RESERVED_CREDITS);
      end
      if (is_release) begin
        grant_reserved_d[a] = grant_reserved_d[a] + 1'b1;
      end
      if (is_mesh && mesh_refused && !link_head.shared_credit) begin
        grant_reserved_d[a] = grant_reserved_d[a] + 1'b1;
      end

      shared_refund = is_mesh && mesh_refused && link_head.shared_credit;
      shared_kept = send_shared[a] ? '0 : grant_shared_q[a];
      shared_base = shared_kept + COUNT_W'(shared_refund);
      shared_more = shared_kept + COUNT_W'(shared_refund) + COUNT_W'(1);
      grant_shared_d[a] = is_grant ? shared_more : shared_base;

      // A CreditReturn that is ignored as a whole leaves the demand flag alone
      demand_d[a] = demand_q[a];
      if (is_mesh && !mesh_return) begin
        demand_d[a] = link_head.demand;
      end else if (is_mesh && mesh_return_take) begin
        demand_d[a] = 1'b0;
      end
    end
  end

  // PARTITION OF THE MESH REQUEST
  logic [PART_W-1:0] mesh_part;

  assign mesh_part = part_map[mesh_src];

  // REQUEST RECORD FOR THE BUFFER
  rb_req_t              mesh_req;
  rb_req_t              io_req_sel;
  logic    [PART_W-1:0] io_part_sel;

  always_comb begin
    mesh_req             = '0;
    mesh_req.op          = link_head.opcode;
    mesh_req.io          = 1'b0;
    mesh_req.src         = link_head.src;
    mesh_req.txn_id      = link_head.txn_id;
    mesh_req.line        = line_of(link_head.addr);
    mesh_req.offset      = link_head.addr[OFFSET_W-1:0];
    mesh_req.atomic_op   = link_head.atomic_op;
    mesh_req.atomic_size = link_head.atomic_size;
    mesh_req.stash_tgt   = mesh_stash ? mesh_stash_tgt[AGENT_W-1:0] : '0;

    io_req_sel           = io_req_i[0];
    io_part_sel          = part_map[AGENTS];
    for (int i = 0; i < IO_PORTS; i++) begin
      if (take_io[i]) begin
        io_req_sel  = io_req_i[i];
        io_part_sel = part_map[AGENTS+i];
      end
    end
    io_req_sel.io  = 1'b1;
    io_req_sel.src = AGENT_W'(IO_W'(source_sel - 1'b1));
  end

  // ERRORS
  logic           new_err_valid;
  rb_err_t        new_err;
  logic    [27:0] unexpected_info;
  logic    [27:0] bad_stash_info;

  assign unexpected_info = {7'd0, 1'b1, 4'd0, 8'(mesh_src), 8'd0};
  assign bad_stash_info  = {3'd0, mesh_stash_tgt, link_head.txn_id, 8'(mesh_src)};

  always_comb begin
    new_err_valid = 1'b0;
    new_err       = '{code: ERR_NONE, info: '0};
    if (mesh_no_credit) begin
      new_err_valid = 1'b1;
      new_err       = '{code: ERR_CREDIT, info: 28'(mesh_src)};
    end else if (mesh_refused && mesh_bad_op) begin
      new_err_valid = 1'b1;
      new_err       = '{code: ERR_UNEXPECTED, info: unexpected_info};
    end else if (mesh_refused && mesh_wrong_slice) begin
      new_err_valid = 1'b1;
      new_err       = '{code: ERR_WRONG_SLICE, info: 28'(mesh_src)};
    end else if (mesh_refused) begin
      new_err_valid = 1'b1;
      new_err       = '{code: ERR_BAD_STASH, info: bad_stash_info};
    end
  end

  // SEQUENTIAL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_seen_q     <= 1'b0;
      lcrd_owed_q      <= '0;
      lcrd_q           <= 1'b0;
      lcrd_held_q      <= '0;
      lcrd_none_q      <= 1'b1;
      demand_q         <= '0;
      unused_q         <= '0;
      reserved_used_q  <= '0;
      grant_reserved_q <= '0;
      grant_shared_q   <= '0;
      io_credit_q      <= '0;
      source_ptr_q     <= '0;
      rsp_valid_q      <= 1'b0;
      rsp_q            <= '0;
      err_valid_q      <= 1'b0;
      err_q            <= '0;
      link_err_valid_q <= 1'b0;
      alloc_valid_q    <= 1'b0;
      alloc_req_q      <= '0;
      alloc_part_q     <= '0;
      alloc_shared_q   <= 1'b0;
    end else begin
      sweep_seen_q <= sweep_seen_q || sweep_done_i;

      // link credits: all of them once the sweep ends, then one per flit taken
      if (sweep_rise) begin
        lcrd_owed_q <= LINK_W'(LINK_CREDITS);
        lcrd_q      <= 1'b0;
      end else begin
        lcrd_owed_q <= lcrd_owed_q - LINK_W'(lcrd_owed_q != '0) + LINK_W'(link_pop);
        lcrd_q      <= (lcrd_owed_q != '0);
      end

      // credits the mesh holds, and a flag for the next flit's check
      lcrd_held_q      <= lcrd_held_next;
      lcrd_none_q      <= (lcrd_held_next == '0);

      demand_q         <= demand_d;
      unused_q         <= unused_d;
      reserved_used_q  <= reserved_used_d;
      grant_reserved_q <= grant_reserved_d;
      grant_shared_q   <= grant_shared_d;

      for (int i = 0; i < IO_PORTS; i++) begin
        io_credit_q[i] <= io_credit_q[i] - IO_HELD_W'(take_io[i]) +
            IO_HELD_W'(grant_onehot[AGENTS+i]);
      end

      if (source_any) begin
        source_ptr_q <= (source_sel == SOURCE_W'(SOURCES - 1)) ? '0 : source_sel + 1'b1;
      end

      // RSP out register
      if (rsp_load) begin
        rsp_valid_q <= errq_valid || grant_any;
        if (errq_valid) begin
          rsp_q        <= '0;
          rsp_q.opcode <= RSP_COMP;
          rsp_q.agent  <= errq_head.agent;
          rsp_q.txn_id <= errq_head.txn_id;
          rsp_q.state  <= ST_I;
          rsp_q.err    <= 1'b1;
        end else if (grant_any) begin
          rsp_q               <= '0;
          rsp_q.opcode        <= RSP_CREDIT_GRANT;
          rsp_q.agent         <= grant_agent;
          rsp_q.shared_credit <= !reserved_pick;
          rsp_q.count         <= grant_count;
        end
      end

      // error log
      err_valid_q <= new_err_valid;
      if (new_err_valid) begin
        err_q <= new_err;
      end
      link_err_valid_q <= link_overflow;

      // I1 register towards the buffer
      alloc_valid_q <= mesh_accept || (|take_io);
      if (mesh_accept) begin
        alloc_req_q    <= mesh_req;
        alloc_part_q   <= mesh_part;
        alloc_shared_q <= link_head.shared_credit;
      end else if (|take_io) begin
        alloc_req_q    <= io_req_sel;
        alloc_part_q   <= io_part_sel;
        alloc_shared_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign req_lcrd_o       = lcrd_q;
  assign alloc_valid_o    = alloc_valid_q;
  assign alloc_req_o      = alloc_req_q;
  assign alloc_part_o     = alloc_part_q;
  assign alloc_shared_o   = alloc_shared_q;
  assign ing_rsp_valid_o  = rsp_valid_q;
  assign ing_rsp_o        = rsp_q;
  assign err_valid_o      = err_valid_q;
  assign err_o            = err_q;
  assign link_err_valid_o = link_err_valid_q;
  assign link_err_o       = '{code: ERR_LINK_CREDIT, info: LINK_ERR_REQ};

  // CHECKS
`ifndef SYNTHESIS
  logic reserved_in_range;
  logic io_credits_backed;

  always_comb begin
    io_credits_backed = 1'b1;
    for (int i = 0; i < IO_PORTS; i++) begin
      if (io_credit_q[i] > IO_HELD_W'(io_req_valid_i[i]) + IO_HELD_W'(io_req_next_i[i])) begin
        io_credits_backed = 1'b0;
      end
    end
    reserved_in_range = 1'b1;
    for (int a = 0; a < AGENTS; a++) begin
      if (reserved_used_q[a] > RESERVED_W'(RESERVED_CREDITS)) begin
        reserved_in_range = 1'b0;
      end
      if ((grant_reserved_q[a] + COUNT_W'(reserved_used_q[a])) > COUNT_W'(RESERVED_CREDITS)) begin
        reserved_in_range = 1'b0;
      end
      if (grant_shared_q[a] > unused_q[a]) begin
        reserved_in_range = 1'b0;
      end
    end
  end

  `RB_ASSERT(AgentCreditsInRange, reserved_in_range)
  `RB_ASSERT_IMPL(NoGrantBeforeSweep, !sweep_seen_q, !grant_valid && !rsp_valid_q)
  `RB_ASSERT_IMPL(NoIoReadyBeforeSweep, !sweep_seen_q, io_req_ready_o == '0)
  `RB_ASSERT_IMPL(NoLinkCreditBeforeSweep, !sweep_seen_q,
                  lcrd_owed_q == '0 && !lcrd_q && lcrd_held_q == '0 && link_count == '0)
  `RB_ASSERT_IMPL(
      LinkCreditsConserved, sweep_seen_q,
      32'(lcrd_held_q) + 32'(lcrd_q) + 32'(link_count) + 32'(lcrd_owed_q) == LINK_CREDITS)
  `RB_ASSERT(LinkCreditFlagMatches, lcrd_none_q == (lcrd_held_q == '0))
  `RB_ASSERT_IMPL(PushNeedsLinkCredit, link_push, lcrd_held_q != '0)
  `RB_ASSERT(IoCreditsBacked, io_credits_backed)
  `RB_ASSERT(OneSourcePerCycle, $onehot0({take_mesh, take_io}))

  // REGULATOR STOP
  logic [REQUESTERS-1:0] throttled;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      throttled[a] = bw_wait_i[part_map[a]] || !bw_open_i[part_map[a]];
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      throttled[AGENTS+i] = bw_wait_i[part_map[AGENTS+i]];
    end
  end

  `RB_ASSERT_IMPL(NoSharedGrantWhileThrottled, grant_valid, (grant_onehot & throttled) == '0)
`endif
  `RB_ASSERT_KNOWN(RegulatorFlagsKnown, {bw_wait_i, bw_open_i})
  for (genvar i = 0; i < IO_PORTS; i++) begin : g_io_checks
    `RB_ASSERT_HANDSHAKE(IoRequestHeld, io_req_valid_i[i], io_req_ready_o[i], io_req_i[i])
    `RB_ASSERT_IMPL(IoNextBehindValid, io_req_next_i[i], io_req_valid_i[i])
    `RB_ASSERT_NEXT(IoNextHeld, io_req_next_i[i] && !io_req_ready_o[i], io_req_next_i[i])
    `RB_ASSERT_NEXT(IoNextBecomesHead, io_req_next_i[i], io_req_valid_i[i])
  end
  `RB_ASSERT_HANDSHAKE(RspOutHeld, ing_rsp_valid_o, ing_rsp_ready_i, ing_rsp_o)
  `RB_ASSERT_KNOWN(LcrdKnown, req_lcrd_o)
  `RB_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `RB_ASSERT_KNOWN(RspValidKnown, ing_rsp_valid_o)
  `RB_ASSERT_KNOWN(ErrValidKnown, err_valid_o)
  `RB_ASSERT_NEXT(LinkErrorLogged, link_overflow, link_err_valid_o)
  `RB_ASSERT_IMPL(RspKnown, ing_rsp_valid_o, !$isunknown(ing_rsp_o))
  `RB_ASSERT_IMPL(AllocKnown, alloc_valid_o, !$isunknown(alloc_req_o))

  // CREDIT CONSERVATION
  // Credits are counted here as the agents see them. A credit is out from
  // the cycle its CreditGrant is sent until a flit spends it, and for each
  // agent the reserved entries in use, the credits owed, in the RSP out
  // register and out make four. The counts may wrap where an agent spends a
  // credit still in flight, which the equations allow.
`ifndef SYNTHESIS
  logic [AGENTS-1:0][TALLY_W-1:0] reserved_out_q;
  logic [AGENTS-1:0][TALLY_W-1:0] shared_out_q;
  logic [AGENTS-1:0][TALLY_W-1:0] reserved_out_d;
  logic [AGENTS-1:0][TALLY_W-1:0] shared_out_d;
  logic                           rsp_grant_sent;
  logic [AGENTS-1:0][TALLY_W-1:0] reserved_total;
  logic [AGENTS-1:0][TALLY_W-1:0] shared_total;

  assign rsp_grant_sent = rsp_valid_q && ing_rsp_ready_i && (rsp_q.opcode == RSP_CREDIT_GRANT);

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      reserved_out_d[a] = reserved_out_q[a];
      shared_out_d[a]   = shared_out_q[a];
      if (rsp_grant_sent && (rsp_q.agent == AGENT_W'(a))) begin
        if (rsp_q.shared_credit) begin
          shared_out_d[a] = shared_out_d[a] + TALLY_W'(rsp_q.count);
        end else begin
          reserved_out_d[a] = reserved_out_d[a] + TALLY_W'(rsp_q.count);
        end
      end
      if (take_mesh && (mesh_src == AGENT_W'(a))) begin
        if (mesh_return_take) begin
          shared_out_d[a] = shared_out_d[a] - TALLY_W'(link_head.count);
        end else if (!mesh_return && mesh_has_credit) begin
          if (link_head.shared_credit) begin
            shared_out_d[a] = shared_out_d[a] - 1'b1;
          end else begin
            reserved_out_d[a] = reserved_out_d[a] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_out_q <= '0;
      shared_out_q   <= '0;
    end else begin
      reserved_out_q <= reserved_out_d;
      shared_out_q   <= shared_out_d;
    end
  end

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      logic [TALLY_W-1:0] in_rsp;
      in_rsp = (rsp_valid_q && (rsp_q.opcode == RSP_CREDIT_GRANT) && (rsp_q.agent == AGENT_W'(a))) ?
          TALLY_W'(rsp_q.count) : '0;
      reserved_total[a] = TALLY_W'(reserved_used_q[a]) + TALLY_W'(grant_reserved_q[a]) +
          reserved_out_q[a] + (rsp_q.shared_credit ? '0 : in_rsp);
      shared_total[a] = TALLY_W'(grant_shared_q[a]) + shared_out_q[a] +
          (rsp_q.shared_credit ? in_rsp : '0);
    end
  end

  for (genvar a = 0; a < AGENTS; a++) begin : g_credit_checks
    `RB_ASSERT(ReservedConserved,
               !sweep_seen_q || (reserved_total[a] == TALLY_W'(RESERVED_CREDITS)))
    `RB_ASSERT(SharedConserved, TALLY_W'(unused_q[a]) == shared_total[a])
  end

  // SPENT SHARED CREDITS
  // A shared credit that leaves a requester's unused count other than by a
  // CreditReturn is spent, and the I1 register holds its entry in the next
  // cycle, charged to the requester's partition. The charges unit counts
  // spends the same way from its own inputs, so the two checks together
  // hold every charge to its members' unused credits and their entries.
  logic [REQUESTERS-1:0][TALLY_W-1:0] unused_kept_q;  // unused count without a spend
  logic [PARTITIONS-1:0][TALLY_W-1:0] spent_in;
  logic [PARTITIONS-1:0][TALLY_W-1:0] entry_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_kept_q <= '0;
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        unused_kept_q[a] <= TALLY_W'(unused_q[a]) + TALLY_W'(grant_onehot[a]) -
            ((mesh_return_take && (mesh_src == AGENT_W'(a))) ? TALLY_W'(link_head.count) : '0);
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        unused_kept_q[AGENTS+i] <= TALLY_W'(io_credit_q[i]) + TALLY_W'(grant_onehot[AGENTS+i]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      spent_in[p] = '0;
      entry_in[p] = TALLY_W'(alloc_valid_q && alloc_shared_q && (alloc_part_q == PART_W'(p)));
      for (int a = 0; a < AGENTS; a++) begin
        if (part_map[a] == PART_W'(p)) begin
          spent_in[p] = spent_in[p] + unused_kept_q[a] - TALLY_W'(unused_q[a]);
        end
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        if (part_map[AGENTS+i] == PART_W'(p)) begin
          spent_in[p] = spent_in[p] + unused_kept_q[AGENTS+i] - TALLY_W'(io_credit_q[i]);
        end
      end
    end
  end

  `RB_ASSERT(SpendBecomesEntry, spent_in == entry_in)
`endif

endmodule
