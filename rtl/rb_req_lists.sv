// Pending lists: list anchors of every owner, list moves, link writes and the replay queue.

`include "rb_assert.svh"

module rb_req_lists
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FILTER COMMIT
    // The lists read only the kind, action, entry, owner and list hand-over
    // fields of a commit.
    input logic                     commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t               commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     commit_chain_i,  // the head brings followers
    input logic       [ENTRY_W-1:0] commit_head_i,   // new head of the owner's list
    input logic       [ENTRY_W-1:0] commit_tail_i,   // new tail of the owner's list

    // LIST MOVES
    input logic              list_move_valid_i,
    input logic [HTID_W-1:0] list_move_from_i,
    input logic [HTID_W-1:0] list_move_to_i,

    // ANCHORS
    output logic [HTIDS-1:0] list_valid_o,

    // NEXT POINTER WRITE
    output logic               link_write_o,
    output logic [ENTRY_W-1:0] link_addr_o,
    output logic [ENTRY_W-1:0] link_entry_o,

    // HAND-OFFS AND RETRIES
    input  logic              handoff_valid_i,
    input  logic [HTID_W-1:0] handoff_htid_i,
    output logic              handoff_ready_o,
    input  logic              retry_valid_i,
    input  logic [HTID_W-1:0] retry_htid_i,
    input  logic              retry_decline_i,  // replay of a declined stash
    output logic              retry_ready_o,

    // REPLAY QUEUE
    output logic                        replay_valid_o,
    output rb_pipe_kind_e               replay_kind_o,
    output logic          [ENTRY_W-1:0] replay_entry_o,
    output logic          [ HTID_W-1:0] replay_htid_o,
    input  logic                        replay_pop_i
);

  typedef struct packed {
    rb_pipe_kind_e      kind;
    logic [ENTRY_W-1:0] entry;
    logic [HTID_W-1:0]  htid;
  } replay_t;

  // PENDING LIST ANCHORS
  // Indexed by HTID, these are the anchors of the list owned by that tracker
  // or BI entry. Only the valid bits are reset.
  logic [  HTIDS-1:0]              list_valid_q;
  logic [  HTIDS-1:0][ENTRY_W-1:0] list_head_q;
  logic [  HTIDS-1:0][ENTRY_W-1:0] list_tail_q;

  // A commit's new head and tail reach the anchors a cycle late, because the
  // entries come out of next_q and chain_tail_q reads too late to fan out to
  // every list in the same cycle. Until then these registers overlay them.
  logic [  HTIDS-1:0]              head_write_q;
  logic [  HTIDS-1:0]              tail_write_q;
  logic [ENTRY_W-1:0]              head_entry_q;
  logic [ENTRY_W-1:0]              tail_entry_q;
  logic [  HTIDS-1:0][ENTRY_W-1:0] list_head_now;
  logic [  HTIDS-1:0][ENTRY_W-1:0] list_tail_now;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      list_head_now[h] = head_write_q[h] ? head_entry_q : list_head_q[h];
      list_tail_now[h] = tail_write_q[h] ? tail_entry_q : list_tail_q[h];
    end
  end

  // COMMIT DECODE
  logic [ENTRY_W-1:0] commit_entry;
  logic               commit_new;
  logic               commit_link;
  logic               commit_own;
  logic               commit_replay;

  assign commit_entry = commit_i.entry;
  assign commit_new = commit_valid_i && (commit_i.kind == PK_NEW);
  assign commit_link = commit_new && (commit_i.action == ACT_LINK);
  assign commit_own = commit_new && (commit_i.action != ACT_LINK);
  assign commit_replay = commit_valid_i && (commit_i.kind == PK_REPLAY);

  // LIST MOVES
  // Moves apply first, and a commit aimed at a list that moves in the same
  // cycle follows it to its new owner. A handover moves a BI entry's list to
  // a tracker and a victim moves a tracker's list to a BI entry, so each move
  // reads and writes one side of the anchors only.
  logic                 move_valid;
  logic [   HTID_W-1:0] move_from;
  logic [   HTID_W-1:0] move_to;
  logic                 victim_move;
  logic [   HTID_W-1:0] victim_from;
  logic [   HTID_W-1:0] victim_to;
  logic [     BI_W-1:0] move_from_bi;
  logic [TRACKER_W-1:0] victim_from_tracker;
  logic                 move_hit;
  logic [   HTID_W-1:0] commit_owner;
  logic [    HTIDS-1:0] owner_sel;

  assign move_valid = list_move_valid_i;
  assign move_from = list_move_from_i;
  assign move_to = list_move_to_i;
  assign victim_move = commit_valid_i && commit_i.victim_valid && commit_i.victim_from_valid;
  assign victim_from = commit_i.victim_from_htid;
  assign victim_to = commit_i.victim_bi;
  assign move_from_bi = BI_W'(move_from - HTID_W'(TRACKERS));
  assign victim_from_tracker = TRACKER_W'(victim_from);
  assign move_hit = move_valid && (commit_i.htid == move_from);

  // A victim move rides on the retry of a parked tracker, never on a commit
  // aimed at the giver or at the BI entry, so only a hand-over redirects
  // the commit (VictimMoveOnRetry).
  assign commit_owner = move_hit ? move_to : commit_i.htid;

  // anchors carried by each move, read once and fanned out
  logic [  HTIDS-1:0] tail_is_entry;
  logic               move_listed;
  logic [ENTRY_W-1:0] move_head;
  logic [ENTRY_W-1:0] move_tail;
  logic               move_single;
  logic               victim_listed;
  logic [ENTRY_W-1:0] victim_head;
  logic [ENTRY_W-1:0] victim_tail;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      tail_is_entry[h] = (list_tail_now[h] == commit_entry);
    end
  end

  // Anchors padded with zeros to every HTID value, so no read passes the end.
  logic [HTID_SPAN-1:0]              list_valid_padded;
  logic [HTID_SPAN-1:0][ENTRY_W-1:0] list_head_padded;
  logic [HTID_SPAN-1:0][ENTRY_W-1:0] list_tail_padded;
  logic [HTID_SPAN-1:0]              tail_is_entry_padded;

  assign list_valid_padded    = HTID_SPAN'(list_valid_q);
  assign list_head_padded     = (HTID_SPAN * ENTRY_W)'(list_head_now);
  assign list_tail_padded     = (HTID_SPAN * ENTRY_W)'(list_tail_now);
  assign tail_is_entry_padded = HTID_SPAN'(tail_is_entry);

  always_comb begin
    logic [BI_ENTRIES-1:0]              bi_valid;
    logic [BI_ENTRIES-1:0][ENTRY_W-1:0] bi_head;
    logic [BI_ENTRIES-1:0][ENTRY_W-1:0] bi_tail;
    logic [BI_ENTRIES-1:0]              bi_single;
    logic [  TRACKERS-1:0]              tracker_valid;
    logic [  TRACKERS-1:0][ENTRY_W-1:0] tracker_head;
    logic [  TRACKERS-1:0][ENTRY_W-1:0] tracker_tail;
    bi_valid      = list_valid_q[HTIDS-1:TRACKERS];
    bi_head       = list_head_now[HTIDS-1:TRACKERS];
    bi_tail       = list_tail_now[HTIDS-1:TRACKERS];
    bi_single     = tail_is_entry[HTIDS-1:TRACKERS];
    tracker_valid = list_valid_q[TRACKERS-1:0];
    tracker_head  = list_head_now[TRACKERS-1:0];
    tracker_tail  = list_tail_now[TRACKERS-1:0];
    move_listed   = bi_valid[move_from_bi];
    move_head     = bi_head[move_from_bi];
    move_tail     = bi_tail[move_from_bi];
    move_single   = bi_single[move_from_bi];
    victim_listed = tracker_valid[victim_from_tracker];
    victim_head   = tracker_head[victim_from_tracker];
    victim_tail   = tracker_tail[victim_from_tracker];
  end

  logic [HTIDS-1:0]              moved_valid;
  logic [HTIDS-1:0][ENTRY_W-1:0] moved_head;
  logic [HTIDS-1:0][ENTRY_W-1:0] moved_tail;
  logic [HTIDS-1:0]              list_valid_d;
  logic [HTIDS-1:0][ENTRY_W-1:0] list_head_d;
  logic [HTIDS-1:0][ENTRY_W-1:0] list_tail_d;
  logic [HTIDS-1:0]              head_write_d;
  logic [HTIDS-1:0]              tail_write_d;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      logic move_in;
      logic victim_in;
      logic emptied;
      if (h < TRACKERS) begin
        move_in   = move_valid && (move_to == HTID_W'(h));
        victim_in = 1'b0;
        emptied   = victim_move && (victim_from == HTID_W'(h));
      end else begin
        move_in   = 1'b0;
        victim_in = victim_move && (victim_to == HTID_W'(h));
        emptied   = move_valid && (move_from == HTID_W'(h));
      end
      owner_sel[h]   = ((commit_i.htid == HTID_W'(h)) && !emptied) || (move_in && move_hit);
      moved_valid[h] = list_valid_q[h] && !emptied;
      moved_head[h]  = list_head_now[h];
      moved_tail[h]  = list_tail_now[h];
      if (move_in) begin
        moved_valid[h] = move_listed;
        moved_head[h]  = move_head;
        moved_tail[h]  = move_tail;
      end
      if (victim_in) begin
        moved_valid[h] = victim_listed;
        moved_head[h]  = victim_head;
        moved_tail[h]  = victim_tail;
      end
    end
  end

  // The owner's list state is read at every candidate source at once and
  // picked late, because it gates every anchor.
  logic               owner_listed;
  logic [ENTRY_W-1:0] owner_head;
  logic [ENTRY_W-1:0] owner_tail;
  logic               owner_single;
  logic               link_write;
  logic [ENTRY_W-1:0] link_write_addr;

  always_comb begin
    owner_listed = list_valid_padded[commit_i.htid];
    owner_head   = list_head_padded[commit_i.htid];
    owner_tail   = list_tail_padded[commit_i.htid];
    owner_single = tail_is_entry_padded[commit_i.htid];
    if (move_valid && (commit_i.htid == move_to)) begin
      owner_listed = move_listed;
      owner_head   = move_head;
      owner_tail   = move_tail;
      owner_single = move_single;
    end
  end

  assign link_write = commit_link && owner_listed;
  assign link_write_addr = owner_tail;

  // LINK WRITE
  // The old tail's next pointer is written a cycle after the commit, because
  // its address comes out of the anchor read too late to decode into next_q in
  // the same cycle. A replay of that tail in the next cycle takes the pointer
  // from these registers.
  logic               link_write_q;
  logic [ENTRY_W-1:0] link_addr_q;
  logic [ENTRY_W-1:0] link_entry_q;

  // ANCHOR UPDATE
  // A head that takes a tracker hands it its chain, a linking head appends
  // its chain to the owner's list, and a replayed head leaves the front.
  // The anchors of an empty list are never read. So a replay writes the head
  // even when it empties the list, and a head that takes a tracker writes both
  // anchors even without a chain, which keeps the late single-entry and chain
  // tests off the anchor multiplexers.
  logic               list_set;
  logic               anchor_write;
  logic               list_clear;

  assign list_set = (commit_own && commit_chain_i) || commit_link;
  assign anchor_write = commit_own || commit_link;
  assign list_clear = commit_replay && owner_single;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      logic set_list;
      logic clear_list;
      set_list = owner_sel[h] && list_set;
      clear_list = owner_sel[h] && list_clear;
      list_valid_d[h] = set_list || (moved_valid[h] && !clear_list);
      head_write_d[h] = owner_sel[h] &&
          (commit_own || commit_replay || (commit_link && !moved_valid[h]));
      tail_write_d[h] = owner_sel[h] && anchor_write;
      list_head_d[h] = moved_head[h];
      list_tail_d[h] = moved_tail[h];
    end
  end

  // REPLAY QUEUE
  logic    replay_full;
  logic    replay_push;
  replay_t replay_push_data;
  logic    replay_head_valid;
  replay_t replay_head;
  logic    pick_retry;
  logic    prefer_retry_q;

  assign pick_retry = retry_valid_i && (!handoff_valid_i || prefer_retry_q);
  assign handoff_ready_o = !replay_full && !pick_retry;
  assign retry_ready_o = !replay_full && pick_retry;
  assign replay_push = (handoff_valid_i && handoff_ready_o) || (retry_valid_i && retry_ready_o);

  always_comb begin
    replay_push_data = '{
        kind: PK_REPLAY,
        entry: list_head_padded[handoff_htid_i],
        htid: handoff_htid_i
    };
    if (pick_retry) begin
      replay_push_data = '{
          kind: retry_decline_i ? PK_DECLINE : PK_RETRY,
          entry: '0,
          htid: retry_htid_i
      };
    end
  end

  rb_ram_fifo #(
      .DEPTH(HTIDS),
      .WIDTH($bits(replay_t))
  ) u_replay (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (replay_push),
      .push_data_i (replay_push_data),
      .full_o      (replay_full),
      .pop_i       (replay_pop_i),
      .head_valid_o(replay_head_valid),
      .head_o      (replay_head),
      .count_o     ()
  );

  assign replay_valid_o = replay_head_valid;
  assign replay_kind_o  = replay_head.kind;
  assign replay_entry_o = replay_head.entry;
  assign replay_htid_o  = replay_head.htid;

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q   <= '0;
      head_write_q   <= '0;
      tail_write_q   <= '0;
      link_write_q   <= 1'b0;
      prefer_retry_q <= 1'b0;
    end else begin
      list_valid_q <= list_valid_d;
      head_write_q <= head_write_d;
      tail_write_q <= tail_write_d;
      link_write_q <= link_write;
      if (handoff_valid_i && retry_valid_i) begin
        prefer_retry_q <= !pick_retry;
      end
    end
  end

  // ANCHORS AND LINKS
  always_ff @(posedge clk_i) begin
    if (link_write) begin
      link_addr_q  <= link_write_addr;
      link_entry_q <= commit_entry;
    end
    list_head_q  <= list_head_d;
    list_tail_q  <= list_tail_d;
    head_entry_q <= commit_head_i;
    tail_entry_q <= commit_tail_i;
  end

  // OUTPUTS
  assign list_valid_o = list_valid_q;
  assign link_write_o = link_write_q;
  assign link_addr_o  = link_addr_q;
  assign link_entry_o = link_entry_q;

  // CHECKS
  `RB_ASSERT_IMPL(CommitReplayIsListHead, commit_replay,
                  owner_listed && (owner_head == commit_entry))
  `RB_ASSERT_IMPL(CommitOwnNoList, commit_own, !owner_listed)
  `RB_ASSERT_IMPL(OwnerInRange, commit_valid_i && (commit_i.kind != PK_RETRY), is_htid(commit_owner
                  ))
  `RB_ASSERT_IMPL(HandoffHasList, handoff_valid_i, is_htid(handoff_htid_i))
  `RB_ASSERT_IMPL(HandoffListValid, handoff_valid_i && handoff_ready_o,
                  list_valid_q[handoff_htid_i])
  `RB_ASSERT_IMPL(HandoverMoveSides, move_valid, !is_tracker(move_from) && is_htid(move_from
                  ) && is_tracker(move_to))
  `RB_ASSERT_IMPL(VictimMoveSides, victim_move, is_tracker(victim_from) && !is_tracker(victim_to
                  ) && is_htid(victim_to))
  // A way gift rides on the retry of a parked tracker, never the giver, so
  // the commit owner and the owner read need no victim arm.
  `RB_ASSERT_IMPL(VictimMoveOnRetry, victim_move, (commit_i.kind == PK_RETRY) && is_tracker(
                  commit_i.htid) && (commit_i.htid != victim_from))
  `RB_ASSERT_IMPL(
      MovesDisjoint, move_valid && victim_move,
      (move_from != victim_from) && (move_to != victim_to) && (move_from != victim_to) && (move_to != victim_from))
  `RB_ASSERT_IMPL(ReplayPopValid, replay_pop_i, replay_head_valid)
  `RB_ASSERT_IMPL(
      ReplayRecordIsListHead, replay_head_valid && (replay_head.kind == PK_REPLAY),
      list_valid_q[replay_head.htid] && (list_head_now[replay_head.htid] == replay_head.entry))
  `RB_ASSERT_HANDSHAKE(HandoffHeld, handoff_valid_i, handoff_ready_o, handoff_htid_i)
  `RB_ASSERT_HANDSHAKE(RetryHeld, retry_valid_i, retry_ready_o, {retry_decline_i, retry_htid_i})
  `RB_ASSERT_KNOWN(ListValidKnown, list_valid_o)
  `RB_ASSERT_KNOWN(LinkWriteKnown, link_write_o)
  `RB_ASSERT_KNOWN(ReplayValidKnown, replay_valid_o)
  `RB_ASSERT_IMPL(RetryDeclineKnown, retry_valid_i, !$isunknown(retry_decline_i))
  `RB_ASSERT_IMPL(ReplayHeadKnown, replay_valid_o, !$isunknown(replay_head))

  // LIST MEMBERSHIP
  // Entries join a list as a linked entry, a chain head or a chain tail, and
  // leave when their replay commits. Followers inside a chain pass through
  // the lists unseen, so they are recorded only when they become the head.
`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    M_NONE   = 2'd0,
    M_LISTED = 2'd1,
    M_REPLAY = 2'd2   // handed off, until its replay commits
  } member_e;

  member_e               member_q       [REQ_ENTRIES];
  logic    [ENTRY_W-1:0] handoff_head;
  logic    [  HTIDS-1:0] anchors_listed;

  assign handoff_head = list_head_padded[handoff_htid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        member_q[e] <= M_NONE;
      end
    end else begin
      if (handoff_valid_i && handoff_ready_o) begin
        member_q[handoff_head] <= M_REPLAY;
      end
      if (commit_link) begin
        member_q[commit_entry]  <= M_LISTED;
        member_q[commit_tail_i] <= M_LISTED;
      end
      if (commit_own && commit_chain_i) begin
        member_q[commit_head_i] <= M_LISTED;
        member_q[commit_tail_i] <= M_LISTED;
      end
      if (commit_replay) begin
        member_q[commit_entry] <= M_NONE;
        if (!owner_single) begin
          member_q[commit_head_i] <= M_LISTED;
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      anchors_listed[h] = !list_valid_q[h] ||
          ((member_q[list_head_now[h]] != M_NONE) && (member_q[list_tail_now[h]] != M_NONE));
    end
  end

  `RB_ASSERT_IMPL(HandoffHeadListed, handoff_valid_i && handoff_ready_o,
                  member_q[handoff_head] == M_LISTED)
  `RB_ASSERT_IMPL(ReplayCommitHandedOff, commit_replay, member_q[commit_entry] == M_REPLAY)
  `RB_ASSERT(ListAnchorsListed, &anchors_listed)
`endif

  // REPLAY PROGRESS
  // Every owner has at most one hand-off or retry queued. An offer is taken
  // and reaches the head of the replay queue and its pop within HTIDS + 2
  // cycles, leaving out the cycles in which a valid head is not popped,
  // because those are pipeline holds.
`ifndef SYNTHESIS
  localparam int REPLAY_BOUND = HTIDS + 2;
  localparam int REPLAY_WAIT_W = $clog2(REPLAY_BOUND + 2);

  logic [HTIDS-1:0]                    replay_queued_q;
  logic [HTIDS-1:0][REPLAY_WAIT_W-1:0] replay_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_queued_q <= '0;
      replay_wait_q   <= '0;
    end else begin
      for (int h = 0; h < HTIDS; h++) begin
        logic offered;
        logic popped;
        logic counted;
        offered = (handoff_valid_i && (handoff_htid_i == HTID_W'(h))) ||
            (retry_valid_i && (retry_htid_i == HTID_W'(h)));
        popped = replay_pop_i && (replay_head.htid == HTID_W'(h));
        counted = (offered && !replay_queued_q[h]) ||
            (replay_queued_q[h] && (replay_pop_i || !replay_head_valid));
        if (popped) begin
          replay_queued_q[h] <= 1'b0;
        end
        if (replay_push && (replay_push_data.htid == HTID_W'(h))) begin
          replay_queued_q[h] <= 1'b1;
        end
        if (popped || !(offered || replay_queued_q[h])) begin
          replay_wait_q[h] <= '0;
        end else if (counted && (replay_wait_q[h] != '1)) begin
          replay_wait_q[h] <= replay_wait_q[h] + 1'b1;
        end
      end
    end
  end

  `RB_ASSERT_IMPL(HandoffOwnerNotQueued, handoff_valid_i, !replay_queued_q[handoff_htid_i])
  `RB_ASSERT_IMPL(RetryOwnerNotQueued, retry_valid_i, !replay_queued_q[retry_htid_i])
  `RB_ASSERT_IMPL(HandoffRetryApart, handoff_valid_i && retry_valid_i,
                  handoff_htid_i != retry_htid_i)
  for (genvar h = 0; h < HTIDS; h++) begin : g_replay_checks
    `RB_ASSERT(ReplayWithinBound, replay_wait_q[h] < REPLAY_WAIT_W'(REPLAY_BOUND))
  end
`endif

endmodule
