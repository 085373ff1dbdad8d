// Parked trackers in age order, their wake-ups and the retry queue push.
module rb_trk_park
  import rb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // commits
    input  logic                        commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_commit_t                  commit_i,            // shared bus, only park fields read
    /* verilator lint_on UNUSEDSIGNAL */
    // a tracker freed its way
    input  logic                        free_valid_i,
    input  logic       [     SET_W-1:0] free_set_i,
    // a scrub invalidated an uncorrectable way
    input  logic                        scrub_free_valid_i,
    input  logic       [     SET_W-1:0] scrub_free_set_i,
    // oldest way-wait tracker of a set, answered next cycle
    input  logic                        gift_query_i,
    input  logic       [     SET_W-1:0] gift_query_set_i,    // a cycle ahead of the query
    output logic                        gift_found_o,
    output logic       [    HTID_W-1:0] gift_htid_o,
    input  logic                        gift_mark_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    HTID_W-1:0] gift_mark_htid_i,    // the answer, marked by its slot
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
  localparam int PICK_LEAVES = 1 << $clog2(SLOTS);

  typedef struct packed {
    logic                 valid;
    logic [TRACKER_W-1:0] htid;
    rb_park_e             kind;
    logic [SET_W-1:0]     set;
    logic                 wake;      // retry wanted
    logic                 queued;    // retry pushed, its commit not seen yet
    logic                 gifted;    // a finishing tracker promised its way
    logic                 bi_woken;  // woken against a BI entry, its commit not seen yet
  } slot_t;

  typedef struct packed {
    logic                 park_new;
    logic                 park_again;
    logic                 unpark;
    logic [TRACKER_W-1:0] htid;
    rb_park_e             park;
    logic [SET_W-1:0]     set;
    logic [PART_W-1:0]    partition;
  } pending_t;

  // A binary tree picks the oldest candidate, older slots on the left, so each level costs one mux.
  function automatic logic [TRACKER_W:0] oldest(logic [SLOTS-1:0] cand,
                                                logic [SLOTS-1:0][TRACKER_W-1:0] htids);
    logic [2*PICK_LEAVES-1:1]                any;
    logic [2*PICK_LEAVES-1:1][TRACKER_W-1:0] htid;
    for (int i = 0; i < PICK_LEAVES; i++) begin
      any[PICK_LEAVES+i]  = (i < SLOTS) && cand[i%SLOTS];
      htid[PICK_LEAVES+i] = htids[i%SLOTS];
    end
    for (int node = PICK_LEAVES - 1; node >= 1; node--) begin
      any[node]  = any[2*node] || any[2*node+1];
      htid[node] = any[2*node] ? htid[2*node] : htid[2*node+1];
    end
    return {any[1], htid[1]};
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
  logic recent_free;
  slot_t new_slot;
  logic [PARTITIONS-1:0] unpark_partition;  // one-hot

  pending_t pending_q;
  logic [SLOTS-1:0] hit_q;  // slot that the pending commit names
  logic [SLOTS-1:0] again_slot;
  logic [SLOTS-1:0] unpark_slot;
  logic [SLOTS-1:0] removed_below;
  logic [SLOTS-1:0] tail_onehot;

  logic [COMMIT_WINDOW-1:0] history_valid_q;
  logic [COMMIT_WINDOW-1:0][SET_W-1:0] history_set_q;
  logic [COMMIT_WINDOW-1:0] scrub_history_valid_q;
  logic [COMMIT_WINDOW-1:0][SET_W-1:0] scrub_history_set_q;
  logic commit_recent;
  logic recent_free_q;  // a free of the commit window hit the pending commit's set

  logic [SLOTS-1:0] view_valid;
  rb_park_e [SLOTS-1:0] view_kind;
  logic [SLOTS-1:0] view_wake;
  logic [SLOTS-1:0] view_queued;
  logic [SLOTS-1:0][TRACKER_W-1:0] slot_htid;
  logic new_wake;

  logic [SLOTS-1:0] retry_cand;
  logic retry_slot_found;
  logic [TRACKER_W-1:0] retry_slot_htid;
  logic retry_new_found;
  logic retry_pick_valid_q;
  logic [TRACKER_W-1:0] retry_pick_q;
  logic retry_out_valid_q;
  logic [TRACKER_W-1:0] retry_out_q;
  logic retry_loaded_q;
  logic retry_load;

  logic [SLOTS-1:0] bi_cand;
  logic bi_slot_found;
  logic [TRACKER_W-1:0] bi_slot_htid;
  logic bi_new_found;
  logic [SLOTS-1:0] bi_busy_slots;
  logic [SLOTS-1:0] bi_woken;
  logic bi_first_valid_q;
  logic [TRACKER_W-1:0] bi_first_q;
  logic [SLOT_COUNT_W-1:0] bi_woken_q;  // slots with bi_woken set
  logic bi_hold_q;
  logic bi_mark;
  logic bi_release_q;
  logic bi_wait_q;

  logic [SET_W-1:0] gift_set_q;
  logic [SLOTS-1:0] gift_open;
  logic [SLOTS-1:0] gift_cand;
  logic gift_slot_found;
  logic [TRACKER_W-1:0] gift_slot_htid;
  logic gift_new_found;
  logic [SLOTS-1:0] gift_first;
  logic gift_found_q;
  logic [TRACKER_W-1:0] gift_htid_q;
  logic [SLOTS-1:0] gift_slot_q;  // where the answer sits, for the mark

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

  // SLOT UPDATES IN PLACE
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_upd[i] = slot_q[i];
      if (again_slot[i]) begin
        slot_upd[i].kind = pending_q.park;
        slot_upd[i].queued = 1'b0;
        slot_upd[i].bi_woken = 1'b0;
        // A way-wait tracker that still holds a promised way must retry to use it.
        slot_upd[i].wake = slot_q[i].wake
            || (pending_q.park == PARK_WAY && (recent_free || slot_q[i].gifted));
      end
      if (free_valid_i && slot_q[i].valid && view_kind[i] == PARK_WAY
          && slot_q[i].set == free_set_i) begin
        slot_upd[i].wake = 1'b1;
      end
      if (scrub_free_valid_i && slot_q[i].valid && view_kind[i] == PARK_WAY
          && slot_q[i].set == scrub_free_set_i) begin
        slot_upd[i].wake = 1'b1;
      end
      if (gift_mark_i && gift_slot_q[i]) begin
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
  logic [SLOTS-1:0] count_is;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      count_is[i]    = count_q == SLOT_COUNT_W'(i);
      tail_onehot[i] = pending_q.park_new && count_is[i];
    end
  end

  always_comb begin
    new_slot       = '0;
    new_slot.valid = 1'b1;
    new_slot.htid  = pending_q.htid;
    new_slot.kind  = pending_q.park;
    new_slot.set   = pending_q.set;
    new_slot.wake  = pending_q.park == PARK_WAY && recent_free;
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      if (removed_below[i]) slot_d[i] = (i == SLOTS - 1) ? '0 : slot_upd[(i+1)%SLOTS];
      else slot_d[i] = slot_upd[i];
      if (tail_onehot[i]) slot_d[i] = new_slot;
    end
  end

  assign count_d = count_q + SLOT_COUNT_W'(pending_q.park_new) - SLOT_COUNT_W'(pending_q.unpark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      count_q <= '0;
    end else begin
      slot_q  <= slot_d;
      count_q <= count_d;
    end
  end

  // COMMIT REGISTER
  // A commit reaches the slots a cycle late, so that its decode and HTID match
  // fan out from registers. The match is shifted down when the commit applied
  // in this cycle removes a slot below it.
  logic [SLOTS-1:0] hit_shifted;

  assign again_slot    = pending_q.park_again ? hit_q : '0;
  assign unpark_slot   = pending_q.unpark ? hit_q : '0;
  assign removed_below = unpark_slot | SLOTS'(bits_above(PREFIX_W'(unpark_slot), SLOTS));

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      if (removed_below[i]) hit_shifted[i] = (i < SLOTS - 1) && commit_hit[(i+1)%SLOTS];
      else hit_shifted[i] = commit_hit[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      hit_q         <= '0;
      recent_free_q <= 1'b0;
    end else begin
      pending_q.park_new   <= park_new;
      pending_q.park_again <= park_again;
      pending_q.unpark     <= unpark;
      pending_q.htid       <= commit_i.htid[TRACKER_W-1:0];
      pending_q.park       <= commit_i.park;
      pending_q.set        <= commit_i.set;
      pending_q.partition  <= commit_i.partition;
      hit_q                <= (park_again || unpark) ? hit_shifted : '0;
      recent_free_q        <= commit_recent;
    end
  end

  // FREES SEEN BY A PARK
  // A way freed within the pipeline depth may have been seen pinned by the
  // parking decision. The window is matched against the commit as it arrives,
  // and a free in the cycle the commit waits in its register is added after.
  // A scrub free can come in the cycle of a tracker free, so it has a window
  // of its own.
  always_comb begin
    commit_recent = (free_valid_i && (free_set_i == commit_i.set))
        || (scrub_free_valid_i && (scrub_free_set_i == commit_i.set));
    for (int i = 0; i < COMMIT_WINDOW; i++) begin
      if (history_valid_q[i] && history_set_q[i] == commit_i.set) commit_recent = 1'b1;
      if (scrub_history_valid_q[i] && scrub_history_set_q[i] == commit_i.set) begin
        commit_recent = 1'b1;
      end
    end
    recent_free = recent_free_q || (free_valid_i && (free_set_i == pending_q.set))
        || (scrub_free_valid_i && (scrub_free_set_i == pending_q.set));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q       <= '0;
      scrub_history_valid_q <= '0;
    end else begin
      history_valid_q       <= {history_valid_q[COMMIT_WINDOW-2:0], free_valid_i};
      scrub_history_valid_q <= {scrub_history_valid_q[COMMIT_WINDOW-2:0], scrub_free_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    history_set_q       <= {history_set_q[COMMIT_WINDOW-2:0], free_set_i};
    scrub_history_set_q <= {scrub_history_set_q[COMMIT_WINDOW-2:0], scrub_free_set_i};
  end

  // SLOTS AS THE PICKS SEE THEM
  // The picks read the slots with the pending commit applied, as the commit's
  // own cycle would have left them, so every output comes in the cycle it
  // would if the commit reached the slots at once.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      view_valid[i]  = slot_q[i].valid && !unpark_slot[i];
      view_kind[i]   = slot_q[i].kind;
      view_wake[i]   = slot_q[i].wake;
      view_queued[i] = slot_q[i].queued;
      if (again_slot[i]) begin
        view_kind[i] = pending_q.park;
        view_queued[i] = 1'b0;
        view_wake[i]   = slot_q[i].wake
            || (pending_q.park == PARK_WAY && (recent_free_q || slot_q[i].gifted));
      end
      slot_htid[i] = slot_q[i].htid;
    end
  end

  assign new_wake = pending_q.park == PARK_WAY && recent_free_q;

  // RETRY PUSH, OLDEST WOKEN FIRST
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      retry_cand[i] = view_valid[i] && view_wake[i] && !view_queued[i];
    end
  end
  assign {retry_slot_found, retry_slot_htid} = oldest(retry_cand, slot_htid);
  assign retry_new_found = pending_q.park_new && new_wake;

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
      retry_pick_valid_q <= retry_slot_found || retry_new_found;
      retry_pick_q       <= retry_slot_found ? retry_slot_htid : pending_q.htid;
      retry_loaded_q     <= retry_load;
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
      bi_cand[i] = view_valid[i] && view_kind[i] == PARK_BI && !view_wake[i] && !view_queued[i];
      bi_busy_slots[i] = view_valid[i] && view_kind[i] == PARK_BI
                      && (view_wake[i] || view_queued[i]);
      bi_woken[i] = slot_q[i].valid && slot_q[i].bi_woken;
    end
  end
  assign {bi_slot_found, bi_slot_htid} = oldest(bi_cand, slot_htid);
  assign bi_new_found = pending_q.park_new && pending_q.park == PARK_BI;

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
      bi_first_valid_q <= bi_slot_found || bi_new_found;
      bi_first_q       <= bi_slot_found ? bi_slot_htid : pending_q.htid;
      bi_woken_q       <= bi_woken_q + SLOT_COUNT_W'(bi_mark) - SLOT_COUNT_W'(bi_release_q);
      bi_hold_q        <= bi_mark || park_again;
      bi_wait_q        <= bi_slot_found || bi_new_found || |bi_busy_slots;

      // A commit reaches the slots a cycle late and the count a cycle after that, which
      // keeps the slot compare off the adder.
      bi_release_q     <= (pending_q.park_again || pending_q.unpark) && |(hit_q & bi_woken);
    end
  end

  assign bi_wait_o = bi_wait_q;

  // OLDEST WAY-WAIT TRACKER OF A SET
  // The answer's slot is kept one-hot, moved with the slots, so the mark that
  // follows needs no HTID compare on the answer's wide fanout.
  // The set is registered here, so the compare and the pick have the whole
  // cycle rather than what is left after the caller's read of the set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gift_set_q <= '0;
    end else begin
      gift_set_q <= gift_query_set_i;
    end
  end

  // A new park still in the commit register is the youngest candidate.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      gift_open[i] = view_valid[i] && view_kind[i] == PARK_WAY && !slot_q[i].gifted;
      gift_cand[i] = gift_open[i] && slot_q[i].set == gift_set_q;
    end
  end

  assign {gift_slot_found, gift_slot_htid} = oldest(gift_cand, slot_htid);
  assign gift_first = SLOTS'(lowest_one(PREFIX_W'(gift_cand), SLOTS));
  assign gift_new_found = pending_q.park_new && pending_q.park == PARK_WAY
                       && pending_q.set == gift_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gift_found_q <= 1'b0;
      gift_htid_q  <= '0;
      gift_slot_q  <= '0;
    end else begin
      gift_found_q <= gift_query_i && (gift_slot_found || gift_new_found);
      gift_htid_q  <= gift_slot_found ? gift_slot_htid : pending_q.htid;
      for (int i = 0; i < SLOTS; i++) begin
        logic first;
        first = removed_below[i] ? (i < SLOTS - 1) && gift_first[(i+1)%SLOTS] : gift_first[i];
        gift_slot_q[i] <= gift_query_i
            && (first || (gift_new_found && !gift_slot_found && tail_onehot[i]));
      end
    end
  end

  assign gift_found_o = gift_found_q;
  assign gift_htid_o  = HTID_W'(gift_htid_q);

  // PARKED PER PARTITION
  // Each tracker's partition is kept by HTID, so an unpark finds it by a
  // decode of its own HTID rather than by the slot compare.
  logic [TRACKERS-1:0][PART_W-1:0] partition_of_q;

  always_ff @(posedge clk_i) begin
    if (pending_q.park_new) partition_of_q[pending_q.htid] <= pending_q.partition;
  end

  // The unpark's partition is looked up from the commit register, so the
  // commit's HTID stays off the limit test. An unpark therefore lowers the
  // count a cycle after a park would raise it, which can only hold back new
  // issue a cycle longer.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      unpark_partition[p] = pending_q.unpark && partition_of_q[pending_q.htid] == PART_W'(p);
    end
  end

  // A park changes the count a cycle late, so the limit test only selects
  // among tests of the count.
  logic [PARTITIONS-1:0] more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q    <= '0;
      more_q      <= '0;
      park_full_q <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        logic more;
        logic less;
        logic [PARKED_W-1:0] count;
        more  = park_new && commit_i.partition == PART_W'(p);
        less  = unpark_partition[p];
        count = parked_q[p] + PARKED_W'(more_q[p]);
        parked_q[p] <= count - PARKED_W'(less);
        more_q[p]   <= more;
        if (more && !less) park_full_q[p] <= 32'(count) + 1 >= PARK_LIMIT;
        else if (less && !more) park_full_q[p] <= 32'(count) - 1 >= PARK_LIMIT;
        else park_full_q[p] <= 32'(count) >= PARK_LIMIT;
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

  logic [TRACKER_W-1:0] marked_htid;

  always_comb begin
    marked_htid = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (gift_slot_q[i] && slot_q[i].valid) marked_htid = marked_htid | slot_q[i].htid;
    end
  end

  // Reference for the gift query: a queue that takes each commit in its own
  // cycle, with only the fields the query reads. The answers must agree.
  slot_t [SLOTS-1:0] ref_q;
  logic ref_found_q;
  logic [TRACKER_W-1:0] ref_htid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q       <= '0;
      ref_found_q <= 1'b0;
      ref_htid_q  <= '0;
    end else begin
      automatic slot_t [SLOTS-1:0] next = ref_q;
      automatic int hit = -1;
      automatic int count = 0;
      ref_found_q <= 1'b0;
      for (int i = SLOTS - 1; i >= 0; i--) begin
        if (gift_query_i && ref_q[i].valid && ref_q[i].kind == PARK_WAY && !ref_q[i].gifted
            && ref_q[i].set == gift_set_q) begin
          ref_found_q <= 1'b1;
          ref_htid_q  <= ref_q[i].htid;
        end
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (ref_q[i].valid) count++;
        if (ref_q[i].valid && ref_q[i].htid == commit_i.htid[TRACKER_W-1:0]) hit = i;
        if (gift_mark_i && ref_q[i].valid && ref_q[i].htid == gift_mark_htid_i[TRACKER_W-1:0]) begin
          next[i].gifted = 1'b1;
        end
      end
      if (park_again && hit >= 0) next[hit].kind = commit_i.park;
      if (unpark && hit >= 0) begin
        for (int i = hit; i < SLOTS - 1; i++) next[i] = next[i+1];
        next[SLOTS-1] = '0;
      end
      if (park_new && count < SLOTS) begin
        next[count]       = '0;
        next[count].valid = 1'b1;
        next[count].htid  = commit_i.htid[TRACKER_W-1:0];
        next[count].kind  = commit_i.park;
        next[count].set   = commit_i.set;
      end
      ref_q <= next;
    end
  end
