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

  // ADDRESS INTAKE
  logic               head_valid;
  logic               head_pop;
  logic [IO_ID_W-1:0] head_id;
  logic [UPPER_W-1:0] head_upper;
  logic [       11:0] head_low;
  logic [        7:0] head_len;
  logic [        2:0] head_size;
  logic [        2:0] head_reason;
  logic               head_wrap;
  logic [       11:0] head_wrap_mask;
  logic               head_single;
  logic [        5:0] head_visit;

  rb_io_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .open_i          (open_i),
      .valid_i         (arvalid_i),
      .ready_o         (arready_o),
      .id_i            (arid_i),
      .addr_i          (araddr_i),
      .len_i           (arlen_i),
      .size_i          (arsize_i),
      .burst_i         (arburst_i),
      .user_i          ('0),
      .head_valid_o    (head_valid),
      .head_pop_i      (head_pop),
      .head_id_o       (head_id),
      .head_upper_o    (head_upper),
      .head_low_o      (head_low),
      .head_len_o      (head_len),
      .head_size_o     (head_size),
      .head_reason_o   (head_reason),
      .head_wrap_o     (head_wrap),
      .head_wrap_mask_o(head_wrap_mask),
      .head_single_o   (head_single),
      .head_visit_o    (head_visit),
      .head_stash_o    (),
      .head_bad_stash_o(),
      .head_target_o   ()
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

  assign head_refused = (head_reason != '0);
  assign load_room    = !busy_q || (segment_fire && segment_last);
  assign load         = load_room && head_valid && !(head_refused && err_q && !err_taken_i);
  assign head_pop     = load;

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
      id_q        <= head_id;
      addr_q      <= head_low;
      upper_q     <= head_upper;
      size_q      <= head_size;
      left_q      <= head_len;
      visit_q     <= head_visit;
      last_q      <= head_refused || head_single || (head_len <= {2'd0, head_visit});
      wrap_mask_q <= head_wrap_mask;
      revisit_q   <= !head_refused && head_wrap && !head_single && (head_low[OFFSET_W-1:0] != '0);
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
  // The entry follows the queue head while the log is free, so the burst load
  // drives only the valid bit and the handshake stays off the entry's enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      err_info_q <= '0;
    end else begin
      if (load && head_refused) begin
        err_q <= 1'b1;
      end else if (err_taken_i) begin
        err_q <= 1'b0;
      end
      if (head_valid && (!err_q || err_taken_i)) begin
        err_info_q.code <= ERR_IO;
        err_info_q.info <= {11'd0, 1'b0, head_id, 3'd0, head_reason, 2'(PORT)};
      end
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
