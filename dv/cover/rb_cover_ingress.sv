// Cover points of request credits and partition caps.
`include "rb_assert.svh"

module rb_cover_ingress
  import rb_pkg::*;
#(
    localparam int LINK_W = $clog2(LINK_CREDITS + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [    AGENTS-1:0][RESERVED_W-1:0] reserved_used,
    input logic [    AGENTS-1:0]                 demand,
    input logic [    AGENTS-1:0][   COUNT_W-1:0] unused,
    input logic [  IO_PORTS-1:0]                 io_req_valid,
    input logic [  IO_PORTS-1:0][ IO_HELD_W-1:0] io_credit,
    input logic [REQUESTERS-1:0][    PART_W-1:0] part,
    input logic [PARTITIONS-1:0][     CAP_W-1:0] cap,
    input logic [REQUESTERS-1:0]                 grant,
    input logic                                  alloc_valid,
    input logic                                  alloc_shared,
    input logic [    PART_W-1:0]                 alloc_part,
    input logic                                  release_valid,
    input logic                                  release_shared,
    input logic [    PART_W-1:0]                 release_part,
    input logic                                  sweep_seen,
    input logic                                  pool_open,
    input logic [PARTITIONS-1:0]                 part_open,
    input logic [  IO_PORTS-1:0]                 io_want,
    input logic [PARTITIONS-1:0]                 bw_wait,
    input logic [PARTITIONS-1:0]                 bw_open,
    input logic                                  link_overflow,
    input logic [    LINK_W-1:0]                 link_count
);

  // PARTITION CHARGES
  // The charges are held in the charges unit, which does not see the demand
  // flags. They are rebuilt here from the members' unused credits and the
  // shared entries in use, less the grant of the last cycle, which the
  // charge does not hold yet. ChargeConserved keeps the two equal.
  logic [PARTITIONS-1:0][TALLY_W-1:0] shared_entries_q;
  logic [PARTITIONS-1:0]              grant_held_q;
  logic [PARTITIONS-1:0]              entry_in;
  logic [PARTITIONS-1:0]              grant_in;
  logic [PARTITIONS-1:0][TALLY_W-1:0] charge;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      entry_in[p] = alloc_valid && alloc_shared && (alloc_part == PART_W'(p));
      grant_in[p] = 1'b0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (grant[r] && part[r] == PART_W'(p)) grant_in[p] = 1'b1;
      end
      charge[p] = shared_entries_q[p] + TALLY_W'(entry_in[p]) - TALLY_W'(grant_held_q[p]);
      for (int a = 0; a < AGENTS; a++) begin
        if (part[a] == PART_W'(p)) charge[p] = charge[p] + TALLY_W'(unused[a]);
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        if (part[AGENTS+i] == PART_W'(p)) charge[p] = charge[p] + TALLY_W'(io_credit[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_entries_q <= '0;
      grant_held_q     <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        shared_entries_q[p] <= shared_entries_q[p] + TALLY_W'(entry_in[p]) -
            TALLY_W'(release_valid && release_shared && (release_part == PART_W'(p)));
      end
      grant_held_q <= grant_in;
    end
  end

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
      at_cap[p] = wanting[p] && cap[p] != '0 && charge[p] >= TALLY_W'(cap[p]);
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
  `RB_COVER(ReservedCreditsAllInUse, reserved_full)

  // REGULATOR STOP
  // A requester that the pool and its cap would serve, held back by its
  // partition's regulator alone.
  logic regulator_stop;

  always_comb begin
    regulator_stop = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (demand[a] && unused[a] != '1 && part_open[part[a]] &&
          (bw_wait[part[a]] || !bw_open[part[a]])) begin
        regulator_stop = 1'b1;
      end
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      if (io_want[i] && part_open[part[AGENTS+i]] && bw_wait[part[AGENTS+i]]) begin
        regulator_stop = 1'b1;
      end
    end
  end

  `RB_COVER(RegulatorStopsSharedGrant, sweep_seen && pool_open && regulator_stop)

  // REQ FLITS WITH NO LINK CREDIT
  `RB_COVER(ReqDroppedInSweep, link_overflow && !sweep_seen)
  `RB_COVER(ReqDroppedWithRoom, link_overflow && sweep_seen && link_count < LINK_W'(LINK_CREDITS))
  `RB_COVER(ReqDroppedWhenFull, link_overflow && link_count == LINK_W'(LINK_CREDITS))

endmodule

bind rb_ingress rb_cover_ingress u_cover_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reserved_used (reserved_used_q),
    .demand        (demand_q),
    .unused        (unused_q),
    .io_req_valid  (io_req_valid_i),
    .io_credit     (io_credit_q),
    .part          (part_map),
    .cap           (part_cap_i),
    .grant         (grant_onehot),
    .alloc_valid   (alloc_valid_q),
    .alloc_shared  (alloc_shared_q),
    .alloc_part    (alloc_part_q),
    .release_valid (release_valid_i),
    .release_shared(release_shared_i),
    .release_part  (release_part_i),
    .sweep_seen    (sweep_seen_q),
    .pool_open     (pool_open),
    .part_open     (part_open),
    .io_want       (io_want),
    .bw_wait       (bw_wait_i),
    .bw_open       (bw_open_i),
    .link_overflow (link_overflow),
    .link_count    (link_count)
);
