// Line storage per HTID with byte-valid flags, one write and one read per cycle.
`include "rb_assert.svh"

module rb_data_buffer
  import rb_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // mesh DAT in, never refused
  input  logic                   dat_wr_valid_i,
  input  logic [HTID_W-1:0]      dat_wr_htid_i,
  input  logic                   dat_wr_fill_i,   // snoop data fills only bytes not yet valid
  input  logic [LINE_BITS-1:0]   dat_wr_data_i,

  // memory read data, fills only bytes not yet valid
  input  logic                   mem_wr_valid_i,
  output logic                   mem_wr_ready_o,
  input  logic [HTID_W-1:0]      mem_wr_htid_i,
  input  logic [LINE_BITS-1:0]   mem_wr_data_i,

  // I/O write data and atomic results, under a byte mask
  input  logic                   io_wr_valid_i,
  output logic                   io_wr_ready_o,
  input  logic [HTID_W-1:0]      io_wr_htid_i,
  input  logic [LINE_BYTES-1:0]  io_wr_strb_i,
  input  logic [LINE_BITS-1:0]   io_wr_data_i,

  // new transaction on a line
  input  logic                   clear_valid_i,
  input  logic [HTID_W-1:0]      clear_htid_i,
  output logic [LINE_BYTES-1:0]  byte_valid_o[HTIDS],

  // readers: egress first, then memory W, then I/O
  input  logic                   egr_rd_valid_i,
  output logic                   egr_rd_ready_o,
  input  logic [HTID_W-1:0]      egr_rd_htid_i,
  input  logic                   mem_rd_valid_i,
  output logic                   mem_rd_ready_o,
  input  logic [HTID_W-1:0]      mem_rd_htid_i,
  input  logic                   io_rd_valid_i,
  output logic                   io_rd_ready_o,
  input  logic [HTID_W-1:0]      io_rd_htid_i,

  // data of the read granted in the previous cycle
  output logic [LINE_BITS-1:0]   rd_data_o
);

  localparam int BYTE_W = 8;

  // WRITE SELECT
  logic                  write;
  logic [HTID_W-1:0]     write_htid;
  logic [LINE_BYTES-1:0] write_bytes;
  logic [LINE_BITS-1:0]  write_data;
  logic [LINE_BITS-1:0]  write_mask;
  logic [LINE_BYTES-1:0] valid_q[HTIDS];

  assign mem_wr_ready_o = !dat_wr_valid_i;
  assign io_wr_ready_o  = !dat_wr_valid_i && !mem_wr_valid_i;

  always_comb begin
    write       = 1'b0;
    write_htid  = '0;
    write_bytes = '0;
    write_data  = '0;
    if (dat_wr_valid_i) begin
      write       = 1'b1;
      write_htid  = dat_wr_htid_i;
      write_bytes = dat_wr_fill_i ? ~valid_q[dat_wr_htid_i] : '1;
      write_data  = dat_wr_data_i;
    end else if (mem_wr_valid_i) begin
      write       = 1'b1;
      write_htid  = mem_wr_htid_i;
      write_bytes = ~valid_q[mem_wr_htid_i];
      write_data  = mem_wr_data_i;
    end else if (io_wr_valid_i) begin
      write       = 1'b1;
      write_htid  = io_wr_htid_i;
      write_bytes = io_wr_strb_i;
      write_data  = io_wr_data_i;
    end
  end

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      write_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{write_bytes[b]}};
    end
  end

  // BYTE VALID FLAGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < HTIDS; h++) valid_q[h] <= '0;
    end else begin
      if (clear_valid_i) valid_q[clear_htid_i] <= '0;
      if (write) valid_q[write_htid] <= valid_q[write_htid] | write_bytes;
    end
  end

  assign byte_valid_o = valid_q;

  // READ SELECT
  logic              read;
  logic [HTID_W-1:0] read_htid;

  assign egr_rd_ready_o = 1'b1;
  assign mem_rd_ready_o = !egr_rd_valid_i;
  assign io_rd_ready_o  = !egr_rd_valid_i && !mem_rd_valid_i;

  always_comb begin
    read      = egr_rd_valid_i || mem_rd_valid_i || io_rd_valid_i;
    read_htid = egr_rd_valid_i ? egr_rd_htid_i : mem_rd_valid_i ? mem_rd_htid_i : io_rd_htid_i;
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
    .we_i   (write),
    .waddr_i(write_htid),
    .wdata_i(write_data),
    .wmask_i(write_mask)
  );

  // CHECKS
  `RB_ASSERT_IMPL(WriteHtidInRange, write, write_htid < HTID_W'(HTIDS))
  `RB_ASSERT_IMPL(ReadHtidInRange, read, read_htid < HTID_W'(HTIDS))
  `RB_ASSERT_IMPL(ClearNotDuringWrite, clear_valid_i && write, clear_htid_i != write_htid)

endmodule
