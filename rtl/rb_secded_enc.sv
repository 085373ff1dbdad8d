// SECDED encoder for one filter way: Hamming check bits plus an overall parity bit.

`include "rb_assert.svh"

module rb_secded_enc #(
    parameter  int unsigned DATA_W    = 66,
    localparam int unsigned CHECK_W   = rb_pkg::secded_bits(DATA_W),
    localparam int unsigned HAMMING_W = CHECK_W - 1,
    localparam int unsigned CODE_W    = DATA_W + CHECK_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] cover_t;

  // Data bit i sits at the i-th codeword position that is not a power of two,
  // counting from one, and check bit j covers every position with bit j set.
  function automatic cover_t cover_masks();
    cover_t      masks;
    int unsigned position;
    masks    = '0;
    position = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = position[j];
      end
      position++;
    end
    return masks;
  endfunction

  localparam cover_t COVER = cover_masks();

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = ^(data_i & COVER[j]);
    end
  end

  assign code_o = {^{data_i, hamming}, hamming, data_i};

  // CHECKS
  `RB_ASSERT_IMPL(EvenParity, !$isunknown(data_i), ^code_o == 1'b0)

endmodule
