// Parked trackers in age order, their wake-ups and the retry queue push.
module rb_trk_park
  import rb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // commits
    input  logic                        commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_commit_t                  commit_i,          // shared bus, only park fields read
    /* verilator lint_on UNUSEDSIGNAL */
    // a tracker freed its way
    input  logic                        free_valid_i,
    input  logic       [     SET_W-1:0] free_set_i,
    // oldest way-wait tracker of a set, answered next cycle
    input  logic                        gift_query_i,
    input  logic       [     SET_W-1:0] gift_query_set_i,
    output logic                        gift_found_o,
    output logic       [    HTID_W-1:0] gift_htid_o,
    input  logic                        gift_mark_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    HTID_W-1:0] gift_mark_htid_i,  // always a tracker
    /* verilator lint_on UNUSEDSIGNAL */
    // a BI entry and a handover tracker are both free
    input  logic                        bi_ready_i,
    input  logic       [        BI_W:0] bi_free_soon_i,
    output logic                        bi_wait_o,
    // retry queue push
    output logic                        retry_valid_o,
    output logic       [    HTID_W-1:0] retry_htid_o,
    input  logic                        retry_ready_i,
    output logic       [PARTITIONS-1:0] park_full_o
);

  localparam int SLOTS = TRACKERS;
  localparam int SLOT_COUNT_W = TRACKER_W + 1;
  localparam int PARKED_W = TRACKER_W + 1;

  typedef struct packed {
    logic                 valid;
    logic [TRACKER_W-1:0] htid;
    rb_park_e             kind;
    logic [SET_W-1:0]     set;
    logic [PART_W-1:0]    partition;
    logic                 wake;       // retry wanted
    logic                 queued;     // retry pushed, its commit not seen yet
    logic                 gifted;     // a finishing tracker promised its way
    logic                 bi_woken;   // woken against a BI entry, its commit not seen yet
  } slot_t;

  function automatic logic [SLOTS-1:0] above_any(logic [SLOTS-1:0] bits);
    logic [SLOTS-1:0] prefix;
    prefix = bits << 1;
    for (int shift = 1; shift < SLOTS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  slot_t [SLOTS-1:0] slot_q;
  slot_t [SLOTS-1:0] slot_upd;
  slot_t [SLOTS-1:0] slot_d;
  logic [SLOT_COUNT_W-1:0] count_q;
  logic [SLOT_COUNT_W-1:0] count_d;

  logic park_new;
  logic park_again;
  logic unpark;
  logic [SLOTS-1:0] commit_hit;
  logic [SLOTS-1:0] removed_below;
  logic [SLOTS-1:0] tail_onehot;
  logic recent_free;
  slot_t new_slot;
  logic [PART_W-1:0] unpark_partition;

  logic [COMMIT_WINDOW-1:0] history_valid_q;
  logic [COMMIT_WINDOW-1:0][SET_W-1:0] history_set_q;

  logic [SLOTS-1:0] retry_cand;
  logic [SLOTS-1:0] retry_first;
  logic retry_pick_valid_q;
  logic [TRACKER_W-1:0] retry_pick_q;
  logic retry_out_valid_q;
  logic [TRACKER_W-1:0] retry_out_q;
  logic retry_loaded_q;
  logic retry_load;

  logic [SLOTS-1:0] bi_cand;
  logic [SLOTS-1:0] bi_first;
  logic [SLOTS-1:0] bi_busy_slots;
  logic [SLOTS-1:0] bi_woken;
  logic bi_first_valid_q;
  logic [TRACKER_W-1:0] bi_first_q;
  logic [SLOT_COUNT_W-1:0] bi_woken_q;  // slots with bi_woken set
  logic bi_hold_q;
  logic bi_mark;
  logic bi_release_q;
  logic bi_wait_q;

  logic [SLOTS-1:0] gift_cand;
  logic gift_found_q;
  logic [TRACKER_W-1:0] gift_htid_q;

  logic [PARTITIONS-1:0][PARKED_W-1:0] parked_q;
  logic [PARTITIONS-1:0] park_full_q;

  // COMMIT DECODE
  assign park_new   = commit_valid_i && commit_i.action == ACT_PARK && commit_i.kind != PK_RETRY;
  assign park_again = commit_valid_i && commit_i.action == ACT_PARK && commit_i.kind == PK_RETRY;
  assign unpark     = commit_valid_i && commit_i.action == ACT_START && commit_i.kind == PK_RETRY;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      commit_hit[i] = slot_q[i].valid && (slot_q[i].htid == commit_i.htid[TRACKER_W-1:0]);
    end
  end

  // A way freed within the pipeline depth may have been seen pinned by the parking decision.
  always_comb begin
    recent_free = free_valid_i && (free_set_i == commit_i.set);
    for (int i = 0; i < COMMIT_WINDOW; i++) begin
      if (history_valid_q[i] && history_set_q[i] == commit_i.set) recent_free = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[COMMIT_WINDOW-2:0], free_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    history_set_q <= {history_set_q[COMMIT_WINDOW-2:0], free_set_i};
  end

  // SLOT UPDATES IN PLACE
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_upd[i] = slot_q[i];
      if (park_again && commit_hit[i]) begin
        slot_upd[i].kind = commit_i.park;
        slot_upd[i].queued = 1'b0;
        slot_upd[i].bi_woken = 1'b0;
        // A way-wait tracker that still holds a promised way must retry to use it.
        slot_upd[i].wake = slot_q[i].wake
            || (commit_i.park == PARK_WAY && (recent_free || slot_q[i].gifted));
      end
      if (free_valid_i && slot_q[i].valid && slot_q[i].kind == PARK_WAY
          && slot_q[i].set == free_set_i) begin
        slot_upd[i].wake = 1'b1;
      end
      if (gift_mark_i && slot_q[i].valid && slot_q[i].htid == gift_mark_htid_i[TRACKER_W-1:0]) begin
        slot_upd[i].gifted = 1'b1;
        slot_upd[i].wake   = 1'b1;
      end
      if (bi_mark && slot_q[i].valid && slot_q[i].htid == bi_first_q) begin
        slot_upd[i].wake = 1'b1;
        slot_upd[i].bi_woken = 1'b1;
      end
      if (retry_load && slot_q[i].valid && slot_q[i].htid == retry_pick_q) begin
        slot_upd[i].wake   = 1'b0;
        slot_upd[i].queued = 1'b1;
      end
    end
  end

  // REMOVE AND INSERT
  // The commit action gates the shift and the tail late, after the slot
  // compare and the count decode that need only the HTID and the count.
  logic [SLOTS-1:0] hit_below;
  logic [  SLOTS:0] count_is;

  assign hit_below = commit_hit | above_any(commit_hit);
  assign removed_below = unpark ? hit_below : '0;

  always_comb begin
    for (int i = 0; i <= SLOTS; i++) count_is[i] = (count_q == SLOT_COUNT_W'(i));
    for (int i = 0; i < SLOTS; i++) begin
      tail_onehot[i] = park_new && (unpark ? count_is[i+1] : count_is[i]);
    end
  end

  always_comb begin
    new_slot           = '0;
    new_slot.valid     = 1'b1;
    new_slot.htid      = commit_i.htid[TRACKER_W-1:0];
    new_slot.kind      = commit_i.park;
    new_slot.set       = commit_i.set;
    new_slot.partition = commit_i.partition;
    new_slot.wake      = commit_i.park == PARK_WAY && recent_free;
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      if (removed_below[i]) slot_d[i] = (i == SLOTS - 1) ? '0 : slot_upd[(i+1)%SLOTS];
      else slot_d[i] = slot_upd[i];
      if (tail_onehot[i]) slot_d[i] = new_slot;
    end
  end

  assign count_d = count_q + SLOT_COUNT_W'(park_new) - SLOT_COUNT_W'(unpark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      count_q <= '0;
    end else begin
      slot_q  <= slot_d;
      count_q <= count_d;
    end
  end

  // RETRY PUSH, OLDEST WOKEN FIRST
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      retry_cand[i] = slot_q[i].valid && slot_q[i].wake && !slot_q[i].queued;
    end
  end
  assign retry_first = retry_cand & ~above_any(retry_cand);

  // The pick is a cycle old, so the cycle after a load is skipped to avoid pushing it twice.
  assign retry_load = retry_pick_valid_q && !retry_loaded_q
                   && (!retry_out_valid_q || retry_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pick_valid_q <= 1'b0;
      retry_pick_q       <= '0;
      retry_out_valid_q  <= 1'b0;
      retry_out_q        <= '0;
      retry_loaded_q     <= 1'b0;
    end else begin
      retry_pick_valid_q <= |retry_cand;
      retry_pick_q       <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (retry_first[i]) retry_pick_q <= slot_q[i].htid;
      end
      retry_loaded_q <= retry_load;
      if (retry_load) begin
        retry_out_valid_q <= 1'b1;
        retry_out_q       <= retry_pick_q;
      end else if (retry_ready_i) begin
        retry_out_valid_q <= 1'b0;
      end
    end
  end

  assign retry_valid_o = retry_out_valid_q;
  assign retry_htid_o  = HTID_W'(retry_out_q);

  // BI-WAIT WAKE
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      bi_cand[i] = slot_q[i].valid && slot_q[i].kind == PARK_BI && !slot_q[i].wake
                && !slot_q[i].queued;
      bi_busy_slots[i] = slot_q[i].valid && slot_q[i].kind == PARK_BI
                      && (slot_q[i].wake || slot_q[i].queued);
      bi_woken[i] = slot_q[i].valid && slot_q[i].bi_woken;
    end
  end
  assign bi_first = bi_cand & ~above_any(bi_cand);

  // Waiters wake oldest first while fewer are in flight than BI entries are free or
  // draining. A new request can take the entry first, and the waiter then parks again.
  // A park kind that changed in place may make an older slot a BI waiter, so the pick rests.
  assign bi_mark = bi_ready_i && bi_first_valid_q && !bi_hold_q
                && (32'(bi_woken_q) < 32'(bi_free_soon_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_first_valid_q <= 1'b0;
      bi_first_q       <= '0;
      bi_woken_q       <= '0;
      bi_release_q     <= 1'b0;
      bi_hold_q        <= 1'b0;
      bi_wait_q        <= 1'b0;
    end else begin
      bi_first_valid_q <= |bi_cand;
      bi_first_q       <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (bi_first[i]) bi_first_q <= slot_q[i].htid;
      end
      bi_woken_q <= bi_woken_q + SLOT_COUNT_W'(bi_mark) - SLOT_COUNT_W'(bi_release_q);
      bi_hold_q <= bi_mark || park_again;
      bi_wait_q <= |(bi_cand | bi_busy_slots);

      // A commit reaches the count a cycle late, which keeps the slot compare off the adder.
      bi_release_q <= (park_again || unpark) && |(commit_hit & bi_woken);
    end
  end

  assign bi_wait_o = bi_wait_q;

  // OLDEST WAY-WAIT TRACKER OF A SET
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      gift_cand[i] = gift_query_i && slot_q[i].valid && slot_q[i].kind == PARK_WAY
                  && !slot_q[i].gifted && slot_q[i].set == gift_query_set_i;
    end
  end

  // The oldest candidate is picked in groups of four slots and then across the
  // groups, both as log-depth prefixes, and the HTID is selected by one-hot
  // AND-OR trees. A priority chain over the groups missed the clock behind the
  // set compare.
  localparam int GROUP_SIZE = 4;
  localparam int GROUPS = SLOTS / GROUP_SIZE;

  logic [   GROUPS-1:0]                gift_group_any;
  logic [   GROUPS-1:0][TRACKER_W-1:0] gift_group_htid;
  logic [   GROUPS-1:0]                gift_group_first;
  logic                                gift_any;
  logic [TRACKER_W-1:0]                gift_pick;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_SIZE-1:0] cand;
      logic [GROUP_SIZE-1:0] first;
      cand = gift_cand[g*GROUP_SIZE+:GROUP_SIZE];
      first = cand & ~GROUP_SIZE'(above_any(SLOTS'(cand)));
      gift_group_any[g] = |cand;
      gift_group_htid[g] = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        gift_group_htid[g] |= first[i] ? slot_q[g*GROUP_SIZE+i].htid : '0;
      end
    end
    gift_group_first = gift_group_any & ~GROUPS'(above_any(SLOTS'(gift_group_any)));
    gift_any = |gift_group_any;
    gift_pick = '0;
    for (int g = 0; g < GROUPS; g++) begin
      gift_pick |= gift_group_first[g] ? gift_group_htid[g] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gift_found_q <= 1'b0;
      gift_htid_q  <= '0;
    end else begin
      gift_found_q <= gift_any;
      gift_htid_q  <= gift_pick;
    end
  end

  assign gift_found_o = gift_found_q;
  assign gift_htid_o  = HTID_W'(gift_htid_q);

  // PARKED PER PARTITION
  always_comb begin
    unpark_partition = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (commit_hit[i]) unpark_partition = unpark_partition | slot_q[i].partition;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q    <= '0;
      park_full_q <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        logic [PARKED_W-1:0] next;
        next = parked_q[p];
        if (park_new && commit_i.partition == PART_W'(p)) next = next + 1'b1;
        if (unpark && unpark_partition == PART_W'(p)) next = next - 1'b1;
        parked_q[p]    <= next;
        park_full_q[p] <= 32'(next) >= PARK_LIMIT;
      end
    end
  end

  assign park_full_o = park_full_q;

  `include "rb_assert.svh"
`ifndef SYNTHESIS
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_queued;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_valid[i]  = slot_q[i].valid;
      slot_queued[i] = slot_q[i].queued;
    end
  end
`endif

  `RB_ASSERT_HANDSHAKE(a_retry_handshake, retry_valid_o, retry_ready_i, retry_htid_o)
  `RB_ASSERT_IMPL(a_park_is_new, park_new, commit_hit == '0)
  `RB_ASSERT_IMPL(a_park_kind_known, park_new || park_again, commit_i.park != PARK_NONE)
  `RB_ASSERT_IMPL(a_retry_commit_queued, park_again || unpark, $onehot(commit_hit)
                  && |(commit_hit & slot_queued))
  `RB_ASSERT_IMPL(a_no_overflow, park_new, 32'(count_q) < SLOTS)
  `RB_ASSERT(a_woken_count, 32'($countones(bi_woken)) + 32'(bi_release_q) == 32'(bi_woken_q))
  `RB_ASSERT(a_count_matches, 32'($countones(slot_valid)) == 32'(count_q))
  `RB_ASSERT(a_slots_compact, (slot_valid & (slot_valid + 1'b1)) == '0)

endmodule
