// Unit testbench of the tracker unit, with models of the filter commits, request side, memory and mesh.
module tb_rb_tracker;
  import rb_pkg::*;

  // TEST RECORDS
  typedef enum int {
    T_RS,
    T_RU,
    T_CU,
    T_CU_NOBIT,
    T_WB_PULL,
    T_WB_NOPULL,
    T_EVICT,
    T_ERR,
    T_RS_FWD,        // SnpSharedFwd to one holder
    T_RU_FWD,        // SnpUniqueFwd to one holder
    T_RU_SNOOP,      // SnpUnique to several holders, the home sends CompData
    T_CU_SNOOP,      // upgrade that invalidates the other holders
    T_IO_READ,       // ReadOnce from I or S, served from memory
    T_IO_READ_SNP,   // ReadOnce from O or U, SnpOnce to the owner
    T_IO_WFULL,      // WriteUniqueFull with no holder
    T_IO_WFULL_SNP,  // WriteUniqueFull, SnpUnique to every holder
    T_IO_WPTL,       // WriteUniquePtl with no holder
    T_IO_WPTL_SNP,   // WriteUniquePtl, SnpUnique to every holder
    T_SO_SHARED,     // StashOnceShared to T
    T_SO_UNIQUE,     // StashOnceUnique to T
    T_WS_FULL,       // WriteUniqueFullStash
    T_WS_PTL,        // WriteUniquePtlStash
    T_ATOMIC         // AtomicAdd, drawn only by the regulator tests
  } ttype_e;

  // Random traffic draws the first TTYPES types. Stashes are drawn by their own test.
  localparam int TTYPES = 18;
  localparam int STASH_WDONE_LIMIT = 16;  // write-done of an accepted write stash after T's CompAck
  localparam int IO_SLOTS = 128;
  localparam int WDONE_LIMIT = 1;  // the write-done follows the memory port's take by a cycle
  localparam int ERROR_LIMIT = 100;  // a broken design stops here rather than at the watchdog

  typedef struct {
    ttype_e                ttype;
    logic [LINE_W-1:0]     line;
    int                    agent;
    int                    txn;
    int                    partition;
    bit                    dirty;
    bit                    mem_err;
    rb_moesi_e             grant;            // state the requester is given
    rb_moesi_e             plan_grant;
    logic [AGENTS-1:0]     targets;
    bit                    data_one;         // one target gets SnpUniqueData
    bit                    m_if_dirty;
    bit                    snp_fail;         // the forward fails
    bit                    snp_data;         // snoop data arrives
    bit                    snp_dirty;
    bit                    job_seen;
    bit                    snp_done;
    int                    arrival;
    int                    htid;
    bit                    hold_ack;
    bit                    started;
    bit                    mrd_seen;
    bit                    mrd_done;
    bit                    data_seen;
    bit                    sent;
    bit                    comp_seen;
    bit                    pull_seen;
    bit                    cb_done;
    bit                    mwr_seen;
    bit                    taken;
    bit                    acked;
    bit                    complete;
    logic [LINE_BYTES-1:0] io_mask;          // bytes of an I/O write
    bit                    cmd_seen;
    bit                    landed;
    bit                    read_out;
    bit                    wdone;
    int                    taken_cycle;
    int                    tgt;              // stash target T
    bit                    placed;           // the stash was not dropped
    bit                    accept;           // T accepts the offer
    int                    u_txn;            // T's txn_id for the stash
    bit                    fwd;              // a StashOnceShared served by a holder's forward
    int                    holder;
    int                    phase;            // stash snoop job open: 1 holders, 2 offer, 3 forward
    bit                    offer_seen;
    bit                    answered;
    bit                    fwd_seen;
    bit                    fwd_ok;           // the holder served T, and T's CompAck retired it
    bit                    stash_done_seen;  // StashDone to R
    bit                    r_acked;
    bit                    t_acked;
    bit                    decline_seen;     // decline replay taken from the retry port
    bit                    decline_done;     // and committed
    bit                    wdone_queued;
    bit                    mem_first;        // an Atomic on I or S reads memory at its START
    int                    snp_delay;
    bit                    slot_seen;        // the Atomic's slot request left the scheduler
    bit                    slot_done;
    bit                    operand;
    bit                    run_seen;
    bit                    line_done;
    bit                    old_seen;
  } rec_t;

  typedef struct {
    rb_pipe_kind_e     kind;
    int                id;
    int                htid;
    int                a0;
    int                cam_owner;
    bit                forced;
    rb_action_e        action;
    rb_park_e          park;
    int                way;
    bit                victim;
    logic [LINE_W-1:0] victim_line;
    bit                victim_from;
    int                victim_from_htid;
    bit                alloc;
    rb_commit_t        commit;
  } pitem_t;

  typedef struct {
    int         cycle;
    rb_commit_t commit;
  } clog_t;

  typedef struct {
    int due;
    int htid;
    bit err;
  } ev_t;

  // Stash roles of an inbound RSP flit
  localparam int ROLE_NONE = 0;
  localparam int ROLE_OFFER = 1;  // T's answer to the offer
  localparam int ROLE_R_ACK = 2;  // R's CompAck for the StashDone
  localparam int ROLE_T_ACK = 3;  // T's CompAck for the home's CompData
  localparam int ROLE_FWD = 4;  // T's CompAck for a forward, or the holder's failed SnpResp

  typedef struct {
    int           due;
    rb_rsp_flit_t flit;
    bit           take;  // answer that the snoop engine takes
    int           role;
    int           sid;   // stash request of a stash role
  } rsp_item_t;

  // A stash counter event: 0 placed, 1 declined, 2 failed read
  typedef struct {
    int kind;
    int partition;
    int due;
  } stash_ev_t;

  typedef struct {
    int due;
    int htid;
    bit data;
    bit dirty;
    bit failed;
  } snp_item_t;

  typedef struct {
    int          due;
    rb_dat_hdr_t hdr;
  } dat_item_t;

  localparam int NEVER = 32'h7fff_ffff;
  localparam int LIFE_IDLE = 0;
  localparam int LIFE_DRAIN = 9;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                        reserve;
  logic                                        can_reserve;
  logic                                        take_alloc;
  logic                                        take_handover;
  logic                                        drop_reservation;
  logic           [    HTID_W-1:0]             alloc_htid;
  logic           [    HTID_W-1:0]             handover_htid;
  logic                                        handover_ok;
  logic                                        take_bi;
  logic                                        bi_free_ok;
  logic           [    HTID_W-1:0]             bi_free_id;
  logic                                        commit_valid;
  rb_commit_t                                  commit;
  logic           [     HTIDS-1:0]             owner_valid;
  logic           [     HTIDS-1:0][LINE_W-1:0] owner_line;
  logic           [  TRACKERS-1:0]             pin_valid;
  logic           [  TRACKERS-1:0][ WAY_W-1:0] pin_way;
  logic           [  TRACKERS-1:0]             gift_valid;
  logic           [  TRACKERS-1:0][ WAY_W-1:0] gift_way;
  logic           [  TRACKERS-1:0][HTID_W-1:0] gift_from;
  logic                                        bi_wait;
  logic           [    HTID_W-1:0]             retry_rd_htid;
  rb_req_t                                     retry_rd_req;
  logic           [     HTIDS-1:0]             list_nonempty;
  logic                                        handoff_valid;
  logic           [    HTID_W-1:0]             handoff_htid;
  logic                                        handoff_ready;
  logic                                        retry_valid;
  logic           [    HTID_W-1:0]             retry_htid;
  logic                                        retry_decline;
  logic                                        retry_ready;
  logic           [PARTITIONS-1:0]             park_full;
  logic                                        list_move_valid;
  logic           [    HTID_W-1:0]             list_move_from;
  logic           [    HTID_W-1:0]             list_move_to;
  logic                                        mrd_valid;
  rb_mem_rd_t                                  mrd;
  logic                                        mrd_ready;
  logic                                        mrd_done_valid;
  logic           [    HTID_W-1:0]             mrd_done_htid;
  logic                                        mrd_done_err;
  logic                                        mwr_valid;
  rb_mem_wr_t                                  mwr;
  logic                                        mwr_ready;
  logic                                        mwr_taken_valid;
  logic                                        io_cmd_valid;
  rb_io_cmd_t                                  io_cmd;
  logic                                        io_cmd_ready;
  logic                                        io_landed_valid;
  logic           [    HTID_W-1:0]             io_landed_htid;
  logic           [LINE_BYTES-1:0]             io_landed_strb;
  logic                                        io_read_out_valid;
  logic           [    HTID_W-1:0]             io_read_out_htid;
  logic                                        io_wdone_valid;
  logic           [      IO_W-1:0]             io_wdone_port;
  logic           [     TXN_W-1:0]             io_wdone_slot;
  logic           [    HTID_W-1:0]             mwr_taken_htid;
  logic                                        rsp_valid;
  rb_rsp_flit_t                                rsp;
  logic                                        rsp_ready;
  logic                                        dat_valid;
  rb_dat_hdr_t                                 dat;
  logic                                        dat_ready;
  logic                                        dat_sent_valid;
  logic           [    HTID_W-1:0]             dat_sent_htid;
  logic                                        snp_job_valid;
  rb_snp_job_t                                 snp_job;
  logic                                        bi_job_valid;
  logic                                        bi_job_ready;
  rb_snp_job_t                                 bi_job;
  logic                                        late_job_valid;
  rb_snp_job_t                                 late_job;
  logic                                        late_job_ready;
  logic                                        stash_placed_valid;
  logic                                        stash_declined_valid;
  logic           [    PART_W-1:0]             stash_answer_part;
  logic                                        stash_failed_valid;
  logic           [    PART_W-1:0]             stash_failed_part;
  logic           [    HTID_W-1:0]             commit_owner;
  logic                                        scrub_free_valid;
  logic           [     SET_W-1:0]             scrub_free_set;
  logic           [     HTIDS-1:0]             snp_done;
  logic           [     HTIDS-1:0]             snp_data;
  logic           [     HTIDS-1:0]             snp_dirty;
  logic           [     HTIDS-1:0]             snp_fwd_failed;
  logic                                        rsp_take;
  logic                                        rsp_ev_valid;
  rb_rsp_flit_t                                rsp_ev;
  logic                                        dat_hdr_valid;
  rb_dat_hdr_t                                 dat_hdr;
  logic                                        dat_accept;
  logic                                        dat_ev_valid;
  rb_dat_hdr_t                                 dat_ev;
  logic                                        done_valid;
  logic           [    PART_W-1:0]             done_partition;
  logic                                        err_valid;
  rb_err_t                                     err;
  logic                                        atm_slot_valid;
  logic           [    HTID_W-1:0]             atm_slot_htid;
  logic                                        atm_slot_done_valid;
  logic           [    HTID_W-1:0]             atm_slot_done_htid;
  logic                                        atm_run_valid;
  rb_atomic_run_t                              atm_run;
  logic                                        atm_line_done_valid;
  logic           [    HTID_W-1:0]             atm_line_done_htid;
  logic                                        atm_old_valid;
  logic           [    HTID_W-1:0]             atm_old_htid;
  logic                                        atm_old_write;
  logic                                        atm_old_done_valid;
  logic           [    HTID_W-1:0]             atm_old_done_htid;
  logic           [PARTITIONS-1:0]             bw_open;
  logic           [PARTITIONS-1:0]             bw_enabled;
  logic           [PARTITIONS-1:0]             bw_waiting;
  logic           [PARTITIONS-1:0]             bw_rd_line;
  logic           [PARTITIONS-1:0][       1:0] bw_wr_lines;
  logic                                        bw_bi_charge;
  logic           [    PART_W-1:0]             bw_bi_charge_part;
  logic           [    PART_W-1:0]             retry_rd_part;

  rb_tracker dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .reserve_i             (reserve),
      .can_reserve_o         (can_reserve),
      .take_alloc_i          (take_alloc),
      .take_handover_i       (take_handover),
      .drop_reservation_i    (drop_reservation),
      .alloc_htid_o          (alloc_htid),
      .handover_htid_o       (handover_htid),
      .handover_ok_o         (handover_ok),
      .take_bi_i             (take_bi),
      .bi_free_ok_o          (bi_free_ok),
      .bi_free_id_o          (bi_free_id),
      .commit_valid_i        (commit_valid),
      .commit_i              (commit),
      .commit_pin_i          (1'b1),
      .commit_owner_i        (commit_owner),
      .scrub_free_valid_i    (scrub_free_valid),
      .scrub_free_set_i      (scrub_free_set),
      .owner_valid_o         (owner_valid),
      .owner_line_o          (owner_line),
      .pin_valid_o           (pin_valid),
      .pin_way_o             (pin_way),
      .gift_valid_o          (gift_valid),
      .gift_way_o            (gift_way),
      .gift_from_htid_o      (gift_from),
      .bi_wait_o             (bi_wait),
      .retry_rd_htid_i       (retry_rd_htid),
      .retry_rd_req_o        (retry_rd_req),
      .retry_rd_part_o       (retry_rd_part),
      .list_nonempty_i       (list_nonempty),
      .handoff_valid_o       (handoff_valid),
      .handoff_htid_o        (handoff_htid),
      .handoff_ready_i       (handoff_ready),
      .retry_valid_o         (retry_valid),
      .retry_htid_o          (retry_htid),
      .retry_decline_o       (retry_decline),
      .retry_ready_i         (retry_ready),
      .park_full_o           (park_full),
      .list_move_valid_o     (list_move_valid),
      .list_move_from_o      (list_move_from),
      .list_move_to_o        (list_move_to),
      .mrd_valid_o           (mrd_valid),
      .mrd_o                 (mrd),
      .mrd_ready_i           (mrd_ready),
      .mrd_done_valid_i      (mrd_done_valid),
      .mrd_done_htid_i       (mrd_done_htid),
      .mrd_done_err_i        (mrd_done_err),
      .mwr_valid_o           (mwr_valid),
      .mwr_o                 (mwr),
      .mwr_ready_i           (mwr_ready),
      .mwr_taken_valid_i     (mwr_taken_valid),
      .mwr_taken_htid_i      (mwr_taken_htid),
      .bw_open_i             (bw_open),
      .bw_enabled_i          (bw_enabled),
      .bw_waiting_o          (bw_waiting),
      .bw_rd_line_o          (bw_rd_line),
      .bw_wr_lines_o         (bw_wr_lines),
      .bw_bi_charge_o        (bw_bi_charge),
      .bw_bi_charge_part_o   (bw_bi_charge_part),
      .trk_rsp_valid_o       (rsp_valid),
      .trk_rsp_o             (rsp),
      .trk_rsp_ready_i       (rsp_ready),
      .trk_dat_valid_o       (dat_valid),
      .trk_dat_o             (dat),
      .trk_dat_ready_i       (dat_ready),
      .dat_sent_valid_i      (dat_sent_valid),
      .dat_sent_htid_i       (dat_sent_htid),
      .io_cmd_valid_o        (io_cmd_valid),
      .io_cmd_o              (io_cmd),
      .io_cmd_ready_i        (io_cmd_ready),
      .io_landed_valid_i     (io_landed_valid),
      .io_landed_htid_i      (io_landed_htid),
      .io_landed_strb_i      (io_landed_strb),
      .io_read_out_valid_i   (io_read_out_valid),
      .io_read_out_htid_i    (io_read_out_htid),
      .io_wdone_valid_o      (io_wdone_valid),
      .io_wdone_port_o       (io_wdone_port),
      .io_wdone_slot_o       (io_wdone_slot),
      .atm_slot_valid_o      (atm_slot_valid),
      .atm_slot_htid_o       (atm_slot_htid),
      .atm_slot_ready_i      (1'b1),
      .atm_slot_done_valid_i (atm_slot_done_valid),
      .atm_slot_done_htid_i  (atm_slot_done_htid),
      .atm_run_valid_o       (atm_run_valid),
      .atm_run_o             (atm_run),
      .atm_run_ready_i       (1'b1),
      .atm_line_done_valid_i (atm_line_done_valid),
      .atm_line_done_htid_i  (atm_line_done_htid),
      .atm_old_valid_o       (atm_old_valid),
      .atm_old_htid_o        (atm_old_htid),
      .atm_old_write_o       (atm_old_write),
      .atm_old_ready_i       (1'b1),
      .atm_old_done_valid_i  (atm_old_done_valid),
      .atm_old_done_htid_i   (atm_old_done_htid),
      .snp_job_valid_o       (snp_job_valid),
      .snp_job_o             (snp_job),
      .bi_job_valid_o        (bi_job_valid),
      .bi_job_ready_i        (bi_job_ready),
      .bi_job_o              (bi_job),
      .late_job_valid_o      (late_job_valid),
      .late_job_o            (late_job),
      .late_job_ready_i      (late_job_ready),
      .snp_done_i            (snp_done),
      .snp_data_i            (snp_data),
      .snp_dirty_i           (snp_dirty),
      .snp_fwd_failed_i      (snp_fwd_failed),
      .rsp_take_i            (rsp_take),
      .rsp_ev_valid_i        (rsp_ev_valid),
      .rsp_ev_i              (rsp_ev),
      .dat_hdr_valid_i       (dat_hdr_valid),
      .dat_hdr_i             (dat_hdr),
      .dat_ev_valid_i        (dat_ev_valid),
      .dat_ev_i              (dat_ev),
      .dat_accept_o          (dat_accept),
      .done_valid_o          (done_valid),
      .done_partition_o      (done_partition),
      .stash_placed_valid_o  (stash_placed_valid),
      .stash_declined_valid_o(stash_declined_valid),
      .stash_answer_part_o   (stash_answer_part),
      .stash_failed_valid_o  (stash_failed_valid),
      .stash_failed_part_o   (stash_failed_part),
      .err_valid_o           (err_valid),
      .err_o                 (err),
      .bad_atomic_valid_o    (),
      .bad_atomic_o          ()
  );

  // Life state of each tracker, read only to prove that the drain race was reached.
  logic [TRACKERS-1:0][3:0] probe_life;
  for (genvar t = 0; t < TRACKERS; t++) begin : g_probe
    assign probe_life[t] = 4'(dut.g_entry[t].u_entry.life_q);
  end

  // Done flags and grants, read only to prove that a commit met a queued done report.
  logic [TRACKERS-1:0] probe_done_pending;
  for (genvar t = 0; t < TRACKERS; t++) begin : g_probe_done
    assign probe_done_pending[t] = dut.g_entry[t].u_entry.done_pending_q;
  end

  logic [TRACKERS-1:0] probe_done_grant;
  assign probe_done_grant = dut.done_grant;

  // Group flags of the read scheduler, read only to prove that a flagged group was found empty.
  logic [TRACKERS/16-1:0] probe_read_flags;
  logic [TRACKERS/16-1:0] probe_read_any;
  assign probe_read_flags = dut.u_resources.u_mrd_sched.u_arb.g_grouped.group_q;
  assign probe_read_any   = dut.u_resources.u_mrd_sched.u_arb.g_grouped.any;

  // MODEL STATE
  rec_t recs[$];
  int trk_req[TRACKERS];
  int by_txn[int];
  int errors_open[PARTITIONS];
  int lists[HTIDS][$];
  int arrivals[logic [LINE_W-1:0]];
  int last_done_arrival[logic [LINE_W-1:0]];
  pitem_t pipe[$];
  pitem_t new_q[$];
  pitem_t replay_q[$];
  clog_t clog[$];
  ev_t mrd_q[$];
  ev_t taken_q[$];
  ev_t sent_q[$];
  rsp_item_t agent_rsp_q[$];
  dat_item_t agent_dat_q[$];
  rsp_item_t inject_rsp_q[$];
  dat_item_t inject_dat_q[$];
  snp_item_t snp_q[$];
  bit hdr_pending;  // a DAT header was presented last cycle
  bit hdr_injected;  // and nothing waits for it
  bit hdr_accepted;  // dat_accept as sampled before the edge
  rb_dat_hdr_t hdr_last;
  bit dup_copy_back;  // repeat the next CopyBack header at once
  int refused;
  int snoop_jobs;
  rb_err_t expect_err_q[$];
  int retry_seen[$];
  int completed[PARTITIONS];
  int done_count[PARTITIONS];
  int txn_counter[AGENTS];
  int slot_counter[IO_PORTS];
  ev_t landed_q[$];
  ev_t read_out_q[$];
  int wdone_wait[$];  // I/O writes taken and not yet done at the port
  int io_pct;
  int io_reads;
  int io_writes;
  int io_read_errors;
  int io_snoop_once;
  int io_merged;  // partial writes over snoop data, written as a full line
  int io_masked;  // partial writes under the byte mask
  int mrd_pct;
  int mwr_pct;
  int rsp_pct;
  int dat_pct;
  int handoff_pct;
  int retry_pct;
  int mem_latency_max;
  bit hold_taken;
  bit manual_retry;
  int link_last_seen;
  int link_in_drain;
  int owner_fall[TRACKERS];  // first cycle with the owner view low
  bit owner_seen[TRACKERS];
  int handoffs;
  int bi_handover[int];  // BI entry HTID -> its handover tracker
  int bi_done_at[int];  // BI entry HTID -> cycle of its clean snoop answer
  int last_victim_bi;
  bit expect_move;  // a BI replay committed last cycle
  int expect_move_from;
  int expect_move_to;
  int bi_moves;
  int bi_jobs;
  stash_ev_t stash_ev_q[$];
  int stash_events[3];  // placed, declined and failed events seen
  int stash_forwards;  // forwards served by the holder
  int stash_fwd_fails;
  int stash_late_jobs;
  int stash_declines;  // decline replays taken from the retry port
  int late_pct;
  int rd_charged[PARTITIONS];  // lines charged by the trackers' outputs
  int wr_charged[PARTITIONS];
  int port_reads[PARTITIONS];  // lines that reached the memory port
  int port_writes[PARTITIONS];
  int paid_unwritten[PARTITIONS];  // Atomic writes paid at a read that never follow
  bit enabled_before[PARTITIONS];
  int empty_flag_picks;  // a flagged read group found empty after a gate closed
  ev_t slot_done_q[$];
  ev_t line_done_q[$];
  ev_t old_done_q[$];
  int slot_rd_base;  // charges of the Atomic's partition before it started
  int slot_wr_base;
  int done_met_replay;  // replay commits to a tracker whose done report still queues
  int done_met_alloc;  // new commits to such a tracker

  // Sampled at the edge, because the gates change after it.
  always @(posedge clk) begin
    if (rst_n && (probe_read_flags & ~probe_read_any) != '0) empty_flag_picks++;
  end

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "FAIL tb_tracker: stopped after %0d errors", errors);
  endtask

  function automatic rb_plan_t plan_of(rec_t r);
    rb_plan_t plan;
    plan       = '0;
    plan.grant = r.grant;
    unique case (r.ttype)
      T_RS: begin
        plan.txn       = TXN_READ;
        plan.mem_read  = 1'b1;
        plan.comp_data = 1'b1;
      end
      T_RU, T_CU_NOBIT: begin
        plan.txn       = TXN_READ_UNIQUE;
        plan.mem_read  = 1'b1;
        plan.comp_data = 1'b1;
      end
      T_CU: begin
        plan.txn     = TXN_UPGRADE;
        plan.req_bit = 1'b1;
      end
      T_WB_PULL: begin
        plan.txn     = TXN_COPY_BACK;
        plan.pull    = 1'b1;
        plan.req_bit = 1'b1;
      end
      T_WB_NOPULL:           plan.txn = TXN_COPY_BACK;
      T_EVICT:               plan.txn = TXN_EVICT;
      T_RS_FWD, T_RU_FWD, T_RU_SNOOP: begin
        plan.txn = (r.ttype == T_RS_FWD) ? TXN_READ : TXN_READ_UNIQUE;
        plan.snp_op      = (r.ttype == T_RS_FWD) ? SNP_SHARED_FWD :
                           (r.ttype == T_RU_FWD) ? SNP_UNIQUE_FWD : SNP_UNIQUE;
        plan.snp_targets = r.targets;
        plan.comp_data = 1'b1;
        plan.grant_m_if_dirty = r.m_if_dirty;
        if (r.data_one) begin
          plan.snp_data_valid = 1'b1;
          for (int a = AGENTS - 1; a >= 0; a--) if (r.targets[a]) plan.snp_data_agent = AGENT_W'(a);
        end
      end
      T_CU_SNOOP: begin
        plan.txn         = TXN_UPGRADE;
        plan.req_bit     = 1'b1;
        plan.snp_op      = SNP_UNIQUE;
        plan.snp_targets = r.targets;
      end
      T_IO_READ: begin
        plan.txn      = TXN_IO_READ;
        plan.mem_read = 1'b1;
      end
      T_IO_READ_SNP: begin
        plan.txn         = TXN_IO_READ;
        plan.snp_op      = SNP_ONCE;
        plan.snp_targets = r.targets;
      end
      T_IO_WFULL, T_IO_WPTL: plan.txn = TXN_IO_WRITE;
      T_IO_WFULL_SNP, T_IO_WPTL_SNP: begin
        plan.txn         = TXN_IO_WRITE;
        plan.snp_op      = SNP_UNIQUE;
        plan.snp_targets = r.targets;
      end
      // A placed StashOnceShared and a StashOnceUnique from I start with the offer to T. A
      // StashOnceUnique from S, O or U snoops the holders first.
      T_SO_SHARED, T_SO_UNIQUE: begin
        plan.txn   = TXN_STASH;
        plan.stash = r.placed;
        if (r.placed && (r.ttype == T_SO_SHARED || r.targets == '0)) begin
          plan.snp_op      = (r.ttype == T_SO_SHARED) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
          plan.snp_targets = AGENTS'(1) << r.tgt;
        end else if (r.placed) begin
          plan.snp_op           = SNP_UNIQUE;
          plan.snp_targets      = r.targets;
          plan.grant_m_if_dirty = 1'b1;
        end
        if (r.fwd) begin
          plan.stash_fwd       = 1'b1;
          plan.stash_fwd_agent = AGENT_W'(r.holder);
        end
      end
      T_WS_FULL, T_WS_PTL: begin
        plan.txn   = TXN_IO_WRITE;
        plan.stash = r.placed;
        if (r.targets != '0) begin
          plan.snp_op      = SNP_UNIQUE;
          plan.snp_targets = r.targets;
        end
      end
      T_ATOMIC: begin
        plan.txn       = TXN_ATOMIC;
        plan.pull      = 1'b1;
        plan.comp_data = 1'b1;
        plan.mem_read  = r.mem_first;
        if (r.targets != '0) begin
          plan.snp_op      = SNP_UNIQUE;
          plan.snp_targets = r.targets;
        end
      end
      default:               plan.txn = TXN_ERROR;
    endcase
    plan.grant = r.plan_grant;
    return plan;
  endfunction

  function automatic rb_req_op_e op_of(ttype_e ttype);
    unique case (ttype)
      T_RS: return REQ_READ_SHARED;
      T_RU: return REQ_READ_UNIQUE;
      T_CU, T_CU_NOBIT, T_CU_SNOOP: return REQ_CLEAN_UNIQUE;
      T_RS_FWD: return REQ_READ_SHARED;
      T_RU_FWD, T_RU_SNOOP: return REQ_READ_UNIQUE;
      T_WB_PULL, T_WB_NOPULL: return REQ_WRITE_BACK;
      T_EVICT: return REQ_EVICT;
      T_IO_READ, T_IO_READ_SNP: return REQ_READ_ONCE;
      T_IO_WFULL, T_IO_WFULL_SNP: return REQ_WRITE_UNIQUE_FULL;
      T_IO_WPTL, T_IO_WPTL_SNP: return REQ_WRITE_UNIQUE_PTL;
      T_SO_SHARED: return REQ_STASH_ONCE_SHARED;
      T_SO_UNIQUE: return REQ_STASH_ONCE_UNIQUE;
      T_WS_FULL: return REQ_WRITE_UNIQUE_FULL_STASH;
      T_WS_PTL: return REQ_WRITE_UNIQUE_PTL_STASH;
      default: return REQ_ATOMIC;
    endcase
  endfunction

  function automatic bit is_read(ttype_e ttype);
    return ttype inside {T_RS, T_RU, T_CU_NOBIT, T_RS_FWD, T_RU_FWD, T_RU_SNOOP};
  endfunction

  function automatic bit snoops(ttype_e ttype);
    return ttype inside {T_RS_FWD, T_RU_FWD, T_RU_SNOOP, T_CU_SNOOP, T_IO_READ_SNP, T_IO_WFULL_SNP,
                         T_IO_WPTL_SNP};
  endfunction

  function automatic bit io_read(ttype_e ttype);
    return ttype inside {T_IO_READ, T_IO_READ_SNP};
  endfunction

  function automatic bit io_write(ttype_e ttype);
    return ttype inside {T_IO_WFULL, T_IO_WFULL_SNP, T_IO_WPTL, T_IO_WPTL_SNP, T_WS_FULL, T_WS_PTL};
  endfunction

  function automatic bit is_io(ttype_e ttype);
    return io_read(ttype) || io_write(ttype);
  endfunction

  function automatic bit partial(ttype_e ttype);
    return ttype inside {T_IO_WPTL, T_IO_WPTL_SNP, T_WS_PTL};
  endfunction

  // A WriteUniquePtl goes to memory under its byte mask unless snoop data came, in which case
  // its bytes were merged over that data and the whole line is written.
  function automatic logic [LINE_BYTES-1:0] io_strobes(rec_t r);
    return (partial(r.ttype) && !r.snp_data) ? r.io_mask : '1;
  endfunction

  function automatic bit forwards(ttype_e ttype);
    return ttype inside {T_RS_FWD, T_RU_FWD};
  endfunction

  function automatic bit stash_once(ttype_e ttype);
    return ttype inside {T_SO_SHARED, T_SO_UNIQUE};
  endfunction

  function automatic bit write_stash(ttype_e ttype);
    return ttype inside {T_WS_FULL, T_WS_PTL};
  endfunction

  function automatic bit any_stash(ttype_e ttype);
    return stash_once(ttype) || write_stash(ttype);
  endfunction

  // Data that T must get from memory: a StashOnce accepted with no forward that serves T and
  // no dirty data collected, and a partial write stash without snoop data, whose line is
  // completed from memory before the offer.
  function automatic bit stash_reads_memory(rec_t r);
    if (!r.placed) return 1'b0;
    unique case (r.ttype)
      T_SO_SHARED: return r.accept && (!r.fwd || r.snp_fail);
      T_SO_UNIQUE: return r.accept && !r.snp_data;
      T_WS_PTL: return !r.snp_data;
      default: return 1'b0;
    endcase
  endfunction

  // A StashOnce may also read memory before the offer is answered, and drops the data on a
  // decline. A StashOnceUnique reads only once its holders' answers brought no dirty data.
  function automatic bit stash_may_read(rec_t r);
    if (!r.placed) return 1'b0;
    unique case (r.ttype)
      T_SO_SHARED: return 1'b1;
      T_SO_UNIQUE, T_WS_PTL: return !r.snp_data && (r.targets == '0 || r.snp_done);
      default: return 1'b0;
    endcase
  endfunction

  function automatic rb_moesi_e stash_grant(rec_t r);
    unique case (r.ttype)
      T_SO_SHARED: return r.fwd ? ST_S : ST_E;
      T_SO_UNIQUE: return r.snp_data ? ST_M : ST_E;
      default: return ST_M;
    endcase
  endfunction

  // The memory write that a declined stash owes: the collected dirty data of a
  // StashOnceUnique, or the plain write of a write stash.
  function automatic bit stash_writes(rec_t r);
    return write_stash(r.ttype) || (r.ttype == T_SO_UNIQUE && r.snp_data);
  endfunction

  function automatic bit read_failed(rec_t r);
    return r.ttype == T_WS_PTL && r.placed && r.mem_err;
  endfunction

  // A read goes to memory when nothing snoops, a forward fails, or no snoop data came.
  function automatic bit reads_memory(rec_t r);
    if (any_stash(r.ttype)) return stash_reads_memory(r);
    if (r.ttype == T_ATOMIC) return r.mem_first || !(r.snp_data && r.snp_dirty);
    if (io_read(r.ttype)) return r.ttype == T_IO_READ || !r.snp_data;
    if (!is_read(r.ttype)) return 1'b0;
    if (forwards(r.ttype)) return r.snp_fail;
    if (r.ttype == T_RU_SNOOP) return !r.snp_data;
    return 1'b1;
  endfunction

  function automatic int add_request(ttype_e ttype, logic [LINE_W-1:0] line, int agent,
                                     int partition, bit dirty, bit mem_err);
    rec_t r;
    r       = '{ttype: T_RS, grant: ST_I, plan_grant: ST_I, default: 0};
    r.ttype = ttype;
    r.line  = line;
    r.agent = agent;
    r.txn   = txn_counter[agent] % 256;
    txn_counter[agent]++;
    r.partition   = partition;
    r.dirty       = dirty;
    r.mem_err     = mem_err;
    r.htid        = -1;
    r.io_mask     = '1;
    r.taken_cycle = -1;
    unique case (ttype)
      T_RS: r.grant = chance(50) ? ST_E : ST_S;
      T_RU, T_CU_NOBIT: r.grant = ST_E;
      T_CU, T_CU_SNOOP: r.grant = chance(50) ? ST_E : ST_M;
      T_RS_FWD: r.grant = ST_S;
      T_RU_FWD, T_RU_SNOOP: r.grant = ST_E;
      default: r.grant = ST_I;
    endcase
    r.plan_grant = r.grant;

    // snoop targets never include the requester, and a forward has exactly one
    if (snoops(ttype)) begin
      int first;
      first = (agent + 1 + $urandom_range(AGENTS - 2)) % AGENTS;
      r.targets = AGENTS'(1) << first;
      if (ttype inside {T_RU_SNOOP, T_CU_SNOOP}) begin
        int second;
        do second = $urandom_range(AGENTS - 1); while (second == agent || second == first);
        r.targets |= AGENTS'(1) << second;
        for (int a = 0; a < AGENTS; a++) if (a != agent && chance(10)) r.targets[a] = 1'b1;
      end
      r.snp_fail   = ttype inside {T_RS_FWD, T_RU_FWD} && chance(40);
      r.snp_data   = ttype inside {T_RU_SNOOP, T_CU_SNOOP} && chance(60);
      r.snp_dirty  = r.snp_data && chance(50);
      r.data_one   = ttype == T_RU_SNOOP && chance(50);
      r.m_if_dirty = ttype == T_RU_SNOOP && chance(70);
      if (ttype == T_RU_SNOOP && r.snp_dirty && r.m_if_dirty) r.grant = ST_M;
    end
    // An I/O request names its port in src and its line slot in txn_id. Every agent may hold
    // the line, since the requester is not one of them.
    if (is_io(ttype)) begin
      r.agent = agent % IO_PORTS;
      r.txn   = slot_counter[r.agent] % IO_SLOTS;
      slot_counter[r.agent]++;
      r.grant      = ST_I;
      r.plan_grant = ST_I;
      r.targets    = '0;
      if (partial(ttype)) begin
        do
        r.io_mask = {$urandom(), $urandom()} & {$urandom(), $urandom()};
        while (r.io_mask == '0 || r.io_mask == '1);
      end
      if (snoops(ttype)) begin
        r.targets[$urandom_range(AGENTS-1)] = 1'b1;
        if (io_write(ttype)) for (int a = 0; a < AGENTS; a++) if (chance(8)) r.targets[a] = 1'b1;
        r.snp_data  = chance(60);
        r.snp_dirty = r.snp_data && (io_write(ttype) || chance(50));
      end
    end
    if (!reads_memory(r)) r.mem_err = 1'b0;
    if (!arrivals.exists(line)) arrivals[line] = 0;
    r.arrival = arrivals[line];
    arrivals[line]++;
    recs.push_back(r);
    return recs.size() - 1;
  endfunction

  // A request of a random agent and partition, dirty six times in ten, and a read that fails
  // its memory read one time in ten
  function automatic int add_random_request(ttype_e ttype, logic [LINE_W-1:0] line);
    int agent;
    int partition;
    agent = $urandom_range(AGENTS - 1);
    partition = $urandom_range(PARTITIONS - 1);
    return add_request(
        ttype, line, agent, partition, chance(60), (is_read(ttype) || io_read(ttype)) && chance(10)
    );
  endfunction

  // R is an agent for a StashOnce and a port for a write stash. A placed StashOnceShared with
  // snooped set forwards from a holder, which may be R. A StashOnceUnique snoops holders other
  // than T, R among them, and a write stash snoops any holder, T among them. Data under a
  // SnpUnique is always dirty.
  function automatic int add_stash(ttype_e ttype, logic [LINE_W-1:0] line, int agent, int tgt,
                                   int partition, bit placed, bit accept, bit snooped, bit data,
                                   bit mem_err);
    int id;
    id = add_request(ttype, line, agent, partition, 1'b0, 1'b0);
    recs[id].tgt    = tgt;
    recs[id].placed = placed;
    recs[id].accept = accept && placed;
    recs[id].u_txn  = $urandom_range(255);
    recs[id].holder = -1;
    if (snooped) begin
      unique case (ttype)
        T_SO_SHARED: begin
          if (placed) begin
            recs[id].fwd = 1'b1;
            do recs[id].holder = $urandom_range(AGENTS - 1); while (recs[id].holder == tgt);
            recs[id].snp_fail = chance(40);
          end
        end
        T_SO_UNIQUE: begin
          int first;
          do first = $urandom_range(AGENTS - 1); while (first == tgt);
          recs[id].targets[first] = 1'b1;
          for (int a = 0; a < AGENTS; a++) if (a != tgt && chance(10)) recs[id].targets[a] = 1'b1;
          if (chance(30)) recs[id].targets[agent] = 1'b1;
          recs[id].targets[tgt] = 1'b0;
        end
        default: begin
          recs[id].targets[$urandom_range(AGENTS-1)] = 1'b1;
          if (chance(50)) recs[id].targets[tgt] = 1'b1;
          for (int a = 0; a < AGENTS; a++) if (chance(8)) recs[id].targets[a] = 1'b1;
        end
      endcase
      if (ttype != T_SO_SHARED && recs[id].targets != '0) begin
        recs[id].snp_data  = data;
        recs[id].snp_dirty = data;
      end
    end
    unique case (ttype)
      T_SO_SHARED: recs[id].grant = recs[id].fwd ? ST_S : ST_E;
      T_SO_UNIQUE: recs[id].grant = ST_E;
      default: recs[id].grant = ST_M;
    endcase
    if (!placed && write_stash(ttype)) recs[id].grant = ST_I;
    if (!placed && stash_once(ttype)) recs[id].grant = ST_I;
    recs[id].plan_grant = recs[id].grant;
    recs[id].mem_err = mem_err && stash_reads_memory(recs[id]);
    return id;
  endfunction

  function automatic rb_commit_t base_commit(int id, rb_pipe_kind_e kind, rb_action_e action,
                                             int htid);
    rb_commit_t c;
    rec_t r;
    r               = recs[id];
    c               = '0;
    c.kind          = kind;
    c.action        = action;
    c.htid          = HTID_W'(htid);
    c.entry         = ENTRY_W'(id);
    c.partition     = PART_W'(r.partition);
    c.req.op        = op_of(r.ttype);
    c.req.io        = is_io(r.ttype);
    c.req.src       = AGENT_W'(r.agent);
    c.req.txn_id    = TXN_W'(r.txn);
    c.req.line      = r.line;
    c.req.stash_tgt = any_stash(r.ttype) ? AGENT_W'(r.tgt) : '0;
    c.set           = set_of(r.line);
    c.way           = WAY_W'($urandom_range(FILTER_WAYS - 1));
    c.plan          = plan_of(r);
    return c;
  endfunction

  function automatic int msg_key(logic [AGENT_W-1:0] agent, logic [TXN_W-1:0] txn);
    return int'(agent) * 256 + int'(txn);
  endfunction

  function automatic logic [LINE_W-1:0] line_in_set(int tag, int set);
    return LINE_W'((tag << SET_W) | set);
  endfunction

  // Takes the first queued item that is due.
  function automatic int first_due(int dues[$]);
    foreach (dues[i]) if (dues[i] <= cycle) return i;
    return -1;
  endfunction

  // COMPLETION CHECKS
  task automatic complete(int id);
    rec_t r;
    r = recs[id];
    if (r.complete) fail($sformatf("request %0d completed twice", id));
    recs[id].complete = 1'b1;
    if (last_done_arrival.exists(r.line) && last_done_arrival[r.line] > r.arrival) begin
      fail($sformatf("request %0d on line %h completed out of arrival order", id, r.line));
    end
    last_done_arrival[r.line] = r.arrival;
    completed[r.partition]++;
  endtask

  task automatic check_acked_read(int id);
    if (recs[id].acked && recs[id].sent) complete(id);
  endtask

  // An error Comp needs no CompAck, so its tracker may be reused while the Comp still queues.
  task automatic check_reuse(int htid, string what);
    if (htid < TRACKERS && trk_req[htid] >= 0 && !recs[trk_req[htid]].complete
        && recs[trk_req[htid]].ttype != T_ERR) begin
      fail($sformatf("tracker %0d %s before request %0d completed", htid, what, trk_req[htid]));
    end
  endtask

  // STASH MODEL
  // A stash finishes once R has its StashDone and has acknowledged it (StashOnce), T has
  // answered the offer, and then either T has its line and has acknowledged it, a holder's
  // forward has served T, or the declined stash has made its memory write and its decline
  // replay has committed. A partial write stash whose read failed sends no offer and is
  // replayed as a decline.
  task automatic stash_check_end(int id);
    rec_t r;
    bit   over;
    r = recs[id];
    if (r.complete || !r.started) return;
    if (write_stash(
            r.ttype
        ) && r.accept && r.data_seen && r.sent && r.t_acked && !r.wdone_queued) begin
      recs[id].wdone_queued = 1'b1;
      recs[id].taken_cycle  = cycle;
      wdone_wait.push_back(id);
    end
    over = 1'b1;
    if (stash_once(r.ttype)) over &= r.stash_done_seen && r.r_acked;
    if (!r.placed) begin
      if (write_stash(r.ttype)) over &= r.taken;
    end else if (read_failed(r)) begin
      over &= r.taken && r.decline_done;
    end else begin
      over &= r.answered && r.phase == 0;
      if (r.accept) begin
        if (!r.fwd_ok) over &= r.data_seen && r.sent && r.t_acked;
      end else begin
        if (stash_writes(r)) over &= r.taken;
        over &= r.decline_done;
      end
    end
    if (over) complete(id);
  endtask

  task automatic schedule_offer_answer(int id);
    rsp_item_t answer;
    rec_t      r;
    r                         = recs[id];
    answer.due                = cycle + $urandom_range(6, 24);
    answer.take               = 1'b1;
    answer.role               = ROLE_OFFER;
    answer.sid                = id;
    answer.flit               = '0;
    answer.flit.opcode        = RSP_SNP_RESP;
    answer.flit.agent         = AGENT_W'(r.tgt);
    answer.flit.htid          = HTID_W'(r.htid);
    answer.flit.state         = ST_I;
    answer.flit.txn_id        = r.accept ? TXN_W'(r.u_txn) : TXN_W'($urandom);
    answer.flit.shared_credit = r.accept;  // stash_accept
    agent_rsp_q.push_back(answer);
  endtask

  task automatic stash_start_job(int id);
    rec_t        r;
    rb_plan_t    plan;
    rb_snp_job_t want;
    r    = recs[id];
    plan = plan_of(r);
    if (plan.snp_op == SNP_NONE || r.job_seen || r.phase != 0) begin
      fail($sformatf("unexpected snoop job for stash %0d", id));
      return;
    end
    recs[id].job_seen = 1'b1;
    snoop_jobs++;
    want         = '0;
    want.htid    = HTID_W'(r.htid);
    want.op      = plan.snp_op;
    want.targets = plan.snp_targets;
    want.line    = r.line;
    if (snp_job != want) fail($sformatf("stash snoop job %p, expected %p", snp_job, want));
    snp_data[r.htid]       = 1'b0;
    snp_dirty[r.htid]      = 1'b0;
    snp_fwd_failed[r.htid] = 1'b0;
    if (want.op inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE}) begin
      recs[id].offer_seen = 1'b1;
      recs[id].phase      = 2;
      schedule_offer_answer(id);
    end else begin
      recs[id].phase = 1;
      snp_q.push_back('{due: cycle + $urandom_range(6, 30), htid: r.htid, data: r.snp_data,
                      dirty: r.snp_dirty, failed: 1'b0});
    end
  endtask

  // Offers after the holders' answers (and for a write stash after the whole line is at the
  // home), and the forward to the holder once T has accepted.
  task automatic check_late_job();
    int          id;
    rec_t        r;
    rb_snp_job_t want;
    id = (late_job.htid < TRACKERS) ? trk_req[late_job.htid] : -1;
    if (id < 0 || !any_stash(recs[id].ttype) || !recs[id].placed) begin
      fail($sformatf("late snoop job for tracker %0d, which runs no placed stash", late_job.htid));
      return;
    end
    r = recs[id];
    if (r.phase != 0) fail($sformatf("late job of stash %0d while its last job is open", id));
    stash_late_jobs++;
    want      = '0;
    want.htid = HTID_W'(r.htid);
    want.line = r.line;
    if (!r.offer_seen) begin
      if (r.ttype == T_SO_SHARED || (r.targets != '0 && !r.snp_done) || (write_stash(
              r.ttype
          ) && !r.landed) || read_failed(
              r
          ) || (stash_reads_memory(
              r
          ) && write_stash(
              r.ttype
          ) && !r.mrd_done)) begin
        fail($sformatf("offer of stash %0d before its line is ready", id));
      end
      want.op             = SNP_STASH_UNIQUE;
      want.targets        = AGENTS'(1) << r.tgt;
      recs[id].offer_seen = 1'b1;
      recs[id].phase      = 2;
      schedule_offer_answer(id);
    end else begin
      rsp_item_t answer;
      if (r.ttype != T_SO_SHARED || !r.fwd || !r.answered || !r.accept || r.fwd_seen) begin
        fail($sformatf("unexpected forward for stash %0d", id));
      end
      want.op           = SNP_SHARED_FWD;
      want.targets      = AGENTS'(1) << r.holder;
      want.fwd_agent    = AGENT_W'(r.tgt);
      want.fwd_txn_id   = TXN_W'(r.u_txn);
      recs[id].fwd_seen = 1'b1;
      recs[id].phase    = 3;
      answer.due        = cycle + $urandom_range(6, 24);
      answer.take       = 1'b1;
      answer.role       = ROLE_FWD;
      answer.sid        = id;
      answer.flit       = '0;
      answer.flit.htid  = HTID_W'(r.htid);
      if (r.snp_fail) begin
        answer.flit.opcode     = RSP_SNP_RESP;
        answer.flit.agent      = AGENT_W'(r.holder);
        answer.flit.fwd_failed = 1'b1;
      end else begin
        answer.flit.opcode = RSP_COMP_ACK;
        answer.flit.agent  = AGENT_W'(r.tgt);
        answer.flit.txn_id = TXN_W'(r.u_txn);
      end
      agent_rsp_q.push_back(answer);
    end
    if (late_job != want) fail($sformatf("late job %p, expected %p", late_job, want));
    snp_data[r.htid]       = 1'b0;
    snp_dirty[r.htid]      = 1'b0;
    snp_fwd_failed[r.htid] = 1'b0;
  endtask

  task automatic stash_job_done(int id, bit failed);
    unique case (recs[id].phase)
      1: recs[id].snp_done = 1'b1;
      2: ;
      3: begin
        recs[id].fwd_ok = !failed;
        if (failed) stash_fwd_fails++;
        else stash_forwards++;
      end
      default: fail($sformatf("snoop done for stash %0d with no job open", id));
    endcase
    recs[id].phase = 0;
    stash_check_end(id);
  endtask

  task automatic stash_rsp_event(rsp_item_t item);
    int id;
    id = item.sid;
    unique case (item.role)
      ROLE_OFFER: begin
        recs[id].answered = 1'b1;
        stash_ev_q.push_back('{kind: recs[id].accept ? 0 : 1, partition: recs[id].partition,
                             due: cycle + 1});
      end
      ROLE_R_ACK: recs[id].r_acked = 1'b1;
      ROLE_T_ACK: recs[id].t_acked = 1'b1;
      default: ;
    endcase
    stash_check_end(id);
  endtask

  // CompData to T under T's own txn_id and the tracker's HTID, in the granted state.
  task automatic stash_comp_data(int id);
    rec_t      r;
    rsp_item_t ack;
    ev_t       sent;
    rb_moesi_e want;
    bit        from_memory;
    r           = recs[id];
    want        = stash_grant(r);
    from_memory = stash_reads_memory(r);
    if (!r.placed || !r.answered || !r.accept || r.data_seen || r.phase != 0
        || (r.fwd && !(r.fwd_seen && r.snp_fail)) || (from_memory && !r.mrd_done)
        || (write_stash(
            r.ttype
        ) && !r.landed)) begin
      fail($sformatf("unexpected CompData for stash %0d", id));
    end
    if (dat.opcode != DAT_COMP_DATA || dat.state != want || dat.dirty != (want == ST_M)
        || dat.poison != (from_memory && r.mem_err) || dat.agent != AGENT_W'(r.tgt)
        || dat.txn_id != TXN_W'(r.u_txn)) begin
      fail($sformatf("CompData fields wrong for stash %0d: %p", id, dat));
    end
    recs[id].data_seen = 1'b1;
    sent.due = cycle + $urandom_range(1, 4);
    sent.htid = dat.htid;
    sent.err = 1'b0;
    sent_q.push_back(sent);
    ack.due         = cycle + $urandom_range(3, 10);
    ack.take        = 1'b0;
    ack.role        = ROLE_T_ACK;
    ack.sid         = id;
    ack.flit        = '0;
    ack.flit.opcode = RSP_COMP_ACK;
    ack.flit.agent  = dat.agent;
    ack.flit.htid   = dat.htid;
    ack.flit.txn_id = dat.txn_id;
    agent_rsp_q.push_back(ack);
  endtask

  // The decline replay goes once T has declined (or the read failed) and any memory write
  // owed is taken.
  task automatic commit_decline(int id);
    pitem_t item;
    item           = '{kind: PK_NEW, action: ACT_START, park: PARK_NONE, default: 0};
    item.kind      = PK_DECLINE;
    item.id        = id;
    item.htid      = recs[id].htid;
    item.cam_owner = -1;
    item.way       = -1;
    replay_q.push_back(item);
  endtask

  task automatic stash_decline_retry(int htid);
    int   id;
    rec_t r;
    id = (htid < TRACKERS) ? trk_req[htid] : -1;
    if (id < 0 || !any_stash(recs[id].ttype) || !recs[id].placed || recs[id].decline_seen) begin
      fail($sformatf("decline replay of tracker %0d, which has no stash to replay", htid));
      return;
    end
    r = recs[id];
    if (!(read_failed(r) && r.mrd_done) && !(r.answered && !r.accept)) begin
      fail($sformatf("decline replay of stash %0d, which T did not decline", id));
    end
    if ((stash_writes(r) || read_failed(r)) && !r.taken) begin
      fail($sformatf("decline replay of stash %0d before its memory write was taken", id));
    end
    recs[id].decline_seen = 1'b1;
    stash_declines++;
    commit_decline(id);
  endtask

  // EGRESS AND MEMORY MODELS
  task automatic egress_step();
    rsp_ready = chance(rsp_pct);
    dat_ready = chance(dat_pct);
    mrd_ready = chance(mrd_pct);
    mwr_ready = chance(mwr_pct);
    io_cmd_ready = chance(io_pct);
    late_job_ready = chance(late_pct);
    if (late_job_valid && late_job_ready) check_late_job();

    if (rsp_valid && rsp_ready) begin
      int id;
      id = by_txn.exists(msg_key(rsp.agent, rsp.txn_id)) ? by_txn[msg_key(rsp.agent, rsp.txn_id)] :
          -1;
      // an error Comp names no tracker
      if (id >= 0 && rsp.err && rsp.htid != '0) begin
        fail($sformatf("error Comp carries HTID %0d", rsp.htid));
      end
      if (id >= 0 && !rsp.err && recs[id].htid != int'(rsp.htid)) id = -1;
      if (id < 0) begin
        fail($sformatf("RSP for tracker %0d with no request", rsp.htid));
      end else begin
        rec_t r;
        r = recs[id];
        if (rsp.agent != AGENT_W'(r.agent) || rsp.txn_id != TXN_W'(r.txn)) begin
          fail($sformatf("RSP of request %0d names the wrong agent or id", id));
        end
        if (rsp.opcode == RSP_STASH_DONE) begin
          rsp_item_t ack;
          if (!stash_once(r.ttype) || r.stash_done_seen || rsp.err || rsp.state != ST_I) begin
            fail($sformatf("unexpected StashDone for request %0d", id));
          end
          recs[id].stash_done_seen = 1'b1;
          ack.due                  = r.hold_ack ? NEVER : cycle + $urandom_range(2, 9);
          ack.take                 = 1'b0;
          ack.role                 = ROLE_R_ACK;
          ack.sid                  = id;
          ack.flit                 = '0;
          ack.flit.opcode          = RSP_COMP_ACK;
          ack.flit.agent           = rsp.agent;
          ack.flit.htid            = rsp.htid;
          ack.flit.txn_id          = rsp.txn_id;
          agent_rsp_q.push_back(ack);
        end else if (rsp.opcode == RSP_COMP) begin
          if (r.comp_seen) fail($sformatf("second Comp for request %0d", id));
          recs[id].comp_seen = 1'b1;
          if (snoops(r.ttype) && !r.snp_done) fail($sformatf("Comp before the snoops of %0d", id));
          unique case (r.ttype)
            T_CU, T_CU_SNOOP: begin
              if (rsp.state != r.grant || rsp.err) fail($sformatf("bad upgrade Comp %0d", id));
            end
            T_WB_NOPULL, T_EVICT: begin
              if (rsp.state != ST_I || rsp.err) fail($sformatf("bad Comp for request %0d", id));
            end
            T_ERR:   if (!rsp.err) fail($sformatf("error Comp without err for request %0d", id));
            default: fail($sformatf("Comp for request %0d of type %s", id, r.ttype.name()));
          endcase
          if (r.ttype == T_ERR) begin
            errors_open[r.partition]--;
            complete(id);
          end else begin
            rsp_item_t ack;
            ack.due         = cycle + $urandom_range(2, 9);
            ack.flit        = '0;
            ack.flit.opcode = RSP_COMP_ACK;
            ack.flit.agent  = rsp.agent;
            ack.flit.htid   = rsp.htid;
            ack.flit.txn_id = rsp.txn_id;
            if (r.hold_ack) ack.due = NEVER;
            agent_rsp_q.push_back(ack);
          end
        end else if (rsp.opcode == RSP_DATA_PULL) begin
          dat_item_t copy;
          if (r.ttype == T_ATOMIC) begin
            if (!r.slot_done || r.pull_seen) fail($sformatf("DataPull of Atomic %0d early", id));
          end else if (r.ttype != T_WB_PULL || r.pull_seen) begin
            fail($sformatf("unexpected DataPull %0d", id));
          end
          recs[id].pull_seen = 1'b1;
          copy.due           = cycle + $urandom_range(2, 9);
          copy.hdr           = '0;
          copy.hdr.opcode    = (r.ttype == T_ATOMIC) ? DAT_ATOMIC_DATA : DAT_COPY_BACK;
          copy.hdr.agent     = rsp.agent;
          copy.hdr.htid      = rsp.htid;
          copy.hdr.txn_id    = rsp.txn_id;
          copy.hdr.dirty     = r.dirty;
          copy.hdr.state     = r.dirty ? ST_M : ST_E;
          agent_dat_q.push_back(copy);
        end else begin
          fail($sformatf("unexpected RSP opcode %s", rsp.opcode.name()));
        end
      end
    end

    if (dat_valid && dat_ready) begin
      int id;
      id = (dat.htid < TRACKERS) ? trk_req[dat.htid] : -1;
      if (id < 0) begin
        fail($sformatf("DAT for tracker %0d with no request", dat.htid));
      end else if (any_stash(recs[id].ttype)) begin
        stash_comp_data(id);
      end else if (recs[id].ttype == T_ATOMIC) begin
        atomic_comp_data(id);
      end else begin
        rec_t r;
        rsp_item_t ack;
        ev_t sent;
        r = recs[id];
        if (!is_read(
                r.ttype
            ) || (reads_memory(
                r
            ) ? !r.mrd_done : !r.snp_done) || r.data_seen || (forwards(
                r.ttype
            ) && !r.snp_fail)) begin
          fail($sformatf("unexpected CompData for request %0d", id));
        end
        if (dat.opcode != DAT_COMP_DATA || dat.state != r.grant || dat.dirty != (r.grant == ST_M)
            || dat.poison != r.mem_err || dat.agent != AGENT_W'(r.agent)
            || dat.txn_id != TXN_W'(r.txn)) begin
          fail($sformatf("CompData fields wrong for request %0d", id));
        end
        recs[id].data_seen = 1'b1;
        sent.due = cycle + $urandom_range(1, 4);
        sent.htid = dat.htid;
        sent.err = 1'b0;
        sent_q.push_back(sent);
        ack.due         = r.hold_ack ? NEVER : cycle + $urandom_range(3, 10);
        ack.flit        = '0;
        ack.flit.opcode = RSP_COMP_ACK;
        ack.flit.agent  = dat.agent;
        ack.flit.htid   = dat.htid;
        ack.flit.txn_id = dat.txn_id;
        agent_rsp_q.push_back(ack);
      end
    end

    if (mrd_valid && mrd_ready && mrd.htid < TRACKERS && trk_req[mrd.htid] >= 0) begin
      int p;
      p = recs[trk_req[mrd.htid]].partition;
      port_reads[p]++;
      if (port_reads[p] > rd_charged[p]) begin
        fail($sformatf("memory read of partition %0d ahead of its charge", p));
      end
    end
    if (mwr_valid && mwr_ready && mwr.htid < TRACKERS && trk_req[mwr.htid] >= 0) begin
      int p;
      p = recs[trk_req[mwr.htid]].partition;
      port_writes[p]++;
      if (port_writes[p] > wr_charged[p]) begin
        fail($sformatf("memory write of partition %0d ahead of its charge", p));
      end
    end

    if (mrd_valid && mrd_ready) begin
      int id;
      id = (mrd.htid < TRACKERS) ? trk_req[mrd.htid] : -1;
      if (id >= 0 && recs[id].ttype == T_ATOMIC) begin
        if (recs[id].mrd_seen || !reads_memory(
                recs[id]
            ) || (!recs[id].mem_first && !recs[id].snp_done)) begin
          fail($sformatf("unexpected memory read for Atomic %0d", id));
        end else begin
          recs[id].mrd_seen = 1'b1;
          mrd_q.push_back('{due: cycle + $urandom_range(3, mem_latency_max), htid: mrd.htid,
                          err: recs[id].mem_err});
        end
      end else if (id < 0 || recs[id].mrd_seen || recs[id].line != mrd.line || (any_stash(
              recs[id].ttype
          ) ? !stash_may_read(
              recs[id]
          ) : (!reads_memory(
              recs[id]
          ) || (snoops(
              recs[id].ttype
          ) && !recs[id].snp_done)))) begin
        fail($sformatf("unexpected memory read for tracker %0d", mrd.htid));
      end else begin
        ev_t ev;
        recs[id].mrd_seen = 1'b1;
        ev.due = cycle + $urandom_range(3, mem_latency_max);
        ev.htid = mrd.htid;
        ev.err = recs[id].mem_err;
        mrd_q.push_back(ev);
      end
    end

    // I/O ports: a read line goes out once the data is in the buffer line, and a write line is
    // copied in once every snoop has been answered.
    if (io_cmd_valid && io_cmd_ready) begin
      int id;
      id = (io_cmd.htid < TRACKERS) ? trk_req[io_cmd.htid] : -1;
      if (id < 0 || !is_io(recs[id].ttype) || recs[id].cmd_seen) begin
        fail($sformatf("I/O command for tracker %0d without an I/O request waiting", io_cmd.htid));
      end else begin
        rec_t       r;
        rb_io_cmd_t want;
        ev_t        ev;
        r          = recs[id];
        want       = '0;
        want.write = io_write(r.ttype);
        want.port  = IO_W'(r.agent);
        want.slot  = TXN_W'(r.txn);
        want.htid  = HTID_W'(r.htid);
        want.err   = io_read(r.ttype) && r.mem_err;
        if (io_cmd != want) fail($sformatf("I/O command %p, expected %p", io_cmd, want));
        if (io_write(
                r.ttype
            ) ? ((snoops(
                r.ttype
            ) || r.targets != '0) && !r.snp_done) : (reads_memory(
                r
            ) ? !r.mrd_done : !r.snp_done)) begin
          fail($sformatf("I/O command for request %0d before its snoops or data", id));
        end
        recs[id].cmd_seen = 1'b1;
        ev.due = cycle + $urandom_range(2, 10);
        ev.htid = int'(io_cmd.htid);
        ev.err = 1'b0;
        if (io_write(r.ttype)) begin
          landed_q.push_back(ev);
          io_writes++;
        end else begin
          read_out_q.push_back(ev);
          io_reads++;
          if (want.err) io_read_errors++;
          if (r.ttype == T_IO_READ_SNP && r.snp_data) io_snoop_once++;
        end
      end
    end

    if (mwr_valid && mwr_ready && mwr.htid < TRACKERS && trk_req[mwr.htid] >= 0
        && recs[trk_req[mwr.htid]].ttype == T_ATOMIC) begin
      int id;
      id = trk_req[mwr.htid];
      if (!recs[id].line_done || recs[id].mwr_seen || recs[id].line != mwr.line
          || mwr.strb != '1) begin
        fail($sformatf("unexpected memory write for Atomic %0d", id));
      end else begin
        recs[id].mwr_seen = 1'b1;
        taken_q.push_back('{due: cycle + $urandom_range(2, 10), htid: mwr.htid, err: 1'b0});
      end
    end else if (mwr_valid && mwr_ready && mwr.htid < TRACKERS && trk_req[mwr.htid] >= 0
        && io_write(
            recs[trk_req[mwr.htid]].ttype
        )) begin
      int id;
      id = trk_req[mwr.htid];
      if (!recs[id].landed || recs[id].mwr_seen || recs[id].line != mwr.line) begin
        fail($sformatf("unexpected memory write for I/O request %0d", id));
      end else if (write_stash(
              recs[id].ttype
          ) && recs[id].placed && !read_failed(
              recs[id]
          ) && !(recs[id].answered && !recs[id].accept)) begin
        fail($sformatf("memory write for write stash %0d, which T did not decline", id));
      end else begin
        ev_t ev;
        if (mwr.strb != io_strobes(recs[id])) begin
          fail($sformatf(
               "I/O write %0d went to memory with strobes %h, expected %h",
               id,
               mwr.strb,
               io_strobes(
                   recs[id]
               )
               ));
        end
        if (partial(recs[id].ttype)) begin
          if (recs[id].snp_data) io_merged++;
          else io_masked++;
        end
        recs[id].mwr_seen = 1'b1;
        ev.due = cycle + $urandom_range(2, 10);
        ev.htid = mwr.htid;
        ev.err = 1'b0;
        taken_q.push_back(ev);
      end
    end else if (mwr_valid && mwr_ready && mwr.htid < TRACKERS && trk_req[mwr.htid] >= 0
                 && stash_once(
            recs[trk_req[mwr.htid]].ttype
        )) begin
      int id;
      id = trk_req[mwr.htid];
      if (!stash_writes(
              recs[id]
          ) || !recs[id].answered || recs[id].accept || recs[id].mwr_seen ||
              recs[id].line != mwr.line || mwr.strb != '1) begin
        fail($sformatf("unexpected memory write for stash %0d", id));
      end else begin
        ev_t ev;
        recs[id].mwr_seen = 1'b1;
        ev.due = cycle + $urandom_range(2, 10);
        ev.htid = mwr.htid;
        ev.err = 1'b0;
        taken_q.push_back(ev);
      end
    end else if (mwr_valid && mwr_ready) begin
      int id;
      id = (mwr.htid < TRACKERS) ? trk_req[mwr.htid] : -1;
      if (id < 0 || recs[id].ttype != T_WB_PULL || !recs[id].cb_done || !recs[id].dirty
          || recs[id].mwr_seen || recs[id].line != mwr.line || mwr.strb != '1) begin
        fail($sformatf("unexpected memory write for tracker %0d", mwr.htid));
      end else begin
        ev_t ev;
        recs[id].mwr_seen = 1'b1;
        ev.due = cycle + $urandom_range(2, 10);
        ev.htid = mwr.htid;
        ev.err = 1'b0;
        taken_q.push_back(ev);
      end
    end
  endtask

  // EVENTS BACK INTO THE TRACKERS
  task automatic events_step();
    int index;
    int dues  [$];

    mrd_done_valid  = 1'b0;
    mrd_done_htid   = '0;
    mrd_done_err    = 1'b0;
    mwr_taken_valid = 1'b0;
    mwr_taken_htid  = '0;
    dat_sent_valid  = 1'b0;
    dat_sent_htid   = '0;
    rsp_ev_valid    = 1'b0;
    rsp_ev          = '0;
    rsp_take        = 1'b0;
    dat_hdr_valid   = 1'b0;
    dat_hdr         = '0;
    dat_ev_valid    = 1'b0;
    dat_ev          = '0;
    snp_done        = '0;

    // snoop engine: a done pulse, with the flags held until the next job of the HTID
    for (int i = snp_q.size() - 1; i >= 0; i--) begin
      if (snp_q[i].due <= cycle) begin
        int id;
        id                            = trk_req[snp_q[i].htid];
        snp_done[snp_q[i].htid]       = 1'b1;
        snp_data[snp_q[i].htid]       = snp_q[i].data;
        snp_dirty[snp_q[i].htid]      = snp_q[i].dirty;
        snp_fwd_failed[snp_q[i].htid] = snp_q[i].failed;
        if (any_stash(recs[id].ttype)) begin
          stash_job_done(id, snp_q[i].failed);
        end else begin
          recs[id].snp_done = 1'b1;
          if (forwards(recs[id].ttype) && !recs[id].snp_fail) complete(id);
        end
        snp_q.delete(i);
      end
    end
    foreach (bi_done_at[h]) begin
      if (bi_done_at[h] == cycle) begin
        snp_done[h]  = 1'b1;
        snp_dirty[h] = 1'b0;
      end
    end

    dues = {};
    foreach (mrd_q[i]) dues.push_back(mrd_q[i].due);
    index = first_due(dues);
    if (index >= 0) begin
      mrd_done_valid = 1'b1;
      mrd_done_htid = HTID_W'(mrd_q[index].htid);
      mrd_done_err = mrd_q[index].err;
      recs[trk_req[mrd_q[index].htid]].mrd_done = 1'b1;
      if (read_failed(recs[trk_req[mrd_q[index].htid]])) begin
        stash_ev_q.push_back('{kind: 2, partition: recs[trk_req[mrd_q[index].htid]].partition,
                             due: cycle + 1});
      end
      mrd_q.delete(index);
    end

    if (!hold_taken) begin
      dues = {};
      foreach (taken_q[i]) dues.push_back(taken_q[i].due);
      index = first_due(dues);
      if (index >= 0) begin
        int id;
        id = trk_req[taken_q[index].htid];
        mwr_taken_valid = 1'b1;
        mwr_taken_htid = HTID_W'(taken_q[index].htid);
        recs[id].taken = 1'b1;
        recs[id].taken_cycle = cycle;
        if (io_write(recs[id].ttype)) wdone_wait.push_back(id);
        if (any_stash(recs[id].ttype) && recs[id].placed) stash_check_end(id);
        else if (recs[id].ttype != T_ATOMIC) complete(id);
        taken_q.delete(index);
      end
    end

    // the port's data-buffer handshakes, reported a cycle after they happen
    io_landed_valid   = 1'b0;
    io_landed_htid    = '0;
    io_landed_strb    = '0;
    io_read_out_valid = 1'b0;
    io_read_out_htid  = '0;
    dues = {};
    foreach (landed_q[i]) dues.push_back(landed_q[i].due);
    index = first_due(dues);
    if (index >= 0) begin
      int id;
      id = trk_req[landed_q[index].htid];
      io_landed_valid = 1'b1;
      io_landed_htid = HTID_W'(landed_q[index].htid);
      io_landed_strb = recs[id].io_mask;
      recs[id].landed = 1'b1;
      landed_q.delete(index);
    end
    dues = {};
    foreach (read_out_q[i]) dues.push_back(read_out_q[i].due);
    index = first_due(dues);
    if (index >= 0) begin
      int id;
      id = trk_req[read_out_q[index].htid];
      io_read_out_valid = 1'b1;
      io_read_out_htid = HTID_W'(read_out_q[index].htid);
      recs[id].read_out = 1'b1;
      complete(id);
      read_out_q.delete(index);
    end

    dues = {};
    foreach (sent_q[i]) dues.push_back(sent_q[i].due);
    index = first_due(dues);
    if (index >= 0) begin
      int id;
      id = trk_req[sent_q[index].htid];
      dat_sent_valid = 1'b1;
      dat_sent_htid = HTID_W'(sent_q[index].htid);
      recs[id].sent = 1'b1;
      if (any_stash(recs[id].ttype)) stash_check_end(id);
      else check_acked_read(id);
      sent_q.delete(index);
    end

    if (inject_rsp_q.size() != 0) begin
      rsp_ev_valid = 1'b1;
      rsp_ev       = inject_rsp_q.pop_front().flit;
    end else begin
      dues = {};
      foreach (agent_rsp_q[i]) dues.push_back(agent_rsp_q[i].due);
      index = first_due(dues);
      if (index >= 0) begin
        int id;
        id           = trk_req[agent_rsp_q[index].flit.htid];
        rsp_ev_valid = 1'b1;
        rsp_ev       = agent_rsp_q[index].flit;
        rsp_take     = agent_rsp_q[index].take;
        if (agent_rsp_q[index].role != ROLE_NONE) begin
          if (rsp_take) begin
            snp_q.push_back('{due: cycle + 1, htid: int'(rsp_ev.htid), data: 1'b0, dirty: 1'b0,
                            failed: rsp_ev.fwd_failed});
          end
          stash_rsp_event(agent_rsp_q[index]);
        end else if (rsp_take) begin
          // the engine's done follows the answer that retires its last target
          snp_q.push_back('{due: cycle + 1, htid: int'(rsp_ev.htid), data: 1'b0, dirty: 1'b0,
                          failed: rsp_ev.fwd_failed});
          if (rsp_ev.opcode == RSP_COMP_ACK) recs[id].acked = 1'b1;
        end else begin
          recs[id].acked = 1'b1;
          if (is_read(recs[id].ttype) || recs[id].ttype == T_ATOMIC) check_acked_read(id);
          else complete(id);
        end
        agent_rsp_q.delete(index);
      end
    end

    // DAT: the header a cycle ahead of the event, which only a taken flit gets
    if (hdr_pending) begin
      if (hdr_injected) begin
        if (hdr_accepted) fail($sformatf("a tracker took stray DAT for HTID %0d", hdr_last.htid));
        else refused++;
      end else if (!hdr_accepted) begin
        fail($sformatf("CopyBack for HTID %0d was refused", hdr_last.htid));
      end else begin
        int id;
        id = trk_req[hdr_last.htid];
        if (recs[id].ttype == T_ATOMIC) begin
          recs[id].operand = 1'b1;
        end else begin
          recs[id].cb_done = 1'b1;
          if (!recs[id].dirty) complete(id);
        end
      end
      if (hdr_accepted) begin
        dat_ev_valid = 1'b1;
        dat_ev       = hdr_last;
      end
    end
    hdr_pending = 1'b0;
    if (inject_dat_q.size() != 0) begin
      dat_hdr_valid = 1'b1;
      dat_hdr       = inject_dat_q.pop_front().hdr;
      hdr_pending   = 1'b1;
      hdr_injected  = 1'b1;
    end else begin
      dues = {};
      foreach (agent_dat_q[i]) dues.push_back(agent_dat_q[i].due);
      index = first_due(dues);
      if (index >= 0) begin
        dat_hdr_valid = 1'b1;
        dat_hdr       = agent_dat_q[index].hdr;
        hdr_pending   = 1'b1;
        hdr_injected  = 1'b0;
        if (dup_copy_back) begin
          inject_dat_q.push_back('{due: cycle, hdr: dat_hdr});
          dup_copy_back = 1'b0;
        end
        agent_dat_q.delete(index);
      end
    end
    hdr_last = dat_hdr;
  endtask

  always @(negedge clk) hdr_accepted <= dat_accept;

  // SNOOP ENGINE MODEL
  // A forward is retired by the requester's CompAck, or by a failed SnpResp from its target.
  task automatic check_job();
    int id;
    rec_t r;
    rb_snp_job_t want;
    rb_plan_t plan;
    id = (snp_job.htid < TRACKERS) ? trk_req[snp_job.htid] : -1;
    if (id < 0) begin
      fail($sformatf("snoop job for tracker %0d with no request", snp_job.htid));
      return;
    end
    r = recs[id];
    if (any_stash(r.ttype)) begin
      stash_start_job(id);
      return;
    end
    if (r.ttype == T_ATOMIC && r.targets != '0 && !r.job_seen) begin
      recs[id].job_seen = 1'b1;
      if (snp_job.op != SNP_UNIQUE || snp_job.targets != r.targets || snp_job.line != r.line) begin
        fail($sformatf("snoop job of Atomic %0d wrong", id));
      end
      snp_data[r.htid]  = 1'b0;
      snp_dirty[r.htid] = 1'b0;
      snp_q.push_back('{due: cycle + r.snp_delay, htid: r.htid, data: r.snp_data,
                      dirty: r.snp_dirty, failed: 1'b0});
      return;
    end
    if (!snoops(r.ttype) || r.job_seen) begin
      fail($sformatf("unexpected snoop job for request %0d", id));
      return;
    end
    recs[id].job_seen = 1'b1;
    snoop_jobs++;
    plan            = plan_of(r);
    want            = '0;
    want.htid       = HTID_W'(r.htid);
    want.op         = plan.snp_op;
    want.targets    = r.targets;
    want.data_valid = plan.snp_data_valid;
    want.data_agent = plan.snp_data_agent;
    want.line       = r.line;
    if (forwards(r.ttype)) begin
      want.fwd_agent  = AGENT_W'(r.agent);
      want.fwd_txn_id = TXN_W'(r.txn);
    end
    if (snp_job != want) fail($sformatf("snoop job %p, expected %p", snp_job, want));
    snp_data[r.htid]       = 1'b0;
    snp_dirty[r.htid]      = 1'b0;
    snp_fwd_failed[r.htid] = 1'b0;
    if (forwards(r.ttype)) begin
      rsp_item_t answer;
      answer.due       = cycle + $urandom_range(6, 24);
      answer.take      = 1'b1;
      answer.flit      = '0;
      answer.flit.htid = HTID_W'(r.htid);
      if (r.snp_fail) begin
        answer.flit.opcode     = RSP_SNP_RESP;
        answer.flit.fwd_failed = 1'b1;
        for (int a = 0; a < AGENTS; a++) if (r.targets[a]) answer.flit.agent = AGENT_W'(a);
      end else begin
        answer.flit.opcode = RSP_COMP_ACK;
        answer.flit.agent  = AGENT_W'(r.agent);
        answer.flit.txn_id = TXN_W'(r.txn);
      end
      if (r.hold_ack) answer.due = NEVER;
      agent_rsp_q.push_back(answer);
    end else begin
      snp_q.push_back('{due: cycle + $urandom_range(6, 30), htid: r.htid, data: r.snp_data,
                      dirty: r.snp_dirty, failed: 1'b0});
    end
  endtask

  // REQUEST SIDE MODEL
  task automatic request_side_step();
    for (int h = 0; h < HTIDS; h++) list_nonempty[h] = lists[h].size() != 0;
    if (expect_move) begin
      if (!list_move_valid || int'(list_move_from) != expect_move_from
          || int'(list_move_to) != expect_move_to) begin
        fail($sformatf("BI list move %0d -> %0d missing or wrong", expect_move_from, expect_move_to
             ));
      end
      expect_move = 1'b0;
    end else if (list_move_valid) begin
      fail($sformatf("list move from HTID %0d with no BI replay", list_move_from));
    end
    handoff_ready = chance(handoff_pct);
    retry_ready   = chance(retry_pct);

    if (handoff_valid && handoff_ready) begin
      pitem_t item;
      if (lists[handoff_htid].size() == 0) begin
        fail($sformatf("handoff of tracker %0d with an empty list", handoff_htid));
      end else begin
        check_reuse(handoff_htid, "handed off");
        item           = '{kind: PK_NEW, action: ACT_START, park: PARK_NONE, default: 0};
        item.kind      = PK_REPLAY;
        item.id        = lists[handoff_htid][0];
        item.htid      = handoff_htid;
        item.cam_owner = -1;
        replay_q.push_back(item);
        handoffs++;
      end
    end

    if (retry_valid && retry_ready && retry_decline) begin
      stash_decline_retry(int'(retry_htid));
    end else if (retry_valid && retry_ready) begin
      retry_seen.push_back(int'(retry_htid));
      if (!manual_retry)
        fail($sformatf("retry of tracker %0d in a test without parking", retry_htid));
    end
  endtask

  // FILTER COMMIT MODEL
  // A0 at a0, owner view sampled at a0+2, decision and pool actions at a0+5, commit at a0+6.
  // The replay of a BI entry's head starts the entry's handover tracker, which takes the rest
  // of the list.
  task automatic do_commit(pitem_t item);
    rb_commit_t c;
    rb_commit_t seen;
    int         owner;
    c     = item.commit;
    owner = int'(c.htid);
    if (c.kind == PK_REPLAY && owner >= TRACKERS) begin
      if (!bi_handover.exists(owner)) fail($sformatf("replay of BI entry %0d, no victim", owner));
      else owner = bi_handover[owner];
    end
    if (c.victim_valid) begin
      bi_handover[int'(c.victim_bi)] = int'(c.handover_htid);
      last_victim_bi = int'(c.victim_bi);
    end
    commit_valid = 1'b1;
    commit       = c;
    commit_owner = HTID_W'(owner);
    seen         = c;
    seen.htid    = HTID_W'(owner);
    clog.push_back('{cycle: cycle, commit: seen});
    if (clog.size() > 16) void'(clog.pop_front());
    if (c.action == ACT_LINK) begin
      int ln;
      for (int t = 0; t < TRACKERS; t++) begin
        if (t == int'(c.htid) && owner_fall[t] == item.a0 + 3) link_last_seen++;
        if (t == int'(c.htid) && probe_life[t] == LIFE_DRAIN) link_in_drain++;
      end
      ln = int'(c.htid);
      lists[ln].push_back(item.id);
    end else begin
      if (c.kind == PK_REPLAY) begin
        if (lists[c.htid].size() == 0 || lists[c.htid][0] != item.id) begin
          fail($sformatf("replay of request %0d is not the head of its list", item.id));
        end else begin
          void'(lists[c.htid].pop_front());
        end
        if (owner != int'(c.htid)) begin
          if (lists[owner].size() != 0) fail($sformatf("handover tracker %0d has a list", owner));
          lists[owner] = lists[c.htid];
          lists[c.htid].delete();
          expect_move      = 1'b1;
          expect_move_from = int'(c.htid);
          expect_move_to   = owner;
          bi_moves++;
        end
      end
      if (c.kind == PK_DECLINE) begin
        if (trk_req[owner] != item.id) fail($sformatf("decline replay names tracker %0d", owner));
        recs[item.id].decline_done = 1'b1;
        stash_check_end(item.id);
      end else if (c.kind != PK_RETRY) begin
        check_reuse(owner, "taken again");
        if (owner < TRACKERS && probe_done_pending[owner] && !probe_done_grant[owner]) begin
          if (c.kind == PK_REPLAY) done_met_replay++;
          else done_met_alloc++;
        end
        if (!c.req.io) by_txn[msg_key(c.req.src, c.req.txn_id)] = item.id;
        if (recs[item.id].ttype == T_ERR && c.action == ACT_START)
          errors_open[recs[item.id].partition]++;
        trk_req[owner]        = item.id;
        recs[item.id].htid    = owner;
        recs[item.id].started = 1'b1;
      end
    end
  endtask

  task automatic decide(input pitem_t item, output rb_commit_t decided);
    rb_commit_t c;
    int owner;
    if (item.kind == PK_NEW && !item.forced) begin
      owner = item.cam_owner;
      foreach (clog[i]) begin
        if (clog[i].cycle >= item.a0 + 2 && clog[i].commit.req.line == recs[item.id].line
            && clog[i].commit.kind != PK_RETRY) begin
          owner = int'(clog[i].commit.htid);
        end
      end
      if (owner >= 0) begin
        drop_reservation = 1'b1;
        c = base_commit(item.id, PK_NEW, ACT_LINK, owner);
      end else begin
        take_alloc = 1'b1;
        c = base_commit(item.id, PK_NEW, ACT_START, int'(alloc_htid));
      end
    end else if (item.kind == PK_NEW) begin
      if (item.alloc) begin
        if (item.a0 == cycle - 5 && !can_reserve) fail("forced commit without a free tracker");
        take_alloc = 1'b1;
        if (item.a0 == cycle - 5) reserve = 1'b1;
      end
      c = base_commit(item.id, PK_NEW, item.action, item.alloc ? int'(alloc_htid) : item.htid);
    end else begin
      c = base_commit(item.id, item.kind, item.forced ? item.action : ACT_START, item.htid);
    end
    // The decline replay only takes T out of the entry, so it carries no plan but its kind.
    if (item.kind == PK_DECLINE) begin
      c.plan     = '0;
      c.plan.txn = stash_once(recs[item.id].ttype) ? TXN_STASH : TXN_IO_WRITE;
    end
    if (item.forced) begin
      c.park = item.park;
      if (item.way >= 0) c.way = WAY_W'(item.way);
      if (item.victim) begin
        take_bi                = 1'b1;
        c.victim_valid         = 1'b1;
        c.victim_bi            = bi_free_id;
        c.victim_line          = item.victim_line;
        // A victim with a sharer waits for its snoop, so its BI entry keeps the line until the
        // test answers it.
        c.victim_entry         = '0;
        c.victim_entry.sharers = AGENTS'(1);
        if (item.victim_from) begin
          c.victim_from_valid = 1'b1;
          c.victim_from_htid  = HTID_W'(item.victim_from_htid);
          c.handover_htid     = HTID_W'(item.victim_from_htid);
        end else begin
          take_handover   = 1'b1;
          c.handover_htid = handover_htid;
        end
      end
    end
    decided = c;
  endtask

  task automatic filter_step();
    reserve          = 1'b0;
    take_alloc       = 1'b0;
    take_handover    = 1'b0;
    drop_reservation = 1'b0;
    take_bi          = 1'b0;
    commit_valid     = 1'b0;
    commit           = '0;
    commit_owner     = '0;

    // F5
    if (pipe.size() != 0 && pipe[0].a0 + 6 == cycle) do_commit(pipe.pop_front());

    // F4
    foreach (pipe[i]) begin
      if (pipe[i].a0 + 5 == cycle) begin
        rb_commit_t decided;
        decide(pipe[i], decided);
        pipe[i].commit = decided;
      end
    end

    // F1 owner view
    foreach (pipe[i]) begin
      if (pipe[i].a0 + 2 == cycle) begin
        pipe[i].cam_owner = -1;
        for (int h = 0; h < HTIDS; h++) begin
          if (owner_valid[h] && owner_line[h] == recs[pipe[i].id].line) pipe[i].cam_owner = h;
        end
      end
    end

    // A0, replays ahead of new requests
    if (replay_q.size() != 0) begin
      pitem_t item;
      item    = replay_q.pop_front();
      item.a0 = cycle;
      pipe.push_back(item);
    end else if (new_q.size() != 0 && (new_q[0].forced || can_reserve)) begin
      pitem_t item;
      item = new_q.pop_front();
      if (item.forced) begin
        item.a0 = cycle - 4;  // forced commits skip the pipeline delay
        pipe.push_back(item);
      end else begin
        reserve = 1'b1;
        item.a0 = cycle;
        pipe.push_back(item);
      end
    end
  endtask

  task automatic issue(int id);
    pitem_t item;
    item           = '{kind: PK_NEW, action: ACT_START, park: PARK_NONE, default: 0};
    item.kind      = PK_NEW;
    item.id        = id;
    item.cam_owner = -1;
    item.way       = -1;
    new_q.push_back(item);
  endtask

  task automatic issue_forced(int id, rb_pipe_kind_e kind, rb_action_e action, rb_park_e park,
                              int htid, int way, bit alloc);
    pitem_t item;
    item           = '{kind: PK_NEW, action: ACT_START, park: PARK_NONE, default: 0};
    item.kind      = kind;
    item.id        = id;
    item.htid      = htid;
    item.cam_owner = -1;
    item.forced    = 1'b1;
    item.action    = action;
    item.park      = park;
    item.way       = way;
    item.alloc     = alloc;
    new_q.push_back(item);
  endtask

  // An accepted write stash reports its line done without a memory write, once T has the line.
  function automatic int wdone_limit(int id);
    return (write_stash(recs[id].ttype) && recs[id].accept) ? STASH_WDONE_LIMIT : WDONE_LIMIT;
  endfunction

  task automatic match_stash_event(int kind, int partition);
    foreach (stash_ev_q[i]) begin
      if (stash_ev_q[i].kind == kind) begin
        if (stash_ev_q[i].partition != partition) begin
          fail($sformatf(
               "stash event %0d for partition %0d, expected partition %0d",
               kind,
               partition,
               stash_ev_q[i].partition
               ));
        end
        stash_ev_q.delete(i);
        stash_events[kind]++;
        return;
      end
    end
    fail($sformatf("stash event %0d for partition %0d not expected", kind, partition));
  endtask

  // MONITORS
  // Charges of the cycle are counted ahead of the port handshakes, because a line is charged at
  // its grant, no later than it reaches the port.
  task automatic regulator_step();
    for (int p = 0; p < PARTITIONS; p++) begin
      rd_charged[p] += int'(bw_rd_line[p]);
      wr_charged[p] += int'(bw_wr_lines[p]);
      if (bw_wr_lines[p] == 2'd3) fail($sformatf("three write lines charged to partition %0d", p));
      if (bw_waiting[p] && !bw_enabled[p] && !enabled_before[p]) begin
        fail($sformatf("partition %0d waits with its regulator disabled", p));
      end
      enabled_before[p] = bw_enabled[p];
    end
  endtask

  task automatic check_charges(string phase);
    for (int p = 0; p < PARTITIONS; p++) begin
      if (rd_charged[p] != port_reads[p]) begin
        fail($sformatf(
             "%s: partition %0d charged %0d read lines for %0d reads",
             phase,
             p,
             rd_charged[p],
             port_reads[p]
             ));
      end
      if (wr_charged[p] != port_writes[p] + paid_unwritten[p]) begin
        fail($sformatf(
             "%s: partition %0d charged %0d write lines for %0d writes",
             phase,
             p,
             wr_charged[p],
             port_writes[p] + paid_unwritten[p]
             ));
      end
    end
  endtask

  task automatic monitor_step();
    regulator_step();
    if (snp_job_valid) check_job();
    if (bi_job_valid && bi_job_ready) begin
      if (!bi_handover.exists(int'(bi_job.htid)) || bi_job.op != SNP_UNIQUE)
        fail($sformatf("snoop job from HTID %0d, which holds no victim", bi_job.htid));
      bi_jobs++;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (owner_seen[t] && !owner_valid[t]) owner_fall[t] = cycle;
      owner_seen[t] = owner_valid[t];
    end
    if (io_wdone_valid) begin
      int found;
      found = -1;
      foreach (wdone_wait[i]) begin
        if (IO_W'(recs[wdone_wait[i]].agent) == io_wdone_port
            && TXN_W'(recs[wdone_wait[i]].txn) == io_wdone_slot && found < 0) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "write-done for port %0d slot %0d with no write taken", io_wdone_port, io_wdone_slot));
      end else begin
        if (cycle - recs[wdone_wait[found]].taken_cycle > wdone_limit(wdone_wait[found])) begin
          fail($sformatf(
               "write-done for I/O request %0d came %0d cycles after its write was taken",
               wdone_wait[found],
               cycle - recs[wdone_wait[found]].taken_cycle
               ));
        end
        recs[wdone_wait[found]].wdone = 1'b1;
        wdone_wait.delete(found);
      end
    end
    foreach (wdone_wait[i]) begin
      if (cycle - recs[wdone_wait[i]].taken_cycle > wdone_limit(wdone_wait[i])) begin
        fail($sformatf(
             "no write-done for I/O request %0d %0d cycles after its write was taken",
             wdone_wait[i],
             wdone_limit(
                 wdone_wait[i]
             )
             ));
        wdone_wait.delete(i);
        break;
      end
    end
    // Answers and failed reads come from different events and are matched apart.
    if (stash_placed_valid && stash_declined_valid) fail("a stash counted placed and declined");
    if (stash_placed_valid || stash_declined_valid) begin
      match_stash_event(stash_placed_valid ? 0 : 1, int'(stash_answer_part));
    end
    if (stash_failed_valid) match_stash_event(2, int'(stash_failed_part));
    foreach (stash_ev_q[i]) begin
      if (stash_ev_q[i].due + 2 < cycle) begin
        fail(
            $sformatf(
            "stash event %0d for partition %0d missing", stash_ev_q[i].kind, stash_ev_q[i].partition
            ));
        stash_ev_q.delete(i);
        break;
      end
    end
    if (done_valid) begin
      done_count[done_partition]++;
      if (done_count[done_partition] > completed[done_partition] + errors_open[done_partition]) begin
        fail($sformatf("completion event for partition %0d ahead of the requests", done_partition));
      end
    end
    if (err_valid) begin
      if (expect_err_q.size() == 0) begin
        fail($sformatf("unexpected error log code %s info %h", err.code.name(), err.info));
      end else begin
        rb_err_t want;
        want = expect_err_q.pop_front();
        if (err != want) fail($sformatf("error log %h, expected %h", err, want));
      end
    end
  endtask

  // Inputs change a moment after the edge, and outputs are read in the same slot.
  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    monitor_step();
    request_side_step();
    egress_step();
    events_step();
    atomic_step();
    filter_step();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) tick();
  endtask

  function automatic bit quiet();
    return pipe.size() == 0 && new_q.size() == 0 && replay_q.size() == 0 && mrd_q.size() == 0
        && taken_q.size() == 0 && sent_q.size() == 0 && agent_rsp_q.size() == 0
        && agent_dat_q.size() == 0 && snp_q.size() == 0 && !hdr_pending && landed_q.size() == 0
        && read_out_q.size() == 0 && wdone_wait.size() == 0 && stash_ev_q.size() == 0
        && slot_done_q.size() == 0 && line_done_q.size() == 0 && old_done_q.size() == 0;
  endfunction

  task automatic wait_quiet(int limit, string phase);
    int waited;
    waited = 0;
    while (!(quiet() && owner_valid[TRACKERS-1:0] == '0 && pin_valid == '0
             && dut.u_pool.free_map_o == '1)) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s did not drain", phase));
        break;
      end
    end
    wait_cycles(4);
  endtask

  task automatic check_all_done(string phase);
    check_charges(phase);
    foreach (recs[i]) begin
      if (!recs[i].complete) fail($sformatf("%s: request %0d never completed", phase, i));
      if (snoops(recs[i].ttype) && recs[i].started && !recs[i].job_seen) begin
        fail($sformatf("%s: request %0d never sent its snoop job", phase, i));
      end
      if (io_write(recs[i].ttype) && !recs[i].wdone) begin
        fail($sformatf("%s: I/O write %0d never reported done to its port", phase, i));
      end
      if (any_stash(
              recs[i].ttype
          ) && recs[i].placed && !read_failed(
              recs[i]
          ) && !recs[i].answered) begin
        fail($sformatf("%s: stash %0d never had its offer answered", phase, i));
      end
      if (any_stash(
              recs[i].ttype
          ) && recs[i].placed && (read_failed(
              recs[i]
          ) || !recs[i].accept) && !recs[i].decline_done) begin
        fail($sformatf("%s: declined stash %0d was never replayed", phase, i));
      end
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      if (done_count[p] != completed[p]) begin
        fail($sformatf(
             "%s: partition %0d has %0d completion events for %0d requests",
             phase,
             p,
             done_count[p],
             completed[p]
             ));
      end
    end
  endtask

  task automatic reset_models();
    recs.delete();
    for (int t = 0; t < TRACKERS; t++) trk_req[t] = -1;
    by_txn.delete();
    for (int h = 0; h < HTIDS; h++) lists[h].delete();
    arrivals.delete();
    last_done_arrival.delete();
    pipe.delete();
    new_q.delete();
    replay_q.delete();
    clog.delete();
    mrd_q.delete();
    taken_q.delete();
    sent_q.delete();
    agent_rsp_q.delete();
    agent_dat_q.delete();
    inject_rsp_q.delete();
    inject_dat_q.delete();
    snp_q.delete();
    landed_q.delete();
    read_out_q.delete();
    wdone_wait.delete();
    hdr_pending   = 1'b0;
    dup_copy_back = 1'b0;
    expect_err_q.delete();
    retry_seen.delete();
    bi_handover.delete();
    bi_done_at.delete();
    last_victim_bi = -1;
    expect_move    = 1'b0;
    stash_ev_q.delete();
    slot_done_q.delete();
    line_done_q.delete();
    old_done_q.delete();
    for (int p = 0; p < PARTITIONS; p++) begin
      completed[p]      = 0;
      done_count[p]     = 0;
      errors_open[p]    = 0;
      rd_charged[p]     = 0;
      wr_charged[p]     = 0;
      port_reads[p]     = 0;
      port_writes[p]    = 0;
      paid_unwritten[p] = 0;
      enabled_before[p] = bw_enabled[p];
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    reserve = 1'b0;
    take_alloc = 1'b0;
    take_handover = 1'b0;
    drop_reservation = 1'b0;
    take_bi = 1'b0;
    commit_valid = 1'b0;
    commit = '0;
    commit_owner = '0;
    scrub_free_valid = 1'b0;
    scrub_free_set = '0;
    bi_job_ready = 1'b0;
    late_job_ready = 1'b0;
    retry_rd_htid = '0;
    list_nonempty = '0;
    handoff_ready = 1'b0;
    retry_ready = 1'b0;
    mrd_ready = 1'b0;
    mrd_done_valid = 1'b0;
    mrd_done_htid = '0;
    mrd_done_err = 1'b0;
    mwr_ready = 1'b0;
    mwr_taken_valid = 1'b0;
    mwr_taken_htid = '0;
    rsp_ready = 1'b0;
    dat_ready = 1'b0;
    dat_sent_valid = 1'b0;
    dat_sent_htid = '0;
    snp_done = '0;
    snp_data = '0;
    snp_dirty = '0;
    snp_fwd_failed = '0;
    rsp_take = 1'b0;
    rsp_ev_valid = 1'b0;
    rsp_ev = '0;
    dat_hdr_valid = 1'b0;
    dat_hdr = '0;
    dat_ev_valid = 1'b0;
    dat_ev = '0;
    io_cmd_ready = 1'b0;
    io_landed_valid = 1'b0;
    io_landed_htid = '0;
    io_landed_strb = '0;
    io_read_out_valid = 1'b0;
    io_read_out_htid = '0;
    atm_slot_done_valid = 1'b0;
    atm_slot_done_htid = '0;
    atm_line_done_valid = 1'b0;
    atm_line_done_htid = '0;
    atm_old_done_valid = 1'b0;
    atm_old_done_htid = '0;
    bw_open = '1;
    bw_enabled = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_models();
  endtask

  task automatic set_backpressure(int percent);
    mrd_pct     = percent;
    mwr_pct     = percent;
    rsp_pct     = percent;
    dat_pct     = percent;
    handoff_pct = percent;
    retry_pct   = percent;
    io_pct      = percent;
    late_pct    = percent;
  endtask


  // DIRECTED HELPERS
  task automatic release_ack(int id, int delay);
    bit found;
    found = 1'b0;
    foreach (agent_rsp_q[i]) begin
      if (agent_rsp_q[i].due == NEVER && int'(agent_rsp_q[i].flit.htid) == recs[id].htid) begin
        agent_rsp_q[i].due = cycle + delay;
        found = 1'b1;
      end
    end
    recs[id].hold_ack = 1'b0;
    if (!found) fail($sformatf("no held CompAck for request %0d", id));
  endtask

  task automatic wait_until_data(int id, int limit);
    int waited;
    waited = 0;
    while (!(recs[id].data_seen && recs[id].sent) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail($sformatf("request %0d got no data", id));
  endtask

  task automatic wait_complete(int id, int limit);
    int waited;
    waited = 0;
    while (!recs[id].complete && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail($sformatf("request %0d did not complete", id));
  endtask

  task automatic wait_retries(int count, int limit);
    int waited;
    waited = 0;
    while (retry_seen.size() < count && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail($sformatf("expected %0d retries, saw %0d", count, retry_seen.size()));
  endtask

  task automatic wait_pipe_empty();
    int waited;
    waited = 0;
    while ((pipe.size() != 0 || new_q.size() != 0) && waited < 1000) begin
      tick();
      waited++;
    end
    if (waited >= 1000) fail("the pipe did not empty");
  endtask

  task automatic issue_retry(int id, rb_action_e action, rb_park_e park, int way, bit victim,
                             logic [LINE_W-1:0] victim_line, bit victim_from, int victim_from_htid);
    pitem_t item;
    item                  = '{kind: PK_NEW, action: ACT_START, park: PARK_NONE, default: 0};
    item.kind             = PK_RETRY;
    item.id               = id;
    item.htid             = recs[id].htid;
    item.cam_owner        = -1;
    item.forced           = 1'b1;
    item.action           = action;
    item.park             = park;
    item.way              = way;
    item.victim           = victim;
    item.victim_line      = victim_line;
    item.victim_from      = victim_from;
    item.victim_from_htid = victim_from_htid;
    new_q.push_back(item);
    wait_pipe_empty();
  endtask

  task automatic park_new(int id, rb_park_e park);
    issue_forced(id, PK_NEW, ACT_PARK, park, 0, -1, 1'b1);
    wait_pipe_empty();
  endtask

  // RANDOM TRAFFIC
  task automatic test_random(int count, int lines, int percent, string name);
    logic [LINE_W-1:0] line_pool[$];
    set_backpressure(percent);
    for (int i = 0; i < lines; i++) begin
      line_pool.push_back(line_in_set($urandom_range(1, 4000), $urandom_range(FILTER_SETS - 1)));
    end
    for (int i = 0; i < count; i++) begin
      ttype_e ttype;
      int id;
      ttype = ttype_e'($urandom_range(0, TTYPES - 1));
      id = add_random_request(ttype, line_pool[$urandom_range(lines-1)]);
      issue(id);
      wait_cycles($urandom_range(0, 3));
    end
    wait_quiet(40000, name);
    check_all_done(name);
    $display("[%0d] %s: %0d requests, %0d handoffs", cycle, name, count, handoffs);
  endtask

  // WRITEBACK THEN READ WITH THE MEMORY WRITE HELD
  task automatic test_write_then_read(int percent);
    int wb;
    int rs;
    int handoffs_before;
    logic [LINE_W-1:0] line;
    set_backpressure(percent);
    line = line_in_set(77, 3);
    hold_taken = 1'b1;
    wb = add_request(T_WB_PULL, line, 1, 0, 1'b1, 1'b0);
    rs = add_request(T_RS, line, 2, 1, 1'b0, 1'b0);
    issue(wb);
    wait_cycles(2);
    issue(rs);
    while (!recs[wb].mwr_seen) tick();
    handoffs_before = handoffs;
    wait_cycles(80);
    if (recs[rs].started || recs[rs].mrd_seen || handoffs != handoffs_before) begin
      fail("the read started before the held memory write was taken");
    end
    if (!owner_valid[recs[wb].htid]) fail("the writeback tracker let go of its line early");
    hold_taken = 1'b0;
    wait_quiet(5000, "write then read");
    check_all_done("write then read");
    if (!recs[rs].started) fail("the read never took over");
  endtask

  // HANDOFF DOWN A LIST
  task automatic test_handoff_chain();
    int ids[$];
    int handoffs_before;
    logic [LINE_W-1:0] line;
    set_backpressure(80);
    line = line_in_set(91, 17);
    handoffs_before = handoffs;
    for (int i = 0; i < 7; i++) begin
      ids.push_back(add_request(ttype_e'(i), line, i + 3, i % PARTITIONS, 1'b1, 1'b0));
    end
    foreach (ids[i]) issue(ids[i]);
    wait_quiet(5000, "handoff chain");
    check_all_done("handoff chain");
    if (handoffs - handoffs_before != 6) begin
      fail($sformatf("handoff chain took %0d handoffs, expected 6", handoffs - handoffs_before));
    end
  endtask

  // LINK AGAINST THE DRAIN
  task automatic test_drain_race();
    set_backpressure(100);
    for (int delay = 0; delay < 2 * DRAIN_CYCLES + 6; delay++) begin
      int first;
      int second;
      logic [LINE_W-1:0] line;
      line = line_in_set(300 + delay, 40 + delay);
      first = add_request(T_RS, line, 4, 0, 1'b0, 1'b0);
      recs[first].hold_ack = 1'b1;
      issue(first);
      wait_until_data(first, 500);
      second = add_request(T_RU, line, 5, 1, 1'b0, 1'b0);
      issue(second);
      release_ack(first, delay);
      wait_quiet(2000, "drain race");
    end
    check_all_done("drain race");
    if (link_last_seen == 0) fail("no LINK came from the last cycle of an owner view");
    if (link_in_drain == 0) fail("no LINK landed in the drain");
    $display("[%0d] drain race: %0d LINKs from the last owner view cycle, %0d in the drain", cycle,
             link_last_seen, link_in_drain);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    set_backpressure(60);
    for (int i = 0; i < 150; i++) begin
      int id;
      id = add_request(
          ttype_e'($urandom_range(
              0, TTYPES - 1
          )),
          line_in_set(
              $urandom_range(1, 30), 7
          ),
          $urandom_range(
              AGENTS - 1
          ),
          $urandom_range(
              PARTITIONS - 1
          ),
          chance(
              50
          ),
          1'b0
      );
      issue(id);
      tick();
    end
    apply_reset();
    if (owner_valid != '0 || pin_valid != '0 || !can_reserve || alloc_htid != '0) begin
      fail("state left over after a reset in mid-traffic");
    end
    test_random(150, 8, 70, "traffic after reset");
  endtask

  // PARKING, WAY HAND-OVER AND WAKE-UP ORDER
  task automatic test_parking();
    int set_a;
    int set_b;
    int set_c;
    int h0;
    int h1;
    int h2;
    int h3;
    int p1;
    int p2;
    int p3;
    int p4;
    int p5;
    int b1;
    int b2;
    int b3;
    int b4;
    int g1;
    int g2;
    int r1;
    int r2;
    int s1;
    int s2;
    int bi;
    int waited;
    int quads  [$];
    set_a = 5;
    set_b = 9;
    set_c = 12;
    manual_retry = 1'b1;
    set_backpressure(100);

    // A holder in set B takes the lowest tracker first, so a hand-over that
    // reads another tracker's set than the giver's offers set B's way-wait tracker.
    h0 = add_request(T_RS, line_in_set(10, set_b), 1, 0, 1'b0, 1'b0);
    recs[h0].hold_ack = 1'b1;
    issue_forced(h0, PK_NEW, ACT_START, PARK_NONE, 0, 0, 1'b1);
    wait_pipe_empty();
    wait_until_data(h0, 300);

    // holders pin ways 0 and 1 of set A and stay live until their CompAck
    h1 = add_request(T_RS, line_in_set(11, set_a), 1, 0, 1'b0, 1'b0);
    h2 = add_request(T_RS, line_in_set(12, set_a), 2, 0, 1'b0, 1'b0);
    recs[h1].hold_ack = 1'b1;
    recs[h2].hold_ack = 1'b1;
    issue_forced(h1, PK_NEW, ACT_START, PARK_NONE, 0, 0, 1'b1);
    wait_pipe_empty();
    issue_forced(h2, PK_NEW, ACT_START, PARK_NONE, 0, 1, 1'b1);
    wait_pipe_empty();
    wait_until_data(h1, 300);
    wait_until_data(h2, 300);

    // three way-wait trackers, two on set A
    p1 = add_request(T_RS, line_in_set(13, set_a), 3, 2, 1'b0, 1'b0);
    p2 = add_request(T_RU, line_in_set(14, set_a), 4, 2, 1'b0, 1'b0);
    p3 = add_request(T_RS, line_in_set(15, set_b), 5, 2, 1'b0, 1'b0);
    park_new(p1, PARK_WAY);
    park_new(p2, PARK_WAY);
    park_new(p3, PARK_WAY);
    wait_cycles(30);
    if (!owner_valid[recs[p1].htid] || pin_valid[recs[p1].htid]) fail("parked tracker view wrong");
    if (retry_seen.size() != 0 || gift_valid != '0) fail("a parked tracker woke with no way free");
    retry_rd_htid = HTID_W'(recs[p2].htid);
    #1;
    if (retry_rd_req.line != recs[p2].line || retry_rd_req.src != AGENT_W'(recs[p2].agent)
        || retry_rd_part != PART_W'(recs[p2].partition)) begin
      fail("retry read port returned the wrong request");
    end

    // the first holder to finish hands its way to the oldest parked tracker of its set
    release_ack(h1, 0);
    wait_retries(1, 100);
    if (retry_seen[0] != recs[p1].htid) fail("the way went to a younger parked tracker");
    if (!gift_valid[recs[p1].htid] || gift_from[recs[p1].htid] != HTID_W'(recs[h1].htid)
        || gift_way[recs[p1].htid] != '0) begin
      fail("hand-over fields wrong");
    end
    if (!owner_valid[recs[h1].htid] || !pin_valid[recs[h1].htid]) fail("giver dropped its way");
    bi = int'(bi_free_id);
    issue_retry(p1, ACT_START, PARK_NONE, 0, 1'b1, recs[h1].line, 1'b1, recs[h1].htid);
    wait_cycles(3);
    if (owner_valid[recs[h1].htid] || pin_valid[recs[h1].htid]) fail("giver still owns its line");
    if (!owner_valid[bi] || owner_line[bi] != recs[h1].line)
      fail("BI entry does not own the victim");
    if (!pin_valid[recs[p1].htid] || pin_way[recs[p1].htid] != '0) fail("receiver pins no way");
    if (gift_valid[recs[p1].htid]) fail("hand-over not cleared at the start");

    // the second holder's way goes to the next parked tracker of set A, never to set B
    release_ack(h2, 0);
    wait_retries(2, 100);
    if (retry_seen[1] != recs[p2].htid || gift_from[recs[p2].htid] != HTID_W'(recs[h2].htid)
        || gift_way[recs[p2].htid] != 1) begin
      fail("second hand-over wrong");
    end
    if (gift_valid[recs[p3].htid]) fail("a tracker of another set was given a way");

    // a receiver that starts on another way releases its giver, which then frees
    issue_retry(p2, ACT_START, PARK_NONE, 7, 1'b0, '0, 1'b0, 0);
    waited = 0;
    while ((owner_valid[recs[h2].htid] || !dut.u_pool.free_map_o[recs[h2].htid]) && waited < 200) begin
      tick();
      waited++;
    end
    if (waited >= 200) fail("released giver never freed");
    wait_complete(p1, 500);
    wait_complete(p2, 500);

    // a freed way wakes the way-wait trackers of its set in age order
    h3 = add_request(T_CU, line_in_set(16, set_c), 6, 0, 1'b0, 1'b0);
    issue(h3);
    wait_complete(h3, 300);
    waited = 0;
    while (probe_life[recs[h3].htid] != LIFE_DRAIN && waited < 50) begin
      tick();
      waited++;
    end
    if (waited >= 50) fail("holder never drained");
    p4 = add_request(T_RS, line_in_set(17, set_c), 7, 3, 1'b0, 1'b0);
    p5 = add_request(T_RS, line_in_set(18, set_c), 8, 3, 1'b0, 1'b0);
    park_new(p4, PARK_WAY);
    park_new(p5, PARK_WAY);
    wait_retries(4, 100);
    if (retry_seen[2] != recs[p4].htid || retry_seen[3] != recs[p5].htid) begin
      fail("way-wait trackers woke out of age order");
    end
    issue_retry(p4, ACT_START, PARK_NONE, 2, 1'b0, '0, 1'b0, 0);
    issue_retry(p5, ACT_START, PARK_NONE, 3, 1'b0, '0, 1'b0, 0);
    wait_complete(p4, 500);
    wait_complete(p5, 500);

    // BI-wait trackers wake oldest first, together while BI entries are free
    b1 = add_request(T_RS, line_in_set(19, 30), 9, 4, 1'b0, 1'b0);
    b2 = add_request(T_RS, line_in_set(20, 31), 10, 4, 1'b0, 1'b0);
    park_new(b1, PARK_BI);
    park_new(b2, PARK_BI);
    wait_retries(6, 100);
    if (retry_seen[4] != recs[b1].htid || retry_seen[5] != recs[b2].htid)
      fail("BI-wait wake order wrong");
    if (!bi_wait) fail("no BI waiter shown");
    issue_retry(b1, ACT_START, PARK_NONE, 4, 1'b1, line_in_set(40, 30), 1'b0, 0);
    issue_retry(b2, ACT_START, PARK_NONE, 4, 1'b0, '0, 1'b0, 0);

    // with every BI entry holding, a BI waiter stays parked
    while (bi_free_ok) begin
      int id;
      id = add_request(T_CU, line_in_set(50 + cycle % 1000, 33), 11, 5, 1'b0, 1'b0);
      issue_forced(id, PK_NEW, ACT_START, PARK_NONE, 0, 5, 1'b1);
      new_q[$].victim      = 1'b1;
      new_q[$].victim_line = line_in_set(60 + cycle % 1000, 33);
      wait_pipe_empty();
      wait_cycles(2);
    end
    b3 = add_request(T_RS, line_in_set(21, 34), 12, 6, 1'b0, 1'b0);
    park_new(b3, PARK_BI);
    wait_cycles(40);
    if (retry_seen.size() != 6) fail("a BI waiter woke with no BI entry free");
    if (!bi_wait) fail("BI waiter not shown");

    // one BI entry coming free wakes one of two waiters
    b4 = add_request(T_RS, line_in_set(22, 35), 14, 6, 1'b0, 1'b0);
    park_new(b4, PARK_BI);
    while (!bi_job_valid) tick();
    bi = int'(bi_job.htid);
    bi_job_ready = 1'b1;
    tick();
    bi_job_ready   = 1'b0;
    bi_done_at[bi] = cycle + 3;
    wait_retries(7, 100);
    wait_cycles(20);
    if (retry_seen.size() != 7 || retry_seen[6] != recs[b3].htid)
      fail("more BI waiters woke than BI entries came free");
    issue_retry(b3, ACT_START, PARK_NONE, 4, 1'b1, line_in_set(41, 34), 1'b0, 0);
    wait_cycles(40);
    if (retry_seen.size() != 7) fail("a BI waiter woke after the free entry was taken");

    // two givers of different sets picked back to back each hand their own way over
    g1 = add_request(T_RS, line_in_set(23, 37), 15, 0, 1'b0, 1'b0);
    g2 = add_request(T_RS, line_in_set(24, 38), 16, 0, 1'b0, 1'b0);
    recs[g1].hold_ack = 1'b1;
    recs[g2].hold_ack = 1'b1;
    issue_forced(g1, PK_NEW, ACT_START, PARK_NONE, 0, 2, 1'b1);
    wait_pipe_empty();
    issue_forced(g2, PK_NEW, ACT_START, PARK_NONE, 0, 5, 1'b1);
    wait_pipe_empty();
    wait_until_data(g1, 300);
    wait_until_data(g2, 300);
    r1 = add_request(T_RS, line_in_set(25, 37), 17, 1, 1'b0, 1'b0);
    r2 = add_request(T_RS, line_in_set(26, 38), 18, 2, 1'b0, 1'b0);
    park_new(r1, PARK_WAY);
    park_new(r2, PARK_WAY);
    wait_cycles(10);
    release_ack(g1, 0);
    release_ack(g2, 0);
    wait_retries(9, 100);
    if (!gift_valid[recs[r1].htid] || gift_from[recs[r1].htid] != HTID_W'(recs[g1].htid)
        || gift_way[recs[r1].htid] != 2 || !gift_valid[recs[r2].htid]
        || gift_from[recs[r2].htid] != HTID_W'(recs[g2].htid) || gift_way[recs[r2].htid] != 5) begin
      fail("a way was handed over from a giver of another set");
    end
    issue_retry(r1, ACT_START, PARK_NONE, 6, 1'b0, '0, 1'b0, 0);
    issue_retry(r2, ACT_START, PARK_NONE, 6, 1'b0, '0, 1'b0, 0);
    wait_complete(r1, 500);
    wait_complete(r2, 500);

    // a scrub free wakes the way-wait trackers of its own set and no other
    s1 = add_request(T_RS, line_in_set(27, 42), 19, 1, 1'b0, 1'b0);
    s2 = add_request(T_RS, line_in_set(28, 43), 20, 2, 1'b0, 1'b0);
    park_new(s1, PARK_WAY);
    park_new(s2, PARK_WAY);
    wait_cycles(20);
    if (retry_seen.size() != 9) fail("a way-wait tracker woke before any free");
    scrub_free_valid = 1'b1;
    scrub_free_set   = SET_W'(42);
    tick();
    scrub_free_valid = 1'b0;
    wait_retries(10, 100);
    wait_cycles(20);
    if (retry_seen.size() != 10 || retry_seen[9] != recs[s1].htid) begin
      fail("a scrub free woke a tracker of another set");
    end
    issue_retry(s1, ACT_START, PARK_NONE, 3, 1'b0, '0, 1'b0, 0);
    scrub_free_valid = 1'b1;
    scrub_free_set   = SET_W'(43);
    tick();
    scrub_free_valid = 1'b0;
    wait_retries(11, 100);
    if (retry_seen[10] != recs[s2].htid) fail("a scrub free did not wake its set");
    issue_retry(s2, ACT_START, PARK_NONE, 3, 1'b0, '0, 1'b0, 0);
    wait_complete(s1, 500);
    wait_complete(s2, 500);

    // park limit per partition
    for (int i = 0; i < PARK_LIMIT; i++) begin
      quads.push_back(add_request(T_RS, line_in_set(70 + i, 36), 13, 7, 1'b0, 1'b0));
    end
    for (int i = 0; i < PARK_LIMIT - 1; i++) park_new(quads[i], PARK_WAY);
    wait_cycles(3);
    if (park_full[7]) fail("partition full below the park limit");
    park_new(quads[PARK_LIMIT-1], PARK_WAY);
    wait_cycles(3);
    if (park_full != 8'h80) fail($sformatf("park_full %b, expected only partition 7", park_full));
    wait_cycles(50);
    manual_retry = 1'b0;
  endtask

  // BACK-INVALIDATION HAND-OVER
  // Requests for a victim link to its BI entry while the victim is snooped. A clean answer sends
  // the entry to hand-over, and the head's replay starts the handover tracker with the rest of
  // the list. A victim with no list drains and gives its handover tracker back instead.
  task automatic test_bi_handover();
    int                holder;
    int                waiters        [$];
    int                bi;
    int                handover;
    int                refused_before;
    logic [LINE_W-1:0] victim;
    set_backpressure(80);
    bi_job_ready = 1'b1;
    bi_jobs = 0;

    victim = line_in_set(601, 52);
    holder = add_request(T_CU, line_in_set(600, 52), 3, 0, 1'b0, 1'b0);
    issue_forced(holder, PK_NEW, ACT_START, PARK_NONE, 0, 0, 1'b1);
    new_q[$].victim      = 1'b1;
    new_q[$].victim_line = victim;
    wait_pipe_empty();
    bi       = last_victim_bi;
    handover = bi_handover[bi];
    waiters.push_back(add_request(T_RS, victim, 4, 1, 1'b0, 1'b0));
    waiters.push_back(add_request(T_RU, victim, 5, 1, 1'b0, 1'b0));
    foreach (waiters[i]) issue(waiters[i]);
    wait_pipe_empty();
    if (lists[bi].size() != 2) fail("requests for a victim did not link to its BI entry");
    if (!owner_valid[bi]) fail("BI entry left the owner view while its snoop was pending");
    refused_before = refused;
    inject_rsp(RSP_COMP_ACK, bi, 2);
    tick();
    inject_dat(DAT_COPY_BACK, bi, 2);
    wait_cycles(5);
    if (refused - refused_before != 1) fail("a CopyBack for a BI entry was taken");
    if (expect_err_q.size() != 0) fail("a CompAck for a BI entry was not logged");
    bi_done_at[bi] = cycle + 1;
    wait_complete(waiters[1], 2000);
    if (bi_moves != 1) fail($sformatf("%0d BI list moves, expected 1", bi_moves));
    if (recs[waiters[0]].htid != handover || recs[waiters[1]].htid != handover)
      fail("the victim's requests did not run on its handover tracker");
    wait_quiet(3000, "BI hand-over");
    if (owner_valid[HTIDS-1:TRACKERS] != '0) fail("BI entry still owns its line after hand-over");

    victim = line_in_set(603, 53);
    holder = add_request(T_CU, line_in_set(602, 53), 6, 2, 1'b0, 1'b0);
    issue_forced(holder, PK_NEW, ACT_START, PARK_NONE, 0, 1, 1'b1);
    new_q[$].victim      = 1'b1;
    new_q[$].victim_line = victim;
    wait_pipe_empty();
    bi       = last_victim_bi;
    handover = bi_handover[bi];
    if (dut.u_pool.free_map_o[handover]) fail("handover tracker not reserved");
    bi_done_at[bi] = cycle + 10;
    wait_quiet(3000, "BI drain");
    if (probe_life[handover] != LIFE_IDLE) fail("handover tracker not idle after the BI drain");
    if (owner_valid[HTIDS-1:TRACKERS] != '0) fail("BI entry still owns its line after the drain");
    check_all_done("BI hand-over");
    if (bi_jobs != 2) fail($sformatf("%0d BI snoop jobs, expected 2", bi_jobs));
    $display("[%0d] BI hand-over: %0d list moves, %0d snoop jobs", cycle, bi_moves, bi_jobs);
    bi_job_ready = 1'b0;
  endtask

  // ATOMIC UNIT MODEL
  // One event of each kind per cycle, two cycles after the request it answers. While the
  // Atomic's regulator is enabled its slot request must follow the charge of its lines.
  task automatic pop_due(ref ev_t queue[$], output bit valid, output logic [HTID_W-1:0] htid);
    int dues  [$];
    int index;
    valid = 1'b0;
    htid  = '0;
    foreach (queue[i]) dues.push_back(queue[i].due);
    index = first_due(dues);
    if (index >= 0) begin
      valid = 1'b1;
      htid  = HTID_W'(queue[index].htid);
      queue.delete(index);
    end
  endtask

  task automatic atomic_step();
    pop_due(slot_done_q, atm_slot_done_valid, atm_slot_done_htid);
    if (atm_slot_done_valid) recs[trk_req[atm_slot_done_htid]].slot_done = 1'b1;
    pop_due(line_done_q, atm_line_done_valid, atm_line_done_htid);
    if (atm_line_done_valid) recs[trk_req[atm_line_done_htid]].line_done = 1'b1;
    pop_due(old_done_q, atm_old_done_valid, atm_old_done_htid);

    if (atm_slot_valid) begin
      int id;
      id = (atm_slot_htid < TRACKERS) ? trk_req[atm_slot_htid] : -1;
      if (id < 0 || recs[id].ttype != T_ATOMIC || recs[id].slot_seen) begin
        fail($sformatf("slot request for tracker %0d without an Atomic", atm_slot_htid));
      end else begin
        int p;
        p = recs[id].partition;
        if (bw_enabled[p] && wr_charged[p] == slot_wr_base) begin
          fail($sformatf("Atomic %0d asked for a slot before it paid its write", id));
        end
        if (bw_enabled[p] && reads_memory(recs[id]) && rd_charged[p] == slot_rd_base) begin
          fail($sformatf("Atomic %0d asked for a slot before it paid its read", id));
        end
        recs[id].slot_seen = 1'b1;
        slot_done_q.push_back('{due: cycle + 2, htid: int'(atm_slot_htid), err: 1'b0});
      end
    end

    if (atm_run_valid) begin
      int id;
      id = (atm_run.htid < TRACKERS) ? trk_req[atm_run.htid] : -1;
      if (id < 0 || recs[id].ttype != T_ATOMIC || recs[id].run_seen || !recs[id].operand
          || (recs[id].targets != '0 && !recs[id].snp_done)
          || (reads_memory(
              recs[id]
          ) && !recs[id].mrd_done) || recs[id].mem_err) begin
        fail($sformatf("unexpected run for tracker %0d", atm_run.htid));
      end else begin
        recs[id].run_seen = 1'b1;
        line_done_q.push_back('{due: cycle + 3, htid: int'(atm_run.htid), err: 1'b0});
      end
    end

    if (atm_old_valid) begin
      int id;
      id = (atm_old_htid < TRACKERS) ? trk_req[atm_old_htid] : -1;
      if (id < 0 || recs[id].ttype != T_ATOMIC || recs[id].old_seen
          || atm_old_write == recs[id].mem_err || (!recs[id].mem_err && !recs[id].taken)) begin
        fail($sformatf("unexpected old-value request for tracker %0d", atm_old_htid));
      end else begin
        recs[id].old_seen = 1'b1;
        old_done_q.push_back('{due: cycle + 2, htid: int'(atm_old_htid), err: 1'b0});
      end
    end
  endtask

  task automatic atomic_comp_data(int id);
    rec_t r;
    rsp_item_t ack;
    r = recs[id];
    if (!r.old_seen || r.data_seen || dat.opcode != DAT_COMP_DATA || dat.state != ST_I
        || dat.poison != r.mem_err || dat.agent != AGENT_W'(r.agent)
        || dat.txn_id != TXN_W'(r.txn)) begin
      fail($sformatf("CompData of Atomic %0d wrong or early", id));
    end
    recs[id].data_seen = 1'b1;
    sent_q.push_back('{due: cycle + $urandom_range(1, 4), htid: int'(dat.htid), err: 1'b0});
    ack.due         = cycle + $urandom_range(3, 10);
    ack.flit        = '0;
    ack.flit.opcode = RSP_COMP_ACK;
    ack.flit.agent  = dat.agent;
    ack.flit.htid   = dat.htid;
    ack.flit.txn_id = dat.txn_id;
    ack.take        = 1'b0;
    ack.role        = ROLE_NONE;
    ack.sid         = 0;
    agent_rsp_q.push_back(ack);
  endtask

  // An Atomic on I reads memory at its START, one on O or U snoops its holders first.
  function automatic int add_atomic(int line, int agent, int partition, bit mem_first, bit dirty,
                                    bit mem_err, int snp_delay);
    int id;
    id = add_request(T_ATOMIC, line_in_set(line, line % FILTER_SETS), agent, partition, 1'b0, 1'b0);
    recs[id].mem_first = mem_first;
    recs[id].snp_delay = snp_delay;
    if (!mem_first) begin
      recs[id].targets[(agent+1)%AGENTS] = 1'b1;
      recs[id].snp_data = dirty;
      recs[id].snp_dirty = dirty;
    end
    recs[id].mem_err = mem_err && reads_memory(recs[id]);
    slot_rd_base = rd_charged[partition];
    slot_wr_base = wr_charged[partition];
    return id;
  endfunction

  // BANDWIDTH REGULATORS
  // The gates and enables are driven here as the regulator would leave them. A gate set in a
  // cycle stops the picks of that cycle, and a pick made before it is still granted and charged.
  task automatic wait_requests(int ids[$], int limit, string phase);
    foreach (ids[i]) wait_complete(ids[i], limit);
  endtask

  task automatic check_no_reads(int partition, int charged, string phase);
    if (rd_charged[partition] != charged || port_reads[partition] > charged) begin
      fail($sformatf(
           "%s: partition %0d read %0d lines past a closed gate",
           phase,
           partition,
           rd_charged[partition] - charged
           ));
    end
  endtask

  // The last waiting tracker is granted in the cycle of the last charge, so the partition still
  // waits in that cycle and stops in the next one. The registered wait flag then clears a cycle
  // later, three cycles after the pick.
  task automatic reopen_reads(int partition, int lines, string phase);
    int waited;
    waited = 0;
    bw_open[partition] = 1'b1;
    while (rd_charged[partition] < lines && waited < 2000) begin
      tick();
      waited++;
    end
    if (rd_charged[partition] != lines) begin
      fail($sformatf(
           "%s: %0d of %0d reads charged after the gate opened", phase, rd_charged[partition], lines
           ));
    end
    if (!bw_waiting[partition]) fail($sformatf("%s: no wait in the last grant cycle", phase));
    tick();
    if (bw_waiting[partition]) fail($sformatf("%s: still waiting after the last grant", phase));
  endtask

  task automatic test_regulator_reads();
    int held[$];
    int others[$];
    int charged;
    int base;
    set_backpressure(100);

    // A closed gate from the start holds every read of its partition.
    bw_enabled[2] = 1'b1;
    bw_open[2] = 1'b0;
    for (int i = 0; i < 6; i++) begin
      held.push_back(add_request(T_RS, line_in_set(300 + i, 40 + i), i, 2, 1'b0, 1'b0));
      others.push_back(add_request(T_RS, line_in_set(400 + i, 60 + i), 10 + i, 5, 1'b0, 1'b0));
      issue(held[i]);
      issue(others[i]);
    end
    wait_requests(others, 2000, "reads beside a closed gate");
    wait_cycles(20);
    check_no_reads(2, 0, "closed gate");
    foreach (held[i]) if (recs[held[i]].mrd_seen) fail("a read passed a closed gate");
    if (!bw_waiting[2] || bw_waiting[5]) fail("waiting partitions wrong under a closed gate");
    reopen_reads(2, 6, "closed gate");
    wait_quiet(5000, "closed gate");
    check_all_done("closed gate");

    // The gate closes on reads that the scheduler is still picking. Partition 2 fills the read
    // groups 0 and 2 and partition 5 group 1, so flagged groups lose every request at once.
    held = {};
    others = {};
    base = rd_charged[2];
    mrd_pct = 20;
    for (int i = 0; i < 48; i++) begin
      int part;
      part = (i / 16 == 1) ? 5 : 2;
      if (part == 2)
        held.push_back(add_request(T_RS, line_in_set(500 + i, i), i % AGENTS, 2, 1'b0, 1'b0));
      else others.push_back(add_request(T_RS, line_in_set(500 + i, i), i % AGENTS, 5, 1'b0, 1'b0));
      issue((part == 2) ? held[$] : others[$]);
    end
    while (rd_charged[2] < base + 6) tick();
    bw_open[2] = 1'b0;
    charged = rd_charged[2];
    mrd_pct = 100;
    wait_requests(others, 3000, "reads beside a closing gate");
    wait_cycles(20);
    check_no_reads(2, charged, "closing gate");
    if (port_reads[2] != charged) fail("reads picked before the gate closed were not sent");
    if (!bw_waiting[2]) fail("no wait under a closing gate");
    reopen_reads(2, base + 32, "closing gate");
    wait_quiet(5000, "closing gate");
    check_all_done("closing gate");
    if (empty_flag_picks == 0) fail("no flagged read group was found empty");

    // A disable clears the waits at once, even while the gate is still closed.
    held = {};
    bw_open[2] = 1'b0;
    for (int i = 0; i < 4; i++) begin
      held.push_back(add_request(T_RS, line_in_set(700 + i, 90 + i), i, 2, 1'b0, 1'b0));
      issue(held[i]);
    end
    wait_cycles(40);
    if (!bw_waiting[2]) fail("no wait before the disable");
    bw_enabled[2] = 1'b0;
    tick();
    for (int i = 0; i < 3; i++) begin
      tick();
      if (bw_waiting[2]) fail("a wait left after the disable");
    end
    bw_open[2] = 1'b1;
    wait_requests(held, 2000, "disable");
    wait_quiet(5000, "disable");
    check_all_done("disable");
    $display("[%0d] regulator reads: %0d empty flagged picks", cycle, empty_flag_picks);
  endtask

  task automatic test_regulator_writes();
    int held[$];
    int others[$];
    int charged;
    int base;
    set_backpressure(100);
    base = wr_charged[3];
    bw_enabled[3] = 1'b1;
    mwr_pct = 20;
    for (int i = 0; i < 12; i++) begin
      held.push_back(add_request(T_WB_PULL, line_in_set(800 + i, 100 + i), i, 3, 1'b1, 1'b0));
      others.push_back(add_request(T_WB_PULL, line_in_set(900 + i, 120 + i), 16 + i, 6, 1'b1, 1'b0
                       ));
      issue(held[i]);
      issue(others[i]);
    end
    while (wr_charged[3] < base + 3) tick();
    bw_open[3] = 1'b0;
    charged = wr_charged[3];
    mwr_pct = 100;
    wait_requests(others, 3000, "writes beside a closing gate");
    wait_cycles(20);
    if (wr_charged[3] != charged || port_writes[3] != charged) begin
      fail($sformatf("partition 3 wrote %0d lines past a closed gate", wr_charged[3] - charged));
    end
    if (!bw_waiting[3] || bw_waiting[6]) fail("waiting partitions wrong under a closed write gate");
    bw_open[3] = 1'b1;
    wait_requests(held, 3000, "writes after the gate opened");
    wait_quiet(5000, "closing write gate");
    check_all_done("closing write gate");
    if (bw_waiting[3]) fail("partition 3 still waits after its writes");
    bw_enabled[3] = 1'b0;
  endtask

  // Ticks until the partition is charged, and checks the lines of that one grant.
  task automatic wait_charge(int partition, bit read, int writes, string what);
    int rd_before;
    int wr_before;
    int waited;
    rd_before = rd_charged[partition];
    wr_before = wr_charged[partition];
    waited = 0;
    while (rd_charged[partition] == rd_before && wr_charged[partition] == wr_before
           && waited < 2000) begin
      tick();
      waited++;
    end
    if (bw_rd_line[partition] != read || int'(bw_wr_lines[partition]) != writes) begin
      fail($sformatf(
           "%s charged %0d read and %0d write lines at its grant, expected %0d and %0d",
           what,
           bw_rd_line[partition],
           bw_wr_lines[partition],
           read,
           writes
           ));
    end
  endtask

  task automatic test_regulator_atomics();
    int id;
    int reads;
    int writes;
    set_backpressure(100);
    bw_enabled[4] = 1'b1;

    // An Atomic on I waits at a closed gate without a slot, pays both lines at its read grant,
    // and its write then passes the closed gate uncharged.
    bw_open[4] = 1'b0;
    id = add_atomic(1000, 3, 4, 1'b1, 1'b0, 1'b0, 10);
    issue(id);
    wait_cycles(40);
    if (recs[id].slot_seen || recs[id].mrd_seen || rd_charged[4] != 0 || wr_charged[4] != 0) begin
      fail("an Atomic passed a closed gate");
    end
    if (!bw_waiting[4]) fail("an Atomic held at the gate does not wait");
    bw_open[4] = 1'b1;
    wait_charge(4, 1'b1, 1, "an Atomic read");
    bw_open[4] = 1'b0;
    wait_complete(id, 2000);
    if (wr_charged[4] != 1 || port_writes[4] != 1) fail("a paid Atomic write was held or charged");
    bw_open[4] = 1'b1;

    // Dirty snoop data: no read, and a charge-only pick pays the write before the slot.
    id = add_atomic(1001, 5, 4, 1'b0, 1'b1, 1'b0, 30);
    issue(id);
    while (!recs[id].snp_done) begin
      tick();
      if (recs[id].slot_seen) fail("an Atomic asked for a slot before its snoops were in");
    end
    wait_charge(4, 1'b0, 1, "a charge-only pick");
    bw_open[4] = 1'b0;
    wait_complete(id, 2000);
    if (recs[id].mrd_seen || port_reads[4] != 1) fail("a charge-only pick reached the memory port");
    if (wr_charged[4] != 2 || port_writes[4] != 2)
      fail("a charge-only Atomic charged its write twice");

    // A charge-only pick waits at a closed gate like a read.
    id = add_atomic(1002, 6, 4, 1'b0, 1'b1, 1'b0, 8);
    issue(id);
    wait_cycles(60);
    if (!recs[id].snp_done || recs[id].slot_seen || wr_charged[4] != 2) begin
      fail("a charge-only pick passed a closed gate");
    end
    if (!bw_waiting[4]) fail("a held charge-only pick does not wait");
    bw_open[4] = 1'b1;
    wait_charge(4, 1'b0, 1, "a held charge-only pick");
    wait_complete(id, 2000);

    // An Atomic on O or U without dirty data reads after its snoops and pays both lines there.
    id = add_atomic(1003, 7, 4, 1'b0, 1'b0, 1'b0, 20);
    issue(id);
    wait_charge(4, 1'b1, 1, "an Atomic read after its snoops");
    if (!recs[id].snp_done) fail("an Atomic read before its snoops were in");
    wait_complete(id, 2000);

    // A read error writes nothing, and the paid write stays charged.
    id = add_atomic(1004, 8, 4, 1'b1, 1'b0, 1'b1, 10);
    issue(id);
    wait_charge(4, 1'b1, 1, "an Atomic read that fails");
    paid_unwritten[4]++;
    wait_complete(id, 2000);
    if (recs[id].mwr_seen) fail("an Atomic wrote after a failed read");

    // Disabled: the slot comes at once, no charge-only pick, and a write without a read is
    // charged at its own grant.
    bw_enabled[4] = 1'b0;
    reads = rd_charged[4];
    writes = wr_charged[4];
    id = add_atomic(1005, 9, 4, 1'b0, 1'b1, 1'b0, 40);
    issue(id);
    while (!recs[id].slot_seen && !recs[id].complete) tick();
    if (recs[id].snp_done) fail("a disabled Atomic waited for its snoops to ask for a slot");
    while (!recs[id].snp_done) tick();
    wait_cycles(4);
    if (wr_charged[4] != writes) fail("a disabled Atomic took a charge-only pick");
    wait_charge(4, 1'b0, 1, "a disabled Atomic write");
    wait_complete(id, 2000);
    id = add_atomic(1006, 10, 4, 1'b1, 1'b0, 1'b0, 10);
    issue(id);
    wait_charge(4, 1'b1, 1, "a disabled Atomic read");
    wait_complete(id, 2000);
    if (rd_charged[4] != reads + 1 || wr_charged[4] != writes + 2) begin
      fail("disabled Atomics charged the wrong lines");
    end

    wait_quiet(5000, "regulated Atomics");
    check_all_done("regulated Atomics");
    $display("[%0d] regulated Atomics: %0d reads and %0d writes charged to partition 4", cycle,
             rd_charged[4], wr_charged[4]);
  endtask

  // POOL AND ITS HANDOVER RESERVE
  task automatic raw_tick();
    @(posedge clk);
    #1;
    cycle++;
    reserve          = 1'b0;
    take_alloc       = 1'b0;
    take_handover    = 1'b0;
    drop_reservation = 1'b0;
  endtask

  task automatic test_pool();
    int reserved;
    int expect_id;
    reserved = 0;
    raw_tick();
    if (alloc_htid != 0 || handover_htid != TRACKERS - 1 || !can_reserve || !handover_ok) begin
      fail("pool reset state wrong");
    end
    while (can_reserve && reserved < 2 * TRACKERS) begin
      reserve = 1'b1;
      reserved++;
      raw_tick();
    end
    if (reserved != TRACKERS - HANDOVER_RESERVE) begin
      fail($sformatf("%0d reservations allowed, expected %0d", reserved, TRACKERS - HANDOVER_RESERVE
           ));
    end
    if (!handover_ok) fail("handover reserve not available");
    if (handover_htid != TRACKERS - 1) fail("handover id is not the highest free");
    take_handover = 1'b1;
    raw_tick();
    if (handover_ok || can_reserve) fail("pool offers a tracker it does not have");
    for (int i = 0; i < 3; i++) begin
      if (alloc_htid != HTID_W'(i)) fail("alloc id is not the lowest free");
      take_alloc = 1'b1;
      raw_tick();
    end
    drop_reservation = 1'b1;
    raw_tick();
    if (!handover_ok || can_reserve) fail("one spare tracker must serve handover only");
    expect_id = TRACKERS - 2;
    if (alloc_htid != 3 || handover_htid != HTID_W'(expect_id)) fail("ids after takes wrong");
    take_alloc    = 1'b1;
    take_handover = 1'b1;
    raw_tick();
    if (alloc_htid != 4 || handover_htid != HTID_W'(expect_id - 1))
      fail("ids after a double take wrong");
    for (int i = 0; i < reserved - 5; i++) begin
      drop_reservation = 1'b1;
      raw_tick();
    end
    raw_tick();
    if (!can_reserve || !handover_ok) fail("pool did not recover after the drops");
  endtask

  // UNEXPECTED MESSAGES
  function automatic rb_err_t rsp_error(rb_rsp_flit_t flit);
    rb_err_t e;
    e.code = ERR_UNEXPECTED;
    e.info = {8'd0, 1'b0, flit.opcode, 8'(flit.agent), 8'(flit.htid)};
    return e;
  endfunction

  task automatic inject_rsp(rb_rsp_op_e opcode, int htid, int agent);
    rsp_item_t item;
    item.due         = cycle;
    item.flit        = '0;
    item.flit.opcode = opcode;
    item.flit.htid   = HTID_W'(htid);
    item.flit.agent  = AGENT_W'(agent);
    inject_rsp_q.push_back(item);
    expect_err_q.push_back(rsp_error(item.flit));
  endtask

  task automatic inject_dat(rb_dat_op_e opcode, int htid, int agent);
    dat_item_t item;
    item.due        = cycle;
    item.hdr        = '0;
    item.hdr.opcode = opcode;
    item.hdr.htid   = HTID_W'(htid);
    item.hdr.agent  = AGENT_W'(agent);
    item.hdr.dirty  = 1'b1;
    inject_dat_q.push_back(item);
  endtask

  // The mesh inbound unit logs stray DAT, so here a stray header must only be refused.
  task automatic test_unexpected();
    int rs;
    int wb;
    int refused_before;
    set_backpressure(100);
    refused_before = refused;
    inject_rsp(RSP_COMP_ACK, 5, 3);
    tick();
    inject_rsp(RSP_SNP_RESP, 7, 1);
    tick();
    inject_rsp(RSP_COMP_ACK, HTIDS + 3, 2);
    tick();
    inject_rsp(RSP_COMP_ACK, TRACKERS + 2, 2);
    tick();
    inject_dat(DAT_COPY_BACK, 9, 6);
    tick();
    inject_rsp(RSP_COMP_ACK, 1, 4);
    inject_dat(DAT_COMP_DATA, 2, 4);
    tick();
    wait_cycles(5);

    mem_latency_max = 60;
    rs = add_request(T_RS, line_in_set(5, 5), 7, 1, 1'b0, 1'b0);
    issue(rs);
    while (!recs[rs].mrd_seen) tick();
    if (recs[rs].mrd_done) fail("memory answered too soon for this test");
    inject_rsp(RSP_COMP_ACK, recs[rs].htid, 7);
    inject_dat(DAT_COPY_BACK, recs[rs].htid, 7);
    tick();

    // a second CopyBack right behind the awaited one finds the tracker already served
    wb = add_request(T_WB_PULL, line_in_set(6, 5), 8, 1, 1'b1, 1'b0);
    dup_copy_back = 1'b1;
    issue(wb);
    wait_quiet(2000, "unexpected messages");
    check_all_done("unexpected messages");
    if (expect_err_q.size() != 0)
      fail($sformatf("%0d expected errors never logged", expect_err_q.size()));
    if (refused - refused_before != 4)
      fail($sformatf("%0d stray DAT headers refused, expected 4", refused - refused_before));
    mem_latency_max = 30;
  endtask

  // I/O TRANSACTIONS
  function automatic int add_io(ttype_e ttype, logic [LINE_W-1:0] line, int port, bit data,
                                bit mem_err);
    int id;
    id = add_request(ttype, line, port, port % PARTITIONS, 1'b0, 1'b0);
    if (snoops(ttype)) begin
      recs[id].snp_data  = data;
      recs[id].snp_dirty = data && (io_write(ttype) || recs[id].snp_dirty);
    end
    recs[id].mem_err = mem_err && reads_memory(recs[id]);
    return id;
  endfunction

  // Every I/O type from I and from snooped states, with and without snoop data, then a
  // partial write over a dirty owner copy, a chain that mixes I/O and mesh requests on one
  // line, and a write whose memory write is held.
  task automatic test_io();
    ttype_e              io_types        [6];
    ttype_e              chain_types     [8];
    int                  ids             [$];
    int                  merged_before;
    int                  handoffs_before;
    int                  write;
    int                  read;
    int                  open_at_reset;
    logic   [LINE_W-1:0] line;
    io_types = '{T_IO_READ, T_IO_READ_SNP, T_IO_WFULL, T_IO_WFULL_SNP, T_IO_WPTL, T_IO_WPTL_SNP};
    chain_types = '{
        T_WB_PULL,
        T_IO_WPTL_SNP,
        T_RS,
        T_IO_READ_SNP,
        T_IO_WFULL,
        T_RU,
        T_IO_READ,
        T_IO_WPTL
    };

    set_backpressure(100);
    foreach (io_types[t]) begin
      for (int k = 0; k < 8; k++) begin
        ids.push_back(
            add_io(
            io_types[t], line_in_set(700 + 8 * t + k, 60 + k), k % IO_PORTS, k % 2, k % 4 == 2));
        issue(ids[$]);
        wait_cycles($urandom_range(0, 2));
      end
    end
    wait_quiet(3000, "I/O types");
    check_all_done("I/O types");

    set_backpressure(40);
    for (int i = 0; i < 200; i++) begin
      int id;
      id = add_io(
          io_types[$urandom_range(
              5
          )],
          line_in_set(
              $urandom_range(720, 725), 70
          ),
          $urandom_range(
              IO_PORTS - 1
          ),
          chance(
              50
          ),
          chance(
              10)
      );
      issue(id);
      wait_cycles($urandom_range(0, 3));
    end
    wait_quiet(20000, "I/O under backpressure");
    check_all_done("I/O under backpressure");

    // partial write over a dirty owner copy
    set_backpressure(100);
    merged_before = io_merged;
    write = add_io(T_IO_WPTL_SNP, line_in_set(730, 71), 2, 1'b1, 1'b0);
    recs[write].targets = AGENTS'(1) << 5;
    issue(write);
    wait_quiet(1000, "partial write over dirty data");
    check_all_done("partial write over dirty data");
    if (io_merged != merged_before + 1 || !recs[write].mwr_seen) begin
      fail("the partial write over dirty data was not written as a full line");
    end

    // I/O and mesh requests handed off down one list
    set_backpressure(70);
    handoffs_before = handoffs;
    line = line_in_set(731, 72);
    ids.delete();
    foreach (chain_types[i]) ids.push_back(add_io(chain_types[i], line, i + 3, i % 2, 1'b0));
    foreach (ids[i]) issue(ids[i]);
    wait_quiet(5000, "I/O chain");
    check_all_done("I/O chain");
    if (handoffs - handoffs_before != $size(chain_types) - 1) begin
      fail($sformatf(
           "I/O chain took %0d handoffs, expected %0d",
           handoffs - handoffs_before,
           $size(
               chain_types
           ) - 1
           ));
    end

    // no write-done and no next request while the memory port has not taken the write
    set_backpressure(100);
    line = line_in_set(732, 73);
    hold_taken = 1'b1;
    write = add_io(T_IO_WPTL, line, 1, 1'b0, 1'b0);
    read = add_io(T_IO_READ, line, 3, 1'b0, 1'b0);
    issue(write);
    wait_cycles(2);
    issue(read);
    while (!recs[write].mwr_seen) tick();
    wait_cycles(60);
    if (recs[write].wdone || recs[read].started) begin
      fail("the I/O write finished before its memory write was taken");
    end
    if (!owner_valid[recs[write].htid]) fail("the I/O write let go of its line early");
    hold_taken = 1'b0;
    wait_quiet(3000, "I/O write held");
    check_all_done("I/O write held");

    // a reset with I/O transactions at every step, then I/O traffic from the first cycle after
    set_backpressure(60);
    hold_taken = 1'b1;
    for (int i = 0; i < 24; i++) begin
      int id;
      id = add_io(io_types[i%6], line_in_set(740 + i, 74 + i % 3), i % IO_PORTS, i % 2, 1'b0);
      issue(id);
      wait_cycles($urandom_range(0, 2));
    end
    wait_cycles(30);
    open_at_reset = 0;
    foreach (recs[i]) if (recs[i].started && !recs[i].complete) open_at_reset++;
    if (open_at_reset < 4)
      fail($sformatf("only %0d I/O requests open at the reset", open_at_reset));
    hold_taken = 1'b0;
    apply_reset();
    if (owner_valid != '0 || pin_valid != '0 || !can_reserve) begin
      fail("I/O state left over after a reset");
    end
    for (int i = 0; i < 60; i++) begin
      int id;
      id = add_io(
          io_types[$urandom_range(
              5
          )],
          line_in_set(
              $urandom_range(740, 745), 74
          ),
          $urandom_range(
              IO_PORTS - 1
          ),
          chance(
              50
          ),
          chance(
              10)
      );
      issue(id);
      if (i % 4 == 3) wait_cycles($urandom_range(0, 3));
    end
    wait_quiet(10000, "I/O after reset");
    check_all_done("I/O after reset");

    if (io_reads < 100 || io_writes < 150 || io_read_errors < 5 || io_snoop_once < 10
        || io_merged < 20 || io_masked < 20) begin
      fail($sformatf(
           "I/O activity: %0d reads (%0d errors, %0d from SnpOnce data), %0d writes (%0d merged, %0d masked)",
           io_reads,
           io_read_errors,
           io_snoop_once,
           io_writes,
           io_merged,
           io_masked
           ));
    end
    $display(
        "[%0d] I/O: %0d reads (%0d errors, %0d from SnpOnce data), %0d writes (%0d merged, %0d masked)",
        cycle, io_reads, io_read_errors, io_snoop_once, io_writes, io_merged, io_masked);
  endtask

  // STASHES
  // A random stash of the given kind. A StashOnce target is never its requester.
  function automatic int random_stash(ttype_e ttype, logic [LINE_W-1:0] line, int placed_pct);
    int agent;
    int tgt;
    agent = $urandom_range(AGENTS - 1);
    tgt   = $urandom_range(AGENTS - 1);
    if (stash_once(ttype)) while (tgt == agent) tgt = $urandom_range(AGENTS - 1);
    return add_stash(
        ttype,
        line,
        agent,
        tgt,
        $urandom_range(
            PARTITIONS - 1
        ),
        chance(
            placed_pct
        ),
        chance(
            50
        ),
        chance(
            50
        ),
        chance(
            50
        ),
        chance(
            15)
    );
  endfunction

  task automatic wait_answered(int id, int limit);
    int waited;
    waited = 0;
    while (!recs[id].answered && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail($sformatf("the offer of stash %0d was never answered", id));
  endtask

  // Every stash kind dropped and placed, accepted and declined, from I and from a held line,
  // with and without dirty data and with a failed read. Then a decline that keeps its line
  // until its replay commits, a decline replay beside a parked tracker's retry on the shared
  // port, a CompAck from an agent that is neither R nor T, and stashes among plain traffic.
  task automatic test_stash();
    ttype_e              kinds          [4];
    int                  want           [3];
    int                  seen           [3];
    int                  id;
    int                  held;
    int                  parked;
    int                  reader;
    int                  waited;
    int                  retries_before;
    logic   [LINE_W-1:0] line;
    logic   [LINE_W-1:0] line_pool      [$];
    kinds = '{T_SO_SHARED, T_SO_UNIQUE, T_WS_FULL, T_WS_PTL};
    foreach (want[k]) want[k] = 0;
    foreach (seen[k]) seen[k] = stash_events[k];

    set_backpressure(100);
    foreach (kinds[k]) begin
      for (int combo = 0; combo < 16; combo++) begin
        int agent;
        int tgt;
        agent = (3 * combo + k) % AGENTS;
        tgt = (agent + 1 + combo % (AGENTS - 1)) % AGENTS;
        id = add_stash(
            kinds[k],
            line_in_set(
                800 + 16 * k + combo, 90 + combo % 8
            ),
            agent,
            tgt,
            combo % PARTITIONS,
            combo != 0,
            combo[0],
            combo[1],
            combo[2],
            combo[3]
        );
        issue(id);
        wait_cycles($urandom_range(0, 2));
      end
    end
    wait_quiet(20000, "stash kinds");
    check_all_done("stash kinds");
    foreach (recs[i]) begin
      if (any_stash(recs[i].ttype) && recs[i].placed) begin
        if (read_failed(recs[i])) want[2]++;
        else want[recs[i].accept?0 : 1]++;
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (stash_events[k] - seen[k] != want[k]) begin
        fail($sformatf(
             "stash kinds: %0d events of kind %0d, expected %0d",
             stash_events[k] - seen[k],
             k,
             want[k]
             ));
      end
    end

    // the line stays with a declined stash until its replay commits
    set_backpressure(100);
    retry_pct = 0;
    line = line_in_set(880, 100);
    held = add_stash(T_SO_SHARED, line, 2, 5, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    issue(held);
    wait_answered(held, 500);
    wait_cycles(40);
    if (!retry_valid || !retry_decline || int'(retry_htid) != recs[held].htid) begin
      fail("the declined stash does not ask for its replay");
    end
    if (!owner_valid[recs[held].htid] || recs[held].complete) begin
      fail("the declined stash let go of its line before its replay");
    end
    reader = add_request(T_RS, line, 7, 1, 1'b0, 1'b0);
    issue(reader);
    wait_cycles(30);
    if (recs[reader].started) fail("a read started on a line whose stash waits for its replay");
    retry_pct = 100;
    wait_quiet(3000, "stash decline held");
    check_all_done("stash decline held");

    // a parked tracker's retry and a decline replay wait together on the retry port
    manual_retry = 1'b1;
    retries_before = retry_seen.size();
    retry_pct = 0;
    held = add_stash(T_SO_UNIQUE, line_in_set(881, 101), 3, 6, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    issue(held);
    wait_answered(held, 500);
    parked = add_request(T_RS, line_in_set(882, 40), 0, 4, 1'b0, 1'b0);
    park_new(parked, PARK_BI);
    wait_cycles(20);
    if (!retry_valid) fail("nothing waits on the retry port");
    retry_pct = 100;
    waited    = 0;
    while (!(retry_seen.size() > retries_before && recs[held].decline_seen) && waited < 100) begin
      tick();
      waited++;
    end
    if (waited >= 100) fail("the retry port served only one of a retry and a decline replay");
    if (retry_seen.size() != retries_before + 1 || retry_seen[$] != recs[parked].htid) begin
      fail("the parked tracker's retry was lost or repeated");
    end
    // A forced commit skips the pipeline delay, so the decline replay must leave the pipe first.
    wait_pipe_empty();
    issue_retry(parked, ACT_START, PARK_NONE, 4, 1'b0, '0, 1'b0, 0);
    manual_retry = 1'b0;
    wait_quiet(3000, "retry beside a decline replay");
    check_all_done("retry beside a decline replay");

    // a CompAck from a third agent while R's is owed is logged and dropped
    held = add_stash(T_SO_SHARED, line_in_set(883, 102), 4, 1, 0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    recs[held].hold_ack = 1'b1;
    issue(held);
    waited = 0;
    while (!recs[held].stash_done_seen && waited < 300) begin
      tick();
      waited++;
    end
    inject_rsp(RSP_COMP_ACK, recs[held].htid, 6);
    wait_cycles(20);
    if (recs[held].r_acked) fail("R's CompAck arrived although it was held");
    release_ack(held, 0);
    wait_quiet(3000, "stray CompAck to a stash");
    check_all_done("stray CompAck to a stash");
    if (expect_err_q.size() != 0) fail("the stray CompAck to a stash was not logged");

    // stashes among plain traffic on a few hot lines, under backpressure
    set_backpressure(60);
    for (int i = 0; i < 6; i++) line_pool.push_back(line_in_set(890 + i, 103 + i % 3));
    for (int i = 0; i < 600; i++) begin
      line = line_pool[$urandom_range(line_pool.size()-1)];
      if (chance(50)) begin
        ttype_e ttype;
        ttype = ttype_e'($urandom_range(0, TTYPES - 1));
        id = add_random_request(ttype, line);
      end else begin
        id = random_stash(chance(40) ? T_SO_SHARED : kinds[$urandom_range(3)], line, 85);
      end
      issue(id);
      wait_cycles($urandom_range(0, 3));
    end
    wait_quiet(40000, "stashes among plain traffic");
    check_all_done("stashes among plain traffic");

    if (stash_events[0] < 60 || stash_events[1] < 60 || stash_events[2] < 3
        || stash_forwards < 10 || stash_fwd_fails < 5 || stash_declines < 60) begin
      fail($sformatf(
           "stash activity: %0d placed, %0d declined, %0d failed reads, %0d forwards served, %0d failed, %0d decline replays",
           stash_events[0],
           stash_events[1],
           stash_events[2],
           stash_forwards,
           stash_fwd_fails,
           stash_declines
           ));
    end
    $display(
        "[%0d] stashes: %0d placed, %0d declined, %0d failed reads, %0d forwards (%0d failed), %0d late jobs, %0d decline replays",
        cycle, stash_events[0], stash_events[1], stash_events[2], stash_forwards, stash_fwd_fails,
        stash_late_jobs, stash_declines);
  endtask

  // DONE REPORTS QUEUED UNDER NEW COMMITS
  // Nearly every tracker runs a forward, and the engine retires them all in one cycle, so their
  // done reports queue for about a cycle each. Some lines have a read waiting in their list,
  // which a hand-off replays, and new reads take the trackers that drain. Each of these belongs to
  // another partition, so a done report that names the tracker's new request is counted ahead.
  task automatic test_done_queue();
    int finished_part;
    int waiting_part;
    int arriving_part;
    int leaders[$];
    int followers[$];
    int finished_before;
    int waited;
    set_backpressure(100);
    finished_part   = 3;
    waiting_part    = 5;
    arriving_part   = 6;
    done_met_replay = 0;
    done_met_alloc  = 0;
    finished_before = done_count[finished_part];

    for (int i = 0; i < TRACKERS - 4; i++) begin
      int id;
      id = add_request(T_RS_FWD, line_in_set(700 + i, i), i % AGENTS, finished_part, 1'b0, 1'b0);
      recs[id].snp_fail = 1'b0;
      recs[id].hold_ack = 1'b1;
      leaders.push_back(id);
      issue(id);
    end
    waited = 0;
    while (!recs[leaders[$]].job_seen && waited < 2000) begin
      tick();
      waited++;
    end
    foreach (leaders[i]) begin
      if (!recs[leaders[i]].job_seen) fail("done queue: a forward never started");
    end

    for (int i = 0; i < leaders.size(); i += 3) begin
      int id;
      id = add_request(T_RS, recs[leaders[i]].line, (i + 7) % AGENTS, waiting_part, 1'b0, 1'b0);
      followers.push_back(id);
      issue(id);
    end
    wait_pipe_empty();
    foreach (followers[i]) begin
      if (recs[followers[i]].started) fail("done queue: a waiting read started early");
    end

    // retire every forward at once
    foreach (leaders[i]) begin
      int htid;
      htid = recs[leaders[i]].htid;
      foreach (agent_rsp_q[k]) begin
        if (agent_rsp_q[k].due == NEVER && int'(agent_rsp_q[k].flit.htid) == htid) begin
          agent_rsp_q.delete(k);
          break;
        end
      end
      recs[leaders[i]].hold_ack = 1'b0;
      snp_q.push_back('{due: cycle + 1, htid: htid, data: 1'b0, dirty: 1'b0, failed: 1'b0});
    end
    for (int i = 0; i < 24; i++) begin
      int id;
      id = add_request(T_RS, line_in_set(900 + i, 300 + i), (i + 3) % AGENTS, arriving_part, 1'b0,
                       1'b0);
      issue(id);
    end

    waited = 0;
    while (done_count[finished_part] - finished_before < leaders.size() && waited < 4 * TRACKERS) begin
      tick();
      waited++;
    end
    wait_quiet(20000, "done queue");

    // The trackers free before their done reports leave, so wait for the reports too.
    waited = 0;
    while (done_count.sum() != completed.sum() && waited < 4 * TRACKERS) begin
      tick();
      waited++;
    end
    check_all_done("done queue");
    if (done_count[finished_part] - finished_before != leaders.size()) begin
      fail($sformatf(
           "done queue: partition %0d has %0d done reports for %0d finished forwards",
           finished_part,
           done_count[finished_part] - finished_before,
           leaders.size()
           ));
    end
    if (done_met_replay == 0) fail("done queue: no hand-off met a queued done report");
    if (done_met_alloc == 0) fail("done queue: no allocation met a queued done report");
    $display("[%0d] done queue: %0d forwards, %0d replays and %0d allocations met a queued done",
             cycle, leaders.size(), done_met_replay, done_met_alloc);
  endtask

  // MAIN
  initial begin
    errors          = 0;
    cycle           = 0;
    mem_latency_max = 30;
    hold_taken      = 1'b0;
    manual_retry    = 1'b0;
    link_last_seen  = 0;
    link_in_drain   = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      owner_fall[t] = NEVER;
      owner_seen[t] = 1'b0;
    end
    handoffs   = 0;
    bi_moves   = 0;
    bi_jobs    = 0;
    refused    = 0;
    snoop_jobs = 0;
    for (int a = 0; a < AGENTS; a++) txn_counter[a] = 0;
    for (int p = 0; p < IO_PORTS; p++) slot_counter[p] = 0;
    io_reads       = 0;
    io_writes      = 0;
    io_read_errors = 0;
    io_snoop_once  = 0;
    io_merged      = 0;
    io_masked      = 0;
    foreach (stash_events[k]) stash_events[k] = 0;
    stash_forwards   = 0;
    stash_fwd_fails  = 0;
    stash_late_jobs  = 0;
    stash_declines   = 0;
    empty_flag_picks = 0;
    set_backpressure(100);
    apply_reset();

    test_random(400, 24, 70, "random traffic");
    test_random(300, 5, 40, "hot lines under backpressure");
    test_write_then_read(100);
    test_write_then_read(50);
    test_handoff_chain();
    test_drain_race();
    test_reset_mid_traffic();
    test_parking();
    apply_reset();
    test_pool();
    apply_reset();
    test_unexpected();
    apply_reset();
    test_bi_handover();
    apply_reset();
    test_io();
    apply_reset();
    test_stash();
    apply_reset();
    test_regulator_reads();
    test_regulator_writes();
    apply_reset();
    test_regulator_atomics();
    apply_reset();
    test_done_queue();

    if (snoop_jobs < 100) fail($sformatf("only %0d snoop jobs ran", snoop_jobs));
    if (errors == 0) begin
      $display("PASS tb_tracker (%0d cycles, %0d snoop jobs)", cycle, snoop_jobs);
    end else begin
      $display("FAIL tb_tracker: %0d errors", errors);
      $fatal(1, "tb_tracker failed");
    end
    $finish;
  end

  // cycle watchdog: a passing run takes about 10,000 cycles
  initial begin
    #1_000_000;
    $fatal(1, "FAIL tb_tracker: cycle watchdog after 100,000 cycles");
  end

endmodule
