// First-in first-out queue on a two-port RAM with its head held at the output.

`include "rb_assert.svh"

module rb_ram_fifo #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic               head_valid_o,
    output logic [  WIDTH-1:0] head_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;  // entries still in the RAM
  logic [COUNT_W-1:0] count_q;
  logic               head_valid_q;
  logic               head_from_ram_q;
  logic [  WIDTH-1:0] bypass_q;
  logic [  WIDTH-1:0] ram_rdata;
  logic               load_head;
  logic               ram_re;
  logic               ram_we;
  logic               bypass;

  // HEAD REFILL
  // A push into an empty queue skips the RAM, so the head is seen one cycle
  // after the push rather than two.
  assign load_head = !head_valid_q || pop_i;
  assign ram_re = load_head && (ram_count_q != '0);
  assign bypass = load_head && (ram_count_q == '0) && push_i;
  assign ram_we = push_i && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      ram_count_q     <= '0;
      count_q         <= '0;
      head_valid_q    <= 1'b0;
      head_from_ram_q <= 1'b0;
    end else begin
      if (ram_we) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_re) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + COUNT_W'(ram_we) - COUNT_W'(ram_re);
      count_q     <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
      if (load_head) begin
        head_valid_q    <= ram_re || bypass;
        head_from_ram_q <= ram_re;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      bypass_q <= push_data_i;
    end
  end

  rb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i),
      .wmask_i({WIDTH{1'b1}})
  );

  assign head_valid_o = head_valid_q;
  assign head_o = head_from_ram_q ? ram_rdata : bypass_q;
  assign full_o = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  // CHECKS
  `RB_ASSERT(NoPushWhenFull, !(push_i && full_o))
  `RB_ASSERT(NoPopWhenEmpty, !(pop_i && !head_valid_q))
  `RB_ASSERT(CountMatches, count_q == ram_count_q + COUNT_W'(head_valid_q))
  `RB_ASSERT(CountInRange, count_q <= COUNT_W'(DEPTH))
  `RB_ASSERT_KNOWN(HeadValidKnown, head_valid_o)

endmodule
