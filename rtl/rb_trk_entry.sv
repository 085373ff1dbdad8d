// One tracker: the line record, its life from start to free, and one state machine per type.
module rb_trk_entry
  import rb_pkg::*;
#(
    parameter int IDX = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // commits
    input logic cmt_i,  // START or PARK naming this tracker
    input logic cmt_pin_i,  // the commit pins its way to this tracker
    input logic link_i,  // LINK naming this tracker
    input logic handover_i,  // reserved for a BI entry's handover
    input logic unreserve_i,  // that BI entry drained with an empty list
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, victim fields not read here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic set_parked_i,  // a way-wait tracker is parked on this set
    input logic list_nonempty_i,
    // snoop engine, per HTID
    input logic snp_done_i,
    input logic snp_data_i,
    input logic snp_dirty_i,
    input logic snp_fwd_failed_i,
    input logic bw_enabled_i,  // the regulator of this tracker's partition
    // events
    input logic ack_i,
    input logic [AGENT_W-1:0] ack_agent_i,  // sender of ack_i
    input logic copy_back_i,
    input logic copy_back_dirty_i,
    input logic mrd_done_i,
    input logic mrd_err_i,
    input logic mwr_taken_i,
    input logic dat_sent_i,
    input logic io_read_out_i,
    input logic io_landed_i,
    input logic operand_i,  // AtomicData taken into this tracker's slot
    input logic slot_done_i,
    input logic line_done_i,
    input logic old_done_i,
    // stash offers, the answer fields broadcast
    input logic offer_answer_i,  // a SnpResp for this HTID taken by the snoop engine
    input logic offer_accept_i,
    input logic [TXN_W-1:0] offer_txn_id_i,
    input logic decline_done_i,  // the decline replay of this tracker committed
    // grants
    input logic mrd_grant_i,
    input logic mwr_grant_i,
    input logic rsp_grant_i,
    input logic dat_grant_i,
    input logic io_cmd_grant_i,
    input logic handoff_grant_i,
    input logic free_grant_i,
    input logic done_grant_i,
    input logic gift_pick_i,
    input logic slot_grant_i,
    input logic run_grant_i,
    input logic old_grant_i,
    input logic late_job_grant_i,
    input logic wdone_grant_i,
    input logic decline_grant_i,
    // way hand-over
    input logic gift_given_i,  // this tracker's way went to a parked one
    input logic gift_none_i,  // no parked tracker took it
    input logic gift_set_i,  // this parked tracker receives a way
    input logic [WAY_W-1:0] gift_way_i,
    input logic [HTID_W-1:0] gift_from_i,
    input logic gift_release_i,  // the receiver started without the way
    // requests
    output logic mrd_req_o,
    output rb_mem_rd_t mrd_o,
    output logic mrd_charge_only_o,
    output logic mrd_pays_write_o,
    output logic mwr_req_o,
    output rb_mem_wr_t mwr_o,
    output logic mwr_paid_o,
    output logic rsp_req_o,
    output rb_rsp_flit_t rsp_o,
    output logic dat_req_o,
    output rb_dat_hdr_t dat_o,
    output logic mwr_masked_o,
    output logic io_cmd_req_o,
    output rb_io_cmd_t io_cmd_o,
    output logic io_write_o,
    output logic handoff_req_o,
    output logic free_req_o,
    output logic done_req_o,
    output logic [PART_W-1:0] done_partition_o,  // of the request that finished
    output logic gift_req_o,
    output logic slot_req_o,
    output logic run_req_o,
    output rb_atomic_run_t run_o,
    output logic old_req_o,
    output logic old_write_o,
    output logic late_job_req_o,
    output rb_snp_job_t late_job_o,
    output logic wdone_req_o,  // an accepted write stash lets B go without a memory write
    output logic decline_req_o,
    // stash events
    output logic stash_answer_o,
    output logic stash_accepted_o,
    output logic stash_failed_o,
    // record
    output logic owner_o,
    output logic pin_o,
    output logic [WAY_W-1:0] way_o,
    output logic [SET_W-1:0] set_o,
    output rb_req_t req_o,
    output logic [PART_W-1:0] partition_o,
    output logic parked_o,
    output logic parked_way_o,
    output logic gift_valid_o,
    output logic [WAY_W-1:0] gift_way_o,
    output logic [HTID_W-1:0] gift_from_o,
    // protocol view
    output logic idle_o,
    output logic takes_link_o,
    output logic takes_replay_o,
    output logic takes_handover_o,
    output logic wait_ack_o,  // the requester's CompAck
    output logic wait_tgt_ack_o,  // the stash target's CompAck
    output logic wait_copy_back_o,
    output logic wait_mrd_o,
    output logic wait_taken_o,
    output logic wait_sent_o,
    output logic wait_operand_o,
    output logic snoop_wait_o
);

  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(DRAIN_CYCLES - 1);

  typedef enum logic [3:0] {
    L_IDLE        = 4'd0,
    L_RESERVED    = 4'd1,  // handover tracker of a BI entry
    L_ACTIVE      = 4'd2,
    L_PARKED      = 4'd3,
    L_GIFT_REQ    = 4'd4,
    L_GIFT_WAIT   = 4'd5,
    L_GIFT        = 4'd6,  // way promised to a parked tracker, line still owned
    L_HANDOFF_REQ = 4'd7,
    L_HANDOFF     = 4'd8,
    L_DRAIN       = 4'd9,  // not matchable, still takes a LINK
    L_FREE_REQ    = 4'd10
  } life_e;

  life_e                   life_q;
  life_e                   life_d;
  life_e                   finish_next;
  logic      [DRAIN_W-1:0] drain_q;
  logic      [DRAIN_W-1:0] drain_d;
  logic                    done_pending_q;
  logic      [ PART_W-1:0] done_partition_q;
  logic                    owner_q;
  logic                    pin_q;
  logic                    has_way_q;  // the filter placed this line in way_q
  rb_req_t                 req_q;
  logic      [ PART_W-1:0] partition_q;
  logic      [  WAY_W-1:0] way_q;
  rb_park_e                park_q;
  logic                    gift_valid_q;
  logic      [  WAY_W-1:0] gift_way_q;
  logic      [ HTID_W-1:0] gift_from_q;

  logic                    start;
  logic                    has_list;
  logic                    txn_done;
  logic                    done_ready;
  logic                    read_start;
  logic                    upgrade_start;
  logic                    copy_back_start;
  logic                    error_start;
  logic                    io_start;
  logic                    atomic_start;

  logic                    rd_mrd_req;
  logic                    rd_wait_mrd;
  logic                    rd_wait_sent;
  logic                    rd_dat_req;
  rb_moesi_e               rd_dat_state;
  logic                    rd_dat_poison;
  logic                    rd_wait_ack;
  logic                    rd_snoop_wait;
  logic                    rd_busy;
  logic                    rd_done;
  logic                    up_rsp_req;
  rb_moesi_e               up_rsp_state;
  logic                    up_wait_ack;
  logic                    up_snoop_wait;
  logic                    up_busy;
  logic                    up_done;
  logic                    cb_rsp_req;
  logic                    cb_rsp_pull;
  logic                    cb_wait_ack;
  logic                    cb_busy;
  logic                    cb_done;
  logic                    er_rsp_req;
  logic                    er_busy;
  logic                    er_done;
  logic                    io_mrd_req;
  logic                    io_cmd_write;
  logic                    io_cmd_err;
  logic                    io_mwr_req;
  logic                    io_wait_mrd;
  logic                    io_wait_taken;
  logic                    io_wait_read_out;
  logic                    io_wait_landed;
  logic                    io_snoop_wait;
  logic                    io_busy;
  logic                    io_done;
  logic                    at_rsp_req;
  logic                    at_mrd_req;
  logic                    at_charge_only;
  logic                    at_mwr_req;
  logic                    at_mwr_paid;
  logic                    at_dat_req;
  logic                    at_dat_poison;
  logic                    at_wait_mrd;
  logic                    at_wait_taken;
  logic                    at_wait_sent;
  logic                    at_wait_ack;
  logic                    at_snoop_wait;
  logic                    at_busy;
  logic                    at_done;
  logic                    cb_mwr_req;
  logic                    cb_wait_taken;

  function automatic logic owns_line(life_e life);
    return life inside {L_ACTIVE, L_PARKED, L_GIFT_REQ, L_GIFT_WAIT, L_GIFT, L_HANDOFF_REQ,
                        L_HANDOFF};
  endfunction

  // The pin drops as the drain ends, so the way is never seen pinned after its free.
  function automatic logic pins_way(life_e life);
    return life inside {L_ACTIVE, L_GIFT_REQ, L_GIFT_WAIT, L_GIFT, L_HANDOFF_REQ, L_HANDOFF,
                        L_DRAIN};
  endfunction

  logic                     life_cmt;
  logic                     stash_start;
  logic                     req_ack;
  logic                     tgt_ack;
  logic                     io_late_job_req;
  logic                     io_dat_req;
  logic       [  TXN_W-1:0] io_txn_id;
  logic                     io_wdone_req;
  logic                     io_decline_req;
  logic                     io_answer;
  logic                     io_accepted;
  logic                     io_wait_tgt_ack;
  logic                     io_wait_sent;
  logic                     stash_rsp_req;
  logic                     stash_late_job_req;
  rb_snp_op_e               stash_late_job_op;
  logic       [AGENT_W-1:0] stash_late_job_agent;
  logic                     stash_mrd_req;
  logic                     stash_dat_req;
  rb_moesi_e                stash_dat_state;
  logic                     stash_dat_poison;
  logic       [  TXN_W-1:0] stash_txn_id;
  logic                     stash_mwr_req;
  logic                     stash_decline_req;
  logic                     stash_answer;
  logic                     stash_accepted;
  logic                     stash_wait_req_ack;
  logic                     stash_wait_tgt_ack;
  logic                     stash_wait_mrd;
  logic                     stash_wait_taken;
  logic                     stash_wait_sent;
  logic                     stash_snoop_wait;
  logic                     stash_busy;
  logic                     stash_done;

  // TRANSACTION TYPE
  assign life_cmt        = cmt_i && (commit_i.kind != PK_DECLINE);
  assign start           = life_cmt && (commit_i.action == ACT_START);
  assign read_start      = start && (commit_i.plan.txn inside {TXN_READ, TXN_READ_UNIQUE});
  assign upgrade_start   = start && (commit_i.plan.txn == TXN_UPGRADE);
  assign copy_back_start = start && (commit_i.plan.txn inside {TXN_COPY_BACK, TXN_EVICT});
  assign error_start     = start && (commit_i.plan.txn == TXN_ERROR);
  assign io_start        = start && (commit_i.plan.txn inside {TXN_IO_READ, TXN_IO_WRITE});
  assign atomic_start    = start && (commit_i.plan.txn == TXN_ATOMIC);
  assign stash_start     = start && (commit_i.plan.txn == TXN_STASH);
  assign done_ready      = (life_q == L_ACTIVE) && !done_pending_q;
  assign txn_done        = |{rd_done, up_done, cb_done, er_done, at_done, io_done, stash_done};

  // CompAck senders
  assign req_ack         = ack_i && (ack_agent_i == req_q.src);
  assign tgt_ack         = ack_i && (ack_agent_i == req_q.stash_tgt);

  rb_trk_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (read_start),
      .plan_i          (commit_i.plan),
      .snp_done_i      (snp_done_i),
      .snp_data_i      (snp_data_i),
      .snp_dirty_i     (snp_dirty_i),
      .snp_fwd_failed_i(snp_fwd_failed_i),
      .mrd_grant_i     (mrd_grant_i && rd_mrd_req),
      .mrd_done_i      (mrd_done_i),
      .mrd_err_i       (mrd_err_i),
      .dat_grant_i     (dat_grant_i && rd_dat_req),
      .dat_sent_i      (dat_sent_i),
      .ack_i           (ack_i),
      .done_ready_i    (done_ready),
      .mrd_req_o       (rd_mrd_req),
      .dat_req_o       (rd_dat_req),
      .dat_state_o     (rd_dat_state),
      .dat_poison_o    (rd_dat_poison),
      .wait_ack_o      (rd_wait_ack),
      .wait_mrd_o      (rd_wait_mrd),
      .wait_sent_o     (rd_wait_sent),
      .snoop_wait_o    (rd_snoop_wait),
      .busy_o          (rd_busy),
      .done_o          (rd_done)
  );

  rb_trk_upgrade u_upgrade (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (upgrade_start),
      .plan_i      (commit_i.plan),
      .snp_done_i  (snp_done_i),
      .rsp_grant_i (rsp_grant_i && up_rsp_req),
      .ack_i       (ack_i),
      .done_ready_i(done_ready),
      .rsp_req_o   (up_rsp_req),
      .rsp_state_o (up_rsp_state),
      .wait_ack_o  (up_wait_ack),
      .snoop_wait_o(up_snoop_wait),
      .busy_o      (up_busy),
      .done_o      (up_done)
  );

  rb_trk_copy_back u_copy_back (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (copy_back_start),
      .plan_i           (commit_i.plan),
      .rsp_grant_i      (rsp_grant_i && cb_rsp_req),
      .copy_back_i      (copy_back_i),
      .copy_back_dirty_i(copy_back_dirty_i),
      .mwr_grant_i      (mwr_grant_i && cb_mwr_req),
      .mwr_taken_i      (mwr_taken_i),
      .ack_i            (ack_i),
      .done_ready_i     (done_ready),
      .rsp_req_o        (cb_rsp_req),
      .rsp_pull_o       (cb_rsp_pull),
      .mwr_req_o        (cb_mwr_req),
      .wait_ack_o       (cb_wait_ack),
      .wait_copy_back_o (wait_copy_back_o),
      .wait_taken_o     (cb_wait_taken),
      .busy_o           (cb_busy),
      .done_o           (cb_done)
  );

  rb_trk_error u_error (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (error_start),
      .rsp_grant_i (rsp_grant_i && er_rsp_req),
      .done_ready_i(done_ready),
      .rsp_req_o   (er_rsp_req),
      .busy_o      (er_busy),
      .done_o      (er_done)
  );

  rb_trk_io u_io (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (io_start),
      .plan_i          (commit_i.plan),
      .partial_i       (commit_i.req.op inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_PTL_STASH}),
      .snp_done_i      (snp_done_i),
      .snp_data_i      (snp_data_i),
      .mrd_grant_i     (mrd_grant_i && io_mrd_req),
      .mrd_done_i      (mrd_done_i),
      .mrd_err_i       (mrd_err_i),
      .cmd_grant_i     (io_cmd_grant_i),
      .read_out_i      (io_read_out_i),
      .landed_i        (io_landed_i),
      .mwr_grant_i     (mwr_grant_i && io_mwr_req),
      .mwr_taken_i     (mwr_taken_i),
      .offer_answer_i  (offer_answer_i),
      .offer_accept_i  (offer_accept_i),
      .offer_txn_id_i  (offer_txn_id_i),
      .tgt_ack_i       (tgt_ack),
      .late_job_grant_i(late_job_grant_i && io_late_job_req),
      .dat_grant_i     (dat_grant_i && io_dat_req),
      .dat_sent_i      (dat_sent_i),
      .wdone_grant_i   (wdone_grant_i),
      .decline_grant_i (decline_grant_i && io_decline_req),
      .decline_done_i  (decline_done_i && io_busy),
      .done_ready_i    (done_ready),
      .mrd_req_o       (io_mrd_req),
      .cmd_req_o       (io_cmd_req_o),
      .cmd_write_o     (io_cmd_write),
      .cmd_err_o       (io_cmd_err),
      .mwr_req_o       (io_mwr_req),
      .mwr_masked_o    (mwr_masked_o),
      .write_o         (io_write_o),
      .late_job_req_o  (io_late_job_req),
      .dat_req_o       (io_dat_req),
      .txn_id_o        (io_txn_id),
      .wdone_req_o     (io_wdone_req),
      .decline_req_o   (io_decline_req),
      .answer_o        (io_answer),
      .accepted_o      (io_accepted),
      .failed_o        (stash_failed_o),
      .wait_tgt_ack_o  (io_wait_tgt_ack),
      .wait_mrd_o      (io_wait_mrd),
      .wait_taken_o    (io_wait_taken),
      .wait_sent_o     (io_wait_sent),
      .wait_read_out_o (io_wait_read_out),
      .wait_landed_o   (io_wait_landed),
      .snoop_wait_o    (io_snoop_wait),
      .busy_o          (io_busy),
      .done_o          (io_done)
  );

  rb_trk_atomic u_atomic (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (atomic_start),
      .plan_i           (commit_i.plan),
      .snp_done_i       (snp_done_i),
      .snp_data_i       (snp_data_i),
      .snp_dirty_i      (snp_dirty_i),
      .bw_enabled_i     (bw_enabled_i),
      .slot_grant_i     (slot_grant_i),
      .slot_done_i      (slot_done_i),
      .rsp_grant_i      (rsp_grant_i && at_rsp_req),
      .operand_i        (operand_i),
      .mrd_grant_i      (mrd_grant_i && at_mrd_req),
      .mrd_done_i       (mrd_done_i),
      .mrd_err_i        (mrd_err_i),
      .run_grant_i      (run_grant_i),
      .line_done_i      (line_done_i),
      .mwr_grant_i      (mwr_grant_i && at_mwr_req),
      .mwr_taken_i      (mwr_taken_i),
      .old_grant_i      (old_grant_i),
      .old_done_i       (old_done_i),
      .dat_grant_i      (dat_grant_i && at_dat_req),
      .dat_sent_i       (dat_sent_i),
      .ack_i            (ack_i),
      .done_ready_i     (done_ready),
      .slot_req_o       (slot_req_o),
      .rsp_req_o        (at_rsp_req),
      .mrd_req_o        (at_mrd_req),
      .mrd_charge_only_o(at_charge_only),
      .run_req_o        (run_req_o),
      .mwr_req_o        (at_mwr_req),
      .mwr_paid_o       (at_mwr_paid),
      .old_req_o        (old_req_o),
      .old_write_o      (old_write_o),
      .dat_req_o        (at_dat_req),
      .dat_poison_o     (at_dat_poison),
      .wait_operand_o   (wait_operand_o),
      .wait_mrd_o       (at_wait_mrd),
      .wait_taken_o     (at_wait_taken),
      .wait_sent_o      (at_wait_sent),
      .wait_ack_o       (at_wait_ack),
      .snoop_wait_o     (at_snoop_wait),
      .busy_o           (at_busy),
      .done_o           (at_done)
  );

  rb_trk_stash u_stash (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (stash_start),
      .plan_i          (commit_i.plan),
      .snp_done_i      (snp_done_i),
      .snp_data_i      (snp_data_i),
      .snp_dirty_i     (snp_dirty_i),
      .snp_fwd_failed_i(snp_fwd_failed_i),
      .offer_answer_i  (offer_answer_i),
      .offer_accept_i  (offer_accept_i),
      .offer_txn_id_i  (offer_txn_id_i),
      .req_ack_i       (req_ack),
      .tgt_ack_i       (tgt_ack),
      .rsp_grant_i     (rsp_grant_i && stash_rsp_req),
      .late_job_grant_i(late_job_grant_i && stash_late_job_req),
      .mrd_grant_i     (mrd_grant_i && stash_mrd_req),
      .mrd_done_i      (mrd_done_i),
      .mrd_err_i       (mrd_err_i),
      .dat_grant_i     (dat_grant_i && stash_dat_req),
      .dat_sent_i      (dat_sent_i),
      .mwr_grant_i     (mwr_grant_i && stash_mwr_req),
      .mwr_taken_i     (mwr_taken_i),
      .decline_grant_i (decline_grant_i && stash_decline_req),
      .decline_done_i  (decline_done_i && stash_busy),
      .done_ready_i    (done_ready),
      .rsp_req_o       (stash_rsp_req),
      .late_job_req_o  (stash_late_job_req),
      .late_job_op_o   (stash_late_job_op),
      .late_job_agent_o(stash_late_job_agent),
      .mrd_req_o       (stash_mrd_req),
      .dat_req_o       (stash_dat_req),
      .dat_state_o     (stash_dat_state),
      .dat_poison_o    (stash_dat_poison),
      .txn_id_o        (stash_txn_id),
      .mwr_req_o       (stash_mwr_req),
      .decline_req_o   (stash_decline_req),
      .answer_o        (stash_answer),
      .accepted_o      (stash_accepted),
      .wait_req_ack_o  (stash_wait_req_ack),
      .wait_tgt_ack_o  (stash_wait_tgt_ack),
      .wait_mrd_o      (stash_wait_mrd),
      .wait_taken_o    (stash_wait_taken),
      .wait_sent_o     (stash_wait_sent),
      .snoop_wait_o    (stash_snoop_wait),
      .busy_o          (stash_busy),
      .done_o          (stash_done)
  );

  // LIFE
  // A finished tracker stops owning its line at once and only drains, because a request can
  // link to it only if its CAM compare saw it as owner. The way hand-over is therefore decided
  // here, while the line is still owned.
  assign has_list = list_nonempty_i || link_i;

  always_comb begin
    if (set_parked_i && has_way_q) finish_next = L_GIFT_REQ;
    else if (has_list) finish_next = L_HANDOFF_REQ;
    else finish_next = L_DRAIN;
  end

  always_comb begin
    life_d  = life_q;
    drain_d = drain_q;
    case (life_q)
      L_IDLE, L_RESERVED, L_PARKED, L_HANDOFF: begin
        if (life_cmt) life_d = start ? L_ACTIVE : L_PARKED;
        else if (handover_i) life_d = L_RESERVED;
        else if (unreserve_i) life_d = L_IDLE;
      end
      L_ACTIVE:      if (txn_done && !done_pending_q) life_d = finish_next;
      L_GIFT_REQ:    if (gift_pick_i) life_d = L_GIFT_WAIT;
      L_GIFT_WAIT, L_GIFT: begin
        if (handover_i) begin
          life_d = L_RESERVED;
        end else if (gift_given_i) begin
          life_d = L_GIFT;
        end else if (gift_none_i || gift_release_i) begin
          life_d = has_list ? L_HANDOFF_REQ : L_DRAIN;
        end
      end
      L_HANDOFF_REQ: if (handoff_grant_i) life_d = L_HANDOFF;
      L_DRAIN: begin
        if (link_i) life_d = L_HANDOFF_REQ;
        else if (drain_q == '0) life_d = L_FREE_REQ;
      end
      L_FREE_REQ:    if (free_grant_i) life_d = L_IDLE;
      default:       life_d = L_IDLE;
    endcase

    if (life_d != life_q && life_d == L_DRAIN) drain_d = DRAIN_LAST;
    else if (drain_q != '0) drain_d = drain_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q         <= L_IDLE;
      drain_q        <= '0;
      done_pending_q <= 1'b0;
      owner_q        <= 1'b0;
      pin_q          <= 1'b0;
      has_way_q      <= 1'b0;
      gift_valid_q   <= 1'b0;
    end else begin
      life_q  <= life_d;
      drain_q <= drain_d;
      owner_q <= owns_line(life_d);
      pin_q   <= pins_way(life_d) && (life_cmt ? cmt_pin_i : has_way_q);
      if (life_cmt) has_way_q <= cmt_pin_i;
      else if (handover_i) has_way_q <= 1'b0;
      if (life_q == L_ACTIVE && txn_done && !done_pending_q) done_pending_q <= 1'b1;
      else if (done_grant_i) done_pending_q <= 1'b0;
      if (gift_set_i) gift_valid_q <= 1'b1;
      else if (start) gift_valid_q <= 1'b0;
    end
  end

  // The done report can wait past the next commit to this tracker, so it keeps the partition of
  // the request that finished rather than reading the record.
  always_ff @(posedge clk_i) begin
    if (life_q == L_ACTIVE && txn_done && !done_pending_q) done_partition_q <= partition_q;
  end

  // RECORD
  always_ff @(posedge clk_i) begin
    if (life_cmt) begin
      if (commit_i.kind != PK_RETRY) begin
        req_q       <= commit_i.req;
        partition_q <= commit_i.partition;
      end
      way_q  <= commit_i.way;
      park_q <= commit_i.park;
    end
    if (gift_set_i) begin
      gift_way_q  <= gift_way_i;
      gift_from_q <= gift_from_i;
    end
  end

  // REQUESTS
  assign mrd_req_o = rd_mrd_req || at_mrd_req || io_mrd_req || stash_mrd_req;
  assign mrd_o = '{htid: HTID_W'(IDX), line: req_q.line};
  assign mwr_o = '{htid: HTID_W'(IDX), line: req_q.line, strb: '1};
  assign mwr_req_o = cb_mwr_req || at_mwr_req || io_mwr_req || stash_mwr_req;

  // An Atomic's pick pays its write, enabled or not, so the line counters see it once.
  assign mrd_charge_only_o = at_charge_only;
  assign mrd_pays_write_o = at_mrd_req;
  assign mwr_paid_o = at_mwr_req && at_mwr_paid;

  assign run_o = '{
          htid: HTID_W'(IDX),
          op: req_q.atomic_op,
          size: req_q.atomic_size,
          offset: req_q.offset
      };

  assign rsp_req_o = up_rsp_req || cb_rsp_req || er_rsp_req || at_rsp_req || stash_rsp_req;
  always_comb begin
    rsp_o        = '0;
    rsp_o.opcode = (cb_rsp_pull || at_rsp_req) ? RSP_DATA_PULL : RSP_COMP;
    rsp_o.agent  = req_q.src;
    // no CompAck follows an error Comp, so it names no tracker
    rsp_o.htid   = er_rsp_req ? '0 : HTID_W'(IDX);
    rsp_o.txn_id = req_q.txn_id;
    rsp_o.state  = up_rsp_req ? up_rsp_state : ST_I;
    rsp_o.err    = er_rsp_req;
    if (stash_rsp_req) rsp_o.opcode = RSP_STASH_DONE;
  end

  // An I/O port slot is the request's txn_id, and the port is in the low bits of src.
  always_comb begin
    io_cmd_o       = '0;
    io_cmd_o.write = io_cmd_write;
    io_cmd_o.port  = req_q.src[IO_W-1:0];
    io_cmd_o.slot  = req_q.txn_id;
    io_cmd_o.htid  = HTID_W'(IDX);
    io_cmd_o.err   = io_cmd_err;
  end

  // CompData header
  assign dat_req_o = rd_dat_req || at_dat_req || stash_dat_req || io_dat_req;
  always_comb begin
    dat_o        = '0;
    dat_o.opcode = DAT_COMP_DATA;
    dat_o.agent  = req_q.src;
    dat_o.htid   = HTID_W'(IDX);
    dat_o.txn_id = req_q.txn_id;
    dat_o.state  = rd_dat_state;
    dat_o.poison = rd_dat_poison;
    if (at_busy) begin
      // an Atomic always leaves the requester in I
      dat_o.state  = ST_I;
      dat_o.poison = at_dat_poison;
    end else if (stash_busy) begin
      dat_o.agent  = req_q.stash_tgt;
      dat_o.txn_id = stash_txn_id;
      dat_o.state  = stash_dat_state;
      dat_o.poison = stash_dat_poison;
    end else if (io_busy) begin
      dat_o.agent  = req_q.stash_tgt;
      dat_o.txn_id = io_txn_id;
      dat_o.state  = ST_M;
      dat_o.poison = 1'b0;
    end
    dat_o.dirty = dat_o.state == ST_M;
  end

  // LATER SNOOP JOBS
  // An offer goes to the target, and the forward after an accepted StashOnceShared goes to its
  // holder with the target as the requester.
  logic               late_forward;
  logic [AGENT_W-1:0] late_agent;

  assign late_forward   = stash_late_job_req && (stash_late_job_op == SNP_SHARED_FWD);
  assign late_agent     = late_forward ? stash_late_job_agent : req_q.stash_tgt;
  assign late_job_req_o = stash_late_job_req || io_late_job_req;

  always_comb begin
    late_job_o         = '0;
    late_job_o.htid    = HTID_W'(IDX);
    late_job_o.op      = stash_late_job_req ? stash_late_job_op : SNP_STASH_UNIQUE;
    late_job_o.targets = AGENTS'(1) << late_agent;
    late_job_o.line    = req_q.line;
    if (late_forward) begin
      late_job_o.fwd_agent  = req_q.stash_tgt;
      late_job_o.fwd_txn_id = stash_txn_id;
    end
  end

  assign wdone_req_o = io_wdone_req;
  assign decline_req_o = stash_decline_req || io_decline_req;
  assign stash_answer_o = stash_answer || io_answer;
  assign stash_accepted_o = stash_accepted || io_accepted;

  assign handoff_req_o = life_q == L_HANDOFF_REQ;
  assign free_req_o = life_q == L_FREE_REQ;
  assign done_req_o = done_pending_q;
  assign done_partition_o = done_partition_q;
  assign gift_req_o = life_q == L_GIFT_REQ;

  // VIEWS
  assign owner_o = owner_q;
  assign pin_o = pin_q;
  assign way_o = way_q;
  assign set_o = set_of(req_q.line);
  assign req_o = req_q;
  assign partition_o = partition_q;
  assign parked_o = life_q == L_PARKED;
  assign parked_way_o = (life_q == L_PARKED) && (park_q == PARK_WAY);
  assign gift_valid_o = gift_valid_q;
  assign gift_way_o = gift_way_q;
  assign gift_from_o = gift_from_q;
  assign idle_o = life_q == L_IDLE;
  assign takes_link_o = owns_line(life_q) || (life_q == L_DRAIN);
  assign takes_replay_o = (life_q == L_HANDOFF) || (life_q == L_RESERVED);
  assign takes_handover_o = (life_q == L_IDLE) || (life_q == L_GIFT);
  assign wait_ack_o = |{rd_wait_ack, up_wait_ack, cb_wait_ack, at_wait_ack, stash_wait_req_ack};
  assign wait_tgt_ack_o = stash_wait_tgt_ack || io_wait_tgt_ack;
  assign wait_mrd_o = rd_wait_mrd || at_wait_mrd || io_wait_mrd || stash_wait_mrd;
  assign wait_taken_o = cb_wait_taken || at_wait_taken || io_wait_taken || stash_wait_taken;
  assign wait_sent_o = rd_wait_sent || at_wait_sent || stash_wait_sent || io_wait_sent;
  assign snoop_wait_o     = |{rd_snoop_wait, up_snoop_wait, at_snoop_wait, stash_snoop_wait, io_snoop_wait};

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_one_type_busy, life_q == L_ACTIVE,
                  $onehot0({rd_busy, up_busy, cb_busy, er_busy, at_busy, io_busy, stash_busy}))
  `RB_ASSERT_IMPL(a_busy_only_active, life_q != L_ACTIVE,
                  !(rd_busy || up_busy || cb_busy || er_busy || at_busy || io_busy || stash_busy))
  `RB_ASSERT_IMPL(a_start_runs_one_type, start, $onehot({read_start, upgrade_start,
                                                         copy_back_start, error_start,
                                                         atomic_start, io_start, stash_start}))
  `RB_ASSERT_IMPL(a_commit_expected, life_cmt,
                  life_q inside {L_IDLE, L_RESERVED, L_PARKED, L_HANDOFF})
  `RB_ASSERT_IMPL(a_decline_done_waited, decline_done_i, stash_busy || io_busy)
  `RB_ASSERT_IMPL(a_offer_answer_waited, offer_answer_i, snoop_wait_o)
  `RB_ASSERT_IMPL(a_answer_one_machine, stash_answer_o, !(stash_answer && io_answer))
  `RB_ASSERT_IMPL(a_late_job_one_machine, late_job_req_o, !(stash_late_job_req && io_late_job_req))
  `RB_ASSERT_IMPL(a_late_job_not_snooping, late_job_req_o, !snoop_wait_o)
  `RB_ASSERT_IMPL(a_late_job_grant_requested, late_job_grant_i, late_job_req_o)
  `RB_ASSERT_IMPL(a_wdone_grant_requested, wdone_grant_i, wdone_req_o)
  `RB_ASSERT_IMPL(a_decline_grant_requested, decline_grant_i, decline_req_o)
  `RB_ASSERT_IMPL(a_stash_target_agent, late_job_req_o || stash_dat_req || io_dat_req,
                  req_q.stash_tgt != req_q.src || req_q.io)
  `RB_ASSERT_IMPL(a_failed_only_io_write, stash_failed_o, io_write_o)
  `RB_ASSERT_IMPL(a_handover_expected, handover_i, life_q inside {L_IDLE, L_GIFT, L_GIFT_WAIT})
  `RB_ASSERT_IMPL(a_unreserve_expected, unreserve_i, life_q == L_RESERVED && !cmt_i && !handover_i)
  `RB_ASSERT_IMPL(a_link_expected, link_i, owns_line(life_q) || life_q == L_DRAIN)
  `RB_ASSERT_IMPL(a_gift_only_parked, gift_set_i, parked_way_o && !gift_valid_q)
  `RB_ASSERT_IMPL(a_gift_result_waited, gift_given_i || gift_none_i, life_q == L_GIFT_WAIT)
  `RB_ASSERT_IMPL(a_release_only_gift, gift_release_i, life_q == L_GIFT)
  `RB_ASSERT_IMPL(a_done_grant_pending, done_grant_i, done_pending_q)
  `RB_ASSERT_NEXT(a_done_partition_held, done_pending_q, $stable(done_partition_q))
  `RB_ASSERT_IMPL(a_snoop_done_waited, snp_done_i, snoop_wait_o)
  `RB_ASSERT_IMPL(a_snoop_plan_type, start && commit_i.plan.snp_op != SNP_NONE,
                  read_start || upgrade_start || atomic_start || io_start || stash_start)
  `RB_ASSERT_IMPL(a_read_out_waited, io_read_out_i, io_wait_read_out)
  `RB_ASSERT_IMPL(a_landed_waited, io_landed_i, io_wait_landed)
  `RB_ASSERT_IMPL(a_masked_only_io_write, mwr_masked_o, io_mwr_req)

endmodule
