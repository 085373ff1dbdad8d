// Two valid/ready streams merged into one, taking turns when both are waiting.
module rb_stream_merge #(
    parameter int W = 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         a_valid_i,
    output logic         a_ready_o,
    input  logic [W-1:0] a_data_i,
    input  logic         b_valid_i,
    output logic         b_ready_o,
    input  logic [W-1:0] b_data_i,
    output logic         valid_o,
    input  logic         ready_i,
    output logic [W-1:0] data_o
);

  logic prefer_b_q;
  logic hold_q;  // an offer is waiting for ready
  logic held_b_q;
  logic pick_b;

  // An offer stays put until it is taken, so the output keeps its data while it waits.
  assign pick_b    = hold_q ? held_b_q : b_valid_i && (!a_valid_i || prefer_b_q);
  assign valid_o   = a_valid_i || b_valid_i;
  assign data_o    = pick_b ? b_data_i : a_data_i;
  assign a_ready_o = ready_i && !pick_b;
  assign b_ready_o = ready_i && pick_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_b_q <= 1'b0;
      hold_q     <= 1'b0;
      held_b_q   <= 1'b0;
    end else begin
      hold_q   <= valid_o && !ready_i;
      held_b_q <= pick_b;
      if (valid_o && ready_i) prefer_b_q <= !pick_b;
    end
  end

  `include "rb_assert.svh"
  `RB_ASSERT_HANDSHAKE(a_a_held, a_valid_i, a_ready_o, a_data_i)
  `RB_ASSERT_HANDSHAKE(a_b_held, b_valid_i, b_ready_o, b_data_i)
  `RB_ASSERT_HANDSHAKE(a_out_held, valid_o, ready_i, data_o)
  `RB_ASSERT_KNOWN(a_valid_known, valid_o)
  `RB_COVER(c_both_waiting, a_valid_i && b_valid_i && !ready_i)

endmodule
