// Cover points of the atomic ALU: every operation at every size.
`include "rb_assert.svh"

module rb_cover_atomic_alu
  import rb_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 valid,
    input rb_atomic_op_e        op,
    input logic          [ 1:0] size,
    input logic          [63:0] old_value,
    input logic          [63:0] compare_value
);

  `define RB_RUN(op_name, size_value) (valid && op == op_name && size == size_value)

  // OPERATION AND SIZE
  `RB_COVER(AddOf8Bits, `RB_RUN(AOP_ADD, 2'd0))
  `RB_COVER(AddOf16Bits, `RB_RUN(AOP_ADD, 2'd1))
  `RB_COVER(AddOf32Bits, `RB_RUN(AOP_ADD, 2'd2))
  `RB_COVER(AddOf64Bits, `RB_RUN(AOP_ADD, 2'd3))
  `RB_COVER(SignedMinOf8Bits, `RB_RUN(AOP_SMIN, 2'd0))
  `RB_COVER(SignedMinOf16Bits, `RB_RUN(AOP_SMIN, 2'd1))
  `RB_COVER(SignedMinOf32Bits, `RB_RUN(AOP_SMIN, 2'd2))
  `RB_COVER(SignedMinOf64Bits, `RB_RUN(AOP_SMIN, 2'd3))
  `RB_COVER(SignedMaxOf8Bits, `RB_RUN(AOP_SMAX, 2'd0))
  `RB_COVER(SignedMaxOf16Bits, `RB_RUN(AOP_SMAX, 2'd1))
  `RB_COVER(SignedMaxOf32Bits, `RB_RUN(AOP_SMAX, 2'd2))
  `RB_COVER(SignedMaxOf64Bits, `RB_RUN(AOP_SMAX, 2'd3))
  `RB_COVER(UnsignedMinOf8Bits, `RB_RUN(AOP_UMIN, 2'd0))
  `RB_COVER(UnsignedMinOf16Bits, `RB_RUN(AOP_UMIN, 2'd1))
  `RB_COVER(UnsignedMinOf32Bits, `RB_RUN(AOP_UMIN, 2'd2))
  `RB_COVER(UnsignedMinOf64Bits, `RB_RUN(AOP_UMIN, 2'd3))
  `RB_COVER(UnsignedMaxOf8Bits, `RB_RUN(AOP_UMAX, 2'd0))
  `RB_COVER(UnsignedMaxOf16Bits, `RB_RUN(AOP_UMAX, 2'd1))
  `RB_COVER(UnsignedMaxOf32Bits, `RB_RUN(AOP_UMAX, 2'd2))
  `RB_COVER(UnsignedMaxOf64Bits, `RB_RUN(AOP_UMAX, 2'd3))
  `RB_COVER(SwapOf8Bits, `RB_RUN(AOP_SWAP, 2'd0))
  `RB_COVER(SwapOf16Bits, `RB_RUN(AOP_SWAP, 2'd1))
  `RB_COVER(SwapOf32Bits, `RB_RUN(AOP_SWAP, 2'd2))
  `RB_COVER(SwapOf64Bits, `RB_RUN(AOP_SWAP, 2'd3))
  `RB_COVER(CompareAndSwapOf8Bits, `RB_RUN(AOP_CAS, 2'd0))
  `RB_COVER(CompareAndSwapOf16Bits, `RB_RUN(AOP_CAS, 2'd1))
  `RB_COVER(CompareAndSwapOf32Bits, `RB_RUN(AOP_CAS, 2'd2))
  `RB_COVER(CompareAndSwapOf64Bits, `RB_RUN(AOP_CAS, 2'd3))

  `undef RB_RUN

  // COMPARE OUTCOME
  `RB_COVER(CompareAndSwapMatches, valid && op == AOP_CAS && old_value == compare_value)
  `RB_COVER(CompareAndSwapMisses, valid && op == AOP_CAS && old_value != compare_value)

endmodule

bind rb_atomic_alu rb_cover_atomic_alu u_cover_atomic_alu (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid        (s1_valid_q),
    .op           (s1_op_q),
    .size         (s1_size_q),
    .old_value    (s1_old_q),
    .compare_value(s1_arg_q)
);
