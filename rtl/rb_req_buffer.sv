// Request buffer: entry storage, line CAM, arrival queues, chains and free list.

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
    // The buffer reads only the kind, action, entry and requester fields of
    // a commit, and its lists read the owner and list hand-over fields.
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

  // ENTRY STATE
  // Links, lines and tails are written before they are read, so only the
  // valid bits and counts are reset.
  logic [REQ_ENTRIES-1:0][LINE_W-1:0] line_q;
  logic [REQ_ENTRIES-1:0] cam_valid_q;  // queued chain head, not yet committed
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] next_q;  // chain and pending-list link
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] queue_next_q;  // arrival-queue link
  logic [REQ_ENTRIES-1:0][ENTRY_W-1:0] chain_tail_q;  // youngest follower, on chain heads
  logic [REQ_ENTRIES-1:0] chained_q;  // chain head has a follower
  logic [REQ_ENTRIES-1:0][PART_W-1:0] entry_part_q;  // partition the entry is charged to
  logic [REQ_ENTRIES-1:0] entry_shared_q;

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

  // ENTRY RELEASE
  logic release_valid_q;
  logic release_shared_q;
  logic [PART_W-1:0] release_part_q;
  logic release_io_q;
  logic [AGENT_W-1:0] release_src_q;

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

  // PENDING LISTS
  // A linking head's old tail gets its next pointer a cycle after the commit.
  // A replay of that tail in the next cycle takes the pointer from the lists'
  // link registers.
  logic               link_write;
  logic [ENTRY_W-1:0] link_addr;
  logic [ENTRY_W-1:0] link_entry;
  logic               link_forward;
  logic [ENTRY_W-1:0] head_update;

  assign link_forward = link_write && (link_addr == commit_entry);

  always_comb begin
    head_update = link_forward ? link_entry : next_q[commit_entry];
    if (commit_own) begin
      head_update = commit_chain_first;
    end else if (commit_link) begin
      head_update = commit_entry;
    end
  end

  rb_req_lists u_lists (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .commit_chain_i   (commit_has_chain),
      .commit_head_i    (head_update),
      .commit_tail_i    (commit_chain_tail),
      .list_move_valid_i(list_move_valid_i),
      .list_move_from_i (list_move_from_i),
      .list_move_to_i   (list_move_to_i),
      .list_valid_o     (list_nonempty_o),
      .link_write_o     (link_write),
      .link_addr_o      (link_addr),
      .link_entry_o     (link_entry),
      .handoff_valid_i  (handoff_valid_i),
      .handoff_htid_i   (handoff_htid_i),
      .handoff_ready_o  (handoff_ready_o),
      .retry_valid_i    (retry_valid_i),
      .retry_htid_i     (retry_htid_i),
      .retry_decline_i  (retry_decline_i),
      .retry_ready_o    (retry_ready_o),
      .replay_valid_o   (replay_valid_o),
      .replay_kind_o    (replay_kind_o),
      .replay_entry_o   (replay_entry_o),
      .replay_htid_o    (replay_htid_o),
      .replay_pop_i     (replay_pop_i)
  );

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
      queue_count_q   <= '0;
      fresh_q         <= '0;
      i2_valid_q      <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      i2_valid_q <= alloc_valid_i;
      if (i2_valid_q && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (new_head) begin
        cam_valid_q[alloc_entry] <= 1'b1;
      end
      if (commit_new) begin
        cam_valid_q[commit_entry] <= 1'b0;
      end
      queue_count_q   <= queue_count_d;
      release_valid_q <= commit_own || commit_replay;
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
      next_q[link_addr] <= link_entry;
    end
    if (queue_link) begin
      queue_next_q[queue_link_addr] <= alloc_entry;
    end
    queue_head_q <= queue_head_d;
    queue_tail_q <= queue_tail_d;
    if (commit_own || commit_replay) begin
      release_shared_q <= entry_shared_q[commit_entry];
      release_part_q   <= entry_part_q[commit_entry];
      release_io_q     <= commit_i.req.io;
      release_src_q    <= commit_i.req.src;
    end
  end

  // OUTPUTS
  assign release_valid_o  = release_valid_q;
  assign release_shared_o = release_shared_q;
  assign release_part_o   = release_part_q;
  assign release_io_o     = release_io_q;
  assign release_src_o    = release_src_q;
  assign queue_nonempty_o = queue_nonempty_q;

  assign queue_head_o     = queue_head_q;
  assign lookup_line_o    = line_q[lookup_entry_i];
  assign lookup_part_o    = entry_part_q[lookup_entry_i];

  // CHECKS
  `RB_ASSERT_IMPL(CamSingleMatch, alloc_valid_i, $onehot0(cam_hit))
  `RB_ASSERT_IMPL(SingleHead, i2_valid_q, $onehot0(head_vec))
  `RB_ASSERT_IMPL(EntryAvailable, i2_valid_q, fresh_left || free_valid)
  `RB_ASSERT_IMPL(CommitNewIsHead, commit_new, cam_valid_q[commit_entry])
  `RB_ASSERT_IMPL(NextWritesDisjoint, chain && link_write, chain_end != link_addr)
  `RB_ASSERT_IMPL(LinkWriteNotChained, link_write && commit_new, link_addr != commit_entry)
  `RB_ASSERT_IMPL(QueuePopNonEmpty, queue_pop_i, queue_count_q[queue_pop_part_i] != '0)
  `RB_ASSERT_KNOWN(ReleaseValidKnown, release_valid_o)

  // ENTRY INDEX RANGE
  // Where REQ_ENTRIES is not a power of two, an ENTRY_W-bit index can name an
  // entry that does not exist, and a read there is undefined in the netlist.
  `RB_ASSERT_IMPL(AllocEntryInRange, i2_valid_q, int'(alloc_entry) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(CommitEntryInRange, commit_new || commit_replay, int'(commit_entry) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(QueuePopInRange, queue_pop_i, int'(queue_head_q[queue_pop_part_i]) < REQ_ENTRIES)
  `RB_ASSERT_IMPL(LookupEntryInRange, queue_pop_i || (replay_pop_i && (replay_kind_o == PK_REPLAY)),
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
    W_LISTED = 3'd4   // in a pending list, or queued for its replay
  } where_e;

  where_e where_q[REQ_ENTRIES];
  int chain_len_q[REQ_ENTRIES];
  int chain_count_q;
  int list_count_q;
  int flight_new_q;
  int where_count[5];
  int queued_total;
  logic [PARTITIONS-1:0] queue_filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        where_q[e] <= W_FREE;
        chain_len_q[e] <= 0;
      end
      chain_count_q <= 0;
      list_count_q  <= 0;
      flight_new_q  <= 0;
    end else begin
      int chain_delta;
      int list_delta;
      int flight_delta;
      chain_delta  = 0;
      list_delta   = 0;
      flight_delta = 0;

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
      if (replay_pop_i && (replay_kind_o == PK_REPLAY)) begin
        where_q[replay_entry_o] <= W_FLIGHT;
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

      chain_count_q <= chain_count_q + chain_delta;
      list_count_q  <= list_count_q + list_delta;
      flight_new_q  <= flight_new_q + flight_delta;
    end
  end

  always_comb begin
    for (int w = 0; w < 5; w++) begin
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
  `RB_ASSERT_IMPL(AllocIsFree, i2_valid_q, where_q[alloc_entry] == W_FREE)
  `RB_ASSERT_IMPL(PopIsQueued, queue_pop_i, where_q[queue_head_q[queue_pop_part_i]] == W_QUEUED)
  `RB_ASSERT_IMPL(ReplayPopIsListed, replay_pop_i && (replay_kind_o == PK_REPLAY),
                  where_q[replay_entry_o] == W_LISTED)
  `RB_ASSERT_IMPL(CommitIsInFlight, commit_new || commit_replay, where_q[commit_entry] == W_FLIGHT)
  `RB_ASSERT_IMPL(
      LinkWriteListed, link_write,
      (link_addr != link_entry) && (where_q[link_entry] == W_LISTED) && (where_q[link_addr] inside {W_LISTED, W_FLIGHT}))
`endif

endmodule
