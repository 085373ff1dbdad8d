// Filter write queue: one encoded row per set, drained out of order into idle banks.

`include "rb_assert.svh"

module rb_filter_wq
  import rb_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // F5 insert
    input  logic                                insert_valid_i,
    input  logic [       SET_W-1:0]             insert_set_i,
    input  logic [      FROW_W-1:0]             insert_row_i,
    // F1 overlay
    input  logic [       SET_W-1:0]             lookup_set_i,
    output logic                                lookup_hit_o,
    output logic [      FROW_W-1:0]             lookup_row_o,
    // bank read issued from A1 this cycle
    input  logic                                read_valid_i,
    input  logic [      BANK_W-1:0]             read_bank_i,
    // bank writes
    output logic [FILTER_BANKS-1:0]             drain_valid_o,
    output logic [FILTER_BANKS-1:0][ ROW_W-1:0] drain_row_o,
    output logic [FILTER_BANKS-1:0][FROW_W-1:0] drain_data_o,
    output logic                                full_next_o
);

  logic [     WQ_ROWS-1:0]              valid_q;
  logic [     WQ_ROWS-1:0][  SET_W-1:0] set_q;
  logic [     WQ_ROWS-1:0][ FROW_W-1:0] row_q;

  logic [FILTER_BANKS-1:0][WQ_ROWS-1:0] drain_pick;
  logic [     WQ_ROWS-1:0]              draining;
  logic [     WQ_ROWS-1:0]              lookup_match;
  logic [     WQ_ROWS-1:0]              merge;
  logic [     WQ_ROWS-1:0]              open;
  logic [     WQ_ROWS-1:0]              slot;
  logic [     WQ_ROWS-1:0]              write;
  logic [     WQ_ROWS-1:0]              valid_d;
  logic                                 duplicate_set;

  // F1 OVERLAY
  always_comb begin
    lookup_row_o = '0;
    for (int unsigned e = 0; e < WQ_ROWS; e++) begin
      lookup_match[e] = valid_q[e] && (set_q[e] == lookup_set_i);
      lookup_row_o |= lookup_match[e] ? row_q[e] : '0;
    end
  end

  assign lookup_hit_o = |lookup_match;

  // DRAIN CHOICE
  // Each bank that A1 is not reading takes its lowest queued row.
  logic [FILTER_BANKS-1:0][WQ_ROWS-1:0] bank_pick;

  always_comb begin
    bank_pick = '0;
    for (int unsigned b = 0; b < FILTER_BANKS; b++) begin
      for (int e = WQ_ROWS - 1; e >= 0; e--) begin
        if (valid_q[e] && (bank_of(set_q[e]) == BANK_W'(b))) begin
          bank_pick[b]    = '0;
          bank_pick[b][e] = 1'b1;
        end
      end
    end
    for (int unsigned b = 0; b < FILTER_BANKS; b++) begin
      drain_pick[b] = (read_valid_i && (read_bank_i == BANK_W'(b))) ? '0 : bank_pick[b];
    end
  end

  // Row and data follow the queue alone, so the read bank gates only the valid
  // and stays off the wide path to the macros.
  always_comb begin
    draining = '0;
    for (int unsigned b = 0; b < FILTER_BANKS; b++) begin
      draining |= drain_pick[b];
      drain_valid_o[b] = |drain_pick[b];
      drain_row_o[b]   = '0;
      drain_data_o[b]  = '0;
      for (int unsigned e = 0; e < WQ_ROWS; e++) begin
        drain_row_o[b] |= bank_pick[b][e] ? row_of(set_q[e]) : '0;
        drain_data_o[b] |= bank_pick[b][e] ? row_q[e] : '0;
      end
    end
  end

  // INSERT
  // A row for a queued set overwrites that entry, and stays queued even if
  // the old contents drain in the same cycle.
  always_comb begin
    for (int unsigned e = 0; e < WQ_ROWS; e++) begin
      merge[e] = valid_q[e] && (set_q[e] == insert_set_i);
      open[e]  = !valid_q[e] || draining[e];
    end
    slot = '0;
    if (|merge) begin
      slot = merge;
    end else begin
      for (int e = WQ_ROWS - 1; e >= 0; e--) begin
        if (open[e]) begin
          slot    = '0;
          slot[e] = 1'b1;
        end
      end
    end
    write   = insert_valid_i ? slot : '0;
    valid_d = (valid_q & ~draining) | write;
  end

  // FULL NEXT CYCLE
  // The full flag is worked out for every bank that A1 could be reading, from
  // the queue alone, and picked by the read bank at the end. That keeps the
  // read bank and the insert set off the long drain and slot logic. With at
  // most one hole left, the queue stays full when an insert fills that hole or
  // rewrites the row that drains.
  logic [FILTER_BANKS-1:0] full_case;  // A1 reads that bank
  logic                    full_idle;  // A1 reads no bank
  logic                    any_merge;

  always_comb begin
    logic               one_left;
    logic [WQ_ROWS-1:0] holes;
    any_merge = |merge;
    for (int unsigned x = 0; x <= FILTER_BANKS; x++) begin
      holes = ~valid_q;
      for (int unsigned b = 0; b < FILTER_BANKS; b++) begin
        if (b != x) begin
          holes |= bank_pick[b];
        end
      end
      one_left = insert_valid_i && holes != '0 && (holes & (holes - 1'b1)) == '0 && (!any_merge || |(holes & merge));
      if (x == FILTER_BANKS) begin
        full_idle = (holes == '0) || one_left;
      end else begin
        full_case[x] = (holes == '0) || one_left;
      end
    end
  end

  assign full_next_o = read_valid_i ? full_case[read_bank_i] : full_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < WQ_ROWS; e++) begin
      if (write[e]) begin
        set_q[e] <= insert_set_i;
        row_q[e] <= insert_row_i;
      end
    end
  end

  // CHECKS
  always_comb begin
    duplicate_set = 1'b0;
    for (int unsigned e = 0; e < WQ_ROWS; e++) begin
      for (int unsigned f = e + 1; f < WQ_ROWS; f++) begin
        duplicate_set |= valid_q[e] && valid_q[f] && (set_q[e] == set_q[f]);
      end
    end
  end

  `RB_ASSERT(OneRowPerSet, !duplicate_set)
  `RB_ASSERT_IMPL(InsertFindsSlot, insert_valid_i, $onehot(slot))
  `RB_ASSERT(FullNextMatches, full_next_o == &valid_d)
  `RB_ASSERT(LookupOneHit, $onehot0(lookup_match))
  `RB_ASSERT_IMPL(ReadBankNotDrained, read_valid_i, !drain_valid_o[read_bank_i])
  `RB_ASSERT_KNOWN(InsertValidKnown, insert_valid_i)
  `RB_COVER(QueueFull, &valid_q)
  `RB_COVER(MergeWhileDraining, insert_valid_i && |(merge & draining))

endmodule
