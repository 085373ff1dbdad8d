// Way choice for a filter miss: the lowest free way, else a rotating pick of the valid ones.

`include "rb_assert.svh"

module rb_filter_victim
  import rb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [FILTER_WAYS-1:0] eligible_i,      // ways no tracker pins
    input  logic [FILTER_WAYS-1:0] valid_i,         // ways holding a line
    input  logic [      WAY_W-1:0] start_i,         // rotation pointer
    output logic                   free_found_o,
    output logic [      WAY_W-1:0] free_way_o,
    output logic [FILTER_WAYS-1:0] free_onehot_o,
    output logic                   victim_found_o,
    output logic [      WAY_W-1:0] victim_way_o,
    output logic [FILTER_WAYS-1:0] victim_onehot_o
);

  logic [FILTER_WAYS-1:0] free;
  logic [FILTER_WAYS-1:0] used;
  logic [FILTER_WAYS-1:0] upper;
  logic [FILTER_WAYS-1:0] first_upper;
  logic [FILTER_WAYS-1:0] first_used;

  function automatic logic [WAY_W-1:0] encode(logic [FILTER_WAYS-1:0] onehot);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      way = way | (onehot[w] ? WAY_W'(w) : '0);
    end
    return way;
  endfunction

  assign free = eligible_i & ~valid_i;
  assign used = eligible_i & valid_i;
  assign upper = used & ({FILTER_WAYS{1'b1}} << start_i);

  assign free_found_o = |free;
  assign free_onehot_o = FILTER_WAYS'(lowest_one(PREFIX_W'(free), FILTER_WAYS));
  assign free_way_o = encode(free_onehot_o);
  assign victim_found_o = |used;
  assign first_upper = FILTER_WAYS'(lowest_one(PREFIX_W'(upper), FILTER_WAYS));
  assign first_used = FILTER_WAYS'(lowest_one(PREFIX_W'(used), FILTER_WAYS));
  assign victim_onehot_o = (|upper) ? first_upper : first_used;
  assign victim_way_o = encode(victim_onehot_o);

  // CHECKS
  `RB_ASSERT_IMPL(FreeWayEligible, free_found_o && !$isunknown(eligible_i),
                  eligible_i[free_way_o] && !valid_i[free_way_o])
  `RB_ASSERT_IMPL(VictimWayEligible, victim_found_o && !$isunknown(eligible_i),
                  eligible_i[victim_way_o] && valid_i[victim_way_o])

endmodule
