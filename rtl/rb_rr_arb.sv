// Round-robin arbiter with a registered priority pointer.
module rb_rr_arb
  import rb_pkg::*;
#(
    parameter int N = 4,
    parameter bit LATE_POINTER = 1'b0,  // the pointer follows a grant a cycle late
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

  // The pick is the lowest requester above the pointer, else the lowest of
  // all. It is found in groups of GROUP requesters and across the groups, so
  // the choice between the two vectors reaches each group once and fans out
  // from there, rather than driving every grant and pointer bit itself.
  localparam int GROUP = 16;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;

  logic [     N-1:0]            above_q;  // requesters after the last grant
  logic [GROUPS-1:0][GROUP-1:0] masked;
  logic [GROUPS-1:0][GROUP-1:0] all;
  logic [GROUPS-1:0][GROUP-1:0] above_masked;  // within each group
  logic [GROUPS-1:0][GROUP-1:0] above_all;
  logic [GROUPS-1:0]            any_masked;
  logic [GROUPS-1:0]            any_all;
  logic [GROUPS-1:0]            groups_above_masked;
  logic [GROUPS-1:0]            groups_above_all;
  logic                         wrap;
  logic [GROUPS-1:0]            win_masked;  // group holds the grant, from the masked vector
  logic [GROUPS-1:0]            win_all;  // group holds the grant, after a wrap
  logic [GROUPS-1:0]            groups_above_win;
  logic [GROUPS-1:0]            first_masked;  // lowest group with a masked requester
  logic [GROUPS-1:0]            first_all;

  // Bits past N in the last group are zero and dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0][GROUP-1:0] grant;
  logic [GROUPS-1:0][GROUP-1:0] above_next;
  logic [GROUPS-1:0][GROUP-1:0] next_masked;
  logic [GROUPS-1:0][GROUP-1:0] next_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // PICK
  assign masked = PADDED'(req_i & above_q);
  assign all    = PADDED'(req_i);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      above_masked[g] = GROUP'(bits_above(PREFIX_W'(masked[g]), GROUP));
      above_all[g]    = GROUP'(bits_above(PREFIX_W'(all[g]), GROUP));
      any_masked[g]   = |masked[g];
      any_all[g]      = |all[g];
    end
  end

  assign groups_above_masked = GROUPS'(bits_above(PREFIX_W'(any_masked), GROUPS));
  assign groups_above_all    = GROUPS'(bits_above(PREFIX_W'(any_all), GROUPS));
  assign wrap                = !(|any_masked);
  assign win_masked          = wrap ? '0 : any_masked & ~groups_above_masked;
  assign win_all             = wrap ? any_all & ~groups_above_all : '0;
  assign groups_above_win    = wrap ? groups_above_all : groups_above_masked;
  assign first_masked        = any_masked & ~groups_above_masked;
  assign first_all           = any_all & ~groups_above_all;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      grant[g] = ({GROUP{win_masked[g]}} & masked[g] & ~above_masked[g])
               | ({GROUP{win_all[g]}} & all[g] & ~above_all[g]);
      above_next[g] = {GROUP{groups_above_win[g]}}
                    | ({GROUP{win_masked[g]}} & above_masked[g])
                    | ({GROUP{win_all[g]}} & above_all[g]);
      next_masked[g] = {GROUP{groups_above_masked[g]}}
                     | ({GROUP{first_masked[g]}} & above_masked[g]);
      next_all[g] = {GROUP{groups_above_all[g]}} | ({GROUP{first_all[g]}} & above_all[g]);
    end
  end

  assign grant_o = N'(grant);
  assign valid_o = |req_i;

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) idx_o = idx_o | IDX_W'(i);
    end
  end

  // POINTER
  // The bits above a vector's lowest one are the bits above its grant, so the
  // pointer loads the prefixes of the winning vector instead of waiting for the grant.
  // A wide arbiter loads the prefixes of both vectors and registers the wrap
  // choice, which is then made early in the next cycle. Its fanout to every
  // pointer bit costs more than that mux once there are WIDE requesters.
  localparam int WIDE = 64;

  // A late pointer keeps every cycle's next pointer and loads it a cycle
  // later if that cycle's grant was used, so the advance input drives one
  // register instead of every pointer bit. In the cycle after a grant the
  // pointer is still the one before it, which is only fair to requesters that
  // drop their request as soon as they are granted.
  if (LATE_POINTER) begin : g_late
    logic         advanced_q;
    logic [N-1:0] above_next_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        advanced_q   <= 1'b0;
        above_next_q <= '1;
        above_q      <= '1;
      end else begin
        advanced_q   <= advance_i && valid_o;
        above_next_q <= N'(above_next);
        if (advanced_q) begin
          above_q <= above_next_q;
        end
      end
    end
  end else if (N >= WIDE) begin : g_wide
    logic                         wrap_q;
    logic [GROUPS-1:0][GROUP-1:0] next_masked_q;
    logic [GROUPS-1:0][GROUP-1:0] next_all_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrap_q        <= 1'b0;
        next_masked_q <= '1;
        next_all_q    <= '1;
      end else if (advance_i && valid_o) begin
        wrap_q        <= wrap;
        next_masked_q <= next_masked;
        next_all_q    <= next_all;
      end
    end

    assign above_q = N'(wrap_q ? next_all_q : next_masked_q);
  end else begin : g_narrow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        above_q <= '1;
      end else if (advance_i && valid_o) begin
        above_q <= N'(above_next);
      end
    end
  end

  // CHECKS
  logic [N-1:0] after_pointer;  // requesters after the pointer
  logic [N-1:0] round_robin;  // pick of the round-robin rule

  assign after_pointer = req_i & above_q;
  assign round_robin = (after_pointer != '0) ? N'(lowest_one(
      PREFIX_W'(after_pointer), N
  )) : N'(lowest_one(
      PREFIX_W'(req_i), N
  ));

  `include "rb_assert.svh"
  `RB_ASSERT(a_prefix_width, N <= PREFIX_W)
  `RB_ASSERT(a_grant_onehot, $onehot0(grant_o))
  `RB_ASSERT(a_grant_requested, (grant_o & ~req_i) == '0)
  `RB_ASSERT_IMPL(a_grant_when_request, |req_i, |grant_o)
  `RB_ASSERT_IMPL(a_pointer_above_grant, valid_o, N'(above_next) == N'(bits_above(
                  PREFIX_W'(grant_o), N)))
  `RB_ASSERT_IMPL(a_grant_round_robin, valid_o, grant_o == round_robin)

endmodule
