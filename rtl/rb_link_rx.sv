// Inbound link-credit return of one mesh channel whose flits are consumed on arrival.
`include "rb_assert.svh"

module rb_link_rx
  import rb_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic open_i,     // filter sweep done
    input  logic flit_i,     // one flit arrived and was consumed
    output logic lcrd_o,
    output logic overflow_o  // flit sent without a credit
);

  localparam int CREDIT_W = $clog2(LINK_CREDITS + 1);

  logic                opened_q;
  logic [CREDIT_W-1:0] owed_q;  // credits still to return
  logic [CREDIT_W-1:0] granted_q;  // credits the sender holds
  logic                open_now;

  assign open_now   = open_i && !opened_q;
  assign lcrd_o     = (owed_q != '0);
  assign overflow_o = flit_i && (granted_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q  <= 1'b0;
      owed_q    <= '0;
      granted_q <= '0;
    end else begin
      if (open_now) opened_q <= 1'b1;
      owed_q <= (open_now ? CREDIT_W'(LINK_CREDITS) : owed_q) - CREDIT_W'(lcrd_o)
                + CREDIT_W'(flit_i && !overflow_o);
      granted_q <= granted_q + CREDIT_W'(lcrd_o) - CREDIT_W'(flit_i && !overflow_o);
    end
  end

  `RB_ASSERT(CreditsConserved, 32'(owed_q) + 32'(granted_q) <= LINK_CREDITS)
  `RB_ASSERT_IMPL(NothingBeforeOpen, !opened_q, owed_q == '0 && granted_q == '0)

endmodule
