// Two-level round-robin pick over an I/O port's order entries, with the fields of the winner.
`include "rb_assert.svh"

module rb_io_pick
  import rb_pkg::*;
#(
    parameter int N       = 132,
    parameter int FIELD_W = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [      N-1:0]              req_i,
    input  logic [      N-1:0][FIELD_W-1:0] fields_i,
    input  logic [      N-1:0]              others_i,      // candidates of the other picker
    input  logic [      N-1:0]              granted_i,     // grants of this cycle, used or not
    input  logic [      N-1:0]              taken_i,       // entries that leave this cycle
    input  logic                            advance_i,     // the grant of this cycle is used
    output logic                            valid_o,
    output logic [      N-1:0]              grant_o,
    output logic [      N-1:0]              candidates_o,
    output logic [FIELD_W-1:0]              fields_o       // zero without a grant
);

  // Each group of GROUP requesters registers one candidate, and the grant is
  // a round-robin pick among the groups' candidates, whose fields are then
  // read from the entries. A requester is thus offered a cycle after it
  // appears. The next candidate of a group is its first requester in
  // round-robin order that no picker grants in this cycle. Only a granted
  // entry can leave, so a group can supply a grant every cycle. A grant that
  // is not used only delays its entry by a cycle. The only entries of a group
  // that can be granted are its own candidate and the other picker's, so the
  // search is made four times beside each other, without either, without one
  // or without both, and the grants only choose the result.
  localparam int GROUP = 16;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam logic [PADDED-1:0] IN_RANGE = PADDED'({N{1'b1}});

  // lowest set bit above the pointer, else the lowest set bit
  function automatic logic [GROUP-1:0] pick_in_group(logic [GROUP-1:0] bits,
                                                     logic [GROUP-1:0] above);
    logic [GROUP-1:0] masked;
    masked = bits & above;
    if (masked != '0) return GROUP'(lowest_one(PREFIX_W'(masked), GROUP));
    return GROUP'(lowest_one(PREFIX_W'(bits), GROUP));
  endfunction

  // GROUP CANDIDATES
  logic [PADDED-1:0][FIELD_W-1:0] fields_padded;
  logic [GROUPS-1:0][  GROUP-1:0] requests;
  logic [GROUPS-1:0][  GROUP-1:0] others;
  logic [GROUPS-1:0][  GROUP-1:0] granted;
  logic [GROUPS-1:0][  GROUP-1:0] above_q;  // within each group, after its last leaver
  logic [GROUPS-1:0][  GROUP-1:0] candidate_q;
  logic [GROUPS-1:0][  GROUP-1:0] left_q;  // entries that left in the last cycle
  logic [GROUPS-1:0][  GROUP-1:0] candidate;
  logic [GROUPS-1:0][FIELD_W-1:0] candidate_fields;
  logic [GROUPS-1:0]              offered;

  assign requests = PADDED'(req_i);
  assign others   = PADDED'(others_i);
  assign granted  = PADDED'(granted_i);

  always_comb begin
    fields_padded = '0;
    for (int i = 0; i < N; i++) begin
      fields_padded[i] = fields_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      left_q      <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        logic own_granted;
        logic other_granted;
        own_granted   = (candidate[g] & granted[g]) != '0;
        other_granted = (others[g] & granted[g]) != '0;
        if (own_granted && other_granted) begin
          candidate_q[g] <= pick_in_group(requests[g] & ~candidate[g] & ~others[g], above_q[g]);
        end else if (own_granted) begin
          candidate_q[g] <= pick_in_group(requests[g] & ~candidate[g], above_q[g]);
        end else if (other_granted) begin
          candidate_q[g] <= pick_in_group(requests[g] & ~others[g], above_q[g]);
        end else begin
          candidate_q[g] <= pick_in_group(requests[g], above_q[g]);
        end
      end
      left_q <= PADDED'(taken_i);
    end
  end

  // Padding bits are masked so that a candidate is always an entry.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      candidate[g] = candidate_q[g] & IN_RANGE[g*GROUP+:GROUP];
      offered[g] = candidate[g] != '0;
      candidate_fields[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (candidate[g][i]) candidate_fields[g] = candidate_fields[g] | fields_padded[g*GROUP+i];
      end
    end
  end

  // GRANT
  logic [GROUPS-1:0] group_above_q;  // groups after the last granted one
  logic [GROUPS-1:0] group_masked;
  logic [GROUPS-1:0] first_masked;
  logic [GROUPS-1:0] first_offered;
  logic [GROUPS-1:0] win;

  // Bits past N in the last group are zero and dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */

  assign group_masked = offered & group_above_q;
  assign first_masked = GROUPS'(lowest_one(PREFIX_W'(group_masked), GROUPS));
  assign first_offered = GROUPS'(lowest_one(PREFIX_W'(offered), GROUPS));
  assign win = (group_masked != '0) ? first_masked : first_offered;

  always_comb begin
    fields_o = '0;
    for (int g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = win[g] ? candidate[g] : '0;
      if (win[g]) fields_o = fields_o | candidate_fields[g];
    end
  end

  assign grant_o = grant[N-1:0];
  assign candidates_o = N'(candidate);
  assign valid_o = offered != '0;

  // POINTERS
  // A group's pointer moves past an entry of the group that left, a cycle
  // late. The group pointer moves past the granted group a cycle after a
  // grant that was used, so advance_i drives one register instead of every
  // pointer bit.
  logic              advanced_q;
  logic [GROUPS-1:0] win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q       <= '1;
      group_above_q <= '1;
      advanced_q    <= 1'b0;
      win_q         <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (left_q[g] != '0) begin
          above_q[g] <= GROUP'(bits_above(PREFIX_W'(left_q[g]), GROUP));
        end
      end
      advanced_q <= advance_i && valid_o;
      win_q      <= win;
      if (advanced_q) begin
        group_above_q <= GROUPS'(bits_above(PREFIX_W'(win_q), GROUPS));
      end
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  logic [GROUPS-1:0] candidate_requests;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      candidate_requests[g] = !offered[g] ||
          ($onehot(candidate[g]) && ((candidate[g] & ~requests[g]) == '0));
    end
  end

  `RB_ASSERT(GrantOneHot, $onehot0(grant_o))
  `RB_ASSERT(GrantRequested, (grant_o & ~req_i) == '0)
  `RB_ASSERT(OfferedCandidatesRequest, &candidate_requests)
  `RB_ASSERT_IMPL(TakenIsGrant, advance_i && valid_o, (taken_i & ~grant_o) == '0)
  `RB_ASSERT(OwnGrantCounted, (grant_o & ~granted_i) == '0)
  `RB_ASSERT(GrantsAmongCandidates, (granted_i & ~(candidates_o | others_i)) == '0)
`endif

endmodule
