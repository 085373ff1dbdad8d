// Refusal checks and wrap geometry of one AXI4 burst address.
`include "rb_assert.svh"

module rb_io_check
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic [AXI_ADDR_W-1:0] addr_i,
    input logic [7:0] len_i,
    input logic [2:0] size_i,
    input logic [1:0] burst_i,
    output logic [2:0] reason_o,  // 0 when the burst is good
    output logic wrap_o,
    output logic [11:0] wrap_mask_o,  // bytes of the wrap container minus one, all ones for INCR
    output logic single_line_o  // every beat falls in the start line
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int SPAN_W = 15;  // 256 beats of 64 bytes
  localparam logic [SPAN_W-1:0] PAGE_BYTES = SPAN_W'(4096);

  // Refusal reasons as logged in INFO[4:2]
  localparam logic [2:0] REASON_TYPE = 3'd1;
  localparam logic [2:0] REASON_PAGE = 3'd2;
  localparam logic [2:0] REASON_SIZE = 3'd3;
  localparam logic [2:0] REASON_WRAP = 3'd4;
  localparam logic [2:0] REASON_SLICE = 3'd5;

  logic [OFFSET_W-1:0] size_mask;
  logic [  SPAN_W-1:0] span;
  logic [        11:0] start_aligned;
  logic [  SPAN_W-1:0] end_offset;
  logic                type_bad;
  logic                size_bad;
  logic                wrap_bad;
  logic                page_bad;
  logic                slice_bad;

  // GEOMETRY
  assign size_mask = OFFSET_W'((7'd1 << size_i[2:0]) - 7'd1);
  assign span = SPAN_W'({1'b0, len_i} + 9'd1) << size_i;
  assign start_aligned = addr_i[11:0] & ~{6'd0, size_mask};
  assign end_offset = SPAN_W'(start_aligned) + span;

  assign wrap_o = (burst_i == BURST_WRAP);
  // The span is (len + 1) << size, so span - 1 needs no adder.
  assign wrap_mask_o = wrap_o ? (12'({4'd0, len_i} << size_i) | {6'd0, size_mask}) : 12'hFFF;
  assign single_line_o = wrap_o && (span <= SPAN_W'(LINE_BYTES));

  // CHECKS
  assign type_bad = (burst_i != BURST_INCR) && (burst_i != BURST_WRAP);
  assign size_bad = (size_i > 3'd6);
  assign wrap_bad  = wrap_o && (!(len_i inside {8'd1, 8'd3, 8'd7, 8'd15}) ||
                                ((addr_i[OFFSET_W-1:0] & size_mask) != '0));
  assign page_bad = !wrap_o && (end_offset > PAGE_BYTES);
  assign slice_bad = (slice_of(addr_i) != slice_id_i);

  // Reasons are taken in the order the interface lists them, so a size above
  // six is reported before the page check that depends on it.
  always_comb begin
    reason_o = '0;
    if (type_bad) reason_o = REASON_TYPE;
    else if (size_bad) reason_o = REASON_SIZE;
    else if (wrap_bad) reason_o = REASON_WRAP;
    else if (page_bad) reason_o = REASON_PAGE;
    else if (slice_bad) reason_o = REASON_SLICE;
  end

  // CHECKS ON INPUTS
  `RB_ASSERT_IMPL(AddressKnown, valid_i, !$isunknown({addr_i, len_i, size_i, burst_i}))

endmodule
