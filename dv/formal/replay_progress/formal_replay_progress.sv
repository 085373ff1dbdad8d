// Proof harness: a handed-off pending-list head or a parked retry enters the pipeline within a bound.

module formal_replay_progress
  import rb_pkg::*;
#(
    localparam int WEIGHT_W = 8,
    localparam int QUEUE_BOUND = HTIDS + 2,  // without skipped grants
    // unheld cycles from the hand-off to the grant, skipped grants included
    localparam int BOUND = QUEUE_BOUND + (QUEUE_BOUND + SNOOP_WAIT_LIMIT - 2) / (SNOOP_WAIT_LIMIT - 1),
    localparam int WAIT_W = $clog2(BOUND + 2)
) (
    input logic clk_i,

    // TRACKER SIDE
    input logic              handoff_valid_i,
    input logic [HTID_W-1:0] handoff_htid_i,
    input logic              retry_valid_i,
    input logic [HTID_W-1:0] retry_htid_i,
    input logic              retry_decline_i,

    // NEW TRAFFIC AND PIPELINE
    input logic                                           hold_i,
    input logic                                           skip_grant_i,
    input logic                                           can_reserve_i,
    input logic    [PARTITIONS-1:0]                       park_full_i,
    input logic    [PARTITIONS-1:0]                       bw_wait_i,
    input logic    [PARTITIONS-1:0][WEIGHT_W-1:0]         part_weight_i,
    input logic    [PARTITIONS-1:0]                       queue_nonempty_i,
    input logic    [PARTITIONS-1:0][   ENTRY_W-1:0]       queue_head_i,
    input rb_req_t                                        retry_rd_req_i,
    input logic [PART_W-1:0]                            retry_rd_part_i,

    // SCRUBBER
    input logic                                           scrub_owed_i,
    input logic                                           scrub_forced_i,
    input logic    [SET_W-1:0]                            scrub_set_i
);

  // RESET
  // Reset is held in the first cycle only.
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  // WATCHED OWNER
  // This register is not reset and only holds, so the prover picks it.
  logic [HTID_W-1:0] watched;

  always_ff @(posedge clk_i) watched <= watched;

  // DESIGN
  logic                        handoff_ready;
  logic                        retry_ready;
  logic                        replay_valid;
  rb_pipe_kind_e               replay_kind;
  logic          [ENTRY_W-1:0] replay_entry;
  logic          [ HTID_W-1:0] replay_htid;
  logic                        replay_pop;
  logic                        a1_valid;
  rb_pipe_tag_t                a1_tag;

  // The entry side stays idle, so only the replay queue is live in the buffer.
  rb_req_buffer u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (1'b0),
      .alloc_req_i      ('0),
      .alloc_part_i     ('0),
      .alloc_shared_i   (1'b0),
      .release_valid_o  (),
      .release_shared_o (),
      .release_part_o   (),
      .release_io_o     (),
      .release_src_o    (),
      .queue_nonempty_o (),
      .queue_head_o     (),
      .queue_pop_i      (1'b0),
      .queue_pop_part_i ('0),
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
      .commit_valid_i   (1'b0),
      .commit_i         ('0),
      .list_nonempty_o  (),
      .handoff_valid_i  (handoff_valid_i),
      .handoff_htid_i   (handoff_htid_i),
      .handoff_ready_o  (handoff_ready),
      .retry_valid_i    (retry_valid_i),
      .retry_htid_i     (retry_htid_i),
      .retry_decline_i  (retry_decline_i),
      .retry_ready_o    (retry_ready),
      .list_move_valid_i(1'b0),
      .list_move_from_i ('0),
      .list_move_to_i   ('0)
  );

  rb_arbiter u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold_i),
      .can_reserve_i   (can_reserve_i),
      .reserve_o       (),
      .park_full_i     (park_full_i),
      .part_weight_i   (part_weight_i),
      .bw_wait_i       (bw_wait_i),
      .skip_grant_i    (skip_grant_i),
      .scrub_owed_i    (scrub_owed_i),
      .scrub_forced_i  (scrub_forced_i),
      .scrub_set_i     (scrub_set_i),
      .scrub_issue_o   (),
      .queue_nonempty_i(queue_nonempty_i),
      .queue_head_i    (queue_head_i),
      .queue_pop_o     (),
      .queue_pop_part_o(),
      .replay_valid_i  (replay_valid),
      .replay_kind_i   (replay_kind),
      .replay_entry_i  (replay_entry),
      .replay_htid_i   (replay_htid),
      .replay_pop_o    (replay_pop),
      .lookup_entry_o  (),
      .lookup_line_i   ('0),
      .lookup_part_i   ('0),
      .retry_rd_htid_o (),
      .retry_rd_req_i  (retry_rd_req_i),
      .retry_rd_part_i (retry_rd_part_i),
      .payload_re_o    (),
      .payload_raddr_o (),
      .payload_rdata_i ('0),
      .a1_valid_o      (a1_valid),
      .a1_tag_o        (a1_tag),
      .f1_req_o        ()
  );

  // QUEUED OWNERS
  // An owner has at most one hand-off or retry queued or offered at a time.
  logic [HTIDS-1:0] queued_q;
  logic             handoff_push;
  logic             retry_push;

  assign handoff_push = handoff_valid_i && handoff_ready;
  assign retry_push   = retry_valid_i && retry_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (replay_pop) begin
        queued_q[replay_htid] <= 1'b0;
      end
      if (handoff_push) begin
        queued_q[handoff_htid_i] <= 1'b1;
      end
      if (retry_push) begin
        queued_q[retry_htid_i] <= 1'b1;
      end
    end
  end

  // INTERFACE RULES
  // Offers are held until taken, name an owner that has nothing queued, and
  // never name the same owner on both inputs.
  logic              handoff_held_q;
  logic [HTID_W-1:0] handoff_htid_q;
  logic              retry_held_q;
  logic [HTID_W-1:0] retry_htid_q;
  logic              retry_decline_q;

  always_ff @(posedge clk_i) begin
    handoff_held_q  <= rst_ni && handoff_valid_i && !handoff_ready;
    handoff_htid_q  <= handoff_htid_i;
    retry_held_q    <= rst_ni && retry_valid_i && !retry_ready;
    retry_htid_q    <= retry_htid_i;
    retry_decline_q <= retry_decline_i;
  end

  always_comb begin
    assume (watched < HTID_W'(HTIDS));
    if (!rst_ni) begin
      assume (!handoff_valid_i && !retry_valid_i);
    end
    if (handoff_held_q) begin
      assume (handoff_valid_i && (handoff_htid_i == handoff_htid_q));
    end
    if (retry_held_q) begin
      assume (retry_valid_i && (retry_htid_i == retry_htid_q));
      assume (retry_decline_i == retry_decline_q);
    end
    if (handoff_valid_i) begin
      assume (handoff_htid_i < HTID_W'(HTIDS));
      assume (!queued_q[handoff_htid_i]);
    end
    if (retry_valid_i) begin
      assume (retry_htid_i < HTID_W'(HTIDS));
      assume (!queued_q[retry_htid_i]);
    end
    if (handoff_valid_i && retry_valid_i) begin
      assume (handoff_htid_i != retry_htid_i);
    end
  end

  `include "skip_spacing.svh"

  logic skip_taken;

  assign skip_taken = u_arbiter.skip_q && !hold_i;

  // WAIT OF THE WATCHED OWNER
  // Cycles from its offer to its grant at A0, leaving out cycles in which
  // the pipeline holds while its request sits in the replay queue. ahead_q
  // counts the requests queued in front of it.
  logic              offered;
  logic              granted;
  logic              counted;
  logic [WAIT_W-1:0] wait_q;
  logic [HTID_W-1:0] ahead_q;
  logic [WAIT_W-1:0] skipped_q;  // skipped grants in the wait
  logic [ GAP_W-1:0] skip_gap_q;  // counted cycles since the last of them

  assign offered = (handoff_valid_i && (handoff_htid_i == watched)) ||
      (retry_valid_i && (retry_htid_i == watched));
  assign granted = replay_pop && (replay_htid == watched);
  assign counted = (offered && !queued_q[watched]) || (queued_q[watched] && !hold_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || granted || !(offered || queued_q[watched])) begin
      wait_q     <= '0;
      skipped_q  <= '0;
      skip_gap_q <= '0;
    end else if (counted) begin
      if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (skip_taken) begin
        skipped_q  <= skipped_q + 1'b1;
        skip_gap_q <= '0;
      end else if (skip_gap_q != GAP_W'(SNOOP_WAIT_LIMIT)) begin
        skip_gap_q <= skip_gap_q + 1'b1;
      end
    end
    if (!queued_q[watched]) begin
      ahead_q <= HTID_W'(u_buffer.u_lists.u_replay.count_q) - HTID_W'(replay_pop);
    end else if (replay_pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // REPLAY QUEUE SLOTS
  // Slot 0 is the head register and slot k the k-th RAM word after the read
  // pointer.
  localparam int DEPTH = HTIDS;

  logic [DEPTH-1:0]              slot_valid;
  logic [DEPTH-1:0][HTID_W-1:0]  slot_htid;
  logic [HTID_W-1:0]             ram_count;
  logic [HTID_W-1:0]             read_ptr;
  logic [HTID_W-1:0]             write_ptr;

  assign ram_count = HTID_W'(u_buffer.u_lists.u_replay.ram_count_q);
  assign read_ptr  = HTID_W'(u_buffer.u_lists.u_replay.read_ptr_q);
  assign write_ptr = HTID_W'(u_buffer.u_lists.u_replay.write_ptr_q);

  always_comb begin
    slot_valid = '0;
    slot_htid  = '0;
    slot_valid[0] = u_buffer.u_lists.u_replay.head_valid_q;
    slot_htid[0] = replay_htid;
    for (int k = 1; k < DEPTH; k++) begin
      logic [HTID_W:0] index;
      index = (HTID_W + 1)'(read_ptr) + (HTID_W + 1)'(k - 1);
      if (index >= (HTID_W + 1)'(DEPTH)) begin
        index = index - (HTID_W + 1)'(DEPTH);
      end
      slot_valid[k] = HTID_W'(k) <= ram_count;
      slot_htid[k] = u_buffer.u_lists.u_replay.u_ram.g_flops.mem_q[index[HTID_W-1:0]][HTID_W-1:0];
    end
  end

  // PROPERTIES
  // The bound is the first assertion. The others are the queue invariants
  // that make it inductive.
  always_comb begin
    if (rst_ni) begin
      assert (wait_q < WAIT_W'(BOUND));

      // A request follows at least SNOOP_WAIT_LIMIT - 1 counted cycles after
      // the last skip of the wait.
      if (skipped_q != '0) begin
        assert ((16'(skipped_q) - 16'd1) * 16'(SNOOP_WAIT_LIMIT) + 16'(skip_gap_q) < 16'(wait_q));
        if (u_arbiter.skip_q) begin
          assert (skip_gap_q >= GAP_W'(SNOOP_WAIT_LIMIT - 1));
        end else begin
          assert (16'(skip_gap_q) + 16'd1 >= 16'(since_skip_q));
        end
      end

      assert (u_buffer.u_lists.u_replay.count_q == $countones(queued_q));
      assert (u_buffer.u_lists.u_replay.count_q == u_buffer.u_lists.u_replay.ram_count_q +
              u_buffer.u_lists.u_replay.head_valid_q);
      assert (read_ptr < HTID_W'(DEPTH));
      assert (write_ptr < HTID_W'(DEPTH));
      assert (((HTID_W + 1)'(read_ptr) + (HTID_W + 1)'(ram_count) == (HTID_W + 1)'(write_ptr)) ||
              ((HTID_W + 1)'(read_ptr) + (HTID_W + 1)'(ram_count) ==
               (HTID_W + 1)'(write_ptr) + (HTID_W + 1)'(DEPTH)));
      assert (u_buffer.u_lists.u_replay.head_valid_q || (ram_count == '0));
      for (int k = 0; k < DEPTH; k++) begin
        if (slot_valid[k]) begin
          assert (queued_q[slot_htid[k]]);
          assert (slot_htid[k] < HTID_W'(HTIDS));
          for (int j = 0; j < k; j++) begin
            assert (slot_htid[j] != slot_htid[k]);
          end
        end
      end

      if (queued_q[watched]) begin
        assert (ahead_q < HTID_W'(u_buffer.u_lists.u_replay.count_q));
        assert (slot_htid[ahead_q] == watched);
        assert (16'(wait_q) + 16'(ahead_q) < 16'(QUEUE_BOUND) + 16'(skipped_q));
      end else begin
        assert (wait_q <= WAIT_W'(1));
      end
    end
  end

endmodule
