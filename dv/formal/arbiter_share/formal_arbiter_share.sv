// Proof harness: a waiting partition is granted within the weighted round robin's bound.

module formal_arbiter_share
  import rb_pkg::*;
#(
    localparam int WEIGHT_W = 8
) (
    input logic clk_i,

    // FREE INPUTS
    input logic                                hold_i,
    input logic                                skip_grant_i,
    input logic                                can_reserve_i,
    input logic          [    PARTITIONS-1:0]  park_full_i,
    input logic          [    PARTITIONS-1:0]  bw_wait_i,
    input logic          [    PARTITIONS-1:0]  queue_nonempty_i,
    input logic          [    PARTITIONS-1:0][ENTRY_W-1:0] queue_head_i,
    input logic                                replay_valid_i,
    input rb_pipe_kind_e                       replay_kind_i,
    input logic          [       ENTRY_W-1:0]  replay_entry_i,
    input logic          [        HTID_W-1:0]  replay_htid_i,
    input logic          [        LINE_W-1:0]  lookup_line_i,
    input logic          [        PART_W-1:0]  lookup_part_i,
    input rb_req_t                             retry_rd_req_i,
    input logic [PART_W-1:0]                 retry_rd_part_i,
    input rb_req_t                             payload_rdata_i,
    input logic                                scrub_owed_i,
    input logic                                scrub_forced_i,
    input logic          [         SET_W-1:0]  scrub_set_i
);

  // RESET
  // Reset is held in the first cycle only.
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  // WEIGHTS AND WATCHED PARTITION
  // These registers are not reset and only hold, so the prover picks their
  // values. Weights are constant over a run, and any partition may be watched.
  logic [PARTITIONS-1:0][WEIGHT_W-1:0] weight;
  logic [    PART_W-1:0]               watched;

  always_ff @(posedge clk_i) begin
    weight  <= weight;
    watched <= watched;
  end

  // DESIGN
  logic              queue_pop;
  logic [PART_W-1:0] queue_pop_part;

  rb_arbiter u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold_i),
      .can_reserve_i   (can_reserve_i),
      .reserve_o       (),
      .park_full_i     (park_full_i),
      .part_weight_i   (weight),
      .bw_wait_i       (bw_wait_i),
      .skip_grant_i    (skip_grant_i),
      .scrub_owed_i    (scrub_owed_i),
      .scrub_forced_i  (scrub_forced_i),
      .scrub_set_i     (scrub_set_i),
      .scrub_issue_o   (),
      .queue_nonempty_i(queue_nonempty_i),
      .queue_head_i    (queue_head_i),
      .queue_pop_o     (queue_pop),
      .queue_pop_part_o(queue_pop_part),
      .replay_valid_i  (replay_valid_i),
      .replay_kind_i   (replay_kind_i),
      .replay_entry_i  (replay_entry_i),
      .replay_htid_i   (replay_htid_i),
      .replay_pop_o    (),
      .lookup_entry_o  (),
      .lookup_line_i   (lookup_line_i),
      .lookup_part_i   (lookup_part_i),
      .retry_rd_htid_o (),
      .retry_rd_req_i  (retry_rd_req_i),
      .retry_rd_part_i (retry_rd_part_i),
      .payload_re_o    (),
      .payload_raddr_o (),
      .payload_rdata_i (payload_rdata_i),
      .a1_valid_o      (),
      .a1_tag_o        (),
      .f1_req_o        ()
  );

  `include "skip_spacing.svh"

  // SHARES
  // A weight of zero counts as one.
  logic [PARTITIONS-1:0][WEIGHT_W-1:0] share;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      share[p] = (weight[p] == '0) ? WEIGHT_W'(1) : weight[p];
    end
  end

  // GRANTS DURING A WAIT
  // Grants to each partition while the watched one stays eligible. The count
  // starts again when it leaves eligibility or is served. A set wait flag
  // takes the partition out of eligibility as a full park queue does.
  logic                                waiting;
  logic                                served;
  logic [PARTITIONS-1:0][WEIGHT_W:0]   taken_q;

  assign waiting = queue_nonempty_i[watched] && !park_full_i[watched] && !bw_wait_i[watched];
  assign served  = queue_pop && (queue_pop_part == watched);

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PARTITIONS; p++) begin
      if (!rst_ni || !waiting || served) begin
        taken_q[p] <= '0;
      end else if (queue_pop && (queue_pop_part == PART_W'(p))) begin
        taken_q[p] <= taken_q[p] + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Every other partition takes at most its share before the watched one is
  // served, so the wait is below the sum of the other shares. The turn's own
  // grants and the partitions still ahead of the turn are the strengthening
  // terms.
  logic [PART_W-1:0] turn;
  logic [PART_W-1:0] distance;

  assign turn = u_arbiter.turn_q;
  assign distance = watched - turn;

  always_comb begin
    if (rst_ni) begin
      assert (u_arbiter.turn_onehot_q == (PARTITIONS'(1) << turn));
      for (int p = 0; p < PARTITIONS; p++) begin
        assert (u_arbiter.after_turn_q[p] ==
            ((turn == PART_W'(PARTITIONS - 1)) || (PART_W'(p) > turn)));
      end
      assert (u_arbiter.left_q < share[turn]);
      for (int p = 0; p < PARTITIONS; p++) begin
        logic [PART_W-1:0] offset;
        offset = PART_W'(p) - turn;
        if (PART_W'(p) != watched) begin
          assert (taken_q[p] <= (WEIGHT_W + 1)'(share[p]));
          if (offset == '0) begin
            assert (taken_q[p] + (WEIGHT_W + 1)'(u_arbiter.left_q) <= (WEIGHT_W + 1)'(share[p]));
          end else if ((distance == '0) || (offset < distance)) begin
            assert (taken_q[p] == '0);
          end
        end
      end
    end
  end

endmodule
