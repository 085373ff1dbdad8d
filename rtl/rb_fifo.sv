// Flop FIFO with registered full and empty flags.
`include "rb_assert.svh"

module rb_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] push_data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] pop_data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int SPAN = 2 ** PTR_W;

  logic [WIDTH-1:0]            store_q      [DEPTH];
  logic [ SPAN-1:0][WIDTH-1:0] store_padded;
  logic [PTR_W-1:0]            head_q;
  logic [PTR_W-1:0]            tail_q;
  logic [CNT_W-1:0]            count_q;
  logic                        push;
  logic                        pop;

  assign push       = push_i && !full_o;
  assign pop        = pop_i && !empty_o;

  assign full_o     = (count_q == CNT_W'(DEPTH));
  assign empty_o    = (count_q == '0);
  assign count_o    = count_q;
  assign pop_data_o = store_padded[head_q];

  // Entries padded with zeros to every pointer value, so that no read passes
  // the end at a depth that is not a power of two. The past-end read was x in
  // the RTL, which left the equivalence check without an answer.
  always_comb begin
    store_padded = '0;
    for (int i = 0; i < DEPTH; i++) begin
      store_padded[i] = store_q[i];
    end
  end

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= advance(tail_q);
      if (pop) head_q <= advance(head_q);
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Contents carry no reset; only valid slots are ever read.
  always_ff @(posedge clk_i) begin
    if (push) store_q[tail_q] <= push_data_i;
  end

  `RB_ASSERT(NoPushWhenFull, !(push_i && full_o))
  `RB_ASSERT(NoPopWhenEmpty, !(pop_i && empty_o))
  `RB_ASSERT(CountWithinDepth, 32'(count_q) <= DEPTH)
  `RB_ASSERT(HeadWithinDepth, 32'(head_q) < DEPTH)

`ifndef SYNTHESIS
  logic [31:0] tail_from_count;

  assign tail_from_count = 32'(head_q) + 32'(count_q) -
                           ((32'(head_q) + 32'(count_q) >= DEPTH) ? DEPTH : 0);

  `RB_ASSERT(TailFollowsHead, 32'(tail_q) == tail_from_count)
`endif

endmodule
