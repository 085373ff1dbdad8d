// Background filter scrubber: raises owed scrubs at the set interval and walks the sets.

`include "rb_assert.svh"

module rb_filter_scrub
  import rb_pkg::*;
#(
    localparam int INTERVAL_MIN = 16,  // a smaller INTERVAL acts as this
    localparam int FORCE_AGE = 64,  // an owed scrub this old is forced
    localparam int OWED_MAX = 2,
    localparam int OWED_W = $clog2(OWED_MAX + 1),
    localparam int AGE_W = $clog2(FORCE_AGE + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_done_i,

    // REGISTERS
    input  logic                        enable_i,
    input  logic [SCRUB_INTERVAL_W-1:0] interval_i,
    input  logic                        interval_write_i,  // interval_i was written this cycle
    output logic [           SET_W-1:0] set_o,
    output logic [  SCRUB_PASSES_W-1:0] passes_o,

    // ARBITER
    output logic owed_o,
    output logic forced_o,
    input  logic issue_i
);

  localparam logic [SET_W-1:0] LAST_SET = SET_W'(FILTER_SETS - 1);

  function automatic logic [AGE_W-1:0] age_step(logic [AGE_W-1:0] age);
    return (age == AGE_W'(FORCE_AGE)) ? age : age + 1'b1;
  endfunction

  // INTERVAL
  logic                        running;
  logic [SCRUB_INTERVAL_W-1:0] period;
  logic [SCRUB_INTERVAL_W-1:0] count_d;
  logic [SCRUB_INTERVAL_W-1:0] count_q;  // cycles left to the next raise
  logic                        raise;

  assign running = enable_i && sweep_done_i;
  assign period = (interval_i < SCRUB_INTERVAL_W'(INTERVAL_MIN)) ?
      SCRUB_INTERVAL_W'(INTERVAL_MIN) : interval_i;
  assign raise = running && !interval_write_i && (count_q == SCRUB_INTERVAL_W'(1));

  // While the scrubber does not run, the counter is kept loaded with E, so
  // the first raise comes E cycles after it starts. A write while it runs
  // counts its own cycle, as the first cycle of a start does.
  always_comb begin
    if (!running) begin
      count_d = period;
    end else if (interval_write_i) begin
      count_d = period - 1'b1;
    end else if (raise) begin
      count_d = period;
    end else begin
      count_d = count_q - 1'b1;
    end
  end

  // OWED SCRUBS
  // Slot 0 holds the age of the oldest owed scrub and slot 1 that of the
  // second. A raise in the cycle the oldest issues takes the place it frees.
  logic [  OWED_W-1:0]            owed_d;
  logic [  OWED_W-1:0]            owed_q;
  logic [OWED_MAX-1:0][AGE_W-1:0] age_d;
  logic [OWED_MAX-1:0][AGE_W-1:0] age_q;
  logic                           owed_flag_q;
  logic                           forced_flag_q;

  always_comb begin
    owed_d = owed_q;
    for (int k = 0; k < OWED_MAX; k++) age_d[k] = age_step(age_q[k]);

    if (issue_i) begin
      owed_d   = owed_q - 1'b1;
      age_d[0] = age_d[1];
      age_d[1] = '0;
    end

    if (raise && owed_d != OWED_W'(OWED_MAX)) begin
      if (owed_d == '0) age_d[0] = '0;
      else age_d[1] = '0;
      owed_d = owed_d + 1'b1;
    end

    if (!running) owed_d = '0;
    if (owed_d < OWED_W'(2)) age_d[1] = '0;
    if (owed_d == '0) age_d[0] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= SCRUB_INTERVAL_RESET;
      owed_q        <= '0;
      age_q         <= '0;
      owed_flag_q   <= 1'b0;
      forced_flag_q <= 1'b0;
    end else begin
      count_q <= count_d;
      owed_q <= owed_d;
      age_q <= age_d;
      owed_flag_q <= owed_d != '0;
      forced_flag_q <= (owed_d == OWED_W'(OWED_MAX)) ||
          ((owed_d != '0) && (age_d[0] == AGE_W'(FORCE_AGE)));
    end
  end

  // The flags leave from flops. ENABLE gates them, so that no scrub issues in
  // the cycle a disable takes effect, when the owed scrubs are dropped.
  assign owed_o   = owed_flag_q && enable_i;
  assign forced_o = forced_flag_q && enable_i;

  // SET POINTER AND PASSES
  // The grant reaches issue_i late in its cycle, so it only selects between
  // flops. The count plus one is kept ready in a register of its own, which
  // is exact because two wraps are at least FILTER_SETS issues apart.
  logic [         SET_W-1:0] set_q;
  logic [SCRUB_PASSES_W-1:0] passes_q;
  logic [SCRUB_PASSES_W-1:0] passes_next_q;  // passes_q + 1
  logic                      wrap;

  assign wrap = issue_i && (set_q == LAST_SET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q         <= '0;
      passes_q      <= '0;
      passes_next_q <= SCRUB_PASSES_W'(1);
    end else begin
      passes_next_q <= passes_q + 1'b1;
      if (wrap) passes_q <= passes_next_q;
      if (issue_i) set_q <= (set_q == LAST_SET) ? '0 : set_q + 1'b1;
    end
  end

  assign set_o    = set_q;
  assign passes_o = passes_q;

  // CHECKS
  `RB_ASSERT(OwedAtMostTwo, owed_q <= OWED_W'(OWED_MAX))
  `RB_ASSERT(SetInRange, {1'b0, set_q} < (SET_W + 1)'(FILTER_SETS))
  `RB_ASSERT_IMPL(NoIssueWhileStopped, issue_i, enable_i && sweep_done_i)
  `RB_ASSERT_IMPL(NoIssueWithoutOwed, issue_i, owed_q != '0 && owed_o)
  `RB_ASSERT(OwedFlagMatches, owed_flag_q == (owed_q != '0))
  `RB_ASSERT_IMPL(ForcedNeedsOwed, forced_o, owed_o)
  `RB_ASSERT_IMPL(AgesInOrder, owed_q == OWED_W'(OWED_MAX), age_q[1] <= age_q[0])
  `RB_ASSERT(CountWithinPeriod, count_q != '0)
  `RB_ASSERT_KNOWN(ControlKnown, {enable_i, interval_write_i, issue_i, sweep_done_i})
  `RB_ASSERT_KNOWN(FlagsKnown, {owed_o, forced_o})
  `RB_ASSERT_IMPL(NextPassReady, wrap, passes_next_q == passes_q + 1'b1)

endmodule
