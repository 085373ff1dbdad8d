// Atomic state machine: operand pull, line gathering, ALU run, memory write and CompData.
module rb_trk_atomic
  import rb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_plan_t plan_i,             // snoop targets are read by the snoop engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     snp_done_i,
    input  logic     snp_data_i,
    input  logic     snp_dirty_i,
    input  logic     bw_enabled_i,       // the partition's regulator is enabled
    input  logic     slot_grant_i,
    input  logic     slot_done_i,
    input  logic     rsp_grant_i,
    input  logic     operand_i,          // AtomicData is in the slot
    input  logic     mrd_grant_i,
    input  logic     mrd_done_i,
    input  logic     mrd_err_i,
    input  logic     run_grant_i,
    input  logic     line_done_i,        // the new bytes are in the buffer line
    input  logic     mwr_grant_i,
    input  logic     mwr_taken_i,
    input  logic     old_grant_i,
    input  logic     old_done_i,         // the old-value line is in the buffer, the slot is free
    input  logic     dat_grant_i,
    input  logic     dat_sent_i,
    input  logic     ack_i,
    input  logic     done_ready_i,
    output logic     slot_req_o,
    output logic     rsp_req_o,          // DataPull
    output logic     mrd_req_o,
    output logic     mrd_charge_only_o,  // the pick pays the write and reads nothing
    output logic     run_req_o,
    output logic     mwr_req_o,
    output logic     mwr_paid_o,         // the write was paid at the read scheduler
    output logic     old_req_o,
    output logic     old_write_o,        // else release the slot alone
    output logic     dat_req_o,
    output logic     dat_poison_o,
    output logic     wait_operand_o,
    output logic     wait_mrd_o,
    output logic     wait_taken_o,
    output logic     wait_sent_o,
    output logic     wait_ack_o,
    output logic     snoop_wait_o,
    output logic     busy_o,
    output logic     done_o
);

  typedef enum logic [3:0] {
    AT_IDLE       = 4'd0,
    AT_GATHER     = 4'd1,  // operand and line on their way
    AT_RUN_REQ    = 4'd2,
    AT_RUN_WAIT   = 4'd3,
    AT_WRITE_REQ  = 4'd4,
    AT_TAKEN_WAIT = 4'd5,  // the port has not yet read the new line out of the buffer
    AT_OLD_REQ    = 4'd6,
    AT_OLD_WAIT   = 4'd7,
    AT_DATA_REQ   = 4'd8,
    AT_ACK_WAIT   = 4'd9,
    AT_DONE       = 4'd10
  } at_state_e;

  typedef enum logic [2:0] {
    OP_SLOT_REQ  = 3'd0,
    OP_SLOT_WAIT = 3'd1,
    OP_PULL_REQ  = 3'd2,
    OP_DATA_WAIT = 3'd3,
    OP_READY     = 3'd4
  } op_state_e;

  typedef enum logic [2:0] {
    LN_SNOOP      = 3'd0,  // dirty snoop data, else memory after the snoop
    LN_MEM_REQ    = 3'd1,
    LN_MEM_WAIT   = 3'd2,
    LN_READY      = 3'd3,
    LN_CHARGE_REQ = 3'd4   // dirty snoop data under a regulator, the write still to pay
  } ln_state_e;

  at_state_e state_q;
  at_state_e state_d;
  op_state_e op_q;
  op_state_e op_d;
  ln_state_e line_q;
  ln_state_e line_d;
  logic      snooping_q;
  logic      paid_q;
  logic      slot_asked_q;
  logic      slot_ready;
  logic      poison_q;
  logic      acked_q;
  logic      sent_q;
  logic      gathered;
  logic      acked;
  logic      sent;
  logic      finish;

  // The ALU runs only once every holder has answered, so the home owns the line uniquely.
  assign gathered = (state_q == AT_GATHER) && (op_q == OP_READY) && (line_q == LN_READY)
                 && !snooping_q;
  assign acked = acked_q || ack_i;
  assign sent = sent_q || dat_sent_i;
  assign finish = (state_q == AT_ACK_WAIT) && acked && sent;

  // OPERAND
  always_comb begin
    op_d = op_q;
    case (op_q)
      OP_SLOT_REQ:  if (slot_grant_i) op_d = OP_SLOT_WAIT;
      OP_SLOT_WAIT: if (slot_done_i) op_d = OP_PULL_REQ;
      OP_PULL_REQ:  if (rsp_grant_i) op_d = OP_DATA_WAIT;
      OP_DATA_WAIT: if (operand_i) op_d = OP_READY;
      default:      op_d = op_q;
    endcase
    if (start_i) op_d = OP_SLOT_REQ;
  end

  // LINE
  always_comb begin
    line_d = line_q;
    case (line_q)
      LN_SNOOP: begin
        if (snp_done_i && !(snp_data_i && snp_dirty_i)) line_d = LN_MEM_REQ;
        else if (snp_done_i) line_d = bw_enabled_i ? LN_CHARGE_REQ : LN_READY;
      end
      LN_MEM_REQ:    if (mrd_grant_i) line_d = LN_MEM_WAIT;
      LN_MEM_WAIT:   if (mrd_done_i) line_d = LN_READY;
      LN_CHARGE_REQ: if (mrd_grant_i) line_d = LN_READY;
      default:       line_d = line_q;
    endcase
    if (start_i) line_d = plan_i.mem_read ? LN_MEM_REQ : LN_SNOOP;
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    case (state_q)
      AT_IDLE:       if (start_i) state_d = AT_GATHER;
      AT_GATHER:     if (gathered) state_d = poison_q ? AT_OLD_REQ : AT_RUN_REQ;
      AT_RUN_REQ:    if (run_grant_i) state_d = AT_RUN_WAIT;
      AT_RUN_WAIT:   if (line_done_i) state_d = AT_WRITE_REQ;
      AT_WRITE_REQ:  if (mwr_grant_i) state_d = AT_TAKEN_WAIT;
      AT_TAKEN_WAIT: if (mwr_taken_i) state_d = AT_OLD_REQ;
      AT_OLD_REQ:    if (old_grant_i) state_d = AT_OLD_WAIT;
      AT_OLD_WAIT:   if (old_done_i) state_d = AT_DATA_REQ;
      AT_DATA_REQ:   if (dat_grant_i) state_d = AT_ACK_WAIT;
      AT_ACK_WAIT:   if (finish) state_d = done_ready_i ? AT_IDLE : AT_DONE;
      AT_DONE:       if (done_ready_i) state_d = AT_IDLE;
      default:       state_d = AT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AT_IDLE;
      op_q         <= OP_READY;
      line_q       <= LN_READY;
      snooping_q   <= 1'b0;
      paid_q       <= 1'b0;
      slot_asked_q <= 1'b0;
      poison_q     <= 1'b0;
      acked_q      <= 1'b0;
      sent_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      op_q         <= op_d;
      line_q       <= line_d;
      slot_asked_q <= slot_req_o && !start_i;
      if (start_i) begin
        snooping_q <= plan_i.snp_op != SNP_NONE;
        paid_q     <= 1'b0;
        poison_q   <= 1'b0;
        acked_q    <= 1'b0;
        sent_q     <= 1'b0;
      end else if (snp_done_i) begin
        snooping_q <= 1'b0;
      end
      if (mrd_grant_i) paid_q <= 1'b1;
      if (line_q == LN_MEM_WAIT && mrd_done_i) poison_q <= mrd_err_i;
      if (state_q == AT_ACK_WAIT) begin
        acked_q <= acked;
        sent_q  <= sent;
      end
    end
  end

  // SLOT AFTER PAYMENT
  // While the regulator is enabled the slot waits until the read grant or the charge-only grant
  // has paid for the lines. A line that came with dirty data while the regulator was disabled
  // is not paid ahead, and its write is charged at its own grant. A request once raised is held
  // until granted, whatever the enable does.
  assign slot_ready = slot_asked_q || !bw_enabled_i || line_q == LN_MEM_WAIT || line_q == LN_READY;

  // OUTPUTS
  assign slot_req_o = (state_q == AT_GATHER) && (op_q == OP_SLOT_REQ) && slot_ready;
  assign rsp_req_o = (state_q == AT_GATHER) && (op_q == OP_PULL_REQ);
  assign mrd_req_o = (state_q == AT_GATHER) && (line_q inside {LN_MEM_REQ, LN_CHARGE_REQ});
  assign mrd_charge_only_o = (state_q == AT_GATHER) && (line_q == LN_CHARGE_REQ);
  assign run_req_o = state_q == AT_RUN_REQ;
  assign mwr_req_o = state_q == AT_WRITE_REQ;
  assign mwr_paid_o = paid_q;
  assign old_req_o = state_q == AT_OLD_REQ;
  assign old_write_o = !poison_q;
  assign dat_req_o = state_q == AT_DATA_REQ;
  assign dat_poison_o = poison_q;
  assign wait_operand_o = (state_q == AT_GATHER) && (op_q == OP_DATA_WAIT);
  assign wait_mrd_o = (state_q == AT_GATHER) && (line_q == LN_MEM_WAIT);
  assign wait_taken_o = state_q == AT_TAKEN_WAIT;
  assign wait_sent_o = (state_q == AT_ACK_WAIT) && !sent_q;
  assign wait_ack_o = (state_q == AT_ACK_WAIT) && !acked_q;
  assign snoop_wait_o = (state_q != AT_IDLE) && snooping_q;
  assign busy_o = state_q != AT_IDLE;
  assign done_o = finish || (state_q == AT_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == AT_IDLE)
  `RB_ASSERT_IMPL(a_pulls_with_data, start_i, plan_i.pull && plan_i.comp_data)
  `RB_ASSERT_IMPL(a_snoop_or_memory, start_i && !plan_i.mem_read, plan_i.snp_op == SNP_UNIQUE)
  `RB_ASSERT_IMPL(a_slot_requested, slot_grant_i, slot_req_o)
  `RB_ASSERT_IMPL(a_slot_done_waited, slot_done_i, state_q == AT_GATHER && op_q == OP_SLOT_WAIT)
  `RB_ASSERT_IMPL(a_operand_waited, operand_i, wait_operand_o)
  `RB_ASSERT_IMPL(a_mrd_requested, mrd_grant_i, mrd_req_o)
  `RB_ASSERT_IMPL(a_run_requested, run_grant_i, run_req_o)
  `RB_ASSERT_IMPL(a_line_done_waited, line_done_i, state_q == AT_RUN_WAIT)
  `RB_ASSERT_IMPL(a_mwr_requested, mwr_grant_i, mwr_req_o)
  `RB_ASSERT_IMPL(a_old_requested, old_grant_i, old_req_o)
  `RB_ASSERT_IMPL(a_old_done_waited, old_done_i, state_q == AT_OLD_WAIT)
  `RB_ASSERT_IMPL(a_data_requested, dat_grant_i, dat_req_o)

  // REGULATOR CHECKS
  // One pick of the read scheduler pays for the Atomic, and a charge-only pick needs the line
  // from dirty snoop data. A slot request that starts while the regulator is enabled follows
  // that pick, unless the dirty data came while it was disabled.
`ifndef SYNTHESIS
  logic read_granted_q;
  logic dirty_line_q;
  logic dirty_unpaid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_granted_q <= 1'b0;
      dirty_line_q   <= 1'b0;
      dirty_unpaid_q <= 1'b0;
    end else if (start_i) begin
      read_granted_q <= 1'b0;
      dirty_line_q   <= 1'b0;
      dirty_unpaid_q <= 1'b0;
    end else begin
      if (mrd_grant_i) read_granted_q <= 1'b1;
      if (snp_done_i && snp_data_i && snp_dirty_i) begin
        dirty_line_q   <= 1'b1;
        dirty_unpaid_q <= !bw_enabled_i;
      end
    end
  end

  `RB_ASSERT_IMPL(a_one_paying_pick, mrd_grant_i, !read_granted_q)
  `RB_ASSERT_IMPL(a_charge_only_dirty_line, mrd_charge_only_o, dirty_line_q)
  `RB_ASSERT_IMPL(a_slot_after_payment, slot_req_o && !slot_asked_q && bw_enabled_i,
                  read_granted_q || dirty_unpaid_q)
  `RB_ASSERT_IMPL(a_paid_write_after_read, mwr_req_o && mwr_paid_o, read_granted_q)
`endif

endmodule
