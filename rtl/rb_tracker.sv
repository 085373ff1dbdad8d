// Tracker unit: the tracker table, its pool, the back-invalidation engine and the resource schedulers.
module rb_tracker
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // pool: A0 reservation, F4 takes
    input logic reserve_i,
    output logic can_reserve_o,
    input logic take_alloc_i,
    input logic take_handover_i,
    input logic drop_reservation_i,
    output logic [HTID_W-1:0] alloc_htid_o,
    output logic [HTID_W-1:0] handover_htid_o,
    output logic handover_ok_o,
    input logic take_bi_i,
    output logic bi_free_ok_o,
    output logic [HTID_W-1:0] bi_free_id_o,
    // F5 commit
    input logic commit_valid_i,
    input rb_commit_t commit_i,
    input logic commit_pin_i,  // commit_i.htid pins commit_i.way
    input logic [HTID_W-1:0] commit_owner_i,  // tracker taking the line
    // owner view
    output logic [HTIDS-1:0] owner_valid_o,
    output logic [HTIDS-1:0][LINE_W-1:0] owner_line_o,
    output logic [TRACKERS-1:0] pin_valid_o,
    output logic [TRACKERS-1:0][WAY_W-1:0] pin_way_o,
    output logic [TRACKERS-1:0] gift_valid_o,
    output logic [TRACKERS-1:0][WAY_W-1:0] gift_way_o,
    output logic [TRACKERS-1:0][HTID_W-1:0] gift_from_htid_o,
    output logic bi_wait_o,
    // parked request read for retries
    input logic [HTID_W-1:0] retry_rd_htid_i,
    output rb_req_t retry_rd_req_o,
    // request side
    input logic [HTIDS-1:0] list_nonempty_i,
    output logic handoff_valid_o,
    output logic [HTID_W-1:0] handoff_htid_o,
    input logic handoff_ready_i,
    output logic retry_valid_o,
    output logic [HTID_W-1:0] retry_htid_o,
    input logic retry_ready_i,
    output logic [PARTITIONS-1:0] park_full_o,
    output logic list_move_valid_o,
    output logic [HTID_W-1:0] list_move_from_o,
    output logic [HTID_W-1:0] list_move_to_o,
    // memory port
    output logic mrd_valid_o,
    output rb_mem_rd_t mrd_o,
    input logic mrd_ready_i,
    input logic mrd_done_valid_i,
    input logic [HTID_W-1:0] mrd_done_htid_i,
    input logic mrd_done_err_i,
    output logic mwr_valid_o,
    output rb_mem_wr_t mwr_o,
    input logic mwr_ready_i,
    input logic mwr_taken_valid_i,
    input logic [HTID_W-1:0] mwr_taken_htid_i,
    // egress
    output logic trk_rsp_valid_o,
    output rb_rsp_flit_t trk_rsp_o,
    input logic trk_rsp_ready_i,
    output logic trk_dat_valid_o,
    output rb_dat_hdr_t trk_dat_o,
    input logic trk_dat_ready_i,
    input logic dat_sent_valid_i,
    input logic [HTID_W-1:0] dat_sent_htid_i,
    // I/O ports
    output logic io_cmd_valid_o,
    output rb_io_cmd_t io_cmd_o,
    input logic io_cmd_ready_i,
    input logic io_landed_valid_i,
    input logic [HTID_W-1:0] io_landed_htid_i,
    input logic [LINE_BYTES-1:0] io_landed_strb_i,
    input logic io_read_out_valid_i,
    input logic [HTID_W-1:0] io_read_out_htid_i,
    output logic io_wdone_valid_o,
    output logic [IO_W-1:0] io_wdone_port_o,
    output logic [TXN_W-1:0] io_wdone_slot_o,
    // atomic unit
    output logic atm_slot_valid_o,
    output logic [HTID_W-1:0] atm_slot_htid_o,
    input logic atm_slot_ready_i,
    input logic atm_slot_done_valid_i,
    input logic [HTID_W-1:0] atm_slot_done_htid_i,
    output logic atm_run_valid_o,
    output rb_atomic_run_t atm_run_o,
    input logic atm_run_ready_i,
    input logic atm_line_done_valid_i,
    input logic [HTID_W-1:0] atm_line_done_htid_i,
    output logic atm_old_valid_o,
    output logic [HTID_W-1:0] atm_old_htid_o,
    output logic atm_old_write_o,
    input logic atm_old_ready_i,
    input logic atm_old_done_valid_i,
    input logic [HTID_W-1:0] atm_old_done_htid_i,
    // snoop engine
    output logic snp_job_valid_o,
    output rb_snp_job_t snp_job_o,
    output logic bi_job_valid_o,
    input logic bi_job_ready_i,
    output rb_snp_job_t bi_job_o,
    input logic [HTIDS-1:0] snp_done_i,
    input logic [HTIDS-1:0] snp_dirty_i,
    // BI entries never ask for data or a forward, so these bits are read for trackers only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [HTIDS-1:0] snp_data_i,
    input logic [HTIDS-1:0] snp_fwd_failed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rsp_take_i,  // the engine takes rsp_ev_i
    // inbound mesh events
    input logic rsp_ev_valid_i,
    // Trackers read the opcode, agent and HTID of a response, and the dirty bit of a CopyBack.
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_rsp_flit_t rsp_ev_i,
    input logic dat_hdr_valid_i,
    input rb_dat_hdr_t dat_hdr_i,
    input logic dat_ev_valid_i,
    input rb_dat_hdr_t dat_ev_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic dat_accept_o,  // a tracker waits for dat_hdr_i
    // completions and errors
    output logic done_valid_o,
    output logic [PART_W-1:0] done_partition_o,
    output logic err_valid_o,
    output rb_err_t err_o,
    output logic bad_atomic_valid_o,
    output rb_err_t bad_atomic_o
);

  localparam int MRD_W = $bits(rb_mem_rd_t);
  localparam int MWR_W = $bits(rb_mem_wr_t);
  localparam int RSP_W = $bits(rb_rsp_flit_t);
  localparam int DAT_W = $bits(rb_dat_hdr_t);
  localparam int IO_CMD_W = $bits(rb_io_cmd_t);
  localparam int FREE_W = HTID_W + SET_W;
  localparam int RUN_W = $bits(rb_atomic_run_t);
  localparam int OLD_W = HTID_W + 1;

  function automatic logic in_trackers(logic [HTID_W-1:0] htid);
    return htid < HTID_W'(TRACKERS);
  endfunction

  // Callers check the range first, so the top bit of an HTID is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRACKER_W-1:0] slot_of(logic [HTID_W-1:0] htid);
    return htid[TRACKER_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PER-TRACKER SIGNALS
  logic       [TRACKERS-1:0]               cmt;
  logic       [TRACKERS-1:0]               link;
  logic       [TRACKERS-1:0]               handover;
  logic       [TRACKERS-1:0]               unreserve;
  logic       [TRACKERS-1:0]               ack;
  logic       [TRACKERS-1:0]               copy_back;
  logic       [TRACKERS-1:0]               mrd_done;
  logic       [TRACKERS-1:0]               mwr_taken;
  logic       [TRACKERS-1:0]               dat_sent;
  logic       [TRACKERS-1:0]               io_read_out;
  logic       [TRACKERS-1:0]               io_landed;
  logic       [TRACKERS-1:0]               io_cmd_grant;
  logic       [TRACKERS-1:0]               io_cmd_req;
  logic       [TRACKERS-1:0][IO_CMD_W-1:0] io_cmd_data;
  logic       [TRACKERS-1:0]               io_write;
  logic       [TRACKERS-1:0]               operand;
  logic       [TRACKERS-1:0]               slot_done;
  logic       [TRACKERS-1:0]               line_done;
  logic       [TRACKERS-1:0]               old_done;
  logic       [TRACKERS-1:0]               slot_grant;
  logic       [TRACKERS-1:0]               run_grant;
  logic       [TRACKERS-1:0]               old_grant;
  logic       [TRACKERS-1:0]               slot_req;
  logic       [TRACKERS-1:0][  HTID_W-1:0] slot_data;
  logic       [TRACKERS-1:0]               run_req;
  logic       [TRACKERS-1:0][   RUN_W-1:0] run_data;
  logic       [TRACKERS-1:0]               old_req;
  logic       [TRACKERS-1:0]               old_write;
  logic       [TRACKERS-1:0][   OLD_W-1:0] old_data;
  logic       [TRACKERS-1:0]               wait_operand;
  logic       [TRACKERS-1:0]               mrd_grant;
  logic       [TRACKERS-1:0]               mwr_grant;
  logic       [TRACKERS-1:0]               rsp_grant;
  logic       [TRACKERS-1:0]               dat_grant;
  logic       [TRACKERS-1:0]               handoff_grant;
  logic       [TRACKERS-1:0]               free_grant;
  logic       [TRACKERS-1:0]               done_grant;
  logic       [TRACKERS-1:0]               gift_pick;
  logic       [TRACKERS-1:0]               gift_given;
  logic       [TRACKERS-1:0]               gift_none;
  logic       [TRACKERS-1:0]               gift_set;
  logic       [TRACKERS-1:0]               gift_release;
  logic       [TRACKERS-1:0]               set_parked_q;

  logic       [TRACKERS-1:0]               mrd_req;
  logic       [TRACKERS-1:0][   MRD_W-1:0] mrd_data;
  logic       [TRACKERS-1:0]               mwr_req;
  logic       [TRACKERS-1:0][     MWR_W:0] mwr_data;  // masked flag above the request
  rb_mem_wr_t [TRACKERS-1:0]               mwr_entry;
  logic       [TRACKERS-1:0]               mwr_masked;
  logic       [TRACKERS-1:0]               rsp_req;
  logic       [TRACKERS-1:0][   RSP_W-1:0] rsp_data;
  logic       [TRACKERS-1:0]               dat_req;
  logic       [TRACKERS-1:0][   DAT_W-1:0] dat_data;
  logic       [TRACKERS-1:0]               handoff_req;
  logic       [TRACKERS-1:0][  HTID_W-1:0] handoff_data;
  logic       [TRACKERS-1:0]               free_req;
  logic       [TRACKERS-1:0][  FREE_W-1:0] free_data;
  logic       [TRACKERS-1:0]               done_req;
  logic       [TRACKERS-1:0][  PART_W-1:0] done_data;
  logic       [TRACKERS-1:0]               gift_req;
  logic       [TRACKERS-1:0]               owner;
  logic       [TRACKERS-1:0]               pin;
  logic       [TRACKERS-1:0][   WAY_W-1:0] way;
  logic       [TRACKERS-1:0][   SET_W-1:0] set;
  rb_req_t    [TRACKERS-1:0]               req;
  logic       [TRACKERS-1:0][  PART_W-1:0] partition;
  logic       [TRACKERS-1:0]               parked;
  logic       [TRACKERS-1:0]               parked_way;
  logic       [TRACKERS-1:0]               gift_valid;
  logic       [TRACKERS-1:0][   WAY_W-1:0] gift_way;
  logic       [TRACKERS-1:0][  HTID_W-1:0] gift_from;
  logic       [TRACKERS-1:0]               idle;
  logic       [TRACKERS-1:0]               takes_link;
  logic       [TRACKERS-1:0]               takes_replay;
  logic       [TRACKERS-1:0]               takes_handover;
  logic       [TRACKERS-1:0]               wait_ack;
  logic       [TRACKERS-1:0]               wait_copy_back;
  logic       [TRACKERS-1:0]               wait_mrd;
  logic       [TRACKERS-1:0]               wait_taken;
  logic       [TRACKERS-1:0]               wait_sent;
  logic       [TRACKERS-1:0]               snoop_wait;

  logic                                    commit_start;
  logic       [  HTID_W-1:0]               gift_deliver_from_q;
  logic       [   WAY_W-1:0]               gift_deliver_way_q;
  logic                                    commit_park;
  logic                                    commit_link;
  logic                                    victim_handover;

  // COMMIT DECODE
  // The replay of a BI entry's head names the entry and starts or parks its handover tracker,
  // so the trackers see that tracker's HTID in its place. The filter registers that HTID with
  // the commit, which keeps the engine's record lookup off the commit decode.
  rb_commit_t                              owner_commit;
  logic                                    bi_move_valid;
  logic       [  HTID_W-1:0]               bi_move_to;
  logic                                    bi_free_valid;
  logic       [  HTID_W-1:0]               bi_free_htid;

  always_comb begin
    owner_commit      = commit_i;
    owner_commit.htid = commit_owner_i;
  end

  assign commit_start    = commit_valid_i && commit_i.action == ACT_START;
  assign commit_park     = commit_valid_i && commit_i.action == ACT_PARK;
  assign commit_link     = commit_valid_i && commit_i.action == ACT_LINK;
  assign victim_handover = commit_valid_i && commit_i.victim_valid;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      cmt[t]       = (commit_start || commit_park) && owner_commit.htid == HTID_W'(t);
      link[t]      = commit_link && commit_i.htid == HTID_W'(t);
      handover[t]  = victim_handover && commit_i.handover_htid == HTID_W'(t);
      unreserve[t] = bi_free_valid && bi_free_htid == HTID_W'(t);
    end
  end

  // INBOUND EVENT DECODE
  // A CompAck that retires a forward also reaches its tracker, which is still snooping and ignores
  // it, so the engine's late take is kept off this path.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      ack[t] = rsp_ev_valid_i && rsp_ev_i.opcode == RSP_COMP_ACK && rsp_ev_i.htid == HTID_W'(t);
      copy_back[t] = dat_ev_valid_i && dat_ev_i.opcode == DAT_COPY_BACK
                  && dat_ev_i.htid == HTID_W'(t);
      mrd_done[t] = mrd_done_valid_i && mrd_done_htid_i == HTID_W'(t);
      mwr_taken[t] = mwr_taken_valid_i && mwr_taken_htid_i == HTID_W'(t);
      dat_sent[t] = dat_sent_valid_i && dat_sent_htid_i == HTID_W'(t);
      io_read_out[t] = io_read_out_valid_i && io_read_out_htid_i == HTID_W'(t);
      io_landed[t] = io_landed_valid_i && io_landed_htid_i == HTID_W'(t);
      operand[t] = dat_ev_valid_i && dat_ev_i.opcode == DAT_ATOMIC_DATA
                && dat_ev_i.htid == HTID_W'(t);
      slot_done[t] = atm_slot_done_valid_i && atm_slot_done_htid_i == HTID_W'(t);
      line_done[t] = atm_line_done_valid_i && atm_line_done_htid_i == HTID_W'(t);
      old_done[t] = atm_old_done_valid_i && atm_old_done_htid_i == HTID_W'(t);
    end
  end

  // TRACKER TABLE
  for (genvar t = 0; t < TRACKERS; t++) begin : g_entry
    rb_trk_entry #(
        .IDX(t)
    ) u_entry (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cmt_i            (cmt[t]),
        .cmt_pin_i        (commit_pin_i),
        .link_i           (link[t]),
        .handover_i       (handover[t]),
        .unreserve_i      (unreserve[t]),
        .commit_i         (owner_commit),
        .set_parked_i     (set_parked_q[t]),
        .list_nonempty_i  (list_nonempty_i[t]),
        .snp_done_i       (snp_done_i[t]),
        .snp_data_i       (snp_data_i[t]),
        .snp_dirty_i      (snp_dirty_i[t]),
        .snp_fwd_failed_i (snp_fwd_failed_i[t]),
        .ack_i            (ack[t]),
        .copy_back_i      (copy_back[t]),
        .copy_back_dirty_i(dat_ev_i.dirty),
        .mrd_done_i       (mrd_done[t]),
        .mrd_err_i        (mrd_done_err_i),
        .mwr_taken_i      (mwr_taken[t]),
        .dat_sent_i       (dat_sent[t]),
        .io_read_out_i    (io_read_out[t]),
        .io_landed_i      (io_landed[t]),
        .operand_i        (operand[t]),
        .slot_done_i      (slot_done[t]),
        .line_done_i      (line_done[t]),
        .old_done_i       (old_done[t]),
        .mrd_grant_i      (mrd_grant[t]),
        .mwr_grant_i      (mwr_grant[t]),
        .rsp_grant_i      (rsp_grant[t]),
        .dat_grant_i      (dat_grant[t]),
        .io_cmd_grant_i   (io_cmd_grant[t]),
        .handoff_grant_i  (handoff_grant[t]),
        .free_grant_i     (free_grant[t]),
        .done_grant_i     (done_grant[t]),
        .gift_pick_i      (gift_pick[t]),
        .slot_grant_i     (slot_grant[t]),
        .run_grant_i      (run_grant[t]),
        .old_grant_i      (old_grant[t]),
        .gift_given_i     (gift_given[t]),
        .gift_none_i      (gift_none[t]),
        .gift_set_i       (gift_set[t]),
        .gift_way_i       (gift_deliver_way_q),
        .gift_from_i      (gift_deliver_from_q),
        .gift_release_i   (gift_release[t]),
        .mrd_req_o        (mrd_req[t]),
        .mrd_o            (mrd_data[t]),
        .mwr_req_o        (mwr_req[t]),
        .mwr_o            (mwr_entry[t]),
        .rsp_req_o        (rsp_req[t]),
        .rsp_o            (rsp_data[t]),
        .dat_req_o        (dat_req[t]),
        .dat_o            (dat_data[t]),
        .mwr_masked_o     (mwr_masked[t]),
        .io_cmd_req_o     (io_cmd_req[t]),
        .io_cmd_o         (io_cmd_data[t]),
        .io_write_o       (io_write[t]),
        .handoff_req_o    (handoff_req[t]),
        .free_req_o       (free_req[t]),
        .done_req_o       (done_req[t]),
        .gift_req_o       (gift_req[t]),
        .slot_req_o       (slot_req[t]),
        .run_req_o        (run_req[t]),
        .run_o            (run_data[t]),
        .old_req_o        (old_req[t]),
        .old_write_o      (old_write[t]),
        .owner_o          (owner[t]),
        .pin_o            (pin[t]),
        .way_o            (way[t]),
        .set_o            (set[t]),
        .req_o            (req[t]),
        .partition_o      (partition[t]),
        .parked_o         (parked[t]),
        .parked_way_o     (parked_way[t]),
        .gift_valid_o     (gift_valid[t]),
        .gift_way_o       (gift_way[t]),
        .gift_from_o      (gift_from[t]),
        .idle_o           (idle[t]),
        .takes_link_o     (takes_link[t]),
        .takes_replay_o   (takes_replay[t]),
        .takes_handover_o (takes_handover[t]),
        .wait_ack_o       (wait_ack[t]),
        .wait_copy_back_o (wait_copy_back[t]),
        .wait_mrd_o       (wait_mrd[t]),
        .wait_taken_o     (wait_taken[t]),
        .wait_sent_o      (wait_sent[t]),
        .wait_operand_o   (wait_operand[t]),
        .snoop_wait_o     (snoop_wait[t])
    );

    assign mwr_data[t]     = {mwr_masked[t], mwr_entry[t]};
    assign handoff_data[t] = HTID_W'(t);
    assign free_data[t]    = {HTID_W'(t), set[t]};
    assign done_data[t]    = partition[t];
    assign slot_data[t]    = HTID_W'(t);
    assign old_data[t]     = {HTID_W'(t), old_write[t]};
  end

  // RESOURCE SCHEDULERS
  logic [FREE_W-1:0] free_out;
  logic              free_valid;
  logic              trk_mwr_valid;
  logic [ MWR_W-1:0] trk_mwr;
  logic              trk_mwr_ready;
  logic              trk_handoff_valid;
  logic [HTID_W-1:0] trk_handoff_htid;
  logic              trk_handoff_ready;

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (MRD_W),
      .BYPASS(1'b1)
  ) u_mrd_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mrd_req),
      .data_i (mrd_data),
      .grant_o(mrd_grant),
      .valid_o(mrd_valid_o),
      .data_o (mrd_o),
      .ready_i(mrd_ready_i)
  );

  logic       mwr_sched_valid;
  logic       mwr_sched_ready;
  rb_mem_wr_t mwr_sched;
  logic       mwr_sched_masked;

  rb_trk_sched #(
      .N(TRACKERS),
      .W(MWR_W + 1)
  ) u_mwr_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mwr_req),
      .data_i (mwr_data),
      .grant_o(mwr_grant),
      .valid_o(mwr_sched_valid),
      .data_o ({mwr_sched_masked, mwr_sched}),
      .ready_i(mwr_sched_ready)
  );

  rb_io_mask u_io_mask (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .landed_valid_i(io_landed_valid_i),
      .landed_htid_i (io_landed_htid_i),
      .landed_strb_i (io_landed_strb_i),
      .in_valid_i    (mwr_sched_valid),
      .in_ready_o    (mwr_sched_ready),
      .in_i          (mwr_sched),
      .in_masked_i   (mwr_sched_masked),
      .out_valid_o   (trk_mwr_valid),
      .out_ready_i   (trk_mwr_ready),
      .out_o         (trk_mwr)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(IO_CMD_W)
  ) u_io_cmd_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (io_cmd_req),
      .data_i (io_cmd_data),
      .grant_o(io_cmd_grant),
      .valid_o(io_cmd_valid_o),
      .data_o (io_cmd_o),
      .ready_i(io_cmd_ready_i)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(RSP_W)
  ) u_rsp_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rsp_req),
      .data_i (rsp_data),
      .grant_o(rsp_grant),
      .valid_o(trk_rsp_valid_o),
      .data_o (trk_rsp_o),
      .ready_i(trk_rsp_ready_i)
  );

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (DAT_W),
      .BYPASS(1'b1)
  ) u_dat_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (dat_req),
      .data_i (dat_data),
      .grant_o(dat_grant),
      .valid_o(trk_dat_valid_o),
      .data_o (trk_dat_o),
      .ready_i(trk_dat_ready_i)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(HTID_W)
  ) u_handoff_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (handoff_req),
      .data_i (handoff_data),
      .grant_o(handoff_grant),
      .valid_o(trk_handoff_valid),
      .data_o (trk_handoff_htid),
      .ready_i(trk_handoff_ready)
  );

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (FREE_W),
      .BYPASS(1'b1)
  ) u_free_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (free_req),
      .data_i (free_data),
      .grant_o(free_grant),
      .valid_o(free_valid),
      .data_o (free_out),
      .ready_i(1'b1)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(PART_W)
  ) u_done_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (done_req),
      .data_i (done_data),
      .grant_o(done_grant),
      .valid_o(done_valid_o),
      .data_o (done_partition_o),
      .ready_i(1'b1)
  );

  // ATOMIC SCHEDULERS
  // A slot grant only queues the reservation. The tracker sends its DataPull after the atomic
  // unit reports the slot taken.
  rb_trk_sched #(
      .N(TRACKERS),
      .W(HTID_W)
  ) u_slot_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (slot_req),
      .data_i (slot_data),
      .grant_o(slot_grant),
      .valid_o(atm_slot_valid_o),
      .data_o (atm_slot_htid_o),
      .ready_i(atm_slot_ready_i)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(RUN_W)
  ) u_run_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (run_req),
      .data_i (run_data),
      .grant_o(run_grant),
      .valid_o(atm_run_valid_o),
      .data_o (atm_run_o),
      .ready_i(atm_run_ready_i)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(OLD_W)
  ) u_old_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (old_req),
      .data_i (old_data),
      .grant_o(old_grant),
      .valid_o(atm_old_valid_o),
      .data_o ({atm_old_htid_o, atm_old_write_o}),
      .ready_i(atm_old_ready_i)
  );

  // POOL AND BACK-INVALIDATION
  logic       [  TRACKERS-1:0]             free_map;
  logic       [BI_ENTRIES-1:0]             bi_owner;
  logic       [BI_ENTRIES-1:0][LINE_W-1:0] bi_line;
  logic                                    bi_handoff_valid;
  logic       [    HTID_W-1:0]             bi_handoff_htid;
  logic                                    bi_handoff_ready;
  logic                                    bi_mwr_valid;
  rb_mem_wr_t                              bi_mwr;
  logic                                    bi_mwr_ready;

  rb_tracker_pool u_pool (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reserve_i         (reserve_i),
      .can_reserve_o     (can_reserve_o),
      .take_alloc_i      (take_alloc_i),
      .take_handover_i   (take_handover_i),
      .drop_reservation_i(drop_reservation_i),
      .alloc_htid_o      (alloc_htid_o),
      .handover_htid_o   (handover_htid_o),
      .handover_ok_o     (handover_ok_o),
      .free_valid_i      (free_valid),
      .free_htid_i       (free_out[FREE_W-1:SET_W]),
      .bi_free_valid_i   (bi_free_valid),
      .bi_free_htid_i    (bi_free_htid),
      .free_map_o        (free_map)
  );

  rb_bi_engine u_bi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_bi_i        (take_bi_i),
      .bi_free_ok_o     (bi_free_ok_o),
      .bi_free_id_o     (bi_free_id_o),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .owner_valid_o    (bi_owner),
      .owner_line_o     (bi_line),
      .list_nonempty_i  (list_nonempty_i[HTIDS-1:TRACKERS]),
      .list_move_valid_o(bi_move_valid),
      .list_move_from_o (list_move_from_o),
      .list_move_to_o   (bi_move_to),
      .handoff_valid_o  (bi_handoff_valid),
      .handoff_htid_o   (bi_handoff_htid),
      .handoff_ready_i  (bi_handoff_ready),
      .bi_job_valid_o   (bi_job_valid_o),
      .bi_job_ready_i   (bi_job_ready_i),
      .bi_job_o         (bi_job_o),
      .snp_done_i       (snp_done_i[HTIDS-1:TRACKERS]),
      .snp_dirty_i      (snp_dirty_i[HTIDS-1:TRACKERS]),
      .mwr_valid_o      (bi_mwr_valid),
      .mwr_ready_i      (bi_mwr_ready),
      .mwr_o            (bi_mwr),
      .mwr_taken_valid_i(mwr_taken_valid_i),
      .mwr_taken_htid_i (mwr_taken_htid_i),
      .free_valid_o     (bi_free_valid),
      .free_htid_o      (bi_free_htid)
  );

  assign list_move_valid_o = bi_move_valid;
  assign list_move_to_o    = bi_move_to;

  // MERGES
  rb_stream_merge #(
      .W(MWR_W)
  ) u_mwr_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(trk_mwr_valid),
      .a_ready_o(trk_mwr_ready),
      .a_data_i (trk_mwr),
      .b_valid_i(bi_mwr_valid),
      .b_ready_o(bi_mwr_ready),
      .b_data_i (bi_mwr),
      .valid_o  (mwr_valid_o),
      .ready_i  (mwr_ready_i),
      .data_o   (mwr_o)
  );

  rb_stream_merge #(
      .W(HTID_W)
  ) u_handoff_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(trk_handoff_valid),
      .a_ready_o(trk_handoff_ready),
      .a_data_i (trk_handoff_htid),
      .b_valid_i(bi_handoff_valid),
      .b_ready_o(bi_handoff_ready),
      .b_data_i (bi_handoff_htid),
      .valid_o  (handoff_valid_o),
      .ready_i  (handoff_ready_i),
      .data_o   (handoff_htid_o)
  );

  // PARKED TRACKERS
  logic              gift_query_q;
  logic [ SET_W-1:0] gift_query_set;
  logic              gift_found;
  logic [HTID_W-1:0] gift_target;
  logic              gift_mark;

  rb_trk_park u_park (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_valid_i  (commit_valid_i),
      .commit_i        (owner_commit),
      .free_valid_i    (free_valid),
      .free_set_i      (free_out[SET_W-1:0]),
      .gift_query_i    (gift_query_q),
      .gift_query_set_i(gift_query_set),
      .gift_found_o    (gift_found),
      .gift_htid_o     (gift_target),
      .gift_mark_i     (gift_mark),
      .gift_mark_htid_i(gift_target),
      .bi_ready_i      (bi_free_ok_o && handover_ok_o),
      .bi_wait_o       (bi_wait_o),
      .retry_valid_o   (retry_valid_o),
      .retry_htid_o    (retry_htid_o),
      .retry_ready_i   (retry_ready_i),
      .park_full_o     (park_full_o)
  );

  // WAY HAND-OVER
  // One hand-over at a time: pick a finishing tracker, read its set and way, find the oldest
  // way-wait tracker of that set, then check it is still parked before promising the way.
  logic                 gift_busy_q;
  logic                 gift_arb_valid;
  logic [ TRACKERS-1:0] gift_arb_grant;
  logic [TRACKER_W-1:0] gift_arb_idx;
  logic                 gift_pick_valid_q;
  logic [ TRACKERS-1:0] gift_pick_q;
  logic [TRACKER_W-1:0] gift_pick_idx_q;
  logic                 gift_result_q;
  logic                 gift_ok;

  rb_rr_arb #(
      .N(TRACKERS)
  ) u_gift_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (gift_req),
      .advance_i(!gift_busy_q),
      .valid_o  (gift_arb_valid),
      .grant_o  (gift_arb_grant),
      .idx_o    (gift_arb_idx)
  );

  assign gift_ok = gift_result_q && gift_found && parked_way[slot_of(
      gift_target
  )] && !gift_valid[slot_of(
      gift_target
  )];
  assign gift_mark = gift_result_q && gift_ok;
  assign gift_query_set = set[gift_pick_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gift_busy_q         <= 1'b0;
      gift_pick_valid_q   <= 1'b0;
      gift_pick_q         <= '0;
      gift_pick_idx_q     <= '0;
      gift_query_q        <= 1'b0;
      gift_result_q       <= 1'b0;
      gift_deliver_from_q <= '0;
      gift_deliver_way_q  <= '0;
    end else begin
      gift_pick_valid_q <= !gift_busy_q && gift_arb_valid;
      gift_pick_q       <= (!gift_busy_q && gift_arb_valid) ? gift_arb_grant : '0;
      gift_pick_idx_q   <= gift_arb_idx;
      gift_query_q      <= gift_pick_valid_q;
      gift_result_q     <= gift_query_q;
      if (gift_pick_valid_q) begin
        gift_deliver_from_q <= HTID_W'(gift_pick_idx_q);
        gift_deliver_way_q  <= way[gift_pick_idx_q];
      end
      if (!gift_busy_q && gift_arb_valid) gift_busy_q <= 1'b1;
      else if (gift_result_q) gift_busy_q <= 1'b0;
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      gift_pick[t]  = gift_pick_q[t];
      gift_given[t] = gift_ok && gift_deliver_from_q == HTID_W'(t);
      gift_none[t]  = gift_result_q && !gift_ok && gift_deliver_from_q == HTID_W'(t);
      gift_set[t]   = gift_ok && gift_target == HTID_W'(t);
    end
  end

  // A parked tracker that starts without the promised way releases its giver a cycle later.
  logic              release_valid_q;
  logic [HTID_W-1:0] release_htid_q;
  logic              gift_used;

  assign gift_used = commit_i.victim_valid && commit_i.victim_from_valid
                  && commit_i.victim_from_htid == gift_from[slot_of(
      owner_commit.htid
  )];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_htid_q  <= '0;
    end else begin
      release_valid_q <= commit_start && in_trackers(
          owner_commit.htid
      ) && gift_valid[slot_of(
          owner_commit.htid
      )] && !gift_used;
      release_htid_q <= gift_from[slot_of(owner_commit.htid)];
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      gift_release[t] = release_valid_q && release_htid_q == HTID_W'(t);
    end
  end

  // SET HAS A WAY-WAIT TRACKER
  // Flags follow the commits a cycle late. A stale flag only delays a hand-over, because a
  // freed way always wakes the parked trackers of its set.
  logic [TRACKERS-1:0] set_match_q;
  logic                flag_update_q;
  logic                any_parked_way;

  assign any_parked_way = |(set_match_q & parked_way);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_match_q   <= '0;
      flag_update_q <= 1'b0;
      set_parked_q  <= '0;
    end else begin
      flag_update_q <= commit_start || commit_park;
      for (int t = 0; t < TRACKERS; t++) begin
        set_match_q[t] <= (cmt[t] || (!idle[t] && set[t] == commit_i.set));
        if (flag_update_q && set_match_q[t]) set_parked_q[t] <= any_parked_way;
      end
    end
  end

  // UNEXPECTED MESSAGES
  // A DAT flit is judged on its header, a cycle before its event, so a CopyBack or AtomicData
  // whose event is in this cycle no longer counts as awaited.
  logic    rsp_expected;
  logic    copy_back_now;
  logic    operand_now;
  logic    copy_back_accept;
  logic    operand_accept;
  rb_err_t rsp_err;

  assign rsp_expected = rsp_take_i || (rsp_ev_i.opcode == RSP_COMP_ACK && in_trackers(
      rsp_ev_i.htid
  ) && wait_ack[slot_of(
      rsp_ev_i.htid
  )]);

  assign copy_back_now = dat_ev_valid_i && dat_ev_i.opcode == DAT_COPY_BACK
                      && dat_ev_i.htid == dat_hdr_i.htid;
  assign operand_now = dat_ev_valid_i && dat_ev_i.opcode == DAT_ATOMIC_DATA
                    && dat_ev_i.htid == dat_hdr_i.htid;
  assign copy_back_accept = dat_hdr_i.opcode == DAT_COPY_BACK && wait_copy_back[slot_of(
      dat_hdr_i.htid
  )] && !copy_back_now;
  // Only the requester that was pulled may fill the slot.
  assign operand_accept = dat_hdr_i.opcode == DAT_ATOMIC_DATA && wait_operand[slot_of(
      dat_hdr_i.htid
  )] && req[slot_of(
      dat_hdr_i.htid
  )].src == dat_hdr_i.agent && !operand_now;
  assign dat_accept_o = dat_hdr_valid_i && in_trackers(
      dat_hdr_i.htid
  ) && (copy_back_accept || operand_accept);

  always_comb begin
    rsp_err      = '0;
    rsp_err.code = ERR_UNEXPECTED;
    rsp_err.info = {8'd0, 1'b0, rsp_ev_i.opcode, 8'(rsp_ev_i.agent), 8'(rsp_ev_i.htid)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= rsp_ev_valid_i && !rsp_expected;
      err_o       <= rsp_err;
    end
  end

  // SNOOP JOBS
  // A job leaves with the START commit whose plan snoops, so no tracker keeps a target vector.
  assign snp_job_valid_o = commit_start && commit_i.plan.snp_op != SNP_NONE;

  always_comb begin
    snp_job_o            = '0;
    snp_job_o.htid       = owner_commit.htid;
    snp_job_o.op         = commit_i.plan.snp_op;
    snp_job_o.targets    = commit_i.plan.snp_targets;
    snp_job_o.data_valid = commit_i.plan.snp_data_valid;
    snp_job_o.data_agent = commit_i.plan.snp_data_agent;
    snp_job_o.line       = commit_i.req.line;
    if (commit_i.plan.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) begin
      snp_job_o.fwd_agent  = commit_i.req.src;
      snp_job_o.fwd_txn_id = commit_i.req.txn_id;
    end
  end

  // I/O WRITE DONE
  // The port learns that a line write has finished once the memory port has taken it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_wdone_valid_o <= 1'b0;
      io_wdone_port_o  <= '0;
      io_wdone_slot_o  <= '0;
    end else begin
      io_wdone_valid_o <= mwr_taken_valid_i && in_trackers(
          mwr_taken_htid_i
      ) && io_write[slot_of(
          mwr_taken_htid_i
      )];
      io_wdone_port_o <= req[slot_of(mwr_taken_htid_i)].src[IO_W-1:0];
      io_wdone_slot_o <= req[slot_of(mwr_taken_htid_i)].txn_id;
    end
  end

  // BAD ATOMIC
  // The filter answers a bad size, alignment or opcode with an error plan, and
  // the log learns of it as that plan starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_atomic_valid_o <= 1'b0;
      bad_atomic_o       <= '0;
    end else begin
      bad_atomic_valid_o <= commit_start && commit_i.plan.txn == TXN_ERROR
                            && commit_i.req.op == REQ_ATOMIC;
      bad_atomic_o.code <= ERR_BAD_ATOMIC;
      bad_atomic_o.info <= {12'd0, 8'(commit_i.req.txn_id), 8'(commit_i.req.src)};
    end
  end

  // RETRY READ PORT
  // Read at A0, so the arbiter has the line for the bank address at A1.
  assign retry_rd_req_o = req[slot_of(retry_rd_htid_i)];

  // OWNER VIEW
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      owner_valid_o[t]    = owner[t];
      owner_line_o[t]     = req[t].line;
      pin_valid_o[t]      = pin[t];
      pin_way_o[t]        = way[t];
      gift_valid_o[t]     = gift_valid[t];
      gift_way_o[t]       = gift_way[t];
      gift_from_htid_o[t] = gift_from[t];
    end
    for (int b = 0; b < BI_ENTRIES; b++) begin
      owner_valid_o[TRACKERS+b] = bi_owner[b];
      owner_line_o[TRACKERS+b]  = bi_line[b];
    end
  end

  `include "rb_assert.svh"
  // COMMIT PROTOCOL
  `RB_ASSERT_IMPL(a_commit_known, commit_valid_i, !$isunknown(commit_i.action) && !$isunknown
                  (commit_i.kind) && !$isunknown(commit_i.htid))
  `RB_ASSERT_IMPL(a_owner_is_named, commit_valid_i && !bi_move_valid,
                  commit_owner_i == commit_i.htid)
  `RB_ASSERT_IMPL(a_owner_is_handover, bi_move_valid, commit_owner_i == bi_move_to)
  `RB_ASSERT_IMPL(a_start_park_tracker, commit_start || commit_park, in_trackers(owner_commit.htid))
  `RB_ASSERT_IMPL(a_new_owner_allocated, (commit_start || commit_park) && commit_i.kind == PK_NEW,
                  idle[slot_of(owner_commit.htid)] && !free_map[slot_of(owner_commit.htid)])
  `RB_ASSERT_IMPL(a_replay_takes_over, (commit_start || commit_park) && commit_i.kind == PK_REPLAY,
                  takes_replay[slot_of(owner_commit.htid)])
  `RB_ASSERT_IMPL(a_retry_parked, (commit_start || commit_park) && commit_i.kind == PK_RETRY,
                  parked[slot_of(owner_commit.htid)])
  // The engine checks that a BI entry named by a LINK still takes one.
  `RB_ASSERT_IMPL(a_link_owner, commit_link, in_trackers(commit_i.htid) ? takes_link[slot_of(
                  commit_i.htid)] : commit_i.htid < HTID_W'(HTIDS))
  `RB_ASSERT_IMPL(a_handover_tracker, victim_handover, in_trackers(commit_i.handover_htid
                  ) && takes_handover[slot_of(commit_i.handover_htid)])
  `RB_ASSERT_IMPL(a_victim_from_hands_over, commit_valid_i && commit_i.victim_from_valid,
                  commit_i.victim_valid && commit_i.victim_from_htid == commit_i.handover_htid)
  `RB_ASSERT_IMPL(
      a_txn_supported, commit_start,
      commit_i.plan.txn inside {TXN_READ, TXN_READ_UNIQUE, TXN_UPGRADE, TXN_COPY_BACK, TXN_EVICT, TXN_ATOMIC, TXN_ERROR, TXN_IO_READ, TXN_IO_WRITE})

  // SNOOPS
  `RB_ASSERT_IMPL(
      a_snoop_plan_txn, snp_job_valid_o,
      commit_i.plan.txn inside {TXN_READ, TXN_READ_UNIQUE, TXN_UPGRADE, TXN_ATOMIC, TXN_IO_READ, TXN_IO_WRITE})
  `RB_ASSERT_IMPL(a_snoop_has_targets, snp_job_valid_o, commit_i.plan.snp_targets != '0)
  `RB_ASSERT_IMPL(a_forward_one_target,
                  snp_job_valid_o && snp_job_o.op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}, $onehot
                  (commit_i.plan.snp_targets) && !commit_i.plan.snp_data_valid)
  // An Atomic also snoops its own requester, to collect a dirty copy.
  `RB_ASSERT_IMPL(a_snoop_not_requester,
                  snp_job_valid_o && !commit_i.req.io && commit_i.plan.txn != TXN_ATOMIC,
                  !commit_i.plan.snp_targets[commit_i.req.src])
  `RB_ASSERT_IMPL(a_snoop_done_waited, |snp_done_i[TRACKERS-1:0],
                  (snp_done_i[TRACKERS-1:0] & ~snoop_wait) == '0)
  `RB_ASSERT_IMPL(a_snoop_job_idle_htid, snp_job_valid_o, !snoop_wait[slot_of(owner_commit.htid)])
  `RB_ASSERT_IMPL(a_ack_one_owner,
                  rsp_take_i && rsp_ev_valid_i && rsp_ev_i.opcode == RSP_COMP_ACK && in_trackers(
                  rsp_ev_i.htid), !wait_ack[slot_of(rsp_ev_i.htid)])

  `RB_ASSERT_IMPL(a_copy_back_waited, dat_ev_valid_i && dat_ev_i.opcode == DAT_COPY_BACK,
                  in_trackers(dat_ev_i.htid) && wait_copy_back[slot_of(dat_ev_i.htid)])
  `RB_ASSERT_IMPL(a_operand_waited, dat_ev_valid_i && dat_ev_i.opcode == DAT_ATOMIC_DATA,
                  in_trackers(dat_ev_i.htid) && wait_operand[slot_of(dat_ev_i.htid)])
  `RB_ASSERT_IMPL(a_slot_done_expected, atm_slot_done_valid_i, in_trackers(atm_slot_done_htid_i))
  `RB_ASSERT_IMPL(a_line_done_expected, atm_line_done_valid_i, in_trackers(atm_line_done_htid_i))
  `RB_ASSERT_IMPL(a_old_done_expected, atm_old_done_valid_i, in_trackers(atm_old_done_htid_i))

  // DATA AND MEMORY SIDE
  `RB_ASSERT_IMPL(a_mrd_done_expected, mrd_done_valid_i, in_trackers(mrd_done_htid_i
                  ) && wait_mrd[slot_of(mrd_done_htid_i)])
  `RB_ASSERT_IMPL(a_mwr_taken_expected, mwr_taken_valid_i && in_trackers(mwr_taken_htid_i),
                  wait_taken[slot_of(mwr_taken_htid_i)])
  `RB_ASSERT_IMPL(a_mwr_taken_in_range, mwr_taken_valid_i, mwr_taken_htid_i < HTID_W'(HTIDS))
  `RB_ASSERT_IMPL(a_io_cmd_from_io,
                  commit_start && commit_i.plan.txn inside {TXN_IO_READ, TXN_IO_WRITE},
                  commit_i.req.io)
  `RB_ASSERT_IMPL(a_dat_sent_expected, dat_sent_valid_i, in_trackers(dat_sent_htid_i
                  ) && wait_sent[slot_of(dat_sent_htid_i)])

  `RB_ASSERT_KNOWN(a_outputs_known, {mrd_valid_o, mwr_valid_o, trk_rsp_valid_o, trk_dat_valid_o,
                                     snp_job_valid_o, dat_accept_o, handoff_valid_o, retry_valid_o,
                                     done_valid_o, atm_slot_valid_o, atm_run_valid_o,
                                     atm_old_valid_o, err_valid_o, can_reserve_o, handover_ok_o,
                                     bi_free_ok_o})
  `RB_ASSERT_KNOWN(a_owner_known, {owner_valid_o, pin_valid_o, gift_valid_o})

endmodule
