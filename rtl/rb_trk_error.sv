// Error completion state machine: one Comp with err set, and no CompAck follows it.
module rb_trk_error (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    input  logic rsp_grant_i,
    input  logic done_ready_i,
    output logic rsp_req_o,
    output logic busy_o,
    output logic done_o
);

  typedef enum logic [1:0] {
    ER_IDLE     = 2'd0,
    ER_COMP_REQ = 2'd1,
    ER_DONE     = 2'd2
  } er_state_e;

  er_state_e state_q;
  er_state_e state_d;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      ER_IDLE: if (start_i) state_d = ER_COMP_REQ;
      ER_COMP_REQ: if (rsp_grant_i) state_d = done_ready_i ? ER_IDLE : ER_DONE;
      ER_DONE: if (done_ready_i) state_d = ER_IDLE;
      default: state_d = ER_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ER_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  assign rsp_req_o = state_q == ER_COMP_REQ;
  assign busy_o    = state_q != ER_IDLE;
  assign done_o    = ((state_q == ER_COMP_REQ) && rsp_grant_i) || (state_q == ER_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == ER_IDLE)
  `RB_ASSERT_IMPL(a_grant_requested, rsp_grant_i, state_q == ER_COMP_REQ)

endmodule
