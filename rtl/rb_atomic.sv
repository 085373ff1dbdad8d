// Atomic unit: operand slots and the ALU run on data-buffer lines.
`include "rb_assert.svh"

module rb_atomic
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // slot reservation, before the DataPull
    input  logic              slot_valid_i,
    output logic              slot_ready_o,
    input  logic [HTID_W-1:0] slot_htid_i,
    output logic              slot_done_valid_o,
    output logic [HTID_W-1:0] slot_done_htid_o,

    // AtomicData taken from the mesh
    input logic                 operand_valid_i,
    input logic [   HTID_W-1:0] operand_htid_i,
    input logic [LINE_BITS-1:0] operand_data_i,

    // operation on the buffer line, whose new bytes are written back
    input  logic                        run_valid_i,
    output logic                        run_ready_o,
    input  rb_atomic_run_t              run_i,
    output logic                        line_done_valid_o,
    output logic           [HTID_W-1:0] line_done_htid_o,

    // old value into the buffer line and slot release, or release alone
    input  logic              old_valid_i,
    output logic              old_ready_o,
    input  logic [HTID_W-1:0] old_htid_i,
    input  logic              old_write_i,
    output logic              old_done_valid_o,
    output logic [HTID_W-1:0] old_done_htid_o,

    // data buffer
    output logic                  buf_rd_valid_o,
    input  logic                  buf_rd_ready_i,
    output logic [    HTID_W-1:0] buf_rd_htid_o,
    input  logic [ LINE_BITS-1:0] buf_rd_data_i,
    output logic                  buf_wr_valid_o,
    input  logic                  buf_wr_ready_i,
    output logic [    HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BYTES-1:0] buf_wr_strb_o,
    output logic [ LINE_BITS-1:0] buf_wr_data_o
);

  localparam int SLOT_W = $clog2(ATOMIC_SLOTS);
  localparam int WORD_W = 64;
  localparam int WORDS = LINE_BITS / WORD_W;
  localparam int OPERAND_W = 2 * WORD_W;  // operand, then the CAS compare value
  localparam int RESULTS = 4;  // result queue depth, also the operations in flight
  localparam int FLIGHT_W = $clog2(RESULTS + 1);
  localparam int ALU_STAGES = 3;

  typedef struct packed {
    logic [HTID_W-1:0]   htid;
    logic [1:0]          size;
    logic [OFFSET_W-1:0] offset;
    logic [WORD_W-1:0]   word;    // the aligned word that holds the new bytes
  } result_t;

  function automatic logic [SLOT_W-1:0] encode(logic [ATOMIC_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      if (onehot[s]) index = index | SLOT_W'(s);
    end
    return index;
  endfunction

  // SLOTS
  logic [ATOMIC_SLOTS-1:0]                used_q;
  logic [ATOMIC_SLOTS-1:0][   HTID_W-1:0] htid_q;
  logic [ATOMIC_SLOTS-1:0][OPERAND_W-1:0] data_q;  // operand, later the old value
  logic [ATOMIC_SLOTS-1:0]                free;
  logic [ATOMIC_SLOTS-1:0]                alloc_pick;
  logic [ATOMIC_SLOTS-1:0]                operand_match;
  logic [ATOMIC_SLOTS-1:0]                run_match;
  logic [ATOMIC_SLOTS-1:0]                old_match;
  logic [ATOMIC_SLOTS-1:0]                slot_clash;
  logic                                   alloc;
  logic                                   release_slot;

  assign free         = ~used_q;
  assign alloc_pick   = free & (~free + 1'b1);
  assign slot_ready_o = |free;
  assign alloc        = slot_valid_i && slot_ready_o;

  always_comb begin
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      operand_match[s] = used_q[s] && htid_q[s] == operand_htid_i;
      run_match[s]     = used_q[s] && htid_q[s] == run_i.htid;
      old_match[s]     = used_q[s] && htid_q[s] == old_htid_i;
      slot_clash[s]    = used_q[s] && htid_q[s] == slot_htid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q            <= '0;
      slot_done_valid_o <= 1'b0;
    end else begin
      used_q            <= (used_q & ~(release_slot ? old_match : '0)) | (alloc ? alloc_pick : '0);
      slot_done_valid_o <= alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) slot_done_htid_o <= slot_htid_i;
  end

  // RUN: READ THE LINE, THEN THE ALU
  // The line is registered out of the buffer before the ALU, because the RAM output has no
  // time left for the ALU's word select.
  logic                                          run_accept;
  logic           [  FLIGHT_W-1:0]               flight_q;
  logic                                          result_pop;
  logic                                          read_valid_q;
  rb_atomic_run_t                                read_run_q;
  logic           [    SLOT_W-1:0]               read_slot_q;
  logic           [ OPERAND_W-1:0]               read_operand_q;
  logic                                          alu_valid_q;
  rb_atomic_run_t                                alu_run_q;
  logic           [    SLOT_W-1:0]               alu_slot_q;
  logic           [ OPERAND_W-1:0]               alu_operand_q;
  logic           [ LINE_BITS-1:0]               alu_line_q;
  logic           [ALU_STAGES-1:0][  SLOT_W-1:0] stage_slot_q;
  logic           [ALU_STAGES-1:0][         1:0] stage_size_q;
  logic           [ALU_STAGES-1:0][OFFSET_W-1:0] stage_offset_q;

  assign buf_rd_valid_o = run_valid_i && (flight_q < FLIGHT_W'(RESULTS));
  assign buf_rd_htid_o  = run_i.htid;
  assign run_ready_o    = buf_rd_ready_i && (flight_q < FLIGHT_W'(RESULTS));
  assign run_accept     = run_valid_i && run_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q     <= '0;
      read_valid_q <= 1'b0;
      alu_valid_q  <= 1'b0;
    end else begin
      flight_q     <= flight_q + FLIGHT_W'(run_accept) - FLIGHT_W'(result_pop);
      read_valid_q <= run_accept;
      alu_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_accept) begin
      read_run_q     <= run_i;
      read_slot_q    <= encode(run_match);
      read_operand_q <= data_q[encode(run_match)];
    end
    if (read_valid_q) begin
      alu_run_q     <= read_run_q;
      alu_slot_q    <= read_slot_q;
      alu_operand_q <= read_operand_q;
      alu_line_q    <= buf_rd_data_i;
    end
    stage_slot_q   <= {stage_slot_q[ALU_STAGES-2:0], alu_slot_q};
    stage_size_q   <= {stage_size_q[ALU_STAGES-2:0], alu_run_q.size};
    stage_offset_q <= {stage_offset_q[ALU_STAGES-2:0], alu_run_q.offset};
  end

  logic                 result_valid;
  logic [   HTID_W-1:0] result_htid;
  logic [LINE_BITS-1:0] result_line;
  logic [LINE_BITS-1:0] result_old;
  logic [   SLOT_W-1:0] result_slot;
  logic [ OFFSET_W-1:0] result_offset;

  rb_atomic_alu u_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (alu_valid_q),
      .op_i    (alu_run_q.op),
      .size_i  (alu_run_q.size),
      .offset_i(alu_run_q.offset),
      .tag_i   (alu_run_q.htid),
      .line_i  (alu_line_q),
      .data_i  ({{(LINE_BITS - OPERAND_W) {1'b0}}, alu_operand_q}),
      .valid_o (result_valid),
      .tag_o   (result_htid),
      .line_o  (result_line),
      .old_o   (result_old)
  );

  assign result_slot   = stage_slot_q[ALU_STAGES-1];
  assign result_offset = stage_offset_q[ALU_STAGES-1];

  // SLOT DATA
  // The operand is read as the run starts, so the slot then keeps the old value for CompData.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      if (alloc && alloc_pick[s]) htid_q[s] <= slot_htid_i;
      if (operand_valid_i && operand_match[s]) begin
        data_q[s] <= operand_data_i[OPERAND_W-1:0];
      end else if (result_valid && result_slot == SLOT_W'(s)) begin
        data_q[s][WORD_W-1:0] <= result_old[WORD_W-1:0];
      end
    end
  end

  // RESULT QUEUE
  // Only the word that holds the operand bytes is kept, and it is written under a byte mask,
  // since the rest of the buffer line is already the line the ALU read.
  result_t result_in;
  result_t result_head;
  logic    result_empty;
  logic    result_full;

  always_comb begin
    result_in.htid   = result_htid;
    result_in.size   = stage_size_q[ALU_STAGES-1];
    result_in.offset = result_offset;
    result_in.word   = result_line[result_offset[OFFSET_W-1-:$clog2(WORDS)]*WORD_W+:WORD_W];
  end

  rb_fifo #(
      .DEPTH(RESULTS),
      .WIDTH($bits(result_t))
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (result_valid),
      .push_data_i(result_in),
      .full_o     (result_full),
      .pop_i      (result_pop),
      .pop_data_o (result_head),
      .empty_o    (result_empty),
      .count_o    ()
  );

  // BUFFER WRITES
  // Results go first, so the operations in flight always drain. An old value is staged in a
  // register on its way out, which keeps the slot lookup off the buffer's write select.
  logic [LINE_BYTES-1:0] result_strb;
  logic                  old_accept;
  logic                  old_drain;
  logic                  stage_valid_q;
  logic                  stage_write_q;
  logic [    HTID_W-1:0] stage_htid_q;
  logic [    WORD_W-1:0] stage_value_q;

  always_comb begin
    for (int k = 0; k < LINE_BYTES; k++) begin
      result_strb[k] = ((OFFSET_W'(k) ^ result_head.offset) >> result_head.size) == '0;
    end
  end

  assign result_pop     = !result_empty && buf_wr_ready_i;
  assign old_ready_o    = !stage_valid_q;
  assign old_accept     = old_valid_i && old_ready_o;
  assign release_slot   = old_accept;
  assign old_drain      = stage_valid_q && (!stage_write_q || (result_empty && buf_wr_ready_i));

  assign buf_wr_valid_o = !result_empty || (stage_valid_q && stage_write_q);
  assign buf_wr_htid_o  = result_empty ? stage_htid_q : result_head.htid;
  assign buf_wr_strb_o  = result_empty ? '1 : result_strb;
  assign buf_wr_data_o  = result_empty ? LINE_BITS'(stage_value_q) : {WORDS{result_head.word}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q     <= 1'b0;
      line_done_valid_o <= 1'b0;
      old_done_valid_o  <= 1'b0;
    end else begin
      if (old_accept) stage_valid_q <= 1'b1;
      else if (old_drain) stage_valid_q <= 1'b0;
      line_done_valid_o <= result_pop;
      old_done_valid_o  <= old_drain;
    end
  end

  always_ff @(posedge clk_i) begin
    if (old_accept) begin
      stage_write_q <= old_write_i;
      stage_htid_q  <= old_htid_i;
      stage_value_q <= data_q[encode(old_match)][WORD_W-1:0];
    end
    if (result_pop) line_done_htid_o <= result_head.htid;
    if (old_drain) old_done_htid_o <= stage_htid_q;
  end

  // CHECKS
  `RB_ASSERT_IMPL(SlotHtidUnique, alloc, slot_clash == '0)
  `RB_ASSERT_IMPL(OperandHasSlot, operand_valid_i, $onehot(operand_match))
  `RB_ASSERT_IMPL(RunHasSlot, run_accept, $onehot(run_match))
  `RB_ASSERT_IMPL(OldHasSlot, old_valid_i, $onehot(old_match))
  `RB_ASSERT_IMPL(ResultHasRoom, result_valid, !result_full)
  `RB_ASSERT(FlightBounded, flight_q <= FLIGHT_W'(RESULTS))
  `RB_ASSERT_IMPL(ResultTagged, result_valid,
                  result_htid == htid_q[result_slot] && used_q[result_slot])
  `RB_ASSERT_HANDSHAKE(SlotHandshake, slot_valid_i, slot_ready_o, slot_htid_i)
  `RB_ASSERT_HANDSHAKE(RunHandshake, run_valid_i, run_ready_o, run_i)
  `RB_ASSERT_HANDSHAKE(OldHandshake, old_valid_i, old_ready_o, {old_htid_i, old_write_i})
  `RB_ASSERT_KNOWN(ValidKnown, {slot_valid_i, operand_valid_i, run_valid_i, old_valid_i})
  `RB_ASSERT_KNOWN(OutputsKnown, {slot_done_valid_o, line_done_valid_o, old_done_valid_o,
                                  buf_rd_valid_o, buf_wr_valid_o})

  `RB_COVER(AllSlotsUsed, used_q == '1)
  `RB_COVER(ResultWaitsForPort, !result_empty && !buf_wr_ready_i)
  `RB_COVER(RunsBackToBack, run_accept && read_valid_q)

  // Bytes 16 to 63 of the AtomicData line and of the old-value line carry nothing.
  logic unused_data;
  assign unused_data = ^{operand_data_i[LINE_BITS-1:OPERAND_W], result_old[LINE_BITS-1:WORD_W]};

endmodule
