// Cover points of the shared credit pool.
`include "rb_assert.svh"

module rb_cover_ingress_charges
  import rb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [CAP_W-1:0] pool_used
);

  `RB_COVER(SharedPoolEmpty, pool_used == CAP_W'(SHARED_POOL))

endmodule

bind rb_ingress_charges rb_cover_ingress_charges u_cover_ingress_charges (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .pool_used(pool_used_q)
);
