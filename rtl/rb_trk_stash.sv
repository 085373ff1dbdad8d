// Stash state machine for StashOnceShared and StashOnceUnique.
module rb_trk_stash
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_plan_t plan_i,  // snoop targets are read by the snoop engine
    /* verilator lint_on UNUSEDSIGNAL */
    input logic snp_done_i,
    input logic snp_data_i,
    input logic snp_dirty_i,
    input logic snp_fwd_failed_i,
    input logic offer_answer_i,
    input logic offer_accept_i,
    input logic [TXN_W-1:0] offer_txn_id_i,
    input logic req_ack_i,  // CompAck from the requester
    input logic tgt_ack_i,  // CompAck from the target
    input logic rsp_grant_i,
    input logic late_job_grant_i,
    input logic mrd_grant_i,
    input logic mrd_done_i,
    input logic mrd_err_i,
    input logic dat_grant_i,
    input logic dat_sent_i,
    input logic mwr_grant_i,
    input logic mwr_taken_i,
    input logic decline_grant_i,
    input logic decline_done_i,
    input logic done_ready_i,
    output logic rsp_req_o,  // StashDone to the requester
    output logic late_job_req_o,
    output rb_snp_op_e late_job_op_o,
    output logic [AGENT_W-1:0] late_job_agent_o,  // holder of a forward, else unused
    output logic mrd_req_o,
    output logic dat_req_o,
    output rb_moesi_e dat_state_o,
    output logic dat_poison_o,
    output logic [TXN_W-1:0] txn_id_o,  // the target's txn_id from its accepting answer
    output logic mwr_req_o,
    output logic decline_req_o,
    output logic answer_o,
    output logic accepted_o,
    output logic wait_req_ack_o,  // R's CompAck owed
    output logic wait_tgt_ack_o,  // T's CompAck owed
    output logic wait_mrd_o,
    output logic wait_taken_o,
    output logic wait_sent_o,
    output logic snoop_wait_o,
    output logic busy_o,
    output logic done_o
);

  typedef enum logic [3:0] {
    STASH_IDLE         = 4'd0,
    STASH_SNOOP        = 4'd1,   // SnpUnique to the holders
    STASH_OFFER_REQ    = 4'd2,
    STASH_OFFER        = 4'd3,   // until the offer's answer is counted
    STASH_FWD_REQ      = 4'd4,
    STASH_FWD          = 4'd5,
    STASH_MEM_REQ      = 4'd6,
    STASH_MEM_WAIT     = 4'd7,
    STASH_DATA_REQ     = 4'd8,
    STASH_ACK_WAIT     = 4'd9,
    STASH_WRITE_REQ    = 4'd10,
    STASH_TAKEN_WAIT   = 4'd11,
    STASH_DECLINE_REQ  = 4'd12,
    STASH_DECLINE_WAIT = 4'd13,
    STASH_END          = 4'd14   // the target's side is over, the requester's may not be
  } stash_state_e;

  stash_state_e               state_q;
  stash_state_e               state_d;
  rb_moesi_e                  grant_q;
  logic                       m_if_dirty_q;
  logic                       forward_q;
  logic         [AGENT_W-1:0] holder_q;
  logic                       data_q;  // snoop data sits in the line
  logic                       dirty_q;
  logic                       answered_q;
  logic                       accept_q;
  logic         [  TXN_W-1:0] txn_id_q;
  logic                       poison_q;
  logic                       rsp_sent_q;
  logic                       req_acked_q;
  logic                       tgt_acked_q;
  logic                       sent_q;

  logic                       offer_answer;
  logic                       accept;
  logic                       offer_end;
  logic                       snoop_end;
  logic                       forward_end;
  logic                       req_acked;
  logic                       tgt_acked;
  logic                       sent;
  logic                       requester_done;
  logic                       finish;

  // The verdict is read from the registers, because the engine's done pulse trails the taken
  // answer by a cycle.
  assign offer_answer = (state_q == STASH_OFFER) && offer_answer_i;
  assign accept = answered_q && accept_q;
  assign offer_end = (state_q == STASH_OFFER) && snp_done_i;
  assign snoop_end = (state_q == STASH_SNOOP) && snp_done_i;
  assign forward_end = (state_q == STASH_FWD) && snp_done_i;

  assign req_acked = req_acked_q || (rsp_sent_q && req_ack_i);
  assign tgt_acked = tgt_acked_q || tgt_ack_i;
  assign sent = sent_q || dat_sent_i;
  assign requester_done = rsp_sent_q && req_acked;
  assign finish = (state_q == STASH_END) && requester_done;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      STASH_IDLE: begin
        if (start_i) begin
          if (!plan_i.stash) state_d = STASH_END;
          else if (plan_i.snp_op == SNP_UNIQUE) state_d = STASH_SNOOP;
          else state_d = STASH_OFFER;
        end
      end
      STASH_SNOOP: if (snoop_end) state_d = STASH_OFFER_REQ;
      STASH_OFFER_REQ: if (late_job_grant_i) state_d = STASH_OFFER;
      STASH_OFFER: begin
        if (offer_end) begin
          if (!accept) state_d = data_q && dirty_q ? STASH_WRITE_REQ : STASH_DECLINE_REQ;
          else if (forward_q) state_d = STASH_FWD_REQ;
          else if (data_q) state_d = STASH_DATA_REQ;
          else state_d = STASH_MEM_REQ;
        end
      end
      STASH_FWD_REQ: if (late_job_grant_i) state_d = STASH_FWD;
      STASH_FWD: if (forward_end) state_d = snp_fwd_failed_i ? STASH_MEM_REQ : STASH_END;
      STASH_MEM_REQ: if (mrd_grant_i) state_d = STASH_MEM_WAIT;
      STASH_MEM_WAIT: if (mrd_done_i) state_d = STASH_DATA_REQ;
      STASH_DATA_REQ: if (dat_grant_i) state_d = STASH_ACK_WAIT;
      STASH_ACK_WAIT: if (tgt_acked && sent) state_d = STASH_END;
      STASH_WRITE_REQ: if (mwr_grant_i) state_d = STASH_TAKEN_WAIT;
      STASH_TAKEN_WAIT: if (mwr_taken_i) state_d = STASH_DECLINE_REQ;
      STASH_DECLINE_REQ: if (decline_grant_i) state_d = STASH_DECLINE_WAIT;
      STASH_DECLINE_WAIT: if (decline_done_i) state_d = STASH_END;
      STASH_END: if (finish && done_ready_i) state_d = STASH_IDLE;
      default: state_d = STASH_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= STASH_IDLE;
      grant_q      <= ST_I;
      m_if_dirty_q <= 1'b0;
      forward_q    <= 1'b0;
      holder_q     <= '0;
      data_q       <= 1'b0;
      dirty_q      <= 1'b0;
      answered_q   <= 1'b0;
      accept_q     <= 1'b0;
      txn_id_q     <= '0;
      poison_q     <= 1'b0;
      rsp_sent_q   <= 1'b0;
      req_acked_q  <= 1'b0;
      tgt_acked_q  <= 1'b0;
      sent_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        grant_q      <= plan_i.grant;
        m_if_dirty_q <= plan_i.grant_m_if_dirty;
        forward_q    <= plan_i.stash_fwd;
        holder_q     <= plan_i.stash_fwd_agent;
        data_q       <= 1'b0;
        dirty_q      <= 1'b0;
        answered_q   <= 1'b0;
        accept_q     <= 1'b0;
        poison_q     <= 1'b0;
        rsp_sent_q   <= 1'b0;
        req_acked_q  <= 1'b0;
        tgt_acked_q  <= 1'b0;
        sent_q       <= 1'b0;
      end

      // The engine clears its data flags when the offer job starts, so they are kept here.
      if (snoop_end) begin
        data_q  <= snp_data_i;
        dirty_q <= snp_data_i && snp_dirty_i;
        if (snp_data_i && snp_dirty_i && m_if_dirty_q) grant_q <= ST_M;
      end
      if (offer_answer) begin
        answered_q <= 1'b1;
        accept_q   <= offer_accept_i;
        txn_id_q   <= offer_txn_id_i;
      end
      if (state_q == STASH_MEM_WAIT && mrd_done_i) poison_q <= mrd_err_i;

      if (rsp_grant_i) rsp_sent_q <= 1'b1;
      if (state_q != STASH_IDLE) req_acked_q <= req_acked;
      if (state_q == STASH_ACK_WAIT) begin
        tgt_acked_q <= tgt_acked;
        sent_q      <= sent;
      end
    end
  end

  // OUTPUTS
  assign rsp_req_o = (state_q != STASH_IDLE) && !rsp_sent_q;
  assign late_job_req_o = state_q inside {STASH_OFFER_REQ, STASH_FWD_REQ};
  assign late_job_op_o = (state_q == STASH_FWD_REQ) ? SNP_SHARED_FWD : SNP_STASH_UNIQUE;
  assign late_job_agent_o = holder_q;
  assign mrd_req_o = state_q == STASH_MEM_REQ;
  assign dat_req_o = state_q == STASH_DATA_REQ;
  assign dat_state_o = grant_q;
  assign dat_poison_o = poison_q;
  assign txn_id_o = txn_id_q;
  assign mwr_req_o = state_q == STASH_WRITE_REQ;
  assign decline_req_o = state_q == STASH_DECLINE_REQ;
  assign answer_o = offer_answer;
  assign accepted_o = offer_answer && offer_accept_i;

  assign wait_req_ack_o = rsp_sent_q && !req_acked_q;
  assign wait_tgt_ack_o = (state_q == STASH_ACK_WAIT) && !tgt_acked_q;
  assign wait_mrd_o = state_q == STASH_MEM_WAIT;
  assign wait_taken_o = state_q == STASH_TAKEN_WAIT;
  assign wait_sent_o = (state_q == STASH_ACK_WAIT) && !sent_q;
  assign snoop_wait_o = state_q inside {STASH_SNOOP, STASH_OFFER, STASH_FWD};
  assign busy_o = state_q != STASH_IDLE;
  assign done_o = finish;

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == STASH_IDLE)
  `RB_ASSERT_IMPL(a_start_stash, start_i, plan_i.txn == TXN_STASH && !plan_i.mem_read)
  `RB_ASSERT_IMPL(a_dropped_snoops_none, start_i && !plan_i.stash, plan_i.snp_op == SNP_NONE)
  `RB_ASSERT_IMPL(a_placed_snoop_plan, start_i && plan_i.stash,
                  plan_i.snp_op inside {SNP_UNIQUE, SNP_STASH_SHARED, SNP_STASH_UNIQUE})
  `RB_ASSERT_IMPL(a_forward_only_shared, start_i && plan_i.stash_fwd,
                  plan_i.stash && plan_i.snp_op == SNP_STASH_SHARED)
  `RB_ASSERT_IMPL(a_rsp_requested, rsp_grant_i, rsp_req_o)
  `RB_ASSERT_IMPL(a_late_job_requested, late_job_grant_i, late_job_req_o)
  `RB_ASSERT_IMPL(a_mrd_requested, mrd_grant_i, mrd_req_o)
  `RB_ASSERT_IMPL(a_dat_requested, dat_grant_i, dat_req_o)
  `RB_ASSERT_IMPL(a_mwr_requested, mwr_grant_i, mwr_req_o)
  `RB_ASSERT_IMPL(a_decline_requested, decline_grant_i, decline_req_o)
  `RB_ASSERT_IMPL(a_decline_done_waited, decline_done_i, state_q == STASH_DECLINE_WAIT)
  `RB_ASSERT_IMPL(a_offer_answered_once, offer_answer, !answered_q)
  `RB_ASSERT_IMPL(a_forward_gives_no_data, forward_end, !snp_data_i)
  `RB_ASSERT(a_failed_only_forward, !((offer_end || snoop_end) && snp_fwd_failed_i))
  `RB_ASSERT_IMPL(a_shared_sends_clean, dat_req_o && forward_q, grant_q == ST_S)

  `RB_COVER(c_forward_served, forward_end && !snp_fwd_failed_i)
  `RB_COVER(c_forward_failed, forward_end && snp_fwd_failed_i)
  `RB_COVER(c_dirty_to_target, dat_grant_i && grant_q == ST_M)
  `RB_COVER(c_memory_to_target, dat_grant_i && !data_q)
  `RB_COVER(c_dirty_declined, mwr_grant_i)
  `RB_COVER(c_requester_acks_last, state_q == STASH_END && rsp_sent_q && !req_acked)
endmodule
