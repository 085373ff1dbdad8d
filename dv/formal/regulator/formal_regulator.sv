// Proof harness for the regulators: the level stays within its limits, and a window's tracker lines keep to the guarantee.
module formal_regulator
  import rb_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input rb_bw_ctrl_t [PARTITIONS-1:0]           ctrl_i,
    input logic        [PARTITIONS-1:0]           rd_line_i,
    input logic        [PARTITIONS-1:0][     1:0] wr_lines_i,
    input logic                                   bi_write_i,
    input logic        [    PART_W-1:0]           bi_write_part_i,
    input logic        [PARTITIONS-1:0]           waiting_i,
    input logic        [    PART_W-1:0]           watch_i,          // partition of the window
    input logic                                   window_start_i
);

  localparam int ONE_LINE = 256;
  localparam int FLOOR = -8192;
  localparam int OVERSHOOT = 5;  // lines, for picks that pay an Atomic's two lines
  localparam int ROOM_W = 24;
  localparam logic signed [ROOM_W-1:0] ROOM_MAX = ROOM_W'(1 << 20);

  logic [PARTITIONS-1:0]                 open;
  logic [PARTITIONS-1:0]                 wait_flag;
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] reads;
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] writes;
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] throttled;

  rb_regulator u_regulator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .rd_line_i      (rd_line_i),
      .wr_lines_i     (wr_lines_i),
      .bi_write_i     (bi_write_i),
      .bi_write_part_i(bi_write_part_i),
      .waiting_i      (waiting_i),
      .open_o         (open),
      .wait_o         (wait_flag),
      .reads_o        (reads),
      .writes_o       (writes),
      .throttled_o    (throttled)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // EFFECTIVE FIELDS
  // Written here from the register notes, apart from the RTL's own.
  function automatic int rate_of(rb_bw_ctrl_t c);
    if (c.rate == '0) return 1;
    if (int'(c.rate) > 512) return 512;
    return int'(c.rate);
  endfunction

  function automatic int top_of(rb_bw_ctrl_t c);
    return ONE_LINE * ((int'(c.burst) < 32) ? 32 : int'(c.burst));
  endfunction

  // PICK RULE
  // Trackers write at most two lines in a cycle. For the guarantee, a
  // tracker line is charged only in the cycle after a pick that saw the gate
  // open.
  logic [PARTITIONS-1:0] open_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_before <= '1;
    else open_before <= open;
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      assume (wr_lines_i[p] != 2'd3);
`ifdef FORMAL_GUARANTEE
      if (!open_before[p]) assume (!rd_line_i[p] && wr_lines_i[p] == '0);
`endif
    end
  end

  // LEVEL LIMITS
  // ctrl_q holds the fields that computed the level in the register.
  rb_bw_ctrl_t [PARTITIONS-1:0] ctrl_q;
  int                           level          [PARTITIONS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PARTITIONS; p++) ctrl_q[p] <= '{burst: 10'd32, rate: 10'd512, enable: 1'b0};
    end else begin
      ctrl_q <= ctrl_i;
    end
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) level[p] = int'($signed(u_regulator.level_q[p]));
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        assert (level[p] >= FLOOR);
        assert (level[p] <= top_of(ctrl_q[p]));
        if (!ctrl_q[p].enable) assert (level[p] == top_of(ctrl_q[p]));
        if (wait_flag[p]) assert (ctrl_q[p].enable);
        assert (open[p] == (!ctrl_q[p].enable || level[p] >= ONE_LINE));
        assert (u_regulator.enabled_q[p] == ctrl_q[p].enable);
`ifdef FORMAL_GUARANTEE
        // a pick seen open leaves at most four lines of room to the floor
        if (open_before[p]) assert (level[p] >= -3 * ONE_LINE);
`endif
      end
    end
  end

  // GUARANTEE
  // One window of partition watch_i, from a cycle chosen by the prover while
  // its regulator stays enabled with unchanged fields. It may start at an
  // enable, or a cycle after the fields last changed. room_q is what is left
  // of B + W x R / 256 + 5 lines after the window's tracker lines, in 1/256
  // line. It is held at ROOM_MAX, above any level, so that it cannot wrap in
  // the induction, and the cut only makes the check stricter.
  //
  // The room always covers the level and five lines, because a
  // back-invalidation write lowers the level by at least what it takes, and
  // it covers three lines for each of the two cycles that picks already
  // made can still charge.
  logic        [PART_W-1:0] watch_q;
  logic                     window_q;
  logic signed [ROOM_W-1:0] room_q;
  rb_bw_ctrl_t              ctrl_now;
  rb_bw_ctrl_t              ctrl_before;
  logic                     may_start;
  logic                     in_window;
  logic        [       2:0] lines;
  logic signed [ROOM_W-1:0] room_sum;
  logic signed [ROOM_W-1:0] room_d;
  int                       pending_lines;

  assign ctrl_now = ctrl_i[watch_i];
  assign ctrl_before = ctrl_q[watch_i];
  assign may_start = ctrl_now.enable && (!ctrl_before.enable || ctrl_now == ctrl_before);
  assign in_window = (window_q && ctrl_now.enable && ctrl_now == ctrl_before)
      || (!window_q && window_start_i && may_start);
  assign lines = 3'(rd_line_i[watch_i]) + 3'(wr_lines_i[watch_i]);
  assign room_sum = (window_q ? room_q : ROOM_W'(top_of(ctrl_now) + ONE_LINE * OVERSHOOT))
      + ROOM_W'(rate_of(ctrl_now)) - ROOM_W'(ONE_LINE * int'(lines));
  assign room_d = (room_sum > ROOM_MAX) ? ROOM_MAX : room_sum;
  assign pending_lines = 3 * (int'(open_before[watch_i]) + int'(open[watch_i]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q  <= watch_i;
      window_q <= 1'b0;
      room_q   <= '0;
    end else begin
      watch_q  <= watch_i;
      window_q <= in_window;
      if (in_window) room_q <= room_d;
    end
  end

  always_comb begin
    if (started) assume (watch_i == watch_q);
  end

  // Both jobs are unbounded proofs by k-induction, the limits at depth 2 and
  // the guarantee at depth 3, with every partition driven freely.
`ifdef FORMAL_GUARANTEE
  always_comb begin
    if (rst_ni) begin
      if (in_window) assert (room_d >= 0);
      if (window_q) begin
        assert (room_q <= ROOM_MAX);
        assert (int'(room_q) >= level[watch_i] + ONE_LINE * OVERSHOOT);
        assert (int'(room_q) >= ONE_LINE * pending_lines);
      end
    end
  end
`endif

  // COVERS
  always_comb begin
    if (rst_ni) begin
      cover (in_window && room_d < ROOM_W'(2 * ONE_LINE));
      cover (window_q && bi_write_i && bi_write_part_i == watch_i && level[watch_i] < -ONE_LINE
             * OVERSHOOT);
    end
  end

endmodule
