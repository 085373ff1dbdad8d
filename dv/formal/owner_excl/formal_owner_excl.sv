// Proof harness for the filter: trackers and BI entries keep the owner view exclusive.
module formal_owner_excl
  import rb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    // request side
    input logic                      a1_valid_i,
    input rb_pipe_tag_t              a1_tag_i,
    input rb_req_t                   f1_req_i,
    // tracker pool and BI table offers
    input logic         [HTID_W-1:0] alloc_htid_i,
    input logic                      handover_ok_i,
    input logic         [HTID_W-1:0] handover_htid_i,
    input logic                      bi_free_ok_i,
    input logic         [HTID_W-1:0] bi_free_id_i,
    // entry events chosen freely
    input logic         [ HTIDS-1:0] finish_i,         // transaction or BI flow ends
    input logic         [ HTIDS-1:0] keep_i,           // it ends with a pending list
    input logic         [ HTIDS-1:0] release_i,        // free grant after the drain

    // partition map and cross-partition stash bits, free
    input logic [    AGENTS-1:0][PART_W-1:0] agent_part_i,
    input logic [  IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input logic [PARTITIONS-1:0]             stash_cross_i
);

  // FILTER
  logic                                  hold;
  logic                                  sweep_done;
  logic       [   HTIDS-1:0]             owner_valid;
  logic       [   HTIDS-1:0][LINE_W-1:0] owner_line;
  logic       [TRACKERS-1:0]             pin_valid;
  logic       [TRACKERS-1:0][ WAY_W-1:0] pin_way;
  logic                                  take_alloc;
  logic                                  take_handover;
  logic                                  drop_reservation;
  logic                                  take_bi;
  logic                                  commit_valid;
  rb_commit_t                            commit;
  logic                                  commit_pin;
  logic       [  HTID_W-1:0]             commit_owner;
  logic                                  inject_done;
  logic                                  err_valid;
  rb_err_t                               err;

  rb_filter u_filter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .a1_valid_i        (a1_valid_i),
      .a1_tag_i          (a1_tag_i),
      .f1_req_i          (f1_req_i),
      .hold_o            (hold),
      .sweep_done_o      (sweep_done),
      .owner_valid_i     (owner_valid),
      .owner_line_i      (owner_line),
      .pin_valid_i       (pin_valid),
      .pin_way_i         (pin_way),
      .gift_valid_i      ('0),
      .gift_way_i        ('0),
      .gift_from_htid_i  ('0),
      .alloc_htid_i      (alloc_htid_i),
      .handover_ok_i     (handover_ok_i),
      .handover_htid_i   (handover_htid_i),
      .take_alloc_o      (take_alloc),
      .take_handover_o   (take_handover),
      .drop_reservation_o(drop_reservation),
      .bi_free_ok_i      (bi_free_ok_i),
      .bi_free_id_i      (bi_free_id_i),
      .take_bi_o         (take_bi),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit),
      .commit_pin_o      (commit_pin),
      .commit_owner_o    (commit_owner),
      .ecc_inject_valid_i(1'b0),
      .ecc_inject_set_i  ('0),
      .ecc_inject_way_i  ('0),
      .ecc_inject_mask_i ('0),
      .ecc_inject_done_o (inject_done),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .agent_part_i      (agent_part_i),
      .io_part_i         (io_part_i),
      .stash_cross_i     (stash_cross_i)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // ENTRY LIFE
  // One life for trackers and BI entries, as the slice keeps them. OWN covers
  // the running states of both, and HANDOFF waits for the replay of a list
  // head. A BI entry never takes RESERVED or PARKED.
  typedef enum logic [2:0] {
    IDLE     = 3'd0,
    TAKEN    = 3'd1,  // claimed at F4, named by the commit a cycle later
    RESERVED = 3'd2,  // handover tracker of a BI entry
    OWN      = 3'd3,
    PARKED   = 3'd4,
    HANDOFF  = 3'd5,
    DRAIN    = 3'd6,  // out of the owner view, still takes a LINK
    FREE_REQ = 3'd7
  } life_e;

  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);

  life_e [HTIDS-1:0]              life_q;
  life_e [HTIDS-1:0]              life_d;
  logic  [HTIDS-1:0][ LINE_W-1:0] line_q;
  logic  [HTIDS-1:0][ LINE_W-1:0] line_d;
  logic  [HTIDS-1:0][DRAIN_W-1:0] drain_q;
  logic  [HTIDS-1:0][DRAIN_W-1:0] drain_d;
  logic  [HTIDS-1:0]              has_way_q;
  logic  [HTIDS-1:0]              has_way_d;
  logic  [HTIDS-1:0][  WAY_W-1:0] way_q;
  logic  [HTIDS-1:0][  WAY_W-1:0] way_d;
  logic  [HTIDS-1:0][ HTID_W-1:0] handover_q;  // BI entries only
  logic  [HTIDS-1:0][ HTID_W-1:0] handover_d;
  logic  [HTIDS-1:0]              inflight_q;  // a replay or retry between A1 and F5
  logic  [HTIDS-1:0]              inflight_d;

  function automatic logic owning(life_e life);
    return life inside {OWN, PARKED, HANDOFF};
  endfunction

  function automatic logic holding(life_e life);
    return owning(life) || life == DRAIN;
  endfunction

  function automatic logic pinning(life_e life);
    return life inside {OWN, HANDOFF, DRAIN};
  endfunction

  // COMMIT DECODE
  logic take_over;
  logic link;
  logic victim;
  logic replay_bi;
  logic a1_accept;

  assign take_over = commit_valid && commit.action inside {ACT_START, ACT_PARK};
  assign link      = commit_valid && commit.action == ACT_LINK;
  assign victim    = commit_valid && commit.victim_valid;
  assign replay_bi = take_over && commit.kind == PK_REPLAY && !is_tracker(commit.htid);
  assign a1_accept = a1_valid_i && !hold;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      logic listed;
      life_d[h]     = life_q[h];
      line_d[h]     = line_q[h];
      drain_d[h]    = drain_q[h];
      has_way_d[h]  = has_way_q[h];
      way_d[h]      = way_q[h];
      handover_d[h] = handover_q[h];
      inflight_d[h] = inflight_q[h];
      listed        = (link && commit.htid == HTID_W'(h)) || keep_i[h];

      case (life_q[h])
        OWN: begin
          if (finish_i[h]) life_d[h] = listed ? HANDOFF : DRAIN;
        end
        DRAIN: begin
          if (link && commit.htid == HTID_W'(h)) life_d[h] = HANDOFF;
          else if (drain_q[h] == '0) life_d[h] = FREE_REQ;
        end
        FREE_REQ: begin
          if (release_i[h]) begin
            life_d[h] = IDLE;
            if (!is_tracker(HTID_W'(h))) life_d[handover_q[h]] = IDLE;
          end
        end
        default: ;
      endcase

      if (life_d[h] == DRAIN && life_q[h] != DRAIN) drain_d[h] = DRAIN_W'(DRAIN_CYCLES - 1);
      else if (drain_q[h] != '0) drain_d[h] = drain_q[h] - 1'b1;
    end

    // F4 takes
    if (take_alloc) life_d[alloc_htid_i] = TAKEN;
    if (take_handover) life_d[handover_htid_i] = TAKEN;
    if (take_bi) life_d[bi_free_id_i] = TAKEN;

    // F5 commit: the named tracker takes the line over
    if (take_over) begin
      life_d[commit_owner]    = (commit.action == ACT_START) ? OWN : PARKED;
      has_way_d[commit_owner] = commit_pin;
      way_d[commit_owner]     = commit.way;
      if (commit.kind != PK_RETRY) line_d[commit_owner] = commit.req.line;
      if (commit.kind != PK_NEW) inflight_d[commit.htid] = 1'b0;
      if (replay_bi) life_d[commit.htid] = IDLE;
    end
    if (victim) begin
      life_d[commit.victim_bi]        = OWN;
      line_d[commit.victim_bi]        = commit.victim_line;
      handover_d[commit.victim_bi]    = commit.handover_htid;
      life_d[commit.handover_htid]    = RESERVED;
      has_way_d[commit.handover_htid] = 1'b0;
    end
    if (a1_accept && a1_tag_i.kind != PK_NEW) inflight_d[a1_tag_i.htid] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < HTIDS; h++) life_q[h] <= IDLE;
      drain_q    <= '0;
      has_way_q  <= '0;
      inflight_q <= '0;
    end else begin
      life_q     <= life_d;
      drain_q    <= drain_d;
      has_way_q  <= has_way_d;
      inflight_q <= inflight_d;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q     <= line_d;
    way_q      <= way_d;
    handover_q <= handover_d;
  end

  // OWNER VIEW AND PINS
  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      owner_valid[h] = owning(life_q[h]);
      owner_line[h]  = line_q[h];
    end
    for (int t = 0; t < TRACKERS; t++) begin
      pin_valid[t] = pinning(life_q[t]) && has_way_q[t];
      pin_way[t]   = way_q[t];
    end
  end

  // A1 AND F1
  logic                       held_q;
  rb_pipe_tag_t               held_tag_q;
  logic          [LINE_W-1:0] f1_line_q;
  rb_pipe_kind_e              f1_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else held_q <= a1_valid_i && hold;
  end

  always_ff @(posedge clk_i) begin
    held_tag_q <= a1_tag_i;
    if (!hold) begin
      f1_line_q <= a1_tag_i.line;
      f1_kind_q <= a1_tag_i.kind;
    end
  end

  // INTERFACE RULES
  always_comb begin
    if (rst_ni) begin
      // the request side issues nothing before the sweep ends
      if (a1_valid_i) assume (sweep_done);

      // a held A1 request stays until the filter takes it
      if (held_q) assume (a1_valid_i && a1_tag_i == held_tag_q);

      // a pipeline request is new, a replay, a retry or a decline replay
      if (a1_valid_i) assume (a1_tag_i.kind inside {PK_NEW, PK_REPLAY, PK_RETRY, PK_DECLINE});

      // a replay comes once per hand-over, for the line of the entry it names
      if (a1_valid_i && a1_tag_i.kind == PK_REPLAY) begin
        assume (is_htid(a1_tag_i.htid));
        assume (life_q[a1_tag_i.htid] == HANDOFF && !inflight_q[a1_tag_i.htid]);
        assume (a1_tag_i.line == line_q[a1_tag_i.htid]);
      end

      // a retry comes once per park, for the line of the parked tracker
      if (a1_valid_i && a1_tag_i.kind == PK_RETRY) begin
        assume (is_tracker(a1_tag_i.htid));
        assume (life_q[a1_tag_i.htid] == PARKED && !inflight_q[a1_tag_i.htid]);
        assume (a1_tag_i.line == line_q[a1_tag_i.htid]);
      end

      // a decline replay comes from a running tracker for its own line, one at
      // a time, and the tracker waits for its commit before it finishes
      if (a1_valid_i && a1_tag_i.kind == PK_DECLINE) begin
        assume (is_tracker(a1_tag_i.htid));
        assume (life_q[a1_tag_i.htid] == OWN && !inflight_q[a1_tag_i.htid]);
        assume (a1_tag_i.line == line_q[a1_tag_i.htid]);
        assume (!finish_i[a1_tag_i.htid]);
      end
      for (int h = 0; h < HTIDS; h++) begin
        if (life_q[h] == OWN && inflight_q[h]) assume (!finish_i[h]);
      end

      // F1 brings the payload of its tag, with an opcode of its requester
      assume (f1_req_i.line == f1_line_q);
      if (f1_kind_q == PK_DECLINE) assume (is_stash(f1_req_i.op));
      if (f1_req_i.io) begin
        assume (f1_req_i.op inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                                    REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH});
      end else begin
        assume (f1_req_i.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE,
                                    REQ_WRITE_BACK, REQ_EVICT, REQ_ATOMIC,
                                    REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE});
      end

      // the pool reserves an idle tracker for every new request it lets in
      if (take_alloc) assume (is_tracker(alloc_htid_i) && life_q[alloc_htid_i] == IDLE);

      // the pool offers another idle tracker for a handover
      if (handover_ok_i) begin
        assume (is_tracker(handover_htid_i) && life_q[handover_htid_i] == IDLE);
        assume (handover_htid_i != alloc_htid_i);
      end

      // the BI engine offers only a free entry
      if (bi_free_ok_i) begin
        assume (is_htid(bi_free_id_i) && !is_tracker(bi_free_id_i));
        assume (life_q[bi_free_id_i] == IDLE);
      end
    end
  end

`ifdef FREE_ROWS
  // FILTER ROWS
  // The banks and the write queue are cut out, and their rows come from the
  // prover. A row that F2 keeps, because no commit to its set was in flight,
  // is the last row committed to its set. A set that has not seen a commit
  // starts with any row that holds each tag once and no error.
  rb_frow_t [FILTER_SETS-1:0] newest_q;
  logic     [FILTER_SETS-1:0] written_q;
  logic                       kept;
  logic     [      SET_W-1:0] kept_set;

  assign kept     = u_filter.f2_valid_q && !u_filter.f2_same_f5_q && !u_filter.f2_same_hist_q;
  assign kept_set = u_filter.f2_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (kept) written_q[kept_set] <= 1'b1;
      if (commit_valid) written_q[commit.set] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept && !written_q[kept_set]) newest_q[kept_set] <= u_filter.f2_decoded;
    if (commit_valid) newest_q[commit.set] <= u_filter.u_commit.f5_row_q;
  end

  always_comb begin
    if (rst_ni && kept) begin
      assume (u_filter.f2_single == '0 && u_filter.f2_double == '0);
      if (written_q[kept_set]) begin
        assume (u_filter.f2_decoded == newest_q[kept_set]);
      end else begin
        for (int w = 0; w < FILTER_WAYS; w++) begin
          for (int v = w + 1; v < FILTER_WAYS; v++) begin
            if (u_filter.f2_decoded[w].state != FS_I && u_filter.f2_decoded[v].state != FS_I) begin
              assume (u_filter.f2_decoded[v].tag != u_filter.f2_decoded[w].tag);
            end
          end
        end
      end
    end
  end

`endif
  // PROPERTIES
  logic [HTIDS-1:0] holds_victim;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      holds_victim[h] = holding(life_q[h]) && line_q[h] == commit.victim_line;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // at most one owner per line, trackers and BI entries together
      for (int h = 0; h < HTIDS; h++) begin
        for (int g = h + 1; g < HTIDS; g++) begin
          if (owner_valid[h] && owner_valid[g]) assert (owner_line[h] != owner_line[g]);
        end
      end

      // a commit names an entry that expects it, and a new request takes
      // over only a line that no entry owns
      if (take_over) begin
        assert (is_tracker(commit_owner));
        if (commit.kind == PK_NEW) begin
          for (int h = 0; h < HTIDS; h++) begin
            if (owner_valid[h]) assert (owner_line[h] != commit.req.line);
          end
        end
        case (commit.kind)
          PK_NEW:   assert (life_q[commit_owner] == TAKEN);
          PK_RETRY: assert (commit_owner == commit.htid && life_q[commit_owner] == PARKED);
          PK_DECLINE: begin
            assert (commit.action == ACT_START);
            assert (commit_owner == commit.htid && life_q[commit_owner] == OWN);
          end
          default: begin
            if (is_tracker(commit.htid)) begin
              assert (commit_owner == commit.htid && life_q[commit_owner] == HANDOFF);
            end else begin
              assert (life_q[commit.htid] == HANDOFF);
              assert (commit_owner == handover_q[commit.htid]);
              assert (life_q[commit_owner] == RESERVED);
            end
          end
        endcase
      end

      // a LINK joins the list of an entry that still holds the line
      if (link) begin
        assert (is_htid(commit.htid));
        assert (holding(life_q[commit.htid]));
        assert (line_q[commit.htid] == commit.req.line);
      end

      // a victim goes to the BI entry taken for it, and no entry holds its line
      if (victim) begin
        assert (is_htid(commit.victim_bi) && !is_tracker(commit.victim_bi));
        assert (life_q[commit.victim_bi] == TAKEN);
        assert (is_tracker(commit.handover_htid));
        assert (life_q[commit.handover_htid] == TAKEN);
        assert (holds_victim == '0);
        assert (!commit.victim_from_valid);
      end
    end
  end

  // COVERS
  // Two requests to one line back to back, a LINK that catches a draining
  // owner, a LINK in the cycle its owner finishes, a decline replay and,
  // with free rows, a request that links to a victim chosen a cycle before
  // and a victim chosen in the set where a tracker has just pinned a way.
  logic              start_q;
  logic              pinned_start_q;
  logic              victim_q;
  logic [LINE_W-1:0] start_line_q;
  logic [ SET_W-1:0] start_set_q;
  logic [HTID_W-1:0] victim_bi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q        <= 1'b0;
      pinned_start_q <= 1'b0;
      victim_q       <= 1'b0;
    end else begin
      start_q        <= take_over && commit.kind == PK_NEW;
      pinned_start_q <= take_over && commit.action == ACT_START && commit_pin;
      victim_q       <= victim;
    end
  end

  always_ff @(posedge clk_i) begin
    start_line_q <= commit.req.line;
    start_set_q  <= commit.set;
    victim_bi_q  <= commit.victim_bi;
  end

  always_comb begin
    if (rst_ni) begin
      cover (link && start_q && commit.req.line == start_line_q);
      cover (link && life_q[commit.htid] == DRAIN);
      cover (link && life_q[commit.htid] == OWN && finish_i[commit.htid]);
      cover (take_over && commit.kind == PK_DECLINE);
`ifdef FREE_ROWS
      cover (link && victim_q && commit.htid == victim_bi_q);
      cover (victim && pinned_start_q && commit.set == start_set_q);
`endif
    end
  end

endmodule
