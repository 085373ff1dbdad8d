// Pipeline arbiter: replays, then weighted round robin over the partition queues, then scrubs.

`include "rb_assert.svh"

module rb_arbiter
  import rb_pkg::*;
#(
    localparam int WEIGHT_W  = 8,
    localparam int PAYLOAD_W = $bits(rb_req_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // FILTER AND TRACKER POOL
    input  logic                  hold_i,
    input  logic                  can_reserve_i,
    output logic                  reserve_o,
    input  logic [PARTITIONS-1:0] park_full_i,

    // REGISTERS
    input logic [PARTITIONS-1:0][WEIGHT_W-1:0] part_weight_i,

    // REGULATORS
    input logic [PARTITIONS-1:0] bw_wait_i,

    // SNOOP ENGINE
    input logic skip_grant_i,

    // SCRUBBER
    input  logic             scrub_owed_i,
    input  logic             scrub_forced_i,
    input  logic [SET_W-1:0] scrub_set_i,
    output logic             scrub_issue_o,

    // ARRIVAL QUEUES
    input  logic [PARTITIONS-1:0]              queue_nonempty_i,
    input  logic [PARTITIONS-1:0][ENTRY_W-1:0] queue_head_i,
    output logic                               queue_pop_o,
    output logic [    PART_W-1:0]              queue_pop_part_o,

    // REPLAY QUEUE
    input  logic                        replay_valid_i,
    input  rb_pipe_kind_e               replay_kind_i,
    input  logic          [ENTRY_W-1:0] replay_entry_i,
    input  logic          [ HTID_W-1:0] replay_htid_i,
    output logic                        replay_pop_o,

    // ENTRY LOOKUP, PAYLOAD AND RETRY READS
    output logic    [ENTRY_W-1:0] lookup_entry_o,
    input  logic    [ LINE_W-1:0] lookup_line_i,
    input  logic    [ PART_W-1:0] lookup_part_i,
    output logic    [ HTID_W-1:0] retry_rd_htid_o,
    input  rb_req_t               retry_rd_req_i,
    input  logic    [ PART_W-1:0] retry_rd_part_i,
    output logic                  payload_re_o,
    output logic    [ENTRY_W-1:0] payload_raddr_o,
    input  rb_req_t               payload_rdata_i,

    // PIPELINE
    output logic         a1_valid_o,
    output rb_pipe_tag_t a1_tag_o,
    output rb_req_t      f1_req_o
);

  // STATE
  logic         [    PART_W-1:0] turn_q;  // partition whose turn it is
  logic         [PARTITIONS-1:0] turn_onehot_q;  // turn_q one-hot
  logic         [PARTITIONS-1:0] after_turn_q;  // partitions a new turn may start at
  logic         [  WEIGHT_W-1:0] left_q;  // grants left in that turn
  logic                          a1_valid_q;
  rb_pipe_tag_t                  a1_tag_q;
  rb_req_t                       a1_retry_req_q;
  logic                          f1_valid_q;
  logic                          f1_retry_q;
  logic                          f1_payload_q;
  rb_req_t                       f1_retry_req_q;

  // PARTITION PICK
  // A partition keeps the grant for as many grants as its weight while it has
  // work. Otherwise the next eligible partition after it starts a new turn.
  // A partition with its wait flag set is passed over like a park-full one,
  // which leaves replays, retries and scrubs alone.
  logic         [PARTITIONS-1:0] eligible;
  logic                          any_eligible;
  logic                          continue_turn;
  logic         [    PART_W-1:0] next_part;
  logic         [    PART_W-1:0] pick;
  logic         [PARTITIONS-1:0] pick_onehot;
  logic         [   ENTRY_W-1:0] pick_head;
  logic         [  WEIGHT_W-1:0] pick_weight;

  logic         [PARTITIONS-1:0] next_onehot;
  logic         [PARTITIONS-1:0] next_after;

  // The pick leaves one-hot and the turn is kept one-hot with the partitions
  // after it, because the head goes on to address the request buffer's line
  // flops, which is the long part of A0.
  always_comb begin
    logic                  found_high;
    logic [    PART_W-1:0] pick_low;
    logic [    PART_W-1:0] pick_high;
    logic [PARTITIONS-1:0] low_onehot;
    logic [PARTITIONS-1:0] high_onehot;
    eligible = queue_nonempty_i & ~park_full_i & ~bw_wait_i;
    any_eligible = |eligible;
    continue_turn = |(eligible & turn_onehot_q) && (left_q != '0);
    found_high = 1'b0;
    pick_low = '0;
    pick_high = '0;
    low_onehot = '0;
    high_onehot = '0;
    for (int p = PARTITIONS - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        pick_low   = PART_W'(p);
        low_onehot = PARTITIONS'(1) << p;
        if (after_turn_q[p]) begin
          pick_high   = PART_W'(p);
          high_onehot = PARTITIONS'(1) << p;
          found_high  = 1'b1;
        end
      end
    end
    next_part = found_high ? pick_high : pick_low;
    pick = continue_turn ? turn_q : next_part;
    next_onehot = found_high ? high_onehot : low_onehot;
    pick_onehot = continue_turn ? turn_onehot_q : next_onehot;
    pick_head = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      pick_head = pick_head | (pick_onehot[p] ? queue_head_i[p] : '0);
    end
    // a weight of zero counts as one
    pick_weight = (part_weight_i[next_part] == '0) ? WEIGHT_W'(1) : part_weight_i[next_part];
  end

  // A turn that ends at the last partition lets the next one start anywhere.
  always_comb begin
    next_after = '0;
    for (int p = 1; p < PARTITIONS; p++) begin
      next_after[p] = next_after[p-1] || next_onehot[p-1];
    end
    if (next_onehot[PARTITIONS-1]) begin
      next_after = '1;
    end
  end

  // SKIPPED GRANT
  // A request from the snoop engine is kept until the next cycle without a
  // hold, which then grants nothing. The empty slot gives the snoop engine a
  // commit cycle without a tracker job for a waiting BI or late job.
  logic skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= skip_grant_i || (skip_q && hold_i);
    end
  end

  // GRANT (A0)
  // A scrub takes the slot when no new request can, and a forced one takes it
  // from the new request. Neither rule touches a replay or a skipped grant.
  logic slot_free;
  logic new_ready;
  logic scrub_forced;
  logic scrub_pick;
  logic grant_replay;
  logic grant_new;
  logic grant_scrub;

  assign slot_free = !hold_i && !skip_q && !replay_valid_i;
  assign new_ready = can_reserve_i && any_eligible;
  assign scrub_forced = scrub_owed_i && scrub_forced_i;
  assign scrub_pick = scrub_forced || !new_ready;
  assign grant_replay = !hold_i && !skip_q && replay_valid_i;
  assign grant_new = slot_free && new_ready && !scrub_forced;
  assign grant_scrub = slot_free && scrub_owed_i && scrub_pick;

  assign replay_pop_o = grant_replay;
  assign queue_pop_o = grant_new;
  assign queue_pop_part_o = pick;
  assign reserve_o = grant_new;
  assign lookup_entry_o = replay_valid_i ? replay_entry_i : pick_head;
  assign retry_rd_htid_o = replay_htid_i;
  assign scrub_issue_o = grant_scrub;

  rb_pipe_tag_t grant_tag;

  // A parked tracker's retry and a declined stash carry no entry, so their
  // request is read from the tracker by HTID.
  function automatic logic by_htid(rb_pipe_kind_e kind);
    return kind inside {PK_RETRY, PK_DECLINE};
  endfunction

  // A scrub reads no payload and carries only its set.
  function automatic logic by_entry(rb_pipe_kind_e kind);
    return kind inside {PK_NEW, PK_REPLAY};
  endfunction

  always_comb begin
    grant_tag = '0;
    if (replay_valid_i) begin
      grant_tag.kind = replay_kind_i;
      grant_tag.htid = replay_htid_i;
      if (by_htid(replay_kind_i)) begin
        grant_tag.partition = retry_rd_part_i;
        grant_tag.line      = retry_rd_req_i.line;
      end else begin
        grant_tag.entry     = replay_entry_i;
        grant_tag.partition = lookup_part_i;
        grant_tag.line      = lookup_line_i;
      end
    end else if (scrub_pick) begin
      grant_tag.kind = PK_SCRUB;
      grant_tag.line[SET_W-1:0] = scrub_set_i;
    end else begin
      grant_tag.kind      = PK_NEW;
      grant_tag.entry     = pick_head;
      grant_tag.partition = pick;
      grant_tag.line      = lookup_line_i;
    end
  end

  // A1 AND F1
  // The retry payload is read from the tracker at A0 and carried along, so A1
  // has the line for the bank address like any other request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q        <= '0;
      turn_onehot_q <= PARTITIONS'(1);
      after_turn_q  <= ~PARTITIONS'(1);
      left_q        <= '0;
      a1_valid_q    <= 1'b0;
      a1_tag_q      <= '0;
      f1_valid_q    <= 1'b0;
      f1_retry_q    <= 1'b0;
      f1_payload_q  <= 1'b1;
    end else begin
      if (grant_new) begin
        if (continue_turn) begin
          left_q <= left_q - 1'b1;
        end else begin
          turn_q <= next_part;
          turn_onehot_q <= next_onehot;
          after_turn_q <= next_after;
          left_q <= pick_weight - 1'b1;
        end
      end
      if (!hold_i) begin
        a1_valid_q <= grant_replay || grant_new || grant_scrub;
        if (grant_replay || grant_new || grant_scrub) begin
          a1_tag_q <= grant_tag;
        end
        f1_valid_q   <= a1_valid_q;
        f1_retry_q   <= a1_valid_q && by_htid(a1_tag_q.kind);
        f1_payload_q <= !a1_valid_q || by_entry(a1_tag_q.kind);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_i) begin
      if (grant_replay && by_htid(replay_kind_i)) begin
        a1_retry_req_q <= retry_rd_req_i;
      end
      if (a1_valid_q && by_htid(a1_tag_q.kind)) begin
        f1_retry_req_q <= a1_retry_req_q;
      end
    end
  end

  // The payload RAM output holds while nothing is read, which keeps f1_req
  // stable through a hold. A scrub takes neither source and sees zero.
  assign payload_re_o = !hold_i && a1_valid_q && by_entry(a1_tag_q.kind);
  assign payload_raddr_o = a1_tag_q.entry;
  assign a1_valid_o = a1_valid_q;
  assign a1_tag_o = a1_tag_q;
  assign f1_req_o = ({PAYLOAD_W{f1_retry_q}} & f1_retry_req_q)
      | ({PAYLOAD_W{f1_payload_q}} & payload_rdata_i);

  // CHECKS
  `RB_ASSERT_IMPL(ReplayBeforeNew, replay_valid_i && !hold_i && !skip_q,
                  replay_pop_o && !queue_pop_o)
  `RB_ASSERT_IMPL(NothingDuringHold, hold_i, !replay_pop_o && !queue_pop_o && !scrub_issue_o)
  `RB_ASSERT_IMPL(NewNeedsReservation, queue_pop_o, can_reserve_i && reserve_o)
  `RB_ASSERT_IMPL(NewNotParkFull, queue_pop_o, !park_full_i[queue_pop_part_o])
  `RB_ASSERT_IMPL(NewNotThrottled, queue_pop_o, !bw_wait_i[queue_pop_part_o])
  `RB_ASSERT_IMPL(NewFromNonEmpty, queue_pop_o, queue_nonempty_i[queue_pop_part_o])
  `RB_ASSERT(TurnOnehotMatches, turn_onehot_q == (PARTITIONS'(1) << turn_q))
`ifndef SYNTHESIS
  logic [PARTITIONS-1:0] after_turn_expected;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      after_turn_expected[p] = (turn_q == PART_W'(PARTITIONS - 1)) || (PART_W'(p) > turn_q);
    end
  end

  `RB_ASSERT(AfterTurnMatches, after_turn_q == after_turn_expected)
`endif
  `RB_ASSERT_IMPL(OnehotMatchesPick, any_eligible, pick_onehot == (PARTITIONS'(1) << pick))
  `RB_ASSERT_NEXT(A1HeldDuringHold, hold_i, $stable(a1_valid_o) && $stable(a1_tag_o))
  `RB_ASSERT_NEXT(F1HeldDuringHold, hold_i && f1_valid_q, $stable(f1_req_o))
  `RB_ASSERT_KNOWN(A1ValidKnown, a1_valid_o)
  `RB_ASSERT_KNOWN(ReserveKnown, reserve_o)
  `RB_ASSERT_IMPL(A1TagKnown, a1_valid_o, !$isunknown(a1_tag_o))
  `RB_ASSERT_KNOWN(SkipGrantKnown, skip_grant_i)
  `RB_ASSERT_KNOWN(WaitFlagsKnown, bw_wait_i)
  `RB_ASSERT_KNOWN(ScrubControlKnown, {scrub_owed_i, scrub_forced_i, scrub_issue_o})
  `RB_ASSERT(OneSource, $onehot0({replay_pop_o, queue_pop_o, scrub_issue_o}))
  `RB_ASSERT(F1SourcesExclusive, !(f1_retry_q && f1_payload_q))
  `RB_COVER(SkipTaken, skip_q && !hold_i && (replay_valid_i || (can_reserve_i && any_eligible)))

  // SKIP COST
  // A request empties the slot of the next cycle without a hold and costs no
  // other grant. The proofs of the replay bound assume that two requests are
  // at least SNOOP_WAIT_LIMIT cycles without a hold apart, which is checked
  // here.
`ifndef SYNTHESIS
  localparam int GAP_W = $clog2(SNOOP_WAIT_LIMIT + 1);

  logic             skip_owed_q;
  logic [GAP_W-1:0] since_skip_q;  // cycles without a hold since the last request, saturated
  logic             grant_wanted;

  assign grant_wanted = replay_valid_i || (can_reserve_i && any_eligible);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_owed_q  <= 1'b0;
      since_skip_q <= GAP_W'(SNOOP_WAIT_LIMIT);
    end else begin
      if (skip_grant_i) begin
        skip_owed_q <= 1'b1;
      end else if (!hold_i) begin
        skip_owed_q <= 1'b0;
      end
      if (skip_grant_i) begin
        since_skip_q <= '0;
      end else if (!hold_i && since_skip_q != GAP_W'(SNOOP_WAIT_LIMIT)) begin
        since_skip_q <= since_skip_q + 1'b1;
      end
    end
  end

  `RB_ASSERT_NEXT(SkipEmptiesSlot, skip_owed_q && !hold_i, !a1_valid_o)
  `RB_ASSERT_IMPL(NoSkipNoLoss, !hold_i && !skip_owed_q && grant_wanted,
                  replay_pop_o || queue_pop_o || scrub_issue_o)
  `RB_ASSERT_IMPL(SkipGap, skip_grant_i, since_skip_q == GAP_W'(SNOOP_WAIT_LIMIT))
`endif

  // SCRUB SLOTS
  // A scrub never goes ahead of a replay and never fills a held or skipped
  // slot. Unforced, it only fills a slot no new request could take. Forced,
  // it issues in the first slot without a hold, a skip or a replay.
  `RB_ASSERT_IMPL(ScrubNotAheadOfReplay, scrub_issue_o, !replay_valid_i)
  `RB_ASSERT_IMPL(ScrubNotInHeldOrSkippedSlot, scrub_issue_o, !hold_i && !skip_q)
  `RB_ASSERT_IMPL(ScrubOnlyWhenOwed, scrub_issue_o, scrub_owed_i)
  `RB_ASSERT_IMPL(ScrubOnlyInFreeSlot, scrub_issue_o && !scrub_forced_i,
                  !(can_reserve_i && any_eligible))
  `RB_ASSERT_IMPL(ForcedScrubWithinBound,
                  scrub_owed_i && scrub_forced_i && !hold_i && !skip_q && !replay_valid_i,
                  scrub_issue_o && !queue_pop_o)
  `RB_ASSERT_NEXT(ScrubGoesOut, scrub_issue_o,
                  a1_valid_o && a1_tag_o.kind == PK_SCRUB && a1_tag_o.line[SET_W-1:0] == $past
                  (scrub_set_i))
  `RB_ASSERT_IMPL(ScrubReadsNoPayload, a1_valid_o && a1_tag_o.kind == PK_SCRUB, !payload_re_o)
  `RB_ASSERT_IMPL(ScrubReservesNothing, scrub_issue_o, !reserve_o && !replay_pop_o && !queue_pop_o)

  // WAIT BOUND
  // While a partition stays eligible, every other partition takes at most its
  // weight in grants before it is served. A weight write stops the check
  // until the next turn starts, because a turn keeps the grant count it
  // started with.
`ifndef SYNTHESIS
  logic [PARTITIONS-1:0][WEIGHT_W-1:0] weight_seen_q;
  logic weights_settled_q;
  logic [PARTITIONS-1:0][PARTITIONS-1:0][WEIGHT_W:0] wait_taken_q;  // by waiting, then other partition

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_seen_q     <= '0;
      weights_settled_q <= 1'b0;
      wait_taken_q      <= '0;
    end else begin
      weight_seen_q <= part_weight_i;
      if (part_weight_i != weight_seen_q) begin
        weights_settled_q <= 1'b0;
      end else if (grant_new && !continue_turn) begin
        weights_settled_q <= 1'b1;
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        for (int q = 0; q < PARTITIONS; q++) begin
          if (!weights_settled_q || !eligible[p] || (queue_pop_o && (pick == PART_W'(p)))) begin
            wait_taken_q[p][q] <= '0;
          end else if (queue_pop_o && (pick == PART_W'(q))) begin
            wait_taken_q[p][q] <= wait_taken_q[p][q] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_wait_checks
    for (genvar q = 0; q < PARTITIONS; q++) begin : g_other
      if (p != q) begin : g_check
        `RB_ASSERT(WaitWithinWeight,
                   !weights_settled_q || (wait_taken_q[p][q] <= ((weight_seen_q[q] == '0) ?
                   (WEIGHT_W + 1)'(1) : (WEIGHT_W + 1)'(weight_seen_q[q]))))
      end
    end
  end
`endif

endmodule
