// Proof harness for the tracker pool: no HTID is handed out twice and every freed HTID returns.
module formal_tracker_pool
  import rb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              reserve_i,
    input logic              take_alloc_i,
    input logic              take_handover_i,
    input logic              drop_reservation_i,
    input logic              free_valid_i,
    input logic [HTID_W-1:0] free_htid_i,
    input logic              bi_free_valid_i,
    input logic [HTID_W-1:0] bi_free_htid_i
);

  localparam int COUNT_W = TRACKER_W + 2;

  logic                can_reserve;
  logic [  HTID_W-1:0] alloc_htid;
  logic [  HTID_W-1:0] handover_htid;
  logic                handover_ok;
  logic [TRACKERS-1:0] free_map;

  rb_tracker_pool u_pool (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reserve_i         (reserve_i),
      .can_reserve_o     (can_reserve),
      .take_alloc_i      (take_alloc_i),
      .take_handover_i   (take_handover_i),
      .drop_reservation_i(drop_reservation_i),
      .alloc_htid_o      (alloc_htid),
      .handover_htid_o   (handover_htid),
      .handover_ok_o     (handover_ok),
      .free_valid_i      (free_valid_i),
      .free_htid_i       (free_htid_i),
      .bi_free_valid_i   (bi_free_valid_i),
      .bi_free_htid_i    (bi_free_htid_i),
      .free_map_o        (free_map)
  );

  // RESET
  // The run starts in reset. Reset may come again at any later cycle.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // SHADOW STATE
  // held_q is every tracker handed out and not yet freed, and reservations_q
  // counts the A0 reservations that F4 has not yet taken or dropped.
  logic [TRACKERS-1:0] held_q;
  logic [TRACKERS-1:0] held_d;
  logic [ COUNT_W-1:0] reservations_q;
  logic [ COUNT_W-1:0] reservations_d;
  logic [ COUNT_W-1:0] open_reservations;

  assign open_reservations = reservations_q + COUNT_W'(reserve_i);

  always_comb begin
    held_d = held_q;
    if (take_alloc_i) held_d[alloc_htid[TRACKER_W-1:0]] = 1'b1;
    if (take_handover_i) held_d[handover_htid[TRACKER_W-1:0]] = 1'b1;
    if (free_valid_i) held_d[free_htid_i[TRACKER_W-1:0]] = 1'b0;
    if (bi_free_valid_i) held_d[bi_free_htid_i[TRACKER_W-1:0]] = 1'b0;
  end

  assign reservations_d = open_reservations - COUNT_W'(take_alloc_i) - COUNT_W'(drop_reservation_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      reservations_q <= '0;
    end else begin
      held_q         <= held_d;
      reservations_q <= reservations_d;
    end
  end

  // INTERFACE RULES
  // A0 reserves only when the pool allows it, F4 takes or drops only against
  // an open reservation and takes a handover tracker only when offered one,
  // and only the holder of a tracker frees it.
  always_comb begin
    if (rst_ni) begin
      if (reserve_i) assume (can_reserve);
      assume (32'(take_alloc_i) + 32'(drop_reservation_i) <= 32'(open_reservations));
      if (take_handover_i) assume (handover_ok);
      if (free_valid_i) begin
        assume (32'(free_htid_i) < TRACKERS);
        assume (held_q[free_htid_i[TRACKER_W-1:0]]);
      end
      if (bi_free_valid_i) begin
        assume (32'(bi_free_htid_i) < TRACKERS);
        assume (held_q[bi_free_htid_i[TRACKER_W-1:0]]);
      end
      if (free_valid_i && bi_free_valid_i) assume (free_htid_i != bi_free_htid_i);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // a take hands out a free tracker, never one already held
      if (take_alloc_i) begin
        assert (32'(alloc_htid) < TRACKERS);
        assert (!held_q[alloc_htid[TRACKER_W-1:0]]);
      end
      if (take_handover_i) begin
        assert (32'(handover_htid) < TRACKERS);
        assert (!held_q[handover_htid[TRACKER_W-1:0]]);
      end
      if (take_alloc_i && take_handover_i) assert (alloc_htid != handover_htid);

      // every freed tracker is back in the free map, and only those
      assert (free_map == ~held_q);

      // every open reservation is backed by a free tracker
      assert (32'(reservations_q) <= 32'($countones(~held_q)));
    end
  end

  // INDUCTION INVARIANTS
  // The pool's counters and offered ids against the shadow state.
  logic [TRACKERS-1:0] lowest_free;
  logic [TRACKERS-1:0] highest_free;

  always_comb begin
    lowest_free  = '0;
    highest_free = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (!held_q[i]) lowest_free = TRACKERS'(1) << i;
    end
    for (int i = 0; i < TRACKERS; i++) begin
      if (!held_q[i]) highest_free = TRACKERS'(1) << i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(u_pool.free_count_q) == 32'($countones(~held_q)));
      assert (u_pool.reserved_q == reservations_q);
      assert (u_pool.spare_q == u_pool.free_count_q - u_pool.reserved_q);
      if (held_q != '1) begin
        assert (lowest_free[alloc_htid[TRACKER_W-1:0]] && 32'(alloc_htid) < TRACKERS);
        assert (highest_free[handover_htid[TRACKER_W-1:0]] && 32'(handover_htid) < TRACKERS);
      end
      assert (can_reserve == (u_pool.spare_q > COUNT_W'(HANDOVER_RESERVE)));
      assert (handover_ok == (u_pool.spare_q != '0));
    end
  end

  // COVERS
  always_comb begin
    if (rst_ni) begin
      cover (take_alloc_i && take_handover_i && free_valid_i && bi_free_valid_i);
      cover (held_q == '1);
    end
  end

endmodule
