// Outbound SNP, RSP and DAT channels with link credits and source arbitration.
`include "rb_assert.svh"

module rb_egress
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sources
    input  logic                      snp_req_valid_i,
    output logic                      snp_req_ready_o,
    input  rb_snp_flit_t              snp_req_i,
    input  logic                      trk_rsp_valid_i,
    output logic                      trk_rsp_ready_o,
    input  rb_rsp_flit_t              trk_rsp_i,
    input  logic                      ing_rsp_valid_i,
    output logic                      ing_rsp_ready_o,
    input  rb_rsp_flit_t              ing_rsp_i,
    input  logic                      trk_dat_valid_i,
    output logic                      trk_dat_ready_o,
    input  rb_dat_hdr_t               trk_dat_i,
    output logic                      dat_sent_valid_o,
    output logic         [HTID_W-1:0] dat_sent_htid_o,

    // data buffer read, granted at once
    output logic                 buf_rd_valid_o,
    output logic [   HTID_W-1:0] buf_rd_htid_o,
    input  logic [LINE_BITS-1:0] buf_rd_data_i,

    // mesh
    output logic         snp_valid_o,
    output rb_snp_flit_t snp_flit_o,
    input  logic         snp_lcrd_i,
    output logic         rsp_valid_o,
    output rb_rsp_flit_t rsp_flit_o,
    input  logic         rsp_lcrd_i,
    output logic         dat_valid_o,
    output rb_dat_flit_t dat_flit_o,
    input  logic         dat_lcrd_i,

    output logic    err_valid_o,
    output rb_err_t err_o
);

  logic snp_can_send;
  logic rsp_can_send;
  logic dat_can_send;
  logic snp_overflow;
  logic rsp_overflow;
  logic dat_overflow;
  logic snp_send;
  logic rsp_send;
  logic dat_send;

  // LINK CREDITS
  rb_link_tx u_snp_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lcrd_i    (snp_lcrd_i),
      .send_i    (snp_send),
      .can_send_o(snp_can_send),
      .overflow_o(snp_overflow)
  );

  rb_link_tx u_rsp_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lcrd_i    (rsp_lcrd_i),
      .send_i    (rsp_send),
      .can_send_o(rsp_can_send),
      .overflow_o(rsp_overflow)
  );

  rb_link_tx u_dat_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lcrd_i    (dat_lcrd_i),
      .send_i    (dat_send),
      .can_send_o(dat_can_send),
      .overflow_o(dat_overflow)
  );

  // SNP
  assign snp_send        = snp_req_valid_i && snp_can_send;
  assign snp_req_ready_o = snp_can_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_o <= 1'b0;
    end else begin
      snp_valid_o <= snp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_send) snp_flit_o <= snp_req_i;
  end

  // RSP, ROUND ROBIN OVER TRACKERS AND INGRESS
  logic ing_turn_q;
  logic pick_ing;

  assign pick_ing = ing_rsp_valid_i && (ing_turn_q || !trk_rsp_valid_i);
  assign rsp_send = rsp_can_send && (trk_rsp_valid_i || ing_rsp_valid_i);
  assign ing_rsp_ready_o = rsp_can_send && pick_ing;
  assign trk_rsp_ready_o = rsp_can_send && !pick_ing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      ing_turn_q  <= 1'b0;
    end else begin
      rsp_valid_o <= rsp_send;
      if (rsp_send && trk_rsp_valid_i && ing_rsp_valid_i) ing_turn_q <= !pick_ing;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_send) rsp_flit_o <= pick_ing ? ing_rsp_i : trk_rsp_i;
  end

  // DAT, DATA READ A CYCLE AFTER THE HEADER
  logic        dat_read_q;
  rb_dat_hdr_t dat_hdr_q;

  assign dat_send        = trk_dat_valid_i && dat_can_send;
  assign trk_dat_ready_o = dat_can_send;
  assign buf_rd_valid_o  = dat_send;
  assign buf_rd_htid_o   = trk_dat_i.htid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_read_q  <= 1'b0;
      dat_valid_o <= 1'b0;
    end else begin
      dat_read_q  <= dat_send;
      dat_valid_o <= dat_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_send) dat_hdr_q <= trk_dat_i;
    if (dat_read_q) dat_flit_o <= '{hdr: dat_hdr_q, data: buf_rd_data_i};
  end

  assign dat_sent_valid_o = dat_read_q;
  assign dat_sent_htid_o  = dat_hdr_q.htid;

  // ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= snp_overflow || rsp_overflow || dat_overflow;
      err_o.code  <= ERR_LINK_CREDIT;
      err_o.info  <= {22'd0, dat_overflow, rsp_overflow, snp_overflow, 3'd0};
    end
  end

  `RB_ASSERT_HANDSHAKE(SnpReqStable, snp_req_valid_i, snp_req_ready_o, snp_req_i)
  `RB_ASSERT_HANDSHAKE(TrkRspStable, trk_rsp_valid_i, trk_rsp_ready_o, trk_rsp_i)
  `RB_ASSERT_HANDSHAKE(IngRspStable, ing_rsp_valid_i, ing_rsp_ready_o, ing_rsp_i)
  `RB_ASSERT_HANDSHAKE(TrkDatStable, trk_dat_valid_i, trk_dat_ready_o, trk_dat_i)

endmodule
