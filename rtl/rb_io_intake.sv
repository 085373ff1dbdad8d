// Registered AXI4 address intake of an I/O port, with the burst check and a two-entry queue.
`include "rb_assert.svh"

module rb_io_intake
  import rb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               open_i,

    // AXI4 read or write address
    input  logic                  valid_i,
    output logic                  ready_o,
    input  logic [   IO_ID_W-1:0] id_i,
    input  logic [AXI_ADDR_W-1:0] addr_i,
    input  logic [           7:0] len_i,
    input  logic [           2:0] size_i,
    input  logic [           1:0] burst_i,
    input  logic [ IO_USER_W-1:0] user_i,   // AWUSER, zero on the read side

    // checked burst at the queue head
    output logic                   head_valid_o,
    input  logic                   head_pop_i,
    output logic [    IO_ID_W-1:0] head_id_o,
    output logic [AXI_ADDR_W-1:16] head_upper_o,
    output logic [           11:0] head_low_o,        // PA[11:0]
    output logic [            7:0] head_len_o,
    output logic [            2:0] head_size_o,
    output logic [            2:0] head_reason_o,     // 0 when the burst is good
    output logic                   head_wrap_o,
    output logic [           11:0] head_wrap_mask_o,
    output logic                   head_single_o,     // every beat falls in the start line
    output logic [            5:0] head_visit_o,      // beats of the first line visit, minus one
    output logic                   head_stash_o,      // stash to an agent of the build
    output logic                   head_bad_stash_o,  // stash to a target beyond the agents
    output logic [STASH_TGT_W-1:0] head_target_o
);

  localparam int USER_STASH = 0;
  localparam int USER_TARGET_LSB = 1;

  // INTAKE REGISTER
  // The address is registered before the check because the inputs arrive late
  // in the cycle. READY looks only at registers, and the register moves on
  // whenever the queue has room, so one address per cycle still passes.
  logic                  valid_q;
  logic [   IO_ID_W-1:0] id_q;
  logic [AXI_ADDR_W-1:0] addr_q;
  logic [           7:0] len_q;
  logic [           2:0] size_q;
  logic [           1:0] burst_q;
  logic [ IO_USER_W-1:0] user_q;
  logic                  queue_full;
  logic                  queue_empty;
  logic                  push;
  logic                  take;

  assign push    = valid_q && !queue_full;
  assign ready_o = open_i && (!valid_q || !queue_full);
  assign take    = valid_i && ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (take) begin
      valid_q <= 1'b1;
    end else if (push) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      id_q    <= id_i;
      addr_q  <= addr_i;
      len_q   <= len_i;
      size_q  <= size_i;
      burst_q <= burst_i;
      user_q  <= user_i;
    end
  end

  // BURST CHECK
  logic [ 2:0] reason;
  logic        wrap;
  logic [11:0] wrap_mask;
  logic        single;

  rb_io_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_q),
      .slice_id_i   (slice_id_i),
      .addr_i       (addr_q),
      .len_i        (len_q),
      .size_i       (size_q),
      .burst_i      (burst_q),
      .reason_o     (reason),
      .wrap_o       (wrap),
      .wrap_mask_o  (wrap_mask),
      .single_line_o(single)
  );

  // STASH REQUEST
  logic [STASH_TGT_W-1:0] target;
  logic                   target_in_range;

  assign target          = user_q[USER_TARGET_LSB+:STASH_TGT_W];
  assign target_in_range = target < STASH_TGT_W'(AGENTS);

  // FIRST VISIT
  // The first visit runs from the start lanes to the line end, and every later
  // one is a whole line. Its length goes into the queue, so no shifter sits
  // between the read side's burst state and its segment.
  logic [OFFSET_W-1:0] size_mask;
  logic [         6:0] rest;  // bytes from the start lanes to the line end
  logic [         5:0] visit;

  assign size_mask = OFFSET_W'((7'd1 << size_q) - 7'd1);
  assign rest      = 7'd64 - {1'b0, addr_q[OFFSET_W-1:0] & ~size_mask};
  assign visit     = 6'((rest >> size_q) - 7'd1);

  // ADDRESS QUEUE
  typedef struct packed {
    logic [IO_ID_W-1:0]     id;
    logic [AXI_ADDR_W-1:16] upper;
    logic [11:0]            low;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [2:0]             reason;
    logic                   wrap;
    logic [11:0]            wrap_mask;
    logic                   single;
    logic [5:0]             visit;
    logic                   stash;
    logic                   bad_stash;
    logic [STASH_TGT_W-1:0] target;
  } address_t;

  address_t entry;
  address_t head;

  always_comb begin
    entry.id        = id_q;
    entry.upper     = addr_q[AXI_ADDR_W-1:16];
    entry.low       = addr_q[11:0];
    entry.len       = len_q;
    entry.size      = size_q;
    entry.reason    = reason;
    entry.wrap      = wrap;
    entry.wrap_mask = wrap_mask;
    entry.single    = single;
    entry.visit     = visit;
    entry.stash     = user_q[USER_STASH] && target_in_range;
    entry.bad_stash = user_q[USER_STASH] && !target_in_range;
    entry.target    = target;
  end

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(address_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_data_i(entry),
      .full_o     (queue_full),
      .pop_i      (head_pop_i),
      .pop_data_o (head),
      .empty_o    (queue_empty),
      .count_o    ()
  );

  assign head_valid_o     = !queue_empty;
  assign head_id_o        = head.id;
  assign head_upper_o     = head.upper;
  assign head_low_o       = head.low;
  assign head_len_o       = head.len;
  assign head_size_o      = head.size;
  assign head_reason_o    = head.reason;
  assign head_wrap_o      = head.wrap;
  assign head_wrap_mask_o = head.wrap_mask;
  assign head_single_o    = head.single;
  assign head_visit_o     = head.visit;
  assign head_stash_o     = head.stash;
  assign head_bad_stash_o = head.bad_stash;
  assign head_target_o    = head.target;

  // CHECKS
  `RB_ASSERT_IMPL(NoReadyBeforeOpen, !open_i, !ready_o)
  `RB_ASSERT_IMPL(PopOnlyWhenValid, head_pop_i, head_valid_o)
  `RB_ASSERT_HANDSHAKE(IntakeHeld, valid_q, !queue_full, {id_q, addr_q, len_q, size_q, burst_q,
                                                          user_q})
  `RB_ASSERT_IMPL(UserKnown, valid_q, !$isunknown(user_q))

endmodule
