// Read state machine for ReadShared and ReadUnique.
module rb_trk_read
  import rb_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_plan_t  plan_i,            // snoop targets are read by the snoop engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      snp_done_i,
    input  logic      snp_data_i,
    input  logic      snp_dirty_i,
    input  logic      snp_fwd_failed_i,
    input  logic      mrd_grant_i,
    input  logic      mrd_done_i,
    input  logic      mrd_err_i,
    input  logic      dat_grant_i,
    input  logic      dat_sent_i,
    input  logic      ack_i,
    input  logic      done_ready_i,
    output logic      mrd_req_o,
    output logic      dat_req_o,
    output rb_moesi_e dat_state_o,
    output logic      dat_poison_o,
    output logic      wait_ack_o,
    output logic      wait_mrd_o,
    output logic      wait_sent_o,
    output logic      snoop_wait_o,
    output logic      busy_o,
    output logic      done_o
);

  typedef enum logic [2:0] {
    RD_IDLE     = 3'd0,
    RD_SNOOP    = 3'd1,  // until the snoop engine reports every answer
    RD_MEM_REQ  = 3'd2,
    RD_MEM_WAIT = 3'd3,
    RD_DATA_REQ = 3'd4,
    RD_ACK_WAIT = 3'd5,
    RD_DONE     = 3'd6
  } rd_state_e;

  rd_state_e state_q;
  rd_state_e state_d;
  rb_moesi_e grant_q;
  logic      m_if_dirty_q;
  logic      forward_q;
  logic      poison_q;
  logic      acked_q;
  logic      sent_q;
  logic      acked;
  logic      sent;
  logic      snoop_end;
  logic      forwarded;
  logic      finish;

  // A forward that succeeds is closed by the requester's CompAck, which the snoop engine takes,
  // so the home sends nothing and the transaction ends with the done pulse.
  assign snoop_end = (state_q == RD_SNOOP) && snp_done_i;
  assign forwarded = snoop_end && forward_q && !snp_fwd_failed_i;
  assign acked     = acked_q || ack_i;
  assign sent      = sent_q || dat_sent_i;
  assign finish    = ((state_q == RD_ACK_WAIT) && acked && sent) || forwarded;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      RD_IDLE: begin
        if (start_i) state_d = (plan_i.snp_op != SNP_NONE) ? RD_SNOOP : RD_MEM_REQ;
      end
      RD_SNOOP: begin
        if (forwarded) state_d = done_ready_i ? RD_IDLE : RD_DONE;
        else if (snoop_end) state_d = (!forward_q && snp_data_i) ? RD_DATA_REQ : RD_MEM_REQ;
      end
      RD_MEM_REQ: if (mrd_grant_i) state_d = RD_MEM_WAIT;
      RD_MEM_WAIT: if (mrd_done_i) state_d = RD_DATA_REQ;
      RD_DATA_REQ: if (dat_grant_i) state_d = RD_ACK_WAIT;
      RD_ACK_WAIT: if (finish) state_d = done_ready_i ? RD_IDLE : RD_DONE;
      RD_DONE: if (done_ready_i) state_d = RD_IDLE;
      default: state_d = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RD_IDLE;
      grant_q      <= ST_I;
      m_if_dirty_q <= 1'b0;
      forward_q    <= 1'b0;
      poison_q     <= 1'b0;
      acked_q      <= 1'b0;
      sent_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        grant_q      <= plan_i.grant;
        m_if_dirty_q <= plan_i.grant_m_if_dirty;
        forward_q    <= plan_i.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};
        poison_q     <= 1'b0;
        acked_q      <= 1'b0;
        sent_q       <= 1'b0;
      end
      if (snoop_end && !forward_q && snp_data_i && snp_dirty_i && m_if_dirty_q) grant_q <= ST_M;
      if (state_q == RD_MEM_WAIT && mrd_done_i) poison_q <= mrd_err_i;
      if (state_q == RD_ACK_WAIT) begin
        acked_q <= acked;
        sent_q  <= sent;
      end
    end
  end

  // OUTPUTS
  assign mrd_req_o    = state_q == RD_MEM_REQ;
  assign dat_req_o    = state_q == RD_DATA_REQ;
  assign dat_state_o  = grant_q;
  assign dat_poison_o = poison_q;
  assign wait_ack_o   = (state_q == RD_ACK_WAIT) && !acked_q;
  assign wait_mrd_o   = state_q == RD_MEM_WAIT;
  assign wait_sent_o  = (state_q == RD_ACK_WAIT) && !sent_q;
  assign snoop_wait_o = state_q == RD_SNOOP;
  assign busy_o       = state_q != RD_IDLE;
  assign done_o       = finish || (state_q == RD_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == RD_IDLE)
  `RB_ASSERT_IMPL(a_plan_reads_memory, start_i && plan_i.snp_op == SNP_NONE, plan_i.mem_read)
  `RB_ASSERT_IMPL(a_snoop_plan_waits, start_i && plan_i.snp_op != SNP_NONE, !plan_i.mem_read)
  `RB_ASSERT_IMPL(a_forward_gives_no_data, snoop_end && forward_q, !snp_data_i)
  `RB_ASSERT_IMPL(a_failed_only_forward, snoop_end && snp_fwd_failed_i, forward_q)
  `RB_ASSERT_IMPL(a_grant_requested, mrd_grant_i, state_q == RD_MEM_REQ)
  `RB_ASSERT_IMPL(a_data_requested, dat_grant_i, state_q == RD_DATA_REQ)

endmodule
