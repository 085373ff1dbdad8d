// Upgrade state machine for CleanUnique from a requester that still holds the line.
module rb_trk_upgrade
  import rb_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_plan_t  plan_i,        // snoop targets are read by the snoop engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      snp_done_i,
    input  logic      rsp_grant_i,
    input  logic      ack_i,
    input  logic      done_ready_i,
    output logic      rsp_req_o,
    output rb_moesi_e rsp_state_o,
    output logic      wait_ack_o,
    output logic      snoop_wait_o,
    output logic      busy_o,
    output logic      done_o
);

  typedef enum logic [2:0] {
    UP_IDLE     = 3'd0,
    UP_SNOOP    = 3'd1,  // until every other holder is invalidated
    UP_COMP_REQ = 3'd2,
    UP_ACK_WAIT = 3'd3,
    UP_DONE     = 3'd4
  } up_state_e;

  up_state_e state_q;
  up_state_e state_d;
  rb_moesi_e grant_q;
  logic      finish;

  assign finish = (state_q == UP_ACK_WAIT) && ack_i;

  // NEXT STATE
  // Snoop data is left in the buffer line unread, because the requester's copy is current.
  always_comb begin
    state_d = state_q;
    case (state_q)
      UP_IDLE: begin
        if (start_i) state_d = (plan_i.snp_op != SNP_NONE) ? UP_SNOOP : UP_COMP_REQ;
      end
      UP_SNOOP: if (snp_done_i) state_d = UP_COMP_REQ;
      UP_COMP_REQ: if (rsp_grant_i) state_d = UP_ACK_WAIT;
      UP_ACK_WAIT: if (finish) state_d = done_ready_i ? UP_IDLE : UP_DONE;
      UP_DONE: if (done_ready_i) state_d = UP_IDLE;
      default: state_d = UP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UP_IDLE;
      grant_q <= ST_I;
    end else begin
      state_q <= state_d;
      if (start_i) grant_q <= plan_i.grant;
    end
  end

  // OUTPUTS
  assign rsp_req_o    = state_q == UP_COMP_REQ;
  assign rsp_state_o  = grant_q;
  assign wait_ack_o   = state_q == UP_ACK_WAIT;
  assign snoop_wait_o = state_q == UP_SNOOP;
  assign busy_o       = state_q != UP_IDLE;
  assign done_o       = finish || (state_q == UP_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == UP_IDLE)
  `RB_ASSERT_IMPL(a_snoop_only_unique, start_i && plan_i.snp_op != SNP_NONE,
                  plan_i.snp_op == SNP_UNIQUE && !plan_i.snp_data_valid)
  `RB_ASSERT_IMPL(a_grant_requested, rsp_grant_i, state_q == UP_COMP_REQ)

endmodule
