// One bank of the snoop filter: a whole-row single-port RAM.

`include "rb_assert.svh"

module rb_filter_bank
  import rb_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ ROW_W-1:0] read_row_i,
    input  logic              write_i,
    input  logic [ ROW_W-1:0] write_row_i,
    input  logic [FROW_W-1:0] write_data_i,
    output logic [FROW_W-1:0] read_data_o
);

  rb_ram_1p #(
      .DEPTH(ROWS_PER_BANK),
      .WIDTH(FROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (read_i || write_i),
      .we_i   (write_i),
      .addr_i (write_i ? write_row_i : read_row_i),
      .wdata_i(write_data_i),
      .rdata_o(read_data_o)
  );

  // CHECKS
  `RB_ASSERT(OneAccessPerCycle, !(read_i && write_i))
  `RB_ASSERT_KNOWN(ReadKnown, read_i)
  `RB_ASSERT_KNOWN(WriteKnown, write_i)

endmodule
