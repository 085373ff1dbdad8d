// Cover points seen at the slice's mesh ports and between its units.
`include "rb_assert.svh"

module rb_cover_slice
  import rb_pkg::*;
#(
    localparam int ERR_SOURCES = 10 + IO_PORTS
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    // mesh
    input logic                            req_valid,
    input logic                            req_lcrd,
    input logic                            snp_valid,
    input rb_snp_flit_t                    snp_flit,
    input logic                            rsp_in_valid,
    input rb_rsp_flit_t                    rsp_in_flit,
    input logic                            dat_in_valid,
    input rb_dat_hdr_t                     dat_in_hdr,
    input logic                            rsp_out_valid,
    input rb_rsp_flit_t                    rsp_out_flit,
    // request side
    input logic                            alloc_valid,
    input rb_req_t                         alloc_req,
    input logic                            replay_pop,
    input rb_pipe_kind_e                   replay_kind,
    input logic          [ PARTITIONS-1:0] queue_nonempty,
    input logic          [ PARTITIONS-1:0] park_full,
    input logic                            can_reserve,
    input logic                            handoff_valid,
    input logic                            handoff_ready,
    input logic          [     HTID_W-1:0] handoff_htid,
    // scrubber
    input logic                            scrub_issue,
    input logic          [      SET_W-1:0] scrub_set,
    // commit and errors
    input logic                            commit_valid,
    input rb_commit_t                      commit,
    input logic          [ERR_SOURCES-1:0] err_valid,
    input rb_err_t       [ERR_SOURCES-1:0] err
);

  localparam int SLOTS = 4;  // undecided WriteBacks and CleanUniques per agent

  function automatic logic is_forward(rb_snp_op_e op);
    return op == SNP_SHARED_FWD || op == SNP_UNIQUE_FWD;
  endfunction

  function automatic logic invalidates(rb_snp_op_e op);
    return op == SNP_UNIQUE_FWD || op == SNP_UNIQUE || op == SNP_UNIQUE_DATA;
  endfunction

  // SNOOPS AND ANSWERS
  // Each answer is matched to the kind of snoop sent to its agent under its
  // HTID. A forward that is served sends nothing home, so it is seen as the
  // requester's CompAck for that HTID with no failed answer before it. The
  // CompAck also closes every snoop still open under the HTID.
  rb_snp_op_e [ HTIDS-1:0][AGENTS-1:0] sent_q;
  logic       [ HTIDS-1:0][LINE_W-1:0] sent_line_q;
  logic       [LINE_W-1:0]             snp_line;
  rb_snp_op_e [ HTIDS-1:0]             forward_q;
  logic                                resp_valid;
  logic                                resp_failed;
  rb_snp_op_e                          resp_op;
  logic                                data_valid;
  logic                                data_dirty;
  rb_snp_op_e                          data_op;
  logic                                ack_valid;
  rb_snp_op_e                          ack_forward;

  assign snp_line = line_of({snp_flit.addr, OFFSET_W'(0)});
  assign resp_valid = rsp_in_valid && rsp_in_flit.opcode == RSP_SNP_RESP &&
      rsp_in_flit.htid < HTID_W'(HTIDS);
  assign resp_failed = rsp_in_flit.fwd_failed;
  assign resp_op = resp_valid ? sent_q[rsp_in_flit.htid][rsp_in_flit.agent] : SNP_NONE;
  assign data_valid = dat_in_valid && dat_in_hdr.opcode == DAT_SNP_RESP_DATA &&
      dat_in_hdr.htid < HTID_W'(HTIDS);
  assign data_dirty = dat_in_hdr.dirty;
  assign data_op = data_valid ? sent_q[dat_in_hdr.htid][dat_in_hdr.agent] : SNP_NONE;
  assign ack_valid = rsp_in_valid && rsp_in_flit.opcode == RSP_COMP_ACK &&
      rsp_in_flit.htid < HTID_W'(HTIDS);
  assign ack_forward = ack_valid ? forward_q[rsp_in_flit.htid] : SNP_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q      <= '0;
      sent_line_q <= '0;
      forward_q   <= '0;
    end else begin
      if (resp_valid) begin
        sent_q[rsp_in_flit.htid][rsp_in_flit.agent] <= SNP_NONE;
        if (resp_failed) begin
          forward_q[rsp_in_flit.htid] <= SNP_NONE;
        end
      end
      if (data_valid) begin
        sent_q[dat_in_hdr.htid][dat_in_hdr.agent] <= SNP_NONE;
      end
      if (ack_valid) begin
        sent_q[rsp_in_flit.htid]    <= '0;
        forward_q[rsp_in_flit.htid] <= SNP_NONE;
      end
      if (snp_valid) begin
        sent_q[snp_flit.htid][snp_flit.tgt] <= snp_flit.opcode;
        sent_line_q[snp_flit.htid] <= snp_line;
        if (is_forward(snp_flit.opcode)) begin
          forward_q[snp_flit.htid] <= snp_flit.opcode;
        end
      end
    end
  end

  `RB_COVER(SharedFwdServed, ack_forward == SNP_SHARED_FWD)
  `RB_COVER(SharedFwdFailed, resp_op == SNP_SHARED_FWD && resp_failed)
  `RB_COVER(UniqueFwdServed, ack_forward == SNP_UNIQUE_FWD)
  `RB_COVER(UniqueFwdFailed, resp_op == SNP_UNIQUE_FWD && resp_failed)
  `RB_COVER(OnceAnsweredWithData, data_op == SNP_ONCE)
  `RB_COVER(OnceAnsweredWithoutData, resp_op == SNP_ONCE && !resp_failed)
  `RB_COVER(UniqueAnsweredWithData, data_op == SNP_UNIQUE)
  `RB_COVER(UniqueAnsweredWithoutData, resp_op == SNP_UNIQUE && !resp_failed)
  `RB_COVER(UniqueDataAnsweredWithData, data_op == SNP_UNIQUE_DATA)
  `RB_COVER(UniqueDataAnsweredWithoutData, resp_op == SNP_UNIQUE_DATA && !resp_failed)

  // I/O PARTIAL WRITE TO A DIRTY LINE
  rb_req_op_e [HTIDS-1:0] txn_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_op_q <= '0;
    end else if (commit_valid && commit.action == ACT_START) begin
      txn_op_q[commit.htid] <= commit.req.op;
    end
  end

  `RB_COVER(IoPartialWriteMeetsDirtyCopy,
            data_valid && data_dirty && txn_op_q[dat_in_hdr.htid] == REQ_WRITE_UNIQUE_PTL)
  `RB_COVER(IoFullWriteMeetsDirtyCopy,
            data_valid && data_dirty && txn_op_q[dat_in_hdr.htid] == REQ_WRITE_UNIQUE_FULL)
  `RB_COVER(ReadOnceMeetsDirtyCopy,
            data_valid && data_dirty && txn_op_q[dat_in_hdr.htid] == REQ_READ_ONCE)

  // UPGRADE WITH NO SNOOP
  // A CleanUnique whose Comp leaves with no snoop sent under its HTID since it
  // started came from the only holder.
  logic [HTIDS-1:0] snooped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snooped_q <= '0;
    end else begin
      if (commit_valid && commit.action == ACT_START) begin
        snooped_q[commit.htid] <= 1'b0;
      end
      if (snp_valid) begin
        snooped_q[snp_flit.htid] <= 1'b1;
      end
    end
  end

  `RB_COVER(UpgradeWithoutSnoop,
            rsp_out_valid && rsp_out_flit.opcode == RSP_COMP && !rsp_out_flit.err &&
            txn_op_q[rsp_out_flit.htid] == REQ_CLEAN_UNIQUE && !snooped_q[rsp_out_flit.htid])

  // REQ FLIT PAST ITS LINK CREDIT
  logic [5:0] req_credits_q;  // returned on REQ and not yet used by the mesh

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q <= '0;
    end else begin
      req_credits_q <= req_credits_q + 6'(req_lcrd) - 6'(req_valid && req_credits_q != '0);
    end
  end

  `RB_COVER(ReqFlitPastLinkCredit, req_valid && req_credits_q == '0)

  // SNOOPS CROSSING UNDECIDED REQUESTS
  // WriteBacks and CleanUniques are held per agent from the cycle they take
  // an entry until they start. A snoop of their line to their agent in that
  // time caught them on the mesh or queued at the home. A request that takes
  // its entry while such a snoop is still open crossed it on the mesh.
  logic       [AGENTS-1:0][SLOTS-1:0]             held_q;
  logic       [AGENTS-1:0][SLOTS-1:0][LINE_W-1:0] held_line_q;
  logic       [AGENTS-1:0][SLOTS-1:0]             held_upgrade_q;
  logic                                           arrive_hit;
  rb_snp_op_e                                     arrive_op;
  logic                                           cross_writeback;
  logic                                           cross_upgrade;
  rb_snp_op_e                                     cross_op;
  logic                                           cross_bi;
  logic                                           snp_bi;
  logic                                           writeback_hit;
  logic                                           upgrade_hit;
  logic                                           hold;
  logic       [ SLOTS-1:0]                        free_slot;

  assign snp_bi = !is_tracker(snp_flit.htid);
  assign hold = alloc_valid && !alloc_req.io &&
      (alloc_req.op == REQ_WRITE_BACK || alloc_req.op == REQ_CLEAN_UNIQUE);

  always_comb begin
    writeback_hit = 1'b0;
    upgrade_hit   = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (snp_valid && held_q[snp_flit.tgt][s] && held_line_q[snp_flit.tgt][s] == snp_line) begin
        if (held_upgrade_q[snp_flit.tgt][s]) upgrade_hit = 1'b1;
        else writeback_hit = 1'b1;
      end
    end
    arrive_hit = 1'b0;
    arrive_op  = SNP_NONE;
    cross_bi   = 1'b0;
    for (int h = 0; h < HTIDS; h++) begin
      if (hold && sent_q[h][alloc_req.src] != SNP_NONE && sent_line_q[h] == alloc_req.line) begin
        arrive_hit = 1'b1;
        arrive_op  = sent_q[h][alloc_req.src];
        cross_bi   = !is_tracker(HTID_W'(h));
      end
    end
    cross_writeback = writeback_hit || (arrive_hit && alloc_req.op == REQ_WRITE_BACK);
    cross_upgrade   = upgrade_hit || (arrive_hit && alloc_req.op == REQ_CLEAN_UNIQUE);
    cross_op        = arrive_op;
    if (writeback_hit || upgrade_hit) begin
      cross_op = snp_flit.opcode;
      cross_bi = snp_bi;
    end
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!held_q[alloc_req.src][s]) begin
        free_slot    = '0;
        free_slot[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      held_line_q    <= '0;
      held_upgrade_q <= '0;
    end else begin
      if (commit_valid && commit.action == ACT_START && !commit.req.io) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (held_line_q[commit.req.src][s] == commit.req.line &&
              held_upgrade_q[commit.req.src][s] == (commit.req.op == REQ_CLEAN_UNIQUE)) begin
            held_q[commit.req.src][s] <= 1'b0;
          end
        end
      end
      if (hold) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (free_slot[s]) begin
            held_q[alloc_req.src][s]         <= 1'b1;
            held_line_q[alloc_req.src][s]    <= alloc_req.line;
            held_upgrade_q[alloc_req.src][s] <= alloc_req.op == REQ_CLEAN_UNIQUE;
          end
        end
      end
    end
  end

  `RB_COVER(WritebackCrossesSharedSnoop, cross_writeback && !cross_bi && cross_op == SNP_SHARED_FWD)
  `RB_COVER(WritebackCrossesInvalidatingSnoop, cross_writeback && !cross_bi && invalidates(cross_op
            ))
  `RB_COVER(WritebackCrossesBackInvalidation, cross_writeback && cross_bi)
  `RB_COVER(UpgradeCopyInvalidatedInFlight, cross_upgrade && !cross_bi && invalidates(cross_op))
  `RB_COVER(UpgradeCopyBackInvalidatedInFlight, cross_upgrade && cross_bi)

  // REPLAY AND HANDOVER
  logic new_waiting;

  assign new_waiting = (|(queue_nonempty & ~park_full)) && can_reserve;

  `RB_COVER(ReplayAheadOfNewTraffic, replay_pop && replay_kind == PK_REPLAY && new_waiting)
  `RB_COVER(RetryAheadOfNewTraffic, replay_pop && replay_kind == PK_RETRY && new_waiting)
  `RB_COVER(BackInvalidationHandsListOver, handoff_valid && handoff_ready && !is_tracker(
            handoff_htid))

  // SCRUBS
  `RB_COVER(ScrubForcedAheadOfTraffic, scrub_issue && new_waiting)
  `RB_COVER(ScrubPassWrapped, scrub_issue && scrub_set == SET_W'(FILTER_SETS - 1))

  // ERROR LOG
  logic [15:0] logged;
  logic [11:0] io_refused;  // two bits per reason, the upper one for a write

  always_comb begin
    logged     = '0;
    io_refused = '0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (err_valid[s]) begin
        logged[err[s].code] = 1'b1;
        if (err[s].code == ERR_IO) begin
          io_refused[{err[s].info[4:2], 1'b0}+:2] = {err[s].info[16], !err[s].info[16]};
        end
      end
    end
  end

  `RB_COVER(LoggedEccCorrected, logged[ERR_ECC_CORRECTED])
  `RB_COVER(LoggedEccFatal, logged[ERR_ECC_FATAL])
  `RB_COVER(LoggedMemoryRead, logged[ERR_MEM_READ])
  `RB_COVER(LoggedMemoryWrite, logged[ERR_MEM_WRITE])
  `RB_COVER(LoggedCredit, logged[ERR_CREDIT])
  `RB_COVER(LoggedLinkCredit, logged[ERR_LINK_CREDIT])
  `RB_COVER(LoggedUnexpected, logged[ERR_UNEXPECTED])
  `RB_COVER(LoggedWrongSlice, logged[ERR_WRONG_SLICE])
  `RB_COVER(LoggedBadAtomic, logged[ERR_BAD_ATOMIC])
  `RB_COVER(LoggedIo, logged[ERR_IO])
  `RB_COVER(LoggedBadStash, logged[ERR_BAD_STASH])

  `RB_COVER(IoReadRefusedForBurstType, io_refused[2])
  `RB_COVER(IoWriteRefusedForBurstType, io_refused[3])
  `RB_COVER(IoReadRefusedForPageCrossing, io_refused[4])
  `RB_COVER(IoWriteRefusedForPageCrossing, io_refused[5])
  `RB_COVER(IoReadRefusedForSize, io_refused[6])
  `RB_COVER(IoWriteRefusedForSize, io_refused[7])
  `RB_COVER(IoReadRefusedForWrap, io_refused[8])
  `RB_COVER(IoWriteRefusedForWrap, io_refused[9])
  `RB_COVER(IoReadRefusedForSlice, io_refused[10])
  `RB_COVER(IoWriteRefusedForSlice, io_refused[11])

endmodule

bind rb_home_slice rb_cover_slice u_cover_slice (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid     (req_valid_i),
    .req_lcrd      (req_lcrd_o),
    .snp_valid     (snp_valid_o),
    .snp_flit      (snp_flit_o),
    .rsp_in_valid  (rsp_in_valid_i),
    .rsp_in_flit   (rsp_in_flit_i),
    .dat_in_valid  (dat_in_valid_i),
    .dat_in_hdr    (dat_in_flit_i.hdr),
    .rsp_out_valid (rsp_out_valid_o),
    .rsp_out_flit  (rsp_out_flit_o),
    .alloc_valid   (alloc_valid),
    .alloc_req     (alloc_req),
    .replay_pop    (replay_pop),
    .replay_kind   (replay_kind),
    .queue_nonempty(queue_nonempty),
    .park_full     (park_full),
    .can_reserve   (can_reserve),
    .handoff_valid (handoff_valid),
    .handoff_ready (handoff_ready),
    .handoff_htid  (handoff_htid),
    .scrub_issue   (scrub_issue),
    .scrub_set     (scrub_set),
    .commit_valid  (commit_valid),
    .commit        (commit),
    .err_valid     (err_valid),
    .err           (err)
);
