// Read side of an I/O port, which checks each burst and splits it into line visits.
`include "rb_assert.svh"

module rb_io_read
  import rb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               open_i,

    // AXI4 read address
    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [   IO_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,

    // one segment per line visit, in beat order
    output logic               segment_valid_o,
    input  logic               segment_ready_i,
    output logic [ LINE_W-1:0] segment_line_o,
    output logic [IO_ID_W-1:0] segment_id_o,
    output logic [        7:0] segment_beats_o,    // beats minus one
    output logic               segment_last_o,     // last segment of the burst
    output logic               segment_refused_o,
    output logic               segment_keep_o,     // start line of a wrap, visited again at the end
    output logic               segment_again_o,    // that second visit, which reuses its slot

    // refusal log
    output logic    err_valid_o,
    output rb_err_t err_o,
    input  logic    err_taken_i
);

  localparam int UPPER_W = LINE_W - 6;

  // BURST CHECK
  // The check runs on the incoming address, so the queue head holds its result
  // and the burst state loads straight from it.
  logic [ 2:0] in_reason;
  logic        in_wrap;
  logic [11:0] in_wrap_mask;
  logic        in_single;

  rb_io_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (arvalid_i),
      .slice_id_i   (slice_id_i),
      .addr_i       (araddr_i),
      .len_i        (arlen_i),
      .size_i       (arsize_i),
      .burst_i      (arburst_i),
      .reason_o     (in_reason),
      .wrap_o       (in_wrap),
      .wrap_mask_o  (in_wrap_mask),
      .single_line_o(in_single)
  );

  // VISIT LENGTHS
  // The first visit runs from the start lanes to the line end, and every later
  // one is a whole line. The first is worked out here, so no shifter sits
  // between the burst state and the segment.
  logic [OFFSET_W-1:0] in_size_mask;
  logic [         6:0] in_rest;  // bytes from the start lanes to the line end
  logic [         5:0] in_visit;

  assign in_size_mask = OFFSET_W'((7'd1 << arsize_i) - 7'd1);
  assign in_rest = 7'd64 - {1'b0, araddr_i[OFFSET_W-1:0] & ~in_size_mask};
  assign in_visit = 6'((in_rest >> arsize_i) - 7'd1);

  // ADDRESS QUEUE
  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    logic [UPPER_W-1:0] upper;      // PA[47:16]
    logic [11:0]        low;        // PA[11:0]
    logic [7:0]         len;
    logic [2:0]         size;
    logic [2:0]         reason;
    logic               wrap;
    logic [11:0]        wrap_mask;
    logic               single;
    logic [5:0]         visit;      // beats of the first visit, minus one
  } address_t;

  address_t in_address;
  address_t head;
  logic     ar_full;
  logic     ar_empty;
  logic     ar_pop;

  always_comb begin
    in_address.id        = arid_i;
    in_address.upper     = araddr_i[AXI_ADDR_W-1:16];
    in_address.low       = araddr_i[11:0];
    in_address.len       = arlen_i;
    in_address.size      = arsize_i;
    in_address.reason    = in_reason;
    in_address.wrap      = in_wrap;
    in_address.wrap_mask = in_wrap_mask;
    in_address.single    = in_single;
    in_address.visit     = in_visit;
  end

  assign arready_o = open_i && !ar_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(address_t))
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (arvalid_i && arready_o),
      .push_data_i(in_address),
      .full_o     (ar_full),
      .pop_i      (ar_pop),
      .pop_data_o (head),
      .empty_o    (ar_empty),
      .count_o    ()
  );

  // BURST STATE
  logic                  busy_q;
  logic                  refused_q;
  logic    [IO_ID_W-1:0] id_q;
  logic    [       11:0] addr_q;  // PA[11:0] of the next beat
  logic    [UPPER_W-1:0] upper_q;  // PA[47:16]
  logic    [        2:0] size_q;
  logic    [        7:0] left_q;  // beats still to place, minus one
  logic    [        5:0] visit_q;  // beats of the next visit if it is not the last, minus one
  logic                  last_q;  // the next visit is the last
  logic    [       11:0] wrap_mask_q;
  logic                  revisit_q;  // wrap that starts inside a line and ends in it again
  logic                  first_q;
  logic                  err_q;
  rb_err_t               err_info_q;

  // SEGMENT
  logic                  segment_last;
  logic    [        7:0] segment_beats;  // minus one
  logic    [        7:0] left_after;
  logic    [        5:0] full_visit;
  logic                  segment_fire;
  logic    [       11:0] line_base;
  logic    [       11:0] next_addr;

  assign segment_last = last_q;
  assign segment_beats = segment_last ? left_q : {2'd0, visit_q};
  assign left_after = left_q - {2'd0, visit_q} - 8'd1;
  assign full_visit = 6'((7'd64 >> size_q) - 7'd1);
  assign segment_fire = segment_valid_o && segment_ready_i;

  // The next line wraps inside the container. An INCR burst never reaches the
  // 4 KiB boundary, because one that crosses it is refused.
  assign line_base = {addr_q[11:OFFSET_W], {OFFSET_W{1'b0}}};
  assign next_addr = ((line_base + 12'(LINE_BYTES)) & wrap_mask_q) | (addr_q & ~wrap_mask_q);

  assign segment_valid_o = busy_q;
  assign segment_line_o = {upper_q, addr_q[11:OFFSET_W]};
  assign segment_id_o = id_q;
  assign segment_beats_o = segment_beats;
  assign segment_last_o = segment_last;
  assign segment_refused_o = refused_q;
  assign segment_keep_o = revisit_q && first_q;
  assign segment_again_o = revisit_q && segment_last;

  // LOAD
  // A refused burst loads only while its log entry can be held.
  logic load_room;
  logic load;
  logic head_refused;

  assign head_refused = (head.reason != '0);
  assign load_room    = !busy_q || (segment_fire && segment_last);
  assign load         = load_room && !ar_empty && !(head_refused && err_q && !err_taken_i);
  assign ar_pop       = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      refused_q   <= 1'b0;
      id_q        <= '0;
      addr_q      <= '0;
      upper_q     <= '0;
      size_q      <= '0;
      left_q      <= '0;
      visit_q     <= '0;
      last_q      <= 1'b0;
      wrap_mask_q <= '0;
      revisit_q   <= 1'b0;
      first_q     <= 1'b0;
    end else if (load) begin
      busy_q      <= 1'b1;
      refused_q   <= head_refused;
      id_q        <= head.id;
      addr_q      <= head.low;
      upper_q     <= head.upper;
      size_q      <= head.size;
      left_q      <= head.len;
      visit_q     <= head.visit;
      last_q      <= head_refused || head.single || (head.len <= {2'd0, head.visit});
      wrap_mask_q <= head.wrap_mask;
      revisit_q   <= !head_refused && head.wrap && !head.single && (head.low[OFFSET_W-1:0] != '0);
      first_q     <= 1'b1;
    end else if (segment_fire) begin
      if (segment_last) begin
        busy_q <= 1'b0;
      end
      addr_q  <= next_addr;
      left_q  <= left_after;
      visit_q <= full_visit;
      last_q  <= (left_after <= {2'd0, full_visit});
      first_q <= 1'b0;
    end
  end

  // REFUSAL LOG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      err_info_q <= '0;
    end else if (load && head_refused) begin
      err_q           <= 1'b1;
      err_info_q.code <= ERR_IO;
      err_info_q.info <= {11'd0, 1'b0, head.id, 3'd0, head.reason, 2'(PORT)};
    end else if (err_taken_i) begin
      err_q <= 1'b0;
    end
  end

  assign err_valid_o = err_q;
  assign err_o       = err_info_q;

  // CHECKS
  `RB_ASSERT_HANDSHAKE(SegmentHeld, segment_valid_o, segment_ready_i, {
                       segment_line_o, segment_id_o, segment_beats_o, segment_last_o,
                       segment_refused_o})
  `RB_ASSERT_IMPL(SegmentBeatsInLine, segment_valid_o && !segment_last, segment_beats < 8'd64)
  `RB_ASSERT_IMPL(TakenOnlyWhenValid, err_taken_i, err_q)
  `RB_ASSERT_IMPL(NoReadyBeforeOpen, !open_i, !arready_o)

endmodule
