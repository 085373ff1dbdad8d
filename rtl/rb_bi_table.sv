// Back-invalidation entry records: victim lines taken from the filter and their handover trackers.
module rb_bi_table
  import rb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // F4 take and F5 commit
    input logic take_bi_i,
    output logic bi_free_ok_o,
    output logic [HTID_W-1:0] bi_free_id_o,
    input logic commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_commit_t commit_i,  // shared bus, only victim fields read
    /* verilator lint_on UNUSEDSIGNAL */
    // owner view of the victim lines
    output logic [BI_ENTRIES-1:0] owner_valid_o,
    output logic [BI_ENTRIES-1:0][LINE_W-1:0] owner_line_o
);

  typedef enum logic [1:0] {
    BI_FREE  = 2'd0,
    BI_TAKEN = 2'd1,  // chosen at F4, record arrives with the commit
    BI_HOLD  = 2'd2   // owns the victim line
  } bi_state_e;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    rb_fentry_t        entry;
    logic [HTID_W-1:0] handover_htid;
  } bi_record_t;

  function automatic logic [BI_ENTRIES-1:0] above_any(logic [BI_ENTRIES-1:0] bits);
    logic [BI_ENTRIES-1:0] prefix;
    prefix = bits << 1;
    for (int shift = 1; shift < BI_ENTRIES; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  bi_state_e  [BI_ENTRIES-1:0] state_q;
  bi_state_e  [BI_ENTRIES-1:0] state_d;
  // The records wait for the snooping engine, which reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  bi_record_t [BI_ENTRIES-1:0] record_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [BI_ENTRIES-1:0] free_d;
  logic       [BI_ENTRIES-1:0] lowest;
  logic       [      BI_W-1:0] free_idx_q;
  logic                        free_ok_q;
  logic       [      BI_W-1:0] free_idx_d;
  logic       [      BI_W-1:0] victim_idx;
  logic                        victim;

  assign victim     = commit_valid_i && commit_i.victim_valid;
  assign victim_idx = BI_W'(commit_i.victim_bi - HTID_W'(TRACKERS));

  // ENTRY STATE
  always_comb begin
    state_d = state_q;
    if (take_bi_i) state_d[free_idx_q] = BI_TAKEN;
    if (victim) state_d[victim_idx] = BI_HOLD;
  end

  always_comb begin
    for (int i = 0; i < BI_ENTRIES; i++) free_d[i] = state_d[i] == BI_FREE;
  end

  // Picked from the next state so that an entry taken this cycle is never offered again.
  assign lowest = free_d & ~above_any(free_d);

  always_comb begin
    free_idx_d = '0;
    for (int i = 0; i < BI_ENTRIES; i++) begin
      if (lowest[i]) free_idx_d = free_idx_d | BI_W'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {BI_ENTRIES{BI_FREE}};
      free_idx_q <= '0;
      free_ok_q  <= 1'b1;
    end else begin
      state_q    <= state_d;
      free_idx_q <= free_idx_d;
      free_ok_q  <= |free_d;
    end
  end

  // RECORDS
  always_ff @(posedge clk_i) begin
    if (victim) begin
      record_q[victim_idx] <= '{
          line: commit_i.victim_line,
          entry: commit_i.victim_entry,
          handover_htid: commit_i.handover_htid
      };
    end
  end

  // OUTPUTS
  assign bi_free_ok_o = free_ok_q;
  assign bi_free_id_o = HTID_W'(TRACKERS) + HTID_W'(free_idx_q);

  always_comb begin
    for (int i = 0; i < BI_ENTRIES; i++) begin
      owner_valid_o[i] = state_q[i] == BI_HOLD;
      owner_line_o[i]  = record_q[i].line;
    end
  end

  `include "rb_assert.svh"
  `RB_ASSERT_IMPL(a_take_when_free, take_bi_i, free_ok_q && state_q[free_idx_q] == BI_FREE)
  `RB_ASSERT_IMPL(a_victim_in_range, victim,
                  commit_i.victim_bi >= HTID_W'(TRACKERS) && commit_i.victim_bi < HTID_W'(HTIDS))
  `RB_ASSERT_IMPL(a_victim_taken, victim, state_q[victim_idx] == BI_TAKEN)

endmodule
