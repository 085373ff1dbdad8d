// Shared credit pool: partition map, pool count, partition charges and cap tests.

`include "rb_assert.svh"

module rb_ingress_charges
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input logic [    AGENTS-1:0][PART_W-1:0] agent_part_i,
    input logic [  IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input logic [PARTITIONS-1:0][ CAP_W-1:0] part_cap_i,

    // PARTITION MAP IN FORCE
    output logic [REQUESTERS-1:0][PART_W-1:0] part_o,
    output logic                              move_valid_o,
    output logic [     REQ_W-1:0]             move_idx_o,

    // UNUSED SHARED CREDITS
    input logic [  AGENTS-1:0][  COUNT_W-1:0] unused_i,
    input logic [IO_PORTS-1:0][IO_HELD_W-1:0] io_credit_i,

    // GRANTS
    input  logic                  grant_valid_i,
    input  logic [REQUESTERS-1:0] grant_i,
    output logic                  pool_open_o,
    output logic [PARTITIONS-1:0] part_open_o,

    // RETURNS AND RELEASES
    input logic               return_valid_i,
    input logic [AGENT_W-1:0] return_src_i,
    input logic [COUNT_W-1:0] return_count_i,
    input logic               release_valid_i,
    input logic               release_shared_i,
    input logic [ PART_W-1:0] release_part_i
);

  // REGISTERED STATE
  logic [REQUESTERS-1:0][PART_W-1:0] part_q;  // map in force here
  logic [     CAP_W-1:0]             pool_used_q;  // lags by the held grant
  logic [PARTITIONS-1:0][ CAP_W-1:0] charge_q;  // lags the pool by the held grant
  logic                              grant_held_q;
  logic [PARTITIONS-1:0]             grant_held_in_q;  // one-hot partition
  logic [PARTITIONS-1:0]             part_open_q;

  // PARTITION MAP CHANGES
  // One requester moves per cycle, lowest first. Its unused shared credits move
  // with it, and it is kept out of grants and source selection in that cycle so
  // that the moved count is exact. The requester to move is picked a cycle
  // ahead, from registers, so the pick and the charge update sit in separate
  // cycles; a requester being moved is not picked again. Its old and new
  // partitions are read at the pick, which is safe because only its own move
  // writes its map entry.
  logic [REQUESTERS-1:0][PART_W-1:0] part_reg;
  logic [REQUESTERS-1:0]             pick_wanted;
  logic [REQUESTERS-1:0]             pick_first;
  logic                              move_valid_d;
  logic [     REQ_W-1:0]             move_idx_d;
  logic [    PART_W-1:0]             move_to_d;
  logic [    PART_W-1:0]             move_from_d;
  logic                              move_valid_q;
  logic [     REQ_W-1:0]             move_idx_q;
  logic [    PART_W-1:0]             move_to_q;
  logic [    PART_W-1:0]             move_from_q;
  logic [   COUNT_W-1:0]             move_count;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      part_reg[a] = agent_part_i[a];
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      part_reg[AGENTS+i] = io_part_i[i];
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      pick_wanted[r] = part_reg[r] != part_q[r] && !(move_valid_q && move_idx_q == REQ_W'(r));
    end
    pick_first = REQUESTERS'(lowest_one(PREFIX_W'(pick_wanted), REQUESTERS));
    move_valid_d = |pick_wanted;
    move_idx_d   = '0;
    move_to_d    = '0;
    move_from_d  = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      move_idx_d  = move_idx_d | (pick_first[r] ? REQ_W'(r) : '0);
      move_to_d   = move_to_d | (pick_first[r] ? part_reg[r] : '0);
      move_from_d = move_from_d | (pick_first[r] ? part_q[r] : '0);
    end
    move_count = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (move_idx_q == REQ_W'(a)) begin
        move_count = unused_i[a];
      end
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      if (move_idx_q == REQ_W'(AGENTS + i)) begin
        move_count = COUNT_W'(io_credit_i[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
      move_idx_q   <= '0;
      move_to_q    <= '0;
      move_from_q  <= '0;
    end else begin
      move_valid_q <= move_valid_d;
      move_idx_q   <= move_idx_d;
      move_to_q    <= move_to_d;
      move_from_q  <= move_from_d;
    end
  end

  // GRANT PARTITION
  // A grant reaches the pool count and its partition's charge a cycle late, to
  // keep the pick and the adders in separate cycles. The room test adds the
  // held grant, so it sees the same count as without the delay. The grant's
  // partition is kept one-hot, straight from the one-hot grant, so neither an
  // index nor a partition number is decoded after the pick.
  logic [PARTITIONS-1:0] grant_in;

  assign pool_open_o = grant_held_q ? (pool_used_q < CAP_W'(SHARED_POOL - 1)) :
      (pool_used_q != CAP_W'(SHARED_POOL));

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      grant_in[p] = 1'b0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (grant_i[r] && part_q[r] == PART_W'(p)) grant_in[p] = 1'b1;
      end
    end
  end

  // POOL AND PARTITION CHARGES
  logic [     CAP_W-1:0]            pool_used_d;
  logic [PARTITIONS-1:0][CAP_W-1:0] charge_d;
  logic [PARTITIONS-1:0][CAP_W-1:0] charge_add;
  logic [PARTITIONS-1:0][CAP_W-1:0] charge_sub;
  logic [    PART_W-1:0]            return_part;

  assign return_part = part_q[return_src_i];

  always_comb begin
    pool_used_d = pool_used_q;
    if (grant_held_q) begin
      pool_used_d = pool_used_d + 1'b1;
    end
    if (return_valid_i) begin
      pool_used_d = pool_used_d - CAP_W'(return_count_i);
    end
    if (release_valid_i && release_shared_i) begin
      pool_used_d = pool_used_d - 1'b1;
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      charge_add[p] = '0;
      charge_sub[p] = '0;
      if (grant_held_in_q[p]) begin
        charge_add[p] = charge_add[p] + 1'b1;
      end
      if (move_valid_q && (move_to_q == PART_W'(p))) begin
        charge_add[p] = charge_add[p] + CAP_W'(move_count);
      end
      if (return_valid_i && (return_part == PART_W'(p))) begin
        charge_sub[p] = charge_sub[p] + CAP_W'(return_count_i);
      end
      if (release_valid_i && release_shared_i && (release_part_i == PART_W'(p))) begin
        charge_sub[p] = charge_sub[p] + 1'b1;
      end
      if (move_valid_q && (move_from_q == PART_W'(p))) begin
        charge_sub[p] = charge_sub[p] + CAP_W'(move_count);
      end
      charge_d[p] = charge_q[p] + charge_add[p] - charge_sub[p];
    end
  end

  // CAP TESTS A CYCLE AHEAD
  // Each partition's cap test for the next cycle is made from this cycle's
  // charge, its additions and this cycle's grant. Subtractions reach the test
  // a cycle later, which can hold a grant back but never let one past a cap.
  // The cap input is read here and registered with the test, so a cap write
  // counts from the next cycle.
  logic [PARTITIONS-1:0] open_plain;
  logic [PARTITIONS-1:0] open_tight;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      logic [CAP_W+1:0] bound;
      bound = (CAP_W + 2)'(charge_q[p]) + (CAP_W + 2)'(charge_add[p]);
      open_plain[p] = bound < (CAP_W + 2)'(part_cap_i[p]);
      open_tight[p] = bound + 1'b1 < (CAP_W + 2)'(part_cap_i[p]);
    end
  end

  // SEQUENTIAL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q          <= '0;
      pool_used_q     <= '0;
      charge_q        <= '0;
      grant_held_q    <= 1'b0;
      grant_held_in_q <= '0;
      part_open_q     <= '0;
    end else begin
      if (move_valid_q) begin
        part_q[move_idx_q] <= move_to_q;
      end
      pool_used_q     <= pool_used_d;
      charge_q        <= charge_d;
      grant_held_q    <= grant_valid_i;
      grant_held_in_q <= grant_in;
      for (int p = 0; p < PARTITIONS; p++) begin
        part_open_q[p] <= grant_in[p] ? open_tight[p] : open_plain[p];
      end
    end
  end

  // OUTPUTS
  assign part_o       = part_q;
  assign move_valid_o = move_valid_q;
  assign move_idx_o   = move_idx_q;
  assign part_open_o  = part_open_q;

  // CHECKS
`ifndef SYNTHESIS
  logic [PARTITIONS-1:0][CAP_W-1:0] part_cap_q;  // caps the cap tests were made against
  logic [   TALLY_W-1:0]            pool_held;  // pool count with the held grant
  logic [   TALLY_W-1:0]            charge_sum;
  logic [   TALLY_W-1:0]            grant_charge;
  logic [   TALLY_W-1:0]            grant_cap;
  logic [   TALLY_W-1:0]            unused_sum;
  logic [PARTITIONS-1:0]            open_under_cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_cap_q <= '0;
    end else begin
      part_cap_q <= part_cap_i;
    end
  end

  always_comb begin
    pool_held  = TALLY_W'(pool_used_q) + TALLY_W'(grant_held_q);
    charge_sum = TALLY_W'(grant_held_q);
    for (int p = 0; p < PARTITIONS; p++) begin
      charge_sum = charge_sum + TALLY_W'(charge_q[p]);
    end
    grant_charge = '0;
    grant_cap    = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (grant_in[p]) begin
        grant_charge = TALLY_W'(charge_q[p]) + TALLY_W'(grant_held_in_q[p]);
        grant_cap    = TALLY_W'(part_cap_q[p]);
      end
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      open_under_cap[p] = !part_open_q[p] ||
          (TALLY_W'(charge_q[p]) + TALLY_W'(grant_held_in_q[p]) < TALLY_W'(part_cap_q[p]));
    end
    unused_sum = '0;
    for (int a = 0; a < AGENTS; a++) begin
      unused_sum = unused_sum + TALLY_W'(unused_i[a]);
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      unused_sum = unused_sum + TALLY_W'(io_credit_i[i]);
    end
  end

  `RB_ASSERT(PoolWithinSize, pool_held <= TALLY_W'(SHARED_POOL))
  `RB_ASSERT(PoolIsSumOfCharges, charge_sum == pool_held)
  `RB_ASSERT(UnusedWithinPool, unused_sum <= pool_held)
  `RB_ASSERT_IMPL(GrantUnderCap, grant_valid_i, $onehot(grant_in) && grant_charge < grant_cap)
  `RB_ASSERT(OpenUnderCap, &open_under_cap)
  `RB_ASSERT(HeldGrantOnehot, $onehot0(grant_held_in_q) && (|grant_held_in_q == grant_held_q))
  `RB_ASSERT_IMPL(GrantPoolRoom, grant_valid_i, pool_held < TALLY_W'(SHARED_POOL))
`endif
  `RB_ASSERT_KNOWN(MoveValidKnown, move_valid_o)
  `RB_ASSERT_KNOWN(PoolOpenKnown, pool_open_o)

  // CHARGE CONSERVATION
  // Shared entries in use are counted per partition they were charged to, and
  // every charge is its members' unused credits plus those entries. A shared
  // credit that leaves a requester's unused count other than by a
  // CreditReturn is spent on an entry, which counts from the cycle after the
  // spend. The ingress checks that the I1 register holds that entry.
`ifndef SYNTHESIS
  logic [REQUESTERS-1:0][TALLY_W-1:0] unused_kept_q;  // unused count without a spend
  logic [PARTITIONS-1:0][TALLY_W-1:0] shared_entries_q;
  logic [PARTITIONS-1:0][TALLY_W-1:0] spent_in;
  logic [PARTITIONS-1:0][TALLY_W-1:0] charge_expected;
  logic [   TALLY_W-1:0]              entries_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_kept_q    <= '0;
      shared_entries_q <= '0;
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        unused_kept_q[a] <= TALLY_W'(unused_i[a]) + TALLY_W'(grant_i[a]) -
            ((return_valid_i && (return_src_i == AGENT_W'(a))) ? TALLY_W'(return_count_i) : '0);
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        unused_kept_q[AGENTS+i] <= TALLY_W'(io_credit_i[i]) + TALLY_W'(grant_i[AGENTS+i]);
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        shared_entries_q[p] <= shared_entries_q[p] + spent_in[p] -
            TALLY_W'(release_valid_i && release_shared_i && (release_part_i == PART_W'(p)));
      end
    end
  end

  always_comb begin
    entries_sum = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      spent_in[p] = '0;
      for (int a = 0; a < AGENTS; a++) begin
        if (part_q[a] == PART_W'(p)) begin
          spent_in[p] = spent_in[p] + unused_kept_q[a] - TALLY_W'(unused_i[a]);
        end
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        if (part_q[AGENTS+i] == PART_W'(p)) begin
          spent_in[p] = spent_in[p] + unused_kept_q[AGENTS+i] - TALLY_W'(io_credit_i[i]);
        end
      end
      charge_expected[p] = shared_entries_q[p] + spent_in[p];
      entries_sum = entries_sum + shared_entries_q[p] + spent_in[p];
      for (int a = 0; a < AGENTS; a++) begin
        if (part_q[a] == PART_W'(p)) begin
          charge_expected[p] = charge_expected[p] + TALLY_W'(unused_i[a]);
        end
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        if (part_q[AGENTS+i] == PART_W'(p)) begin
          charge_expected[p] = charge_expected[p] + TALLY_W'(io_credit_i[i]);
        end
      end
    end
  end

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_charge_checks
    `RB_ASSERT(ChargeConserved,
               TALLY_W'(charge_q[p]) + TALLY_W'(grant_held_in_q[p]) == charge_expected[p])
  end
  `RB_ASSERT(PoolConserved, pool_held == unused_sum + entries_sum)
`endif

endmodule
