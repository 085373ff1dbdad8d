// Proof harness: the free list, arrival queues, chains and pending lists partition the request buffer.

module formal_buffer_lists
  import rb_pkg::*;
#(
    localparam int RANK_W = ENTRY_W + 1,
    localparam int USED_PARTITIONS = 2,  // arrivals name partitions 0 and 1 only
    localparam int LINES = 4  // arrivals use line addresses 0 to 3
) (
    input logic clk_i,

    // FREE INPUTS
    input logic                   alloc_valid_i,
    input rb_req_t                alloc_req_i,
    input logic      [PART_W-1:0] alloc_part_i,
    input logic                   queue_pop_i,
    input logic      [PART_W-1:0] queue_pop_part_i,
    input logic                   commit_valid_i,
    input rb_commit_t             commit_i,
    input logic                   list_move_valid_i,
    input logic      [HTID_W-1:0] list_move_from_i,
    input logic      [HTID_W-1:0] list_move_to_i,
    input logic                   handoff_valid_i,
    input logic      [HTID_W-1:0] handoff_htid_i,
    input logic                   retry_valid_i,
    input logic      [HTID_W-1:0] retry_htid_i,
    input logic                   retry_decline_i,
    input logic                   replay_pop_i
);

  // RESET
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  // DESIGN
  // Without FORMAL_REPLAY, hand-offs and retries stay off, so the replay queue
  // is empty. A replay commit may then name any pending-list head, which
  // covers every order in which the replay queue could deliver them. With
  // FORMAL_REPLAY, owners offer hand-offs and retries and a replay commit
  // carries the entry that its owner's record brought out of the queue.
  logic [PARTITIONS-1:0][ENTRY_W-1:0] queue_head;
  logic [PARTITIONS-1:0]              queue_nonempty;
  logic [     HTIDS-1:0]              list_nonempty;
  logic                               handoff_valid;
  logic [ HTID_W-1:0]                 handoff_htid;
  logic                               handoff_ready;
  logic                               retry_valid;
  logic [ HTID_W-1:0]                 retry_htid;
  logic                               retry_decline;
  logic                               replay_pop;
  logic                               retry_ready;
  logic                               replay_valid;
  rb_pipe_kind_e                      replay_kind;
  logic [ENTRY_W-1:0]                 replay_entry;
  logic [ HTID_W-1:0]                 replay_htid;

`ifdef FORMAL_REPLAY
  assign handoff_valid = handoff_valid_i;
  assign handoff_htid  = handoff_htid_i;
  assign retry_valid   = retry_valid_i;
  assign retry_htid    = retry_htid_i;
  assign retry_decline = retry_decline_i;
  assign replay_pop    = replay_pop_i;
`else
  assign handoff_valid = 1'b0;
  assign handoff_htid  = '0;
  assign retry_valid   = 1'b0;
  assign retry_htid    = '0;
  assign retry_decline = 1'b0;
  assign replay_pop    = 1'b0;
