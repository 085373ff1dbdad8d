// Two-port RAM with one read and one masked write port, built from flops or ASAP7 register files.

`include "rb_assert.svh"

module rb_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i
);

  // A read and a write of the same address in one cycle return the old data.

  // Arrays above this size go to macros, which is also the flow's limit for inferred memories.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // Reads past DEPTH give zero, so that simulation and synthesis agree when
  // DEPTH is not a power of two.
  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (we_i && wmask_i[b]) begin
          mem_q[waddr_i][b] <= wdata_i[b];
        end
      end
      if (re_i) begin
        rdata_q <= (32'(raddr_i) < DEPTH) ? mem_q[raddr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO GEOMETRY
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned EXT_W = ADDR_W + MACRO_ADDR_W;

    logic [   EXT_W-1:0] raddr_ext;
    logic [   EXT_W-1:0] waddr_ext;
    logic [   ROW_W-1:0] read_row;
    logic [   ROW_W-1:0] write_row;
    logic [   ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] wmask_padded;
    logic [PADDED_W-1:0] rdata_row    [ROWS];

    // ADDRESS SPLIT
    assign raddr_ext = EXT_W'(raddr_i);
    assign waddr_ext = EXT_W'(waddr_i);
    assign read_row = ROW_W'(raddr_ext[EXT_W-1:MACRO_ADDR_W]);
    assign write_row = ROW_W'(waddr_ext[EXT_W-1:MACRO_ADDR_W]);
    assign wdata_padded = PADDED_W'(wdata_i);
    assign wmask_padded = PADDED_W'(wmask_i);

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == ROW_W'(r))),
            .raddr_in (raddr_ext[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == ROW_W'(r))),
            .waddr_in (waddr_ext[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = (32'(read_row_q) < ROWS) ? rdata_row[read_row_q][WIDTH-1:0] : '0;

  end

  // CHECKS
  `RB_ASSERT_KNOWN(ReadEnableKnown, re_i)
  `RB_ASSERT_KNOWN(WriteEnableKnown, we_i)
  `RB_ASSERT_IMPL(ReadAddressKnown, re_i, !$isunknown(raddr_i))
  `RB_ASSERT_IMPL(WriteAddressKnown, we_i, !$isunknown(waddr_i))
  `RB_ASSERT_IMPL(WriteMaskKnown, we_i, !$isunknown(wmask_i))
  `RB_ASSERT_IMPL(ReadAddressInRange, re_i, 32'(raddr_i) < DEPTH)
  `RB_ASSERT_IMPL(WriteAddressInRange, we_i, 32'(waddr_i) < DEPTH)

endmodule
