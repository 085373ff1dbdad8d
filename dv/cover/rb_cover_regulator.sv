// Cover points of the bandwidth regulators' own state.
`include "rb_assert.svh"

module rb_cover_regulator
  import rb_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input rb_bw_ctrl_t [PARTITIONS-1:0]                 ctrl,
    input logic        [PARTITIONS-1:0]                 enabled_q,
    input logic        [PARTITIONS-1:0][BW_LEVEL_W-1:0] level_q,
    input logic        [PARTITIONS-1:0][BW_LEVEL_W:0]   level_sum,
    input logic        [PARTITIONS-1:0][BW_LEVEL_W:0]   ceiling,
    input logic        [PARTITIONS-1:0][ BW_RATE_W-1:0] rate,
    input logic        [PARTITIONS-1:0]                 below_floor,
    input logic        [PARTITIONS-1:0][           2:0] charges,
    input logic        [PARTITIONS-1:0]                 bi_charge,
    input logic        [PARTITIONS-1:0]                 open_d,
    input logic        [PARTITIONS-1:0]                 open_q,
    input logic        [PARTITIONS-1:0]                 wait_q
);

  localparam logic [BW_LEVEL_W:0] TOP_CEILING = (BW_LEVEL_W + 1)'(1023 * 256);

  // FIELDS OF THE LAST CYCLE
  rb_bw_ctrl_t [PARTITIONS-1:0]               ctrl_q;
  logic        [PARTITIONS-1:0][BW_LEVEL_W:0] ceiling_q;
  logic        [PARTITIONS-1:0]               charged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q    <= '0;
      ceiling_q <= '0;
      charged_q <= '0;
    end else begin
      ctrl_q    <= ctrl;
      ceiling_q <= ceiling;
      for (int p = 0; p < PARTITIONS; p++) charged_q[p] <= charges[p] != '0;
    end
  end

  // CASES PER PARTITION
  logic [PARTITIONS-1:0] gate_closes;
  logic [PARTITIONS-1:0] at_floor;
  logic [PARTITIONS-1:0] bi_below_zero;
  logic [PARTITIONS-1:0] enabled_under_traffic;
  logic [PARTITIONS-1:0] disabled_while_waiting;
  logic [PARTITIONS-1:0] rate_while_waiting;
  logic [PARTITIONS-1:0] burst_while_waiting;
  logic [PARTITIONS-1:0] burst_cuts_level;
  logic [PARTITIONS-1:0] enable_changes_burst;
  logic [PARTITIONS-1:0] largest_burst;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      gate_closes[p] = ctrl[p].enable && open_q[p] && !open_d[p];
      at_floor[p] = ctrl[p].enable && below_floor[p];
      bi_below_zero[p] = ctrl[p].enable && enabled_q[p] && bi_charge[p]
          && !level_q[p][BW_LEVEL_W-1] && level_sum[p][BW_LEVEL_W];
      enabled_under_traffic[p] = ctrl[p].enable && !enabled_q[p]
          && (charges[p] != '0 || charged_q[p]);
      disabled_while_waiting[p] = !ctrl[p].enable && enabled_q[p] && wait_q[p];
      rate_while_waiting[p] = wait_q[p] && ctrl[p].rate != ctrl_q[p].rate;
      burst_while_waiting[p] = wait_q[p] && ctrl[p].burst != ctrl_q[p].burst;
      burst_cuts_level[p] = ctrl[p].enable && enabled_q[p] && ctrl[p].burst != ctrl_q[p].burst
          && $signed({level_q[p][BW_LEVEL_W-1], level_q[p]}) > $signed(ceiling[p]);
      enable_changes_burst[p] = ctrl[p].enable && !enabled_q[p] && ceiling[p] != ceiling_q[p];
      largest_burst[p] = ctrl[p].enable && enabled_q[p] && ceiling[p] == TOP_CEILING
          && rate[p] == BW_RATE_MAX && {level_q[p][BW_LEVEL_W-1], level_q[p]} == TOP_CEILING;
    end
  end

  `RB_COVER(RegulatorGateCloses, |gate_closes)
  `RB_COVER(RegulatorLevelAtFloor, |at_floor)
  `RB_COVER(BackInvalidationTakesLevelBelowZero, |bi_below_zero)
  `RB_COVER(RegulatorEnabledUnderTraffic, |enabled_under_traffic)
  `RB_COVER(RegulatorDisabledWhileWaiting, |disabled_while_waiting)
  `RB_COVER(RateChangedWhileWaiting, |rate_while_waiting)
  `RB_COVER(BurstChangedWhileWaiting, |burst_while_waiting)
  `RB_COVER(BurstCutsLevel, |burst_cuts_level)
  `RB_COVER(EnableChangesBurst, |enable_changes_burst)
  `RB_COVER(LargestBurstAtTopRate, |largest_burst)

endmodule

bind rb_regulator rb_cover_regulator u_cover_regulator (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ctrl       (ctrl_i),
    .enabled_q  (enabled_q),
    .level_q    (level_q),
    .level_sum  (level_sum),
    .ceiling    (ceiling),
    .rate       (rate),
    .below_floor(below_floor),
    .charges    (charges),
    .bi_charge  (bi_charge),
    .open_d     (open_d),
    .open_q     (open_q),
    .wait_q     (wait_q)
);
