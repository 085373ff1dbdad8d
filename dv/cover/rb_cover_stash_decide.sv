// Cover points of stash drops, each reason alone, in each F4 decision.
`include "rb_assert.svh"

module rb_cover_stash_decide
  import rb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          valid,
    input rb_pipe_kind_e kind,
    input rb_req_op_e    op,
    input logic          hit,
    input logic          held,           // T has its bit in the hit entry
    input logic          stash_self,
    input logic          stash_part_ok,
    input logic          free_found,
    input rb_action_e    action,
    input rb_plan_t      plan
);

  logic stash;
  logic dropped;

  assign stash   = is_stash(op);
  assign dropped = valid && action == ACT_START && stash && kind != PK_DECLINE && !plan.stash;

  // DROP REASONS ALONE
  // A miss is never held, so a drop on a miss that passes the other checks
  // comes from the full set.
  `RB_COVER(DropTargetHolds, dropped && held && !stash_self && stash_part_ok)
  `RB_COVER(DropTargetIsRequester,
            dropped && stash_self && !held && stash_part_ok && (hit || free_found))
  `RB_COVER(DropFullSet, dropped && !hit && !free_found && !stash_self && stash_part_ok)
  `RB_COVER(DropPartition, dropped && !stash_part_ok && !stash_self && !held && (hit || free_found))
  `RB_COVER(DroppedWriteStashRunsPlain, dropped && is_write_stash(op))

endmodule

bind rb_filter_decide rb_cover_stash_decide u_cover_stash_decide (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid        (valid_i),
    .kind         (kind_i),
    .op           (op_i),
    .hit          (hit_i),
    .held         (target_bit),
    .stash_self   (stash_self_i),
    .stash_part_ok(stash_part_ok_i),
    .free_found   (free_found),
    .action       (action_o),
    .plan         (plan_o)
);
