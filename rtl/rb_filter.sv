// Snoop filter pipeline to F3: bank RAMs, SECDED, write queue, line CAM and forwarding.

`include "rb_assert.svh"

module rb_filter
  import rb_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // pipeline entry
    input  logic                                    a1_valid_i,
    input  rb_pipe_tag_t                            a1_tag_i,
    input  rb_req_t                                 f1_req_i,
    output logic                                    hold_o,
    output logic                                    sweep_done_o,
    // owner view
    input  logic         [   HTIDS-1:0]             owner_valid_i,
    input  logic         [   HTIDS-1:0][LINE_W-1:0] owner_line_i,
    input  logic         [TRACKERS-1:0]             pin_valid_i,
    input  logic         [TRACKERS-1:0][ WAY_W-1:0] pin_way_i,
    input  logic         [TRACKERS-1:0]             gift_valid_i,
    input  logic         [TRACKERS-1:0][ WAY_W-1:0] gift_way_i,
    input  logic         [TRACKERS-1:0][HTID_W-1:0] gift_from_htid_i,
    // tracker pool
    input  logic         [  HTID_W-1:0]             alloc_htid_i,
    input  logic                                    handover_ok_i,
    input  logic         [  HTID_W-1:0]             handover_htid_i,
    output logic                                    take_alloc_o,
    output logic                                    take_handover_o,
    output logic                                    drop_reservation_o,
    // BI table
    input  logic                                    bi_free_ok_i,
    input  logic         [  HTID_W-1:0]             bi_free_id_i,
    output logic                                    take_bi_o,
    // commit
    output logic                                    commit_valid_o,
    output rb_commit_t                              commit_o,
    output logic                                    commit_pin_o,        // htid pins commit_o.way
    output logic         [  HTID_W-1:0]             commit_owner_o,      // tracker taking the line
    // error injection
    input  logic                                    ecc_inject_valid_i,
    input  logic         [   SET_W-1:0]             ecc_inject_set_i,
    input  logic         [   WAY_W-1:0]             ecc_inject_way_i,
    input  logic         [ FCODE_W-1:0]             ecc_inject_mask_i,
    output logic                                    ecc_inject_done_o,
    // errors
    output logic                                    err_valid_o,
    output rb_err_t                                 err_o,
    // a scrub invalidated an uncorrectable way
    output logic                                    scrub_free_valid_o,
    output logic         [   SET_W-1:0]             scrub_free_set_o,

    // stash partition check
    input logic [    AGENTS-1:0][PART_W-1:0] agent_part_i,
    input logic [  IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input logic [PARTITIONS-1:0]             stash_cross_i
);

  function automatic rb_filter_owner_t forward_owner(
      rb_filter_owner_t owner, logic older_valid, rb_filter_owned_t older, logic [LINE_W-1:0] line);
    rb_filter_owner_t result;
    result = owner;
    if (older_valid && older.line == line) begin
      result = '{valid: 1'b1, htid: older.line_owner};
    end
    if (older_valid && older.victim_valid && older.victim_line == line) begin
      result = '{valid: 1'b1, htid: older.victim_bi};
    end
    return result;
  endfunction

  // SWEEP AND HOLD
  logic             sweep_done_q;
  logic [ROW_W-1:0] sweep_row_q;
  logic             sweep_last;
  logic             hold_q;
  logic             wq_full_next;

  assign sweep_last = (sweep_row_q == ROW_W'(ROWS_PER_BANK - 1));

  // Hold comes up with reset, so nothing enters before the sweep ends, and
  // later whenever the write queue will be full, so every bank drains once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_row_q  <= '0;
      hold_q       <= 1'b1;
    end else begin
      if (!sweep_done_q) begin
        sweep_row_q <= sweep_row_q + ROW_W'(1);
        if (sweep_last) begin
          sweep_done_q <= 1'b1;
        end
      end
      hold_q <= !(sweep_done_q || sweep_last) || wq_full_next;
    end
  end

  assign hold_o = hold_q;
  assign sweep_done_o = sweep_done_q;

  // A1 BANK READ
  logic              a1_read;
  logic [BANK_W-1:0] a1_bank;
  logic [ ROW_W-1:0] a1_row;

  assign a1_read = a1_valid_i && !hold_q;
  assign a1_bank = bank_of(set_of(a1_tag_i.line));
  assign a1_row  = row_of(set_of(a1_tag_i.line));

  // STAGE STATE
  logic                          f1_valid_q;
  logic                          f1_fresh_q;  // row comes from the RAM this cycle
  logic                          f2_valid_q;
  logic                          f3_valid_q;
  logic                          hist_valid_q;

  rb_pipe_tag_t                  f1_tag_q;
  rb_pipe_tag_t                  f2_tag_q;
  rb_pipe_tag_t                  f3_tag_q;
  rb_req_t                       f2_req_q;
  rb_req_t                       f3_req_q;

  // F4, F5 and the cycle after it, for forwarding. The rows forward from
  // every row write and the owners only from request commits.
  logic                          f4_write;
  logic             [LINE_W-1:0] f4_line;
  logic                          f5_write;
  rb_frow_t                      f5_row;
  rb_filter_fwd_t                f5_fwd;
  logic             [FROW_W-1:0] f5_code;
  rb_frow_t                      hist_row_q;
  rb_filter_owned_t              hist_owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q   <= 1'b0;
      f1_fresh_q   <= 1'b0;
      f2_valid_q   <= 1'b0;
      f3_valid_q   <= 1'b0;
      hist_valid_q <= 1'b0;
    end else begin
      if (!hold_q) begin
        f1_valid_q <= a1_valid_i;
      end
      f1_fresh_q   <= !hold_q;
      f2_valid_q   <= f1_valid_q && !hold_q;
      f3_valid_q   <= f2_valid_q;
      hist_valid_q <= commit_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_q) begin
      f1_tag_q <= a1_tag_i;
    end
  end

  // BANKS
  logic [FILTER_BANKS-1:0]             drain_valid;
  logic [FILTER_BANKS-1:0][ ROW_W-1:0] drain_row;
  logic [FILTER_BANKS-1:0][FROW_W-1:0] drain_data;
  logic [FILTER_BANKS-1:0][FROW_W-1:0] bank_rdata;
  logic [FILTER_BANKS-1:0]             inject_bank;
  logic [FILTER_BANKS-1:0]             inject_match;  // inject_bank before the drain valid
  logic                                inject_armed_q;
  logic [       SET_W-1:0]             inject_set_q;
  logic [      FROW_W-1:0]             inject_mask_q;

  // Injection flips bits of the chosen way in the next write of the chosen
  // set, so the error sits in the RAM and is found by the next read of it.
  always_comb begin
    for (int b = 0; b < FILTER_BANKS; b++) begin
      inject_match[b] = inject_armed_q && sweep_done_q && bank_of(inject_set_q) == BANK_W'(b) &&
          drain_row[b] == row_of(inject_set_q);
      inject_bank[b] = inject_match[b] && drain_valid[b];
    end
  end

  // Done leaves from a register; the request that caused it stays disarmed
  // until the register block drops it a cycle later.
  logic inject_now;
  logic inject_spent_q;
  logic inject_done_q;

  assign inject_now = |inject_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= 1'b0;
      inject_spent_q <= 1'b0;
      inject_done_q  <= 1'b0;
      inject_set_q   <= '0;
      inject_mask_q  <= '0;
    end else begin
      inject_armed_q <= ecc_inject_valid_i && !inject_now && !inject_spent_q;
      inject_spent_q <= ecc_inject_valid_i && (inject_now || inject_spent_q);
      inject_done_q  <= inject_now;
      inject_set_q   <= ecc_inject_set_i;
      inject_mask_q  <= FROW_W'(ecc_inject_mask_i) << (FCODE_W * int'(ecc_inject_way_i));
    end
  end

  assign ecc_inject_done_o = inject_done_q;

  for (genvar b = 0; b < FILTER_BANKS; b++) begin : g_bank
    logic              write;
    logic [ ROW_W-1:0] write_row;
    logic [FROW_W-1:0] write_data;

    assign write = !sweep_done_q || drain_valid[b];
    assign write_row = sweep_done_q ? drain_row[b] : sweep_row_q;
    assign write_data = !sweep_done_q ? '0 :
                        inject_match[b] ? (drain_data[b] ^ inject_mask_q) : drain_data[b];

    rb_filter_bank u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (a1_read && (a1_bank == BANK_W'(b))),
        .read_row_i  (a1_row),
        .write_i     (write),
        .write_row_i (write_row),
        .write_data_i(write_data),
        .read_data_o (bank_rdata[b])
    );
  end

  // F1: BANK SELECT AND OVERLAY
  logic [ SET_W-1:0] f1_set;
  logic              wq_hit;
  logic [FROW_W-1:0] wq_row;
  logic [FROW_W-1:0] f1_raw;
  logic [FROW_W-1:0] f2_raw_q;
  logic [ SET_W-1:0] f5_set;

  assign f1_set = set_of(f1_tag_q.line);
  assign f5_set = commit_o.set;

  // A request held in F1 keeps the row it captured, because a drain during
  // the hold may have moved its queued row into the RAM behind its read.
  assign f1_raw = wq_hit ? wq_row : f1_fresh_q ? bank_rdata[bank_of(f1_set)] : f2_raw_q;

  logic f1_same_f5;
  logic f1_same_f4;

  assign f1_same_f5 = f5_write && (f5_set == f1_set);
  assign f1_same_f4 = f4_write && (set_of(f4_line) == f1_set);

  rb_filter_wq u_wq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .insert_valid_i(f5_write),
      .insert_set_i  (f5_set),
      .insert_row_i  (f5_code),
      .lookup_set_i  (f1_set),
      .lookup_hit_o  (wq_hit),
      .lookup_row_o  (wq_row),
      .read_valid_i  (a1_read),
      .read_bank_i   (a1_bank),
      .drain_valid_o (drain_valid),
      .drain_row_o   (drain_row),
      .drain_data_o  (drain_data),
      .full_next_o   (wq_full_next)
  );

  logic              cam_hit;
  logic [HTID_W-1:0] cam_htid;

  rb_line_cam u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_line_i(f1_tag_q.line),
      .entry_valid_i(owner_valid_i),
      .entry_line_i (owner_line_i),
      .check_i      (f2_valid_q),
      .hit_o        (cam_hit),
      .index_o      (cam_htid)
  );

  // F1: TRACKER LINES
  // Compared a cycle ahead of the pins. The tracker that takes the F5 commit
  // is compared with the line of that commit, which it holds from then on.
  logic                f5_moves_line;
  logic                f1_line_f5;
  logic [TRACKERS-1:0] f1_this_line;

  assign f5_moves_line = commit_valid_o && (commit_o.action inside {ACT_START, ACT_PARK}) &&
      (commit_o.kind != PK_DECLINE);
  assign f1_line_f5 = f5_fwd.owned.line == f1_tag_q.line;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (f5_moves_line && f5_fwd.owned.line_owner == HTID_W'(t)) begin
        f1_this_line[t] = f1_line_f5;
      end else begin
        f1_this_line[t] = owner_line_i[t] == f1_tag_q.line;
      end
    end
  end

  // F2 REGISTERS
  logic                f2_same_hist_q;
  logic                f2_same_f5_q;
  logic [TRACKERS-1:0] f2_this_line_q;

  always_ff @(posedge clk_i) begin
    f2_tag_q       <= f1_tag_q;
    f2_req_q       <= f1_req_i;
    f2_raw_q       <= f1_raw;
    f2_same_hist_q <= f1_same_f5;
    f2_same_f5_q   <= f1_same_f4;
    f2_this_line_q <= f1_this_line;
  end

  // F2: SECDED, OWNER, PINS
  logic                               f2_scrub;
  logic             [      SET_W-1:0] f2_set;
  rb_frow_t                           f2_decoded;
  logic             [FILTER_WAYS-1:0] f2_single;
  logic             [FILTER_WAYS-1:0] f2_double;
  rb_frow_t                           f2_row;
  rb_filter_ecc_t                     f2_ecc;
  rb_filter_owner_t                   f2_owner;
  logic             [FILTER_WAYS-1:0] f2_pinned;
  logic             [FILTER_WAYS-1:0] f2_line_pinned;  // pinned by a tracker of this line
  logic             [FILTER_WAYS-1:0] f2_busy;
  logic                               f2_same_f4;

  assign f2_scrub = f2_tag_q.kind == PK_SCRUB;
  assign f2_set   = set_of(f2_tag_q.line);

  for (genvar w = 0; w < FILTER_WAYS; w++) begin : g_decode
    rb_fentry_t corrected;

    rb_secded_dec #(
        .DATA_W(FENTRY_W)
    ) u_dec (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .code_i  (f2_raw_q[w*FCODE_W+:FCODE_W]),
        .data_o  (corrected),
        .single_o(f2_single[w]),
        .double_o(f2_double[w])
    );

    // An uncorrectable way is read as invalid and written back that way.
    assign f2_decoded[w] = f2_double[w] ? '0 : corrected;
  end

  // Forwarded rows are newer than the snapshot, and the F5 row is the newest.
  assign f2_row = f2_same_f5_q ? f5_row : f2_same_hist_q ? hist_row_q : f2_decoded;

  always_comb begin
    f2_ecc = '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (f2_single[w] && !(|f2_double)) begin
        f2_ecc = '{valid: 1'b1, fatal: 1'b0, way: WAY_W'(w)};
      end
    end
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (f2_double[w]) begin
        f2_ecc = '{valid: 1'b1, fatal: 1'b1, way: WAY_W'(w)};
      end
    end
    if (f2_same_f5_q || f2_same_hist_q) begin
      f2_ecc.valid = 1'b0;
    end
  end

  // A scrub has no line and never owns one.
  always_comb begin
    f2_owner = '{valid: cam_hit && !f2_scrub, htid: cam_htid};
    f2_owner = forward_owner(f2_owner, hist_valid_q && !f2_scrub, hist_owned_q, f2_tag_q.line);
    f2_owner = forward_owner(f2_owner, commit_valid_o && !f2_scrub, f5_fwd.owned, f2_tag_q.line);
  end

  // A way pinned only by trackers of this line is free to it once its entry
  // is I, which F3 checks. Such a tracker is finished or is being taken over.
  always_comb begin
    f2_pinned = '0;
    f2_line_pinned = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (pin_valid_i[t] && !f2_this_line_q[t] && (set_of(owner_line_i[t]) == f2_set)) begin
        f2_pinned[pin_way_i[t]] = 1'b1;
      end
      if (pin_valid_i[t] && f2_this_line_q[t]) begin
        f2_line_pinned[pin_way_i[t]] = 1'b1;
      end
    end
  end

  assign f2_busy = f2_pinned | way_mask(f2_same_f5_q && f5_fwd.pin, f5_fwd.way);
  assign f2_same_f4 = f4_write && (set_of(f4_line) == f2_set);

  // F3 REGISTERS
  rb_frow_t                           f3_row_q;
  rb_filter_owner_t                   f3_owner_q;
  logic             [FILTER_WAYS-1:0] f3_busy_q;
  logic             [FILTER_WAYS-1:0] f3_line_pinned_q;
  rb_filter_ecc_t                     f3_ecc_q;
  logic                               f3_same_f5_q;

  always_ff @(posedge clk_i) begin
    f3_tag_q         <= f2_tag_q;
    f3_req_q         <= f2_req_q;
    f3_row_q         <= f2_row;
    f3_owner_q       <= f2_owner;
    f3_busy_q        <= f2_busy;
    f3_line_pinned_q <= f2_line_pinned;
    f3_ecc_q         <= f2_ecc;
    f3_same_f5_q     <= f2_same_f4;
  end

  // F3: TAG COMPARE, BUSY WAYS, GIFT
  logic                               f3_scrub;
  rb_frow_t                           f3_row;
  rb_filter_owner_t                   f3_owner;
  logic             [FILTER_WAYS-1:0] f3_busy;
  logic             [FILTER_WAYS-1:0] f3_line_busy;
  rb_filter_ecc_t                     f3_ecc;
  logic             [FILTER_WAYS-1:0] f3_match;
  logic             [FILTER_WAYS-1:0] f3_valid_ways;
  logic                               f3_hit;
  logic             [      WAY_W-1:0] f3_hit_way;
  logic                               f3_gift_valid;
  logic             [      WAY_W-1:0] f3_gift_way;
  logic             [     HTID_W-1:0] f3_gift_from;
  logic             [     LINE_W-1:0] f3_gift_line;
  logic             [  TRACKER_W-1:0] f3_tracker;

  assign f3_scrub = f3_tag_q.kind == PK_SCRUB;
  assign f3_row = f3_same_f5_q ? f5_row : f3_row_q;
  assign f3_owner = forward_owner(
      f3_owner_q, commit_valid_o && !f3_scrub, f5_fwd.owned, f3_tag_q.line
  );
  assign f3_line_busy = f3_line_pinned_q & f3_valid_ways;
  assign f3_busy = f3_busy_q | f3_line_busy | way_mask(f3_same_f5_q && f5_fwd.pin, f5_fwd.way);

  always_comb begin
    f3_ecc = f3_ecc_q;
    if (f3_same_f5_q) begin
      f3_ecc.valid = 1'b0;
    end
  end

  always_comb begin
    f3_hit_way = '0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      f3_valid_ways[w] = f3_row[w].state != FS_I;
      f3_match[w] = f3_valid_ways[w] && !f3_scrub && (f3_row[w].tag == tag_of(f3_tag_q.line));
      f3_hit_way |= f3_match[w] ? WAY_W'(w) : '0;
    end
  end

  assign f3_hit = |f3_match;

  assign f3_tracker = f3_tag_q.htid[TRACKER_W-1:0];

  // Owner lines padded with zeros to every HTID value, so no read passes the end.
  logic [HTID_SPAN-1:0][LINE_W-1:0] owner_line_padded;

  assign owner_line_padded = (HTID_SPAN * LINE_W)'(owner_line_i);

  always_comb begin
    f3_gift_valid = 1'b0;
    f3_gift_way   = '0;
    f3_gift_from  = '0;
    f3_gift_line  = '0;
    if (f3_tag_q.kind == PK_RETRY && is_tracker(f3_tag_q.htid)) begin
      f3_gift_valid = gift_valid_i[f3_tracker];
      f3_gift_way   = gift_way_i[f3_tracker];
      f3_gift_from  = gift_from_htid_i[f3_tracker];
    end
    if (f3_gift_valid) begin
      f3_gift_line = owner_line_padded[f3_gift_from];
    end
  end

  // Ways pinned by an owner, for a check in the commit stage
  logic [FILTER_WAYS-1:0] f2_owner_pinned;
  logic [FILTER_WAYS-1:0] f3_owner_pinned_q;

  always_comb begin
    f2_owner_pinned = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (pin_valid_i[t] && owner_valid_i[t] && (set_of(owner_line_i[t]) == f2_set)) begin
        f2_owner_pinned[pin_way_i[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    f3_owner_pinned_q <= f2_owner_pinned;
  end

  // F4 AND F5
  rb_filter_commit u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .f3_valid_i        (f3_valid_q),
      .f3_tag_i          (f3_tag_q),
      .f3_req_i          (f3_req_q),
      .f3_row_i          (f3_row),
      .f3_owner_i        (f3_owner),
      .f3_busy_i         (f3_busy),
      .f3_valid_ways_i   (f3_valid_ways),
      .f3_hit_i          (f3_hit),
      .f3_hit_way_i      (f3_hit_way),
      .f3_ecc_i          (f3_ecc),
      .f3_gift_valid_i   (f3_gift_valid),
      .f3_gift_way_i     (f3_gift_way),
      .f3_gift_from_i    (f3_gift_from),
      .f3_gift_line_i    (f3_gift_line),
      .f3_owner_pinned_i (f3_owner_pinned_q),
      .agent_part_i      (agent_part_i),
      .io_part_i         (io_part_i),
      .stash_cross_i     (stash_cross_i),
      .alloc_htid_i      (alloc_htid_i),
      .handover_ok_i     (handover_ok_i),
      .handover_htid_i   (handover_htid_i),
      .take_alloc_o      (take_alloc_o),
      .take_handover_o   (take_handover_o),
      .drop_reservation_o(drop_reservation_o),
      .bi_free_ok_i      (bi_free_ok_i),
      .bi_free_id_i      (bi_free_id_i),
      .take_bi_o         (take_bi_o),
      .f4_write_o        (f4_write),
      .f4_line_o         (f4_line),
      .f5_write_o        (f5_write),
      .f5_row_o          (f5_row),
      .f5_code_o         (f5_code),
      .f5_fwd_o          (f5_fwd),
      .commit_valid_o    (commit_valid_o),
      .commit_o          (commit_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o),
      .scrub_free_valid_o(scrub_free_valid_o),
      .scrub_free_set_o  (scrub_free_set_o)
  );

  assign commit_pin_o   = f5_fwd.pin;
  assign commit_owner_o = f5_fwd.owned.line_owner;

  // HISTORY
  always_ff @(posedge clk_i) begin
    hist_row_q   <= f5_row;
    hist_owned_q <= f5_fwd.owned;
  end

  // CHECKS
`ifndef SYNTHESIS
  // Each RAM write of a row makes a new version of it. A log names the version
  // that its operation read, and a version is logged at most once.
  typedef struct packed {
    logic        from_ram;
    logic [31:0] version;
  } read_stamp_t;

  logic        [31:0] ram_version   [FILTER_SETS];
  logic        [31:0] logged_version[FILTER_SETS];  // version + 1, 0 for none
  read_stamp_t        f1_stamp;
  read_stamp_t        f2_stamp_q;
  read_stamp_t        f3_stamp_q;
  read_stamp_t        f4_stamp_q;
  read_stamp_t        f5_stamp_q;

  always_comb begin
    f1_stamp.from_ram = !wq_hit && (f1_fresh_q || f2_stamp_q.from_ram);
    f1_stamp.version  = f1_fresh_q ? ram_version[f1_set] : f2_stamp_q.version;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < FILTER_SETS; set++) begin
        ram_version[set]    <= '0;
        logged_version[set] <= '0;
      end
    end else begin
      for (int b = 0; b < FILTER_BANKS; b++) begin
        if (!sweep_done_q || drain_valid[b]) begin
          automatic logic [SET_W-1:0] set = {sweep_done_q ? drain_row[b] : sweep_row_q, BANK_W'(b)};
          ram_version[set] <= ram_version[set] + 1;
        end
      end
      if (err_valid_o) begin
        logged_version[commit_o.set] <= f5_stamp_q.version + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    f2_stamp_q <= f1_stamp;
    f3_stamp_q <= f2_stamp_q;
    f4_stamp_q <= f3_stamp_q;
    f5_stamp_q <= f4_stamp_q;
  end

  `RB_ASSERT_IMPL(LogOfOwnRamRead, err_valid_o, f5_stamp_q.from_ram)
  `RB_ASSERT_IMPL(OneLogPerRamRead, err_valid_o,
                  logged_version[commit_o.set] != f5_stamp_q.version + 1)
`endif
  `RB_ASSERT_IMPL(NoRequestBeforeSweep, a1_valid_i, sweep_done_q)
  `RB_ASSERT_NEXT(A1StableOnHold, hold_q && a1_valid_i && sweep_done_q, a1_valid_i && $stable
                  (a1_tag_i))
  `RB_ASSERT_NEXT(F1StableOnHold, hold_q && f1_valid_q, $stable(f1_req_i))
  `RB_ASSERT_IMPL(PayloadMatchesTag, f2_valid_q && !f2_scrub, f2_req_q.line == f2_tag_q.line)
  `RB_ASSERT_IMPL(DeclineNeverGifted, f3_valid_q && f3_tag_q.kind == PK_DECLINE, !f3_gift_valid)
  `RB_ASSERT_IMPL(OneTagMatch, f3_valid_q, $onehot0(f3_match))
  `RB_ASSERT_KNOWN(HoldKnown, hold_o)
  `RB_ASSERT_KNOWN(A1ValidKnown, a1_valid_i)
  `RB_COVER(HoldAfterSweep, hold_q && sweep_done_q)

endmodule
