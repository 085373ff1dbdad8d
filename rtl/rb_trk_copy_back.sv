// Copy-back state machine for WriteBack and Evict.
module rb_trk_copy_back
  import rb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_plan_t plan_i,             // only the pull and snoop fields apply
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     rsp_grant_i,
    input  logic     copy_back_i,        // CopyBackData written into the buffer line
    input  logic     copy_back_dirty_i,
    input  logic     mwr_grant_i,
    input  logic     mwr_taken_i,
    input  logic     ack_i,
    input  logic     done_ready_i,
    output logic     rsp_req_o,
    output logic     rsp_pull_o,         // DataPull, else Comp
    output logic     mwr_req_o,
    output logic     wait_ack_o,
    output logic     wait_copy_back_o,
    output logic     wait_taken_o,
    output logic     busy_o,
    output logic     done_o
);

  typedef enum logic [2:0] {
    CB_IDLE       = 3'd0,
    CB_PULL_REQ   = 3'd1,
    CB_DATA_WAIT  = 3'd2,
    CB_WRITE_REQ  = 3'd3,
    CB_TAKEN_WAIT = 3'd4,  // the port has not yet read the line out of the buffer
    CB_COMP_REQ   = 3'd5,
    CB_ACK_WAIT   = 3'd6,
    CB_DONE       = 3'd7
  } cb_state_e;

  cb_state_e state_q;
  cb_state_e state_d;
  logic      finish;

  assign finish = ((state_q == CB_DATA_WAIT) && copy_back_i && !copy_back_dirty_i)
               || ((state_q == CB_TAKEN_WAIT) && mwr_taken_i)
               || ((state_q == CB_ACK_WAIT) && ack_i);

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      CB_IDLE: if (start_i) state_d = plan_i.pull ? CB_PULL_REQ : CB_COMP_REQ;
      CB_PULL_REQ: if (rsp_grant_i) state_d = CB_DATA_WAIT;
      CB_DATA_WAIT: begin
        if (copy_back_i) begin
          if (copy_back_dirty_i) state_d = CB_WRITE_REQ;
          else state_d = done_ready_i ? CB_IDLE : CB_DONE;
        end
      end
      CB_WRITE_REQ: if (mwr_grant_i) state_d = CB_TAKEN_WAIT;
      CB_TAKEN_WAIT: if (mwr_taken_i) state_d = done_ready_i ? CB_IDLE : CB_DONE;
      CB_COMP_REQ: if (rsp_grant_i) state_d = CB_ACK_WAIT;
      CB_ACK_WAIT: if (ack_i) state_d = done_ready_i ? CB_IDLE : CB_DONE;
      CB_DONE: if (done_ready_i) state_d = CB_IDLE;
      default: state_d = CB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  assign rsp_req_o        = (state_q == CB_PULL_REQ) || (state_q == CB_COMP_REQ);
  assign rsp_pull_o       = state_q == CB_PULL_REQ;
  assign mwr_req_o        = state_q == CB_WRITE_REQ;
  assign wait_ack_o       = state_q == CB_ACK_WAIT;
  assign wait_copy_back_o = state_q == CB_DATA_WAIT;
  assign wait_taken_o     = state_q == CB_TAKEN_WAIT;
  assign busy_o           = state_q != CB_IDLE;
  assign done_o           = finish || (state_q == CB_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == CB_IDLE)
  `RB_ASSERT_IMPL(a_no_snoop_plan, start_i, plan_i.snp_op == SNP_NONE)
  `RB_ASSERT_IMPL(a_rsp_requested, rsp_grant_i, rsp_req_o)
  `RB_ASSERT_IMPL(a_mwr_requested, mwr_grant_i, mwr_req_o)

endmodule
