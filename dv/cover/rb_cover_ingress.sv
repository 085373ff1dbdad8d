// Cover points of request credits and partition caps.
`include "rb_assert.svh"

module rb_cover_ingress
  import rb_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [    AGENTS-1:0][RESERVED_W-1:0] reserved_used,
    input logic [    AGENTS-1:0]                 demand,
    input logic [  IO_PORTS-1:0]                 io_req_valid,
    input logic [  IO_PORTS-1:0][ IO_HELD_W-1:0] io_credit,
    input logic [REQUESTERS-1:0][    PART_W-1:0] part,
    input logic [PARTITIONS-1:0][     CAP_W-1:0] charge,
    input logic [PARTITIONS-1:0][     CAP_W-1:0] cap,
    input logic [     CAP_W-1:0]                 pool_used
);

  // A partition is at its cap when its charge has reached a non-zero cap
  // while one of its members still wants a shared credit.
  logic [PARTITIONS-1:0] wanting;
  logic [PARTITIONS-1:0] at_cap;
  logic                  reserved_full;

  always_comb begin
    wanting = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (demand[a]) wanting[part[a]] = 1'b1;
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      if (io_req_valid[i] && io_credit[i] == '0) wanting[part[AGENTS+i]] = 1'b1;
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      at_cap[p] = wanting[p] && cap[p] != '0 && charge[p] >= cap[p];
    end
    reserved_full = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (reserved_used[a] == RESERVED_W'(RESERVED_CREDITS)) reserved_full = 1'b1;
    end
  end

  `RB_COVER(Partition0AtCap, at_cap[0])
  `RB_COVER(Partition1AtCap, at_cap[1])
  `RB_COVER(Partition2AtCap, at_cap[2])
  `RB_COVER(Partition3AtCap, at_cap[3])
  `RB_COVER(Partition4AtCap, at_cap[4])
  `RB_COVER(Partition5AtCap, at_cap[5])
  `RB_COVER(Partition6AtCap, at_cap[6])
  `RB_COVER(Partition7AtCap, at_cap[7])
  `RB_COVER(SharedPoolEmpty, pool_used == CAP_W'(SHARED_POOL))
  `RB_COVER(ReservedCreditsAllInUse, reserved_full)

endmodule

bind rb_ingress rb_cover_ingress u_cover_ingress (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reserved_used(reserved_used_q),
    .demand       (demand_q),
    .io_req_valid (io_req_valid_i),
    .io_credit    (io_credit_q),
    .part         (part_map),
    .charge       (u_charges.charge_q),
    .cap          (part_cap_i),
    .pool_used    (u_charges.pool_used_q)
);
