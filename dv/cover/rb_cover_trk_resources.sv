// Cover points of the regulator gates and charges in the tracker schedulers.
`include "rb_assert.svh"

module rb_cover_trk_resources
  import rb_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [TRACKERS-1:0] mrd_held,
    input logic [TRACKERS-1:0] mwr_held,
    input logic [TRACKERS-1:0] mrd_grant,
    input logic [TRACKERS-1:0] mrd_charge_only,
    input logic [TRACKERS-1:0] mrd_pays_write,
    input logic [TRACKERS-1:0] paced
);

  // GATE HOLDS
  `RB_COVER(RegulatorHoldsRead, (mrd_held & ~mrd_charge_only) != '0)
  `RB_COVER(RegulatorHoldsWrite, mwr_held != '0)

  // ATOMIC PAYMENTS
  `RB_COVER(RegulatorPaysAtomic, (mrd_grant & mrd_pays_write & ~mrd_charge_only & paced) != '0)
  `RB_COVER(RegulatorChargeOnlyPick, (mrd_grant & mrd_charge_only) != '0)

endmodule

bind rb_trk_resources rb_cover_trk_resources u_cover_trk_resources (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mrd_held       (mrd_held),
    .mwr_held       (mwr_held),
    .mrd_grant      (mrd_grant_o),
    .mrd_charge_only(mrd_charge_only_i),
    .mrd_pays_write (mrd_pays_write_i),
    .paced          (paced)
);
