// F4 decision: filter transition, tracker plan and the owner, link or park choice.

`include "rb_assert.svh"

module rb_filter_decide
  import rb_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    // request
    input  rb_pipe_kind_e                   kind_i,
    input  logic          [     HTID_W-1:0] tag_htid_i,
    input  rb_req_op_e                      op_i,
    input  logic                            io_i,
    input  logic          [    AGENT_W-1:0] src_i,
    input  logic          [     AGENTS-1:0] requester_i,          // src_i one-hot, none for I/O
    input  logic          [     AGENTS-1:0] above_src_i,          // agents numbered above src_i
    input  logic          [    AGENT_W-1:0] stash_tgt_i,
    input  logic          [     AGENTS-1:0] target_i,             // stash_tgt_i one-hot
    input  logic          [     AGENTS-1:0] above_tgt_i,          // agents above stash_tgt_i
    input  logic                            stash_self_i,         // agent is its own target
    input  logic                            stash_part_ok_i,      // partition check passed
    input  logic          [   OFFSET_W-1:0] offset_i,
    input  rb_atomic_op_e                   atomic_op_i,
    input  logic          [            1:0] atomic_size_i,
    input  logic          [     LINE_W-1:0] line_i,
    // newest owner and row
    input  logic                            owner_valid_i,
    input  logic          [     HTID_W-1:0] owner_htid_i,
    input  logic                            hit_i,
    input  logic          [      WAY_W-1:0] hit_way_i,
    input  rb_fentry_t                      hit_entry_i,
    input  rb_frow_t                        base_row_i,
    input  logic          [FILTER_WAYS-1:0] eligible_i,
    input  logic          [FILTER_WAYS-1:0] valid_ways_i,
    input  logic          [      WAY_W-1:0] rotate_i,
    // way handed over by a finishing tracker
    input  logic                            gift_valid_i,
    input  logic          [      WAY_W-1:0] gift_way_i,
    input  logic          [     HTID_W-1:0] gift_from_i,
    input  logic          [     LINE_W-1:0] gift_line_i,
    // tracker pool and BI table
    input  logic          [     HTID_W-1:0] alloc_htid_i,
    input  logic                            handover_ok_i,
    input  logic          [     HTID_W-1:0] handover_htid_i,
    input  logic                            bi_free_ok_i,
    input  logic          [     HTID_W-1:0] bi_free_id_i,
    // decision
    output rb_action_e                      action_o,
    output rb_park_e                        park_o,
    output logic          [     HTID_W-1:0] htid_o,
    output logic                            pin_o,
    output logic          [      WAY_W-1:0] way_o,
    output rb_fentry_t                      pin_entry_o,          // row_o[way_o] when pin_o
    output rb_plan_t                        plan_o,
    output rb_frow_t                        row_o,
    output logic                            victim_valid_o,
    output logic          [     HTID_W-1:0] victim_bi_o,
    output logic          [     LINE_W-1:0] victim_line_o,
    output rb_fentry_t                      victim_entry_o,
    output logic          [     HTID_W-1:0] handover_htid_o,
    output logic                            victim_from_valid_o,
    output logic          [     HTID_W-1:0] victim_from_htid_o,
    output logic                            take_alloc_o,
    output logic                            take_handover_o,
    output logic                            take_bi_o,
    output logic                            drop_reservation_o,
    output logic                            rotate_o              // pointer moves past way_o
);

  rb_fentry_t                   entry;
  rb_fentry_t                   next_entry;
  rb_fentry_t                   unique_entry;
  rb_fentry_t                   dropped_entry;
  rb_plan_t                     plan;
  logic       [     AGENTS-1:0] requester;
  logic       [     AGENTS-1:0] others;
  logic       [     AGENTS-1:0] remaining;
  logic       [     AGENTS-1:0] sharer_onehot;
  logic       [    AGENT_W-1:0] sharer_pick;
  logic                         own_bit;
  logic                         owner_is_requester;
  logic                         atomic_bad;
  logic                         allocating;
  logic                         read_places;
  logic                         stash_places;
  logic                         stash_once;
  logic                         stash_blocked;
  logic                         stash_drop;
  logic                         target_bit;
  logic                         target_owns;
  logic       [     AGENTS-1:0] target_onehot;
  logic       [    AGENT_W-1:0] target_pick;
  rb_fentry_t                   target_entry;
  rb_fentry_t                   removed_entry;
  logic                         free_found;
  logic       [      WAY_W-1:0] free_way;
  logic       [FILTER_WAYS-1:0] free_onehot;
  logic                         victim_found;
  logic       [      WAY_W-1:0] victim_way;
  logic       [FILTER_WAYS-1:0] victim_onehot;
  logic       [FILTER_WAYS-1:0] write_ways;
  rb_fentry_t                   victim_entry;

  // REQUESTER VIEW
  assign entry = hit_i ? hit_entry_i : '0;
  assign requester = requester_i;
  assign others = entry.sharers & ~requester;
  assign remaining = entry.sharers & ~requester;
  assign own_bit = |(entry.sharers & requester);
  assign owner_is_requester = !io_i && (entry.owner == src_i);

  // Forward and data snoops go to the first other sharer above the requester,
  // wrapping, so that one sharer does not serve every read. The pick is made
  // on the hit entry before the hit gates it, because the hit is the late one.
  always_comb begin
    logic [ AGENTS-1:0] hit_others;
    logic [ AGENTS-1:0] above;
    logic [ AGENTS-1:0] hit_onehot;
    logic [AGENT_W-1:0] hit_pick;
    hit_others = hit_entry_i.sharers & ~requester;
    above = hit_others & above_src_i;
    hit_onehot = (|above) ? AGENTS'(lowest_one(PREFIX_W'(above), AGENTS)) :
        AGENTS'(lowest_one(PREFIX_W'(hit_others), AGENTS));
    hit_pick = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (hit_onehot[a]) begin
        hit_pick = hit_pick | AGENT_W'(a);
      end
    end
    sharer_onehot = hit_i ? hit_onehot : '0;
    sharer_pick   = hit_i ? hit_pick : '0;
  end

  // STASH VIEW
  // Every sharer is a candidate, because T holds no bit in an entry that
  // places a stash.
  always_comb begin
    logic [AGENTS-1:0] above;
    above = hit_entry_i.sharers & above_tgt_i;
    target_onehot = (|above) ? AGENTS'(lowest_one(PREFIX_W'(above), AGENTS)) :
        AGENTS'(lowest_one(PREFIX_W'(hit_entry_i.sharers), AGENTS));
    target_pick = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (target_onehot[a]) begin
        target_pick = target_pick | AGENT_W'(a);
      end
    end
  end

  assign stash_once = is_stash_once(op_i);
  assign target_bit = |(entry.sharers & target_i);
  assign target_owns = (entry.owner == stash_tgt_i);

  // Drops known from the request
  assign stash_blocked = !stash_part_ok_i || (stash_once && stash_self_i);

  // Stash drops
  assign stash_drop = stash_blocked || (stash_once && target_bit) || (!hit_i && !free_found);

  always_comb begin
    target_entry = '0;
    target_entry.tag = tag_of(line_i);
    target_entry.state = FS_U;
    target_entry.owner = stash_tgt_i;
    target_entry.sharers = target_i;
  end

  // Decline removes T
  always_comb begin
    removed_entry = entry;
    if (target_bit) begin
      removed_entry.sharers = entry.sharers & ~target_i;
      if (removed_entry.sharers == '0) begin
        removed_entry = '0;
      end
    end
  end

  assign atomic_bad = (atomic_op_i > AOP_CAS) ||
      ((offset_i & ((OFFSET_W'(1) << atomic_size_i) - OFFSET_W'(1))) != '0);

  always_comb begin
    unique_entry = '0;
    unique_entry.tag = tag_of(line_i);
    unique_entry.state = FS_U;
    unique_entry.owner = src_i;
    unique_entry.sharers = requester;
  end

  // The owner of an O line that drops out leaves clean sharers behind.
  always_comb begin
    dropped_entry = entry;
    dropped_entry.sharers = remaining;
    if (remaining == '0) begin
      dropped_entry = '0;
    end else if (entry.state == FS_O && owner_is_requester) begin
      dropped_entry.state = FS_S;
      dropped_entry.owner = '0;
    end
  end

  // TRANSITION TABLE
  always_comb begin
    plan = '0;
    plan.grant = ST_I;
    plan.req_bit = own_bit;
    next_entry = entry;
    case (op_i)
      REQ_READ_SHARED: begin
        plan.txn = TXN_READ;
        plan.comp_data = 1'b1;
        if (!hit_i || (entry.state == FS_U && owner_is_requester) ||
            (entry.state == FS_S && others == '0)) begin
          plan.mem_read = 1'b1;
          plan.grant = ST_E;
          next_entry = unique_entry;
        end else if (entry.state == FS_O && owner_is_requester) begin
          plan.mem_read = 1'b1;
          plan.grant = ST_S;
        end else begin
          plan.snp_op = SNP_SHARED_FWD;
          plan.snp_targets = (entry.state == FS_S) ? sharer_onehot : (AGENTS'(1) << entry.owner);
          plan.grant = ST_S;
          next_entry.sharers = entry.sharers | requester;
          if (entry.state == FS_U) begin
            next_entry.state = FS_O;
          end
        end
      end
      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        next_entry = unique_entry;
        plan.grant = ST_E;
        if (op_i == REQ_CLEAN_UNIQUE && own_bit) begin
          plan.txn = TXN_UPGRADE;
          plan.snp_op = (others != '0) ? SNP_UNIQUE : SNP_NONE;
          plan.snp_targets = others;
          plan.grant = (entry.state == FS_O) ? ST_M : ST_E;
        end else begin
          plan.txn = TXN_READ_UNIQUE;
          plan.comp_data = 1'b1;
          if (others == '0) begin
            plan.mem_read = 1'b1;
          end else if ((others & (others - 1'b1)) == '0) begin
            plan.snp_op = SNP_UNIQUE_FWD;
            plan.snp_targets = others;
          end else begin
            plan.snp_op = SNP_UNIQUE;
            plan.snp_targets = others;
            plan.grant_m_if_dirty = 1'b1;
            // Under O every other holder gets SnpUnique, even when the requester is the
            // owner, because such an owner can only have dropped a clean copy.
            if (entry.state == FS_S) begin
              plan.snp_data_valid = 1'b1;
              plan.snp_data_agent = sharer_pick;
            end
          end
        end
      end
      REQ_WRITE_BACK: begin
        plan.txn  = TXN_COPY_BACK;
        plan.pull = own_bit;
        if (own_bit) begin
          next_entry = dropped_entry;
        end
      end
      REQ_EVICT: begin
        plan.txn = TXN_EVICT;
        if (own_bit) begin
          next_entry = dropped_entry;
        end
      end
      REQ_ATOMIC: begin
        if (atomic_bad) begin
          plan.txn = TXN_ERROR;
        end else begin
          plan.txn = TXN_ATOMIC;
          plan.pull = 1'b1;
          plan.comp_data = 1'b1;
          plan.snp_op = (entry.sharers != '0) ? SNP_UNIQUE : SNP_NONE;
          plan.snp_targets = entry.sharers;
          plan.mem_read = !(entry.state == FS_O || entry.state == FS_U);
          next_entry = '0;
        end
      end
      REQ_READ_ONCE: begin
        plan.txn = TXN_IO_READ;
        plan.comp_data = 1'b1;
        if (entry.state == FS_O || entry.state == FS_U) begin
          plan.snp_op = SNP_ONCE;
          plan.snp_targets = AGENTS'(1) << entry.owner;
        end else begin
          plan.mem_read = 1'b1;
        end
      end
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        plan.txn = TXN_IO_WRITE;
        plan.snp_op = (entry.sharers != '0) ? SNP_UNIQUE : SNP_NONE;
        plan.snp_targets = entry.sharers;
        next_entry = '0;
      end
      REQ_STASH_ONCE_SHARED: begin
        plan.txn = TXN_STASH;
        if (!stash_drop) begin
          plan.stash = 1'b1;
          plan.snp_op = SNP_STASH_SHARED;
          plan.snp_targets = target_i;
          plan.grant = hit_i ? ST_S : ST_E;
          plan.stash_fwd = hit_i;
          plan.stash_fwd_agent = (entry.state == FS_S) ? target_pick : entry.owner;
          next_entry.sharers = entry.sharers | target_i;
          if (entry.state == FS_U) begin
            next_entry.state = FS_O;
          end
          if (!hit_i) begin
            next_entry = target_entry;
          end
        end
      end
      REQ_STASH_ONCE_UNIQUE: begin
        plan.txn = TXN_STASH;
        if (!stash_drop) begin
          plan.stash = 1'b1;
          plan.grant = ST_E;
          next_entry = target_entry;
          if (hit_i) begin
            plan.snp_op = SNP_UNIQUE;
            plan.snp_targets = entry.sharers;
            plan.grant_m_if_dirty = 1'b1;
          end else begin
            plan.snp_op = SNP_STASH_UNIQUE;
            plan.snp_targets = target_i;
          end
        end
      end
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH: begin
        plan.txn = TXN_IO_WRITE;
        plan.snp_op = (entry.sharers != '0) ? SNP_UNIQUE : SNP_NONE;
        plan.snp_targets = entry.sharers;
        next_entry = '0;
        if (!stash_drop) begin
          plan.stash = 1'b1;
          plan.grant = ST_M;
          next_entry = target_entry;
        end
      end
      default: begin
        plan.txn = TXN_ERROR;
      end
    endcase

    // Decline replay
    if (kind_i == PK_DECLINE) begin
      plan = '0;
      plan.txn = is_write_stash(op_i) ? TXN_IO_WRITE : TXN_STASH;
      next_entry = removed_entry;
    end
  end

  // Placement on a miss is decoded from the opcode, because next_entry settles
  // too late for the way choice. A scrub never hits, so it leaves its row as it came.
  assign read_places = op_i inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
  assign stash_places = is_stash(op_i) && !stash_blocked && free_found;
  assign allocating   = !hit_i && !(kind_i inside {PK_DECLINE, PK_SCRUB})
                     && (read_places || stash_places);

  // WAY CHOICE
  rb_filter_victim u_victim (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .eligible_i     (eligible_i),
      .valid_i        (valid_ways_i),
      .start_i        (rotate_i),
      .free_found_o   (free_found),
      .free_way_o     (free_way),
      .free_onehot_o  (free_onehot),
      .victim_found_o (victim_found),
      .victim_way_o   (victim_way),
      .victim_onehot_o(victim_onehot)
  );

  always_comb begin
    victim_entry = '0;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      victim_entry = victim_entry | (victim_onehot[w] ? base_row_i[w] : '0);
    end
  end

  // A pinned way holds the new entry, except on a LINK, which pins the hit way unchanged.
  assign pin_entry_o = (kind_i == PK_NEW && owner_valid_i) ? entry : next_entry;

  // OWNER, LINK OR PARK
  always_comb begin
    action_o = ACT_START;
    park_o = PARK_NONE;
    htid_o = (kind_i == PK_NEW) ? alloc_htid_i : tag_htid_i;
    pin_o = 1'b0;
    way_o = '0;
    plan_o = plan;
    row_o = base_row_i;
    victim_valid_o = 1'b0;
    victim_bi_o = '0;
    victim_line_o = '0;
    victim_entry_o = '0;
    handover_htid_o = '0;
    victim_from_valid_o = 1'b0;
    victim_from_htid_o = '0;
    take_alloc_o = 1'b0;
    take_handover_o = 1'b0;
    take_bi_o = 1'b0;
    drop_reservation_o = 1'b0;
    rotate_o = 1'b0;
    write_ways = '0;

    if (kind_i == PK_NEW && owner_valid_i) begin
      // The owner keeps the way its line sits in.
      action_o = ACT_LINK;
      htid_o = owner_htid_i;
      plan_o = '0;
      pin_o = hit_i;
      way_o = hit_i ? hit_way_i : '0;
      drop_reservation_o = 1'b1;
    end else begin
      take_alloc_o = (kind_i == PK_NEW);
      if (hit_i) begin
        pin_o = 1'b1;
        way_o = hit_way_i;
        write_ways = FILTER_WAYS'(1) << hit_way_i;
      end else if (!allocating) begin
        pin_o = 1'b0;
      end else if (gift_valid_i) begin
        // The finished line and its list go to a BI entry, with the finishing
        // tracker as its handover tracker.
        if (bi_free_ok_i) begin
          pin_o = 1'b1;
          way_o = gift_way_i;
          write_ways = FILTER_WAYS'(1) << gift_way_i;
          victim_valid_o = 1'b1;
          victim_bi_o = bi_free_id_i;
          victim_line_o = gift_line_i;
          victim_entry_o = base_row_i[gift_way_i];
          handover_htid_o = gift_from_i;
          victim_from_valid_o = 1'b1;
          victim_from_htid_o = gift_from_i;
          take_bi_o = 1'b1;
        end else begin
          action_o = ACT_PARK;
          park_o   = PARK_BI;
        end
      end else if (free_found) begin
        pin_o = 1'b1;
        way_o = free_way;
        write_ways = free_onehot;
      end else if (victim_found) begin
        if (bi_free_ok_i && handover_ok_i) begin
          pin_o = 1'b1;
          way_o = victim_way;
          write_ways = victim_onehot;
          victim_valid_o = 1'b1;
          victim_bi_o = bi_free_id_i;
          victim_entry_o = victim_entry;
          victim_line_o = {victim_entry.tag, line_i[SET_W-1:0]};
          handover_htid_o = handover_htid_i;
          take_bi_o = 1'b1;
          take_handover_o = 1'b1;
          rotate_o = 1'b1;
        end else begin
          action_o = ACT_PARK;
          park_o   = PARK_BI;
        end
      end else begin
        action_o = ACT_PARK;
        park_o   = PARK_WAY;
      end
      // Written through the one-hot way, which is ready before way_o is encoded.
      for (int w = 0; w < FILTER_WAYS; w++) begin
        if (write_ways[w]) begin
          row_o[w] = next_entry;
        end
      end
    end
  end

  // CHECKS
  `RB_ASSERT_IMPL(GiftOnlyOnRetry, valid_i && gift_valid_i, kind_i == PK_RETRY)
  `RB_ASSERT_IMPL(VictimWasValid, valid_i && victim_valid_o && !victim_from_valid_o,
                  victim_entry_o.state != FS_I)
  `RB_ASSERT_IMPL(IoOpsOnly, valid_i && io_i && !is_write_stash(op_i),
                  op_i inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL})
  `RB_ASSERT_IMPL(WriteStashFromIo, valid_i && is_write_stash(op_i), io_i)
  `RB_ASSERT_IMPL(TargetMatchesStash, valid_i, target_i == (AGENTS'(1) << stash_tgt_i))
  `RB_ASSERT_IMPL(AboveMatchesTarget, valid_i,
                  above_tgt_i == ~((AGENTS'(2) << stash_tgt_i) - AGENTS'(1)))
  `RB_ASSERT_IMPL(SelfMatchesStash, valid_i, stash_self_i == (!io_i && stash_tgt_i == src_i))
  `RB_ASSERT_IMPL(StashNeverEvicts, valid_i && is_stash(op_i),
                  !victim_valid_o && !take_handover_o && !take_bi_o && action_o != ACT_PARK)
  `RB_ASSERT_IMPL(DeclineIsStash, valid_i && kind_i == PK_DECLINE, is_stash(op_i))
  `RB_ASSERT_IMPL(DeclineStartsOnHitWay, valid_i && kind_i == PK_DECLINE,
                  action_o == ACT_START && htid_o == tag_htid_i && pin_o == hit_i)
  `RB_ASSERT_IMPL(DeclineTakesNothing, valid_i && kind_i == PK_DECLINE,
                  !take_alloc_o && !drop_reservation_o && !rotate_o)
  `RB_ASSERT_IMPL(DeclinedTargetNeverOwns, valid_i && kind_i == PK_DECLINE && target_bit,
                  !(entry.state == FS_O && target_owns))
  `RB_ASSERT_IMPL(PlacedStashHoldsTarget, valid_i && kind_i != PK_DECLINE && plan.stash,
                  |(next_entry.sharers & target_i))
  `RB_ASSERT_IMPL(OneResourceAction, valid_i, $onehot0({take_alloc_o, drop_reservation_o}))
  `RB_ASSERT_IMPL(RequesterMatchesSource, valid_i,
                  requester_i == (io_i ? '0 : (AGENTS'(1) << src_i)))
  `RB_ASSERT_IMPL(AboveMatchesSource, valid_i, above_src_i == ~((AGENTS'(2) << src_i) - AGENTS'(1)))
  `RB_ASSERT_IMPL(PinEntryInRow, valid_i && pin_o, pin_entry_o == row_o[way_o])
  `RB_ASSERT_IMPL(AllocatingMatchesTable, valid_i,
                  allocating == (!hit_i && (next_entry.state != FS_I)))
  `RB_ASSERT_IMPL(
      WriteWayIsPinWay, valid_i,
      write_ways == ((action_o == ACT_START && pin_o) ? (FILTER_WAYS'(1) << way_o) : '0))

endmodule
