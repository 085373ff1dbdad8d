// Line CAM over the owner view, compared in F1 and resolved in F2.

`include "rb_assert.svh"

module rb_line_cam
  import rb_pkg::*;
#(
    parameter  int unsigned ENTRIES = HTIDS,
    localparam int unsigned INDEX_W = HTID_W
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // F1
    input  logic [ LINE_W-1:0]             lookup_line_i,
    input  logic [ENTRIES-1:0]             entry_valid_i,
    input  logic [ENTRIES-1:0][LINE_W-1:0] entry_line_i,
    // F2
    input  logic                           check_i,        // a request is in F2
    output logic                           hit_o,
    output logic [INDEX_W-1:0]             index_o
);

  logic [ENTRIES-1:0] match_d;
  logic [ENTRIES-1:0] match_q;

  // COMPARE
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      match_d[i] = entry_valid_i[i] && (entry_line_i[i] == lookup_line_i);
    end
  end

  // The match vector is reloaded every cycle, so a request held in F1 sees
  // the owner view of its last F1 cycle.
  always_ff @(posedge clk_i) begin
    match_q <= match_d;
  end

  // RESOLVE
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      index_o |= match_q[i] ? INDEX_W'(i) : '0;
    end
  end

  assign hit_o = |match_q;

  // CHECKS
  `RB_ASSERT_IMPL(OneOwnerPerLine, check_i, $onehot0(match_q))

endmodule
