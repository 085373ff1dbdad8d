// Line storage per HTID, one masked write and one read per cycle.
`include "rb_assert.svh"

module rb_data_buffer
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // mesh DAT in, never refused; a flit that nobody takes keeps the port and writes nothing
    input logic                 dat_wr_valid_i,
    input logic                 dat_wr_accept_i,
    input logic [   HTID_W-1:0] dat_wr_htid_i,
    input logic [LINE_BITS-1:0] dat_wr_data_i,

    // memory read data
    input  logic                 mem_wr_valid_i,
    output logic                 mem_wr_ready_o,
    input  logic [   HTID_W-1:0] mem_wr_htid_i,
    input  logic [LINE_BITS-1:0] mem_wr_data_i,

    // I/O write data, then atomic results, under a byte mask
    input  logic                  io_wr_valid_i,
    output logic                  io_wr_ready_o,
    input  logic [    HTID_W-1:0] io_wr_htid_i,
    input  logic [LINE_BYTES-1:0] io_wr_strb_i,
    input  logic [ LINE_BITS-1:0] io_wr_data_i,
    input  logic                  atm_wr_valid_i,
    output logic                  atm_wr_ready_o,
    input  logic [    HTID_W-1:0] atm_wr_htid_i,
    input  logic [LINE_BYTES-1:0] atm_wr_strb_i,
    input  logic [ LINE_BITS-1:0] atm_wr_data_i,

    // readers: egress first, then memory W, then I/O, then the atomic unit
    input  logic              egr_rd_valid_i,
    output logic              egr_rd_ready_o,
    input  logic [HTID_W-1:0] egr_rd_htid_i,
    input  logic              mem_rd_valid_i,
    output logic              mem_rd_ready_o,
    input  logic [HTID_W-1:0] mem_rd_htid_i,
    input  logic              io_rd_valid_i,
    output logic              io_rd_ready_o,
    input  logic [HTID_W-1:0] io_rd_htid_i,
    input  logic              atm_rd_valid_i,
    output logic              atm_rd_ready_o,
    input  logic [HTID_W-1:0] atm_rd_htid_i,

    // data of the read granted in the previous cycle; a write lands in the RAM
    // the cycle after it is presented
    output logic [LINE_BITS-1:0] rd_data_o
);

  localparam int BYTE_W = 8;

  // WRITE SELECT
  // The chosen write is registered first, so the wide source muxes and the RAM
  // write sit in separate cycles. A merge under a byte mask is a full-line write
  // followed by the masked one, so the buffer keeps no byte-valid flags.
  logic                  select;
  logic [    HTID_W-1:0] select_htid;
  logic [LINE_BYTES-1:0] select_strb;
  logic [ LINE_BITS-1:0] select_data;
  logic                  write_q;
  logic [    HTID_W-1:0] write_htid_q;
  logic [LINE_BYTES-1:0] write_strb_q;
  logic [ LINE_BITS-1:0] write_data_q;
  logic [ LINE_BITS-1:0] write_mask;

  assign mem_wr_ready_o = !dat_wr_valid_i;
  assign io_wr_ready_o  = !dat_wr_valid_i && !mem_wr_valid_i;
  assign atm_wr_ready_o = !dat_wr_valid_i && !mem_wr_valid_i && !io_wr_valid_i;

  always_comb begin
    select      = 1'b1;
    select_htid = atm_wr_htid_i;
    select_strb = atm_wr_strb_i;
    select_data = atm_wr_data_i;
    if (dat_wr_valid_i) begin
      select_htid = dat_wr_htid_i;
      select_strb = '1;
      select_data = dat_wr_data_i;
      select      = dat_wr_accept_i;
    end else if (mem_wr_valid_i) begin
      select_htid = mem_wr_htid_i;
      select_strb = '1;
      select_data = mem_wr_data_i;
    end else if (io_wr_valid_i) begin
      select_htid = io_wr_htid_i;
      select_strb = io_wr_strb_i;
      select_data = io_wr_data_i;
    end else if (!atm_wr_valid_i) begin
      select = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select) begin
      write_htid_q <= select_htid;
      write_strb_q <= select_strb;
      write_data_q <= select_data;
    end
  end

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      write_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{write_strb_q[b]}};
    end
  end

  // READ SELECT
  logic              read;
  logic [HTID_W-1:0] read_htid;

  assign egr_rd_ready_o = 1'b1;
  assign mem_rd_ready_o = !egr_rd_valid_i;
  assign io_rd_ready_o  = !egr_rd_valid_i && !mem_rd_valid_i;
  assign atm_rd_ready_o = !egr_rd_valid_i && !mem_rd_valid_i && !io_rd_valid_i;

  always_comb begin
    read = egr_rd_valid_i || mem_rd_valid_i || io_rd_valid_i || atm_rd_valid_i;
    read_htid = egr_rd_valid_i ? egr_rd_htid_i : mem_rd_valid_i ? mem_rd_htid_i :
                io_rd_valid_i ? io_rd_htid_i : atm_rd_htid_i;
  end

  // LINE ARRAY
  rb_ram_1r1w #(
      .DEPTH(HTIDS),
      .WIDTH(LINE_BITS)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read),
      .raddr_i(read_htid),
      .rdata_o(rd_data_o),
      .we_i   (write_q),
      .waddr_i(write_htid_q),
      .wdata_i(write_data_q),
      .wmask_i(write_mask)
  );

  // CHECKS
  `RB_ASSERT_IMPL(WriteHtidInRange, write_q, is_htid(write_htid_q))
  `RB_ASSERT_IMPL(AcceptWithWrite, dat_wr_accept_i, dat_wr_valid_i)
  `RB_ASSERT_IMPL(ReadHtidInRange, read, is_htid(read_htid))

endmodule
