// SECDED decoder for one filter way: corrects one flipped bit and flags two.

`include "rb_assert.svh"

module rb_secded_dec #(
    parameter  int unsigned DATA_W    = 66,
    localparam int unsigned CHECK_W   = rb_pkg::secded_bits(DATA_W),
    localparam int unsigned HAMMING_W = CHECK_W - 1,
    localparam int unsigned CODE_W    = DATA_W + CHECK_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              single_o,  // one bit corrected
    output logic              double_o   // uncorrectable
);

  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_t;

  // Same placement as the encoder: data bits fill the positions that are not powers of two.
  function automatic position_t data_positions();
    position_t   positions;
    int unsigned position;
    positions = '0;
    position  = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[i] = HAMMING_W'(position);
      position++;
    end
    return positions;
  endfunction

  localparam position_t POSITION = data_positions();
  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  logic [HAMMING_W-1:0] syndrome;
  logic parity_error;
  logic syndrome_in_range;

  // SYNDROME
  always_comb begin
    syndrome = code_i[DATA_W+:HAMMING_W];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndrome ^= code_i[i] ? POSITION[i] : '0;
    end
  end
  assign parity_error = ^code_i;
  assign syndrome_in_range = 32'(syndrome) <= LAST_POSITION;

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_o[i] = code_i[i] ^ (parity_error && (syndrome == POSITION[i]));
    end
  end

  assign single_o = parity_error && syndrome_in_range;
  assign double_o = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_in_range);

  // CHECKS
  `RB_ASSERT_IMPL(SingleOrDouble, !$isunknown(code_i), !(single_o && double_o))
  `RB_ASSERT_IMPL(CleanPassesThrough, !$isunknown(code_i) && !single_o && !double_o,
                  data_o == code_i[DATA_W-1:0])

endmodule
