// Cover points of the F2 and F3 lookup: rows and owners forwarded from younger stages, and full sets.
`include "rb_assert.svh"

module rb_cover_filter_lookup
  import rb_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   f2_valid,
    input logic                   f2_same_f5,
    input logic                   f2_same_hist,
    input logic                   f2_owner_forwarded,
    input logic [FILTER_WAYS-1:0] f2_pinned,
    input logic                   f3_valid,
    input logic                   f3_same_f5,
    input logic                   hold,
    input logic                   scrub_waiting
);

  // FORWARDING BETWEEN STAGES
  `RB_COVER(RowFromF5IntoF2, f2_valid && f2_same_f5)
  `RB_COVER(RowFromHistoryIntoF2, f2_valid && f2_same_hist)
  `RB_COVER(OwnerFromOlderDecision, f2_valid && f2_owner_forwarded)
  `RB_COVER(RowFromF5IntoF3, f3_valid && f3_same_f5)

  // FULL SETS
  `RB_COVER(SetWithEveryWayLive, f2_valid && (&f2_pinned))

  // SCRUBS
  `RB_COVER(ScrubHeldByFullQueue, hold && scrub_waiting)

endmodule

bind rb_filter rb_cover_filter_lookup u_cover_filter_lookup (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .f2_valid(f2_valid_q),
    .f2_same_f5(f2_same_f5_q),
    .f2_same_hist(f2_same_hist_q),
    .f2_owner_forwarded(!f2_scrub && ((f2_owner.valid != cam_hit) || (f2_owner.htid != cam_htid))),
    .f2_pinned(f2_pinned),
    .f3_valid(f3_valid_q),
    .f3_same_f5(f3_same_f5_q),
    .hold(hold_q && sweep_done_q),
    .scrub_waiting     ((a1_valid_i && a1_tag_i.kind == PK_SCRUB) || (f1_valid_q && f1_tag_q.kind == PK_SCRUB))
);