`endif

  rb_req_buffer u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_req_i      (alloc_req_i),
      .alloc_part_i     (alloc_part_i),
      .alloc_shared_i   (1'b0),
      .release_valid_o  (),
      .release_shared_o (),
      .release_part_o   (),
      .release_io_o     (),
      .release_src_o    (),
      .queue_nonempty_o (queue_nonempty),
      .queue_head_o     (queue_head),
      .queue_pop_i      (queue_pop_i),
      .queue_pop_part_i (queue_pop_part_i),
      .replay_valid_o   (replay_valid),
      .replay_kind_o    (replay_kind),
      .replay_entry_o   (replay_entry),
      .replay_htid_o    (replay_htid),
      .replay_pop_i     (replay_pop),
      .lookup_entry_i   ('0),
      .lookup_line_o    (),
      .lookup_part_o    (),
      .payload_re_i     (1'b0),
      .payload_raddr_i  ('0),
      .payload_rdata_o  (),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .list_nonempty_o  (list_nonempty),
      .handoff_valid_i  (handoff_valid),
      .handoff_htid_i   (handoff_htid),
      .handoff_ready_o  (handoff_ready),
      .retry_valid_i    (retry_valid),
      .retry_htid_i     (retry_htid),
      .retry_decline_i  (retry_decline),
      .retry_ready_o    (retry_ready),
      .list_move_valid_i(list_move_valid_i),
      .list_move_from_i (list_move_from_i),
      .list_move_to_i   (list_move_to_i)
  );

  // GHOST MODEL
  // Where each entry is, and its place there: the partition of a queued head
  // and its rank in the arrival queue, the head a follower is chained behind
  // and its rank in the chain (the head has rank 0), or the owner of the
  // pending list and the rank in it.
  typedef enum logic [2:0] {
    G_FREE   = 3'd0,
    G_QUEUED = 3'd1,
    G_FLIGHT = 3'd2,  // granted head, not yet committed
    G_CHAIN  = 3'd3,
    G_LISTED = 3'd4
  } place_e;

  place_e [REQ_ENTRIES-1:0]              place_q;
  logic   [REQ_ENTRIES-1:0][ HTID_W-1:0] group_q;  // partition, chain head or owner
  logic   [REQ_ENTRIES-1:0][ RANK_W-1:0] rank_q;

  // GROUP SIZES
  // Kept as ghost counts. The properties below tie each count to a path of
  // ranks from its head, so a count is exactly the number of its members.
  logic [PARTITIONS-1:0][RANK_W-1:0]  queued_q;  // entries in each arrival queue
  logic [REQ_ENTRIES-1:0][RANK_W-1:0] followers_q;  // chained entries behind each head
  logic [HTIDS-1:0][RANK_W-1:0]       listed_q;  // entries in each pending list

  // EVENTS
  logic               i2_valid;
  logic [ENTRY_W-1:0] alloc_entry;
  logic               chain;
  logic               bypass;
  logic [ENTRY_W-1:0] chain_head;
  logic [ENTRY_W-1:0] commit_entry;
  logic               commit_new;
  logic               commit_link;
  logic               commit_own;
  logic               commit_replay;
  logic [ HTID_W-1:0] owner;
  logic               move_valid;
  logic               victim_move;
  logic [  PART_W-1:0] arrival_part;

  assign i2_valid      = u_buffer.i2_valid_q;
  assign alloc_entry   = u_buffer.alloc_entry;
  assign chain         = u_buffer.chain;
  assign bypass        = u_buffer.commit_bypass;
  assign commit_entry  = commit_i.entry;
  assign commit_new    = u_buffer.commit_new;
  assign commit_link   = u_buffer.commit_link;
  assign commit_own    = u_buffer.commit_own;
  assign commit_replay = u_buffer.commit_replay;
  assign owner         = u_buffer.u_lists.commit_owner;
  assign move_valid    = list_move_valid_i;
  assign victim_move   = u_buffer.u_lists.victim_move;
  assign arrival_part  = u_buffer.i2_part_q;

  always_comb begin
    chain_head = '0;
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      if (u_buffer.head_vec[e]) chain_head = ENTRY_W'(e);
    end
  end

  // An HTID that names a tracker or BI entry. The width may hold exactly
  // HTIDS values.
  function automatic logic in_range(logic [HTID_W-1:0] htid);
    return (HTID_W + 1)'(htid) < (HTID_W + 1)'(HTIDS);
  endfunction

  // Owner of a list after this cycle's moves.
  function automatic logic [HTID_W-1:0] moved_owner(logic [HTID_W-1:0] htid);
    if (move_valid && (htid == list_move_from_i)) return list_move_to_i;
    if (victim_move && (htid == commit_i.victim_from_htid)) return commit_i.victim_bi;
    return htid;
  endfunction

  // List lengths after this cycle's moves. A move lands only on an owner
  // without a list.
  logic [HTIDS-1:0][RANK_W-1:0] listed_moved;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      listed_moved[h] = listed_q[h];
      if ((move_valid && (list_move_from_i == HTID_W'(h))) ||
          (victim_move && (commit_i.victim_from_htid == HTID_W'(h)))) begin
        listed_moved[h] = '0;
      end
      if (move_valid && (list_move_to_i == HTID_W'(h))) begin
        listed_moved[h] = listed_q[list_move_from_i];
      end
      if (victim_move && (commit_i.victim_bi == HTID_W'(h))) begin
        listed_moved[h] = listed_q[commit_i.victim_from_htid];
      end
    end
  end

  // entries a commit of a new head brings to its owner's list
  logic [RANK_W-1:0] commit_brings;

  assign commit_brings = followers_q[commit_entry] + RANK_W'(bypass) + RANK_W'(commit_link);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queued_q  <= '0;
      followers_q <= '0;
      listed_q  <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        queued_q[p] <= queued_q[p] -
            RANK_W'(queue_pop_i && (queue_pop_part_i == PART_W'(p))) +
            RANK_W'(i2_valid && !chain && (arrival_part == PART_W'(p)));
      end
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (commit_new && (commit_entry == ENTRY_W'(e))) begin
          followers_q[e] <= '0;
        end else if (i2_valid && (alloc_entry == ENTRY_W'(e))) begin
          followers_q[e] <= '0;
        end else if (chain && !bypass && (chain_head == ENTRY_W'(e))) begin
          followers_q[e] <= followers_q[e] + 1'b1;
        end
      end
      for (int h = 0; h < HTIDS; h++) begin
        logic [RANK_W-1:0] length;
        length = listed_moved[h];
        if (commit_new && (owner == HTID_W'(h))) begin
          length = commit_link ? length + commit_brings : commit_brings;
        end
        if (commit_replay && (owner == HTID_W'(h))) begin
          length = length - 1'b1;
        end
        listed_q[h] <= length;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        place_q[e] <= G_FREE;
        group_q[e] <= '0;
        rank_q[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        place_e             place;
        logic [HTID_W-1:0]  group;
        logic [RANK_W-1:0]  rank;
        place = place_q[e];
        group = group_q[e];
        rank  = rank_q[e];

        // lists follow their moves
        if (place == G_LISTED) begin
          group = moved_owner(group);
        end

        // arrival queue pop
        if ((place == G_QUEUED) && queue_pop_i && (group == HTID_W'(queue_pop_part_i))) begin
          if (rank == '0) begin
            place = G_FLIGHT;
          end else begin
            rank = rank - 1'b1;
          end
        end

        // commit of a new head, with its chain and a bypassing arrival
        if (commit_new && (ENTRY_W'(e) == commit_entry)) begin
          if (commit_link) begin
            place = G_LISTED;
            group = owner;
            rank  = listed_moved[owner];
          end else begin
            place = G_FREE;
          end
        end
        if (commit_new && (place_q[e] == G_CHAIN) && (group_q[e] == HTID_W'(commit_entry))) begin
          place = G_LISTED;
          group = owner;
          rank  = commit_link ? listed_moved[owner] + rank_q[e] : rank_q[e] - 1'b1;
        end
        if (commit_new && bypass && (ENTRY_W'(e) == alloc_entry)) begin
          place = G_LISTED;
          group = owner;
          rank  = commit_link ? listed_moved[owner] + followers_q[commit_entry] + 1'b1 :
              followers_q[commit_entry];
        end

        // replay commit of a list head
        if (commit_replay && (place_q[e] == G_LISTED) && (moved_owner(group_q[e]) == owner)) begin
          if (rank == '0) begin
            place = G_FREE;
          end else begin
            rank = rank - 1'b1;
          end
        end

        // arrival at I2 that does not join a commit
        if (i2_valid && (ENTRY_W'(e) == alloc_entry) && !(commit_new && bypass)) begin
          if (chain) begin
            place = G_CHAIN;
            group = HTID_W'(chain_head);
            rank  = followers_q[chain_head] + 1'b1;
          end else begin
            place = G_QUEUED;
            group = HTID_W'(arrival_part);
            rank  = queued_q[arrival_part] -
                RANK_W'(queue_pop_i && (queue_pop_part_i == arrival_part));
          end
        end

        place_q[e] <= place;
        group_q[e] <= group;
        rank_q[e]  <= rank;
      end
    end
  end

`ifdef FORMAL_REPLAY
  // REPLAY OWNERS
  // Each owner has at most one hand-off or retry between its offer and its
  // commit. A popped hand-off keeps its entry until the replay commit.
  typedef enum logic [1:0] {
    R_IDLE   = 2'd0,
    R_QUEUED = 2'd1,  // record in the replay queue
    R_PIPE   = 2'd2   // hand-off popped, not yet committed
  } replay_e;

  replay_e [HTIDS-1:0]              replay_q;
  logic    [HTIDS-1:0][ENTRY_W-1:0] pipe_entry_q;
  logic                             handoff_wait_q;  // offer not taken last cycle
  logic    [ HTID_W-1:0]            handoff_wait_htid_q;
  logic                             retry_wait_q;
  logic    [ HTID_W-1:0]            retry_wait_htid_q;
  logic                             retry_wait_decline_q;
  logic                             handoff_push;
  logic                             retry_push;

  assign handoff_push = handoff_valid && handoff_ready;
  assign retry_push   = retry_valid && retry_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_q       <= '{default: R_IDLE};
      handoff_wait_q <= 1'b0;
      retry_wait_q   <= 1'b0;
    end else begin
      handoff_wait_q       <= handoff_valid && !handoff_ready;
      handoff_wait_htid_q  <= handoff_htid;
      retry_wait_q         <= retry_valid && !retry_ready;
      retry_wait_htid_q    <= retry_htid;
      retry_wait_decline_q <= retry_decline;
      for (int h = 0; h < HTIDS; h++) begin
        if (replay_pop && (replay_htid == HTID_W'(h))) begin
          replay_q[h]     <= (replay_kind == PK_REPLAY) ? R_PIPE : R_IDLE;
          pipe_entry_q[h] <= replay_entry;
        end
        if (commit_replay && (commit_i.htid == HTID_W'(h))) begin
          replay_q[h] <= R_IDLE;
        end
        if ((handoff_push && (handoff_htid == HTID_W'(h))) ||
            (retry_push && (retry_htid == HTID_W'(h)))) begin
          replay_q[h] <= R_QUEUED;
        end
      end
    end
  end
`endif

  // INTERFACE RULES
  logic [HTIDS-1:0] listed_after_moves;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      listed_after_moves[h] = u_buffer.u_lists.moved_valid[h];
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!alloc_valid_i && !queue_pop_i && !commit_valid_i && !list_move_valid_i);
      assume (!handoff_valid && !retry_valid && !replay_pop);
    end

    // arrivals use a few lines and partitions, and the ingress admits one
    // only against a free entry
    assume (alloc_req_i.line < LINE_W'(LINES));
    assume (alloc_part_i < PART_W'(USED_PARTITIONS));
    if (alloc_valid_i) begin
      assume ((RANK_W + 1)'(REQ_ENTRIES) - (RANK_W + 1)'(u_buffer.fresh_q) +
              (RANK_W + 1)'(u_buffer.free_count) >
              (RANK_W + 1)'(i2_valid));
    end

    // the arbiter pops only a queue with a head
    if (queue_pop_i) begin
      assume (queue_nonempty[queue_pop_part_i]);
    end

    // commits
    if (commit_valid_i) begin
      // a decline replay's commit moves no way and no list
      if (commit_i.kind == PK_DECLINE) begin
        assume (!commit_i.victim_valid);
      end
      assume (in_range(commit_i.htid));
      if (commit_i.kind == PK_NEW) begin
        assume (place_q[commit_entry] == G_FLIGHT);
        if (commit_i.action != ACT_LINK) begin
          assume (is_tracker(commit_i.htid));
          assume (!listed_after_moves[owner]);
          assume (!(victim_move && (commit_i.victim_from_htid == commit_i.htid)));
        end
      end
`ifdef FORMAL_REPLAY
      if (commit_i.kind == PK_REPLAY) begin
        assume (in_range(commit_i.htid) && (replay_q[commit_i.htid] == R_PIPE) &&
                (pipe_entry_q[commit_i.htid] == commit_entry));
      end
      if (commit_i.kind == PK_NEW && commit_i.action != ACT_LINK) begin
        assume (replay_q[commit_i.htid] == R_IDLE);
      end
`else
      if (commit_i.kind == PK_REPLAY) begin
        assume (u_buffer.u_lists.owner_listed && (u_buffer.u_lists.owner_head == commit_entry));
      end
`endif
      if (commit_i.victim_valid && commit_i.victim_from_valid) begin
        assume (is_tracker(commit_i.victim_from_htid));
        assume (!is_tracker(commit_i.victim_bi) && in_range(commit_i.victim_bi));
        assume (!u_buffer.u_lists.list_valid_q[commit_i.victim_bi]);
        // a way gift rides on the retry of a parked tracker, never the giver
        assume ((commit_i.kind == PK_RETRY) && is_tracker(commit_i.htid) &&
                (commit_i.htid != commit_i.victim_from_htid));
      end
    end

    // a hand-over moves a BI entry's list to an idle tracker
    if (list_move_valid_i) begin
      assume (!is_tracker(list_move_from_i) && in_range(list_move_from_i));
      assume (is_tracker(list_move_to_i));
      assume (!u_buffer.u_lists.list_valid_q[list_move_to_i]);
    end
`ifdef FORMAL_REPLAY
    // A hand-over moves a BI entry's list in the cycle of the replay commit
    // that takes the line over, and a gift takes a list of an owner with no
    // replay outstanding. Hand-offs come from owners with a list, retries
    // from trackers, each held until taken and never two for one owner.
    if (list_move_valid_i) begin
      assume (commit_replay && (commit_i.htid == list_move_from_i));
      assume (replay_q[list_move_to_i] == R_IDLE);
    end
    if (victim_move) begin
      assume ((replay_q[commit_i.victim_from_htid] == R_IDLE) &&
              (replay_q[commit_i.victim_bi] == R_IDLE));
      assume (!(handoff_valid && (handoff_htid == commit_i.victim_from_htid)));
    end
    if (handoff_wait_q) begin
      assume (handoff_valid && (handoff_htid == handoff_wait_htid_q));
    end
    if (retry_wait_q) begin
      assume (retry_valid && (retry_htid == retry_wait_htid_q));
      assume (retry_decline == retry_wait_decline_q);
    end
    if (handoff_valid) begin
      assume (in_range(handoff_htid) && (replay_q[handoff_htid] == R_IDLE));
      assume (listed_q[handoff_htid] != '0);
    end
    if (retry_valid) begin
      assume (is_tracker(retry_htid) && (replay_q[retry_htid] == R_IDLE));
    end
    if (handoff_valid && retry_valid) begin
      assume (handoff_htid != retry_htid);
    end
    if (replay_pop) begin
      assume (replay_valid);
    end
`endif
    if (list_move_valid_i && victim_move) begin
      assume ((list_move_from_i != commit_i.victim_from_htid) &&
              (list_move_to_i != commit_i.victim_bi) &&
              (list_move_from_i != commit_i.victim_bi) &&
              (list_move_to_i != commit_i.victim_from_htid));
    end
  end

  // LINKS AS SEEN THIS CYCLE
  // A link write lands a cycle late, and so do the anchors of a commit.
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] next_now;

  always_comb begin
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      next_now[e] = (u_buffer.u_lists.link_write_q && (u_buffer.u_lists.link_addr_q == ENTRY_W'(e))) ?
          u_buffer.u_lists.link_entry_q : u_buffer.next_q[e];
    end
  end

  // FREE LIST SLOTS
  // Slot 0 is the FIFO's head register and slot k the k-th RAM word after
  // the read pointer. Entries from fresh_q up have never been handed out.
  localparam int DEPTH = REQ_ENTRIES;

  logic [DEPTH-1:0]              slot_valid;
  logic [DEPTH-1:0][ENTRY_W-1:0] slot_entry;
  logic [ENTRY_W:0]              free_ram_count;
  logic [ENTRY_W-1:0]            free_read_ptr;
  logic [ENTRY_W:0]              fresh;

  assign free_ram_count = (ENTRY_W + 1)'(u_buffer.u_free.ram_count_q);
  assign free_read_ptr  = ENTRY_W'(u_buffer.u_free.read_ptr_q);
  assign fresh          = (ENTRY_W + 1)'(u_buffer.fresh_q);

  always_comb begin
    slot_valid = '0;
    slot_entry = '0;
    slot_valid[0] = u_buffer.free_valid;
    slot_entry[0] = u_buffer.free_head;
    for (int k = 1; k < DEPTH; k++) begin
      slot_valid[k] = (ENTRY_W + 1)'(k) <= free_ram_count;
      slot_entry[k] = u_buffer.u_free.u_ram.g_flops.mem_q[free_read_ptr + ENTRY_W'(k - 1)];
    end
  end

`ifdef FORMAL_REPLAY
  // REPLAY QUEUE SLOTS
  // Slot 0 is the FIFO's head register and slot k the k-th RAM word after
  // the read pointer, as for the free list.
  localparam int RECORD_W = 2 + ENTRY_W + HTID_W;

  logic          [HTIDS-1:0]               record_valid;
  logic          [HTIDS-1:0][RECORD_W-1:0] record;
  rb_pipe_kind_e [HTIDS-1:0]               record_kind;
  logic          [HTIDS-1:0][ ENTRY_W-1:0] record_entry;
  logic          [HTIDS-1:0][  HTID_W-1:0] record_htid;
  logic          [ HTID_W:0]               queued_owners;

  always_comb begin
    record_valid    = '0;
    record          = '0;
    record_valid[0] = u_buffer.u_lists.u_replay.head_valid_q;
    record[0]       = u_buffer.u_lists.u_replay.head_o;
    for (int k = 1; k < HTIDS; k++) begin
      record_valid[k] = (HTID_W + 1)'(k) <= (HTID_W + 1)'(u_buffer.u_lists.u_replay.ram_count_q);
      record[k] = u_buffer.u_lists.u_replay.u_ram.g_flops.mem_q[HTID_W'(u_buffer.u_lists.u_replay.read_ptr_q) +
                                                       HTID_W'(k - 1)];
    end
    for (int k = 0; k < HTIDS; k++) begin
      {record_kind[k], record_entry[k], record_htid[k]} = record[k];
    end
    queued_owners = '0;
    for (int h = 0; h < HTIDS; h++) begin
      queued_owners = queued_owners + (HTID_W + 1)'(replay_q[h] == R_QUEUED);
    end
  end
`endif

  // PROPERTIES
  // Every entry has one place in the ghost model, so the buffer is
  // partitioned exactly when each structure holds the entries of its place.
  // Each list runs from its head through ranks 0, 1 and so on to its tail,
  // which rules out cycles and strays.
  always_comb begin
    if (rst_ni) begin
      // free list: never handed out, or in the FIFO once
      assert (fresh <= (ENTRY_W + 1)'(REQ_ENTRIES));
      assert ((ENTRY_W + 1)'(u_buffer.free_count) <= fresh);
      assert (u_buffer.u_free.count_q ==
              u_buffer.u_free.ram_count_q + u_buffer.u_free.head_valid_q);
      assert (free_ram_count < (ENTRY_W + 1)'(DEPTH));
      assert (u_buffer.u_free.head_valid_q || (free_ram_count == '0));
      assert (!u_buffer.u_free.head_valid_q || u_buffer.u_free.head_from_ram_q ||
              (u_buffer.u_free.bypass_q == u_buffer.free_head));
      assert (u_buffer.u_free.write_ptr_q == ENTRY_W'(free_read_ptr + ENTRY_W'(free_ram_count)));
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        logic in_fifo;
        in_fifo = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          in_fifo = in_fifo || (slot_valid[k] && (slot_entry[k] == ENTRY_W'(e)));
        end
        if ((ENTRY_W + 1)'(e) >= fresh) begin
          assert (place_q[e] == G_FREE);
        end else begin
          assert (in_fifo == (place_q[e] == G_FREE));
        end
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (slot_valid[k]) begin
          assert ((ENTRY_W + 1)'(slot_entry[k]) < fresh);
          for (int j = 0; j < k; j++) begin
            assert (slot_entry[j] != slot_entry[k]);
          end
        end
      end

      // arrival queues: count, head, tail and links follow the ranks
      for (int p = 0; p < PARTITIONS; p++) begin
        assert (RANK_W'(u_buffer.queue_count_q[p]) == queued_q[p]);
        if (p >= USED_PARTITIONS) begin
          assert (queued_q[p] == '0);
        end else if (queued_q[p] != '0) begin
          assert (place_q[u_buffer.queue_head_q[p]] == G_QUEUED);
          assert (group_q[u_buffer.queue_head_q[p]] == HTID_W'(p));
          assert (rank_q[u_buffer.queue_head_q[p]] == '0);
        end
      end
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (place_q[e] == G_QUEUED) begin
          assert (group_q[e] < HTID_W'(USED_PARTITIONS));
          assert (rank_q[e] < queued_q[group_q[e]]);
          if (rank_q[e] == queued_q[group_q[e]] - 1'b1) begin
            assert (u_buffer.queue_tail_q[group_q[e]] == ENTRY_W'(e));
          end else begin
            assert (place_q[u_buffer.queue_next_q[e]] == G_QUEUED);
            assert (group_q[u_buffer.queue_next_q[e]] == group_q[e]);
            assert (rank_q[u_buffer.queue_next_q[e]] == rank_q[e] + 1'b1);
          end
        end
      end

      // chain heads: the CAM holds exactly the queued and granted heads, one per line
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        assert (u_buffer.cam_valid_q[e] == ((place_q[e] == G_QUEUED) || (place_q[e] == G_FLIGHT)));
        if (u_buffer.cam_valid_q[e]) begin
          assert (u_buffer.chained_q[e] == (followers_q[e] != '0));
          if (followers_q[e] == '0) begin
            assert (u_buffer.chain_tail_q[e] == ENTRY_W'(e));
          end else begin
            assert (place_q[next_now[e]] == G_CHAIN);
            assert (group_q[next_now[e]] == HTID_W'(e));
            assert (rank_q[next_now[e]] == 1);
          end
          for (int j = 0; j < e; j++) begin
            if (u_buffer.cam_valid_q[j]) begin
              assert (u_buffer.line_q[j] != u_buffer.line_q[e]);
            end
          end
        end else begin
          assert (followers_q[e] == '0);
        end
      end

      // chains: followers link in rank order behind their head
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (place_q[e] == G_CHAIN) begin
          assert (u_buffer.cam_valid_q[group_q[e]]);
          assert ((rank_q[e] != '0) && (rank_q[e] <= followers_q[group_q[e]]));
          if (rank_q[e] == followers_q[group_q[e]]) begin
            assert (u_buffer.chain_tail_q[group_q[e]] == ENTRY_W'(e));
          end else begin
            assert (place_q[next_now[e]] == G_CHAIN);
            assert (group_q[next_now[e]] == group_q[e]);
            assert (rank_q[next_now[e]] == rank_q[e] + 1'b1);
          end
        end
      end

      // pending lists: valid bit, head, tail and links follow the ranks
      for (int h = 0; h < HTIDS; h++) begin
        assert (u_buffer.u_lists.list_valid_q[h] == (listed_q[h] != '0));
        if (listed_q[h] != '0) begin
          assert (place_q[u_buffer.u_lists.list_head_now[h]] == G_LISTED);
          assert (group_q[u_buffer.u_lists.list_head_now[h]] == HTID_W'(h));
          assert (rank_q[u_buffer.u_lists.list_head_now[h]] == '0);
        end
      end
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        if (place_q[e] == G_LISTED) begin
          assert (in_range(group_q[e]));
          assert (rank_q[e] < listed_q[group_q[e]]);
          if (rank_q[e] == listed_q[group_q[e]] - 1'b1) begin
            assert (u_buffer.u_lists.list_tail_now[group_q[e]] == ENTRY_W'(e));
          end else begin
            assert (place_q[next_now[e]] == G_LISTED);
            assert (group_q[next_now[e]] == group_q[e]);
            assert (rank_q[next_now[e]] == rank_q[e] + 1'b1);
          end
        end
      end

      // ranks are unique within each group
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        for (int j = 0; j < e; j++) begin
          if ((place_q[e] == place_q[j]) && (place_q[e] != G_FREE) &&
              (place_q[e] != G_FLIGHT) && (group_q[e] == group_q[j])) begin
            assert (rank_q[e] != rank_q[j]);
          end
        end
      end

      // the arrival at I2 sees the head of its line, if there is one
      if (i2_valid) begin
        for (int e = 0; e < REQ_ENTRIES; e++) begin
          assert (u_buffer.head_vec[e] ==
                  (u_buffer.cam_valid_q[e] && (u_buffer.line_q[e] == u_buffer.i2_req_q.line)));
        end
      end

`ifdef FORMAL_REPLAY
      // the replay queue hands each owner the head of its own list
      if (replay_valid && (replay_kind == PK_REPLAY)) begin
        assert (u_buffer.u_lists.list_valid_q[replay_htid]);
        assert (u_buffer.u_lists.list_head_now[replay_htid] == replay_entry);
      end
      if (commit_replay) begin
        assert (u_buffer.u_lists.owner_listed && (u_buffer.u_lists.owner_head == commit_entry));
      end

      // replay queue: one record per queued owner, each naming its list head
      assert (u_buffer.u_lists.u_replay.count_q ==
              u_buffer.u_lists.u_replay.ram_count_q + u_buffer.u_lists.u_replay.head_valid_q);
      assert ((HTID_W + 1)'(u_buffer.u_lists.u_replay.ram_count_q) < (HTID_W + 1)'(HTIDS));
      assert (u_buffer.u_lists.u_replay.head_valid_q || (u_buffer.u_lists.u_replay.ram_count_q == '0));
      assert (u_buffer.u_lists.u_replay.write_ptr_q ==
              HTID_W'(u_buffer.u_lists.u_replay.read_ptr_q + HTID_W'(u_buffer.u_lists.u_replay.ram_count_q)));
      assert ((HTID_W + 1)'(u_buffer.u_lists.u_replay.count_q) == queued_owners);
      for (int k = 0; k < HTIDS; k++) begin
        if (record_valid[k]) begin
          assert (record_kind[k] inside {PK_REPLAY, PK_RETRY, PK_DECLINE});
          assert (replay_q[record_htid[k]] == R_QUEUED);
          if (record_kind[k] == PK_REPLAY) begin
            assert (u_buffer.u_lists.list_valid_q[record_htid[k]]);
            assert (u_buffer.u_lists.list_head_now[record_htid[k]] == record_entry[k]);
          end else begin
            assert (is_tracker(record_htid[k]));
          end
          for (int j = 0; j < k; j++) begin
            assert (record_htid[j] != record_htid[k]);
          end
        end
      end
      for (int h = 0; h < HTIDS; h++) begin
        if (replay_q[h] == R_PIPE) begin
          assert (u_buffer.u_lists.list_valid_q[h]);
          assert (u_buffer.u_lists.list_head_now[h] == pipe_entry_q[h]);
        end
        assert (replay_q[h] != 2'd3);
      end
      if (handoff_wait_q) begin
        assert (replay_q[handoff_wait_htid_q] == R_IDLE);
        assert (listed_q[handoff_wait_htid_q] != '0);
      end
      if (retry_wait_q) begin
        assert (replay_q[retry_wait_htid_q] == R_IDLE);
      end
`endif

      // STRENGTHENING
      // Facts of every reachable state that the induction step cannot see
      // from the properties above.
      if (i2_valid) begin
        assert (u_buffer.fresh_left || u_buffer.free_valid);
        assert (arrival_part < PART_W'(USED_PARTITIONS));
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        assert (queue_nonempty[p] == (u_buffer.queue_count_q[p] != '0));
      end

      // a pending link write joins two neighbours of one pending list
      if (u_buffer.u_lists.link_write_q) begin
        assert (place_q[u_buffer.u_lists.link_addr_q] == G_LISTED);
        assert (place_q[u_buffer.u_lists.link_entry_q] == G_LISTED);
        assert (group_q[u_buffer.u_lists.link_entry_q] == group_q[u_buffer.u_lists.link_addr_q]);
        assert (rank_q[u_buffer.u_lists.link_entry_q] == rank_q[u_buffer.u_lists.link_addr_q] + 1'b1);
      end
    end
  end

endmodule
