// Home node slice: snoop filter, trackers and request buffer behind the mesh and AXI ports.
`include "rb_assert.svh"

module rb_home_slice
  import rb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,

    // MESH IN
    input  logic         req_valid_i,
    input  rb_req_flit_t req_flit_i,
    output logic         req_lcrd_o,
    input  logic         rsp_in_valid_i,
    input  rb_rsp_flit_t rsp_in_flit_i,
    output logic         rsp_in_lcrd_o,
    input  logic         dat_in_valid_i,
    input  rb_dat_flit_t dat_in_flit_i,
    output logic         dat_in_lcrd_o,

    // MESH OUT
    output logic         snp_valid_o,
    output rb_snp_flit_t snp_flit_o,
    input  logic         snp_lcrd_i,
    output logic         rsp_out_valid_o,
    output rb_rsp_flit_t rsp_out_flit_o,
    input  logic         rsp_out_lcrd_i,
    output logic         dat_out_valid_o,
    output rb_dat_flit_t dat_out_flit_o,
    input  logic         dat_out_lcrd_i,

    // MEMORY MASTER
    output logic                  mem_awvalid_o,
    input  logic                  mem_awready_i,
    output logic [  MEM_ID_W-1:0] mem_awid_o,
    output logic [AXI_ADDR_W-1:0] mem_awaddr_o,
    output logic [           7:0] mem_awlen_o,
    output logic [           2:0] mem_awsize_o,
    output logic [           1:0] mem_awburst_o,
    output logic                  mem_wvalid_o,
    input  logic                  mem_wready_i,
    output logic [AXI_DATA_W-1:0] mem_wdata_o,
    output logic [AXI_STRB_W-1:0] mem_wstrb_o,
    output logic                  mem_wlast_o,
    input  logic                  mem_bvalid_i,
    output logic                  mem_bready_o,
    input  logic [  MEM_ID_W-1:0] mem_bid_i,
    input  logic [           1:0] mem_bresp_i,
    output logic                  mem_arvalid_o,
    input  logic                  mem_arready_i,
    output logic [  MEM_ID_W-1:0] mem_arid_o,
    output logic [AXI_ADDR_W-1:0] mem_araddr_o,
    output logic [           7:0] mem_arlen_o,
    output logic [           2:0] mem_arsize_o,
    output logic [           1:0] mem_arburst_o,
    input  logic                  mem_rvalid_i,
    output logic                  mem_rready_o,
    input  logic [  MEM_ID_W-1:0] mem_rid_i,
    input  logic [AXI_DATA_W-1:0] mem_rdata_i,
    input  logic [           1:0] mem_rresp_i,
    input  logic                  mem_rlast_i,

    // I/O SLAVES
    input  logic [IO_PORTS-1:0]                 io_awvalid_i,
    output logic [IO_PORTS-1:0]                 io_awready_o,
    input  logic [IO_PORTS-1:0][   IO_ID_W-1:0] io_awid_i,
    input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0] io_awaddr_i,
    input  logic [IO_PORTS-1:0][           7:0] io_awlen_i,
    input  logic [IO_PORTS-1:0][           2:0] io_awsize_i,
    input  logic [IO_PORTS-1:0][           1:0] io_awburst_i,
    input  logic [IO_PORTS-1:0]                 io_awlock_i,
    input  logic [IO_PORTS-1:0][ IO_USER_W-1:0] io_awuser_i,
    input  logic [IO_PORTS-1:0]                 io_wvalid_i,
    output logic [IO_PORTS-1:0]                 io_wready_o,
    input  logic [IO_PORTS-1:0][AXI_DATA_W-1:0] io_wdata_i,
    input  logic [IO_PORTS-1:0][AXI_STRB_W-1:0] io_wstrb_i,
    input  logic [IO_PORTS-1:0]                 io_wlast_i,
    output logic [IO_PORTS-1:0]                 io_bvalid_o,
    input  logic [IO_PORTS-1:0]                 io_bready_i,
    output logic [IO_PORTS-1:0][   IO_ID_W-1:0] io_bid_o,
    output logic [IO_PORTS-1:0][           1:0] io_bresp_o,
    input  logic [IO_PORTS-1:0]                 io_arvalid_i,
    output logic [IO_PORTS-1:0]                 io_arready_o,
    input  logic [IO_PORTS-1:0][   IO_ID_W-1:0] io_arid_i,
    input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0] io_araddr_i,
    input  logic [IO_PORTS-1:0][           7:0] io_arlen_i,
    input  logic [IO_PORTS-1:0][           2:0] io_arsize_i,
    input  logic [IO_PORTS-1:0][           1:0] io_arburst_i,
    input  logic [IO_PORTS-1:0]                 io_arlock_i,
    output logic [IO_PORTS-1:0]                 io_rvalid_o,
    input  logic [IO_PORTS-1:0]                 io_rready_i,
    output logic [IO_PORTS-1:0][   IO_ID_W-1:0] io_rid_o,
    output logic [IO_PORTS-1:0][AXI_DATA_W-1:0] io_rdata_o,
    output logic [IO_PORTS-1:0][           1:0] io_rresp_o,
    output logic [IO_PORTS-1:0]                 io_rlast_o,

    // REGISTERS
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    output logic irq_o
);

  localparam int ERR_SOURCES = 10 + IO_PORTS;  // the I/O ports log from the top sources
  localparam int WEIGHT_W = 8;
  localparam int REG_CAP_W = 9;

  // REGISTERS
  logic        [ PARTITIONS-1:0][  WEIGHT_W-1:0] part_weight;
  logic        [ PARTITIONS-1:0][ REG_CAP_W-1:0] part_cap_reg;
  logic        [ PARTITIONS-1:0][     CAP_W-1:0] part_cap;
  logic        [     AGENTS-1:0][    PART_W-1:0] agent_part;
  logic        [   IO_PORTS-1:0][    PART_W-1:0] io_part;
  logic        [ PARTITIONS-1:0]                 stash_cross;
  logic                                          stash_placed_valid;
  logic                                          stash_declined_valid;
  logic        [     PART_W-1:0]                 stash_answer_part;
  logic        [            1:0]                 stash_dropped_valid;
  logic        [            1:0][    PART_W-1:0] stash_dropped_part;
  logic                                          ecc_inject_valid;
  logic        [      SET_W-1:0]                 ecc_inject_set;
  logic        [      WAY_W-1:0]                 ecc_inject_way;
  logic        [    FCODE_W-1:0]                 ecc_inject_mask;
  logic                                          ecc_inject_done;
  logic        [ERR_SOURCES-1:0]                 err_valid;
  rb_err_t     [ERR_SOURCES-1:0]                 err;
  logic                                          done_valid;
  logic        [     PART_W-1:0]                 done_partition;
  rb_bw_ctrl_t [ PARTITIONS-1:0]                 bw_ctrl;
  logic        [ PARTITIONS-1:0]                 bw_enabled;
  logic        [ PARTITIONS-1:0]                 bw_open;
  logic        [ PARTITIONS-1:0]                 bw_wait;
  logic        [ PARTITIONS-1:0]                 bw_waiting;
  logic        [ PARTITIONS-1:0]                 bw_rd_line;
  logic        [ PARTITIONS-1:0][           1:0] bw_wr_lines;
  logic                                          bw_bi_charge;
  logic        [     PART_W-1:0]                 bw_bi_charge_part;
  logic        [ PARTITIONS-1:0][BW_COUNT_W-1:0] bw_reads;
  logic        [ PARTITIONS-1:0][BW_COUNT_W-1:0] bw_writes;
  logic        [ PARTITIONS-1:0][BW_COUNT_W-1:0] bw_throttled;

  // A cap above the pool behaves as the whole pool.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      part_cap[p] = (part_cap_reg[p] > REG_CAP_W'(SHARED_POOL)) ? CAP_W'(SHARED_POOL)
                                                                 : CAP_W'(part_cap_reg[p]);
    end
  end

  // REQUEST SIDE
  logic                                        sweep_done;
  logic                                        alloc_valid;
  rb_req_t                                     alloc_req;
  logic          [    PART_W-1:0]              alloc_part;
  logic                                        alloc_shared;
  logic                                        release_valid;
  logic                                        release_shared;
  logic          [    PART_W-1:0]              release_part;
  logic                                        release_io;
  logic          [   AGENT_W-1:0]              release_src;
  logic                                        ing_rsp_valid;
  rb_rsp_flit_t                                ing_rsp;
  logic                                        ing_rsp_ready;
  logic          [PARTITIONS-1:0]              queue_nonempty;
  logic          [PARTITIONS-1:0][ENTRY_W-1:0] queue_head;
  logic                                        queue_pop;
  logic          [    PART_W-1:0]              queue_pop_part;
  logic                                        replay_valid;
  rb_pipe_kind_e                               replay_kind;
  logic          [   ENTRY_W-1:0]              replay_entry;
  logic          [    HTID_W-1:0]              replay_htid;
  logic                                        replay_pop;
  logic          [   ENTRY_W-1:0]              lookup_entry;
  logic          [    LINE_W-1:0]              lookup_line;
  logic          [    PART_W-1:0]              lookup_part;
  logic                                        payload_re;
  logic          [   ENTRY_W-1:0]              payload_raddr;
  rb_req_t                                     payload_rdata;
  logic          [     HTIDS-1:0]              list_nonempty;
  logic                                        handoff_valid;
  logic          [    HTID_W-1:0]              handoff_htid;
  logic                                        handoff_ready;
  logic                                        list_move_valid;
  logic          [    HTID_W-1:0]              list_move_from;
  logic          [    HTID_W-1:0]              list_move_to;
  logic                                        retry_valid;
  logic          [    HTID_W-1:0]              retry_htid;
  logic                                        retry_ready;
  logic                                        retry_decline;
  logic          [    HTID_W-1:0]              retry_rd_htid;
  rb_req_t                                     retry_rd_req;
  logic          [    PART_W-1:0]              retry_rd_part;
  logic                                        reserve;
  logic                                        can_reserve;
  logic          [PARTITIONS-1:0]              park_full;
  logic          [  IO_PORTS-1:0]              io_req_valid;
  logic          [  IO_PORTS-1:0]              io_req_next;
  rb_req_t       [  IO_PORTS-1:0]              io_req;
  logic          [  IO_PORTS-1:0]              io_req_ready;

  rb_ingress u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .sweep_done_i    (sweep_done),
      .req_valid_i     (req_valid_i),
      .req_flit_i      (req_flit_i),
      .req_lcrd_o      (req_lcrd_o),
      .io_req_valid_i  (io_req_valid),
      .io_req_next_i   (io_req_next),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_req_ready),
      .agent_part_i    (agent_part),
      .io_part_i       (io_part),
      .part_cap_i      (part_cap),
      .bw_wait_i       (bw_wait),
      .bw_open_i       (bw_open),
      .alloc_valid_o   (alloc_valid),
      .alloc_req_o     (alloc_req),
      .alloc_part_o    (alloc_part),
      .alloc_shared_o  (alloc_shared),
      .release_valid_i (release_valid),
      .release_shared_i(release_shared),
      .release_part_i  (release_part),
      .release_io_i    (release_io),
      .release_src_i   (release_src),
      .ing_rsp_valid_o (ing_rsp_valid),
      .ing_rsp_o       (ing_rsp),
      .ing_rsp_ready_i (ing_rsp_ready),
      .err_valid_o     (err_valid[0]),
      .err_o           (err[0]),
      .link_err_valid_o(err_valid[9]),
      .link_err_o      (err[9])
  );

  // FILTER AND TRACKER SIGNALS
  logic                                    a1_valid;
  rb_pipe_tag_t                            a1_tag;
  rb_req_t                                 f1_req;
  logic                                    hold;
  logic                                    skip_grant;
  logic                                    scrub_owed;
  logic                                    scrub_forced;
  logic         [   SET_W-1:0]             scrub_set;
  logic                                    scrub_issue;
  logic                                    scrub_free_valid;
  logic         [   SET_W-1:0]             scrub_free_set;
  logic         [   HTIDS-1:0]             owner_valid;
  logic         [   HTIDS-1:0][LINE_W-1:0] owner_line;
  logic         [TRACKERS-1:0]             pin_valid;
  logic         [TRACKERS-1:0][ WAY_W-1:0] pin_way;
  logic         [TRACKERS-1:0]             gift_valid;
  logic         [TRACKERS-1:0][ WAY_W-1:0] gift_way;
  logic         [TRACKERS-1:0][HTID_W-1:0] gift_from_htid;
  logic         [  HTID_W-1:0]             alloc_htid;
  logic                                    handover_ok;
  logic         [  HTID_W-1:0]             handover_htid;
  logic                                    take_alloc;
  logic                                    take_handover;
  logic                                    drop_reservation;
  logic                                    bi_free_ok;
  logic         [  HTID_W-1:0]             bi_free_id;
  logic                                    take_bi;
  logic                                    commit_valid;
  rb_commit_t                              commit;
  logic                                    commit_pin;
  logic         [  HTID_W-1:0]             commit_owner;

  rb_req_buffer u_req_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_req_i      (alloc_req),
      .alloc_part_i     (alloc_part),
      .alloc_shared_i   (alloc_shared),
      .release_valid_o  (release_valid),
      .release_shared_o (release_shared),
      .release_part_o   (release_part),
      .release_io_o     (release_io),
      .release_src_o    (release_src),
      .queue_nonempty_o (queue_nonempty),
      .queue_head_o     (queue_head),
      .queue_pop_i      (queue_pop),
      .queue_pop_part_i (queue_pop_part),
      .replay_valid_o   (replay_valid),
      .replay_kind_o    (replay_kind),
      .replay_entry_o   (replay_entry),
      .replay_htid_o    (replay_htid),
      .replay_pop_i     (replay_pop),
      .lookup_entry_i   (lookup_entry),
      .lookup_line_o    (lookup_line),
      .lookup_part_o    (lookup_part),
      .payload_re_i     (payload_re),
      .payload_raddr_i  (payload_raddr),
      .payload_rdata_o  (payload_rdata),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .list_nonempty_o  (list_nonempty),
      .handoff_valid_i  (handoff_valid),
      .handoff_htid_i   (handoff_htid),
      .handoff_ready_o  (handoff_ready),
      .retry_valid_i    (retry_valid),
      .retry_decline_i  (retry_decline),
      .retry_htid_i     (retry_htid),
      .retry_ready_o    (retry_ready),
      .list_move_valid_i(list_move_valid),
      .list_move_from_i (list_move_from),
      .list_move_to_i   (list_move_to)
  );

  rb_arbiter u_arbiter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold),
      .can_reserve_i   (can_reserve),
      .reserve_o       (reserve),
      .park_full_i     (park_full),
      .bw_wait_i       (bw_wait),
      .part_weight_i   (part_weight),
      .skip_grant_i    (skip_grant),
      .scrub_owed_i    (scrub_owed),
      .scrub_forced_i  (scrub_forced),
      .scrub_set_i     (scrub_set),
      .scrub_issue_o   (scrub_issue),
      .queue_nonempty_i(queue_nonempty),
      .queue_head_i    (queue_head),
      .queue_pop_o     (queue_pop),
      .queue_pop_part_o(queue_pop_part),
      .replay_valid_i  (replay_valid),
      .replay_kind_i   (replay_kind),
      .replay_entry_i  (replay_entry),
      .replay_htid_i   (replay_htid),
      .replay_pop_o    (replay_pop),
      .lookup_entry_o  (lookup_entry),
      .lookup_line_i   (lookup_line),
      .lookup_part_i   (lookup_part),
      .retry_rd_htid_o (retry_rd_htid),
      .retry_rd_req_i  (retry_rd_req),
      .retry_rd_part_i (retry_rd_part),
      .payload_re_o    (payload_re),
      .payload_raddr_o (payload_raddr),
      .payload_rdata_i (payload_rdata),
      .a1_valid_o      (a1_valid),
      .a1_tag_o        (a1_tag),
      .f1_req_o        (f1_req)
  );

  // FILTER SCRUBBER
  logic                        scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic                        scrub_interval_write;
  logic [  SCRUB_PASSES_W-1:0] scrub_passes;

  rb_filter_scrub u_filter_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_done_i    (sweep_done),
      .enable_i        (scrub_enable),
      .interval_i      (scrub_interval),
      .interval_write_i(scrub_interval_write),
      .set_o           (scrub_set),
      .passes_o        (scrub_passes),
      .owed_o          (scrub_owed),
      .forced_o        (scrub_forced),
      .issue_i         (scrub_issue)
  );

  // SNOOP FILTER
  rb_filter u_filter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .a1_valid_i        (a1_valid),
      .a1_tag_i          (a1_tag),
      .f1_req_i          (f1_req),
      .hold_o            (hold),
      .sweep_done_o      (sweep_done),
      .owner_valid_i     (owner_valid),
      .owner_line_i      (owner_line),
      .pin_valid_i       (pin_valid),
      .pin_way_i         (pin_way),
      .gift_valid_i      (gift_valid),
      .gift_way_i        (gift_way),
      .gift_from_htid_i  (gift_from_htid),
      .agent_part_i      (agent_part),
      .io_part_i         (io_part),
      .stash_cross_i     (stash_cross),
      .alloc_htid_i      (alloc_htid),
      .handover_ok_i     (handover_ok),
      .handover_htid_i   (handover_htid),
      .take_alloc_o      (take_alloc),
      .take_handover_o   (take_handover),
      .drop_reservation_o(drop_reservation),
      .bi_free_ok_i      (bi_free_ok),
      .bi_free_id_i      (bi_free_id),
      .take_bi_o         (take_bi),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit),
      .commit_pin_o      (commit_pin),
      .commit_owner_o    (commit_owner),
      .ecc_inject_valid_i(ecc_inject_valid),
      .ecc_inject_set_i  (ecc_inject_set),
      .ecc_inject_way_i  (ecc_inject_way),
      .ecc_inject_mask_i (ecc_inject_mask),
      .ecc_inject_done_o (ecc_inject_done),
      .scrub_free_valid_o(scrub_free_valid),
      .scrub_free_set_o  (scrub_free_set),
      .err_valid_o       (err_valid[1]),
      .err_o             (err[1])
  );

  // A stash dropped at its decision is counted from its START commit. The decline replay
  // is the same request decided again, so it is not counted.
  logic commit_stash;
  assign commit_stash = is_stash(commit.req.op);
  assign stash_dropped_valid[0] = commit_valid && commit_stash && (commit.action == ACT_START)
      && (commit.kind != PK_DECLINE) && !commit.plan.stash;
  assign stash_dropped_part[0] = commit.partition;

  // TRACKERS
  logic                            mrd_valid;
  rb_mem_rd_t                      mrd;
  logic                            mrd_ready;
  logic                            mrd_done_valid;
  logic           [    HTID_W-1:0] mrd_done_htid;
  logic                            mrd_done_err;
  logic                            mwr_valid;
  rb_mem_wr_t                      mwr;
  logic                            mwr_ready;
  logic                            mwr_taken_valid;
  logic           [    HTID_W-1:0] mwr_taken_htid;
  logic                            trk_rsp_valid;
  rb_rsp_flit_t                    trk_rsp;
  logic                            trk_rsp_ready;
  logic                            trk_dat_valid;
  rb_dat_hdr_t                     trk_dat;
  logic                            trk_dat_ready;
  logic                            dat_sent_valid;
  logic           [    HTID_W-1:0] dat_sent_htid;
  logic                            snp_job_valid;
  rb_snp_job_t                     snp_job;
  logic                            bi_job_valid;
  logic                            bi_job_ready;
  rb_snp_job_t                     bi_job;
  logic                            late_job_valid;
  logic                            late_job_ready;
  rb_snp_job_t                     late_job;
  logic           [     HTIDS-1:0] snp_done;
  logic           [     HTIDS-1:0] snp_data;
  logic           [     HTIDS-1:0] snp_dirty;
  logic           [     HTIDS-1:0] snp_fwd_failed;
  logic                            snp_req_valid;
  rb_snp_flit_t                    snp_req;
  logic                            snp_req_ready;
  logic                            rsp_ev_valid;
  rb_rsp_flit_t                    rsp_ev;
  logic                            rsp_take;
  logic                            dat_hdr_valid;
  rb_dat_hdr_t                     dat_hdr;
  logic                            dat_accept;
  logic                            trk_dat_accept;
  logic                            snp_dat_take;
  logic                            dat_ev_valid;
  rb_dat_hdr_t                     dat_ev;
  logic                            io_cmd_valid;
  rb_io_cmd_t                      io_cmd;
  logic                            io_cmd_ready;
  logic                            io_landed_valid;
  logic           [    HTID_W-1:0] io_landed_htid;
  logic           [LINE_BYTES-1:0] io_landed_strb;
  logic                            io_read_out_valid;
  logic           [    HTID_W-1:0] io_read_out_htid;
  logic                            io_wdone_valid;
  logic           [      IO_W-1:0] io_wdone_port;
  logic           [     TXN_W-1:0] io_wdone_slot;
  logic                            atm_slot_valid;
  logic           [    HTID_W-1:0] atm_slot_htid;
  logic                            atm_slot_ready;
  logic                            atm_slot_done_valid;
  logic           [    HTID_W-1:0] atm_slot_done_htid;
  logic                            atm_run_valid;
  rb_atomic_run_t                  atm_run;
  logic                            atm_run_ready;
  logic                            atm_line_done_valid;
  logic           [    HTID_W-1:0] atm_line_done_htid;
  logic                            atm_old_valid;
  logic           [    HTID_W-1:0] atm_old_htid;
  logic                            atm_old_write;
  logic                            atm_old_ready;
  logic                            atm_old_done_valid;
  logic           [    HTID_W-1:0] atm_old_done_htid;

  rb_tracker u_tracker (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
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
      .commit_pin_i          (commit_pin),
      .commit_owner_i        (commit_owner),
      .scrub_free_valid_i    (scrub_free_valid),
      .scrub_free_set_i      (scrub_free_set),
      .owner_valid_o         (owner_valid),
      .owner_line_o          (owner_line),
      .pin_valid_o           (pin_valid),
      .pin_way_o             (pin_way),
      .gift_valid_o          (gift_valid),
      .gift_way_o            (gift_way),
      .gift_from_htid_o      (gift_from_htid),
      .bi_wait_o             (),
      .retry_rd_htid_i       (retry_rd_htid),
      .retry_rd_req_o        (retry_rd_req),
      .retry_rd_part_o       (retry_rd_part),
      .bw_open_i             (bw_open),
      .bw_enabled_i          (bw_enabled),
      .bw_waiting_o          (bw_waiting),
      .bw_rd_line_o          (bw_rd_line),
      .bw_wr_lines_o         (bw_wr_lines),
      .bw_bi_charge_o        (bw_bi_charge),
      .bw_bi_charge_part_o   (bw_bi_charge_part),
      .list_nonempty_i       (list_nonempty),
      .handoff_valid_o       (handoff_valid),
      .handoff_htid_o        (handoff_htid),
      .handoff_ready_i       (handoff_ready),
      .retry_valid_o         (retry_valid),
      .retry_decline_o       (retry_decline),
      .retry_htid_o          (retry_htid),
      .retry_ready_i         (retry_ready),
      .list_move_valid_o     (list_move_valid),
      .list_move_from_o      (list_move_from),
      .list_move_to_o        (list_move_to),
      .park_full_o           (park_full),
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
      .trk_rsp_valid_o       (trk_rsp_valid),
      .trk_rsp_o             (trk_rsp),
      .trk_rsp_ready_i       (trk_rsp_ready),
      .trk_dat_valid_o       (trk_dat_valid),
      .trk_dat_o             (trk_dat),
      .trk_dat_ready_i       (trk_dat_ready),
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
      .atm_slot_ready_i      (atm_slot_ready),
      .atm_slot_done_valid_i (atm_slot_done_valid),
      .atm_slot_done_htid_i  (atm_slot_done_htid),
      .atm_run_valid_o       (atm_run_valid),
      .atm_run_o             (atm_run),
      .atm_run_ready_i       (atm_run_ready),
      .atm_line_done_valid_i (atm_line_done_valid),
      .atm_line_done_htid_i  (atm_line_done_htid),
      .atm_old_valid_o       (atm_old_valid),
      .atm_old_htid_o        (atm_old_htid),
      .atm_old_write_o       (atm_old_write),
      .atm_old_ready_i       (atm_old_ready),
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
      .stash_placed_valid_o  (stash_placed_valid),
      .stash_declined_valid_o(stash_declined_valid),
      .stash_answer_part_o   (stash_answer_part),
      .stash_failed_valid_o  (stash_dropped_valid[1]),
      .stash_failed_part_o   (stash_dropped_part[1]),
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
      .dat_accept_o          (trk_dat_accept),
      .done_valid_o          (done_valid),
      .done_partition_o      (done_partition),
      .err_valid_o           (err_valid[2]),
      .err_o                 (err[2]),
      .bad_atomic_valid_o    (err_valid[6]),
      .bad_atomic_o          (err[6])
  );

  // SNOOP ENGINE
  // Back-invalidation jobs join when the back-invalidation engine is built.
  rb_snoop_engine u_snoop_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .job_valid_i     (snp_job_valid),
      .job_i           (snp_job),
      .bi_job_valid_i  (bi_job_valid),
      .bi_job_ready_o  (bi_job_ready),
      .bi_job_i        (bi_job),
      .late_job_valid_i(late_job_valid),
      .late_job_ready_o(late_job_ready),
      .late_job_i      (late_job),
      .skip_grant_o    (skip_grant),
      .snp_valid_o     (snp_req_valid),
      .snp_ready_i     (snp_req_ready),
      .snp_o           (snp_req),
      .rsp_next_valid_i(rsp_in_valid_i),
      .rsp_next_i      (rsp_in_flit_i),
      .rsp_ev_valid_i  (rsp_ev_valid),
      .rsp_ev_i        (rsp_ev),
      .rsp_take_o      (rsp_take),
      .dat_hdr_valid_i (dat_hdr_valid),
      .dat_hdr_i       (dat_hdr),
      .dat_take_o      (snp_dat_take),
      .dat_ev_valid_i  (dat_ev_valid),
      .dat_ev_i        (dat_ev),
      .busy_o          (),
      .done_o          (snp_done),
      .data_o          (snp_data),
      .dirty_o         (snp_dirty),
      .fwd_failed_o    (snp_fwd_failed)
  );

  assign dat_accept = trk_dat_accept || snp_dat_take;

  // DATA BUFFER
  logic                  buf_dat_wr_valid;
  logic                  buf_dat_wr_accept;
  logic [    HTID_W-1:0] buf_dat_wr_htid;
  logic [ LINE_BITS-1:0] buf_dat_wr_data;
  logic                  buf_mem_wr_valid;
  logic                  buf_mem_wr_ready;
  logic [    HTID_W-1:0] buf_mem_wr_htid;
  logic [ LINE_BITS-1:0] buf_mem_wr_data;
  logic                  buf_egr_rd_valid;
  logic [    HTID_W-1:0] buf_egr_rd_htid;
  logic                  buf_mem_rd_valid;
  logic                  buf_mem_rd_ready;
  logic [    HTID_W-1:0] buf_mem_rd_htid;
  logic [ LINE_BITS-1:0] buf_rd_data;
  logic                  buf_io_wr_valid;
  logic                  buf_io_wr_ready;
  logic [    HTID_W-1:0] buf_io_wr_htid;
  logic [LINE_BYTES-1:0] buf_io_wr_strb;
  logic [ LINE_BITS-1:0] buf_io_wr_data;
  logic                  buf_io_rd_valid;
  logic                  buf_io_rd_ready;
  logic [    HTID_W-1:0] buf_io_rd_htid;
  logic                  buf_slot_wr_valid;
  logic                  buf_atm_wr_valid;
  logic                  buf_atm_wr_ready;
  logic [    HTID_W-1:0] buf_atm_wr_htid;
  logic [LINE_BYTES-1:0] buf_atm_wr_strb;
  logic [ LINE_BITS-1:0] buf_atm_wr_data;
  logic                  buf_atm_rd_valid;
  logic                  buf_atm_rd_ready;
  logic [    HTID_W-1:0] buf_atm_rd_htid;

  rb_data_buffer u_data_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dat_wr_valid_i (buf_dat_wr_valid),
      .dat_wr_accept_i(buf_dat_wr_accept),
      .dat_wr_htid_i  (buf_dat_wr_htid),
      .dat_wr_data_i  (buf_dat_wr_data),
      .mem_wr_valid_i (buf_mem_wr_valid),
      .mem_wr_ready_o (buf_mem_wr_ready),
      .mem_wr_htid_i  (buf_mem_wr_htid),
      .mem_wr_data_i  (buf_mem_wr_data),
      .io_wr_valid_i  (buf_io_wr_valid),
      .io_wr_ready_o  (buf_io_wr_ready),
      .io_wr_htid_i   (buf_io_wr_htid),
      .io_wr_strb_i   (buf_io_wr_strb),
      .io_wr_data_i   (buf_io_wr_data),
      .atm_wr_valid_i (buf_atm_wr_valid),
      .atm_wr_ready_o (buf_atm_wr_ready),
      .atm_wr_htid_i  (buf_atm_wr_htid),
      .atm_wr_strb_i  (buf_atm_wr_strb),
      .atm_wr_data_i  (buf_atm_wr_data),
      .egr_rd_valid_i (buf_egr_rd_valid),
      .egr_rd_ready_o (),
      .egr_rd_htid_i  (buf_egr_rd_htid),
      .mem_rd_valid_i (buf_mem_rd_valid),
      .mem_rd_ready_o (buf_mem_rd_ready),
      .mem_rd_htid_i  (buf_mem_rd_htid),
      .io_rd_valid_i  (buf_io_rd_valid),
      .io_rd_ready_o  (buf_io_rd_ready),
      .io_rd_htid_i   (buf_io_rd_htid),
      .atm_rd_valid_i (buf_atm_rd_valid),
      .atm_rd_ready_o (buf_atm_rd_ready),
      .atm_rd_htid_i  (buf_atm_rd_htid),
      .rd_data_o      (buf_rd_data)
  );

  // ATOMICS
  rb_atomic u_atomic (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_valid_i     (atm_slot_valid),
      .slot_ready_o     (atm_slot_ready),
      .slot_htid_i      (atm_slot_htid),
      .slot_done_valid_o(atm_slot_done_valid),
      .slot_done_htid_o (atm_slot_done_htid),
      .operand_valid_i  (buf_slot_wr_valid),
      .operand_htid_i   (buf_dat_wr_htid),
      .operand_data_i   (buf_dat_wr_data),
      .run_valid_i      (atm_run_valid),
      .run_ready_o      (atm_run_ready),
      .run_i            (atm_run),
      .line_done_valid_o(atm_line_done_valid),
      .line_done_htid_o (atm_line_done_htid),
      .old_valid_i      (atm_old_valid),
      .old_ready_o      (atm_old_ready),
      .old_htid_i       (atm_old_htid),
      .old_write_i      (atm_old_write),
      .old_done_valid_o (atm_old_done_valid),
      .old_done_htid_o  (atm_old_done_htid),
      .buf_rd_valid_o   (buf_atm_rd_valid),
      .buf_rd_ready_i   (buf_atm_rd_ready),
      .buf_rd_htid_o    (buf_atm_rd_htid),
      .buf_rd_data_i    (buf_rd_data),
      .buf_wr_valid_o   (buf_atm_wr_valid),
      .buf_wr_ready_i   (buf_atm_wr_ready),
      .buf_wr_htid_o    (buf_atm_wr_htid),
      .buf_wr_strb_o    (buf_atm_wr_strb),
      .buf_wr_data_o    (buf_atm_wr_data)
  );

  // MEMORY PORT
  rb_mem_port u_mem_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .mrd_valid_i      (mrd_valid),
      .mrd_ready_o      (mrd_ready),
      .mrd_i            (mrd),
      .mrd_done_valid_o (mrd_done_valid),
      .mrd_done_htid_o  (mrd_done_htid),
      .mrd_done_err_o   (mrd_done_err),
      .mwr_valid_i      (mwr_valid),
      .mwr_ready_o      (mwr_ready),
      .mwr_i            (mwr),
      .mwr_taken_valid_o(mwr_taken_valid),
      .mwr_taken_htid_o (mwr_taken_htid),
      .buf_wr_valid_o   (buf_mem_wr_valid),
      .buf_wr_ready_i   (buf_mem_wr_ready),
      .buf_wr_htid_o    (buf_mem_wr_htid),
      .buf_wr_data_o    (buf_mem_wr_data),
      .buf_rd_valid_o   (buf_mem_rd_valid),
      .buf_rd_ready_i   (buf_mem_rd_ready),
      .buf_rd_htid_o    (buf_mem_rd_htid),
      .buf_rd_data_i    (buf_rd_data),
      .awvalid_o        (mem_awvalid_o),
      .awready_i        (mem_awready_i),
      .awid_o           (mem_awid_o),
      .awaddr_o         (mem_awaddr_o),
      .awlen_o          (mem_awlen_o),
      .awsize_o         (mem_awsize_o),
      .awburst_o        (mem_awburst_o),
      .wvalid_o         (mem_wvalid_o),
      .wready_i         (mem_wready_i),
      .wdata_o          (mem_wdata_o),
      .wstrb_o          (mem_wstrb_o),
      .wlast_o          (mem_wlast_o),
      .bvalid_i         (mem_bvalid_i),
      .bready_o         (mem_bready_o),
      .bid_i            (mem_bid_i),
      .bresp_i          (mem_bresp_i),
      .arvalid_o        (mem_arvalid_o),
      .arready_i        (mem_arready_i),
      .arid_o           (mem_arid_o),
      .araddr_o         (mem_araddr_o),
      .arlen_o          (mem_arlen_o),
      .arsize_o         (mem_arsize_o),
      .arburst_o        (mem_arburst_o),
      .rvalid_i         (mem_rvalid_i),
      .rready_o         (mem_rready_o),
      .rid_i            (mem_rid_i),
      .rdata_i          (mem_rdata_i),
      .rresp_i          (mem_rresp_i),
      .rlast_i          (mem_rlast_i),
      .err_valid_o      (err_valid[3]),
      .err_o            (err[3]),
      .read_err_valid_o (err_valid[8]),
      .read_err_o       (err[8])
  );

  // MESH
  rb_mesh_in u_mesh_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (sweep_done),
      .rsp_valid_i    (rsp_in_valid_i),
      .rsp_flit_i     (rsp_in_flit_i),
      .rsp_lcrd_o     (rsp_in_lcrd_o),
      .dat_valid_i    (dat_in_valid_i),
      .dat_flit_i     (dat_in_flit_i),
      .dat_lcrd_o     (dat_in_lcrd_o),
      .rsp_ev_valid_o (rsp_ev_valid),
      .rsp_ev_o       (rsp_ev),
      .dat_hdr_valid_o(dat_hdr_valid),
      .dat_hdr_o      (dat_hdr),
      .dat_accept_i   (dat_accept),
      .dat_ev_valid_o (dat_ev_valid),
      .dat_ev_o       (dat_ev),
      .buf_wr_valid_o (buf_dat_wr_valid),
      .buf_wr_accept_o(buf_dat_wr_accept),
      .buf_wr_htid_o  (buf_dat_wr_htid),
      .buf_wr_data_o  (buf_dat_wr_data),
      .slot_wr_valid_o(buf_slot_wr_valid),
      .err_valid_o    (err_valid[4]),
      .err_o          (err[4]),
      .unexp_valid_o  (err_valid[7]),
      .unexp_o        (err[7])
  );

  rb_egress u_egress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .snp_req_valid_i (snp_req_valid),
      .snp_req_ready_o (snp_req_ready),
      .snp_req_i       (snp_req),
      .trk_rsp_valid_i (trk_rsp_valid),
      .trk_rsp_ready_o (trk_rsp_ready),
      .trk_rsp_i       (trk_rsp),
      .ing_rsp_valid_i (ing_rsp_valid),
      .ing_rsp_ready_o (ing_rsp_ready),
      .ing_rsp_i       (ing_rsp),
      .trk_dat_valid_i (trk_dat_valid),
      .trk_dat_ready_o (trk_dat_ready),
      .trk_dat_i       (trk_dat),
      .dat_sent_valid_o(dat_sent_valid),
      .dat_sent_htid_o (dat_sent_htid),
      .buf_rd_valid_o  (buf_egr_rd_valid),
      .buf_rd_htid_o   (buf_egr_rd_htid),
      .buf_rd_data_i   (buf_rd_data),
      .snp_valid_o     (snp_valid_o),
      .snp_flit_o      (snp_flit_o),
      .snp_lcrd_i      (snp_lcrd_i),
      .rsp_valid_o     (rsp_out_valid_o),
      .rsp_flit_o      (rsp_out_flit_o),
      .rsp_lcrd_i      (rsp_out_lcrd_i),
      .dat_valid_o     (dat_out_valid_o),
      .dat_flit_o      (dat_out_flit_o),
      .dat_lcrd_i      (dat_out_lcrd_i),
      .err_valid_o     (err_valid[5]),
      .err_o           (err[5])
  );

  // I/O SLAVES
  rb_io_ports u_io_ports (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .open_i          (sweep_done),
      .awvalid_i       (io_awvalid_i),
      .awready_o       (io_awready_o),
      .awid_i          (io_awid_i),
      .awaddr_i        (io_awaddr_i),
      .awlen_i         (io_awlen_i),
      .awsize_i        (io_awsize_i),
      .awburst_i       (io_awburst_i),
      .awlock_i        (io_awlock_i),
      .awuser_i        (io_awuser_i),
      .wvalid_i        (io_wvalid_i),
      .wready_o        (io_wready_o),
      .wdata_i         (io_wdata_i),
      .wstrb_i         (io_wstrb_i),
      .wlast_i         (io_wlast_i),
      .bvalid_o        (io_bvalid_o),
      .bready_i        (io_bready_i),
      .bid_o           (io_bid_o),
      .bresp_o         (io_bresp_o),
      .arvalid_i       (io_arvalid_i),
      .arready_o       (io_arready_o),
      .arid_i          (io_arid_i),
      .araddr_i        (io_araddr_i),
      .arlen_i         (io_arlen_i),
      .arsize_i        (io_arsize_i),
      .arburst_i       (io_arburst_i),
      .arlock_i        (io_arlock_i),
      .rvalid_o        (io_rvalid_o),
      .rready_i        (io_rready_i),
      .rid_o           (io_rid_o),
      .rdata_o         (io_rdata_o),
      .rresp_o         (io_rresp_o),
      .rlast_o         (io_rlast_o),
      .req_valid_o     (io_req_valid),
      .req_next_o      (io_req_next),
      .req_o           (io_req),
      .req_ready_i     (io_req_ready),
      .cmd_valid_i     (io_cmd_valid),
      .cmd_ready_o     (io_cmd_ready),
      .cmd_i           (io_cmd),
      .wdone_valid_i   (io_wdone_valid),
      .wdone_port_i    (io_wdone_port),
      .wdone_slot_i    (io_wdone_slot),
      .buf_wr_valid_o  (buf_io_wr_valid),
      .buf_wr_ready_i  (buf_io_wr_ready),
      .buf_wr_htid_o   (buf_io_wr_htid),
      .buf_wr_strb_o   (buf_io_wr_strb),
      .buf_wr_data_o   (buf_io_wr_data),
      .buf_rd_valid_o  (buf_io_rd_valid),
      .buf_rd_ready_i  (buf_io_rd_ready),
      .buf_rd_htid_o   (buf_io_rd_htid),
      .buf_rd_data_i   (buf_rd_data),
      .landed_valid_o  (io_landed_valid),
      .landed_htid_o   (io_landed_htid),
      .landed_strb_o   (io_landed_strb),
      .read_out_valid_o(io_read_out_valid),
      .read_out_htid_o (io_read_out_htid),
      .err_valid_o     (err_valid[10+:IO_PORTS]),
      .err_o           (err[10+:IO_PORTS])
  );

  // ENTRIES IN USE PER PARTITION
  // The wait-cycle counters add these every cycle: an entry is counted from its
  // allocation until its request owns a tracker.
  localparam int OCCUPANCY_W = $clog2(REQ_ENTRIES + 1);

  logic [PARTITIONS-1:0][OCCUPANCY_W-1:0] occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        occupancy_q[p] <= occupancy_q[p]
                          + OCCUPANCY_W'(alloc_valid && alloc_part == PART_W'(p))
                          - OCCUPANCY_W'(release_valid && release_part == PART_W'(p));
      end
    end
  end

  `RB_ASSERT_IMPL(ReleaseOfCountedEntry, release_valid, occupancy_q[release_part] != '0)

`ifndef SYNTHESIS
  // OWNER VIEW CHECK
  // Only an entry that joined the view or changed its line this cycle is
  // compared with the others, so the check stays linear in HTIDS. Pairs that
  // did not change were checked when the later of the two joined.
  logic [HTIDS-1:0]             owner_valid_q;
  logic [HTIDS-1:0][LINE_W-1:0] owner_line_q;
  logic                         owner_view_exclusive;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
    end else begin
      owner_valid_q <= owner_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    owner_line_q <= owner_line;
  end

  always_comb begin
    owner_view_exclusive = 1'b1;
    for (int h = 0; h < HTIDS; h++) begin
      if (owner_valid[h] && !(owner_valid_q[h] && owner_line_q[h] == owner_line[h])) begin
        for (int g = 0; g < HTIDS; g++) begin
          if (g != h && owner_valid[g] && owner_line[g] == owner_line[h]) begin
            owner_view_exclusive = 1'b0;
          end
        end
      end
    end
  end

  `RB_ASSERT(OwnerViewExclusive, owner_view_exclusive)
`endif

  // REGISTER BLOCK
  rb_regs #(
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slice_id_i            (slice_id_i),
      .sweep_done_i          (sweep_done),
      .apb_psel_i            (apb_psel_i),
      .apb_penable_i         (apb_penable_i),
      .apb_pwrite_i          (apb_pwrite_i),
      .apb_paddr_i           (apb_paddr_i),
      .apb_pwdata_i          (apb_pwdata_i),
      .apb_prdata_o          (apb_prdata_o),
      .apb_pready_o          (apb_pready_o),
      .apb_pslverr_o         (apb_pslverr_o),
      .err_valid_i           (err_valid),
      .err_i                 (err),
      .irq_o                 (irq_o),
      .ecc_inject_valid_o    (ecc_inject_valid),
      .ecc_inject_set_o      (ecc_inject_set),
      .ecc_inject_way_o      (ecc_inject_way),
      .ecc_inject_mask_o     (ecc_inject_mask),
      .ecc_inject_done_i     (ecc_inject_done),
      .scrub_enable_o        (scrub_enable),
      .scrub_interval_o      (scrub_interval),
      .scrub_interval_write_o(scrub_interval_write),
      .scrub_set_i           (scrub_set),
      .scrub_passes_i        (scrub_passes),
      .part_weight_o         (part_weight),
      .part_cap_o            (part_cap_reg),
      .agent_part_o          (agent_part),
      .io_part_o             (io_part),
      .stash_cross_o         (stash_cross),
      .stash_placed_valid_i  (stash_placed_valid),
      .stash_declined_valid_i(stash_declined_valid),
      .stash_answer_part_i   (stash_answer_part),
      .stash_dropped_valid_i (stash_dropped_valid),
      .stash_dropped_part_i  (stash_dropped_part),
      .done_valid_i          (done_valid),
      .done_partition_i      (done_partition),
      .part_occupancy_i      (occupancy_q),
      .bw_ctrl_o             (bw_ctrl),
      .bw_reads_i            (bw_reads),
      .bw_writes_i           (bw_writes),
      .bw_throttled_i        (bw_throttled)
  );

  // BANDWIDTH REGULATORS
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) bw_enabled[p] = bw_ctrl[p].enable;
  end

  rb_regulator u_regulator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (bw_ctrl),
      .rd_line_i      (bw_rd_line),
      .wr_lines_i     (bw_wr_lines),
      .bi_write_i     (bw_bi_charge),
      .bi_write_part_i(bw_bi_charge_part),
      .waiting_i      (bw_waiting),
      .open_o         (bw_open),
      .wait_o         (bw_wait),
      .reads_o        (bw_reads),
      .writes_o       (bw_writes),
      .throttled_o    (bw_throttled)
  );

endmodule
