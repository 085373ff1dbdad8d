// Byte masks of I/O partial writes, applied to memory writes on their way to the port.
module rb_io_mask
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // mask of a write line, as the port hands it to the data buffer
    input logic                  landed_valid_i,
    input logic [    HTID_W-1:0] landed_htid_i,
    input logic [LINE_BYTES-1:0] landed_strb_i,

    // memory writes from the trackers
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  rb_mem_wr_t in_i,
    input  logic       in_masked_i, // take the strobes from the landed mask

    // memory writes to the port
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output rb_mem_wr_t out_o
);

  logic                        take;
  logic                        valid_q;
  rb_mem_wr_t                  write_q;
  logic                        masked_q;
  logic       [LINE_BYTES-1:0] mask;

  // OUTPUT REGISTER
  // The mask RAM is read as a write enters the register and is not read again while it waits,
  // so its output stays with the registered write.
  assign in_ready_o = !valid_q || out_ready_i;
  assign take       = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (in_ready_o) begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      write_q  <= in_i;
      masked_q <= in_masked_i;
    end
  end

  // MASK STORE
  rb_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(LINE_BYTES)
  ) u_masks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (take),
      .raddr_i(TRACKER_W'(in_i.htid)),
      .rdata_o(mask),
      .we_i   (landed_valid_i),
      .waddr_i(TRACKER_W'(landed_htid_i)),
      .wdata_i(landed_strb_i),
      .wmask_i('1)
  );

  assign out_valid_o = valid_q;

  always_comb begin
    out_o = write_q;
    if (masked_q) out_o.strb = mask;
  end

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_landed_tracker, landed_valid_i, is_tracker(landed_htid_i))
  `RB_ASSERT_IMPL(a_masked_tracker, take && in_masked_i, is_tracker(in_i.htid))
  `RB_ASSERT_IMPL(a_mask_not_empty, out_valid_o, out_o.strb != '0)
  `RB_ASSERT_HANDSHAKE(a_out_held, out_valid_o, out_ready_i, out_o)

endmodule
