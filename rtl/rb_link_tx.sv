// Outbound link-credit counter of one mesh channel.
`include "rb_assert.svh"

module rb_link_tx
  import rb_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic lcrd_i,     // one credit returned by the receiver
    input  logic send_i,     // one flit committed to the link
    output logic can_send_o,
    output logic overflow_o  // credit beyond the receiver's buffer
);

  localparam int CREDIT_W = $clog2(LINK_CREDITS + 1);

  logic [CREDIT_W-1:0] credits_q;
  logic                full;

  assign full       = (credits_q == CREDIT_W'(LINK_CREDITS));
  assign can_send_o = (credits_q != '0);
  assign overflow_o = lcrd_i && full && !send_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (!overflow_o) begin
      credits_q <= credits_q + CREDIT_W'(lcrd_i) - CREDIT_W'(send_i);
    end
  end

  `RB_ASSERT_IMPL(SendNeedsCredit, send_i, can_send_o)

endmodule
