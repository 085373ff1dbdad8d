// I/O state machine for ReadOnce, WriteUniqueFull and WriteUniquePtl, with or without a stash.
module rb_trk_io
  import rb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_plan_t             plan_i,            // snoop targets are read by the snoop engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 partial_i,         // WriteUniquePtl or WriteUniquePtlStash
    input  logic                 snp_done_i,
    input  logic                 snp_data_i,
    input  logic                 mrd_grant_i,
    input  logic                 mrd_done_i,
    input  logic                 mrd_err_i,
    input  logic                 cmd_grant_i,
    input  logic                 read_out_i,        // the port has read the line out of the buffer
    input  logic                 landed_i,          // the port's write line is in the buffer
    input  logic                 mwr_grant_i,
    input  logic                 mwr_taken_i,
    input  logic                 offer_answer_i,
    input  logic                 offer_accept_i,
    input  logic     [TXN_W-1:0] offer_txn_id_i,
    input  logic                 tgt_ack_i,         // CompAck from the stash target
    input  logic                 late_job_grant_i,
    input  logic                 dat_grant_i,
    input  logic                 dat_sent_i,
    input  logic                 wdone_grant_i,
    input  logic                 decline_grant_i,
    input  logic                 decline_done_i,
    input  logic                 done_ready_i,
    output logic                 mrd_req_o,
    output logic                 cmd_req_o,
    output logic                 cmd_write_o,       // wdata_cmd, else rdata_cmd
    output logic                 cmd_err_o,         // SLVERR on the read line
    output logic                 mwr_req_o,
    output logic                 mwr_masked_o,      // memory write under the port's byte mask
    output logic                 write_o,           // an I/O write is running
    output logic                 late_job_req_o,    // the offer to the target
    output logic                 dat_req_o,         // CompData(M) to the target
    output logic     [TXN_W-1:0] txn_id_o,          // the target's txn_id from its accepting answer
    output logic                 wdone_req_o,
    output logic                 decline_req_o,
    output logic                 answer_o,
    output logic                 accepted_o,
    output logic                 failed_o,          // the read under a partial write stash failed
    output logic                 wait_tgt_ack_o,
    output logic                 wait_mrd_o,
    output logic                 wait_taken_o,
    output logic                 wait_sent_o,
    output logic                 wait_read_out_o,
    output logic                 wait_landed_o,
    output logic                 snoop_wait_o,
    output logic                 busy_o,
    output logic                 done_o
);

  typedef enum logic [3:0] {
    IO_IDLE         = 4'd0,
    IO_SNOOP        = 4'd1,   // until the snoop engine reports every answer
    IO_MEM_REQ      = 4'd2,
    IO_MEM_WAIT     = 4'd3,
    IO_CMD_REQ      = 4'd4,
    IO_READ_OUT     = 4'd5,
    IO_WRITE_IN     = 4'd6,
    IO_WRITE_REQ    = 4'd7,
    IO_TAKEN_WAIT   = 4'd8,
    IO_DONE         = 4'd9,
    IO_OFFER_REQ    = 4'd10,
    IO_OFFER        = 4'd11,  // until the offer's answer is counted
    IO_DATA_REQ     = 4'd12,
    IO_ACK_WAIT     = 4'd13,
    IO_WDONE_REQ    = 4'd14,
    IO_DECLINE_WAIT = 4'd15   // decline replay asked for, then its commit
  } io_state_e;

  io_state_e             state_q;
  io_state_e             state_d;
  logic                  write_q;
  logic                  partial_q;
  logic                  merged_q;  // snoop data sits under the I/O bytes
  logic                  poison_q;
  logic                  stash_q;
  logic                  failed_q;
  logic                  answered_q;
  logic                  accept_q;
  logic      [TXN_W-1:0] txn_id_q;
  logic                  decline_asked_q;
  logic                  tgt_acked_q;
  logic                  sent_q;
  logic                  snoop_end;
  logic                  line_read;
  logic                  offer_answer;
  logic                  accept;
  logic                  offer_end;
  logic                  tgt_acked;
  logic                  sent;
  logic                  finish;

  // A partial write stash needs the whole line for the offer, so without snoop data the rest of
  // the line is read from memory before the I/O bytes land over it.
  assign snoop_end = (state_q == IO_SNOOP) && snp_done_i;
  assign line_read = !write_q || (stash_q && partial_q);

  // The verdict is read from the registers, because the engine's done pulse trails the taken
  // answer by a cycle.
  assign offer_answer = (state_q == IO_OFFER) && offer_answer_i;
  assign accept = answered_q && accept_q;
  assign offer_end = (state_q == IO_OFFER) && snp_done_i;
  assign tgt_acked = tgt_acked_q || tgt_ack_i;
  assign sent = sent_q || dat_sent_i;

  assign finish    = ((state_q == IO_READ_OUT) && read_out_i)
                  || ((state_q == IO_TAKEN_WAIT) && mwr_taken_i && !stash_q)
                  || ((state_q == IO_WDONE_REQ) && wdone_grant_i)
                  || ((state_q == IO_DECLINE_WAIT) && decline_done_i);

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      IO_IDLE: begin
        if (start_i) begin
          if (plan_i.snp_op != SNP_NONE) state_d = IO_SNOOP;
          else if (plan_i.txn == TXN_IO_WRITE && !(plan_i.stash && partial_i)) state_d = IO_CMD_REQ;
          else state_d = IO_MEM_REQ;
        end
      end
      IO_SNOOP: begin
        if (snoop_end) state_d = (snp_data_i || !line_read) ? IO_CMD_REQ : IO_MEM_REQ;
      end
      IO_MEM_REQ: if (mrd_grant_i) state_d = IO_MEM_WAIT;
      IO_MEM_WAIT: if (mrd_done_i) state_d = IO_CMD_REQ;
      IO_CMD_REQ: if (cmd_grant_i) state_d = write_q ? IO_WRITE_IN : IO_READ_OUT;
      IO_READ_OUT: if (finish) state_d = done_ready_i ? IO_IDLE : IO_DONE;
      IO_WRITE_IN: begin
        if (landed_i) state_d = (stash_q && !failed_q) ? IO_OFFER_REQ : IO_WRITE_REQ;
      end
      IO_WRITE_REQ: if (mwr_grant_i) state_d = IO_TAKEN_WAIT;
      IO_TAKEN_WAIT: begin
        if (mwr_taken_i) begin
          if (stash_q) state_d = IO_DECLINE_WAIT;
          else state_d = done_ready_i ? IO_IDLE : IO_DONE;
        end
      end
      IO_OFFER_REQ: if (late_job_grant_i) state_d = IO_OFFER;
      IO_OFFER: if (offer_end) state_d = accept ? IO_DATA_REQ : IO_WRITE_REQ;
      IO_DATA_REQ: if (dat_grant_i) state_d = IO_ACK_WAIT;
      IO_ACK_WAIT: if (tgt_acked && sent) state_d = IO_WDONE_REQ;
      IO_WDONE_REQ: if (finish) state_d = done_ready_i ? IO_IDLE : IO_DONE;
      IO_DECLINE_WAIT: if (finish) state_d = done_ready_i ? IO_IDLE : IO_DONE;
      IO_DONE: if (done_ready_i) state_d = IO_IDLE;
      default: state_d = IO_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= IO_IDLE;
      write_q         <= 1'b0;
      partial_q       <= 1'b0;
      merged_q        <= 1'b0;
      poison_q        <= 1'b0;
      stash_q         <= 1'b0;
      failed_q        <= 1'b0;
      answered_q      <= 1'b0;
      accept_q        <= 1'b0;
      txn_id_q        <= '0;
      decline_asked_q <= 1'b0;
      tgt_acked_q     <= 1'b0;
      sent_q          <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        write_q         <= plan_i.txn == TXN_IO_WRITE;
        partial_q       <= partial_i;
        merged_q        <= 1'b0;
        poison_q        <= 1'b0;
        stash_q         <= plan_i.stash;
        failed_q        <= 1'b0;
        answered_q      <= 1'b0;
        accept_q        <= 1'b0;
        decline_asked_q <= 1'b0;
        tgt_acked_q     <= 1'b0;
        sent_q          <= 1'b0;
      end
      if (snoop_end) merged_q <= snp_data_i;
      if (state_q == IO_MEM_WAIT && mrd_done_i) begin
        poison_q <= mrd_err_i && !write_q;
        failed_q <= mrd_err_i && write_q;
      end
      if (offer_answer) begin
        answered_q <= 1'b1;
        accept_q   <= offer_accept_i;
        txn_id_q   <= offer_txn_id_i;
      end
      if (decline_grant_i) decline_asked_q <= 1'b1;
      if (state_q == IO_ACK_WAIT) begin
        tgt_acked_q <= tgt_acked;
        sent_q      <= sent;
      end
    end
  end

  // OUTPUTS
  // Once owner data is in the line the I/O bytes only patch it, so the whole line goes to memory.
  assign mrd_req_o       = state_q == IO_MEM_REQ;
  assign cmd_req_o       = state_q == IO_CMD_REQ;
  assign cmd_write_o     = write_q;
  assign cmd_err_o       = poison_q;
  assign mwr_req_o       = state_q == IO_WRITE_REQ;
  assign mwr_masked_o    = (state_q == IO_WRITE_REQ) && partial_q && !merged_q;
  assign write_o         = write_q && (state_q != IO_IDLE);
  assign late_job_req_o  = state_q == IO_OFFER_REQ;
  assign dat_req_o       = state_q == IO_DATA_REQ;
  assign txn_id_o        = txn_id_q;
  assign wdone_req_o     = state_q == IO_WDONE_REQ;
  assign decline_req_o   = (state_q == IO_DECLINE_WAIT) && !decline_asked_q;
  assign answer_o        = offer_answer;
  assign accepted_o      = offer_answer && offer_accept_i;
  assign failed_o        = (state_q == IO_MEM_WAIT) && mrd_done_i && mrd_err_i && write_q;
  assign wait_tgt_ack_o  = (state_q == IO_ACK_WAIT) && !tgt_acked_q;
  assign wait_mrd_o      = state_q == IO_MEM_WAIT;
  assign wait_taken_o    = state_q == IO_TAKEN_WAIT;
  assign wait_sent_o     = (state_q == IO_ACK_WAIT) && !sent_q;
  assign wait_read_out_o = state_q == IO_READ_OUT;
  assign wait_landed_o   = state_q == IO_WRITE_IN;
  assign snoop_wait_o    = state_q inside {IO_SNOOP, IO_OFFER};
  assign busy_o          = state_q != IO_IDLE;
  assign done_o          = finish || (state_q == IO_DONE);

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_start_idle, start_i, state_q == IO_IDLE)
  `RB_ASSERT_IMPL(a_start_io, start_i, plan_i.txn inside {TXN_IO_READ, TXN_IO_WRITE})
  `RB_ASSERT_IMPL(
      a_read_snoops_once, start_i && plan_i.txn == TXN_IO_READ,
      plan_i.snp_op inside {SNP_NONE, SNP_ONCE} && (plan_i.snp_op == SNP_NONE) == plan_i.mem_read)
  `RB_ASSERT_IMPL(a_write_snoops_unique, start_i && plan_i.txn == TXN_IO_WRITE,
                  plan_i.snp_op inside {SNP_NONE, SNP_UNIQUE} && !plan_i.mem_read)
  `RB_ASSERT_IMPL(a_stash_only_write, start_i && plan_i.stash, plan_i.txn == TXN_IO_WRITE)
  `RB_ASSERT_IMPL(a_mrd_requested, mrd_grant_i, mrd_req_o)
  `RB_ASSERT_IMPL(a_cmd_requested, cmd_grant_i, cmd_req_o)
  `RB_ASSERT_IMPL(a_mwr_requested, mwr_grant_i, mwr_req_o)
  `RB_ASSERT_IMPL(a_late_job_requested, late_job_grant_i, late_job_req_o)
  `RB_ASSERT_IMPL(a_dat_requested, dat_grant_i, dat_req_o)
  `RB_ASSERT_IMPL(a_wdone_requested, wdone_grant_i, wdone_req_o)
  `RB_ASSERT_IMPL(a_decline_requested, decline_grant_i, decline_req_o)
  `RB_ASSERT_IMPL(a_decline_done_waited, decline_done_i,
                  state_q == IO_DECLINE_WAIT && decline_asked_q)
  `RB_ASSERT_IMPL(a_offer_answered_once, offer_answer, !answered_q)
  `RB_ASSERT_IMPL(a_offer_only_stash, state_q == IO_OFFER_REQ, stash_q && !failed_q && write_q)


  `RB_COVER(c_offer_accepted, offer_end && accept)
  `RB_COVER(c_offer_accepted_merged, offer_end && accept && merged_q && partial_q)
  `RB_COVER(c_offer_declined_merged, offer_end && !accept && merged_q && partial_q)
  `RB_COVER(c_stash_read_failed, failed_o)
  `RB_COVER(c_stash_line_read, state_q == IO_MEM_REQ && stash_q)
endmodule
