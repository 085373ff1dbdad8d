// F4 and F5 of the snoop filter: last same-set forwarding, the decision, commit and encode.

`include "rb_assert.svh"

module rb_filter_commit
  import rb_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // F3 request
    input  logic                                           f3_valid_i,
    input  rb_pipe_tag_t                                   f3_tag_i,
    input  rb_req_t                                        f3_req_i,
    input  rb_frow_t                                       f3_row_i,
    input  rb_filter_owner_t                               f3_owner_i,
    input  logic             [FILTER_WAYS-1:0]             f3_busy_i,
    input  logic             [FILTER_WAYS-1:0]             f3_valid_ways_i,
    input  logic                                           f3_hit_i,
    input  logic             [      WAY_W-1:0]             f3_hit_way_i,
    input  rb_filter_ecc_t                                 f3_ecc_i,
    input  logic                                           f3_gift_valid_i,
    input  logic             [      WAY_W-1:0]             f3_gift_way_i,
    input  logic             [     HTID_W-1:0]             f3_gift_from_i,
    input  logic             [     LINE_W-1:0]             f3_gift_line_i,
    input  logic             [FILTER_WAYS-1:0]             f3_owner_pinned_i,   // for checks only
    // stash partition check
    input  logic             [     AGENTS-1:0][PART_W-1:0] agent_part_i,
    input  logic             [   IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input  logic             [ PARTITIONS-1:0]             stash_cross_i,
    // tracker pool
    input  logic             [     HTID_W-1:0]             alloc_htid_i,
    input  logic                                           handover_ok_i,
    input  logic             [     HTID_W-1:0]             handover_htid_i,
    output logic                                           take_alloc_o,
    output logic                                           take_handover_o,
    output logic                                           drop_reservation_o,
    // BI table
    input  logic                                           bi_free_ok_i,
    input  logic             [     HTID_W-1:0]             bi_free_id_i,
    output logic                                           take_bi_o,
    // F4 and F5 as the older stages see them
    output logic                                           f4_write_o,
    output logic             [     LINE_W-1:0]             f4_line_o,
    output logic                                           f5_write_o,
    output rb_frow_t                                       f5_row_o,
    output logic             [     FROW_W-1:0]             f5_code_o,
    output rb_filter_fwd_t                                 f5_fwd_o,
    // commit
    output logic                                           commit_valid_o,
    output rb_commit_t                                     commit_o,
    // errors
    output logic                                           err_valid_o,
    output rb_err_t                                        err_o,
    // a scrub invalidated an uncorrectable way
    output logic                                           scrub_free_valid_o,
    output logic             [      SET_W-1:0]             scrub_free_set_o
);

  // STAGE STATE
  // A request sets f4_valid_q and a scrub f4_scrub_q. Only a request decides
  // and commits, and a scrub writes its row only when it logs.
  logic                       f4_valid_q;
  logic                       f4_scrub_q;
  logic                       f4_write;
  logic                       f5_valid_q;
  logic                       f5_write_q;
  logic                       f5_scrub_q;
  rb_pipe_tag_t               f4_tag_q;
  rb_req_t                    f4_req_q;
  rb_commit_t                 f5_commit_q;
  rb_frow_t                   f5_row_q;
  rb_filter_fwd_t             f5_fwd_q;
  logic                       f5_victim_from_q;
  rb_fentry_t                 f5_pin_entry_q;  // entry in the pinned way, f5_row_q[f5_fwd_q.way]
  logic                       f5_ecc_valid_q;
  logic                       f5_ecc_fatal_q;
  logic           [WAY_W-1:0] f5_ecc_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_valid_q <= 1'b0;
      f4_scrub_q <= 1'b0;
      f5_valid_q <= 1'b0;
      f5_write_q <= 1'b0;
      f5_scrub_q <= 1'b0;
    end else begin
      f4_valid_q <= f3_valid_i && (f3_tag_i.kind != PK_SCRUB);
      f4_scrub_q <= f3_valid_i && (f3_tag_i.kind == PK_SCRUB);
      f5_valid_q <= f4_valid_q;
      f5_write_q <= f4_write;
      f5_scrub_q <= f4_scrub_q;
    end
  end

  assign f4_write_o = f4_write;
  assign f4_line_o  = f4_tag_q.line;

  // F3: COMPARE WITH F4
  logic              f3_same_f4;
  logic              f3_line_f4;
  logic              f3_gift_line_f4;
  logic              f4_gift_valid_q;
  logic [LINE_W-1:0] f4_gift_line_q;

  // A scrub has no line, so the line case never applies to it.
  assign f3_same_f4 = f4_write && (set_of(f4_tag_q.line) == set_of(f3_tag_i.line));
  assign f3_line_f4 = f4_valid_q && (f3_tag_i.kind != PK_SCRUB) && (f4_tag_q.line == f3_tag_i.line);
  assign f3_gift_line_f4 = f4_valid_q && f4_gift_valid_q && (f4_gift_line_q == f3_tag_i.line);

  // F4 REGISTERS
  rb_frow_t                           f4_row_q;
  rb_filter_owner_t                   f4_owner_q;
  logic             [FILTER_WAYS-1:0] f4_busy_q;
  rb_filter_ecc_t                     f4_ecc_q;
  logic                               f4_hit_q;
  logic             [      WAY_W-1:0] f4_hit_way_q;
  rb_fentry_t                         f4_hit_entry_q;
  logic             [FILTER_WAYS-1:0] f4_valid_ways_q;
  logic             [      WAY_W-1:0] f4_gift_way_q;
  logic             [     HTID_W-1:0] f4_gift_from_q;
  logic                               f4_same_f5_q;
  logic                               f4_line_f5_q;
  logic                               f4_gift_line_f5_q;
  logic             [     AGENTS-1:0] f4_requester_q;
  logic             [     AGENTS-1:0] f4_above_src_q;
  logic             [     AGENTS-1:0] f4_target_q;
  logic             [     AGENTS-1:0] f4_above_tgt_q;
  logic                               f4_stash_self_q;
  logic                               f4_stash_part_ok_q;

  // The partition map is read a cycle ahead of the decision to keep the two
  // selects and the compare off its path.
  logic             [     PART_W-1:0] f3_req_part;
  logic             [     PART_W-1:0] f3_tgt_part;

  assign f3_req_part = f3_req_i.io ? io_part_i[IO_W'(f3_req_i.src)] : agent_part_i[f3_req_i.src];
  assign f3_tgt_part = agent_part_i[f3_req_i.stash_tgt];

  always_ff @(posedge clk_i) begin
    f4_requester_q <= f3_req_i.io ? '0 : (AGENTS'(1) << f3_req_i.src);
    for (int a = 0; a < AGENTS; a++) begin
      f4_above_src_q[a] <= AGENT_W'(a) > f3_req_i.src;
      f4_above_tgt_q[a] <= AGENT_W'(a) > f3_req_i.stash_tgt;
    end
    f4_target_q        <= AGENTS'(1) << f3_req_i.stash_tgt;
    f4_stash_self_q    <= !f3_req_i.io && (f3_req_i.stash_tgt == f3_req_i.src);
    f4_stash_part_ok_q <= (f3_req_part == f3_tgt_part) || stash_cross_i[f3_req_part];
    f4_tag_q           <= f3_tag_i;
    f4_req_q           <= f3_req_i;
    f4_row_q           <= f3_row_i;
    f4_owner_q         <= f3_owner_i;
    f4_busy_q          <= f3_busy_i;
    f4_ecc_q           <= f3_ecc_i;
    f4_hit_q           <= f3_hit_i;
    f4_hit_way_q       <= f3_hit_way_i;
    f4_hit_entry_q     <= f3_row_i[f3_hit_way_i];
    f4_valid_ways_q    <= f3_valid_ways_i;
    f4_gift_valid_q    <= f3_gift_valid_i;
    f4_gift_way_q      <= f3_gift_way_i;
    f4_gift_from_q     <= f3_gift_from_i;
    f4_gift_line_q     <= f3_gift_line_i;
    f4_same_f5_q       <= f3_same_f4;
    f4_line_f5_q       <= f3_line_f4;
    f4_gift_line_f5_q  <= f3_gift_line_f4;
  end

  // F4: LAST FORWARDING STEP
  // The request one ahead decided in the previous cycle. Its row is the
  // newest, its way is pinned from now on, and a way it evicted is no longer
  // this request's hit. Its pre-decision row equals this request's F3 row.
  // The forwarding flags fan out too widely to sit in front of the decision,
  // so the decision is made once for each case and the flags pick one.
  typedef struct packed {
    rb_action_e        action;
    rb_park_e          park;
    logic [HTID_W-1:0] htid;
    logic              pin;
    rb_fentry_t        pin_entry;
    logic [WAY_W-1:0]  way;
    rb_plan_t          plan;
    rb_frow_t          row;
    logic              victim_valid;
    logic [HTID_W-1:0] victim_bi;
    logic [LINE_W-1:0] victim_line;
    rb_fentry_t        victim_entry;
    logic [HTID_W-1:0] handover;
    logic              victim_from_valid;
    logic [HTID_W-1:0] victim_from;
    logic              take_alloc;
    logic              take_handover;
    logic              take_bi;
    logic              drop;
    logic              rotate;
  } decision_t;

  logic             [F4_CASES-1:0][      WAY_W-1:0] case_hit_way;
  logic             [F4_CASES-1:0]                  case_hit;
  rb_fentry_t       [F4_CASES-1:0]                  case_hit_entry;
  rb_filter_owner_t [F4_CASES-1:0]                  case_owner;
  rb_frow_t         [F4_CASES-1:0]                  case_base_row;
  logic             [F4_CASES-1:0][FILTER_WAYS-1:0] case_eligible;
  decision_t        [F4_CASES-1:0]                  case_decision;
  logic                                             f4_evicted;
  logic             [F4_CASES-1:0]                  f4_case;
  rb_filter_owner_t                                 f4_owner;
  logic                                             f4_hit;
  logic             [   WAY_W-1:0]                  f4_hit_way;
  rb_filter_ecc_t                                   f4_ecc;

  assign f4_evicted = f5_fwd_q.owned.victim_valid && f4_hit_q && (f5_fwd_q.way == f4_hit_way_q);

  // A request for the same line one ahead may have just placed or dropped it.
  // Its entry comes from a register of its own rather than from a way select
  // of f5_row_q, which was too slow in front of the snoop target pick.
  always_comb begin
    case_hit[F4_CASE_NONE]       = f4_hit_q;
    case_hit_way[F4_CASE_NONE]   = f4_hit_way_q;
    case_hit_entry[F4_CASE_NONE] = f4_hit_entry_q;
    case_owner[F4_CASE_NONE]     = f4_owner_q;
    case_base_row[F4_CASE_NONE]  = f4_row_q;
    case_eligible[F4_CASE_NONE]  = ~f4_busy_q;

    case_hit[F4_CASE_SET]        = f4_hit_q && !f4_evicted;
    case_hit_way[F4_CASE_SET]    = f4_hit_way_q;
    case_hit_entry[F4_CASE_SET]  = f4_hit_entry_q;
    case_owner[F4_CASE_SET]      = f4_owner_q;
    if (f4_evicted || (f4_gift_line_f5_q && f5_victim_from_q)) begin
      case_owner[F4_CASE_SET] = '{valid: 1'b1, htid: f5_fwd_q.owned.victim_bi};
    end
    case_base_row[F4_CASE_SET]   = f5_row_q;
    case_eligible[F4_CASE_SET]   = ~(f4_busy_q | way_mask(f5_fwd_q.pin, f5_fwd_q.way));

    case_hit[F4_CASE_LINE]       = f5_fwd_q.pin && (f5_pin_entry_q.state != FS_I);
    case_hit_way[F4_CASE_LINE]   = f5_fwd_q.way;
    case_hit_entry[F4_CASE_LINE] = f5_pin_entry_q;
    case_owner[F4_CASE_LINE]     = '{valid: 1'b1, htid: f5_fwd_q.owned.line_owner};
    case_base_row[F4_CASE_LINE]  = f5_row_q;
    case_eligible[F4_CASE_LINE]  = case_eligible[F4_CASE_SET];
  end

  assign f4_case[F4_CASE_NONE] = !f4_same_f5_q;
  assign f4_case[F4_CASE_SET]  = f4_same_f5_q && !f4_line_f5_q;
  assign f4_case[F4_CASE_LINE] = f4_line_f5_q;

  always_comb begin
    f4_owner   = case_owner[F4_CASE_NONE];
    f4_hit     = case_hit[F4_CASE_NONE];
    f4_hit_way = case_hit_way[F4_CASE_NONE];
    for (int c = 1; c < F4_CASES; c++) begin
      if (f4_case[c]) begin
        f4_owner   = case_owner[c];
        f4_hit     = case_hit[c];
        f4_hit_way = case_hit_way[c];
      end
    end
  end

  always_comb begin
    f4_ecc = f4_ecc_q;
    if (f4_same_f5_q) begin
      f4_ecc.valid = 1'b0;
    end
  end

  // Every request writes its row. A scrub writes only what its own decode
  // corrected, so one that writes nothing forwards nothing.
  assign f4_write = f4_valid_q || (f4_scrub_q && f4_ecc_q.valid && !f4_same_f5_q);

  // F4: DECISION
  logic [WAY_W-1:0] rotate_q;

  for (genvar c = 0; c < F4_CASES; c++) begin : g_decide
    decision_t decision;

    rb_filter_decide u_decide (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .valid_i            (f4_valid_q && f4_case[c]),
        .kind_i             (f4_tag_q.kind),
        .tag_htid_i         (f4_tag_q.htid),
        .op_i               (f4_req_q.op),
        .io_i               (f4_req_q.io),
        .src_i              (f4_req_q.src),
        .requester_i        (f4_requester_q),
        .above_src_i        (f4_above_src_q),
        .stash_tgt_i        (f4_req_q.stash_tgt),
        .target_i           (f4_target_q),
        .above_tgt_i        (f4_above_tgt_q),
        .stash_self_i       (f4_stash_self_q),
        .stash_part_ok_i    (f4_stash_part_ok_q),
        .offset_i           (f4_req_q.offset),
        .atomic_op_i        (f4_req_q.atomic_op),
        .atomic_size_i      (f4_req_q.atomic_size),
        .line_i             (f4_tag_q.line),
        .owner_valid_i      (case_owner[c].valid),
        .owner_htid_i       (case_owner[c].htid),
        .hit_i              (case_hit[c]),
        .hit_way_i          (case_hit_way[c]),
        .hit_entry_i        (case_hit_entry[c]),
        .base_row_i         (case_base_row[c]),
        .eligible_i         (case_eligible[c]),
        .valid_ways_i       (f4_valid_ways_q),
        .rotate_i           (rotate_q),
        .gift_valid_i       (f4_gift_valid_q),
        .gift_way_i         (f4_gift_way_q),
        .gift_from_i        (f4_gift_from_q),
        .gift_line_i        (f4_gift_line_q),
        .alloc_htid_i       (alloc_htid_i),
        .handover_ok_i      (handover_ok_i),
        .handover_htid_i    (handover_htid_i),
        .bi_free_ok_i       (bi_free_ok_i),
        .bi_free_id_i       (bi_free_id_i),
        .action_o           (decision.action),
        .park_o             (decision.park),
        .htid_o             (decision.htid),
        .pin_o              (decision.pin),
        .pin_entry_o        (decision.pin_entry),
        .way_o              (decision.way),
        .plan_o             (decision.plan),
        .row_o              (decision.row),
        .victim_valid_o     (decision.victim_valid),
        .victim_bi_o        (decision.victim_bi),
        .victim_line_o      (decision.victim_line),
        .victim_entry_o     (decision.victim_entry),
        .handover_htid_o    (decision.handover),
        .victim_from_valid_o(decision.victim_from_valid),
        .victim_from_htid_o (decision.victim_from),
        .take_alloc_o       (decision.take_alloc),
        .take_handover_o    (decision.take_handover),
        .take_bi_o          (decision.take_bi),
        .drop_reservation_o (decision.drop),
        .rotate_o           (decision.rotate)
    );

    assign case_decision[c] = decision;
  end

  decision_t decided;

  always_comb begin
    decided = case_decision[F4_CASE_NONE];
    for (int c = 1; c < F4_CASES; c++) begin
      if (f4_case[c]) begin
        decided = case_decision[c];
      end
    end
  end

  assign take_alloc_o = f4_valid_q && decided.take_alloc;
  assign take_handover_o = f4_valid_q && decided.take_handover;
  assign take_bi_o = f4_valid_q && decided.take_bi;
  assign drop_reservation_o = f4_valid_q && decided.drop;

  // BI handover trackers, so that a replay of a BI list head is seen as
  // giving the line to that tracker.
  logic [BI_ENTRIES-1:0][HTID_W-1:0] bi_handover_q;
  logic [HTID_W-1:0] f4_line_owner;
  logic [BI_W-1:0] f4_bi_index;
  logic [BI_W-1:0] f5_bi_index;

  assign f4_bi_index = BI_W'(f4_tag_q.htid - HTID_W'(TRACKERS));
  assign f5_bi_index = BI_W'(f5_commit_q.victim_bi - HTID_W'(TRACKERS));
  assign f4_line_owner = (f4_tag_q.kind == PK_REPLAY && !is_tracker(
      f4_tag_q.htid
  )) ? bi_handover_q[f4_bi_index] : decided.htid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
      bi_handover_q <= '0;
    end else begin
      if (f4_valid_q && decided.rotate) begin
        rotate_q <= decided.way + WAY_W'(1);
      end
      if (f5_valid_q && f5_commit_q.victim_valid) begin
        bi_handover_q[f5_bi_index] <= f5_commit_q.handover_htid;
      end
    end
  end

  // F5 REGISTERS
  always_ff @(posedge clk_i) begin
    f5_commit_q.kind <= f4_tag_q.kind;
    f5_commit_q.action <= decided.action;
    f5_commit_q.park <= decided.park;
    f5_commit_q.htid <= decided.htid;
    f5_commit_q.entry <= f4_tag_q.entry;
    f5_commit_q.partition <= f4_tag_q.partition;
    f5_commit_q.req <= f4_req_q;
    f5_commit_q.set <= set_of(f4_tag_q.line);
    f5_commit_q.way <= decided.way;
    f5_commit_q.plan <= decided.plan;
    f5_commit_q.victim_valid <= decided.victim_valid;
    f5_commit_q.victim_bi <= decided.victim_bi;
    f5_commit_q.victim_line <= decided.victim_line;
    f5_commit_q.victim_entry <= decided.victim_entry;
    f5_commit_q.handover_htid <= decided.handover;
    f5_commit_q.victim_from_valid <= decided.victim_from_valid;
    f5_commit_q.victim_from_htid <= decided.victim_from;
    f5_row_q <= decided.row;
    f5_pin_entry_q <= decided.pin_entry;
    f5_fwd_q <= '{
        owned: '{
            line: f4_tag_q.line,
            line_owner: f4_line_owner,
            victim_valid: decided.victim_valid,
            victim_line: decided.victim_line,
            victim_bi: decided.victim_bi
        },
        pin: decided.pin,
        way: decided.way
    };
    f5_victim_from_q <= decided.victim_from_valid;
    f5_ecc_fatal_q <= f4_ecc.fatal;
    f5_ecc_way_q <= f4_ecc.way;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f5_ecc_valid_q <= 1'b0;
    end else begin
      f5_ecc_valid_q <= f4_write && f4_ecc.valid;
    end
  end

  // F5: ENCODE AND COMMIT

  for (genvar w = 0; w < FILTER_WAYS; w++) begin : g_encode
    rb_secded_enc #(
        .DATA_W(FENTRY_W)
    ) u_enc (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(f5_row_q[w]),
        .code_o(f5_code_o[w*FCODE_W+:FCODE_W])
    );
  end

  assign commit_valid_o = f5_valid_q;
  assign commit_o = f5_commit_q;
  assign f5_write_o = f5_write_q;
  assign err_valid_o = f5_ecc_valid_q;
  assign err_o = '{
          code: f5_ecc_fatal_q ? ERR_ECC_FATAL : ERR_ECC_CORRECTED,
          info: {3'd0, f5_scrub_q, 8'(f5_ecc_way_q), 16'(f5_commit_q.set)}
      };

  assign f5_row_o = f5_row_q;
  assign f5_fwd_o = f5_fwd_q;

  // SCRUB FREE
  logic             scrub_free_valid_q;
  logic [SET_W-1:0] scrub_free_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_free_valid_q <= 1'b0;
      scrub_free_set_q   <= '0;
    end else begin
      scrub_free_valid_q <= f5_scrub_q && f5_ecc_valid_q && f5_ecc_fatal_q;
      scrub_free_set_q   <= f5_commit_q.set;
    end
  end

  assign scrub_free_valid_o = scrub_free_valid_q;
  assign scrub_free_set_o   = scrub_free_set_q;

  // CHECKS
  logic              take_alloc_q;
  logic [HTID_W-1:0] alloc_htid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_alloc_q <= 1'b0;
      alloc_htid_q <= '0;
    end else begin
      take_alloc_q <= take_alloc_o;
      alloc_htid_q <= alloc_htid_i;
    end
  end

  `RB_ASSERT_IMPL(TakeoverOwnsLine, f4_valid_q && f4_tag_q.kind != PK_NEW,
                  f4_owner.valid && f4_owner.htid == f4_tag_q.htid)
  `RB_ASSERT_IMPL(SameLineIsSameSet, f4_valid_q && f4_line_f5_q, f4_same_f5_q)
  `RB_ASSERT_IMPL(GiftLineIsSameSet, f4_valid_q && f4_gift_line_f5_q, f4_same_f5_q)
  `RB_ASSERT_IMPL(RetryNeverHits, f4_valid_q && f4_tag_q.kind == PK_RETRY, !f4_hit)
  `RB_ASSERT_IMPL(FreshAllocId, take_alloc_o && take_alloc_q, alloc_htid_i != alloc_htid_q)
  `RB_ASSERT_IMPL(BiTakenWhenFree, take_bi_o, bi_free_ok_i && !is_tracker(bi_free_id_i))
  `RB_ASSERT_IMPL(HandoverTakenWhenFree, take_handover_o, handover_ok_i)
  `RB_ASSERT_IMPL(HandoverDiffersFromAlloc, take_handover_o && take_alloc_o,
                  handover_htid_i != alloc_htid_i)
`ifndef SYNTHESIS
  // A tracker that has stopped owning its line keeps its pin while it drains,
  // so a new hit may land on that way. Only a way pinned by an owner is wrong.
  // The pins are seen in F2 and the hit here in F4.
  logic [FILTER_WAYS-1:0] f4_owner_pinned_q;

  always_ff @(posedge clk_i) begin
    f4_owner_pinned_q <= f3_owner_pinned_i;
  end

  `RB_ASSERT_IMPL(NewHitIsNotOwned,
                  f4_valid_q && f4_tag_q.kind == PK_NEW && !f4_owner.valid && f4_hit,
                  !f4_owner_pinned_q[f4_hit_way])
`endif
  `RB_ASSERT_IMPL(
      ScrubTakesNothing, f4_scrub_q,
      !take_alloc_o && !take_handover_o && !take_bi_o && !drop_reservation_o && !decided.rotate)
  `RB_ASSERT_IMPL(ScrubNeverCommits, f5_scrub_q, !commit_valid_o)
  `RB_ASSERT_IMPL(ScrubKeepsItsRow, f4_scrub_q && f4_write, decided.row == f4_row_q)
  `RB_ASSERT_IMPL(ScrubWritesOwnError, f5_write_q && f5_scrub_q, f5_ecc_valid_q)
  `RB_ASSERT_IMPL(LogWritesRow, f5_ecc_valid_q, f5_write_q)
  `RB_ASSERT_NEXT(ScrubFreeAfterWrite, !(f5_scrub_q && f5_ecc_valid_q && f5_ecc_fatal_q),
                  !scrub_free_valid_o)
  `RB_ASSERT_KNOWN(CommitValidKnown, commit_valid_o)
  `RB_ASSERT_IMPL(CommitKnown, commit_valid_o, !$isunknown(commit_o))
  `RB_COVER(ParkWay, commit_valid_o && commit_o.park == PARK_WAY)
  `RB_COVER(ParkBi, commit_valid_o && commit_o.park == PARK_BI)
  `RB_COVER(GiftTaken, commit_valid_o && commit_o.victim_from_valid)
  `RB_COVER(FatalError, err_valid_o && err_o.code == ERR_ECC_FATAL)

endmodule
