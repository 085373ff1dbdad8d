// Tracker requests to the shared units, one round-robin scheduler per resource.
module rb_trk_resources
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // per-tracker requests
    input logic [TRACKERS-1:0] mrd_req_i,
    input rb_mem_rd_t [TRACKERS-1:0] mrd_i,
    input logic [TRACKERS-1:0] mrd_charge_only_i,  // pays an Atomic's write and reads nothing
    input logic [TRACKERS-1:0] mrd_pays_write_i,  // an Atomic's pick, which pays its write too
    input logic [TRACKERS-1:0] mwr_req_i,
    input rb_mem_wr_t [TRACKERS-1:0] mwr_i,
    input logic [TRACKERS-1:0] mwr_paid_i,  // paid at the read scheduler, so ungated
    input logic [TRACKERS-1:0] mwr_masked_i,  // strobes come from the landed mask
    input logic [TRACKERS-1:0] io_cmd_req_i,
    input rb_io_cmd_t [TRACKERS-1:0] io_cmd_i,
    input logic [TRACKERS-1:0] rsp_req_i,
    input rb_rsp_flit_t [TRACKERS-1:0] rsp_i,
    input logic [TRACKERS-1:0] dat_req_i,
    input rb_dat_hdr_t [TRACKERS-1:0] dat_i,
    input logic [TRACKERS-1:0] handoff_req_i,
    input logic [TRACKERS-1:0] free_req_i,
    input logic [TRACKERS-1:0][SET_W-1:0] set_i,
    input logic [TRACKERS-1:0] done_req_i,
    input logic [TRACKERS-1:0][PART_W-1:0] partition_i,  // live record, for the regulators
    input logic [TRACKERS-1:0][PART_W-1:0] done_partition_i,  // held from the finish
    input logic [TRACKERS-1:0] slot_req_i,
    input logic [TRACKERS-1:0] run_req_i,
    input rb_atomic_run_t [TRACKERS-1:0] run_i,
    input logic [TRACKERS-1:0] old_req_i,
    input logic [TRACKERS-1:0] old_write_i,
    input logic [TRACKERS-1:0] io_write_i,
    input logic [TRACKERS-1:0] late_job_req_i,
    input rb_snp_job_t [TRACKERS-1:0] late_job_i,
    input logic [TRACKERS-1:0] decline_req_i,
    input logic [TRACKERS-1:0] wdone_req_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_req_t [TRACKERS-1:0] req_i,  // record bus, only the I/O port and slot read
    /* verilator lint_on UNUSEDSIGNAL */

    // commits, with the owner's HTID
    input logic commit_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, only the plan and request read
    /* verilator lint_on UNUSEDSIGNAL */

    // grants, one cycle after each pick
    output logic [TRACKERS-1:0] mrd_grant_o,
    output logic [TRACKERS-1:0] mwr_grant_o,
    output logic [TRACKERS-1:0] io_cmd_grant_o,
    output logic [TRACKERS-1:0] rsp_grant_o,
    output logic [TRACKERS-1:0] dat_grant_o,
    output logic [TRACKERS-1:0] handoff_grant_o,
    output logic [TRACKERS-1:0] free_grant_o,
    output logic [TRACKERS-1:0] done_grant_o,
    output logic [TRACKERS-1:0] slot_grant_o,
    output logic [TRACKERS-1:0] run_grant_o,
    output logic [TRACKERS-1:0] old_grant_o,
    output logic [TRACKERS-1:0] late_job_grant_o,
    output logic [TRACKERS-1:0] decline_grant_o,
    output logic [TRACKERS-1:0] wdone_grant_o,

    // bandwidth regulators
    input  logic [PARTITIONS-1:0]      bw_open_i,
    input  logic [PARTITIONS-1:0]      bw_enabled_i,
    output logic [PARTITIONS-1:0]      bw_waiting_o,
    output logic [PARTITIONS-1:0]      bw_rd_line_o,
    output logic [PARTITIONS-1:0][1:0] bw_wr_lines_o,

    // back-invalidation engine
    input  logic                    bi_mwr_valid_i,
    output logic                    bi_mwr_ready_o,
    input  rb_mem_wr_t              bi_mwr_i,
    input  logic                    bi_handoff_valid_i,
    output logic                    bi_handoff_ready_o,
    input  logic       [HTID_W-1:0] bi_handoff_htid_i,

    // snoop engine
    output logic snp_job_valid_o,
    output rb_snp_job_t snp_job_o,
    output logic late_job_valid_o,
    output rb_snp_job_t late_job_o,
    input logic late_job_ready_i,

    // memory port
    output logic mrd_valid_o,
    output rb_mem_rd_t mrd_o,
    input logic mrd_ready_i,
    output logic mwr_valid_o,
    output rb_mem_wr_t mwr_o,
    input logic mwr_ready_i,
    input logic mwr_taken_valid_i,
    input logic [HTID_W-1:0] mwr_taken_htid_i,

    // egress
    output logic rsp_valid_o,
    output rb_rsp_flit_t rsp_o,
    input logic rsp_ready_i,
    output logic dat_valid_o,
    output rb_dat_hdr_t dat_o,
    input logic dat_ready_i,

    // I/O ports
    output logic io_cmd_valid_o,
    output rb_io_cmd_t io_cmd_o,
    input logic io_cmd_ready_i,
    input logic io_landed_valid_i,
    input logic [HTID_W-1:0] io_landed_htid_i,
    input logic [LINE_BYTES-1:0] io_landed_strb_i,
    output logic io_wdone_valid_o,
    output logic [IO_W-1:0] io_wdone_port_o,
    output logic [TXN_W-1:0] io_wdone_slot_o,

    // replay queue and pool
    input logic park_retry_valid_i,
    output logic park_retry_ready_o,
    input logic [HTID_W-1:0] park_retry_htid_i,
    output logic retry_valid_o,
    output logic [HTID_W-1:0] retry_htid_o,
    output logic retry_decline_o,
    input logic retry_ready_i,
    output logic handoff_valid_o,
    output logic [HTID_W-1:0] handoff_htid_o,
    input logic handoff_ready_i,
    output logic free_valid_o,
    output logic [HTID_W+SET_W-1:0] free_o,  // {htid, set}
    output logic done_valid_o,
    output logic [PART_W-1:0] done_partition_o,

    // atomic unit
    output logic atm_slot_valid_o,
    output logic [HTID_W-1:0] atm_slot_htid_o,
    input logic atm_slot_ready_i,
    output logic atm_run_valid_o,
    output rb_atomic_run_t atm_run_o,
    input logic atm_run_ready_i,
    output logic atm_old_valid_o,
    output logic [HTID_W-1:0] atm_old_htid_o,
    output logic atm_old_write_o,
    input logic atm_old_ready_i
);

  localparam int MRD_W = $bits(rb_mem_rd_t);
  localparam int MWR_W = $bits(rb_mem_wr_t);
  localparam int RSP_W = $bits(rb_rsp_flit_t);
  localparam int DAT_W = $bits(rb_dat_hdr_t);
  localparam int IO_CMD_W = $bits(rb_io_cmd_t);
  localparam int FREE_W = HTID_W + SET_W;
  localparam int RUN_W = $bits(rb_atomic_run_t);
  localparam int OLD_W = HTID_W + 1;
  localparam int JOB_W = $bits(rb_snp_job_t);
  localparam int WDONE_W = IO_W + TXN_W;

  function automatic logic in_trackers(logic [HTID_W-1:0] htid);
    return htid < HTID_W'(TRACKERS);
  endfunction

  // Callers check the range first, so the top bit of an HTID is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRACKER_W-1:0] slot_of(logic [HTID_W-1:0] htid);
    return htid[TRACKER_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PAYLOADS
  logic [TRACKERS-1:0][MWR_W:0] mwr_data;  // masked flag above the request
  logic [TRACKERS-1:0][HTID_W-1:0] htid_data;
  logic [TRACKERS-1:0][FREE_W-1:0] free_data;
  logic [TRACKERS-1:0][OLD_W-1:0] old_data;
  logic [TRACKERS-1:0][WDONE_W-1:0] wdone_data;
  logic [TRACKERS-1:0] io_request;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      mwr_data[t]   = {mwr_masked_i[t], mwr_i[t]};
      htid_data[t]  = HTID_W'(t);
      free_data[t]  = {HTID_W'(t), set_i[t]};
      old_data[t]   = {HTID_W'(t), old_write_i[t]};
      wdone_data[t] = {req_i[t].src[IO_W-1:0], req_i[t].txn_id};
      io_request[t] = req_i[t].io;
    end
  end

  // SNOOP JOBS
  // A job leaves with the START commit whose plan snoops, so it needs no scheduler and no tracker
  // keeps a target vector.
  assign snp_job_valid_o = commit_start_i && commit_i.plan.snp_op != SNP_NONE;

  always_comb begin
    snp_job_o            = '0;
    snp_job_o.htid       = commit_i.htid;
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

  // Offers and stash forwards go once the tracker's previous job is done, so they queue here.
  rb_trk_sched #(
      .N(TRACKERS),
      .W(JOB_W)
  ) u_late_job_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (late_job_req_i),
      .data_i (late_job_i),
      .grant_o(late_job_grant_o),
      .valid_o(late_job_valid_o),
      .data_o (late_job_o),
      .ready_i(late_job_ready_i)
  );

  // REGULATOR GATES
  logic [  TRACKERS-1:0]               gate_open;
  logic [  TRACKERS-1:0]               paced;  // the partition's regulator is enabled
  logic [PARTITIONS-1:0][TRACKERS-1:0] member;
  logic [  TRACKERS-1:0]               mrd_gated;
  logic [  TRACKERS-1:0]               mwr_gated;
  logic [  TRACKERS-1:0]               mrd_held;
  logic [  TRACKERS-1:0]               mwr_held;
  logic [  TRACKERS-1:0]               rd_waited_d;
  logic [  TRACKERS-1:0]               rd_waited_q;
  logic [  TRACKERS-1:0]               wr_waited_d;
  logic [  TRACKERS-1:0]               wr_waited_q;

  // The gates arrive late, so each is ANDed with the early membership decode rather than
  // passing through a select tree.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      gate_open[t] = 1'b0;
      paced[t]     = 1'b0;
      for (int p = 0; p < PARTITIONS; p++) begin
        member[p][t] = partition_i[t] == PART_W'(p);
        gate_open[t] |= bw_open_i[p] && member[p][t];
        paced[t] |= bw_enabled_i[p] && member[p][t];
      end
    end
  end

  assign mrd_gated = mrd_req_i & gate_open;
  assign mwr_gated = mwr_req_i & (gate_open | mwr_paid_i);

  // A request in its grant cycle is past the gate, whatever the gate does now.
  assign mrd_held = paced & mrd_req_i & ~mrd_gated & ~mrd_grant_o;
  assign mwr_held = paced & mwr_req_i & ~mwr_gated & ~mwr_grant_o;

  // WAITED BITS
  // A bit stays set through the grant, so a tracker that the gate let through but the scheduler
  // has not yet picked still counts as waiting.
  assign rd_waited_d = paced & (mrd_held | (rd_waited_q & ~mrd_grant_o));
  assign wr_waited_d = paced & (mwr_held | (wr_waited_q & ~mwr_grant_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_waited_q <= '0;
      wr_waited_q <= '0;
    end else begin
      rd_waited_q <= rd_waited_d;
      wr_waited_q <= wr_waited_d;
    end
  end

  // The hold of this cycle counts too, so the wait flag that the regulator registers from these
  // is set in the cycle after the first hold.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      bw_waiting_o[p] = |((rd_waited_q | wr_waited_q | mrd_held | mwr_held) & member[p]);
    end
  end

  // CHARGES
  // The grants are registered and one-hot, so each term is one line at most.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      bw_rd_line_o[p] = |(mrd_grant_o & member[p] & ~mrd_charge_only_i);
      bw_wr_lines_o[p] = 2'(|(mrd_grant_o & member[p] & mrd_pays_write_i))
                       + 2'(|(mwr_grant_o & member[p] & ~mwr_paid_i));
    end
  end

  // MEMORY READS
  // A charge-only pick leaves the queue without reaching the memory port.
  logic       [TRACKERS-1:0][MRD_W:0] mrd_data;  // charge-only flag above the request
  logic                               mrd_sched_valid;
  logic                               mrd_sched_charge_only;
  rb_mem_rd_t                         mrd_sched;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) mrd_data[t] = {mrd_charge_only_i[t], mrd_i[t]};
  end

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (MRD_W + 1),
      .BYPASS(1'b1),
      .GATED (1'b1)
  ) u_mrd_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mrd_gated),
      .data_i (mrd_data),
      .grant_o(mrd_grant_o),
      .valid_o(mrd_sched_valid),
      .data_o ({mrd_sched_charge_only, mrd_sched}),
      .ready_i(mrd_ready_i || mrd_sched_charge_only)
  );

  assign mrd_valid_o = mrd_sched_valid && !mrd_sched_charge_only;
  assign mrd_o       = mrd_sched;

  // MEMORY WRITES
  logic       mwr_sched_valid;
  logic       mwr_sched_ready;
  rb_mem_wr_t mwr_sched;
  logic       mwr_sched_masked;
  logic       trk_mwr_valid;
  logic       trk_mwr_ready;
  rb_mem_wr_t trk_mwr;

  rb_trk_sched #(
      .N    (TRACKERS),
      .W    (MWR_W + 1),
      .GATED(1'b1)
  ) u_mwr_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mwr_gated),
      .data_i (mwr_data),
      .grant_o(mwr_grant_o),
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

  // The engine's writes take turns with the trackers' after the mask stage.
  rb_stream_merge #(
      .W(MWR_W)
  ) u_mwr_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(trk_mwr_valid),
      .a_ready_o(trk_mwr_ready),
      .a_data_i (trk_mwr),
      .b_valid_i(bi_mwr_valid_i),
      .b_ready_o(bi_mwr_ready_o),
      .b_data_i (bi_mwr_i),
      .valid_o  (mwr_valid_o),
      .ready_i  (mwr_ready_i),
      .data_o   (mwr_o)
  );

  // I/O COMMANDS AND WRITE DONE
  rb_trk_sched #(
      .N(TRACKERS),
      .W(IO_CMD_W)
  ) u_io_cmd_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (io_cmd_req_i),
      .data_i (io_cmd_i),
      .grant_o(io_cmd_grant_o),
      .valid_o(io_cmd_valid_o),
      .data_o (io_cmd_o),
      .ready_i(io_cmd_ready_i)
  );

  // WRITE DONE
  logic               taken_wdone;
  logic               stash_wdone_valid;
  logic [WDONE_W-1:0] stash_wdone;

  // Memory port takes go first because they cannot wait. The port's write queue bounds a run
  // of takes, which keeps a stash's done from starving.
  rb_trk_sched #(
      .N(TRACKERS),
      .W(WDONE_W)
  ) u_wdone_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wdone_req_i),
      .data_i (wdone_data),
      .grant_o(wdone_grant_o),
      .valid_o(stash_wdone_valid),
      .data_o (stash_wdone),
      .ready_i(!taken_wdone)
  );

  assign taken_wdone = mwr_taken_valid_i && in_trackers(
      mwr_taken_htid_i
  ) && io_write_i[slot_of(
      mwr_taken_htid_i
  )];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_wdone_valid_o <= 1'b0;
      io_wdone_port_o  <= '0;
      io_wdone_slot_o  <= '0;
    end else begin
      io_wdone_valid_o <= taken_wdone || stash_wdone_valid;
      if (taken_wdone) begin
        io_wdone_port_o <= req_i[slot_of(mwr_taken_htid_i)].src[IO_W-1:0];
        io_wdone_slot_o <= req_i[slot_of(mwr_taken_htid_i)].txn_id;
      end else begin
        {io_wdone_port_o, io_wdone_slot_o} <= stash_wdone;
      end
    end
  end

  // EGRESS
  rb_trk_sched #(
      .N(TRACKERS),
      .W(RSP_W)
  ) u_rsp_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rsp_req_i),
      .data_i (rsp_i),
      .grant_o(rsp_grant_o),
      .valid_o(rsp_valid_o),
      .data_o (rsp_o),
      .ready_i(rsp_ready_i)
  );

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (DAT_W),
      .BYPASS(1'b1)
  ) u_dat_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (dat_req_i),
      .data_i (dat_i),
      .grant_o(dat_grant_o),
      .valid_o(dat_valid_o),
      .data_o (dat_o),
      .ready_i(dat_ready_i)
  );

  // RETRIES AND DECLINE REPLAYS
  // Both replay a tracker by its HTID through one port, taking turns when both wait.
  logic              decline_valid;
  logic              decline_ready;
  logic [HTID_W-1:0] decline_htid;

  rb_trk_sched #(
      .N(TRACKERS),
      .W(HTID_W)
  ) u_decline_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (decline_req_i),
      .data_i (htid_data),
      .grant_o(decline_grant_o),
      .valid_o(decline_valid),
      .data_o (decline_htid),
      .ready_i(decline_ready)
  );

  rb_stream_merge #(
      .W(HTID_W + 1)
  ) u_retry_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(park_retry_valid_i),
      .a_ready_o(park_retry_ready_o),
      .a_data_i ({1'b0, park_retry_htid_i}),
      .b_valid_i(decline_valid),
      .b_ready_o(decline_ready),
      .b_data_i ({1'b1, decline_htid}),
      .valid_o  (retry_valid_o),
      .ready_i  (retry_ready_i),
      .data_o   ({retry_decline_o, retry_htid_o})
  );

  // HANDOFF, FREE AND DONE
  logic              trk_handoff_valid;
  logic              trk_handoff_ready;
  logic [HTID_W-1:0] trk_handoff_htid;

  rb_trk_sched #(
      .N(TRACKERS),
      .W(HTID_W)
  ) u_handoff_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (handoff_req_i),
      .data_i (htid_data),
      .grant_o(handoff_grant_o),
      .valid_o(trk_handoff_valid),
      .data_o (trk_handoff_htid),
      .ready_i(trk_handoff_ready)
  );

  rb_stream_merge #(
      .W(HTID_W)
  ) u_handoff_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(trk_handoff_valid),
      .a_ready_o(trk_handoff_ready),
      .a_data_i (trk_handoff_htid),
      .b_valid_i(bi_handoff_valid_i),
      .b_ready_o(bi_handoff_ready_o),
      .b_data_i (bi_handoff_htid_i),
      .valid_o  (handoff_valid_o),
      .ready_i  (handoff_ready_i),
      .data_o   (handoff_htid_o)
  );

  rb_trk_sched #(
      .N     (TRACKERS),
      .W     (FREE_W),
      .BYPASS(1'b1)
  ) u_free_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (free_req_i),
      .data_i (free_data),
      .grant_o(free_grant_o),
      .valid_o(free_valid_o),
      .data_o (free_o),
      .ready_i(1'b1)
  );

  rb_trk_sched #(
      .N(TRACKERS),
      .W(PART_W)
  ) u_done_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (done_req_i),
      .data_i (done_partition_i),
      .grant_o(done_grant_o),
      .valid_o(done_valid_o),
      .data_o (done_partition_o),
      .ready_i(1'b1)
  );

  // ATOMIC UNIT
  // A slot grant only queues the reservation. The tracker sends its DataPull after the atomic
  // unit reports the slot taken.
  rb_trk_sched #(
      .N(TRACKERS),
      .W(HTID_W)
  ) u_slot_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (slot_req_i),
      .data_i (htid_data),
      .grant_o(slot_grant_o),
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
      .req_i  (run_req_i),
      .data_i (run_i),
      .grant_o(run_grant_o),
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
      .req_i  (old_req_i),
      .data_i (old_data),
      .grant_o(old_grant_o),
      .valid_o(atm_old_valid_o),
      .data_o ({atm_old_htid_o, atm_old_write_o}),
      .ready_i(atm_old_ready_i)
  );

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(
      a_snoop_plan_txn, snp_job_valid_o,
      commit_i.plan.txn inside {TXN_READ, TXN_READ_UNIQUE, TXN_UPGRADE, TXN_ATOMIC, TXN_IO_READ, TXN_IO_WRITE, TXN_STASH})
  `RB_ASSERT_IMPL(a_snoop_has_targets, snp_job_valid_o, commit_i.plan.snp_targets != '0)
  `RB_ASSERT_IMPL(a_forward_one_target,
                  snp_job_valid_o && snp_job_o.op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}, $onehot
                  (commit_i.plan.snp_targets) && !commit_i.plan.snp_data_valid)
  // An Atomic or StashOnceUnique also snoops its own requester, to collect a dirty copy.
  `RB_ASSERT_IMPL(
      a_snoop_not_requester,
      snp_job_valid_o && !commit_i.req.io && !(commit_i.plan.txn inside {TXN_ATOMIC, TXN_STASH}),
      !commit_i.plan.snp_targets[commit_i.req.src])

  // A requester holds its request until the grant arrives.
  `RB_ASSERT(a_mrd_grant_requested, (mrd_grant_o & ~mrd_req_i) == '0)
  `RB_ASSERT(a_mwr_grant_requested, (mwr_grant_o & ~mwr_req_i) == '0)
  `RB_ASSERT(a_io_cmd_grant_requested, (io_cmd_grant_o & ~io_cmd_req_i) == '0)
  `RB_ASSERT(a_rsp_grant_requested, (rsp_grant_o & ~rsp_req_i) == '0)
  `RB_ASSERT(a_dat_grant_requested, (dat_grant_o & ~dat_req_i) == '0)
  `RB_ASSERT(a_handoff_grant_requested, (handoff_grant_o & ~handoff_req_i) == '0)
  `RB_ASSERT(a_free_grant_requested, (free_grant_o & ~free_req_i) == '0)
  `RB_ASSERT(a_done_grant_requested, (done_grant_o & ~done_req_i) == '0)
  `RB_ASSERT(a_slot_grant_requested, (slot_grant_o & ~slot_req_i) == '0)
  `RB_ASSERT(a_run_grant_requested, (run_grant_o & ~run_req_i) == '0)
  `RB_ASSERT(a_old_grant_requested, (old_grant_o & ~old_req_i) == '0)
  `RB_ASSERT(a_late_job_grant_requested, (late_job_grant_o & ~late_job_req_i) == '0)
  `RB_ASSERT(a_decline_grant_requested, (decline_grant_o & ~decline_req_i) == '0)
  `RB_ASSERT(a_wdone_grant_requested, (wdone_grant_o & ~wdone_req_i) == '0)
  `RB_ASSERT(a_stash_wdone_io, (wdone_req_i & ~io_request) == '0)

  // The memory schedulers see gated requests, so their requests are checked here.
  `RB_ASSERT_NEXT(a_mrd_request_held, 1'b1, ($past(mrd_req_i & ~mrd_grant_o) & ~mrd_req_i) == '0)
  `RB_ASSERT_NEXT(a_mwr_request_held, 1'b1, ($past(mwr_req_i & ~mwr_grant_o) & ~mwr_req_i) == '0)
  `RB_ASSERT_NEXT(a_mrd_request_cleared, 1'b1, (mrd_req_i & $past(mrd_grant_o)) == '0)
  `RB_ASSERT_NEXT(a_mwr_request_cleared, 1'b1, (mwr_req_i & $past(mwr_grant_o)) == '0)
  `RB_ASSERT(a_charge_only_pays_write, (mrd_req_i & mrd_charge_only_i & ~mrd_pays_write_i) == '0)

  // REGULATOR CHECKS
  // A charge-only grant must never become a memory read. Each tracker's last read grant is kept
  // here to check the reads that leave the queue.
`ifndef SYNTHESIS
  logic [ TRACKERS-1:0] charge_pick_q;
  logic [TRACKER_W-1:0] read_slot;
  logic                 read_charge_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_pick_q <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (mrd_grant_o[t]) charge_pick_q[t] <= mrd_charge_only_i[t];
      end
    end
  end

  assign read_slot = slot_of(mrd_o.htid);
  assign read_charge_only = mrd_grant_o[read_slot] ? mrd_charge_only_i[read_slot] :
      charge_pick_q[read_slot];

  `RB_ASSERT_IMPL(a_no_read_for_charge_only, mrd_valid_o, in_trackers(mrd_o.htid
                  ) && !read_charge_only)
`endif

  `RB_ASSERT_IMPL(a_mwr_taken_in_range, mwr_taken_valid_i, is_htid(mwr_taken_htid_i))
  `RB_ASSERT_KNOWN(a_outputs_known, {free_valid_o, done_valid_o, io_wdone_valid_o,
                                     late_job_valid_o, retry_valid_o})
  `RB_ASSERT_KNOWN(a_regulator_outputs_known, {bw_waiting_o, bw_rd_line_o, bw_wr_lines_o})

endmodule
