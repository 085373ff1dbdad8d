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

  localparam int AR_W = IO_ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int UPPER_W = LINE_W - 6;

  // ADDRESS QUEUE
  logic                  ar_full;
  logic                  ar_empty;
  logic                  ar_pop;
  logic [   IO_ID_W-1:0] head_id;
  logic [AXI_ADDR_W-1:0] head_addr;
  logic [           7:0] head_len;
  logic [           2:0] head_size;
  logic [           1:0] head_burst;

  assign arready_o = open_i && !ar_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(AR_W)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (arvalid_i && arready_o),
      .push_data_i({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}),
      .full_o     (ar_full),
      .pop_i      (ar_pop),
      .pop_data_o ({head_id, head_addr, head_len, head_size, head_burst}),
      .empty_o    (ar_empty),
      .count_o    ()
  );

  // BURST CHECK
  logic [ 2:0] head_reason;
  logic        head_wrap;
  logic [11:0] head_wrap_mask;
  logic        head_single;

  rb_io_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (!ar_empty),
      .slice_id_i   (slice_id_i),
      .addr_i       (head_addr),
      .len_i        (head_len),
      .size_i       (head_size),
      .burst_i      (head_burst),
      .reason_o     (head_reason),
      .wrap_o       (head_wrap),
      .wrap_mask_o  (head_wrap_mask),
      .single_line_o(head_single)
  );

  // BURST STATE
  logic                   busy_q;
  logic                   refused_q;
  logic    [ IO_ID_W-1:0] id_q;
  logic    [        11:0] addr_q;  // PA[11:0] of the next beat
  logic    [ UPPER_W-1:0] upper_q;  // PA[47:16]
  logic    [         2:0] size_q;
  logic    [         8:0] remaining_q;  // beats still to place
  logic    [        11:0] wrap_mask_q;
  logic                   single_q;
  logic                   revisit_q;  // wrap that starts inside a line and ends in it again
  logic                   first_q;
  logic                   err_q;
  rb_err_t                err_info_q;

  // SEGMENT
  logic    [OFFSET_W-1:0] size_mask;
  logic    [OFFSET_W-1:0] start_offset;
  logic    [         6:0] line_rest;  // bytes from the beat's lanes to the line end
  logic    [         8:0] per_line;
  logic                   segment_last;
  logic    [         8:0] segment_beats;
  logic                   segment_fire;
  logic    [        11:0] line_base;
  logic    [        11:0] next_addr;

  assign size_mask = OFFSET_W'((7'd1 << size_q) - 7'd1);
  assign start_offset = addr_q[OFFSET_W-1:0] & ~size_mask;
  assign line_rest = 7'd64 - {1'b0, start_offset};
  assign per_line = 9'(line_rest >> size_q);
  assign segment_last = refused_q || single_q || (remaining_q <= per_line);
  assign segment_beats = segment_last ? remaining_q : per_line;
  assign segment_fire = segment_valid_o && segment_ready_i;

  // The next line wraps inside the container; INCR never reaches 4 KiB here.
  assign line_base = {addr_q[11:OFFSET_W], {OFFSET_W{1'b0}}};
  assign next_addr = ((line_base + 12'(LINE_BYTES)) & wrap_mask_q) | (addr_q & ~wrap_mask_q);

  assign segment_valid_o = busy_q;
  assign segment_line_o = {upper_q, addr_q[11:OFFSET_W]};
  assign segment_id_o = id_q;
  assign segment_beats_o = 8'(segment_beats - 9'd1);
  assign segment_last_o = segment_last;
  assign segment_refused_o = refused_q;
  assign segment_keep_o = revisit_q && first_q;
  assign segment_again_o = revisit_q && segment_last;

  // LOAD
  // A refused burst loads only while its log entry can be held.
  logic load_room;
  logic load;
  logic head_refused;

  assign head_refused = (head_reason != '0);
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
      remaining_q <= '0;
      wrap_mask_q <= '0;
      single_q    <= 1'b0;
      revisit_q   <= 1'b0;
      first_q     <= 1'b0;
    end else if (load) begin
      busy_q      <= 1'b1;
      refused_q   <= head_refused;
      id_q        <= head_id;
      addr_q      <= head_addr[11:0];
      upper_q     <= head_addr[AXI_ADDR_W-1:16];
      size_q      <= head_size;
      remaining_q <= {1'b0, head_len} + 9'd1;
      wrap_mask_q <= head_wrap_mask;
      single_q    <= head_single;
      revisit_q   <= !head_refused && head_wrap && !head_single && (head_addr[OFFSET_W-1:0] != '0);
      first_q     <= 1'b1;
    end else if (segment_fire) begin
      if (segment_last) begin
        busy_q <= 1'b0;
      end
      addr_q      <= next_addr;
      remaining_q <= remaining_q - segment_beats;
      first_q     <= 1'b0;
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
      err_info_q.info <= {11'd0, 1'b0, head_id, 3'd0, head_reason, 2'(PORT)};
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
  `RB_ASSERT_IMPL(SegmentBeatsInLine, segment_valid_o && !refused_q && !single_q,
                  segment_beats <= 9'd64)
  `RB_ASSERT_IMPL(TakenOnlyWhenValid, err_taken_i, err_q)
  `RB_ASSERT_IMPL(NoReadyBeforeOpen, !open_i, !arready_o)

endmodule
