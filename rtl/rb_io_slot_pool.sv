// Free line slots of an I/O port, with two slots held ready for the next allocations.
`include "rb_assert.svh"

module rb_io_slot_pool
  import rb_pkg::*;
#(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                alloc_i,       // the picked slot is taken
    input  logic [IO_SLOTS-1:0] freed_i,
    output logic [  SLOT_W-1:0] pick_o,
    output logic                pick_valid_o,
    output logic [IO_SLOTS-1:0] taken_o,
    output logic [IO_SLOTS-1:0] free_o
);

  // The lowest free slot is found in groups of GROUP slots and across the
  // groups, and each group encodes its own pick, so the slot number is ready
  // a few gates after the group choice.
  localparam int GROUP = 16;
  localparam int GROUPS = (IO_SLOTS + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam int GROUP_W = $clog2(GROUP);

  function automatic logic [IO_SLOTS-1:0] decode(logic [SLOT_W-1:0] slot);
    return IO_SLOTS'(1) << slot;
  endfunction

  // SLOTS HELD READY
  // The lowest free slot is taken out of the free set into a candidate
  // register, and from there into one of two reserve registers, of which one
  // is offered. An allocation only moves the offer to the other register,
  // the emptied one is refilled from the candidate in the next cycle, and the
  // candidate from the free set in the same cycle. The late alloc_i thus
  // reaches a few flops, and the search of the free set ends in a register.
  // The held slots are kept as numbers, because a one-hot copy needs enables
  // that fan out to every slot. Frees reach the free set a cycle late, which
  // keeps the pick out of the retire paths.
  logic [IO_SLOTS-1:0]              free_q;
  logic [IO_SLOTS-1:0]              freed_q;
  logic [  SLOT_W-1:0]              candidate_slot_q;
  logic                             candidate_valid_q;
  logic [         1:0][ SLOT_W-1:0] reserve_slot_q;
  logic [         1:0]              reserve_valid_q;
  logic                             offer_q;  // reserve register on offer
  logic [  SLOT_W-1:0]              pick_q;  // copy of the offered slot
  logic                             pick_valid_q;  // copy of the offered valid flag

  // CANDIDATE
  logic [  GROUPS-1:0][  GROUP-1:0] open_slots;
  logic [  GROUPS-1:0][  GROUP-1:0] first_in_group;
  logic [  GROUPS-1:0][GROUP_W-1:0] first_index;
  logic [  GROUPS-1:0]              group_any;
  logic [  GROUPS-1:0]              first_group;
  logic [  PADDED-1:0]              candidate_padded;
  logic [  SLOT_W-1:0]              candidate_index;
  logic [IO_SLOTS-1:0]              candidate;

  assign open_slots = PADDED'(free_q | freed_q);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      first_in_group[g] = GROUP'(lowest_one(PREFIX_W'(open_slots[g]), GROUP));
      group_any[g] = |open_slots[g];
      first_index[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (first_in_group[g][i]) first_index[g] = first_index[g] | GROUP_W'(i);
      end
    end
  end

  assign first_group = GROUPS'(lowest_one(PREFIX_W'(group_any), GROUPS));

  always_comb begin
    candidate_index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      candidate_padded[g*GROUP+:GROUP] = first_group[g] ? first_in_group[g] : '0;
      if (first_group[g]) begin
        candidate_index = candidate_index | SLOT_W'(g * GROUP + 32'(first_index[g]));
      end
    end
  end

  assign candidate = candidate_padded[IO_SLOTS-1:0];

  // RESERVE
  // The offered register is refilled first, so the other one holds a slot
  // only while the offered one does.
  logic [         1:0]             refill;
  logic [         1:0]             used;
  logic                            load_candidate;
  logic                            offer_d;
  logic [         1:0]             reserve_valid_d;
  logic [         1:0][SLOT_W-1:0] reserve_slot_d;
  logic [IO_SLOTS-1:0]             held_bits;

  always_comb begin
    refill = '0;
    if (candidate_valid_q) begin
      if (!reserve_valid_q[offer_q]) begin
        refill[offer_q] = 1'b1;
      end else if (!reserve_valid_q[!offer_q]) begin
        refill[!offer_q] = 1'b1;
      end
    end
    used = '0;
    used[offer_q] = alloc_i;
    offer_d = offer_q ^ alloc_i;
    for (int r = 0; r < 2; r++) begin
      reserve_slot_d[r]  = refill[r] ? candidate_slot_q : reserve_slot_q[r];
      reserve_valid_d[r] = (reserve_valid_q[r] && !used[r]) || refill[r];
    end
  end

  assign load_candidate = !candidate_valid_q || (refill != '0);
  assign held_bits = (reserve_valid_q[0] ? decode(
      reserve_slot_q[0]
  ) : '0) | (reserve_valid_q[1] ? decode(
      reserve_slot_q[1]
  ) : '0) | (candidate_valid_q ? decode(
      candidate_slot_q
  ) : '0);
  assign taken_o = alloc_i ? decode(pick_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // slots 0 and 1 start in reserve and slot 2 as the candidate
      free_q            <= ~IO_SLOTS'(7);
      freed_q           <= '0;
      candidate_slot_q  <= SLOT_W'(2);
      candidate_valid_q <= 1'b1;
      reserve_slot_q[0] <= SLOT_W'(0);
      reserve_slot_q[1] <= SLOT_W'(1);
      reserve_valid_q   <= 2'b11;
      offer_q           <= 1'b0;
      pick_q            <= '0;
      pick_valid_q      <= 1'b1;
    end else begin
      free_q  <= (free_q | freed_q) & ~(load_candidate ? candidate : '0);
      freed_q <= freed_i;
      if (load_candidate) begin
        candidate_slot_q  <= candidate_index;
        candidate_valid_q <= (group_any != '0);
      end
      reserve_slot_q  <= reserve_slot_d;
      reserve_valid_q <= reserve_valid_d;
      offer_q         <= offer_d;
      pick_q          <= reserve_slot_d[offer_d];
      pick_valid_q    <= reserve_valid_d[offer_d];
    end
  end

  assign pick_o       = pick_q;
  assign pick_valid_o = pick_valid_q;
  assign free_o       = free_q | held_bits;

  // CHECKS
  `RB_ASSERT(SlotWidthMatches, SLOT_W == ((IO_SLOTS > 1) ? $clog2(IO_SLOTS) : 1))
  `RB_ASSERT(ThreeSlotsAtLeast, IO_SLOTS >= 3)
  `RB_ASSERT_IMPL(AllocHasPick, alloc_i, pick_valid_o && free_o[pick_q])
  `RB_ASSERT(FreesAreBusy, (freed_i & free_o) == '0)
  `RB_ASSERT(PickValidMatches, pick_valid_q == reserve_valid_q[offer_q])
  `RB_ASSERT_IMPL(PickMatchesOffer, pick_valid_q, pick_q == reserve_slot_q[offer_q])
  `RB_ASSERT_IMPL(OtherOnlyBehindOffer, reserve_valid_q[!offer_q], reserve_valid_q[offer_q])
  `RB_ASSERT(HeldOutOfFreeSet, (held_bits & (free_q | freed_q)) == '0)
  `RB_ASSERT_IMPL(ReservesDiffer, reserve_valid_q == 2'b11, reserve_slot_q[0] != reserve_slot_q[1])
  `RB_ASSERT_IMPL(
      CandidateNotReserved, candidate_valid_q,
      !(reserve_valid_q[0] && reserve_slot_q[0] == candidate_slot_q) && !(reserve_valid_q[1] && reserve_slot_q[1] == candidate_slot_q))

endmodule
