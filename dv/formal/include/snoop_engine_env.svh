  import rb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic         [SLICE_W-1:0] slice_id_i,
    input logic                       job_valid_i,
    input rb_snp_job_t                job_i,
    input logic                       bi_job_valid_i,
    input rb_snp_job_t                bi_job_i,
    input logic                       late_job_valid_i,
    input rb_snp_job_t                late_job_i,
    input logic                       snp_ready_i,
    input logic                       rsp_next_valid_i,
    input rb_rsp_flit_t               rsp_next_i,
    input logic                       dat_hdr_valid_i,
    input rb_dat_hdr_t                dat_hdr_i,
    input logic                       dat_ev_valid_i,
    input rb_dat_hdr_t                dat_ev_i
);

  logic                     rsp_ev_valid;
  rb_rsp_flit_t             rsp_ev;
  logic                     bi_job_ready;
  logic                     late_job_ready;
  logic                     snp_valid;
  rb_snp_flit_t             snp;
  logic                     rsp_take;
  logic                     dat_take;
  logic         [HTIDS-1:0] busy;
  logic         [HTIDS-1:0] done;
  logic         [HTIDS-1:0] data;
  logic         [HTIDS-1:0] dirty;
  logic         [HTIDS-1:0] fwd_failed;

  rb_snoop_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .bi_job_valid_i  (bi_job_valid_i),
      .bi_job_ready_o  (bi_job_ready),
      .bi_job_i        (bi_job_i),
      .late_job_valid_i(late_job_valid_i),
      .late_job_ready_o(late_job_ready),
      .late_job_i      (late_job_i),
      .snp_valid_o     (snp_valid),
      .snp_ready_i     (snp_ready_i),
      .snp_o           (snp),
      .rsp_next_valid_i(rsp_next_valid_i),
      .rsp_next_i      (rsp_next_i),
      .rsp_ev_valid_i  (rsp_ev_valid),
      .rsp_ev_i        (rsp_ev),
      .rsp_take_o      (rsp_take),
      .dat_hdr_valid_i (dat_hdr_valid_i),
      .dat_hdr_i       (dat_hdr_i),
      .dat_take_o      (dat_take),
      .dat_ev_valid_i  (dat_ev_valid_i),
      .dat_ev_i        (dat_ev_i),
      .busy_o          (busy),
      .done_o          (done),
      .data_o          (data),
      .dirty_o         (dirty),
      .fwd_failed_o    (fwd_failed)
  );

  function automatic logic is_forward(rb_snp_op_e op);
    return (op == SNP_SHARED_FWD) || (op == SNP_UNIQUE_FWD);
  endfunction

  function automatic logic is_offer(rb_snp_op_e op);
    return (op == SNP_STASH_SHARED) || (op == SNP_STASH_UNIQUE);
  endfunction

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // RSP EVENT
  // Registered from the next flit, as the mesh input does it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ev_valid <= 1'b0;
    end else begin
      rsp_ev_valid <= rsp_next_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_next_valid_i) rsp_ev <= rsp_next_i;
  end

  // JOB INTAKE
  logic        bi_accept;
  logic        late_accept;
  logic        job_accept;
  rb_snp_job_t job;

  assign bi_accept   = bi_job_valid_i && bi_job_ready;
  assign late_accept = late_job_valid_i && late_job_ready;
  assign job_accept  = job_valid_i || bi_accept || late_accept;
  assign job         = job_valid_i ? job_i : late_accept ? late_job_i : bi_job_i;

  // A late job waits with its payload until it is taken, and names one target
  // of a tracker: an offer, or a forward whose CompAck comes from T.
  logic        late_held_q;
  rb_snp_job_t late_held_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_held_q <= 1'b0;
    end else begin
      late_held_q <= late_job_valid_i && !late_job_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    late_held_job_q <= late_job_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (late_held_q) assume (late_job_valid_i && late_job_i == late_held_job_q);
      if (late_job_valid_i) begin
        assume (32'(late_job_i.htid) < TRACKERS);
        assume ($countones(late_job_i.targets) == 1 && !late_job_i.data_valid);
        assume (late_job_i.op inside {SNP_STASH_SHARED, SNP_STASH_UNIQUE, SNP_SHARED_FWD});
      end
    end
  end

  // Cycles that a BI or late job waits while the engine runs and no tracker
  // job comes, saturating at three
  logic       free_cycle;
  logic [1:0] bi_wait_q;
  logic [1:0] late_wait_q;

  assign free_cycle = !job_valid_i && u_engine.running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_wait_q   <= '0;
      late_wait_q <= '0;
    end else begin
      if (!bi_job_valid_i || bi_accept) bi_wait_q <= '0;
      else if (free_cycle && bi_wait_q != 2'd3) bi_wait_q <= bi_wait_q + 2'd1;
      if (!late_job_valid_i || late_accept) late_wait_q <= '0;
      else if (free_cycle && late_wait_q != 2'd3) late_wait_q <= late_wait_q + 2'd1;
    end
  end

