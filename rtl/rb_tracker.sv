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
    // a scrub invalidated an uncorrectable way
    input logic scrub_free_valid_i,
    input logic [SET_W-1:0] scrub_free_set_i,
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
    output logic [PART_W-1:0] retry_rd_part_o,
    // request side
    input logic [HTIDS-1:0] list_nonempty_i,
    output logic handoff_valid_o,
    output logic [HTID_W-1:0] handoff_htid_o,
    input logic handoff_ready_i,
    output logic retry_valid_o,
    output logic [HTID_W-1:0] retry_htid_o,
    output logic retry_decline_o,  // the retry replays a declined stash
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
    // bandwidth regulators
    input logic [PARTITIONS-1:0] bw_open_i,
    input logic [PARTITIONS-1:0] bw_enabled_i,
    output logic [PARTITIONS-1:0] bw_waiting_o,
    output logic [PARTITIONS-1:0] bw_rd_line_o,
    output logic [PARTITIONS-1:0][1:0] bw_wr_lines_o,
    output logic bw_bi_charge_o,
    output logic [PART_W-1:0] bw_bi_charge_part_o,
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
    output logic late_job_valid_o,
    output rb_snp_job_t late_job_o,
    input logic late_job_ready_i,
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
    output logic stash_placed_valid_o,
    output logic stash_declined_valid_o,
    output logic [PART_W-1:0] stash_answer_part_o,
    output logic stash_failed_valid_o,  // partial write stash whose memory read failed
    output logic [PART_W-1:0] stash_failed_part_o,
    output logic err_valid_o,
    output rb_err_t err_o,
    output logic bad_atomic_valid_o,
    output rb_err_t bad_atomic_o
);

  localparam int MRD_W = $bits(rb_mem_rd_t);
  localparam int RSP_W = $bits(rb_rsp_flit_t);
  localparam int DAT_W = $bits(rb_dat_hdr_t);
  localparam int IO_CMD_W = $bits(rb_io_cmd_t);
  localparam int FREE_W = HTID_W + SET_W;
  localparam int RUN_W = $bits(rb_atomic_run_t);
  localparam int JOB_W = $bits(rb_snp_job_t);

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
  logic       [TRACKERS-1:0]               run_req;
  logic       [TRACKERS-1:0][   RUN_W-1:0] run_data;
  logic       [TRACKERS-1:0]               old_req;
  logic       [TRACKERS-1:0]               old_write;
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
  logic       [TRACKERS-1:0]               set_parked;
  logic       [TRACKERS-1:0]               offer_answer;
  logic       [TRACKERS-1:0]               decline_done;
  logic       [TRACKERS-1:0]               late_job_grant;
  logic       [TRACKERS-1:0]               decline_grant;
  logic       [TRACKERS-1:0]               wdone_grant;

  logic       [TRACKERS-1:0]               mrd_req;
  logic       [TRACKERS-1:0][   MRD_W-1:0] mrd_data;
  logic       [TRACKERS-1:0]               mrd_charge_only;
  logic       [TRACKERS-1:0]               mrd_pays_write;
  logic       [TRACKERS-1:0]               mwr_req;
  rb_mem_wr_t [TRACKERS-1:0]               mwr_entry;
  logic       [TRACKERS-1:0]               mwr_paid;
  logic       [TRACKERS-1:0]               paced;
  logic       [TRACKERS-1:0]               mwr_masked;
  logic       [TRACKERS-1:0]               rsp_req;
  logic       [TRACKERS-1:0][   RSP_W-1:0] rsp_data;
  logic       [TRACKERS-1:0]               dat_req;
  logic       [TRACKERS-1:0][   DAT_W-1:0] dat_data;
  logic       [TRACKERS-1:0]               handoff_req;
  logic       [TRACKERS-1:0]               free_req;
  logic       [TRACKERS-1:0]               done_req;
  logic       [TRACKERS-1:0]               gift_req;
  logic       [TRACKERS-1:0]               owner;
  logic       [TRACKERS-1:0]               pin;
  logic       [TRACKERS-1:0][   WAY_W-1:0] way;
  logic       [TRACKERS-1:0][   SET_W-1:0] set;
  rb_req_t    [TRACKERS-1:0]               req;
  logic       [TRACKERS-1:0][  PART_W-1:0] partition;
  logic       [TRACKERS-1:0][  PART_W-1:0] done_partition;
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
  logic       [TRACKERS-1:0]               wait_tgt_ack;
  logic       [TRACKERS-1:0]               wait_copy_back;
  logic       [TRACKERS-1:0]               wait_mrd;
  logic       [TRACKERS-1:0]               wait_taken;
  logic       [TRACKERS-1:0]               wait_sent;
  logic       [TRACKERS-1:0]               snoop_wait;
  logic       [TRACKERS-1:0]               late_job_req;
  logic       [TRACKERS-1:0][   JOB_W-1:0] late_job;
  logic       [TRACKERS-1:0]               decline_req;
  logic       [TRACKERS-1:0]               wdone_req;
  logic       [TRACKERS-1:0]               stash_answer;
  logic       [TRACKERS-1:0]               stash_accepted;
  logic       [TRACKERS-1:0]               stash_failed;

  logic                                    free_valid;
  logic       [  FREE_W-1:0]               free_out;
  logic                                    commit_start;
  logic                                    commit_decline;
  logic       [  HTID_W-1:0]               gift_deliver_from;
  logic       [   WAY_W-1:0]               gift_deliver_way;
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

  // A decline replay only takes T out of the entry. Its tracker is still running, so the commit
  // is no start for the trackers, the pool or the way hand-over.
  assign commit_decline  = commit_valid_i && commit_i.kind == PK_DECLINE;
  assign commit_start    = commit_valid_i && commit_i.action == ACT_START && !commit_decline;
  assign commit_park     = commit_valid_i && commit_i.action == ACT_PARK;
  assign commit_link     = commit_valid_i && commit_i.action == ACT_LINK;
  assign victim_handover = commit_valid_i && commit_i.victim_valid;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      cmt[t]          = (commit_start || commit_park) && owner_commit.htid == HTID_W'(t);
      link[t]         = commit_link && commit_i.htid == HTID_W'(t);
      handover[t]     = victim_handover && commit_i.handover_htid == HTID_W'(t);
      unreserve[t]    = bi_free_valid && bi_free_htid == HTID_W'(t);
      decline_done[t] = commit_decline && owner_commit.htid == HTID_W'(t);
    end
  end

  // INBOUND EVENT DECODE
  // A CompAck that retires a forward also reaches its tracker, which is still snooping and ignores
  // it, so the engine's late take is kept off this path. An offer answer is a SnpResp that the
  // engine takes, and its accept bit, txn_id and sender are read by the tracker waiting for it.
  logic               offer_accept;
  logic [  TXN_W-1:0] offer_txn_id;
  logic [AGENT_W-1:0] ack_agent;

  assign offer_accept = rsp_stash_accept(rsp_ev_i);
  assign offer_txn_id = rsp_ev_i.txn_id;
  assign ack_agent    = rsp_ev_i.agent;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      ack[t] = rsp_ev_valid_i && rsp_ev_i.opcode == RSP_COMP_ACK && rsp_ev_i.htid == HTID_W'(t);
      offer_answer[t] = rsp_ev_valid_i && rsp_take_i && rsp_ev_i.opcode == RSP_SNP_RESP
                     && rsp_ev_i.htid == HTID_W'(t);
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
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) paced[t] = bw_enabled_i[partition[t]];
  end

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
        .set_parked_i     (set_parked[t]),
        .list_nonempty_i  (list_nonempty_i[t]),
        .snp_done_i       (snp_done_i[t]),
        .snp_data_i       (snp_data_i[t]),
        .snp_dirty_i      (snp_dirty_i[t]),
        .snp_fwd_failed_i (snp_fwd_failed_i[t]),
        .bw_enabled_i     (paced[t]),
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
        .gift_way_i       (gift_deliver_way),
        .gift_from_i      (gift_deliver_from),
        .gift_release_i   (gift_release[t]),
        .offer_answer_i   (offer_answer[t]),
        .offer_accept_i   (offer_accept),
        .offer_txn_id_i   (offer_txn_id),
        .ack_agent_i      (ack_agent),
        .decline_done_i   (decline_done[t]),
        .late_job_grant_i (late_job_grant[t]),
        .decline_grant_i  (decline_grant[t]),
        .wdone_grant_i    (wdone_grant[t]),
        .mrd_req_o        (mrd_req[t]),
        .mrd_o            (mrd_data[t]),
        .mrd_charge_only_o(mrd_charge_only[t]),
        .mrd_pays_write_o (mrd_pays_write[t]),
        .mwr_req_o        (mwr_req[t]),
        .mwr_o            (mwr_entry[t]),
        .mwr_paid_o       (mwr_paid[t]),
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
        .done_partition_o (done_partition[t]),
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
        .wait_tgt_ack_o   (wait_tgt_ack[t]),
        .wait_copy_back_o (wait_copy_back[t]),
        .wait_mrd_o       (wait_mrd[t]),
        .wait_taken_o     (wait_taken[t]),
        .wait_sent_o      (wait_sent[t]),
        .wait_operand_o   (wait_operand[t]),
        .snoop_wait_o     (snoop_wait[t]),
        .late_job_req_o   (late_job_req[t]),
        .late_job_o       (late_job[t]),
        .decline_req_o    (decline_req[t]),
        .wdone_req_o      (wdone_req[t]),
        .stash_answer_o   (stash_answer[t]),
        .stash_accepted_o (stash_accepted[t]),
        .stash_failed_o   (stash_failed[t])
    );
  end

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
  logic       [        BI_W:0]             bi_free_soon;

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

  logic              bi_charge;
  logic [PART_W-1:0] bi_charge_part;

  rb_bi_engine u_bi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_bi_i        (take_bi_i),
      .bi_free_ok_o     (bi_free_ok_o),
      .bi_free_id_o     (bi_free_id_o),
      .bi_free_soon_o   (bi_free_soon),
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
      .free_htid_o      (bi_free_htid),
      .bw_charge_o      (bi_charge),
      .bw_charge_part_o (bi_charge_part)
  );

  assign list_move_valid_o = bi_move_valid;
  assign list_move_to_o    = bi_move_to;

  // The engine's charge follows the memory port's ready, so it is registered here before it
  // crosses to the regulator.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_bi_charge_o      <= 1'b0;
      bw_bi_charge_part_o <= '0;
    end else begin
      bw_bi_charge_o      <= bi_charge;
      bw_bi_charge_part_o <= bi_charge_part;
    end
  end

  // RESOURCE SCHEDULERS
  logic              park_retry_valid;
  logic              park_retry_ready;
  logic [HTID_W-1:0] park_retry_htid;

  rb_trk_resources u_resources (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mrd_req_i         (mrd_req),
      .mrd_i             (mrd_data),
      .mrd_charge_only_i (mrd_charge_only),
      .mrd_pays_write_i  (mrd_pays_write),
      .mwr_req_i         (mwr_req),
      .mwr_i             (mwr_entry),
      .mwr_paid_i        (mwr_paid),
      .mwr_masked_i      (mwr_masked),
      .io_cmd_req_i      (io_cmd_req),
      .io_cmd_i          (io_cmd_data),
      .rsp_req_i         (rsp_req),
      .rsp_i             (rsp_data),
      .dat_req_i         (dat_req),
      .dat_i             (dat_data),
      .handoff_req_i     (handoff_req),
      .free_req_i        (free_req),
      .set_i             (set),
      .done_req_i        (done_req),
      .partition_i       (partition),
      .done_partition_i  (done_partition),
      .slot_req_i        (slot_req),
      .run_req_i         (run_req),
      .run_i             (run_data),
      .old_req_i         (old_req),
      .old_write_i       (old_write),
      .io_write_i        (io_write),
      .late_job_req_i    (late_job_req),
      .late_job_i        (late_job),
      .decline_req_i     (decline_req),
      .wdone_req_i       (wdone_req),
      .req_i             (req),
      .commit_start_i    (commit_start),
      .commit_i          (owner_commit),
      .mrd_grant_o       (mrd_grant),
      .mwr_grant_o       (mwr_grant),
      .io_cmd_grant_o    (io_cmd_grant),
      .rsp_grant_o       (rsp_grant),
      .dat_grant_o       (dat_grant),
      .handoff_grant_o   (handoff_grant),
      .free_grant_o      (free_grant),
      .done_grant_o      (done_grant),
      .slot_grant_o      (slot_grant),
      .run_grant_o       (run_grant),
      .old_grant_o       (old_grant),
      .late_job_grant_o  (late_job_grant),
      .decline_grant_o   (decline_grant),
      .wdone_grant_o     (wdone_grant),
      .bw_open_i         (bw_open_i),
      .bw_enabled_i      (bw_enabled_i),
      .bw_waiting_o      (bw_waiting_o),
      .bw_rd_line_o      (bw_rd_line_o),
      .bw_wr_lines_o     (bw_wr_lines_o),
      .bi_mwr_valid_i    (bi_mwr_valid),
      .bi_mwr_ready_o    (bi_mwr_ready),
      .bi_mwr_i          (bi_mwr),
      .bi_handoff_valid_i(bi_handoff_valid),
      .bi_handoff_ready_o(bi_handoff_ready),
      .bi_handoff_htid_i (bi_handoff_htid),
      .snp_job_valid_o   (snp_job_valid_o),
      .snp_job_o         (snp_job_o),
      .late_job_valid_o  (late_job_valid_o),
      .late_job_o        (late_job_o),
      .late_job_ready_i  (late_job_ready_i),
      .mrd_valid_o       (mrd_valid_o),
      .mrd_o             (mrd_o),
      .mrd_ready_i       (mrd_ready_i),
      .mwr_valid_o       (mwr_valid_o),
      .mwr_o             (mwr_o),
      .mwr_ready_i       (mwr_ready_i),
      .mwr_taken_valid_i (mwr_taken_valid_i),
      .mwr_taken_htid_i  (mwr_taken_htid_i),
      .rsp_valid_o       (trk_rsp_valid_o),
      .rsp_o             (trk_rsp_o),
      .rsp_ready_i       (trk_rsp_ready_i),
      .dat_valid_o       (trk_dat_valid_o),
      .dat_o             (trk_dat_o),
      .dat_ready_i       (trk_dat_ready_i),
      .io_cmd_valid_o    (io_cmd_valid_o),
      .io_cmd_o          (io_cmd_o),
      .io_cmd_ready_i    (io_cmd_ready_i),
      .io_landed_valid_i (io_landed_valid_i),
      .io_landed_htid_i  (io_landed_htid_i),
      .io_landed_strb_i  (io_landed_strb_i),
      .io_wdone_valid_o  (io_wdone_valid_o),
      .io_wdone_port_o   (io_wdone_port_o),
      .io_wdone_slot_o   (io_wdone_slot_o),
      .park_retry_valid_i(park_retry_valid),
      .park_retry_ready_o(park_retry_ready),
      .park_retry_htid_i (park_retry_htid),
      .retry_valid_o     (retry_valid_o),
      .retry_htid_o      (retry_htid_o),
      .retry_decline_o   (retry_decline_o),
      .retry_ready_i     (retry_ready_i),
      .handoff_valid_o   (handoff_valid_o),
      .handoff_htid_o    (handoff_htid_o),
      .handoff_ready_i   (handoff_ready_i),
      .free_valid_o      (free_valid),
      .free_o            (free_out),
      .done_valid_o      (done_valid_o),
      .done_partition_o  (done_partition_o),
      .atm_slot_valid_o  (atm_slot_valid_o),
      .atm_slot_htid_o   (atm_slot_htid_o),
      .atm_slot_ready_i  (atm_slot_ready_i),
      .atm_run_valid_o   (atm_run_valid_o),
      .atm_run_o         (atm_run_o),
      .atm_run_ready_i   (atm_run_ready_i),
      .atm_old_valid_o   (atm_old_valid_o),
      .atm_old_htid_o    (atm_old_htid_o),
      .atm_old_write_o   (atm_old_write_o),
      .atm_old_ready_i   (atm_old_ready_i)
  );

  // PARKED TRACKERS
  logic              gift_query_q;
  logic [ SET_W-1:0] gift_query_set;
  logic              gift_found;
  logic [HTID_W-1:0] gift_target;
  logic              gift_mark;

  rb_trk_park u_park (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_valid_i    (commit_valid_i),
      .commit_i          (owner_commit),
      .free_valid_i      (free_valid),
      .free_set_i        (free_out[SET_W-1:0]),
      .scrub_free_valid_i(scrub_free_valid_i),
      .scrub_free_set_i  (scrub_free_set_i),
      .gift_query_i      (gift_query_q),
      .gift_query_set_i  (gift_query_set),
      .gift_found_o      (gift_found),
      .gift_htid_o       (gift_target),
      .gift_mark_i       (gift_mark),
      .gift_mark_htid_i  (gift_target),
      .bi_ready_i        (bi_free_ok_o && handover_ok_o),
      .bi_free_soon_i    (bi_free_soon),
      .bi_wait_o         (bi_wait_o),
      .retry_valid_o     (park_retry_valid),
      .retry_htid_o      (park_retry_htid),
      .retry_ready_i     (park_retry_ready),
      .park_full_o       (park_full_o)
  );

  // WAY HAND-OVER
  rb_trk_gift u_gift (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_start_i  (commit_start),
      .commit_park_i   (commit_park),
      .commit_i        (owner_commit),
      .cmt_i           (cmt),
      .gift_req_i      (gift_req),
      .idle_i          (idle),
      .set_i           (set),
      .way_i           (way),
      .parked_way_i    (parked_way),
      .gift_valid_i    (gift_valid),
      .gift_from_i     (gift_from),
      .gift_query_o    (gift_query_q),
      .gift_query_set_o(gift_query_set),
      .gift_found_i    (gift_found),
      .gift_htid_i     (gift_target),
      .gift_mark_o     (gift_mark),
      .gift_pick_o     (gift_pick),
      .gift_given_o    (gift_given),
      .gift_none_o     (gift_none),
      .gift_set_o      (gift_set),
      .deliver_way_o   (gift_deliver_way),
      .deliver_from_o  (gift_deliver_from),
      .gift_release_o  (gift_release),
      .set_parked_o    (set_parked)
  );

  // MESSAGE CHECKS
  rb_trk_check u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rsp_take_i        (rsp_take_i),
      .rsp_ev_valid_i    (rsp_ev_valid_i),
      .rsp_ev_i          (rsp_ev_i),
      .dat_hdr_valid_i   (dat_hdr_valid_i),
      .dat_hdr_i         (dat_hdr_i),
      .dat_ev_valid_i    (dat_ev_valid_i),
      .dat_ev_i          (dat_ev_i),
      .dat_accept_o      (dat_accept_o),
      .wait_ack_i        (wait_ack),
      .wait_tgt_ack_i    (wait_tgt_ack),
      .wait_copy_back_i  (wait_copy_back),
      .wait_operand_i    (wait_operand),
      .req_i             (req),
      .commit_start_i    (commit_start),
      .commit_i          (commit_i),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o),
      .bad_atomic_valid_o(bad_atomic_valid_o),
      .bad_atomic_o      (bad_atomic_o)
  );

  // STASH COUNTER EVENTS
  // The partitions are ORed because at most one offer answer and one failed read arrive in a
  // cycle.
  logic [PART_W-1:0] answer_part;
  logic [PART_W-1:0] failed_part;

  always_comb begin
    answer_part = '0;
    failed_part = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      answer_part |= stash_answer[t] ? partition[t] : '0;
      failed_part |= stash_failed[t] ? partition[t] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_placed_valid_o   <= 1'b0;
      stash_declined_valid_o <= 1'b0;
      stash_answer_part_o    <= '0;
      stash_failed_valid_o   <= 1'b0;
      stash_failed_part_o    <= '0;
    end else begin
      stash_placed_valid_o   <= |(stash_answer & stash_accepted);
      stash_declined_valid_o <= |(stash_answer & ~stash_accepted);
      stash_answer_part_o    <= answer_part;
      stash_failed_valid_o   <= |stash_failed;
      stash_failed_part_o    <= failed_part;
    end
  end

  // RETRY READ PORT
  // Read at A0, so the arbiter has the line for the bank address at A1.
  assign retry_rd_req_o  = req[slot_of(retry_rd_htid_i)];
  assign retry_rd_part_o = partition[slot_of(retry_rd_htid_i)];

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
                  commit_i.htid)] : is_htid(commit_i.htid))
  `RB_ASSERT_IMPL(a_handover_tracker, victim_handover, in_trackers(commit_i.handover_htid
                  ) && takes_handover[slot_of(commit_i.handover_htid)])
  `RB_ASSERT_IMPL(a_victim_from_hands_over, commit_valid_i && commit_i.victim_from_valid,
                  commit_i.victim_valid && commit_i.victim_from_htid == commit_i.handover_htid)
  `RB_ASSERT_IMPL(
      a_txn_supported, commit_start,
      commit_i.plan.txn inside {TXN_READ, TXN_READ_UNIQUE, TXN_UPGRADE, TXN_COPY_BACK, TXN_EVICT, TXN_ATOMIC, TXN_ERROR, TXN_IO_READ, TXN_IO_WRITE, TXN_STASH})
  // A decline replay names its own running tracker and changes nothing but the entry.
  `RB_ASSERT_IMPL(a_decline_own_tracker, commit_decline,
                  commit_i.action == ACT_START && in_trackers(owner_commit.htid) && !idle[slot_of(
                  owner_commit.htid)])
  `RB_ASSERT_IMPL(a_decline_changes_entry_only, commit_decline,
                  !commit_i.victim_valid && commit_i.plan.snp_op == SNP_NONE && is_stash(
                  commit_i.req.op))

  // SNOOPS
  `RB_ASSERT_IMPL(a_snoop_done_waited, |snp_done_i[TRACKERS-1:0],
                  (snp_done_i[TRACKERS-1:0] & ~snoop_wait) == '0)
  `RB_ASSERT_IMPL(a_snoop_job_idle_htid, snp_job_valid_o, !snoop_wait[slot_of(owner_commit.htid)])

  `RB_ASSERT_IMPL(a_late_job_tracker, late_job_valid_o, in_trackers(late_job_o.htid))

  // STASHES
  `RB_ASSERT(a_one_offer_answer, $onehot0(stash_answer))
  `RB_ASSERT(a_answer_is_offer, (stash_answer & ~offer_answer) == '0)
  `RB_ASSERT(a_one_failed_read, $onehot0(stash_failed))

  `RB_ASSERT_IMPL(a_slot_done_expected, atm_slot_done_valid_i, in_trackers(atm_slot_done_htid_i))
  `RB_ASSERT_IMPL(a_line_done_expected, atm_line_done_valid_i, in_trackers(atm_line_done_htid_i))
  `RB_ASSERT_IMPL(a_old_done_expected, atm_old_done_valid_i, in_trackers(atm_old_done_htid_i))

  // DATA AND MEMORY SIDE
  `RB_ASSERT_IMPL(a_mrd_done_expected, mrd_done_valid_i, in_trackers(mrd_done_htid_i
                  ) && wait_mrd[slot_of(mrd_done_htid_i)])
  `RB_ASSERT_IMPL(a_mwr_taken_expected, mwr_taken_valid_i && in_trackers(mwr_taken_htid_i),
                  wait_taken[slot_of(mwr_taken_htid_i)])
  `RB_ASSERT_IMPL(a_io_cmd_from_io,
                  commit_start && commit_i.plan.txn inside {TXN_IO_READ, TXN_IO_WRITE},
                  commit_i.req.io)
  `RB_ASSERT_IMPL(a_dat_sent_expected, dat_sent_valid_i, in_trackers(dat_sent_htid_i
                  ) && wait_sent[slot_of(dat_sent_htid_i)])

  `RB_ASSERT_KNOWN(a_outputs_known, {mrd_valid_o, mwr_valid_o, trk_rsp_valid_o, trk_dat_valid_o,
                                     snp_job_valid_o, dat_accept_o, handoff_valid_o, retry_valid_o,
                                     done_valid_o, atm_slot_valid_o, atm_run_valid_o,
                                     atm_old_valid_o, err_valid_o, can_reserve_o, handover_ok_o,
                                     bi_free_ok_o, late_job_valid_o, stash_placed_valid_o,
                                     stash_declined_valid_o, stash_failed_valid_o})
  `RB_ASSERT_KNOWN(a_owner_known, {owner_valid_o, pin_valid_o, gift_valid_o})

endmodule
