// Request buffer: entry storage, line CAM, arrival queues, chains, pending lists and replay queue.

`include "rb_assert.svh"

module rb_req_buffer
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION FROM THE INGRESS
    input logic                 alloc_valid_i,
    input rb_req_t              alloc_req_i,
    input logic    [PART_W-1:0] alloc_part_i,
    input logic                 alloc_shared_i,

    // ENTRY RELEASE TO THE INGRESS
    output logic               release_valid_o,
    output logic               release_shared_o,
    output logic [ PART_W-1:0] release_part_o,
    output logic               release_io_o,
    output logic [AGENT_W-1:0] release_src_o,

    // ARRIVAL QUEUES
    output logic [PARTITIONS-1:0]              queue_nonempty_o,
    output logic [PARTITIONS-1:0][ENTRY_W-1:0] queue_head_o,
    input  logic                               queue_pop_i,
    input  logic [    PART_W-1:0]              queue_pop_part_i,

    // REPLAY QUEUE
    output logic                        replay_valid_o,
    output rb_pipe_kind_e               replay_kind_o,
    output logic          [ENTRY_W-1:0] replay_entry_o,
    output logic          [ HTID_W-1:0] replay_htid_o,
    input  logic                        replay_pop_i,

    // ENTRY LOOKUP AND PAYLOAD READ
    input  logic    [ENTRY_W-1:0] lookup_entry_i,
    output logic    [ LINE_W-1:0] lookup_line_o,
    output logic    [ PART_W-1:0] lookup_part_o,
    input  logic                  payload_re_i,
    input  logic    [ENTRY_W-1:0] payload_raddr_i,
    output rb_req_t               payload_rdata_o,

    // FILTER COMMIT
    // The buffer reads only the kind, action, owner, entry, requester and
    // list hand-over fields of a commit.
    input logic       commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // TRACKERS
    output logic [ HTIDS-1:0] list_nonempty_o,
    input  logic              handoff_valid_i,
    input  logic [HTID_W-1:0] handoff_htid_i,
    output logic              handoff_ready_o,
    input  logic              retry_valid_i,
    input  logic [HTID_W-1:0] retry_htid_i,
    input  logic              retry_decline_i,    // replay of a declined stash
    output logic              retry_ready_o,
    input  logic              list_move_valid_i,
    input  logic [HTID_W-1:0] list_move_from_i,
    input  logic [HTID_W-1:0] list_move_to_i
);

  localparam int FREE_W = $clog2(REQ_ENTRIES + 1);
  localparam int QCOUNT_W = ENTRY_W + 1;

  typedef struct packed {
    rb_pipe_kind_e      kind;
    logic [ENTRY_W-1:0] entry;
    logic [HTID_W-1:0]  htid;
  } replay_t;

  // ENTRY STATE
  // Links, lines and tails are written before they are read, so only the
  // valid bits and counts are reset.
  logic [REQ_ENTRIES-1:0][ LINE_W-1:0] line_q;
  logic [REQ_ENTRIES-1:0]              cam_valid_q;  // queued chain head, not yet committed
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] next_q;  // chain and pending-list link
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] queue_next_q;  // arrival-queue link
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] chain_tail_q;  // youngest follower, on chain heads
  logic [REQ_ENTRIES-1:0]              chained_q;  // chain head has a follower
  logic [REQ_ENTRIES-1:0][ PART_W-1:0] entry_part_q;  // partition the entry is charged to
  logic [REQ_ENTRIES-1:0]              entry_shared_q;

  // PENDING LIST ANCHORS
  // Indexed by HTID, these are the anchors of the list owned by that tracker
  // or BI entry.
  logic [      HTIDS-1:0]              list_valid_q;
  logic [      HTIDS-1:0][ENTRY_W-1:0] list_head_q;
  logic [      HTIDS-1:0][ENTRY_W-1:0] list_tail_q;

  // A commit's new head and tail reach the anchors a cycle late, because the
  // entries come out of next_q and chain_tail_q reads too late to fan out to
  // every list in the same cycle. Until then these registers overlay them.
  logic [      HTIDS-1:0]              head_write_q;
  logic [      HTIDS-1:0]              tail_write_q;
  logic [    ENTRY_W-1:0]              head_entry_q;
  logic [    ENTRY_W-1:0]              tail_entry_q;
  logic [      HTIDS-1:0][ENTRY_W-1:0] list_head_now;
  logic [      HTIDS-1:0][ENTRY_W-1:0] list_tail_now;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      list_head_now[h] = head_write_q[h] ? head_entry_q : list_head_q[h];
      list_tail_now[h] = tail_write_q[h] ? tail_entry_q : list_tail_q[h];
    end
  end

  // ARRIVAL QUEUES
  logic [PARTITIONS-1:0][ENTRY_W-1:0] queue_head_q;
  logic [PARTITIONS-1:0][ENTRY_W-1:0] queue_tail_q;
  logic [PARTITIONS-1:0][QCOUNT_W-1:0] queue_count_q;
  logic [PARTITIONS-1:0] queue_nonempty_q;  // queue_count_q != 0

  // FREE LIST
  // Entries are first handed out in index order from a counter, so the free
  // list needs no fill after reset. Freed entries go through the FIFO.
  logic [FREE_W-1:0] fresh_q;
  logic fresh_left;
  logic free_push;
  logic free_pop;
  logic free_valid;
  logic [ENTRY_W-1:0] free_head;
  logic [FREE_W-1:0] free_count;

  // I2 STAGE
  logic i2_valid_q;
  rb_req_t i2_req_q;
  logic [PART_W-1:0] i2_part_q;
  logic i2_shared_q;
  logic [REQ_ENTRIES-1:0] match_q;  // CAM result of the I1 compare
  logic prev_match_q;  // same line as the arrival one cycle older
  logic [REQ_ENTRIES-1:0] prev_head_vec_q;  // head that arrival went behind or became

  // LINE CAM (I1)
  logic [REQ_ENTRIES-1:0] cam_hit;
  logic prev_hit;

  always_comb begin
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      cam_hit[e] = cam_valid_q[e] && (line_q[e] == alloc_req_i.line);
    end
    prev_hit = i2_valid_q && (i2_req_q.line == alloc_req_i.line);
  end

  // ENTRY ALLOCATION (I2)
  // A head seen by the compare may have committed since, so the match is
  // masked with the current head bits. The previous arrival's head is used
  // instead when the lines are equal, because that head may be newer than the
  // compare.
  logic [    ENTRY_W-1:0] alloc_entry;
  logic [REQ_ENTRIES-1:0] head_vec;
  logic                   chain;
  logic                   new_head;
  logic [    ENTRY_W-1:0] chain_end;

  assign fresh_left = (fresh_q != FREE_W'(REQ_ENTRIES));
  assign alloc_entry = fresh_left ? fresh_q[ENTRY_W-1:0] : free_head;
  assign free_pop = i2_valid_q && !fresh_left;
  assign head_vec = (prev_match_q ? prev_head_vec_q : match_q) & cam_valid_q;
  assign chain = i2_valid_q && (|head_vec);
  assign new_head = i2_valid_q && !chain;

  always_comb begin
    chain_end = '0;
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      chain_end = chain_end | ({ENTRY_W{head_vec[e]}} & chain_tail_q[e]);
    end
  end

  // COMMIT DECODE
  logic [ENTRY_W-1:0] commit_entry;
  logic               commit_new;
  logic               commit_link;
  logic               commit_own;
  logic               commit_replay;
  logic               commit_bypass;
  logic [ENTRY_W-1:0] commit_chain_tail;
  logic               commit_has_chain;
  logic [ENTRY_W-1:0] commit_chain_first;

  assign commit_entry = commit_i.entry;
  assign commit_new = commit_valid_i && (commit_i.kind == PK_NEW);
  assign commit_link = commit_new && (commit_i.action == ACT_LINK);
  assign commit_own = commit_new && (commit_i.action != ACT_LINK);
  assign commit_replay = commit_valid_i && (commit_i.kind == PK_REPLAY);

  // An arrival that goes behind a head committing in the same cycle is taken
  // into that commit as the new chain tail, so it lands in the owner's list.
  assign commit_bypass = commit_new && chain && head_vec[commit_entry];
  assign commit_chain_tail = commit_bypass ? alloc_entry : chain_tail_q[commit_entry];
  assign commit_has_chain = commit_bypass || chained_q[commit_entry];
  assign commit_chain_first = chained_q[commit_entry] ? next_q[commit_entry] : alloc_entry;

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
  localparam int HTID_SPAN = 2 ** HTID_W;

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
  logic               link_forward;

  assign link_forward = link_write_q && (link_addr_q == commit_entry);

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
  logic [ENTRY_W-1:0] head_update;

  assign list_set = (commit_own && commit_has_chain) || commit_link;
  assign anchor_write = commit_own || commit_link;
  assign list_clear = commit_replay && owner_single;

  always_comb begin
    head_update = link_forward ? link_entry_q : next_q[commit_entry];
    if (commit_own) begin
      head_update = commit_chain_first;
    end else if (commit_link) begin
      head_update = commit_entry;
    end
  end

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

  // ARRIVAL QUEUE UPDATE
  logic [PARTITIONS-1:0][ ENTRY_W-1:0] queue_head_d;
  logic [PARTITIONS-1:0][ ENTRY_W-1:0] queue_tail_d;
  logic [PARTITIONS-1:0][QCOUNT_W-1:0] queue_count_d;
  logic [PARTITIONS-1:0]               queue_nonempty_d;
  logic                                queue_link;
  logic [   ENTRY_W-1:0]               queue_link_addr;

  always_comb begin
    queue_head_d    = queue_head_q;
    queue_tail_d    = queue_tail_q;
    queue_count_d   = queue_count_q;
    queue_link      = 1'b0;
    queue_link_addr = queue_tail_q[i2_part_q];
    for (int p = 0; p < PARTITIONS; p++) begin
      logic push;
      logic pop;
      logic [QCOUNT_W-1:0] remaining;
      push = new_head && (i2_part_q == PART_W'(p));
      pop = queue_pop_i && (queue_pop_part_i == PART_W'(p));
      remaining = queue_count_q[p] - QCOUNT_W'(pop);
      if (pop) begin
        queue_head_d[p] = queue_next_q[queue_head_q[p]];
      end
      if (push) begin
        if (remaining == '0) begin
          queue_head_d[p] = alloc_entry;
        end else begin
          queue_link = 1'b1;
        end
        queue_tail_d[p] = alloc_entry;
      end
      queue_count_d[p] = remaining + QCOUNT_W'(push);

      // The flag is registered for the arbiter's pick, and the pop enters it last.
      queue_nonempty_d[p] = push || (queue_count_q[p] > QCOUNT_W'(1))
                         || (queue_count_q[p] == QCOUNT_W'(1) && !pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_nonempty_q <= '0;
    end else begin
      queue_nonempty_q <= queue_nonempty_d;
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
  assign replay_kind_o = replay_head.kind;
  assign replay_entry_o = replay_head.entry;
  assign replay_htid_o = replay_head.htid;

  // FREED ENTRIES
  assign free_push = commit_own || commit_replay;

  rb_ram_fifo #(
      .DEPTH(REQ_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (free_push),
      .push_data_i (commit_entry),
      .full_o      (),
      .pop_i       (free_pop),
      .head_valid_o(free_valid),
      .head_o      (free_head),
      .count_o     (free_count)
  );

  // PAYLOAD RAM
  rb_ram_1r1w #(
      .DEPTH(REQ_ENTRIES),
      .WIDTH($bits(rb_req_t))
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (payload_re_i),
      .raddr_i(payload_raddr_i),
      .rdata_o(payload_rdata_o),
      .we_i   (i2_valid_q),
      .waddr_i(alloc_entry),
      .wdata_i(i2_req_q),
      .wmask_i({$bits(rb_req_t){1'b1}})
  );

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_valid_q     <= '0;
      list_valid_q    <= '0;
      queue_count_q   <= '0;
      fresh_q         <= '0;
      i2_valid_q      <= 1'b0;
      prefer_retry_q  <= 1'b0;
      release_valid_o <= 1'b0;
      link_write_q    <= 1'b0;
      head_write_q    <= '0;
      tail_write_q    <= '0;
    end else begin
      i2_valid_q   <= alloc_valid_i;
      link_write_q <= link_write;
      head_write_q <= head_write_d;
      tail_write_q <= tail_write_d;
      if (i2_valid_q && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (new_head) begin
        cam_valid_q[alloc_entry] <= 1'b1;
      end
      if (commit_new) begin
        cam_valid_q[commit_entry] <= 1'b0;
      end
      list_valid_q  <= list_valid_d;
      queue_count_q <= queue_count_d;
      if (handoff_valid_i && retry_valid_i) begin
        prefer_retry_q <= !pick_retry;
      end
      release_valid_o <= commit_own || commit_replay;
    end
  end

  // LINKS AND DATA
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      i2_req_q     <= alloc_req_i;
      i2_part_q    <= alloc_part_i;
      i2_shared_q  <= alloc_shared_i;
      match_q      <= cam_hit;
      prev_match_q <= prev_hit;
    end
    if (i2_valid_q) begin
      line_q[alloc_entry]         <= i2_req_q.line;
      entry_part_q[alloc_entry]   <= i2_part_q;
      entry_shared_q[alloc_entry] <= i2_shared_q;
      if (chain) begin
        prev_head_vec_q <= head_vec;
      end else begin
        prev_head_vec_q <= '0;
        prev_head_vec_q[alloc_entry] <= 1'b1;
      end
    end
    if (chain) begin
      next_q[chain_end] <= alloc_entry;
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (head_vec[e]) begin
          chain_tail_q[e] <= alloc_entry;
          chained_q[e]    <= 1'b1;
        end
      end
    end
    if (new_head) begin
      chain_tail_q[alloc_entry] <= alloc_entry;
      chained_q[alloc_entry]    <= 1'b0;
    end
    if (link_write) begin
      link_addr_q  <= link_write_addr;
      link_entry_q <= commit_entry;
    end
    if (link_write_q) begin
      next_q[link_addr_q] <= link_entry_q;
    end
    if (queue_link) begin
      queue_next_q[queue_link_addr] <= alloc_entry;
    end
    list_head_q  <= list_head_d;
    list_tail_q  <= list_tail_d;
    head_entry_q <= head_update;
    tail_entry_q <= commit_chain_tail;
    queue_head_q <= queue_head_d;
    queue_tail_q <= queue_tail_d;
    if (commit_own || commit_replay) begin
      release_shared_o <= entry_shared_q[commit_entry];
      release_part_o   <= entry_part_q[commit_entry];
      release_io_o     <= commit_i.req.io;
      release_src_o    <= commit_i.req.src;
    end
  end

  // OUTPUTS
  assign queue_nonempty_o = queue_nonempty_q;

  assign queue_head_o = queue_head_q;
  assign lookup_line_o = line_q[lookup_entry_i];
  assign lookup_part_o = entry_part_q[lookup_entry_i];
  assign list_nonempty_o = list_valid_q;

  // CHECKS
  `RB_ASSERT_IMPL(CamSingleMatch, alloc_valid_i, $onehot0(cam_hit))
  `RB_ASSERT_IMPL(SingleHead, i2_valid_q, $onehot0(head_vec))
  `RB_ASSERT_IMPL(EntryAvailable, i2_valid_q, fresh_left || free_valid)
  `RB_ASSERT_IMPL(CommitNewIsHead, commit_new, cam_valid_q[commit_entry])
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
  `RB_ASSERT_IMPL(NextWritesDisjoint, chain && link_write_q, chain_end != link_addr_q)
  `RB_ASSERT_IMPL(LinkWriteNotChained, link_write_q && commit_new, link_addr_q != commit_entry)
  `RB_ASSERT_IMPL(QueuePopNonEmpty, queue_pop_i, queue_count_q[queue_pop_part_i] != '0)
  `RB_ASSERT_IMPL(ReplayPopValid, replay_pop_i, replay_head_valid)
  `RB_ASSERT_IMPL(
      ReplayRecordIsListHead, replay_head_valid && (replay_head.kind == PK_REPLAY),
      list_valid_q[replay_head.htid] && (list_head_now[replay_head.htid] == replay_head.entry))
  `RB_ASSERT_HANDSHAKE(HandoffHeld, handoff_valid_i, handoff_ready_o, handoff_htid_i)
  `RB_ASSERT_HANDSHAKE(RetryHeld, retry_valid_i, retry_ready_o, {retry_decline_i, retry_htid_i})
  `RB_ASSERT_KNOWN(ListNonemptyKnown, list_nonempty_o)
  `RB_ASSERT_KNOWN(ReplayValidKnown, replay_valid_o)
  `RB_ASSERT_KNOWN(ReleaseValidKnown, release_valid_o)
  `RB_ASSERT_IMPL(RetryDeclineKnown, retry_valid_i, !$isunknown(retry_decline_i))
  `RB_ASSERT_IMPL(ReplayHeadKnown, replay_valid_o, !$isunknown(replay_head))

  // ENTRY INDEX RANGE
  // Where REQ_ENTRIES is not a power of two, an ENTRY_W-bit index can name an
  // entry that does not exist, and a read there is undefined in the netlist.
  `RB_ASSERT_IMPL(AllocEntryInRange, i2_valid_q, int'(alloc_entry) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(CommitEntryInRange, commit_new || commit_replay, int'(commit_entry) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(QueuePopInRange, queue_pop_i, int'(queue_head_q[queue_pop_part_i]) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(LookupEntryInRange,
                  queue_pop_i || (replay_pop_i && (replay_head.kind == PK_REPLAY)),
                  int'(lookup_entry_i) < REQ_ENTRIES)

`ifndef SYNTHESIS
  // ENTRY PARTITION TRACKING
  // Every entry is in exactly one place. The per-entry record below follows
  // the same events as the logic, and the structure sizes must add up to
  // REQ_ENTRIES every cycle.
  typedef enum logic [2:0] {
    W_FREE   = 3'd0,
    W_QUEUED = 3'd1,  // chain head in an arrival queue
    W_CHAIN  = 3'd2,  // follower behind a queued or in-flight head
    W_FLIGHT = 3'd3,  // granted, not yet committed
    W_LISTED = 3'd4,  // in a pending list
    W_REPLAY = 3'd5   // pending-list head waiting in the replay queue
  } where_e;

  where_e where_q[REQ_ENTRIES];
  int chain_len_q[REQ_ENTRIES];
  int chain_count_q;
  int list_count_q;
  int flight_new_q;
  int replay_entries_q;
  int where_count[6];
  int queued_total;
  logic [PARTITIONS-1:0] queue_filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        where_q[e] <= W_FREE;
        chain_len_q[e] <= 0;
      end
      chain_count_q    <= 0;
      list_count_q     <= 0;
      flight_new_q     <= 0;
      replay_entries_q <= 0;
    end else begin
      int chain_delta;
      int list_delta;
      int flight_delta;
      int replay_delta;
      chain_delta  = 0;
      list_delta   = 0;
      flight_delta = 0;
      replay_delta = 0;

      if (i2_valid_q) begin
        if (chain) begin
          where_q[alloc_entry] <= W_CHAIN;
          for (int e = 0; e < REQ_ENTRIES; e++) begin
            if (head_vec[e]) begin
              chain_len_q[e] <= chain_len_q[e] + 1;
            end
          end
          chain_delta++;
        end else begin
          where_q[alloc_entry] <= W_QUEUED;
          chain_len_q[alloc_entry] <= 0;
        end
      end

      if (queue_pop_i) begin
        where_q[queue_head_q[queue_pop_part_i]] <= W_FLIGHT;
        flight_delta++;
      end
      if (replay_pop_i && (replay_head.kind == PK_REPLAY)) begin
        where_q[replay_head.entry] <= W_FLIGHT;
        replay_delta--;
      end
      if (replay_push && !pick_retry) begin
        where_q[list_head_now[handoff_htid_i]] <= W_REPLAY;
        replay_delta++;
      end

      if (commit_new) begin
        int length;
        logic [ENTRY_W-1:0] cursor;
        length = chain_len_q[commit_entry] + (commit_bypass ? 1 : 0);
        where_q[commit_entry] <= commit_link ? W_LISTED : W_FREE;
        cursor = commit_chain_first;
        for (int k = 0; k < length; k++) begin
          where_q[cursor] <= W_LISTED;
          if (commit_bypass && (cursor == chain_tail_q[commit_entry])) begin
            cursor = alloc_entry;
          end else begin
            cursor = next_q[cursor];
          end
        end
        chain_delta -= length;
        list_delta += length + (commit_link ? 1 : 0);
        flight_delta--;
      end
      if (commit_replay) begin
        where_q[commit_entry] <= W_FREE;
        list_delta--;
      end

      chain_count_q    <= chain_count_q + chain_delta;
      list_count_q     <= list_count_q + list_delta;
      flight_new_q     <= flight_new_q + flight_delta;
      replay_entries_q <= replay_entries_q + replay_delta;
    end
  end

  always_comb begin
    for (int w = 0; w < 6; w++) begin
      where_count[w] = 0;
    end
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      where_count[where_q[e]]++;
    end
    queued_total = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      queued_total += int'(queue_count_q[p]);
      queue_filled[p] = queue_count_q[p] != '0;
    end
  end

  `RB_ASSERT(
      StructuresCoverBuffer,
      (REQ_ENTRIES - int'(fresh_q)) + int'(free_count) + queued_total + chain_count_q + list_count_q + flight_new_q == REQ_ENTRIES)
  `RB_ASSERT(FreeMatches, where_count[W_FREE] == (REQ_ENTRIES - int'(fresh_q)) + int'(free_count))
  `RB_ASSERT(QueuedMatches, where_count[W_QUEUED] == queued_total)
  `RB_ASSERT(NonemptyMatches, queue_nonempty_q == queue_filled)
  `RB_ASSERT(ChainMatches, where_count[W_CHAIN] == chain_count_q)
  `RB_ASSERT(ReplayMatches, where_count[W_REPLAY] == replay_entries_q)
  `RB_ASSERT_IMPL(AllocIsFree, i2_valid_q, where_q[alloc_entry] == W_FREE)
  `RB_ASSERT_IMPL(PopIsQueued, queue_pop_i, where_q[queue_head_q[queue_pop_part_i]] == W_QUEUED)
  `RB_ASSERT_IMPL(ReplayPopIsQueued, replay_pop_i && (replay_head.kind == PK_REPLAY),
                  where_q[replay_head.entry] == W_REPLAY)
  `RB_ASSERT_IMPL(CommitIsInFlight, commit_new || commit_replay, where_q[commit_entry] == W_FLIGHT)
  `RB_ASSERT_IMPL(HandoffHeadListed, replay_push && !pick_retry,
                  where_q[list_head_now[handoff_htid_i]] == W_LISTED)
  `RB_ASSERT_IMPL(
      LinkWriteListed, link_write_q,
      (link_addr_q != link_entry_q) && (where_q[link_entry_q] == W_LISTED) && (where_q[link_addr_q] inside {W_LISTED, W_REPLAY, W_FLIGHT}))
`endif

  // LIST ANCHORS
  // The head and tail of every pending list are listed entries. A head may
  // also be waiting for or on its replay.
`ifndef SYNTHESIS
  logic [HTIDS-1:0] anchors_listed;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      anchors_listed[h] = !list_valid_q[h] ||
          (((where_q[list_head_now[h]] == W_LISTED) || (where_q[list_head_now[h]] == W_REPLAY)
              || (where_q[list_head_now[h]] == W_FLIGHT)) &&
           ((where_q[list_tail_now[h]] == W_LISTED) || (where_q[list_tail_now[h]] == W_REPLAY)
              || (where_q[list_tail_now[h]] == W_FLIGHT)));
    end
  end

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
