// Inbound RSP and DAT channels: both are always sinkable, so each flit is taken on arrival.
`include "rb_assert.svh"

module rb_mesh_in
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,

    // mesh
    input  logic         rsp_valid_i,
    input  rb_rsp_flit_t rsp_flit_i,
    output logic         rsp_lcrd_o,
    input  logic         dat_valid_i,
    input  rb_dat_flit_t dat_flit_i,
    output logic         dat_lcrd_o,

    // trackers and snoop engine
    output logic         rsp_ev_valid_o,
    output rb_rsp_flit_t rsp_ev_o,
    output logic         dat_hdr_valid_o,  // header of the flit at the buffer
    output rb_dat_hdr_t  dat_hdr_o,
    input  logic         dat_accept_i,     // a tracker or the engine takes it
    output logic         dat_ev_valid_o,
    output rb_dat_hdr_t  dat_ev_o,

    // data buffer
    output logic                 buf_wr_valid_o,   // claims the write port
    output logic                 buf_wr_accept_o,  // and writes the line
    output logic [   HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BITS-1:0] buf_wr_data_o,
    output logic                 slot_wr_valid_o,  // AtomicData goes to its operand slot instead

    output logic    err_valid_o,    // link credits
    output rb_err_t err_o,
    output logic    unexp_valid_o,  // DAT that nothing waits for
    output rb_err_t unexp_o
);

  logic         rsp_overflow;
  logic         dat_overflow;
  logic         rsp_take;
  logic         dat_take;
  logic         dat_valid_q;
  rb_dat_flit_t dat_q;
  logic         dat_accepted;

  // LINK CREDITS
  rb_link_rx u_rsp_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .open_i    (open_i),
      .flit_i    (rsp_valid_i),
      .lcrd_o    (rsp_lcrd_o),
      .overflow_o(rsp_overflow)
  );

  rb_link_rx u_dat_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .open_i    (open_i),
      .flit_i    (dat_valid_i),
      .lcrd_o    (dat_lcrd_o),
      .overflow_o(dat_overflow)
  );

  assign rsp_take = rsp_valid_i && !rsp_overflow;
  assign dat_take = dat_valid_i && !dat_overflow;

  // RSP TO TRACKERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ev_valid_o <= 1'b0;
    end else begin
      rsp_ev_valid_o <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) rsp_ev_o <= rsp_flit_i;
  end

  // DAT INTO THE BUFFER, THEN TO TRACKERS
  // The header is judged while the data is presented to the buffer, and only a flit that a
  // tracker or the snoop engine waits for is written, so a stray flit never overwrites a line
  // in use. The buffer writes a line the cycle after it is presented, so the event comes in the
  // cycle of the RAM write.
  assign dat_hdr_valid_o = dat_valid_q && is_htid(dat_q.hdr.htid);
  assign dat_hdr_o       = dat_q.hdr;
  assign dat_accepted    = dat_hdr_valid_o && dat_accept_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q    <= 1'b0;
      dat_ev_valid_o <= 1'b0;
    end else begin
      dat_valid_q    <= dat_take;
      dat_ev_valid_o <= dat_accepted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take) dat_q <= dat_flit_i;
    if (dat_accepted) dat_ev_o <= dat_q.hdr;
  end

  assign buf_wr_valid_o  = dat_valid_q;
  assign buf_wr_accept_o = dat_accepted && dat_q.hdr.opcode != DAT_ATOMIC_DATA;
  assign slot_wr_valid_o = dat_accepted && dat_q.hdr.opcode == DAT_ATOMIC_DATA;
  assign buf_wr_htid_o   = dat_q.hdr.htid;
  assign buf_wr_data_o   = dat_q.data;

  // ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o   <= 1'b0;
      err_o         <= '0;
      unexp_valid_o <= 1'b0;
      unexp_o       <= '0;
    end else begin
      err_valid_o <= rsp_overflow || dat_overflow;
      err_o.code <= ERR_LINK_CREDIT;
      err_o.info <= {25'd0, dat_overflow, rsp_overflow, 1'b0};
      unexp_valid_o <= dat_valid_q && !dat_accepted;
      unexp_o.code <= ERR_UNEXPECTED;
      unexp_o.info <= {
        7'd0, 1'b0, 1'b1, 3'(dat_q.hdr.opcode), 8'(dat_q.hdr.agent), 8'(dat_q.hdr.htid)
      };
    end
  end

  `RB_ASSERT_IMPL(AcceptOnlyPresented, dat_accept_i, dat_hdr_valid_o)
  `RB_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `RB_ASSERT_KNOWN(DatValidKnown, dat_valid_i)

endmodule
