// Back-invalidation engine: snoops victim lines out, writes dirty data back and hands their lists over.
module rb_bi_engine
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // F4 take and F5 commit
    input logic take_bi_i,
    output logic bi_free_ok_o,
    output logic [HTID_W-1:0] bi_free_id_o,
    output logic [BI_W:0] bi_free_soon_o,  // free, draining or returning the handover tracker
    input logic commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, victim, LINK and replay fields read
    /* verilator lint_on UNUSEDSIGNAL */
    // owner view and request side
    output logic [BI_ENTRIES-1:0] owner_valid_o,
    output logic [BI_ENTRIES-1:0][LINE_W-1:0] owner_line_o,
    input logic [BI_ENTRIES-1:0] list_nonempty_i,
    output logic list_move_valid_o,
    output logic [HTID_W-1:0] list_move_from_o,
    output logic [HTID_W-1:0] list_move_to_o,
    output logic handoff_valid_o,
    output logic [HTID_W-1:0] handoff_htid_o,
    input logic handoff_ready_i,
    // snoop engine
    output logic bi_job_valid_o,
    input logic bi_job_ready_i,
    output rb_snp_job_t bi_job_o,
    input logic [BI_ENTRIES-1:0] snp_done_i,
    input logic [BI_ENTRIES-1:0] snp_dirty_i,
    // memory port
    output logic mwr_valid_o,
    input logic mwr_ready_i,
    output rb_mem_wr_t mwr_o,
    input logic mwr_taken_valid_i,
    input logic [HTID_W-1:0] mwr_taken_htid_i,
    // regulators
    output logic bw_charge_o,  // an entry's write leaves for the port this cycle
    output logic [PART_W-1:0] bw_charge_part_o,
    // tracker pool
    output logic free_valid_o,
    output logic [HTID_W-1:0] free_htid_o
);

  localparam int JOB_W = $bits(rb_snp_job_t);
  localparam int MWR_W = $bits(rb_mem_wr_t);
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(DRAIN_CYCLES - 1);

  typedef enum logic [3:0] {
    BI_FREE        = 4'd0,
    BI_TAKEN       = 4'd1,  // claimed at F4, record arrives with the commit
    BI_SETTLE      = 4'd2,  // no snoop, a gifted list shows a cycle after the commit
    BI_SNOOP_REQ   = 4'd3,
    BI_SNOOP_WAIT  = 4'd4,
    BI_WRITE_REQ   = 4'd5,
    BI_WRITE_WAIT  = 4'd6,
    BI_HANDOFF_REQ = 4'd7,
    BI_HANDOFF     = 4'd8,  // head pushed, owner until its replay commits
    BI_DRAIN       = 4'd9,  // out of the owner view, still takes a LINK
    BI_FREE_REQ    = 4'd10
  } bi_state_e;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [AGENTS-1:0] sharers;
    logic [HTID_W-1:0] handover_htid;
    logic [PART_W-1:0] partition;  // of the request whose commit chose the victim
  } bi_record_t;

  function automatic logic owns_line(bi_state_e state);
    return state inside {BI_SETTLE, BI_SNOOP_REQ, BI_SNOOP_WAIT, BI_WRITE_REQ, BI_WRITE_WAIT,
                         BI_HANDOFF_REQ, BI_HANDOFF};
  endfunction

  function automatic logic takes_link(bi_state_e state);
    return owns_line(state) || (state == BI_DRAIN);
  endfunction

  function automatic logic in_entries(logic [HTID_W-1:0] htid);
    return !is_tracker(htid) && is_htid(htid);
  endfunction

  function automatic logic [BI_W-1:0] entry_of(logic [HTID_W-1:0] htid);
    return BI_W'(htid - HTID_W'(TRACKERS));
  endfunction

  function automatic logic [HTID_W-1:0] htid_of(int entry);
    return HTID_W'(TRACKERS + entry);
  endfunction

  bi_state_e  [BI_ENTRIES-1:0]              state_q;
  bi_state_e  [BI_ENTRIES-1:0]              state_d;
  logic       [BI_ENTRIES-1:0][DRAIN_W-1:0] drain_q;
  logic       [BI_ENTRIES-1:0][DRAIN_W-1:0] drain_d;
  logic       [BI_ENTRIES-1:0]              owner_q;
  bi_record_t [BI_ENTRIES-1:0]              record_q;

  // COMMIT DECODE
  logic                                     victim;
  logic       [      BI_W-1:0]              victim_idx;
  logic                                     gift;
  logic                                     link_any;
  logic                                     replay_any;
  logic       [      BI_W-1:0]              commit_idx;

  assign victim     = commit_valid_i && commit_i.victim_valid;
  assign victim_idx = entry_of(commit_i.victim_bi);
  assign gift       = victim && commit_i.victim_from_valid;
  assign link_any   = commit_valid_i && commit_i.action == ACT_LINK && in_entries(commit_i.htid);
  assign replay_any = commit_valid_i && commit_i.kind == PK_REPLAY && in_entries(commit_i.htid);
  assign commit_idx = entry_of(commit_i.htid);

  logic [BI_ENTRIES-1:0] take;
  logic [BI_ENTRIES-1:0] fill;
  logic [BI_ENTRIES-1:0] link;
  logic [BI_ENTRIES-1:0] replay;
  logic [BI_ENTRIES-1:0] mwr_taken;
  logic [BI_ENTRIES-1:0] has_list;
  logic [      BI_W-1:0] free_idx_q;
  logic                  free_ok_q;
  logic [        BI_W:0] free_soon_q;

  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) begin
      take[b]      = take_bi_i && free_idx_q == BI_W'(b);
      fill[b]      = victim && victim_idx == BI_W'(b);
      link[b]      = link_any && commit_idx == BI_W'(b);
      replay[b]    = replay_any && commit_idx == BI_W'(b);
      mwr_taken[b] = mwr_taken_valid_i && mwr_taken_htid_i == htid_of(b);
      has_list[b]  = list_nonempty_i[b] || link[b];
    end
  end

  // SCHEDULERS
  logic [BI_ENTRIES-1:0]             job_req;
  logic [BI_ENTRIES-1:0][ JOB_W-1:0] job_data;
  logic [BI_ENTRIES-1:0]             job_grant;
  logic [BI_ENTRIES-1:0]             mwr_req;
  logic [BI_ENTRIES-1:0][ MWR_W-1:0] mwr_data;
  logic [BI_ENTRIES-1:0]             mwr_grant;
  logic [BI_ENTRIES-1:0]             handoff_req;
  logic [BI_ENTRIES-1:0][HTID_W-1:0] entry_htid;
  logic [BI_ENTRIES-1:0]             handoff_grant;
  logic [BI_ENTRIES-1:0]             free_req;
  logic [BI_ENTRIES-1:0][HTID_W-1:0] handover_data;
  logic [BI_ENTRIES-1:0]             free_grant;
  logic [     JOB_W-1:0]             job_out;
  logic [     MWR_W-1:0]             mwr_out;

  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) begin
      rb_snp_job_t job;
      rb_mem_wr_t  write;
      job              = '0;
      job.htid         = htid_of(b);
      job.op           = SNP_UNIQUE;
      job.targets      = record_q[b].sharers;
      job.line         = record_q[b].line;
      job_req[b]       = state_q[b] == BI_SNOOP_REQ;
      job_data[b]      = job;
      mwr_req[b]       = state_q[b] == BI_WRITE_REQ;
      write            = '{htid: htid_of(b), line: record_q[b].line, strb: '1};
      mwr_data[b]      = write;
      handoff_req[b]   = state_q[b] == BI_HANDOFF_REQ;
      entry_htid[b]    = htid_of(b);
      free_req[b]      = state_q[b] == BI_FREE_REQ;
      handover_data[b] = record_q[b].handover_htid;
    end
  end

  rb_trk_sched #(
      .N(BI_ENTRIES),
      .W(JOB_W)
  ) u_job_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (job_req),
      .data_i (job_data),
      .grant_o(job_grant),
      .valid_o(bi_job_valid_o),
      .data_o (job_out),
      .ready_i(bi_job_ready_i)
  );
  assign bi_job_o = rb_snp_job_t'(job_out);

  rb_trk_sched #(
      .N(BI_ENTRIES),
      .W(MWR_W)
  ) u_mwr_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mwr_req),
      .data_i (mwr_data),
      .grant_o(mwr_grant),
      .valid_o(mwr_valid_o),
      .data_o (mwr_out),
      .ready_i(mwr_ready_i)
  );
  assign mwr_o            = rb_mem_wr_t'(mwr_out);

  // WRITE CHARGE
  // The charge goes with the handshake, never with the grant, and the write
  // is not held back for it.
  assign bw_charge_o      = mwr_valid_o && mwr_ready_i;
  assign bw_charge_part_o = record_q[entry_of(mwr_o.htid)].partition;

  rb_trk_sched #(
      .N(BI_ENTRIES),
      .W(HTID_W)
  ) u_handoff_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (handoff_req),
      .data_i (entry_htid),
      .grant_o(handoff_grant),
      .valid_o(handoff_valid_o),
      .data_o (handoff_htid_o),
      .ready_i(handoff_ready_i)
  );

  rb_trk_sched #(
      .N     (BI_ENTRIES),
      .W     (HTID_W),
      .BYPASS(1'b1)
  ) u_free_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (free_req),
      .data_i (handover_data),
      .grant_o(free_grant),
      .valid_o(free_valid_o),
      .data_o (free_htid_o),
      .ready_i(1'b1)
  );

  // LIST MOVE
  // The replay of an entry's head moves the list to the handover tracker in the commit cycle,
  // so the pop and any later LINK find it there. A way gift's move is taken by the request
  // side from the commit itself.
  assign list_move_valid_o = replay_any;
  assign list_move_from_o  = commit_i.htid;
  assign list_move_to_o    = record_q[commit_idx].handover_htid;

  // ENTRY STATE
  // An entry with a list stays owner until its head's replay takes the line over. An entry with
  // an empty list leaves the owner view and drains, and a LINK from a request that saw it as
  // owner sends it back to hand-over.
  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) begin
      bi_state_e finish;
      finish     = has_list[b] ? BI_HANDOFF_REQ : BI_DRAIN;
      state_d[b] = state_q[b];
      drain_d[b] = drain_q[b];
      case (state_q[b])
        BI_FREE: if (take[b]) state_d[b] = BI_TAKEN;
        BI_TAKEN: begin
          if (fill[b])
            state_d[b] = (commit_i.victim_entry.sharers != '0) ? BI_SNOOP_REQ : BI_SETTLE;
        end
        BI_SETTLE: state_d[b] = finish;
        BI_SNOOP_REQ: if (job_grant[b]) state_d[b] = BI_SNOOP_WAIT;
        BI_SNOOP_WAIT: begin
          if (snp_done_i[b]) state_d[b] = snp_dirty_i[b] ? BI_WRITE_REQ : finish;
        end
        BI_WRITE_REQ: if (mwr_grant[b]) state_d[b] = BI_WRITE_WAIT;
        BI_WRITE_WAIT: if (mwr_taken[b]) state_d[b] = finish;
        BI_HANDOFF_REQ: if (handoff_grant[b]) state_d[b] = BI_HANDOFF;
        BI_HANDOFF: if (replay[b]) state_d[b] = BI_FREE;
        BI_DRAIN: begin
          if (link[b]) state_d[b] = BI_HANDOFF_REQ;
          else if (drain_q[b] == '0) state_d[b] = BI_FREE_REQ;
        end
        BI_FREE_REQ: if (free_grant[b]) state_d[b] = BI_FREE;
        default: state_d[b] = BI_FREE;
      endcase

      if (state_d[b] == BI_DRAIN && state_q[b] != BI_DRAIN) drain_d[b] = DRAIN_LAST;
      else if (drain_q[b] != '0) drain_d[b] = drain_q[b] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {BI_ENTRIES{BI_FREE}};
      drain_q <= '0;
      owner_q <= '0;
    end else begin
      state_q <= state_d;
      drain_q <= drain_d;
      for (int b = 0; b < BI_ENTRIES; b++) owner_q[b] <= owns_line(state_d[b]);
    end
  end

  // RECORDS
  always_ff @(posedge clk_i) begin
    if (victim) begin
      record_q[victim_idx] <= '{
          line: commit_i.victim_line,
          sharers: commit_i.victim_entry.sharers,
          handover_htid: commit_i.handover_htid,
          partition: commit_i.partition
      };
    end
  end

  // FREE ENTRY OFFER
  // Picked from the next state, so an entry taken this cycle is never offered again.
  logic [BI_ENTRIES-1:0] free_d;
  logic [BI_ENTRIES-1:0] lowest;
  logic [      BI_W-1:0] free_idx_d;
  logic                  take_q;  // the entry taken last cycle waits for its commit
  logic [        BI_W:0] free_soon_d;

  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) free_d[b] = state_d[b] == BI_FREE;
  end

  assign lowest = BI_ENTRIES'(lowest_one(PREFIX_W'(free_d), BI_ENTRIES));

  always_comb begin
    free_idx_d = '0;
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (lowest[b]) free_idx_d = free_idx_d | BI_W'(b);
    end
  end

  // A draining entry counts towards waking BI-wait trackers, because a woken retry reaches
  // F4 in about the time the drain and the tracker return take. The count comes from the
  // owner flags, which keeps it off the state decode of the offer path. Outside the owner
  // view are the free, draining and returning entries, and the one taken last cycle.
  always_comb begin
    free_soon_d = '0;
    for (int b = 0; b < BI_ENTRIES; b++) free_soon_d = free_soon_d + (BI_W + 1)'(!owner_q[b]);
    free_soon_d = free_soon_d - (BI_W + 1)'(take_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_idx_q  <= '0;
      free_ok_q   <= 1'b1;
      free_soon_q <= (BI_W + 1)'(BI_ENTRIES);
      take_q      <= 1'b0;
    end else begin
      free_idx_q  <= free_idx_d;
      free_ok_q   <= |free_d;
      free_soon_q <= free_soon_d;
      take_q      <= take_bi_i;
    end
  end

  // OUTPUTS
  assign bi_free_ok_o   = free_ok_q;
  assign bi_free_id_o   = htid_of(int'(free_idx_q));
  assign bi_free_soon_o = free_soon_q;

  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) begin
      owner_valid_o[b] = owner_q[b];
      owner_line_o[b]  = record_q[b].line;
    end
  end

  // ASSERTIONS
  `include "rb_assert.svh"
  logic [BI_ENTRIES-1:0] owned_line_match;
  logic [BI_ENTRIES-1:0] held_line_match;
  logic                  owner_lines_distinct;

  always_comb begin
    owner_lines_distinct = 1'b1;
    for (int b = 0; b < BI_ENTRIES; b++) begin
      owned_line_match[b] = owner_q[b] && record_q[b].line == commit_i.victim_line;
      held_line_match[b]  = takes_link(state_q[b]) && record_q[b].line == commit_i.victim_line;
      for (int c = b + 1; c < BI_ENTRIES; c++) begin
        if (owner_q[b] && owner_q[c] && record_q[b].line == record_q[c].line) begin
          owner_lines_distinct = 1'b0;
        end
      end
    end
  end

  `RB_ASSERT_IMPL(a_take_when_free, take_bi_i, free_ok_q && state_q[free_idx_q] == BI_FREE)
  `RB_ASSERT_NEXT(a_free_counted, free_ok_q, free_soon_q != '0)
  `RB_ASSERT_NEXT(a_victim_follows_take, take_bi_i, victim && victim_idx == $past(free_idx_q))
  `RB_ASSERT_IMPL(a_victim_in_range, victim, in_entries(commit_i.victim_bi))
  `RB_ASSERT_IMPL(a_victim_when_taken, victim, state_q[victim_idx] == BI_TAKEN)
  `RB_ASSERT_IMPL(a_victim_line_unowned, victim, owned_line_match == '0)
  // A draining entry can take a LINK and own its line again, so a victim
  // line must not be one that a draining entry still holds either.
  `RB_ASSERT_IMPL(a_victim_line_unheld, victim, held_line_match == '0)
  `RB_ASSERT(a_one_owner_per_line, owner_lines_distinct)
  `RB_ASSERT_IMPL(a_gift_from_handover, gift, commit_i.victim_from_htid == commit_i.handover_htid)
  `RB_ASSERT_IMPL(a_gift_from_tracker, gift, is_tracker(commit_i.victim_from_htid))
  `RB_ASSERT_IMPL(a_handover_tracker, victim, is_tracker(commit_i.handover_htid))
  `RB_ASSERT_IMPL(a_link_while_owner, link_any, takes_link(state_q[commit_idx]))
  `RB_ASSERT_IMPL(a_replay_in_handoff, replay_any, state_q[commit_idx] == BI_HANDOFF)
  `RB_ASSERT_IMPL(a_replay_takes_over, replay_any, commit_i.action inside {ACT_START, ACT_PARK})
  `RB_ASSERT_IMPL(a_taken_in_range, mwr_taken_valid_i && !is_tracker(mwr_taken_htid_i), in_entries(
                  mwr_taken_htid_i))

  for (genvar b = 0; b < BI_ENTRIES; b++) begin : g_entry_checks
    `RB_ASSERT_IMPL(a_done_while_waiting, snp_done_i[b], state_q[b] == BI_SNOOP_WAIT)
    `RB_ASSERT_IMPL(a_dirty_known_at_done, snp_done_i[b], !$isunknown(snp_dirty_i[b]))
    `RB_ASSERT_IMPL(a_taken_while_waiting, mwr_taken[b], state_q[b] == BI_WRITE_WAIT)
    `RB_ASSERT_IMPL(a_owner_while_owning, owner_q[b], owns_line(state_q[b]))
    `RB_ASSERT_IMPL(a_drain_bounded, state_q[b] == BI_DRAIN, drain_q[b] <= DRAIN_LAST)
    `RB_ASSERT_IMPL(a_list_kept_in_handoff, state_q[b] == BI_HANDOFF, list_nonempty_i[b])
  end

  `RB_ASSERT_HANDSHAKE(a_job_held, bi_job_valid_o, bi_job_ready_i, bi_job_o)
  `RB_ASSERT_HANDSHAKE(a_mwr_held, mwr_valid_o, mwr_ready_i, mwr_o)
  `RB_ASSERT_IMPL(a_charge_own_entry, bw_charge_o, in_entries(mwr_o.htid) && state_q[entry_of(
                  mwr_o.htid)] == BI_WRITE_WAIT)
  `RB_ASSERT_IMPL(a_charge_part_known, bw_charge_o, !$isunknown(bw_charge_part_o))
  `RB_ASSERT_HANDSHAKE(a_handoff_held, handoff_valid_o, handoff_ready_i, handoff_htid_o)
  `RB_ASSERT_IMPL(a_job_snoops, bi_job_valid_o, bi_job_o.op == SNP_UNIQUE && bi_job_o.targets != '0)
  `RB_ASSERT_IMPL(a_handoff_own_entry, handoff_valid_o, in_entries(handoff_htid_o))
  `RB_ASSERT_IMPL(a_free_tracker, free_valid_o, is_tracker(free_htid_o))
  `RB_ASSERT_IMPL(a_move_entry_to_tracker, list_move_valid_o, is_tracker(list_move_to_o))
  `RB_ASSERT_KNOWN(a_outputs_known, {bi_free_ok_o, bi_job_valid_o, mwr_valid_o, list_move_valid_o,
                                     handoff_valid_o, free_valid_o, owner_valid_o, bw_charge_o})
  `RB_COVER(c_all_busy, free_ok_q == 1'b0)
  `RB_COVER(
      c_list_from_link,
      state_q[0] == BI_SNOOP_WAIT && snp_done_i[0] && !snp_dirty_i[0] && link[0] && !list_nonempty_i[0])
  `RB_COVER(c_drain_link, state_q[0] == BI_DRAIN && link[0])
  `RB_COVER(c_replay_with_victim, replay_any && victim)

endmodule