`endif

  `RB_ASSERT_HANDSHAKE(a_retry_handshake, retry_valid_o, retry_ready_i, retry_htid_o)
  `RB_ASSERT_IMPL(a_park_is_new, park_new, commit_hit == '0)
  `RB_ASSERT_IMPL(a_park_kind_known, park_new || park_again, commit_i.park != PARK_NONE)
  `RB_ASSERT_IMPL(a_retry_commit_queued, park_again || unpark, $onehot(commit_hit)
                  && |(commit_hit & slot_queued))
  `RB_ASSERT_IMPL(a_no_overflow, pending_q.park_new, 32'(count_q) < SLOTS)
  `RB_ASSERT(a_woken_count, 32'($countones(bi_woken)) + 32'(bi_release_q) == 32'(bi_woken_q))
  `RB_ASSERT_IMPL(a_retry_not_removed, park_again || unpark, (commit_hit & unpark_slot) == '0)
  `RB_ASSERT_IMPL(a_retry_not_pending, (park_again || unpark) && pending_q.park_new,
                  commit_i.htid[TRACKER_W-1:0] != pending_q.htid)
  `RB_ASSERT_IMPL(a_pending_slot_valid, pending_q.park_again || pending_q.unpark, $onehot(hit_q)
                  && |(hit_q & slot_valid))
  `RB_ASSERT_IMPL(a_mark_is_answer, gift_mark_i, gift_found_q && $onehot(gift_slot_q)
                  && gift_mark_htid_i[TRACKER_W-1:0] == gift_htid_q && marked_htid == gift_htid_q)
  `RB_ASSERT(a_gift_as_reference,
             gift_found_q == ref_found_q && (!gift_found_q || gift_htid_q == ref_htid_q))
  `RB_ASSERT_IMPL(a_unpark_partition, pending_q.unpark, $onehot(unpark_partition))
  `RB_ASSERT(a_count_matches, 32'($countones(slot_valid)) == 32'(count_q))
  `RB_ASSERT(a_slots_compact, (slot_valid & (slot_valid + 1'b1)) == '0)

endmodule
