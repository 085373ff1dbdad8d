// Cover points of placed stashes, the partition check and the decline replay.
`include "rb_assert.svh"

module rb_cover_stash_filter
  import rb_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    // F4 decision
    input logic                         f4_valid,
    input logic          [F4_CASES-1:0] f4_case,
    input logic          [F4_CASES-1:0] case_hit,
    input rb_fentry_t    [F4_CASES-1:0] case_hit_entry,
    input rb_pipe_kind_e                f4_kind,
    input rb_req_t                      f4_req,
    input logic          [  AGENTS-1:0] f4_target,
    input logic          [  AGENTS-1:0] f4_requester,
    input rb_action_e                   action,
    input rb_plan_t                     plan,
    input logic                         pin,
    input rb_fentry_t                   pin_entry,
    input logic          [  PART_W-1:0] f3_req_part,
    input logic          [  PART_W-1:0] f3_tgt_part,
    // F5 commit
    input logic                         commit_valid,
    input rb_commit_t                   commit
);

  // STATE AT THE DECISION
  logic       hit;
  rb_fstate_e state;
  logic       held;
  logic       stash;
  logic       decided;
  logic       declined;
  logic       owner_only;

  always_comb begin
    hit   = case_hit[F4_CASE_NONE];
    state = case_hit_entry[F4_CASE_NONE].state;
    held  = |(case_hit_entry[F4_CASE_NONE].sharers & f4_target);
    for (int c = 1; c < F4_CASES; c++) begin
      if (f4_case[c]) begin
        hit   = case_hit[c];
        state = case_hit_entry[c].state;
        held  = |(case_hit_entry[c].sharers & f4_target);
      end
    end
    if (!hit) begin
      state = FS_I;
      held  = 1'b0;
    end
  end

  // partitions as the decision read them a cycle earlier
  logic [PART_W-1:0] f4_req_part_q;
  logic [PART_W-1:0] f4_tgt_part_q;

  always_ff @(posedge clk_i) begin
    f4_req_part_q <= f3_req_part;
    f4_tgt_part_q <= f3_tgt_part;
  end

  assign stash    = is_stash(f4_req.op);
  assign decided  = f4_valid && action == ACT_START && stash && f4_kind != PK_DECLINE;
  assign declined = f4_valid && f4_kind == PK_DECLINE;

  // A decline after a StashOnceShared from U(P) leaves O(P){P}.
  assign owner_only = pin_entry.state == FS_O && $onehot(pin_entry.sharers);

  `define RB_PLACED(op_name, state_name) \
    (decided && plan.stash && f4_req.op == op_name && state == state_name)

  // PLACED ROWS
  `RB_COVER(StashOnceSharedOnI, `RB_PLACED(REQ_STASH_ONCE_SHARED, FS_I))
  `RB_COVER(StashOnceSharedOnS, `RB_PLACED(REQ_STASH_ONCE_SHARED, FS_S))
  `RB_COVER(StashOnceSharedOnO, `RB_PLACED(REQ_STASH_ONCE_SHARED, FS_O))
  `RB_COVER(StashOnceSharedOnU, `RB_PLACED(REQ_STASH_ONCE_SHARED, FS_U))
  `RB_COVER(StashOnceUniqueOnI, `RB_PLACED(REQ_STASH_ONCE_UNIQUE, FS_I))
  `RB_COVER(StashOnceUniqueOnS, `RB_PLACED(REQ_STASH_ONCE_UNIQUE, FS_S))
  `RB_COVER(StashOnceUniqueOnO, `RB_PLACED(REQ_STASH_ONCE_UNIQUE, FS_O))
  `RB_COVER(StashOnceUniqueOnU, `RB_PLACED(REQ_STASH_ONCE_UNIQUE, FS_U))
  `RB_COVER(WriteUniqueFullStashOnI, `RB_PLACED(REQ_WRITE_UNIQUE_FULL_STASH, FS_I))
  `RB_COVER(WriteUniqueFullStashOnS, `RB_PLACED(REQ_WRITE_UNIQUE_FULL_STASH, FS_S))
  `RB_COVER(WriteUniqueFullStashOnO, `RB_PLACED(REQ_WRITE_UNIQUE_FULL_STASH, FS_O))
  `RB_COVER(WriteUniqueFullStashOnU, `RB_PLACED(REQ_WRITE_UNIQUE_FULL_STASH, FS_U))
  `RB_COVER(WriteUniquePtlStashOnI, `RB_PLACED(REQ_WRITE_UNIQUE_PTL_STASH, FS_I))
  `RB_COVER(WriteUniquePtlStashOnS, `RB_PLACED(REQ_WRITE_UNIQUE_PTL_STASH, FS_S))
  `RB_COVER(WriteUniquePtlStashOnO, `RB_PLACED(REQ_WRITE_UNIQUE_PTL_STASH, FS_O))
  `RB_COVER(WriteUniquePtlStashOnU, `RB_PLACED(REQ_WRITE_UNIQUE_PTL_STASH, FS_U))

  `undef RB_PLACED

  // The forward of a StashOnceShared may come from the requester itself.
  `RB_COVER(StashForwardFromRequester,
            decided && plan.stash && plan.stash_fwd && f4_requester[plan.stash_fwd_agent])
  `RB_COVER(WriteStashSnoopsTarget, decided && plan.stash && is_write_stash(f4_req.op) && held)
  `RB_COVER(StashAcrossPartitions, decided && plan.stash && f4_req_part_q != f4_tgt_part_q)

  // DECLINE REPLAY
  `RB_COVER(DeclineOnU, declined && hit && state == FS_U)
  `RB_COVER(DeclineOnS, declined && hit && state == FS_S)
  `RB_COVER(DeclineOnO, declined && hit && state == FS_O)
  `RB_COVER(DeclineMissed, declined && !hit)
  `RB_COVER(DeclineFreesWay, declined && pin && pin_entry.state == FS_I)
  `RB_COVER(DeclineKeepsOwner, declined && pin && state == FS_O && owner_only)
  `RB_COVER(DeclineOfWriteStash, declined && is_write_stash(f4_req.op))
  `RB_COVER(DeclineOneAheadOnLine, declined && f4_case[F4_CASE_LINE])
  `RB_COVER(DeclineCommitted, commit_valid && commit.kind == PK_DECLINE)

endmodule

bind rb_filter_commit rb_cover_stash_filter u_cover_stash_filter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .f4_valid      (f4_valid_q),
    .f4_case       (f4_case),
    .case_hit      (case_hit),
    .case_hit_entry(case_hit_entry),
    .f4_kind       (f4_tag_q.kind),
    .f4_req        (f4_req_q),
    .f4_target     (f4_target_q),
    .f4_requester  (f4_requester_q),
    .action        (decided.action),
    .plan          (decided.plan),
    .pin           (decided.pin),
    .pin_entry     (decided.pin_entry),
    .f3_req_part   (f3_req_part),
    .f3_tgt_part   (f3_tgt_part),
    .commit_valid  (commit_valid_o),
    .commit        (commit_o)
);
