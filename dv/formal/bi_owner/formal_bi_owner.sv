// Proof harness for the BI engine: no two entries own one line, and no entry is handed out twice.
module formal_bi_owner
  import rb_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        take_bi_i,
    input logic                        commit_valid_i,
    input rb_commit_t                  commit_i,
    input logic       [BI_ENTRIES-1:0] list_nonempty_i,
    input logic                        handoff_ready_i,
    input logic                        bi_job_ready_i,
    input logic       [BI_ENTRIES-1:0] snp_done_i,
    input logic       [BI_ENTRIES-1:0] snp_dirty_i,
    input logic                        mwr_ready_i,
    input logic                        mwr_taken_valid_i,
    input logic       [    HTID_W-1:0] mwr_taken_htid_i
);

  logic                                     bi_free_ok;
  logic        [    HTID_W-1:0]             bi_free_id;
  logic        [        BI_W:0]             bi_free_soon;
  logic        [BI_ENTRIES-1:0]             owner_valid;
  logic        [BI_ENTRIES-1:0][LINE_W-1:0] owner_line;
  logic                                     list_move_valid;
  logic        [    HTID_W-1:0]             list_move_from;
  logic        [    HTID_W-1:0]             list_move_to;
  logic                                     handoff_valid;
  logic        [    HTID_W-1:0]             handoff_htid;
  logic                                     bi_job_valid;
  rb_snp_job_t                              bi_job;
  logic                                     mwr_valid;
  rb_mem_wr_t                               mwr;
  logic                                     free_valid;
  logic        [    HTID_W-1:0]             free_htid;

  rb_bi_engine u_bi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_bi_i        (take_bi_i),
      .bi_free_ok_o     (bi_free_ok),
      .bi_free_id_o     (bi_free_id),
      .bi_free_soon_o   (bi_free_soon),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .owner_valid_o    (owner_valid),
      .owner_line_o     (owner_line),
      .list_nonempty_i  (list_nonempty_i),
      .list_move_valid_o(list_move_valid),
      .list_move_from_o (list_move_from),
      .list_move_to_o   (list_move_to),
      .handoff_valid_o  (handoff_valid),
      .handoff_htid_o   (handoff_htid),
      .handoff_ready_i  (handoff_ready_i),
      .bi_job_valid_o   (bi_job_valid),
      .bi_job_ready_i   (bi_job_ready_i),
      .bi_job_o         (bi_job),
      .snp_done_i       (snp_done_i),
      .snp_dirty_i      (snp_dirty_i),
      .mwr_valid_o      (mwr_valid),
      .mwr_ready_i      (mwr_ready_i),
      .mwr_o            (mwr),
      .mwr_taken_valid_i(mwr_taken_valid_i),
      .mwr_taken_htid_i (mwr_taken_htid_i),
      .bw_charge_o      (),
      .bw_charge_part_o (),
      .free_valid_o     (free_valid),
      .free_htid_o      (free_htid)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // ENTRY STATE
  // held is an entry that still takes a LINK for its line, in the owner view
  // or draining.
  typedef enum logic [3:0] {
    FREE        = 4'd0,
    TAKEN       = 4'd1,
    SETTLE      = 4'd2,
    SNOOP_REQ   = 4'd3,
    SNOOP_WAIT  = 4'd4,
    WRITE_REQ   = 4'd5,
    WRITE_WAIT  = 4'd6,
    HANDOFF_REQ = 4'd7,
    HANDOFF     = 4'd8,
    DRAIN       = 4'd9,
    FREE_REQ    = 4'd10
  } entry_state_e;

  entry_state_e [BI_ENTRIES-1:0]             state;
  logic         [BI_ENTRIES-1:0]             owning;
  logic         [BI_ENTRIES-1:0]             held;
  logic         [BI_ENTRIES-1:0][LINE_W-1:0] line;

  always_comb begin
    for (int b = 0; b < BI_ENTRIES; b++) begin
      state[b] = entry_state_e'(u_bi.state_q[b]);
      line[b] = u_bi.record_q[b].line;
      owning[b] = state[b] inside {SETTLE, SNOOP_REQ, SNOOP_WAIT, WRITE_REQ, WRITE_WAIT,
                                   HANDOFF_REQ, HANDOFF};
      held[b] = owning[b] || state[b] == DRAIN;
    end
  end

  // F4 TO F5
  // The commit of a BI take comes exactly one cycle after the take.
  logic              take_q;
  logic [HTID_W-1:0] take_htid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take_bi_i;
    end
  end

  always_ff @(posedge clk_i) take_htid_q <= bi_free_id;

  // INTERFACE RULES
  // F4 takes only the entry offered. A victim commit follows its take and
  // brings a line that no entry holds, with a tracker for the handover. A
  // LINK goes only to an entry that still takes one, and the replay of the
  // head only to an entry in handover, whose list is then not empty. The
  // snoop engine and the memory port answer only an entry that waits for
  // them.
  logic            victim;
  logic            link;
  logic            replay;
  logic [BI_W-1:0] commit_entry;
  logic [BI_W-1:0] victim_entry;
  logic            commit_in_entries;

  assign victim            = commit_valid_i && commit_i.victim_valid;
  assign commit_in_entries = 32'(commit_i.htid) >= TRACKERS && 32'(commit_i.htid) < HTIDS;
  assign link              = commit_valid_i && commit_i.action == ACT_LINK && commit_in_entries;
  assign replay            = commit_valid_i && commit_i.kind == PK_REPLAY && commit_in_entries;
  assign commit_entry      = BI_W'(commit_i.htid - HTID_W'(TRACKERS));
  assign victim_entry      = BI_W'(commit_i.victim_bi - HTID_W'(TRACKERS));

  always_comb begin
    if (rst_ni) begin
      if (take_bi_i) assume (bi_free_ok);
      assume (victim == take_q);
      if (victim) begin
        assume (commit_i.victim_bi == take_htid_q);
        assume (32'(commit_i.handover_htid) < TRACKERS);
        for (int b = 0; b < BI_ENTRIES; b++) begin
          if (held[b]) assume (line[b] != commit_i.victim_line);
        end
      end
      if (link) assume (held[commit_entry]);
      if (replay) begin
        assume (state[commit_entry] == HANDOFF);
        assume (commit_i.action inside {ACT_START, ACT_PARK});
      end
      for (int b = 0; b < BI_ENTRIES; b++) begin
        if (snp_done_i[b]) assume (state[b] == SNOOP_WAIT);
        if (state[b] == HANDOFF) assume (list_nonempty_i[b]);
        if (mwr_taken_valid_i && 32'(mwr_taken_htid_i) == TRACKERS + b) begin
          assume (state[b] == WRITE_WAIT);
        end
      end
    end
  end

  // PROPERTIES
  logic [BI_ENTRIES-1:0]             owner_before_q;
  logic [BI_ENTRIES-1:0][LINE_W-1:0] line_before_q;

  always_ff @(posedge clk_i) begin
    owner_before_q <= rst_ni ? owner_valid : '0;
    line_before_q  <= owner_line;
  end

  always_comb begin
    if (rst_ni) begin
      // at most one entry in the owner view per line
      for (int b = 0; b < BI_ENTRIES; b++) begin
        for (int c = b + 1; c < BI_ENTRIES; c++) begin
          if (owner_valid[b] && owner_valid[c]) assert (owner_line[b] != owner_line[c]);
        end
      end

      // an owner keeps its line for as long as it owns it
      for (int b = 0; b < BI_ENTRIES; b++) begin
        if (owner_before_q[b] && owner_valid[b]) assert (owner_line[b] == line_before_q[b]);
      end

      // the entry offered to F4 is free, and a take reaches its victim commit
      if (bi_free_ok) assert (state[bi_free_id[BI_W-1:0]] == FREE);
      if (bi_free_ok) assert (32'(bi_free_id) >= TRACKERS && 32'(bi_free_id) < HTIDS);
      if (victim) assert (state[victim_entry] == TAKEN);
    end
  end

  // INDUCTION INVARIANTS
  // Every entry that takes a LINK holds its own line, and the owner flags
  // follow the state a cycle late.
  always_comb begin
    if (rst_ni) begin
      for (int b = 0; b < BI_ENTRIES; b++) begin
        assert (owner_valid[b] == owning[b]);
        assert (state[b] <= FREE_REQ);
        for (int c = b + 1; c < BI_ENTRIES; c++) begin
          if (held[b] && held[c]) assert (line[b] != line[c]);
        end
        if (state[b] == TAKEN) assert (take_q && 32'(take_htid_q) == TRACKERS + b);
      end
    end
  end

  // COVERS
  // Two entries in the owner view, and the two ways out of a drain.
  always_comb begin
    if (rst_ni) begin
      cover (owner_valid == '1);
      cover (state[0] == DRAIN && link);
      cover (free_valid && state[1] == FREE_REQ);
      cover (replay && victim);
    end
  end

endmodule
