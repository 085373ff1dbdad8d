// Inbound messages judged against what the trackers wait for, and the errors they report.
module rb_trk_check
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // inbound mesh events
    input  logic         rsp_take_i,       // the snoop engine takes rsp_ev_i
    input  logic         rsp_ev_valid_i,
    // Only the opcode, agent and HTID of each event are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_rsp_flit_t rsp_ev_i,
    input  logic         dat_hdr_valid_i,
    input  rb_dat_hdr_t  dat_hdr_i,
    input  logic         dat_ev_valid_i,
    input  rb_dat_hdr_t  dat_ev_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         dat_accept_o,

    // tracker records
    input logic [TRACKERS-1:0] wait_ack_i,  // the requester's CompAck
    input logic [TRACKERS-1:0] wait_tgt_ack_i,  // the stash target's CompAck
    input logic [TRACKERS-1:0] wait_copy_back_i,
    input logic [TRACKERS-1:0] wait_operand_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_req_t [TRACKERS-1:0] req_i,  // record bus, only the requester and stash fields read
    /* verilator lint_on UNUSEDSIGNAL */

    // commits
    input logic commit_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, only the plan and request read
    /* verilator lint_on UNUSEDSIGNAL */

    // error log
    output logic err_valid_o,
    output rb_err_t err_o,
    output logic bad_atomic_valid_o,
    output rb_err_t bad_atomic_o
);

  function automatic logic in_trackers(logic [HTID_W-1:0] htid);
    return htid < HTID_W'(TRACKERS);
  endfunction

  // Callers check the range first, so the top bit of an HTID is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRACKER_W-1:0] slot_of(logic [HTID_W-1:0] htid);
    return htid[TRACKER_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // UNEXPECTED MESSAGES
  // A DAT flit is judged on its header, a cycle before its event, so a CopyBack or AtomicData
  // whose event is in this cycle no longer counts as awaited.
  logic    rsp_expected;
  logic    copy_back_now;
  logic    operand_now;
  logic    copy_back_accept;
  logic    operand_accept;
  logic    ack_waited;
  /* verilator lint_off UNUSEDSIGNAL */
  rb_req_t ack_req;  // only the requester and stash fields read
  /* verilator lint_on UNUSEDSIGNAL */
  rb_err_t rsp_err;

  // A stash owes R and T one CompAck each, and each is matched against its own sender. An I/O
  // requester sends none.
  assign ack_req = req_i[slot_of(rsp_ev_i.htid)];
  always_comb begin
    if (is_stash(ack_req.op)) begin
      ack_waited = (wait_ack_i[slot_of(rsp_ev_i.htid)] && !ack_req.io &&
                    rsp_ev_i.agent == ack_req.src) ||
          (wait_tgt_ack_i[slot_of(rsp_ev_i.htid)] && rsp_ev_i.agent == ack_req.stash_tgt);
    end else begin
      ack_waited = wait_ack_i[slot_of(rsp_ev_i.htid)];
    end
  end

  assign rsp_expected = rsp_take_i || (rsp_ev_i.opcode == RSP_COMP_ACK && in_trackers(
      rsp_ev_i.htid
  ) && ack_waited);

  assign copy_back_now = dat_ev_valid_i && dat_ev_i.opcode == DAT_COPY_BACK
                      && dat_ev_i.htid == dat_hdr_i.htid;
  assign operand_now = dat_ev_valid_i && dat_ev_i.opcode == DAT_ATOMIC_DATA
                    && dat_ev_i.htid == dat_hdr_i.htid;
  assign copy_back_accept = dat_hdr_i.opcode == DAT_COPY_BACK && wait_copy_back_i[slot_of(
      dat_hdr_i.htid
  )] && !copy_back_now;
  // Only the requester that was pulled may fill the slot.
  assign operand_accept = dat_hdr_i.opcode == DAT_ATOMIC_DATA && wait_operand_i[slot_of(
      dat_hdr_i.htid
  )] && req_i[slot_of(
      dat_hdr_i.htid
  )].src == dat_hdr_i.agent && !operand_now;
  assign dat_accept_o = dat_hdr_valid_i && in_trackers(
      dat_hdr_i.htid
  ) && (copy_back_accept || operand_accept);

  always_comb begin
    rsp_err      = '0;
    rsp_err.code = ERR_UNEXPECTED;
    rsp_err.info = {8'd0, 1'b0, rsp_ev_i.opcode, 8'(rsp_ev_i.agent), 8'(rsp_ev_i.htid)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= rsp_ev_valid_i && !rsp_expected;
      err_o       <= rsp_err;
    end
  end

  // BAD ATOMIC
  // The filter answers a bad size, alignment or opcode with an error plan, and
  // the log learns of it as that plan starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_atomic_valid_o <= 1'b0;
      bad_atomic_o       <= '0;
    end else begin
      bad_atomic_valid_o <= commit_start_i && commit_i.plan.txn == TXN_ERROR
                            && commit_i.req.op == REQ_ATOMIC;
      bad_atomic_o.code <= ERR_BAD_ATOMIC;
      bad_atomic_o.info <= {12'd0, 8'(commit_i.req.txn_id), 8'(commit_i.req.src)};
    end
  end

  `include "rb_assert.svh"
  // T's CompAck that ends a stash forward goes to the engine while R's may still be owed.
  `RB_ASSERT_IMPL(a_ack_one_owner,
                  rsp_take_i && rsp_ev_valid_i && rsp_ev_i.opcode == RSP_COMP_ACK && in_trackers(
                  rsp_ev_i.htid), is_stash(ack_req.op
                  ) ? rsp_ev_i.agent == ack_req.stash_tgt : !wait_ack_i[slot_of(rsp_ev_i.htid)])
  `RB_ASSERT_IMPL(a_copy_back_waited, dat_ev_valid_i && dat_ev_i.opcode == DAT_COPY_BACK,
                  in_trackers(dat_ev_i.htid) && wait_copy_back_i[slot_of(dat_ev_i.htid)])
  `RB_ASSERT_IMPL(a_operand_waited, dat_ev_valid_i && dat_ev_i.opcode == DAT_ATOMIC_DATA,
                  in_trackers(dat_ev_i.htid) && wait_operand_i[slot_of(dat_ev_i.htid)])

endmodule
