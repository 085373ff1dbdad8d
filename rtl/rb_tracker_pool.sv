// Free trackers, pipeline reservations and the handover reserve.
module rb_tracker_pool
  import rb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // A0 reservation
    input  logic                reserve_i,
    output logic                can_reserve_o,
    // F4 takes
    input  logic                take_alloc_i,
    input  logic                take_handover_i,
    input  logic                drop_reservation_i,
    output logic [  HTID_W-1:0] alloc_htid_o,
    output logic [  HTID_W-1:0] handover_htid_o,
    output logic                handover_ok_o,
    // frees
    input  logic                free_valid_i,
    input  logic [  HTID_W-1:0] free_htid_i,
    input  logic                bi_free_valid_i,     // handover tracker of a drained BI entry
    input  logic [  HTID_W-1:0] bi_free_htid_i,
    output logic [TRACKERS-1:0] free_map_o
);

  localparam int CNT_W = TRACKER_W + 2;  // room for the signed difference

  function automatic logic [TRACKERS-1:0] reverse(logic [TRACKERS-1:0] bits);
    logic [TRACKERS-1:0] flipped;
    for (int i = 0; i < TRACKERS; i++) flipped[i] = bits[TRACKERS-1-i];
    return flipped;
  endfunction

  function automatic logic [HTID_W-1:0] encode(logic [TRACKERS-1:0] onehot);
    logic [HTID_W-1:0] index;
    index = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (onehot[i]) index = index | HTID_W'(i);
    end
    return index;
  endfunction

  logic [TRACKERS-1:0] free_q;
  logic [TRACKERS-1:0] free_d;
  logic [TRACKERS-1:0] offered_alloc;
  logic [TRACKERS-1:0] offered_handover;
  logic [TRACKERS-1:0] freed;
  logic [   CNT_W-1:0] free_count_q;
  logic [   CNT_W-1:0] free_count_d;
  logic [   CNT_W-1:0] reserved_q;
  logic [   CNT_W-1:0] reserved_d;
  logic [   CNT_W-1:0] spare_q;  // free_count_q - reserved_q
  logic [   CNT_W-1:0] spare_d;
  logic [  HTID_W-1:0] alloc_htid_q;
  logic [  HTID_W-1:0] alloc_htid_d;
  logic [  HTID_W-1:0] handover_htid_q;
  logic [  HTID_W-1:0] handover_htid_d;
  logic                can_reserve_q;
  logic                can_reserve_d;
  logic                handover_ok_q;
  logic                handover_ok_d;

  // NEXT FREE MAP
  always_comb begin
    offered_alloc = '0;
    offered_handover = '0;
    freed = '0;
    offered_alloc[alloc_htid_q[TRACKER_W-1:0]] = 1'b1;
    offered_handover[handover_htid_q[TRACKER_W-1:0]] = 1'b1;
    if (free_valid_i) freed[free_htid_i[TRACKER_W-1:0]] = 1'b1;
    if (bi_free_valid_i) freed[bi_free_htid_i[TRACKER_W-1:0]] = 1'b1;
  end

  assign free_d = (free_q & ~(take_alloc_i ? offered_alloc : '0)
                          & ~(take_handover_i ? offered_handover : '0)) | freed;
  assign free_count_d = free_count_q - CNT_W'(take_alloc_i) - CNT_W'(take_handover_i)
                        + CNT_W'(free_valid_i) + CNT_W'(bi_free_valid_i);
  assign reserved_d = reserved_q + CNT_W'(reserve_i) - CNT_W'(take_alloc_i)
                      - CNT_W'(drop_reservation_i);

  // NEXT IDS
  // The takes arrive late from the F4 decision, so the lowest and highest
  // free ids are found for each of the four take cases from registered bits,
  // and the takes only pick one.
  logic [3:0][HTID_W-1:0] lowest_case;
  logic [3:0][HTID_W-1:0] highest_case;

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      logic [TRACKERS-1:0] map;
      map = (free_q & ~(c[0] ? offered_alloc : '0) & ~(c[1] ? offered_handover : '0)) | freed;
      lowest_case[c] = encode(TRACKERS'(lowest_one(PREFIX_W'(map), TRACKERS)));
      highest_case[c] = encode(reverse(TRACKERS'(lowest_one(PREFIX_W'(reverse(map)), TRACKERS))));
    end
  end

  assign alloc_htid_d    = lowest_case[{take_handover_i, take_alloc_i}];
  assign handover_htid_d = highest_case[{take_handover_i, take_alloc_i}];

  // NEXT SPARE COUNT
  // Spare trackers are the free ones less the reservations. An alloc take
  // lowers both, so only reserve, drop, handover takes and frees move the
  // spare count, by -2 to +3. Every outcome is compared ahead of the takes.
  localparam int STEP_W = 3;
  localparam int STEPS = 2 ** STEP_W;  // the top two steps never occur
  localparam int STEP_LOW = 2;  // step index of no change

  logic [ STEPS-1:0][CNT_W-1:0] spare_step;
  logic [ STEPS-1:0]            reserve_ok_step;
  logic [ STEPS-1:0]            handover_ok_step;
  logic [STEP_W-1:0]            step;

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      spare_step[s] = spare_q + CNT_W'(s) - CNT_W'(STEP_LOW);
      reserve_ok_step[s] = !spare_step[s][CNT_W-1] && (spare_step[s] > CNT_W'(HANDOVER_RESERVE));
      handover_ok_step[s] = !spare_step[s][CNT_W-1] && (spare_step[s] != '0);
    end
  end

  assign step = STEP_W'(STEP_LOW) + STEP_W'(free_valid_i) + STEP_W'(bi_free_valid_i)
                + STEP_W'(drop_reservation_i) - STEP_W'(reserve_i) - STEP_W'(take_handover_i);
  assign spare_d = spare_step[step];
  assign can_reserve_d = reserve_ok_step[step];
  assign handover_ok_d = handover_ok_step[step];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q          <= '1;
      free_count_q    <= CNT_W'(TRACKERS);
      reserved_q      <= '0;
      spare_q         <= CNT_W'(TRACKERS);
      alloc_htid_q    <= '0;
      handover_htid_q <= HTID_W'(TRACKERS - 1);
      can_reserve_q   <= 1'b1;
      handover_ok_q   <= 1'b1;
    end else begin
      free_q          <= free_d;
      free_count_q    <= free_count_d;
      reserved_q      <= reserved_d;
      spare_q         <= spare_d;
      alloc_htid_q    <= alloc_htid_d;
      handover_htid_q <= handover_htid_d;
      can_reserve_q   <= can_reserve_d;
      handover_ok_q   <= handover_ok_d;
    end
  end

  assign can_reserve_o   = can_reserve_q;
  assign handover_ok_o   = handover_ok_q;
  assign alloc_htid_o    = alloc_htid_q;
  assign handover_htid_o = handover_htid_q;
  assign free_map_o      = free_q;

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_reserve_allowed, reserve_i, can_reserve_q)
  `RB_ASSERT_IMPL(a_alloc_reserved, take_alloc_i, reserved_q != '0 || reserve_i)
  `RB_ASSERT_IMPL(a_alloc_free, take_alloc_i, free_q[alloc_htid_q[TRACKER_W-1:0]])
  `RB_ASSERT_IMPL(a_handover_allowed, take_handover_i, handover_ok_q)
  `RB_ASSERT_IMPL(a_handover_free, take_handover_i, free_q[handover_htid_q[TRACKER_W-1:0]])
  `RB_ASSERT_IMPL(a_two_distinct_ids, take_alloc_i && take_handover_i,
                  alloc_htid_q != handover_htid_q)
  `RB_ASSERT_IMPL(a_drop_reserved, drop_reservation_i, reserved_q != '0 || reserve_i)
  `RB_ASSERT_IMPL(a_free_in_range, free_valid_i, free_htid_i < HTID_W'(TRACKERS))
  `RB_ASSERT_IMPL(a_no_double_free, free_valid_i, !free_q[free_htid_i[TRACKER_W-1:0]])
  `RB_ASSERT_IMPL(a_bi_free_in_range, bi_free_valid_i, bi_free_htid_i < HTID_W'(TRACKERS))
  `RB_ASSERT_IMPL(a_bi_no_double_free, bi_free_valid_i, !free_q[bi_free_htid_i[TRACKER_W-1:0]])
  `RB_ASSERT_IMPL(a_frees_distinct, free_valid_i && bi_free_valid_i, free_htid_i != bi_free_htid_i)
  `RB_ASSERT_NEXT(a_alloc_taken, take_alloc_i, !free_q[$past(alloc_htid_q[TRACKER_W-1:0])])
  `RB_ASSERT_NEXT(a_handover_taken, take_handover_i, !free_q[$past(handover_htid_q[TRACKER_W-1:0])])
  `RB_ASSERT_NEXT(a_freed_returns, free_valid_i, free_q[$past(free_htid_i[TRACKER_W-1:0])])
  `RB_ASSERT_NEXT(a_bi_freed_returns, bi_free_valid_i, free_q[$past(bi_free_htid_i[TRACKER_W-1:0])])
  `RB_ASSERT(a_reservations_bounded, reserved_q <= free_count_q)
  `RB_ASSERT(a_count_matches_map, 32'($countones(free_q)) == 32'(free_count_q))
  `RB_ASSERT(a_spare_matches_counts, spare_q == free_count_q - reserved_q)
  `RB_ASSERT(a_step_in_range, step < STEP_W'(STEP_LOW + 4))

endmodule
