// Memory bandwidth regulators: one token bucket per partition, with its gate, wait flag and counters.

`include "rb_assert.svh"

module rb_regulator
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input rb_bw_ctrl_t [PARTITIONS-1:0] ctrl_i,

    // CHARGES
    input logic [PARTITIONS-1:0]      rd_line_i,
    input logic [PARTITIONS-1:0][1:0] wr_lines_i,
    input logic                       bi_write_i,
    input logic [    PART_W-1:0]      bi_write_part_i,
    input logic [PARTITIONS-1:0]      waiting_i,

    // GATES AND WAIT FLAGS
    output logic [PARTITIONS-1:0] open_o,
    output logic [PARTITIONS-1:0] wait_o,

    // COUNTERS
    output logic [PARTITIONS-1:0][BW_COUNT_W-1:0] reads_o,
    output logic [PARTITIONS-1:0][BW_COUNT_W-1:0] writes_o,
    output logic [PARTITIONS-1:0][BW_COUNT_W-1:0] throttled_o
);

  localparam int SUM_W = BW_LEVEL_W + 1;
  localparam int LINE_SHIFT = 8;  // 256 counts per line
  localparam int CHARGE_W = 3;
  localparam int CHARGE_MAX = 4;
  localparam int TRACKER_OVERSHOOT = 5;  // lines past B + W x R / 256
  localparam logic signed [SUM_W-1:0] FLOOR = {BW_FLOOR[BW_LEVEL_W-1], BW_FLOOR};
  localparam logic signed [SUM_W-1:0] ONE_LINE = SUM_W'(256);
  localparam logic [BW_LEVEL_W-1:0] LEVEL_RESET = BW_LEVEL_W'({BW_BURST_RESET, 8'h00});

  // EFFECTIVE FIELDS
  logic [PARTITIONS-1:0][ BW_RATE_W-1:0] rate;
  logic [PARTITIONS-1:0][BW_BURST_W-1:0] burst;
  logic [PARTITIONS-1:0][     SUM_W-1:0] ceiling;  // 256 x effective BURST

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      rate[p] = ctrl_i[p].rate;
      if (ctrl_i[p].rate == '0) rate[p] = BW_RATE_W'(1);
      else if (ctrl_i[p].rate > BW_RATE_MAX) rate[p] = BW_RATE_MAX;

      burst[p]   = ctrl_i[p].burst < BW_BURST_MIN ? BW_BURST_MIN : ctrl_i[p].burst;
      ceiling[p] = SUM_W'({burst[p], {LINE_SHIFT{1'b0}}});
    end
  end

  // CHARGES
  logic [PARTITIONS-1:0]               bi_charge;
  logic [PARTITIONS-1:0][CHARGE_W-1:0] charges;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      bi_charge[p] = bi_write_i && bi_write_part_i == PART_W'(p);
      charges[p]   = CHARGE_W'(rd_line_i[p]) + CHARGE_W'(wr_lines_i[p]) + CHARGE_W'(bi_charge[p]);
    end
  end

  // TOKEN BUCKETS
  // The charges come late from the trackers' grant registers, so the sum is
  // one three-input adder, and the gate compares the sum in parallel with the
  // limits. An enable starts from 256 x B of the new fields, which is also the
  // level that a disabled regulator holds.
  logic [PARTITIONS-1:0][BW_LEVEL_W-1:0] level_q;
  logic [PARTITIONS-1:0][BW_LEVEL_W-1:0] level_d;
  logic [PARTITIONS-1:0][     SUM_W-1:0] level_base;
  logic [PARTITIONS-1:0][     SUM_W-1:0] level_sum;
  logic [PARTITIONS-1:0][     SUM_W-1:0] level_limited;
  logic [PARTITIONS-1:0]                 below_floor;
  logic [PARTITIONS-1:0]                 above_burst;
  logic [PARTITIONS-1:0]                 enabled_q;  // enable of the last cycle
  logic [PARTITIONS-1:0]                 open_d;
  logic [PARTITIONS-1:0]                 open_q;
  logic [PARTITIONS-1:0]                 wait_d;
  logic [PARTITIONS-1:0]                 wait_q;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      level_base[p] = enabled_q[p] ? {level_q[p][BW_LEVEL_W-1], level_q[p]} : ceiling[p];
      level_sum[p] = level_base[p] + SUM_W'(rate[p]) - SUM_W'({charges[p], {LINE_SHIFT{1'b0}}});

      below_floor[p] = $signed(level_sum[p]) < FLOOR;
      above_burst[p] = $signed(level_sum[p]) > $signed(ceiling[p]);
      level_limited[p] = level_sum[p];
      if (above_burst[p]) level_limited[p] = ceiling[p];
      else if (below_floor[p]) level_limited[p] = FLOOR;

      level_d[p] = ctrl_i[p].enable ? level_limited[p][BW_LEVEL_W-1:0] : ceiling[p][BW_LEVEL_W-1:0];
      open_d[p] = !ctrl_i[p].enable || $signed(level_sum[p]) >= ONE_LINE;
      wait_d[p] = ctrl_i[p].enable && waiting_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PARTITIONS; p++) level_q[p] <= LEVEL_RESET;
      enabled_q <= '0;
      open_q    <= '1;
      wait_q    <= '0;
    end else begin
      level_q <= level_d;
      for (int p = 0; p < PARTITIONS; p++) enabled_q[p] <= ctrl_i[p].enable;
      open_q <= open_d;
      wait_q <= wait_d;
    end
  end

  assign open_o = open_q;
  assign wait_o = wait_q;

  // COUNTERS
  // The charges are registered once more, so each counter adds a registered
  // step of at most three lines.
  logic [PARTITIONS-1:0]                 read_line_q;
  logic [PARTITIONS-1:0][           1:0] write_lines_q;  // tracker and BI writes
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] reads_q;
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] writes_q;
  logic [PARTITIONS-1:0][BW_COUNT_W-1:0] throttled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_line_q   <= '0;
      write_lines_q <= '0;
      reads_q       <= '0;
      writes_q      <= '0;
      throttled_q   <= '0;
    end else begin
      read_line_q <= rd_line_i;
      for (int p = 0; p < PARTITIONS; p++) begin
        write_lines_q[p] <= wr_lines_i[p] + 2'(bi_charge[p]);
        reads_q[p]       <= reads_q[p] + BW_COUNT_W'(read_line_q[p]);
        writes_q[p]      <= writes_q[p] + BW_COUNT_W'(write_lines_q[p]);
        throttled_q[p]   <= throttled_q[p] + BW_COUNT_W'(wait_q[p]);
      end
    end
  end

  assign reads_o     = reads_q;
  assign writes_o    = writes_q;
  assign throttled_o = throttled_q;

  // INPUT RULES
  `RB_ASSERT_KNOWN(ControlKnown, ctrl_i)
  `RB_ASSERT_KNOWN(ChargesKnown, {rd_line_i, wr_lines_i, bi_write_i, waiting_i})
  `RB_ASSERT_IMPL(BiPartitionKnown, bi_write_i, !$isunknown(bi_write_part_i))

  // BUCKET INVARIANTS
  // The window check keeps the largest excess of tracker lines over R of any
  // window that ends in this cycle. A change of the fields, a disabled cycle
  // or a tracker line charged after a cycle with the gate closed starts the
  // windows afresh, because the guarantee covers neither.
  for (genvar p = 0; p < PARTITIONS; p++) begin : g_check
