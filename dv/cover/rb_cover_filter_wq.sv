// Cover points of the filter write queue.
`include "rb_assert.svh"

module rb_cover_filter_wq
  import rb_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 insert_valid,
    input logic [     WQ_ROWS-1:0]              valid,
    input logic [     WQ_ROWS-1:0]              merge,
    input logic [     WQ_ROWS-1:0]              draining,
    input logic                                 lookup_hit,
    input logic                                 read_valid,
    input logic [      BANK_W-1:0]              read_bank,
    input logic [FILTER_BANKS-1:0][WQ_ROWS-1:0] bank_pick,
    input logic                                 full_next
);

  logic read_bank_queued;

  assign read_bank_queued = read_valid && (|bank_pick[read_bank]);

  `RB_COVER(QueuedRowOverlaysRead, lookup_hit)
  `RB_COVER(SameSetRowsMerged, insert_valid && (|merge))
  `RB_COVER(MergeIntoDrainingRow, insert_valid && (|(merge & draining)))
  `RB_COVER(DrainWaitsForBankRead, read_bank_queued)
  `RB_COVER(SeveralBanksDrainAtOnce, !$onehot0(draining))
  `RB_COVER(QueueFull, &valid)
  `RB_COVER(QueueFullHoldsPipeline, full_next)

endmodule

bind rb_filter_wq rb_cover_filter_wq u_cover_filter_wq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .insert_valid(insert_valid_i),
    .valid       (valid_q),
    .merge       (merge),
    .draining    (draining),
    .lookup_hit  (lookup_hit_o),
    .read_valid  (read_valid_i),
    .read_bank   (read_bank_i),
    .bank_pick   (bank_pick),
    .full_next   (full_next_o)
);
