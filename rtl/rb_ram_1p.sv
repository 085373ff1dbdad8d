// Single-port RAM with a one-cycle read, built from flops or ASAP7 SRAM macros.

`include "rb_assert.svh"

module rb_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Arrays above this size go to macros, which is also the flow's limit for inferred memories.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // Reads past DEPTH give zero, so that simulation and synthesis agree when
  // DEPTH is not a power of two.
  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= (32'(addr_i) < DEPTH) ? mem_q[addr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO GEOMETRY
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned EXT_W = ADDR_W + MACRO_ADDR_W;

    logic [       EXT_W-1:0] addr_ext;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] wdata_padded;
    logic [    PADDED_W-1:0] rdata_row    [ROWS];

    // ADDRESS SPLIT
    assign addr_ext = EXT_W'(addr_i);
    assign macro_addr = addr_ext[MACRO_ADDR_W-1:0];
    assign row = ROW_W'(addr_ext[EXT_W-1:MACRO_ADDR_W]);
    assign wdata_padded = PADDED_W'(wdata_i);

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (row == ROW_W'(r))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // READ SELECT
    // A macro keeps its read data through cycles that do not read it, so the
    // row select alone holds rdata_o between reads.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = (32'(read_row_q) < ROWS) ? rdata_row[read_row_q][WIDTH-1:0] : '0;

  end

  // CHECKS
  `RB_ASSERT_KNOWN(ReqKnown, req_i)
  `RB_ASSERT_IMPL(WriteEnableKnown, req_i, !$isunknown(we_i))
  `RB_ASSERT_IMPL(AddressKnown, req_i, !$isunknown(addr_i))
  `RB_ASSERT_IMPL(AddressInRange, req_i, 32'(addr_i) < DEPTH)

endmodule
