// Cover points of the arbiter's issue gate.
`include "rb_assert.svh"

module rb_cover_arbiter
  import rb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [PARTITIONS-1:0] queue_nonempty,
    input logic [PARTITIONS-1:0] park_full,
    input logic [PARTITIONS-1:0] bw_wait
);

  // A partition that would be eligible but for its wait flag
  `RB_COVER(RegulatorHoldsNewRequests, (queue_nonempty & ~park_full & bw_wait) != '0)

endmodule

bind rb_arbiter rb_cover_arbiter u_cover_arbiter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .queue_nonempty(queue_nonempty_i),
    .park_full     (park_full_i),
    .bw_wait       (bw_wait_i)
);
