// Way hand-over from a finishing tracker to the oldest way-wait tracker of its set.
module rb_trk_gift
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // commits, with the owner's HTID
    input logic commit_start_i,
    input logic commit_park_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, only the set, owner and victim fields read
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TRACKERS-1:0] cmt_i,

    // tracker records
    input logic [TRACKERS-1:0] gift_req_i,  // finishing with a placed way
    input logic [TRACKERS-1:0] idle_i,
    input logic [TRACKERS-1:0][SET_W-1:0] set_i,
    input logic [TRACKERS-1:0][WAY_W-1:0] way_i,
    input logic [TRACKERS-1:0] parked_way_i,
    input logic [TRACKERS-1:0] gift_valid_i,  // holds a promised way
    input logic [TRACKERS-1:0][HTID_W-1:0] gift_from_i,

    // oldest way-wait tracker of a set, from the park unit
    output logic gift_query_o,
    output logic [SET_W-1:0] gift_query_set_o,
    input logic gift_found_i,
    input logic [HTID_W-1:0] gift_htid_i,
    output logic gift_mark_o,

    // to the trackers
    output logic [TRACKERS-1:0] gift_pick_o,
    output logic [TRACKERS-1:0] gift_given_o,
    output logic [TRACKERS-1:0] gift_none_o,
    output logic [TRACKERS-1:0] gift_set_o,
    output logic [WAY_W-1:0] deliver_way_o,
    output logic [HTID_W-1:0] deliver_from_o,
    output logic [TRACKERS-1:0] gift_release_o,
    output logic [TRACKERS-1:0] set_parked_o
);

  function automatic logic in_trackers(logic [HTID_W-1:0] htid);
    return htid < HTID_W'(TRACKERS);
  endfunction

  // Callers check the range first, so the top bit of an HTID is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRACKER_W-1:0] slot_of(logic [HTID_W-1:0] htid);
    return htid[TRACKER_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PICK, QUERY, PROMISE
  // One hand-over at a time: pick a finishing tracker, read its set and way, find the oldest
  // way-wait tracker of that set, then check it is still parked before promising the way.
  logic                 gift_busy_q;
  logic                 gift_arb_valid;
  logic [ TRACKERS-1:0] gift_arb_grant;
  logic [TRACKER_W-1:0] gift_arb_idx;
  logic                 gift_pick_valid_q;
  logic [ TRACKERS-1:0] gift_pick_q;
  logic [TRACKER_W-1:0] gift_pick_idx_q;
  logic                 gift_query_q;
  logic                 gift_result_q;
  logic [   HTID_W-1:0] gift_deliver_from_q;
  logic [    WAY_W-1:0] gift_deliver_way_q;
  logic                 gift_ok;

  // The pick of the last cycle is masked because its tracker drops the request only after
  // seeing gift_pick_o.
  rb_group_arb #(
      .N(TRACKERS)
  ) u_gift_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (gift_req_i & ~gift_pick_q),
      .advance_i(!gift_busy_q),
      .valid_o  (gift_arb_valid),
      .grant_o  (gift_arb_grant),
      .idx_o    (gift_arb_idx)
  );

  // A target whose retry starts in this cycle still shows as parked, and is skipped.
  assign gift_ok = gift_result_q && gift_found_i && parked_way_i[slot_of(
      gift_htid_i
  )] && !gift_valid_i[slot_of(
      gift_htid_i
  )] && !(commit_start_i && commit_i.htid == gift_htid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gift_busy_q         <= 1'b0;
      gift_pick_valid_q   <= 1'b0;
      gift_pick_q         <= '0;
      gift_pick_idx_q     <= '0;
      gift_query_q        <= 1'b0;
      gift_result_q       <= 1'b0;
      gift_deliver_from_q <= '0;
      gift_deliver_way_q  <= '0;
    end else begin
      gift_pick_valid_q <= !gift_busy_q && gift_arb_valid;
      gift_pick_q       <= (!gift_busy_q && gift_arb_valid) ? gift_arb_grant : '0;
      gift_pick_idx_q   <= gift_arb_idx;
      gift_query_q      <= gift_pick_valid_q;
      gift_result_q     <= gift_query_q;
      if (gift_pick_valid_q) begin
        gift_deliver_from_q <= HTID_W'(gift_pick_idx_q);
        gift_deliver_way_q  <= way_i[gift_pick_idx_q];
      end
      if (!gift_busy_q && gift_arb_valid) gift_busy_q <= 1'b1;
      else if (gift_result_q) gift_busy_q <= 1'b0;
    end
  end

  assign gift_query_o     = gift_query_q;
  assign gift_query_set_o = set_i[gift_pick_idx_q];  // registered in the park unit
  assign gift_mark_o      = gift_result_q && gift_ok;
  assign deliver_way_o    = gift_deliver_way_q;
  assign deliver_from_o   = gift_deliver_from_q;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      gift_pick_o[t]  = gift_pick_q[t];
      gift_given_o[t] = gift_ok && gift_deliver_from_q == HTID_W'(t);
      gift_none_o[t]  = gift_result_q && !gift_ok && gift_deliver_from_q == HTID_W'(t);
      gift_set_o[t]   = gift_ok && gift_htid_i == HTID_W'(t);
    end
  end

  // RELEASE OF AN UNUSED GIFT
  // A parked tracker that starts without the promised way releases its giver a cycle later.
  logic              release_valid_q;
  logic [HTID_W-1:0] release_htid_q;
  logic              gift_used;

  assign gift_used = commit_i.victim_valid && commit_i.victim_from_valid
                  && commit_i.victim_from_htid == gift_from_i[slot_of(
      commit_i.htid
  )];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_htid_q  <= '0;
    end else begin
      release_valid_q <= commit_start_i && in_trackers(
          commit_i.htid
      ) && gift_valid_i[slot_of(
          commit_i.htid
      )] && !gift_used;
      release_htid_q <= gift_from_i[slot_of(commit_i.htid)];
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      gift_release_o[t] = release_valid_q && release_htid_q == HTID_W'(t);
    end
  end

  // SET HAS A WAY-WAIT TRACKER
  // Flags follow the commits a cycle late. A stale flag only delays a hand-over, because a
  // freed way always wakes the parked trackers of its set.
  logic [TRACKERS-1:0] set_match_q;
  logic                flag_update_q;
  logic [TRACKERS-1:0] set_parked_q;
  logic                any_parked_way;

  assign any_parked_way = |(set_match_q & parked_way_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_match_q   <= '0;
      flag_update_q <= 1'b0;
      set_parked_q  <= '0;
    end else begin
      flag_update_q <= commit_start_i || commit_park_i;
      for (int t = 0; t < TRACKERS; t++) begin
        set_match_q[t] <= (cmt_i[t] || (!idle_i[t] && set_i[t] == commit_i.set));
        if (flag_update_q && set_match_q[t]) set_parked_q[t] <= any_parked_way;
      end
    end
  end

  assign set_parked_o = set_parked_q;

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_one_gift_at_a_time, gift_pick_valid_q || gift_query_q || gift_result_q,
                  gift_busy_q)
  `RB_ASSERT_IMPL(a_receiver_not_giver, gift_ok, gift_htid_i != gift_deliver_from_q)
  `RB_ASSERT_IMPL(a_release_to_tracker, release_valid_q, in_trackers(release_htid_q))
  `RB_ASSERT_KNOWN(a_outputs_known, {gift_query_o, gift_mark_o, gift_pick_o, gift_release_o})

endmodule