`ifndef SYNTHESIS
    logic signed [SUM_W-1:0] level_wide;
    rb_bw_ctrl_t             ctrl_before_q;
    logic                    open_before_q;
    logic                    window_goes_on;
    int                      excess_d;
    int                      excess_q;

    assign level_wide = {level_q[p][BW_LEVEL_W-1], level_q[p]};
    assign window_goes_on = ctrl_i[p].enable && ctrl_i[p] == ctrl_before_q
        && (open_before_q || (!rd_line_i[p] && wr_lines_i[p] == '0));
    assign excess_d = (excess_q > 0 ? excess_q : 0)
        + 256 * (int'(rd_line_i[p]) + int'(wr_lines_i[p])) - int'(rate[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_before_q <= '0;
        open_before_q <= 1'b1;
        excess_q      <= 0;
      end else begin
        ctrl_before_q <= ctrl_i[p];
        open_before_q <= open_q[p];
        excess_q      <= window_goes_on ? excess_d : 0;
      end
    end

    `RB_ASSERT_IMPL(WindowWithinGuarantee, window_goes_on,
                    excess_d <= int'(ceiling[p]) + 256 * TRACKER_OVERSHOOT)
`endif

    `RB_ASSERT(WriteLinesAtMostTwo, wr_lines_i[p] <= 2'd2)
    `RB_ASSERT(ChargesAtMostFour, charges[p] <= CHARGE_W'(CHARGE_MAX))
    `RB_ASSERT(LevelAtOrAboveFloor, level_wide >= FLOOR)
    `RB_ASSERT_NEXT(LevelWithinBurst, 1'b1, level_wide <= $signed($past(ceiling[p])))
    `RB_ASSERT(GateFollowsLevel, open_q[p] == (!enabled_q[p] || level_wide >= ONE_LINE))
    `RB_ASSERT_IMPL(WaitOnlyWhileEnabled, wait_q[p], enabled_q[p])
    `RB_ASSERT_IMPL(DisabledLevelFull, !ctrl_i[p].enable, level_d[p] == ceiling[p][BW_LEVEL_W-1:0])
  end

endmodule
