// Write side of an I/O port, which checks each burst and gathers its beats into lines.
`include "rb_assert.svh"

module rb_io_write
  import rb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               open_i,

    // AXI4 write address and data
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [   IO_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [ IO_USER_W-1:0] awuser_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,

    // one segment per line visit, registered
    output logic segment_valid_o,
    input logic segment_ready_i,
    output logic [LINE_W-1:0] segment_line_o,
    output logic [IO_ID_W-1:0] segment_id_o,
    output logic [LINE_BITS-1:0] segment_data_o,
    output logic [LINE_BYTES-1:0] segment_strb_o,
    output logic segment_last_o,  // last segment of the burst
    output logic segment_refused_o,  // a refused burst has only its last segment
    output logic segment_keep_o,  // start line of a wrap, visited again at the end
    output logic segment_again_o,  // that second visit
    output logic segment_stash_o,  // the burst stashes its lines to segment_target_o
    output logic [AGENT_W-1:0] segment_target_o,

    // refusal and bad-stash log
    output logic    err_valid_o,
    output rb_err_t err_o,
    input  logic    err_taken_i
);

  localparam int UPPER_W = LINE_W - 6;
  localparam int BYTE_W = 8;

  // ADDRESS INTAKE
  logic                   head_valid;
  logic                   head_pop;
  logic [    IO_ID_W-1:0] head_id;
  logic [    UPPER_W-1:0] head_upper;
  logic [           11:0] head_low;
  logic [            7:0] head_len;
  logic [            2:0] head_size;
  logic [            2:0] head_reason;
  logic                   head_wrap;
  logic [           11:0] head_wrap_mask;
  logic                   head_single;
  logic                   head_stash;
  logic                   head_bad_stash;
  logic [STASH_TGT_W-1:0] head_target;

  rb_io_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .open_i          (open_i),
      .valid_i         (awvalid_i),
      .ready_o         (awready_o),
      .id_i            (awid_i),
      .addr_i          (awaddr_i),
      .len_i           (awlen_i),
      .size_i          (awsize_i),
      .burst_i         (awburst_i),
      .user_i          (awuser_i),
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
      .head_visit_o    (),
      .head_stash_o    (head_stash),
      .head_bad_stash_o(head_bad_stash),
      .head_target_o   (head_target)
  );

  // BURST STATE
  logic                     busy_q;
  logic                     refused_q;
  logic    [   IO_ID_W-1:0] id_q;
  logic    [          11:0] addr_q;  // PA[11:0] of the next beat
  logic    [   UPPER_W-1:0] upper_q;  // PA[47:16]
  logic    [           2:0] size_q;
  logic    [           7:0] left_q;  // beats after the next one
  logic    [          11:0] wrap_mask_q;
  logic                     single_q;
  logic                     revisit_q;  // wrap that starts inside a line and ends in it again
  logic                     first_q;  // next beat is in the first segment
  logic                     stash_q;
  logic    [   AGENT_W-1:0] target_q;
  logic                     err_q;
  rb_err_t                  err_info_q;

  // BEAT LANES
  logic    [  OFFSET_W-1:0] size_mask;
  logic    [  OFFSET_W-1:0] lane_low;
  logic    [  OFFSET_W-1:0] lane_high;
  logic    [LINE_BYTES-1:0] lanes;
  logic    [LINE_BYTES-1:0] beat_strb;
  logic                     beat_last;
  logic                     segment_end;
  logic    [          11:0] next_addr;

  assign size_mask = OFFSET_W'((7'd1 << size_q) - 7'd1);
  assign lane_low  = addr_q[OFFSET_W-1:0];
  assign lane_high = addr_q[OFFSET_W-1:0] | size_mask;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      lanes[b] = (OFFSET_W'(b) >= lane_low) && (OFFSET_W'(b) <= lane_high);
    end
  end

  // A master must keep strobes outside the beat's lanes low. Any that are set are dropped.
  assign beat_strb = wstrb_i & lanes;
  assign beat_last = (left_q == '0);
  assign segment_end = beat_last || ((lane_high == '1) && !single_q);
  assign next_addr = ((({addr_q[11:OFFSET_W], lane_high}) + 12'd1) & wrap_mask_q) |
                     (addr_q & ~wrap_mask_q);

  // BEAT ACCEPT
  logic segment_room;
  logic beat_fire;
  logic segment_load;

  assign segment_room = !segment_valid_o || segment_ready_i;
  // A beat that closes no segment needs no room. A refused burst closes only its last.
  assign wready_o = busy_q && (segment_room || (refused_q ? !beat_last : !segment_end));
  assign beat_fire = wvalid_i && wready_o;
  assign segment_load = beat_fire && segment_end && (!refused_q || beat_last);

  // LOAD
  logic load_room;
  logic load;
  logic head_refused;
  logic head_logged;  // refused, or a good burst with a bad stash target

  assign head_refused = (head_reason != '0);
  assign head_logged  = head_refused || head_bad_stash;
  assign load_room    = !busy_q || (beat_fire && beat_last);
  assign load         = load_room && head_valid && !(head_logged && err_q && !err_taken_i);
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
      wrap_mask_q <= '0;
      single_q    <= 1'b0;
      revisit_q   <= 1'b0;
      first_q     <= 1'b0;
      stash_q     <= 1'b0;
      target_q    <= '0;
    end else if (load) begin
      busy_q      <= 1'b1;
      refused_q   <= head_refused;
      id_q        <= head_id;
      addr_q      <= head_low;
      upper_q     <= head_upper;
      size_q      <= head_size;
      left_q      <= head_len;
      wrap_mask_q <= head_wrap_mask;
      single_q    <= head_single;
      revisit_q   <= !head_refused && head_wrap && !head_single && (head_low[OFFSET_W-1:0] != '0);
      first_q     <= 1'b1;
      stash_q     <= head_stash;
      target_q    <= head_target[AGENT_W-1:0];
    end else if (beat_fire) begin
      if (beat_last) begin
        busy_q <= 1'b0;
      end
      addr_q <= next_addr;
      left_q <= left_q - 8'd1;
      if (segment_end) begin
        first_q <= 1'b0;
      end
    end
  end

  // LINE GATHER
  logic [ LINE_BITS-1:0] gather_data_q;
  logic [LINE_BYTES-1:0] gather_strb_q;
  logic [ LINE_BITS-1:0] merged_data;
  logic [LINE_BYTES-1:0] merged_strb;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      merged_data[b*BYTE_W+:BYTE_W] = beat_strb[b] ? wdata_i[b*BYTE_W+:BYTE_W] :
                                                     gather_data_q[b*BYTE_W+:BYTE_W];
    end
  end
  assign merged_strb = gather_strb_q | beat_strb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_strb_q <= '0;
    end else if (beat_fire && !refused_q) begin
      gather_strb_q <= segment_end ? '0 : merged_strb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && !refused_q && !segment_end) begin
      gather_data_q <= merged_data;
    end
  end

  // SEGMENT REGISTER
  logic                  segment_valid_q;
  logic [    LINE_W-1:0] segment_line_q;
  logic [   IO_ID_W-1:0] segment_id_q;
  logic                  segment_last_q;
  logic                  segment_refused_q;
  logic                  segment_keep_q;
  logic                  segment_again_q;
  logic [ LINE_BITS-1:0] segment_data_q;
  logic [LINE_BYTES-1:0] segment_strb_q;
  logic                  segment_stash_q;
  logic [   AGENT_W-1:0] segment_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_valid_q   <= 1'b0;
      segment_line_q    <= '0;
      segment_id_q      <= '0;
      segment_last_q    <= 1'b0;
      segment_refused_q <= 1'b0;
      segment_keep_q    <= 1'b0;
      segment_again_q   <= 1'b0;
      segment_strb_q    <= '0;
      segment_stash_q   <= 1'b0;
      segment_target_q  <= '0;
    end else if (segment_load) begin
      segment_valid_q   <= 1'b1;
      segment_line_q    <= {upper_q, addr_q[11:OFFSET_W]};
      segment_id_q      <= id_q;
      segment_last_q    <= beat_last;
      segment_refused_q <= refused_q;
      segment_keep_q    <= revisit_q && first_q;
      segment_again_q   <= revisit_q && beat_last;
      segment_strb_q    <= refused_q ? '0 : merged_strb;
      segment_stash_q   <= stash_q;
      segment_target_q  <= target_q;
    end else if (segment_ready_i) begin
      segment_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (segment_load) begin
      segment_data_q <= merged_data;
    end
  end

  assign segment_valid_o   = segment_valid_q;
  assign segment_line_o    = segment_line_q;
  assign segment_id_o      = segment_id_q;
  assign segment_data_o    = segment_data_q;
  assign segment_strb_o    = segment_strb_q;
  assign segment_last_o    = segment_last_q;
  assign segment_refused_o = segment_refused_q;
  assign segment_keep_o    = segment_keep_q;
  assign segment_again_o   = segment_again_q;
  assign segment_stash_o   = segment_stash_q;
  assign segment_target_o  = segment_target_q;

  // REFUSAL AND BAD-STASH LOG
  // The entry follows the queue head while the log is free, so the burst load
  // drives only the valid bit and the handshake stays off the entry's enables.
  // A refused burst is logged for its refusal alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      err_info_q <= '0;
    end else begin
      if (load && head_logged) begin
        err_q <= 1'b1;
      end else if (err_taken_i) begin
        err_q <= 1'b0;
      end
      if (head_valid && (!err_q || err_taken_i)) begin
        if (head_refused) begin
          err_info_q.code <= ERR_IO;
          err_info_q.info <= {11'd0, 1'b1, head_id, 3'd0, head_reason, 2'(PORT)};
        end else begin
          err_info_q.code <= ERR_BAD_STASH;
          err_info_q.info <= {1'b1, 2'd0, head_target, head_id, 6'd0, 2'(PORT)};
        end
      end
    end
  end

  assign err_valid_o = err_q;
  assign err_o       = err_info_q;

  // CHECKS
  `RB_ASSERT_HANDSHAKE(SegmentHeld, segment_valid_o, segment_ready_i, {
                       segment_line_o, segment_id_o, segment_strb_o, segment_last_o,
                       segment_refused_o, segment_stash_o, segment_target_o})
  `RB_ASSERT_IMPL(TakenOnlyWhenValid, err_taken_i, err_q)
  `RB_ASSERT_IMPL(NoReadyBeforeOpen, !open_i, !awready_o && !wready_o)
  `RB_ASSERT_IMPL(LastMatchesLength, beat_fire, wlast_i == beat_last)

endmodule
