// Round-robin arbiter with a registered priority pointer.
module rb_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,  // the grant of this cycle is used
    output logic             valid_o,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] idx_o
);

  // Bits strictly above each set bit, built as a log-depth prefix.
  function automatic logic [N-1:0] above_any(logic [N-1:0] bits);
    logic [N-1:0] prefix;
    prefix = bits << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  logic [N-1:0] above_q;  // requesters after the last grant
  logic [N-1:0] masked;
  logic [N-1:0] above_masked;
  logic [N-1:0] above_all;
  logic         wrap;
  logic [N-1:0] above_next;

  // PICK
  assign masked       = req_i & above_q;
  assign above_masked = above_any(masked);
  assign above_all    = above_any(req_i);
  assign wrap         = !(|masked);
  assign grant_o      = wrap ? req_i & ~above_all : masked & ~above_masked;
  assign above_next   = wrap ? above_all : above_masked;
  assign valid_o      = |req_i;

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) idx_o = idx_o | IDX_W'(i);
    end
  end

  // POINTER
  // The bits above a vector's lowest one are the bits above its grant, so the
  // pointer loads the prefix of the winning vector instead of waiting for the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i && valid_o) begin
      above_q <= above_next;
    end
  end

  `include "rb_assert.svh"
  `RB_ASSERT(a_grant_onehot, $onehot0(grant_o))
  `RB_ASSERT(a_grant_requested, (grant_o & ~req_i) == '0)
  `RB_ASSERT_IMPL(a_grant_when_request, |req_i, |grant_o)
  `RB_ASSERT_IMPL(a_pointer_above_grant, valid_o, above_next == above_any(grant_o))

endmodule
