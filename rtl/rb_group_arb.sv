// Two-level round-robin arbiter that picks a group from a registered group-request vector.
module rb_group_arb
  import rb_pkg::*;
#(
    parameter int N = 128,
    parameter int GROUP = 16,  // a power of two
    parameter bit GATED = 1'b0,  // a request may drop before its grant
    localparam int GROUPS = (N + GROUP - 1) / GROUP,
    localparam int PADDED = GROUPS * GROUP,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int INNER_W = (GROUP > 1) ? $clog2(GROUP) : 1,
    localparam int GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,      // cleared the cycle after its grant
    input  logic             advance_i,  // a grant of this cycle will be used
    output logic             valid_o,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] idx_o
);

  // At least two bits set, as a pairwise tree of (any, two) flags.
  function automatic logic two_or_more(logic [GROUP-1:0] bits);
    logic [GROUP-1:0] any;
    logic [GROUP-1:0] two;
    any = bits;
    two = '0;
    for (int span = 1; span < GROUP; span = span * 2) begin
      for (int i = 0; i + span < GROUP; i = i + 2 * span) begin
        two[i] = two[i] | two[i+span] | (any[i] & any[i+span]);
        any[i] = any[i] | any[i+span];
      end
    end
    return two[0];
  endfunction

  `include "rb_assert.svh"

  if (GROUPS == 1) begin : g_flat
    rb_rr_arb #(
        .N(N)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_i),
        .advance_i(advance_i),
        .valid_o  (valid_o),
        .grant_o  (grant_o),
        .idx_o    (idx_o)
    );
  end else begin : g_grouped
    logic [     GROUPS-1:0][  GROUP-1:0] req;
    logic [     GROUPS-1:0][  GROUP-1:0] inner_grant;
    logic [     GROUPS-1:0][INNER_W-1:0] inner_idx;
    logic [     GROUPS-1:0]              any;
    logic                                idle;
    logic [     GROUPS-1:0]              win_flagged;
    logic [     GROUPS-1:0]              win_first;
    logic [     GROUPS-1:0]              win;
    logic [GROUP_IDX_W-1:0]              win_idx;
    logic [     GROUPS-1:0]              group_d;
    logic [     GROUPS-1:0]              group_q;  // group had a request left for this cycle
    logic [     GROUPS-1:0][  GROUP-1:0] grant;
    logic [    INNER_W-1:0]              picked_inner;

    assign req = PADDED'(req_i);

    // GROUP PICK
    // The group is picked from last cycle's flags, so it is known early in the cycle and fans
    // out to every requester before the requests settle.
    rb_rr_arb #(
        .N(GROUPS)
    ) u_group_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (group_q),
        .advance_i(advance_i),
        .valid_o  (),
        .grant_o  (win_flagged),
        .idx_o    ()
    );

    // With no flag up the lowest group with a request wins at once, so a request into an idle
    // arbiter costs no cycle. The pointers stay put on such a pick, because their enables would
    // otherwise wait for the requests. Groups it passes over are flagged for the next cycle.
    assign idle      = !(|group_q);
    assign win_first = GROUPS'(lowest_one(PREFIX_W'(any), GROUPS));
    assign win       = idle ? win_first : win_flagged;

    always_comb begin
      win_idx = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (win[g]) win_idx = win_idx | GROUP_IDX_W'(g);
      end
    end

    // PICK WITHIN EACH GROUP
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      rb_rr_arb #(
          .N(GROUP)
      ) u_arb (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .req_i    (req[g]),
          .advance_i(advance_i && win_flagged[g]),
          .valid_o  (any[g]),
          .grant_o  (inner_grant[g]),
          .idx_o    (inner_idx[g])
      );
    end

    always_comb begin
      picked_inner = '0;
      for (int g = 0; g < GROUPS; g++) begin
        grant[g] = win[g] ? inner_grant[g] : '0;
        picked_inner |= win[g] ? inner_idx[g] : '0;
      end
    end

    // A gate that closes takes requests away without a grant, so a flagged group can be empty
    // and its pick is then lost.
    if (GATED) begin : g_gated_valid
      assign valid_o = |(win & any);
    end else begin : g_held_valid
      assign valid_o = !idle || (|any);
    end
    assign grant_o = N'(grant);
    assign idx_o   = IDX_W'({win_idx, picked_inner});

    // GROUP FLAGS
    // A flag says that the group will still have a request in the next cycle. The request
    // granted now is still set in that cycle but is cleared by the requester, so a winning group
    // keeps its flag only with a second request. Requests are held until granted, so a flag is
    // never stale unless GATED.
    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        group_d[g] = (advance_i && win[g]) ? two_or_more(req[g]) : any[g];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q <= '0;
      end else begin
        group_q <= group_d;
      end
    end

    // requests left after this cycle's grant
    logic [GROUPS-1:0] left;

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        left[g] = |(req[g] & ~((advance_i && valid_o) ? grant[g] : '0));
      end
    end

    `RB_ASSERT_NEXT(a_flag_from_request, 1'b1, (group_q & ~$past(left)) == '0)
    if (!GATED) begin : g_held_checks
      `RB_ASSERT(a_flag_has_request, (group_q & ~any) == '0)
      `RB_ASSERT_IMPL(a_flagged_group_wins, !idle, win == win_flagged && |(win & any))
    end
  end

  `RB_ASSERT(a_grant_onehot, $onehot0(grant_o))
  `RB_ASSERT(a_grant_requested, (grant_o & ~req_i) == '0)
  `RB_ASSERT(a_valid_is_grant, valid_o == (grant_o != '0))
  if (!GATED) begin : g_held_request
    `RB_ASSERT_NEXT(a_request_held, 1'b1, ($past(req_i & ~(advance_i ? grant_o : '0)
                    ) & ~req_i) == '0)
  end
  `RB_ASSERT_NEXT(a_grant_cleared, advance_i && valid_o, (req_i & $past(grant_o)) == '0)

endmodule
