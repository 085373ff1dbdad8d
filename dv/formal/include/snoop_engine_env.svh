  import rb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic         [SLICE_W-1:0] slice_id_i,
    input logic                       job_valid_i,
    input rb_snp_job_t                job_i,
    input logic                       bi_job_valid_i,
    input rb_snp_job_t                bi_job_i,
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
  logic        job_accept;
  rb_snp_job_t job;

  assign bi_accept  = bi_job_valid_i && bi_job_ready;
  assign job_accept = job_valid_i || bi_accept;
  assign job        = job_valid_i ? job_i : bi_job_i;

