// Cover points of the filter decision, its forwarding paths and parked requests.
`include "rb_assert.svh"

module rb_cover_filter
  import rb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    // F4 decision
    input logic                      f4_valid,
    input logic       [F4_CASES-1:0] f4_case,
    input logic       [F4_CASES-1:0] case_hit,
    input rb_fentry_t [F4_CASES-1:0] case_hit_entry,
    input logic                      f4_evicted,
    input rb_req_t                   f4_req,
    input rb_action_e                action,
    input rb_plan_t                  plan,
    // F5 commit and errors
    input logic                      commit_valid,
    input rb_commit_t                commit,
    input logic                      ecc_valid,
    input logic                      ecc_fatal,
    // scrubs
    input logic                      scrub_f4,
    input logic                      scrub_f4_forwarded,
    input logic                      scrub_logged
);

  // STATE AT THE DECISION
  logic       hit;
  rb_fstate_e state;
  logic       decided;

  always_comb begin
    hit   = case_hit[F4_CASE_NONE];
    state = case_hit_entry[F4_CASE_NONE].state;
    for (int c = 1; c < F4_CASES; c++) begin
      if (f4_case[c]) begin
        hit   = case_hit[c];
        state = case_hit_entry[c].state;
      end
    end
    if (!hit) begin
      state = FS_I;
    end
  end

  assign decided = f4_valid && action == ACT_START && plan.txn != TXN_ERROR;

  `define RB_DECIDED(op_name, state_name) (decided && f4_req.op == op_name && state == state_name)

  // REQUEST AGAINST ENTRY
  // WriteBack against S has no point because it cannot happen. A writer in M,
  // O or E owns a U or O entry until a snoop takes its bit, which leaves U, O
  // or I.
  `RB_COVER(ReadSharedOnI, `RB_DECIDED(REQ_READ_SHARED, FS_I))
  `RB_COVER(ReadSharedOnS, `RB_DECIDED(REQ_READ_SHARED, FS_S))
  `RB_COVER(ReadSharedOnO, `RB_DECIDED(REQ_READ_SHARED, FS_O))
  `RB_COVER(ReadSharedOnU, `RB_DECIDED(REQ_READ_SHARED, FS_U))
  `RB_COVER(ReadUniqueOnI, `RB_DECIDED(REQ_READ_UNIQUE, FS_I))
  `RB_COVER(ReadUniqueOnS, `RB_DECIDED(REQ_READ_UNIQUE, FS_S))
  `RB_COVER(ReadUniqueOnO, `RB_DECIDED(REQ_READ_UNIQUE, FS_O))
  `RB_COVER(ReadUniqueOnU, `RB_DECIDED(REQ_READ_UNIQUE, FS_U))
  `RB_COVER(CleanUniqueOnI, `RB_DECIDED(REQ_CLEAN_UNIQUE, FS_I))
  `RB_COVER(CleanUniqueOnS, `RB_DECIDED(REQ_CLEAN_UNIQUE, FS_S))
  `RB_COVER(CleanUniqueOnO, `RB_DECIDED(REQ_CLEAN_UNIQUE, FS_O))
  `RB_COVER(CleanUniqueOnU, `RB_DECIDED(REQ_CLEAN_UNIQUE, FS_U))
  `RB_COVER(WriteBackOnI, `RB_DECIDED(REQ_WRITE_BACK, FS_I))
  `RB_COVER(WriteBackOnO, `RB_DECIDED(REQ_WRITE_BACK, FS_O))
  `RB_COVER(WriteBackOnU, `RB_DECIDED(REQ_WRITE_BACK, FS_U))
  `RB_COVER(EvictOnI, `RB_DECIDED(REQ_EVICT, FS_I))
  `RB_COVER(EvictOnS, `RB_DECIDED(REQ_EVICT, FS_S))
  `RB_COVER(EvictOnO, `RB_DECIDED(REQ_EVICT, FS_O))
  `RB_COVER(EvictOnU, `RB_DECIDED(REQ_EVICT, FS_U))
  `RB_COVER(AtomicOnI, `RB_DECIDED(REQ_ATOMIC, FS_I))
  `RB_COVER(AtomicOnS, `RB_DECIDED(REQ_ATOMIC, FS_S))
  `RB_COVER(AtomicOnO, `RB_DECIDED(REQ_ATOMIC, FS_O))
  `RB_COVER(AtomicOnU, `RB_DECIDED(REQ_ATOMIC, FS_U))
  `RB_COVER(ReadOnceOnI, `RB_DECIDED(REQ_READ_ONCE, FS_I))
  `RB_COVER(ReadOnceOnS, `RB_DECIDED(REQ_READ_ONCE, FS_S))
  `RB_COVER(ReadOnceOnO, `RB_DECIDED(REQ_READ_ONCE, FS_O))
  `RB_COVER(ReadOnceOnU, `RB_DECIDED(REQ_READ_ONCE, FS_U))
  `RB_COVER(WriteUniqueFullOnI, `RB_DECIDED(REQ_WRITE_UNIQUE_FULL, FS_I))
  `RB_COVER(WriteUniqueFullOnS, `RB_DECIDED(REQ_WRITE_UNIQUE_FULL, FS_S))
  `RB_COVER(WriteUniqueFullOnO, `RB_DECIDED(REQ_WRITE_UNIQUE_FULL, FS_O))
  `RB_COVER(WriteUniqueFullOnU, `RB_DECIDED(REQ_WRITE_UNIQUE_FULL, FS_U))
  `RB_COVER(WriteUniquePtlOnI, `RB_DECIDED(REQ_WRITE_UNIQUE_PTL, FS_I))
  `RB_COVER(WriteUniquePtlOnS, `RB_DECIDED(REQ_WRITE_UNIQUE_PTL, FS_S))
  `RB_COVER(WriteUniquePtlOnO, `RB_DECIDED(REQ_WRITE_UNIQUE_PTL, FS_O))
  `RB_COVER(WriteUniquePtlOnU, `RB_DECIDED(REQ_WRITE_UNIQUE_PTL, FS_U))

  `undef RB_DECIDED

  // COPIES LOST IN FLIGHT
  // The requester's bit is gone only because an earlier snoop removed it.
  `RB_COVER(WriteBackAfterCopySnoopedAway, decided && f4_req.op == REQ_WRITE_BACK && !plan.req_bit)
  `RB_COVER(UpgradeServedAsReadUnique, decided && f4_req.op == REQ_CLEAN_UNIQUE && !plan.req_bit)

  // FORWARDING BETWEEN STAGES
  `RB_COVER(SameSetOneAhead, f4_valid && f4_case[F4_CASE_SET])
  `RB_COVER(SameLineOneAhead, f4_valid && f4_case[F4_CASE_LINE])
  `RB_COVER(HitWayEvictedOneAhead, f4_valid && f4_case[F4_CASE_SET] && f4_evicted)

  // ECC
  // The request behind the one that corrected the row decides on the
  // forwarded row, and the row is rewritten twice in a row.
  `RB_COVER(CorrectedErrorUnderSameSetUpdate,
            ecc_valid && !ecc_fatal && f4_valid && !f4_case[F4_CASE_NONE])
  `RB_COVER(UncorrectableError, ecc_valid && ecc_fatal)

  // SCRUBS
  `RB_COVER(ScrubFoundCorrected, scrub_logged && !ecc_fatal)
  `RB_COVER(ScrubFoundFatal, scrub_logged && ecc_fatal)
  `RB_COVER(ScrubDecidedOnForwardedRow, scrub_f4 && scrub_f4_forwarded)

  // FULL SETS
  logic [TRACKERS-1:0] parked_on_set_q;
  logic                commit_tracker;

  assign commit_tracker = commit_valid && is_tracker(commit.htid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_on_set_q <= '0;
    end else if (commit_tracker && commit.action != ACT_LINK) begin
      parked_on_set_q[commit.htid[TRACKER_W-1:0]] <= commit.park == PARK_WAY;
    end
  end

  `RB_COVER(ParkedOnFullSet, commit_valid && commit.action == ACT_PARK && commit.park == PARK_WAY)
  `RB_COVER(
      ParkedOnFullSetWoken,
      commit_tracker && commit.kind == PK_RETRY && commit.action == ACT_START && parked_on_set_q[commit.htid[TRACKER_W-1:0]])
  `RB_COVER(
      WokenWithGiftedWay,
      commit_tracker && commit.kind == PK_RETRY && commit.action == ACT_START && commit.victim_from_valid)
  `RB_COVER(ParkedForBackInvalidation,
            commit_valid && commit.action == ACT_PARK && commit.park == PARK_BI)
  `RB_COVER(VictimBackInvalidated, commit_valid && commit.victim_valid)

endmodule

bind rb_filter_commit rb_cover_filter u_cover_filter (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .f4_valid          (f4_valid_q),
    .f4_case           (f4_case),
    .case_hit          (case_hit),
    .case_hit_entry    (case_hit_entry),
    .f4_evicted        (f4_evicted),
    .f4_req            (f4_req_q),
    .action            (decided.action),
    .plan              (decided.plan),
    .commit_valid      (commit_valid_o),
    .commit            (commit_o),
    .ecc_valid         (err_valid_o),
    .ecc_fatal         (err_o.code == ERR_ECC_FATAL),
    .scrub_f4          (f4_scrub_q),
    .scrub_f4_forwarded(f4_same_f5_q),
    .scrub_logged      (err_valid_o && f5_scrub_q)
);
