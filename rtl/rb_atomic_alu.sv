// Far-atomic ALU, one operation per cycle on a whole line.

`include "rb_assert.svh"

module rb_atomic_alu
  import rb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  rb_atomic_op_e                 op_i,
    input  logic          [          1:0] size_i,    // log2 of bytes
    input  logic          [ OFFSET_W-1:0] offset_i,
    input  logic          [   HTID_W-1:0] tag_i,
    input  logic          [LINE_BITS-1:0] line_i,    // line before the operation
    input  logic          [LINE_BITS-1:0] data_i,    // AtomicData line
    output logic                          valid_o,
    output logic          [   HTID_W-1:0] tag_o,
    output logic          [LINE_BITS-1:0] line_o,    // line after the operation
    output logic          [LINE_BITS-1:0] old_o      // old value at bit 0, rest zero
);

  localparam int WORD_W = 64;
  localparam int HALF_W = WORD_W / 2;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WORDS = LINE_BITS / WORD_W;
  localparam int WORD_SEL_W = $clog2(WORDS);
  localparam int BYTE_SEL_W = $clog2(WORD_BYTES);
  localparam int COMPARE_LSB = WORD_W;  // CAS compare value in the AtomicData line

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [HALF_W-1:0] half_t;

  function automatic word_t size_mask(logic [1:0] size);
    case (size)
      2'd0: return word_t'(8'hFF);
      2'd1: return word_t'(16'hFFFF);
      2'd2: return word_t'(32'hFFFF_FFFF);
      default: return '1;
    endcase
  endfunction

  // Sign or zero extension from the operand size to a whole word
  function automatic word_t extend(word_t value, logic [1:0] size, logic is_signed);
    word_t mask;
    logic  sign;
    mask = size_mask(size);
    case (size)
      2'd0: sign = value[7];
      2'd1: sign = value[15];
      2'd2: sign = value[31];
      default: sign = value[63];
    endcase
    return (value & mask) | ((is_signed && sign) ? ~mask : '0);
  endfunction

  // STAGE 1: ALIGN AND EXTEND
  word_t                         operand_mask;
  logic                          signed_op;
  word_t                         line_word;
  word_t                         old_raw;
  word_t                         operand_raw;
  word_t                         compare_raw;
  word_t                         old_ext;
  word_t                         arg_ext;

  logic                          s1_valid_q;
  logic          [   HTID_W-1:0] s1_tag_q;
  rb_atomic_op_e                 s1_op_q;
  logic          [          1:0] s1_size_q;
  logic          [ OFFSET_W-1:0] s1_offset_q;
  logic          [LINE_BITS-1:0] s1_line_q;
  word_t                         s1_old_q;  // extended old value
  word_t                         s1_arg_q;  // extended operand, or the CAS compare value
  word_t                         s1_swap_q;  // CAS swap value

  assign operand_mask = size_mask(size_i);
  assign signed_op = (op_i == AOP_SMIN) || (op_i == AOP_SMAX);
  assign line_word = line_i[offset_i[OFFSET_W-1-:WORD_SEL_W]*WORD_W+:WORD_W];
  assign old_raw = line_word >> {offset_i[BYTE_SEL_W-1:0], 3'b000};
  assign operand_raw = data_i[WORD_W-1:0];
  assign compare_raw = data_i[COMPARE_LSB+:WORD_W];
  assign old_ext = extend(old_raw, size_i, signed_op);
  assign arg_ext = extend((op_i == AOP_CAS) ? compare_raw : operand_raw, size_i, signed_op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_tag_q    <= tag_i;
      s1_op_q     <= op_i;
      s1_size_q   <= size_i;
      s1_offset_q <= offset_i;
      s1_line_q   <= line_i;
      s1_old_q    <= old_ext;
      s1_arg_q    <= arg_ext;
      s1_swap_q   <= operand_raw;
    end
  end

  // STAGE 2: LOW AND HIGH HALVES
  // The 64-bit carry chain is cut at bit 32. The carry out of the low half is
  // added to the high half in stage 3, and the halves are compared apart.
  logic          [     HALF_W:0] sum_low;

  logic                          s2_valid_q;
  logic          [   HTID_W-1:0] s2_tag_q;
  rb_atomic_op_e                 s2_op_q;
  logic          [          1:0] s2_size_q;
  logic          [ OFFSET_W-1:0] s2_offset_q;
  logic          [LINE_BITS-1:0] s2_line_q;
  word_t                         s2_old_q;
  word_t                         s2_arg_q;
  word_t                         s2_swap_q;
  half_t                         s2_sum_low_q;
  logic                          s2_carry_q;
  half_t                         s2_sum_high_q;  // before the carry from the low half
  logic                          s2_less_low_q;
  logic                          s2_less_high_q;
  logic                          s2_equal_low_q;
  logic                          s2_equal_high_q;

  assign sum_low = {1'b0, s1_old_q[HALF_W-1:0]} + {1'b0, s1_arg_q[HALF_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q <= s1_tag_q;
      s2_op_q <= s1_op_q;
      s2_size_q <= s1_size_q;
      s2_offset_q <= s1_offset_q;
      s2_line_q <= s1_line_q;
      s2_old_q <= s1_old_q;
      s2_arg_q <= s1_arg_q;
      s2_swap_q <= s1_swap_q;
      s2_sum_low_q <= sum_low[HALF_W-1:0];
      s2_carry_q <= sum_low[HALF_W];
      s2_sum_high_q <= s1_old_q[WORD_W-1:HALF_W] + s1_arg_q[WORD_W-1:HALF_W];
      s2_less_low_q <= s1_old_q[HALF_W-1:0] < s1_arg_q[HALF_W-1:0];
      s2_less_high_q <= s1_old_q[WORD_W-1:HALF_W] < s1_arg_q[WORD_W-1:HALF_W];
      s2_equal_low_q <= s1_old_q[HALF_W-1:0] == s1_arg_q[HALF_W-1:0];
      s2_equal_high_q <= s1_old_q[WORD_W-1:HALF_W] == s1_arg_q[WORD_W-1:HALF_W];
    end
  end

  // STAGE 3: RESULT AND MERGE
  word_t                  sum;
  logic                   less_unsigned;
  logic                   less;
  logic                   equal;
  word_t                  result;
  word_t                  result_word;
  logic  [LINE_BYTES-1:0] byte_hit;
  logic  [ LINE_BITS-1:0] line_d;

  logic                   valid_q;
  logic  [    HTID_W-1:0] tag_q;
  logic  [ LINE_BITS-1:0] line_q;
  word_t                  old_q;

  assign sum = {s2_sum_high_q + half_t'(s2_carry_q), s2_sum_low_q};
  assign less_unsigned = s2_less_high_q || (s2_equal_high_q && s2_less_low_q);
  assign equal = s2_equal_high_q && s2_equal_low_q;

  // Both values are sign-extended for SMIN and SMAX, so differing top bits
  // decide the signed order alone.
  always_comb begin
    less = less_unsigned;
    if ((s2_op_q == AOP_SMIN || s2_op_q == AOP_SMAX) &&
        (s2_old_q[WORD_W-1] != s2_arg_q[WORD_W-1])) begin
      less = s2_old_q[WORD_W-1];
    end
  end

  always_comb begin
    case (s2_op_q)
      AOP_ADD: result = sum;
      AOP_SMIN, AOP_UMIN: result = less ? s2_old_q : s2_arg_q;
      AOP_SMAX, AOP_UMAX: result = less ? s2_arg_q : s2_old_q;
      AOP_SWAP: result = s2_arg_q;
      default: result = equal ? s2_swap_q : s2_old_q;  // AOP_CAS
    endcase
  end

  assign result_word = result << {s2_offset_q[BYTE_SEL_W-1:0], 3'b000};

  // Byte k of the line is written when it lies in the operand's aligned block.
  always_comb begin
    for (int k = 0; k < LINE_BYTES; k++) begin
      byte_hit[k] = ((OFFSET_W'(k) ^ s2_offset_q) >> s2_size_q) == '0;
      line_d[8*k+:8] = byte_hit[k] ? result_word[8*(k%WORD_BYTES)+:8] : s2_line_q[8*k+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      tag_q  <= s2_tag_q;
      line_q <= line_d;
      old_q  <= s2_old_q & size_mask(s2_size_q);
    end
  end

  assign valid_o = valid_q;
  assign tag_o   = tag_q;
  assign line_o  = line_q;
  assign old_o   = {{(LINE_BITS - WORD_W) {1'b0}}, old_q};

  // Only the operand and compare words of the AtomicData line are read.
  logic unused_data;
  assign unused_data = ^data_i[LINE_BITS-1:COMPARE_LSB+WORD_W];

  // CHECKS
  `RB_ASSERT_KNOWN(ValidKnown, valid_i)
  `RB_ASSERT_KNOWN(ValidOutKnown, valid_o)
  `RB_ASSERT_IMPL(ControlKnown, valid_i, !$isunknown({op_i, size_i, offset_i, tag_i}))
  `RB_ASSERT_IMPL(OpcodeValid, valid_i, op_i <= AOP_CAS)
  `RB_ASSERT_IMPL(OffsetAligned, valid_i, (offset_i & ~(OFFSET_W'('1) << size_i)) == '0)
  `RB_ASSERT_IMPL(OperandKnown, valid_i, !$isunknown(operand_raw & operand_mask))
  `RB_ASSERT_IMPL(CompareKnown, valid_i && op_i == AOP_CAS, !$isunknown(compare_raw & operand_mask))

  `RB_COVER(CasFails, s2_valid_q && s2_op_q == AOP_CAS && !equal)
  `RB_COVER(SignedOrderSplit, s2_valid_q && s2_op_q == AOP_SMIN && less != less_unsigned)
  `RB_COVER(CarryIntoHighHalf, s2_valid_q && s2_op_q == AOP_ADD && s2_carry_q)

endmodule
