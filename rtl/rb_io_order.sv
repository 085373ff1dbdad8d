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

    // pick, taken in the same cycle
    output logic               pick_valid_o,
    input  logic               take_i,
    output logic [ENTRIES-1:0] pick_o,
    output logic [IO_ID_W-1:0] pick_id_o,
    output logic               pick_last_o,
    output logic [ DATA_W-1:0] pick_data_o
);

  localparam int EXTRA_W = (EXTRAS > 1) ? $clog2(EXTRAS) : 1;

  function automatic logic [EXTRAS-1:0] lowest_extra(logic [EXTRAS-1:0] bits);
    logic [EXTRAS-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < EXTRAS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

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
  logic [ENTRIES-1:0]              first_q;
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

  assign extra_pick = lowest_extra(extra_free_q);
  assign extra_free_o = (extra_free_q != '0);
  assign push_entry = push_extra_i ? INDEX_W'(SLOTS + 32'(encode_extra(
      extra_pick
  ))) : INDEX_W'(push_slot_i);
  assign push_onehot = push_i ? (ENTRIES'(1) << push_entry) : '0;

  // PICK
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] order_ok;
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] taken;

  assign ready = {{EXTRAS{1'b1}}, ready_i};

  // With whole bursts, a burst that has begun to leave offers only its next
  // entry, and no other burst starts until its last entry has gone.
  assign order_ok = WHOLE_BURSTS ? (locked_q ? ~first_q : first_q) : '1;

  assign eligible = valid_q & head_q & ready & ~hold_q & order_ok & (last_ok_i ? '1 : ~last_q);

  rb_rr_arb #(
      .N(ENTRIES)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(take_i),
      .valid_o  (pick_valid_o),
      .grant_o  (pick_o),
      .idx_o    ()
  );

  assign taken = take_i ? pick_o : '0;

  always_comb begin
    pick_id_o   = '0;
    pick_data_o = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      pick_id_o   = pick_id_o | (pick_o[e] ? id_q[e] : '0);
      pick_data_o = pick_data_o | (pick_o[e] ? data_q[e] : '0);
    end
  end
  assign pick_last_o = |(pick_o & last_q);

  // CHAIN LINKS
  // A push links behind the tail of its ID. A tail that leaves in the same
  // cycle is no longer a link, so the push becomes the head.
  logic [ENTRIES-1:0] match;
  logic               linked;
  logic [INDEX_W-1:0] pick_next;
  logic               pick_has_next;
  logic [ENTRIES-1:0] handoff;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = valid_q[e] && tail_q[e] && (id_q[e] == push_id_i);
    end
  end
  assign linked = |(match & ~taken);

  always_comb begin
    pick_next = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      pick_next = pick_next | (pick_o[e] ? next_q[e] : '0);
    end
  end
  assign pick_has_next = |(pick_o & has_next_q);
  assign handoff = (take_i && pick_has_next) ? (ENTRIES'(1) << pick_next) : '0;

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
        if (taken[e]) begin
          valid_q[e] <= 1'b0;
          head_q[e]  <= 1'b0;
          tail_q[e]  <= 1'b0;
        end
        if (handoff[e]) begin
          head_q[e] <= 1'b1;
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
      extra_free_q <= '1;
      extra_back_q <= '0;
    end else begin
      if (take_i && pick_valid_o) begin
        locked_q <= !pick_last_o;
      end
      extra_back_q <= taken[ENTRIES-1:SLOTS];
      extra_free_q <= (extra_free_q & ~((push_i && push_extra_i) ? extra_pick : '0)) | extra_back_q;
    end
  end

  // CHECKS
  `RB_ASSERT_IMPL(TakeOnlyPicked, take_i, pick_valid_o)
  `RB_ASSERT_IMPL(PushToFreeEntry, push_i, (push_onehot & valid_q) == '0)
  `RB_ASSERT_IMPL(ExtraWhenFree, push_i && push_extra_i, extra_free_o)
  `RB_ASSERT_IMPL(PushNotTaken, push_i, (push_onehot & taken) == '0)
  `RB_ASSERT(OneTailPerId, $onehot0(match))
  `RB_ASSERT(HandoffToWaiting, (handoff & ~(valid_q & ~head_q)) == '0)
  `RB_ASSERT_IMPL(ReleaseHeld, release_i,
                  hold_q[INDEX_W'(release_slot_i)] && valid_q[INDEX_W'(release_slot_i)])

`ifndef SYNTHESIS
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
      if (take_i) begin
        take_count_q[pick_id_o] <= take_count_q[pick_id_o] + 32'd1;
      end
    end
  end

  `RB_ASSERT_IMPL(TakenInIdOrder, take_i, pick_number == take_count_q[pick_id_o])
  `RB_ASSERT_IMPL(OneHeadPerId, take_i, (same_id & head_q) == pick_o)
`endif

endmodule
