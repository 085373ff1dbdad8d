// Per-ID order chains over an I/O port's line entries, with a round-robin pick of ready chain heads.
`include "rb_assert.svh"

module rb_io_order
  import rb_pkg::*;
#(
    parameter  int SLOTS        = 128,
    parameter  int SLOT_W       = 7,
    parameter  int EXTRAS       = 4,               // entries without a slot of their own
    parameter  int DATA_W       = 1,
    parameter  bit WHOLE_BURSTS = 1'b0,            // a burst's entries leave back to back
    localparam int ENTRIES      = SLOTS + EXTRAS,
    localparam int INDEX_W      = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // entries in burst order, each held until it is taken
    input  logic               push_i,
    input  logic               push_extra_i,  // takes an extra entry, ready at once
    input  logic [ SLOT_W-1:0] push_slot_i,   // entry of a slotted push
    input  logic [IO_ID_W-1:0] push_id_i,
    input  logic               push_first_i,  // first entry of the burst
    input  logic               push_last_i,   // last entry of the burst
    input  logic               push_hold_i,   // not picked until released
    input  logic [ DATA_W-1:0] push_data_i,
    output logic               extra_free_o,

    input logic              release_i,
    input logic [SLOT_W-1:0] release_slot_i,

    input logic [SLOTS-1:0] ready_i,   // slotted entries whose line is done
    input logic             last_ok_i, // a burst's last entry may be picked

    // pick, taken in the same cycle while take_i is set
    output logic               pick_valid_o,
    input  logic               take_i,
    output logic [ENTRIES-1:0] pick_o,
    output logic [IO_ID_W-1:0] pick_id_o,
    output logic               pick_last_o,
    output logic [ DATA_W-1:0] pick_data_o
);

  localparam int EXTRA_W = (EXTRAS > 1) ? $clog2(EXTRAS) : 1;

  function automatic logic [EXTRA_W-1:0] encode_extra(logic [EXTRAS-1:0] onehot);
    logic [EXTRA_W-1:0] index;
    index = '0;
    for (int i = 0; i < EXTRAS; i++) begin
      if (onehot[i]) index = index | EXTRA_W'(i);
    end
    return index;
  endfunction

  // ENTRY STATE
  logic [ENTRIES-1:0]              valid_q;
  logic [ENTRIES-1:0]              head_q;  // oldest entry of its ID
  logic [ENTRIES-1:0]              tail_q;  // youngest entry of its ID
  // Only whole-burst order reads the first flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRIES-1:0]              first_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRIES-1:0]              last_q;
  logic [ENTRIES-1:0]              hold_q;
  logic [ENTRIES-1:0]              has_next_q;
  logic [ENTRIES-1:0][IO_ID_W-1:0] id_q;
  logic [ENTRIES-1:0][INDEX_W-1:0] next_q;
  logic [ENTRIES-1:0][ DATA_W-1:0] data_q;
  logic                            locked_q;  // a burst has left in part

  // EXTRA ENTRIES
  // Extras that leave reach the free set a cycle late, so a push never lands
  // on an entry that is taken in the same cycle.
  logic [ EXTRAS-1:0]              extra_free_q;
  logic [ EXTRAS-1:0]              extra_back_q;
  logic [ EXTRAS-1:0]              extra_pick;
  logic [INDEX_W-1:0]              push_entry;
  logic [ENTRIES-1:0]              push_onehot;

  assign extra_pick = EXTRAS'(lowest_one(PREFIX_W'(extra_free_q), EXTRAS));
  assign extra_free_o = (extra_free_q != '0);
  assign push_entry = push_extra_i ? INDEX_W'(SLOTS + 32'(encode_extra(
      extra_pick
  ))) : INDEX_W'(push_slot_i);
  assign push_onehot = push_i ? (ENTRIES'(1) << push_entry) : '0;

  // PICK
  // The successor of last cycle's pick is a head through succ_q, which keeps
  // the link mux out of the path from the pick into the head flags. It is
  // offered beside the arbiter rather than through it, and a turn bit shares
  // the picks when both have one, so one ID still leaves an entry per cycle.
  logic [INDEX_W-1:0] succ_q;
  logic               succ_valid_q;
  logic               turn_q;  // 1 favours the successor
  logic [ENTRIES-1:0] succ;
  logic [ENTRIES-1:0] head;
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] can_leave;
  logic [ENTRIES-1:0] last_allowed;
  logic [ENTRIES-1:0] with_last_req;
  logic [ENTRIES-1:0] with_last_grant;
  logic               with_last_valid;
  logic [ENTRIES-1:0] no_last_req;
  logic [ENTRIES-1:0] no_last_grant;
  logic [ENTRIES-1:0] with_last_candidates;
  logic [ENTRIES-1:0] no_last_candidates;
  logic               no_last_valid;
  logic [ENTRIES-1:0] arbiter_grant;
  logic               arbiter_valid;
  logic [ENTRIES-1:0] follow_open;
  logic [ENTRIES-1:0] follow;
  logic               follow_any;
  logic               use_follow;
  logic [ENTRIES-1:0] taken;

  assign succ = succ_valid_q ? (ENTRIES'(1) << succ_q) : '0;
  assign head = head_q | succ;
  assign ready = {{EXTRAS{1'b1}}, ready_i};
  assign can_leave = valid_q & ready & ~hold_q;
  assign last_allowed = last_ok_i ? '1 : ~last_q;

  // With whole bursts, a burst that has begun to leave offers only its next
  // entry, which is the one head not marked first, and no other burst starts
  // until its last entry has gone.
  if (WHOLE_BURSTS) begin : g_whole
    assign with_last_req = can_leave & head_q & first_q;
    assign follow_open = can_leave & (locked_q ? (head & ~first_q) : (succ & first_q));
    assign use_follow = locked_q || (follow_any && (turn_q || !arbiter_valid));
  end else begin : g_lines
    assign with_last_req = can_leave & head_q;
    assign follow_open = can_leave & succ;
    assign use_follow = follow_any && (turn_q || !arbiter_valid);
  end
  assign follow = follow_open & last_allowed;
  assign follow_any = last_ok_i ? |follow_open : |(follow_open & ~last_q);

  // ENTRY FIELDS
  // The pickers return the fields of their grant, each source reads its entry
  // fields on its own, and use_follow and last_ok_i only choose between the
  // results, which keeps both off the wide muxes.
  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    logic [DATA_W-1:0]  data;
    logic               last;
    logic               has_next;
    logic [INDEX_W-1:0] next;
  } fields_t;

  fields_t [ENTRIES-1:0] entry_fields;
  fields_t               with_last_fields;
  fields_t               no_last_fields;
  fields_t               follow_fields;
  fields_t               arbiter_fields;
  fields_t               pick_fields;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_fields[e] = '{
          id: id_q[e],
          data: data_q[e],
          last: last_q[e],
          has_next: has_next_q[e],
          next: next_q[e]
      };
    end
  end

  // LAST ENTRY GATE
  // last_ok_i arrives late and would reach every request, so the pick is made
  // both with and without last entries and last_ok_i chooses the result. Each
  // arbiter moves its own pointer only when its pick is used. A picked entry
  // leaves at once, so the arbiters can take the late pointer.
  assign no_last_req = with_last_req & ~last_q;

  rb_io_pick #(
      .N      (ENTRIES),
      .FIELD_W($bits(fields_t))
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (with_last_req),
      .fields_i    (entry_fields),
      .others_i    (no_last_candidates),
      .granted_i   (with_last_grant | no_last_grant),
      .taken_i     (taken),
      .advance_i   (take_i && !use_follow && last_ok_i),
      .valid_o     (with_last_valid),
      .grant_o     (with_last_grant),
      .candidates_o(with_last_candidates),
      .fields_o    (with_last_fields)
  );

  rb_io_pick #(
      .N      (ENTRIES),
      .FIELD_W($bits(fields_t))
  ) u_pick_no_last (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (no_last_req),
      .fields_i    (entry_fields),
      .others_i    (with_last_candidates),
      .granted_i   (with_last_grant | no_last_grant),
      .taken_i     (taken),
      .advance_i   (take_i && !use_follow && !last_ok_i),
      .valid_o     (no_last_valid),
      .grant_o     (no_last_grant),
      .candidates_o(no_last_candidates),
      .fields_o    (no_last_fields)
  );

  assign arbiter_grant = last_ok_i ? with_last_grant : no_last_grant;
  assign arbiter_valid = last_ok_i ? with_last_valid : no_last_valid;
  assign pick_o        = use_follow ? follow : arbiter_grant;
  assign pick_valid_o  = use_follow ? follow_any : arbiter_valid;

  // The pick is all zeros when there is none, so take_i need not wait for it.
  assign taken         = take_i ? pick_o : '0;

  always_comb begin
    follow_fields = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (follow_open[e]) begin
        follow_fields = follow_fields | entry_fields[e];
      end
    end
  end

  // The fields are zero when there is no pick.
  assign arbiter_fields = last_ok_i ? with_last_fields : no_last_fields;
  assign pick_fields = use_follow ? (follow_any ? follow_fields : '0) : arbiter_fields;
  assign pick_id_o = pick_fields.id;
  assign pick_data_o = pick_fields.data;
  assign pick_last_o = pick_fields.last;

  // CHAIN LINKS
  // A push links behind the tail of its ID. When that tail leaves in the same
  // cycle, the push becomes the head through succ_q, so the pick does not
  // reach the head flags of the push.
  logic [ENTRIES-1:0] match;
  logic               linked;
  logic               behind_pick;
  logic [INDEX_W-1:0] pick_next;
  logic               pick_has_next;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = valid_q[e] && tail_q[e] && (id_q[e] == push_id_i);
    end
  end
  assign linked = |match;
  assign behind_pick   = push_i && take_i &&
                         (use_follow ? |(match & follow) : |(match & arbiter_grant));

  assign pick_next = pick_fields.next;
  assign pick_has_next = pick_fields.has_next;

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      first_q    <= '0;
      last_q     <= '0;
      hold_q     <= '0;
      has_next_q <= '0;
      id_q       <= '0;
      next_q     <= '0;
      data_q     <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (succ[e]) begin
          head_q[e] <= 1'b1;
        end
        if (taken[e]) begin
          valid_q[e] <= 1'b0;
          head_q[e]  <= 1'b0;
          tail_q[e]  <= 1'b0;
        end
        if (push_i && match[e]) begin
          tail_q[e]     <= 1'b0;
          has_next_q[e] <= 1'b1;
          next_q[e]     <= push_entry;
        end
        if (release_i && (32'(release_slot_i) == e)) begin
          hold_q[e] <= 1'b0;
        end
        if (push_onehot[e]) begin
          valid_q[e]    <= 1'b1;
          head_q[e]     <= !linked;
          tail_q[e]     <= 1'b1;
          first_q[e]    <= push_first_i;
          last_q[e]     <= push_last_i;
          hold_q[e]     <= push_hold_i;
          has_next_q[e] <= 1'b0;
          id_q[e]       <= push_id_i;
          data_q[e]     <= push_data_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q     <= 1'b0;
      turn_q       <= 1'b0;
      succ_valid_q <= 1'b0;
      succ_q       <= '0;
      extra_free_q <= '1;
      extra_back_q <= '0;
    end else begin
      if (take_i && pick_valid_o) begin
        locked_q <= !pick_last_o;
      end
      if (take_i && follow_any && arbiter_valid && !(WHOLE_BURSTS && locked_q)) begin
        turn_q <= !use_follow;
      end
      succ_valid_q <= (take_i && pick_has_next) || behind_pick;
      succ_q <= pick_has_next ? pick_next : push_entry;
      extra_back_q <= taken[ENTRIES-1:SLOTS];
      extra_free_q <= (extra_free_q & ~((push_i && push_extra_i) ? extra_pick : '0)) | extra_back_q;
    end
  end

  // CHECKS
  `RB_ASSERT(PickOnlyWhenValid, pick_valid_o || (pick_o == '0))
  `RB_ASSERT_IMPL(PushToFreeEntry, push_i, (push_onehot & valid_q) == '0)
  `RB_ASSERT_IMPL(ExtraWhenFree, push_i && push_extra_i, extra_free_o)
  `RB_ASSERT_IMPL(PushNotTaken, push_i, (push_onehot & taken) == '0)
  `RB_ASSERT(OneTailPerId, $onehot0(match))
  `RB_ASSERT(HandoffToWaiting, (succ & ~(valid_q & ~head_q)) == '0)
  `RB_ASSERT_IMPL(ReleaseHeld, release_i,
                  hold_q[INDEX_W'(release_slot_i)] && valid_q[INDEX_W'(release_slot_i)])

`ifndef SYNTHESIS
  // FIELDS OF THE PICK
  fields_t picked_fields;

  always_comb begin
    picked_fields = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick_o[e]) picked_fields = picked_fields | entry_fields[e];
    end
  end

  `RB_ASSERT_IMPL(PickFieldsCurrent, pick_valid_o, pick_fields == picked_fields)

  // PER-ID ORDER
  // Every entry carries its number among the pushes of its ID, and entries of
  // one ID must be taken in that order.
  logic [(1<<IO_ID_W)-1:0][31:0] push_count_q;
  logic [(1<<IO_ID_W)-1:0][31:0] take_count_q;
  logic [ENTRIES-1:0][31:0] number_q;
  logic [31:0] pick_number;
  logic [ENTRIES-1:0] same_id;

  always_comb begin
    pick_number = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      pick_number = pick_number | (pick_o[e] ? number_q[e] : '0);
      same_id[e]  = valid_q[e] && (id_q[e] == pick_id_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      take_count_q <= '0;
      number_q     <= '0;
    end else begin
      if (push_i) begin
        number_q[push_entry]    <= push_count_q[push_id_i];
        push_count_q[push_id_i] <= push_count_q[push_id_i] + 32'd1;
      end
      if (take_i && pick_valid_o) begin
        take_count_q[pick_id_o] <= take_count_q[pick_id_o] + 32'd1;
      end
    end
  end

  `RB_ASSERT_IMPL(TakenInIdOrder, take_i && pick_valid_o, pick_number == take_count_q[pick_id_o])
  `RB_ASSERT_IMPL(OneHeadPerId, take_i && pick_valid_o, (same_id & head) == pick_o)

  // CHAIN SHAPE
  // The entries of an ID form one chain from its head to its tail. Every
  // entry but the head has one link into it, and the numbers rise by one along
  // the links, which rules out cycles. These are the invariants that make the
  // order proof inductive.
  localparam int IDS = 1 << IO_ID_W;

  logic [ENTRIES-1:0]       entry_in_chain;
  logic [ENTRIES-1:0][31:0] entry_links_in;
  logic [    IDS-1:0][31:0] id_entries;
  logic [    IDS-1:0][31:0] id_heads;
  logic [    IDS-1:0][31:0] id_tails;
  logic [    IDS-1:0]       id_chain_whole;
  logic [ EXTRAS-1:0]       extra_in_one_state;

  always_comb begin
    entry_links_in = '0;
    id_entries     = '0;
    id_heads       = '0;
    id_tails       = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && has_next_q[e] && 32'(next_q[e]) < ENTRIES) begin
        entry_links_in[next_q[e]] = entry_links_in[next_q[e]] + 32'd1;
      end
      if (valid_q[e]) begin
        id_entries[id_q[e]] = id_entries[id_q[e]] + 32'd1;
        id_heads[id_q[e]]   = id_heads[id_q[e]] + 32'(head[e]);
        id_tails[id_q[e]]   = id_tails[id_q[e]] + 32'(tail_q[e]);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e]) begin
        entry_in_chain[e] =
            (number_q[e] - take_count_q[id_q[e]] < push_count_q[id_q[e]] - take_count_q[id_q[e]]) &&
            (head[e] == (number_q[e] == take_count_q[id_q[e]])) &&
            (tail_q[e] == (number_q[e] == push_count_q[id_q[e]] - 32'd1)) &&
            (has_next_q[e] != tail_q[e]) && (entry_links_in[e] == 32'(!head[e]));
        if (has_next_q[e]) begin
          entry_in_chain[e] = entry_in_chain[e] && (32'(next_q[e]) < ENTRIES) &&
              valid_q[next_q[e]] && (id_q[next_q[e]] == id_q[e]) && !head[next_q[e]] &&
              (number_q[next_q[e]] == number_q[e] + 32'd1);
        end
      end else begin
        entry_in_chain[e] = !head_q[e] && !tail_q[e];
      end
    end
    for (int x = 0; x < IDS; x++) begin
      id_chain_whole[x] = (id_entries[x] == push_count_q[x] - take_count_q[x]) &&
          (id_heads[x] == 32'(id_entries[x] != 0)) && (id_tails[x] == 32'(id_entries[x] != 0));
    end
    for (int i = 0; i < EXTRAS; i++) begin
      extra_in_one_state[i] =
          (2'(valid_q[SLOTS+i]) + 2'(extra_back_q[i]) + 2'(extra_free_q[i])) == 2'd1;
    end
  end

  `RB_ASSERT(EntriesInChains, &entry_in_chain)
  `RB_ASSERT(OneChainPerId, &id_chain_whole)
  `RB_ASSERT(ExtraInOneState, &extra_in_one_state)
`endif

endmodule
