// Unit testbench for the snoop filter pipeline, checked against its own row and owner model.

`include "rb_assert.svh"

module tb_rb_filter;
  import rb_pkg::*;

  localparam int HISTORY = 16;
  localparam int HAMMING_W = FECC_W - 1;
  localparam int DRAIN_CYCLES = 6;  // an owner that left the view still takes commits
  localparam int QUIET_CYCLES = 40;

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i  = 1'b0;
    rst_ni = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // DUT PORTS
  logic                                    a1_valid_i;
  rb_pipe_tag_t                            a1_tag_i;
  rb_req_t                                 f1_req_i;
  logic                                    hold_o;
  logic                                    sweep_done_o;
  logic         [   HTIDS-1:0]             owner_valid_i;
  logic         [   HTIDS-1:0][LINE_W-1:0] owner_line_i;
  logic         [TRACKERS-1:0]             pin_valid_i;
  logic         [TRACKERS-1:0][ WAY_W-1:0] pin_way_i;
  logic         [TRACKERS-1:0]             gift_valid_i;
  logic         [TRACKERS-1:0][ WAY_W-1:0] gift_way_i;
  logic         [TRACKERS-1:0][HTID_W-1:0] gift_from_htid_i;
  logic         [  HTID_W-1:0]             alloc_htid_i;
  logic                                    handover_ok_i;
  logic         [  HTID_W-1:0]             handover_htid_i;
  logic                                    take_alloc_o;
  logic                                    take_handover_o;
  logic                                    drop_reservation_o;
  logic                                    bi_free_ok_i;
  logic         [  HTID_W-1:0]             bi_free_id_i;
  logic                                    take_bi_o;
  logic         [  AGENTS-1:0][PART_W-1:0] agent_part_i;
  logic         [IO_PORTS-1:0][PART_W-1:0] io_part_i;
  logic         [PARTITIONS-1:0]           stash_cross_i;
  logic                                    commit_valid_o;
  rb_commit_t                              commit_o;
  logic                                    commit_pin_o;
  logic                                    ecc_inject_valid_i;
  logic         [   SET_W-1:0]             ecc_inject_set_i;
  logic         [   WAY_W-1:0]             ecc_inject_way_i;
  logic         [ FCODE_W-1:0]             ecc_inject_mask_i;
  logic                                    ecc_inject_done_o;
  logic                                    err_valid_o;
  rb_err_t                                 err_o;
  logic                                    scrub_free_valid_o;
  logic         [   SET_W-1:0]             scrub_free_set_o;

  rb_filter u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .a1_valid_i        (a1_valid_i),
      .a1_tag_i          (a1_tag_i),
      .f1_req_i          (f1_req_i),
      .hold_o            (hold_o),
      .sweep_done_o      (sweep_done_o),
      .owner_valid_i     (owner_valid_i),
      .owner_line_i      (owner_line_i),
      .pin_valid_i       (pin_valid_i),
      .pin_way_i         (pin_way_i),
      .gift_valid_i      (gift_valid_i),
      .gift_way_i        (gift_way_i),
      .gift_from_htid_i  (gift_from_htid_i),
      .alloc_htid_i      (alloc_htid_i),
      .handover_ok_i     (handover_ok_i),
      .handover_htid_i   (handover_htid_i),
      .take_alloc_o      (take_alloc_o),
      .take_handover_o   (take_handover_o),
      .drop_reservation_o(drop_reservation_o),
      .bi_free_ok_i      (bi_free_ok_i),
      .bi_free_id_i      (bi_free_id_i),
      .take_bi_o         (take_bi_o),
      .agent_part_i      (agent_part_i),
      .io_part_i         (io_part_i),
      .stash_cross_i     (stash_cross_i),
      .commit_valid_o    (commit_valid_o),
      .commit_o          (commit_o),
      .commit_pin_o      (commit_pin_o),
      .ecc_inject_valid_i(ecc_inject_valid_i),
      .ecc_inject_set_i  (ecc_inject_set_i),
      .ecc_inject_way_i  (ecc_inject_way_i),
      .ecc_inject_mask_i (ecc_inject_mask_i),
      .ecc_inject_done_o (ecc_inject_done_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o),
      .scrub_free_valid_o(scrub_free_valid_o),
      .scrub_free_set_o  (scrub_free_set_o)
  );

  // BANK WRITE PORTS
  // Rows are checked where they enter the RAMs, against the model.
  logic [FILTER_BANKS-1:0]             bank_write;
  logic [FILTER_BANKS-1:0][ ROW_W-1:0] bank_row;
  logic [FILTER_BANKS-1:0][FROW_W-1:0] bank_data;

  for (genvar b = 0; b < FILTER_BANKS; b++) begin : g_peek
    assign bank_write[b] = u_dut.g_bank[b].write;
    assign bank_row[b]   = u_dut.g_bank[b].write_row;
    assign bank_data[b]  = u_dut.g_bank[b].write_data;
  end

  // MODEL TYPES
  typedef struct {
    rb_pipe_kind_e kind;
    int            entry;
    int            htid;
    int            partition;
    rb_req_t       req;        // a scrub keeps its set in the line
    longint        f1_first;
    longint        f5_at;      // known once the item leaves F1
  } item_t;

  typedef enum {
    O_FREE,
    O_LIVE,
    O_PARKED,
    O_HANDOFF,
    O_GIFTING,
    O_DRAIN,     // finished with an empty list, out of the view, still pinned
    O_HANDOVER,
    O_DECLINE    // declined stash waiting for its replay
  } owner_state_e;

  // How an older decision named the owner of a line
  typedef enum {
    FROM_REQUEST,    // start or link of a request to the line
    FROM_BI_REPLAY,  // a BI list head handed the line to a tracker
    FROM_VICTIM,     // the line was evicted into a BI entry
    FROM_GIFT        // the line's way was given to a parked request
  } origin_e;

  // Drop reasons in the order the specification lists them
  localparam int DROP_HELD = 0;  // T already holds the line
  localparam int DROP_SELF = 1;  // T is the requester
  localparam int DROP_FULL = 2;  // miss and no free way
  localparam int DROP_PART = 3;  // T in another partition, no cross bit
  localparam int DROP_REASONS = 4;

  localparam int ORIGINS = 4;
  localparam int FORWARD_DEPTH = 4;  // commits back that reach a request before the view does

  typedef struct {
    longint            cycle;
    int                set;
    logic [LINE_W-1:0] line;
    int                line_owner;
    origin_e           line_origin;
    origin_e           victim_origin;
    bit                victim_valid;
    logic [LINE_W-1:0] victim_line;
    int                victim_bi;
    bit                pin;
    int                way;
    bit                scrub;          // a scrub's row write, which names no line
  } record_t;

  typedef struct {
    rb_commit_t commit;
    bit         pin;
    rb_frow_t   row;
    bit         take_alloc;
    bit         take_handover;
    bit         take_bi;
    bit         drop;
    bit         rotate;
    int         line_owner;
    logic [DROP_REASONS-1:0] why;  // drop reasons of a stash
  } expect_t;

  // TEST CONTROL
  string test_name;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint now = 0;
  localparam longint CYCLE_LIMIT = 300000;  // a whole passing run takes about 15,000
  longint since_reset;
  bit gen_on = 0;
  int gen_rate = 100;  // percent of cycles that offer a new request
  int hot_sets[$];
  int tag_count = 20;
  int agent_count = 8;
  int life_min = 4;
  int life_max = 40;
  int bi_life_min = 10;
  int bi_life_max = 40;
  int retry_min = 8;
  int retry_max = 30;
  bit bi_block = 0;
  bit inject_request;
  bit inject_applied;  // the armed injection has hit the RAM
  bit inject_written;  // and did so in the cycle just checked
  int inject_count;
  int inject_bit;
  int inject_set;
  int op_mode = 0;  // 0 any, 1 ReadShared only
  int map_agent[AGENTS];  // partition map registers
  int map_io[IO_PORTS];
  bit map_cross[PARTITIONS];
  int stash_mix = 0;  // percent of new requests that are stashes
  int decline_rate = 50;  // percent of placed stashes that T declines
  int map_churn = 0;  // percent of cycles that rewrite one map register
  int fixed_tags[$];  // when not empty, new requests cycle through these tags

  // decisions seen per request opcode and filter state
  int table_seen[16][4];
  rb_req_op_e table_ops[9] = '{
      REQ_READ_SHARED,
      REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE,
      REQ_WRITE_BACK,
      REQ_EVICT,
      REQ_ATOMIC,
      REQ_READ_ONCE,
      REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_UNIQUE_PTL
  };

  // statistics of one test
  int n_commit, n_link, n_park_way, n_park_bi, n_victim, n_gift, n_replay, n_retry;
  int n_drain_link;  // LINKs taken by an owner that had left the view
  int n_hold, n_err_corrected, n_err_fatal, n_inject;

  // scrubs: issued, clean, found an error, decided on a newer row, held in A1 or F1
  int scrub_rate = 0;  // percent of cycles that offer a scrub of a hot set
  int n_scrub, n_scrub_clean, n_scrub_corrected, n_scrub_fatal, n_scrub_newer, n_scrub_held;
  int n_scrub_free;
  longint scrub_free_due = -1;  // cycle of the expected scrub free
  int scrub_free_want;

  // stash decisions: placed by opcode and state, dropped by sole reason,
  // declines replayed by opcode and state at the replay
  int n_stash_placed[16][4];
  int n_stash_dropped;
  int n_stash_drop_only[DROP_REASONS];
  int n_stash_cross;  // placed across partitions under the cross bit
  int n_decline[16][4];
  int n_decline_miss;

  // requests whose owner came from an older decision still in flight, by
  // request kind, origin and distance in commits, and those among them whose
  // owner differs from the view at F1
  int forward_seen[4][ORIGINS][FORWARD_DEPTH+1];
  int forward_changed[4][ORIGINS][FORWARD_DEPTH+1];

  // last plan decided for each line, for directed checks
  rb_plan_t last_plan[logic [LINE_W-1:0]];

  // MODEL STATE
  rb_frow_t                                model_row     [FILTER_SETS];
  bit                                      touched       [FILTER_SETS];
  logic         [  FROW_W-1:0]             shadow        [FILTER_SETS];
  longint                                  write_cycle   [FILTER_SETS] [$];
  logic         [  FROW_W-1:0]             write_data    [FILTER_SETS] [$];
  longint                                  commit_cycle  [FILTER_SETS] [$];
  longint                                  drain_cycle   [FILTER_SETS] [$];
  record_t                                 records       [          $];
  int                                      model_rotate;
  int                                      model_handover[      HTIDS];

  owner_state_e                            ost           [      HTIDS];
  logic         [  LINE_W-1:0]             oline         [      HTIDS];
  bit                                      opin          [      HTIDS];
  int                                      oway          [      HTIDS];
  int                                      otimer        [      HTIDS];
  rb_park_e                                opark         [      HTIDS];
  rb_req_t                                 oreq          [      HTIDS];
  item_t                                   olist         [      HTIDS] [$];
  bit                                      oqueued       [      HTIDS];
  bit                                      odecline      [      HTIDS];  // T will decline
  bit                                      gift_v        [   TRACKERS];
  int                                      gift_w        [   TRACKERS];
  int                                      gift_f        [   TRACKERS];
  bit                                      pool_free     [   TRACKERS];
  int                                      reserved;
  bit                                      bi_taken      [ BI_ENTRIES];

  item_t                                   replay_q      [          $];
  item_t                                   pipe_q        [          $];
  item_t                                   a1_item;
  item_t                                   f1_item;
  bit                                      a1_busy;
  bit                                      f1_busy;
  int                                      next_entry;

  // views as driven, one slot per cycle
  logic         [   HTIDS-1:0]             h_owner_valid [    HISTORY];
  logic         [   HTIDS-1:0][LINE_W-1:0] h_owner_line  [    HISTORY];
  logic         [TRACKERS-1:0]             h_pin_valid   [    HISTORY];
  logic         [TRACKERS-1:0][ WAY_W-1:0] h_pin_way     [    HISTORY];
  logic         [TRACKERS-1:0]             h_gift_valid  [    HISTORY];
  logic         [TRACKERS-1:0][ WAY_W-1:0] h_gift_way    [    HISTORY];
  logic         [TRACKERS-1:0][HTID_W-1:0] h_gift_from   [    HISTORY];
  logic         [  HTID_W-1:0]             h_alloc       [    HISTORY];
  logic                                    h_handover_ok [    HISTORY];
  logic         [  HTID_W-1:0]             h_handover    [    HISTORY];
  logic                                    h_bi_ok       [    HISTORY];
  logic         [  HTID_W-1:0]             h_bi_id       [    HISTORY];
  logic         [         3:0]             h_takes       [    HISTORY];
  logic                                    h_f4_owned    [    HISTORY];
  int                                      h_agent_part  [    HISTORY] [AGENTS];
  int                                      h_io_part     [    HISTORY] [IO_PORTS];
  bit                                      h_cross       [    HISTORY] [PARTITIONS];
  logic         [  HTID_W-1:0]             h_f4_owner    [    HISTORY];

  function automatic int slot(longint cycle);
    return int'(cycle % HISTORY);
  endfunction

  // REFERENCE SECDED
  // Written from the code definition: data bits fill the codeword positions
  // that are not powers of two, and the Hamming field is the XOR of the
  // positions of every set data bit.
  int position[FENTRY_W];

  function automatic bit power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  initial begin
    static int p = 2;
    for (int i = 0; i < FENTRY_W; i++) begin
      p++;
      while (power_of_two(p)) p++;
      position[i] = p;
    end
  end

  function automatic logic [FCODE_W-1:0] encode_way(rb_fentry_t entry);
    logic [FENTRY_W-1:0] data = entry;
    int hamming = 0;
    for (int i = 0; i < FENTRY_W; i++) if (data[i]) hamming ^= position[i];
    return {^data ^ ^(HAMMING_W'(hamming)), HAMMING_W'(hamming), data};
  endfunction

  function automatic logic [FROW_W-1:0] encode_row(rb_frow_t row);
    logic [FROW_W-1:0] code;
    for (int w = 0; w < FILTER_WAYS; w++) code[w*FCODE_W+:FCODE_W] = encode_way(row[w]);
    return code;
  endfunction

  // Returns 0 clean, 1 corrected, 2 uncorrectable.
  function automatic int decode_way(logic [FCODE_W-1:0] code, output rb_fentry_t entry);
    logic [FENTRY_W-1:0] data = code[FENTRY_W-1:0];
    int syndrome = int'(code[FENTRY_W+:HAMMING_W]);
    bit parity = ^code;
    for (int i = 0; i < FENTRY_W; i++) if (data[i]) syndrome ^= position[i];
    entry = data;
    if (!parity) return (syndrome == 0) ? 0 : 2;
    if (syndrome == 0 || power_of_two(syndrome)) return (syndrome <= FENTRY_W + HAMMING_W) ? 1 : 2;
    for (int i = 0; i < FENTRY_W; i++) begin
      if (position[i] == syndrome) begin
        data[i] = !data[i];
        entry   = data;
        return 1;
      end
    end
    return 2;
  endfunction

  // REFERENCE DECISION TABLE
  function automatic int first_sharer_after(logic [AGENTS-1:0] mask, int agent);
    for (int k = 1; k <= AGENTS; k++) begin
      int a = (agent + k) % AGENTS;
      if (mask[a]) return a;
    end
    return 0;
  endfunction

  function automatic int onehot_index(logic [AGENTS-1:0] mask);
    for (int a = 0; a < AGENTS; a++) if (mask[a]) return a;
    return 0;
  endfunction

  // A stash is read with the reasons that drop it: room says the set has a
  // free way for a miss, and part_ok that the partition check passes.
  function automatic void table_lookup(input rb_req_t q, input rb_fentry_t e, input bit hit,
                                       input bit room, input bit part_ok, output rb_plan_t p,
                                       output rb_fentry_t n, output logic [DROP_REASONS-1:0] why);
    logic [AGENTS-1:0] me = q.io ? '0 : AGENTS'(1) << q.src;
    logic [AGENTS-1:0] rest = hit ? e.sharers & ~me : '0;
    bit mine = hit && (e.sharers & me) != 0;
    bit i_own = hit && !q.io && e.owner == q.src;
    int count = $countones(rest);
    bit once = q.op inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
    rb_fentry_t unique_r;
    rb_fentry_t unique_t;
    rb_fentry_t gone;
    unique_r = '{tag: tag_of(q.line), state: FS_U, owner: q.src, sharers: me};
    unique_t = '{
        tag: tag_of(q.line),
        state: FS_U,
        owner: q.stash_tgt,
        sharers: AGENTS'(1) << q.stash_tgt
    };
    why = '0;
    why[DROP_HELD] = once && hit && e.sharers[q.stash_tgt];
    why[DROP_SELF] = !q.io && q.stash_tgt == q.src;
    why[DROP_FULL] = !hit && !room;
    why[DROP_PART] = !part_ok;
    gone = e;
    gone.sharers = rest;
    if (rest == 0) gone = '0;
    else if (e.state == FS_O && i_own) begin
      gone.state = FS_S;
      gone.owner = '0;
    end
    p = '0;
    p.grant = ST_I;
    p.req_bit = mine;
    n = hit ? e : '0;
    case (q.op)
      REQ_READ_SHARED: begin
        p.txn = TXN_READ;
        p.comp_data = 1;
        if (!hit || (e.state == FS_S && count == 0) || (e.state == FS_U && i_own)) begin
          p.mem_read = 1;
          p.grant = ST_E;
          n = unique_r;
        end else if (e.state == FS_O && i_own) begin
          p.mem_read = 1;
          p.grant = ST_S;
        end else begin
          p.snp_op = SNP_SHARED_FWD;
          p.grant  = ST_S;
          if (e.state == FS_S) p.snp_targets = AGENTS'(1) << first_sharer_after(rest, q.src);
          else p.snp_targets = AGENTS'(1) << e.owner;
          n.sharers = e.sharers | me;
          if (e.state == FS_U) n.state = FS_O;
        end
      end
      REQ_CLEAN_UNIQUE, REQ_READ_UNIQUE: begin
        n = unique_r;
        p.grant = ST_E;
        if (q.op == REQ_CLEAN_UNIQUE && mine) begin
          p.txn = TXN_UPGRADE;
          if (count > 0) p.snp_op = SNP_UNIQUE;
          p.snp_targets = rest;
          if (e.state == FS_O) p.grant = ST_M;
        end else begin
          p.txn = TXN_READ_UNIQUE;
          p.comp_data = 1;
          case (count)
            0: p.mem_read = 1;
            1: begin
              p.snp_op = SNP_UNIQUE_FWD;
              p.snp_targets = rest;
            end
            default: begin
              p.snp_op = SNP_UNIQUE;
              p.snp_targets = rest;
              p.grant_m_if_dirty = 1;
              if (e.state == FS_S) begin
                p.snp_data_valid = 1;
                p.snp_data_agent = AGENT_W'(first_sharer_after(rest, q.src));
              end
            end
          endcase
        end
      end
      REQ_WRITE_BACK: begin
        p.txn  = TXN_COPY_BACK;
        p.pull = mine;
        if (mine) n = gone;
      end
      REQ_EVICT: begin
        p.txn = TXN_EVICT;
        if (mine) n = gone;
      end
      REQ_ATOMIC: begin
        if (q.atomic_op > AOP_CAS || (int'(q.offset) % (1 << q.atomic_size)) != 0) begin
          p.txn = TXN_ERROR;
        end else begin
          p.txn = TXN_ATOMIC;
          p.pull = 1;
          p.comp_data = 1;
          if (hit && e.sharers != 0) p.snp_op = SNP_UNIQUE;
          p.snp_targets = hit ? e.sharers : '0;
          p.mem_read = !(hit && (e.state == FS_O || e.state == FS_U));
          n = '0;
        end
      end
      REQ_READ_ONCE: begin
        p.txn = TXN_IO_READ;
        p.comp_data = 1;
        if (hit && (e.state == FS_O || e.state == FS_U)) begin
          p.snp_op = SNP_ONCE;
          p.snp_targets = AGENTS'(1) << e.owner;
        end else p.mem_read = 1;
      end
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        p.txn = TXN_IO_WRITE;
        if (hit && e.sharers != 0) p.snp_op = SNP_UNIQUE;
        p.snp_targets = hit ? e.sharers : '0;
        n = '0;
      end
      // T takes R's place in the ReadShared table. The offer goes first and
      // the forward, if any, waits for T's answer.
      REQ_STASH_ONCE_SHARED: begin
        p.txn = TXN_STASH;
        if (why == 0) begin
          rb_req_t by_t = q;
          rb_plan_t read;
          rb_fentry_t read_n;
          logic [DROP_REASONS-1:0] unused;
          by_t.op  = REQ_READ_SHARED;
          by_t.io  = 0;
          by_t.src = q.stash_tgt;
          table_lookup(by_t, e, hit, 1, 1, read, read_n, unused);
          p.stash = 1;
          p.snp_op = SNP_STASH_SHARED;
          p.snp_targets = AGENTS'(1) << q.stash_tgt;
          p.grant = read.grant;
          p.stash_fwd = read.snp_op == SNP_SHARED_FWD;
          if (p.stash_fwd) p.stash_fwd_agent = AGENT_W'(onehot_index(read.snp_targets));
          n = read_n;
        end
      end
      REQ_STASH_ONCE_UNIQUE: begin
        p.txn = TXN_STASH;
        if (why == 0) begin
          p.stash = 1;
          p.grant = ST_E;
          n = unique_t;
          if (hit) begin
            p.snp_op = SNP_UNIQUE;
            p.snp_targets = e.sharers;
            p.grant_m_if_dirty = 1;
          end else begin
            p.snp_op = SNP_STASH_UNIQUE;
            p.snp_targets = AGENTS'(1) << q.stash_tgt;
          end
        end
      end
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH: begin
        p.txn = TXN_IO_WRITE;
        if (hit && e.sharers != 0) p.snp_op = SNP_UNIQUE;
        p.snp_targets = hit ? e.sharers : '0;
        n = '0;
        if (why == 0) begin
          p.stash = 1;
          p.grant = ST_M;
          n = unique_t;
        end
      end
      default: p.txn = TXN_ERROR;
    endcase
  endfunction

  function automatic void model_decide(
      input item_t it, input rb_frow_t row, input bit owned, input int owner,
      input logic [FILTER_WAYS-1:0] busy, input bit gift, input int gift_way, input int gift_from,
      input logic [LINE_W-1:0] gift_line, input int alloc, input bit handover_ok,
      input int handover, input bit bi_ok, input int bi_id, input bit part_ok,
      output expect_t ex);
    int set = set_of(it.req.line);
    int hit_way = -1;
    int free_way = -1;
    int victim_way = -1;
    int way = -1;
    rb_fentry_t e;
    rb_fentry_t n;
    rb_plan_t plan;
    for (int w = 0; w < FILTER_WAYS; w++)
    if (row[w].state != FS_I && row[w].tag == tag_of(it.req.line)) hit_way = w;
    e = (hit_way >= 0) ? row[hit_way] : '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) if (!busy[w] && row[w].state == FS_I) free_way = w;
    table_lookup(it.req, e, hit_way >= 0, free_way >= 0, part_ok, plan, n, ex.why);
    // The decline replay takes T out as an Evict by T would, and plans nothing.
    if (it.kind == PK_DECLINE) begin
      rb_req_t by_t = it.req;
      rb_plan_t evict;
      logic [DROP_REASONS-1:0] unused;
      by_t.op  = REQ_EVICT;
      by_t.io  = 0;
      by_t.src = it.req.stash_tgt;
      table_lookup(by_t, e, hit_way >= 0, 1, 1, evict, n, unused);
      plan = '0;
      plan.txn = (it.req.op inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE}) ?
          TXN_STASH : TXN_IO_WRITE;
    end
    ex.commit = '0;
    ex.pin = 0;
    ex.take_alloc = 0;
    ex.take_handover = 0;
    ex.take_bi = 0;
    ex.drop = 0;
    ex.rotate = 0;
    ex.line_owner = 0;
    ex.row = row;
    ex.commit.kind = it.kind;
    ex.commit.entry = ENTRY_W'(it.entry);
    ex.commit.partition = PART_W'(it.partition);
    ex.commit.req = it.req;
    ex.commit.set = SET_W'(set);
    ex.commit.plan = plan;
    ex.commit.action = ACT_START;
    ex.commit.park = PARK_NONE;
    if (it.kind == PK_NEW && owned) begin
      ex.commit.action = ACT_LINK;
      ex.commit.htid = HTID_W'(owner);
      ex.commit.plan = '0;
      ex.drop = 1;
      if (hit_way >= 0) begin
        ex.pin = 1;
        ex.commit.way = WAY_W'(hit_way);
      end
      ex.line_owner = owner;
      return;
    end
    ex.commit.htid = HTID_W'((it.kind == PK_NEW) ? alloc : it.htid);
    ex.take_alloc  = (it.kind == PK_NEW);
    for (int k = FILTER_WAYS - 1; k >= 0; k--) begin
      int w = (model_rotate + k) % FILTER_WAYS;
      if (!busy[w] && row[w].state != FS_I) victim_way = w;
    end
    if (hit_way >= 0) way = hit_way;
    else if (n.state == FS_I) way = -1;
    else if (gift) begin
      if (bi_ok) begin
        way = gift_way;
        ex.commit.victim_valid = 1;
        ex.commit.victim_bi = HTID_W'(bi_id);
        ex.commit.victim_line = gift_line;
        ex.commit.victim_entry = row[gift_way];
        ex.commit.handover_htid = HTID_W'(gift_from);
        ex.commit.victim_from_valid = 1;
        ex.commit.victim_from_htid = HTID_W'(gift_from);
        ex.take_bi = 1;
      end else begin
        ex.commit.action = ACT_PARK;
        ex.commit.park   = PARK_BI;
      end
    end else if (free_way >= 0) way = free_way;
    else if (victim_way >= 0) begin
      if (bi_ok && handover_ok) begin
        way = victim_way;
        ex.commit.victim_valid = 1;
        ex.commit.victim_bi = HTID_W'(bi_id);
        ex.commit.victim_line = {row[way].tag, SET_W'(set)};
        ex.commit.victim_entry = row[way];
        ex.commit.handover_htid = HTID_W'(handover);
        ex.take_bi = 1;
        ex.take_handover = 1;
        ex.rotate = 1;
      end else begin
        ex.commit.action = ACT_PARK;
        ex.commit.park   = PARK_BI;
      end
    end else begin
      ex.commit.action = ACT_PARK;
      ex.commit.park   = PARK_WAY;
    end
    if (ex.commit.action == ACT_START && way >= 0) begin
      ex.pin = 1;
      ex.commit.way = WAY_W'(way);
      ex.row[way] = n;
    end
    if (it.kind == PK_REPLAY && it.htid >= TRACKERS) ex.line_owner = model_handover[it.htid];
    else ex.line_owner = int'(ex.commit.htid);
  endfunction

  // ENVIRONMENT HELPERS
  function automatic item_t blank_item();
    item_t it;
    it.kind = PK_NEW;
    it.entry = 0;
    it.htid = 0;
    it.partition = 0;
    it.req = '0;
    it.f1_first = 0;
    it.f5_at = -1;
    return it;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic rb_req_t random_request();
    rb_req_t q = '0;
    int pick = random_range(0, 99);
    int set = hot_sets[random_range(0, hot_sets.size()-1)];
    int tag;
    if (fixed_tags.size() > 0) begin
      tag = fixed_tags.pop_front();
      fixed_tags.push_back(tag);
    end else tag = random_range(0, tag_count - 1);
    q.line = {TAG_W'(tag), SET_W'(set)};
    q.txn_id = TXN_W'($urandom);
    q.src = AGENT_W'(random_range(0, agent_count - 1));
    q.atomic_size = 2'($urandom);
    q.atomic_op = rb_atomic_op_e'(random_range(0, 6));
    q.offset = OFFSET_W'(random_range(0, 63)) & ~((OFFSET_W'(1) << q.atomic_size) - OFFSET_W'(1));
    if (op_mode == 1) pick = 0;
    if (stash_mix > 0 && random_range(1, 100) <= stash_mix) begin
      int kind = random_range(0, 3);
      q.stash_tgt = AGENT_W'(random_range(0, agent_count - 1));
      q.op = (kind == 0) ? REQ_STASH_ONCE_SHARED : (kind == 1) ? REQ_STASH_ONCE_UNIQUE :
          (kind == 2) ? REQ_WRITE_UNIQUE_FULL_STASH : REQ_WRITE_UNIQUE_PTL_STASH;
      if (kind >= 2) begin
        q.io  = 1;
        q.src = AGENT_W'(random_range(0, IO_PORTS - 1));
      end
      return q;
    end
    if (pick < 30) q.op = REQ_READ_SHARED;
    else if (pick < 45) q.op = REQ_READ_UNIQUE;
    else if (pick < 55) q.op = REQ_CLEAN_UNIQUE;
    else if (pick < 65) q.op = REQ_WRITE_BACK;
    else if (pick < 72) q.op = REQ_EVICT;
    else if (pick < 78) begin
      q.op = REQ_ATOMIC;
      if (pick == 77) q.offset = OFFSET_W'(random_range(0, 63)) | OFFSET_W'(1);
      if (pick == 76) q.atomic_op = rb_atomic_op_e'(7);
    end else begin
      q.io  = 1;
      q.src = AGENT_W'(random_range(0, IO_PORTS - 1));
      if (pick < 86) q.op = REQ_READ_ONCE;
      else if (pick < 93) q.op = REQ_WRITE_UNIQUE_FULL;
      else q.op = REQ_WRITE_UNIQUE_PTL;
    end
    return q;
  endfunction

  function automatic int free_count();
    int count = 0;
    foreach (pool_free[t]) count += pool_free[t];
    return count;
  endfunction

  function automatic bit is_owner_state(owner_state_e state);
    return state inside {O_LIVE, O_PARKED, O_HANDOFF, O_GIFTING, O_DECLINE};
  endfunction

  function automatic void push_replay(int htid);
    item_t it;
    it = olist[htid][0];
    it.kind = PK_REPLAY;
    it.htid = htid;
    replay_q.push_back(it);
    oqueued[htid] = 1;
    ost[htid] = O_HANDOFF;
  endfunction

  function automatic void push_retry(int htid);
    item_t it;
    it = blank_item();
    it.kind = PK_RETRY;
    it.htid = htid;
    it.req = oreq[htid];
    replay_q.push_back(it);
    oqueued[htid] = 1;
  endfunction

  function automatic void push_decline(int htid);
    item_t it;
    it = blank_item();
    it.kind = PK_DECLINE;
    it.htid = htid;
    it.req = oreq[htid];
    replay_q.push_back(it);
    oqueued[htid] = 1;
    odecline[htid] = 0;
    ost[htid] = O_DECLINE;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("[%0s] cycle %0d: %0s", test_name, now, what);
  endfunction

  // Register writes under traffic move one agent or port, or flip one cross bit.
  function automatic void churn_map();
    case (random_range(0, 2))
      0: map_agent[random_range(0, agent_count - 1)] = random_range(0, 2);
      1: map_io[random_range(0, IO_PORTS - 1)] = random_range(0, 2);
      default: map_cross[random_range(0, 2)] ^= 1'b1;
    endcase
  endfunction

  function automatic void clear_map();
    foreach (map_agent[a]) map_agent[a] = 0;
    foreach (map_io[p]) map_io[p] = 0;
    foreach (map_cross[p]) map_cross[p] = 0;
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < FILTER_SETS; s++) begin
      model_row[s] = '0;
      touched[s] = 0;
      shadow[s] = '0;
      write_cycle[s].delete();
      write_data[s].delete();
      commit_cycle[s].delete();
      drain_cycle[s].delete();
    end
    records.delete();
    model_rotate = 0;
    scrub_free_due = -1;
    for (int h = 0; h < HTIDS; h++) begin
      ost[h] = O_FREE;
      oline[h] = '0;
      opin[h] = 0;
      oway[h] = 0;
      otimer[h] = 0;
      olist[h].delete();
      oqueued[h] = 0;
      odecline[h] = 0;
      model_handover[h] = 0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      gift_v[t] = 0;
      pool_free[t] = 1;
    end
    for (int b = 0; b < BI_ENTRIES; b++) bi_taken[b] = 0;
    reserved = 0;
    replay_q.delete();
    pipe_q.delete();
    a1_busy = 0;
    f1_busy = 0;
  endfunction

  // RAM value of a set as a read issued in this cycle sees it
  function automatic logic [FROW_W-1:0] ram_at(int set, longint cycle, output bit known);
    known  = 0;
    ram_at = '0;
    foreach (write_cycle[set][i]) begin
      if (write_cycle[set][i] < cycle) begin
        ram_at = write_data[set][i];
        known  = 1;
      end
    end
  endfunction

  function automatic bit queued_at(int set, longint cycle);
    longint last_commit = -1;
    longint last_drain = -1;
    foreach (commit_cycle[set][i])
    if (commit_cycle[set][i] <= cycle - 1) last_commit = commit_cycle[set][i];
    foreach (drain_cycle[set][i])
    if (drain_cycle[set][i] <= cycle - 1) last_drain = drain_cycle[set][i];
    return last_commit >= 0 && last_commit >= last_drain;
  endfunction

  // ECC EXPECTATION
  // A row read from the RAM with a flipped bit is logged, unless the queue
  // or an older row write in flight supplied a newer row. The row returned is
  // the newest one, with an uncorrectable way read as invalid.
  function automatic bit expect_error(input item_t it, input longint t, input int set,
                                      output rb_frow_t row, output bit expect_err,
                                      output bit expect_fatal, output int expect_way);
    bit known;
    bit from_ram = 1;
    logic [FROW_W-1:0] raw = ram_at(set, it.f1_first - 1, known);
    row = model_row[set];
    expect_err = 0;
    expect_fatal = 0;
    expect_way = 0;
    for (longint c = it.f1_first; c <= t - 4; c++) if (queued_at(set, c)) from_ram = 0;
    foreach (records[i])
    if (records[i].cycle >= t - 4 && records[i].cycle <= t - 1 && records[i].set == set)
      from_ram = 0;
    if (from_ram && known) begin
      for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
        rb_fentry_t decoded;
        int status = decode_way(raw[w*FCODE_W+:FCODE_W], decoded);
        if (status == 2) begin
          row[w] = '0;
          if (!expect_fatal) expect_way = w;
          expect_fatal = 1;
        end
        if (status == 1 && decoded != model_row[set][w])
          fail("corrected way differs from the model");
      end
      for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
        rb_fentry_t decoded;
        int status = decode_way(raw[w*FCODE_W+:FCODE_W], decoded);
        if (!expect_fatal && status == 1) expect_way = w;
        if (status != 0) expect_err = 1;
      end
    end
    return from_ram;
  endfunction

  // SCRUB CHECK
  // A scrub at F5 writes and logs only what its own decode found, and raises
  // nothing else.
  function automatic void check_scrub();
    item_t it = pipe_q.pop_front();
    longint t = now;
    int set = set_of(it.req.line);
    rb_frow_t row;
    bit expect_err;
    bit expect_fatal;
    int expect_way;
    bit from_ram;

    from_ram = expect_error(it, t, set, row, expect_err, expect_fatal, expect_way);
    if (commit_valid_o !== 1'b0) fail($sformatf("commit raised by a scrub of set %0d", set));
    if (h_takes[slot(t-1)] !== '0) fail($sformatf("scrub of set %0d took a tracker or BI entry", set));
    if (err_valid_o !== expect_err) begin
      fail($sformatf("scrub of set %0d logged %0d, want %0d", set, err_valid_o, expect_err));
    end else if (expect_err) begin
      rb_err_t want;
      want.code = expect_fatal ? ERR_ECC_FATAL : ERR_ECC_CORRECTED;
      want.info = {3'd0, 1'b1, 8'(expect_way), 16'(set)};
      if (err_o !== want) fail($sformatf("scrub error %p, want %p", err_o, want));
    end

    n_scrub++;
    if (!from_ram) n_scrub_newer++;
    if (!expect_err) begin
      n_scrub_clean++;
      return;
    end

    // the corrected row is written and forwarded like a request's
    model_row[set] = row;
    touched[set]   = 1;
    commit_cycle[set].push_back(t);
    if (commit_cycle[set].size() > 8) void'(commit_cycle[set].pop_front());
    records.push_back('{
        cycle: t,
        set: set,
        line: '0,
        line_owner: 0,
        line_origin: FROM_REQUEST,
        victim_origin: FROM_VICTIM,
        victim_valid: 0,
        victim_line: '0,
        victim_bi: 0,
        pin: 0,
        way: 0,
        scrub: 1
    });
    while (records.size() > 8) void'(records.pop_front());
    if (expect_fatal) begin
      n_scrub_fatal++;
      scrub_free_due  = t + 1;
      scrub_free_want = set;
    end else n_scrub_corrected++;
  endfunction

  // COMMIT CHECK
  function automatic void check_commit(rb_commit_t got, bit got_pin);
    item_t it;
    expect_t ex;
    longint t = now;
    int set;
    logic [LINE_W-1:0] line;
    bit owned = 0;
    int owner = 0;
    logic [FILTER_WAYS-1:0] busy = '0;
    logic [FILTER_WAYS-1:0] line_pinned = '0;  // pinned only by trackers of this line
    bit gift = 0;
    int gift_way = 0;
    int gift_from = 0;
    logic [LINE_W-1:0] gift_line = '0;
    rb_frow_t row;
    bit expect_err = 0;
    bit expect_fatal = 0;
    int expect_way = 0;
    logic [3:0] takes;
    record_t rec;
    bit view_owned;
    int view_owner;
    int distance = 0;  // commits back to the newest older decision naming the line
    origin_e origin = FROM_REQUEST;
    string forward = "";
    bit part_ok;
    bit cross_used;

    if (pipe_q.size() == 0) begin
      fail("commit with no request in flight");
      return;
    end
    it   = pipe_q.pop_front();
    line = it.req.line;
    set  = set_of(line);
    if (it.kind == PK_SCRUB) fail($sformatf("commit for a scrub of set %0d", set));

    // owner view at F1, then every decision that committed since
    for (int h = 0; h < HTIDS; h++) begin
      if (h_owner_valid[slot(t-4)][h] && h_owner_line[slot(t-4)][h] == line) begin
        if (owned) fail($sformatf("two owners of line %h in the view", line));
        owned = 1;
        owner = h;
      end
    end
    view_owned = owned;
    view_owner = owner;
    foreach (records[i]) begin
      if (records[i].cycle >= t - FORWARD_DEPTH && records[i].cycle <= t - 1 && !records[i].scrub)
      begin
        if (records[i].line == line) begin
          owned = 1;
          owner = records[i].line_owner;
          distance = int'(t - records[i].cycle);
          origin = records[i].line_origin;
        end
        if (records[i].victim_valid && records[i].victim_line == line) begin
          owned = 1;
          owner = records[i].victim_bi;
          distance = int'(t - records[i].cycle);
          origin = records[i].victim_origin;
        end
      end
    end
    if (distance > 0) begin
      forward =
          $sformatf(" (owner %0d forwarded from %0d back, %s)", owner, distance, origin.name());
    end

    // pins at F2, then pins of decisions since
    for (int tr = 0; tr < TRACKERS; tr++) begin
      if (h_pin_valid[slot(t-3)][tr] && h_owner_line[slot(t-3)][tr] == line)
        line_pinned[h_pin_way[slot(t-3)][tr]] = 1;
      else if (h_pin_valid[slot(t-3)][tr] && set_of(h_owner_line[slot(t-3)][tr]) == set)
        busy[h_pin_way[slot(t-3)][tr]] = 1;
    end
    foreach (records[i]) begin
      if (records[i].cycle >= t - 3 && records[i].cycle <= t - 1 && records[i].pin &&
          records[i].set == set)
        busy[records[i].way] = 1;
    end

    if (it.kind == PK_RETRY && h_gift_valid[slot(t-2)][it.htid]) begin
      gift = 1;
      gift_way = h_gift_way[slot(t-2)][it.htid];
      gift_from = h_gift_from[slot(t-2)][it.htid];
      gift_line = h_owner_line[slot(t-2)][gift_from];
    end

    void'(expect_error(it, t, set, row, expect_err, expect_fatal, expect_way));

    // A way pinned by trackers of this line is free to it while its entry is I.
    for (int w = 0; w < FILTER_WAYS; w++) if (line_pinned[w] && row[w].state != FS_I) busy[w] = 1;

    // The filter reads the map and the cross bits as the request leaves F3.
    begin
      int map = slot(t - 2);
      int req_part = it.req.io ? h_io_part[map][it.req.src % IO_PORTS] :
          h_agent_part[map][it.req.src];
      part_ok = req_part == h_agent_part[map][it.req.stash_tgt] || h_cross[map][req_part];
      cross_used = part_ok && req_part != h_agent_part[map][it.req.stash_tgt];
    end

    model_decide(it, row, owned, owner, busy, gift, gift_way, gift_from, gift_line,
                 int'(h_alloc[slot(t-1)]), h_handover_ok[slot(t-1)], int'(h_handover[slot(t-1)]),
                 h_bi_ok[slot(t-1)], int'(h_bi_id[slot(t-1)]), part_ok, ex);

    if (got !== ex.commit) begin
      fail($sformatf(
           "commit mismatch for %s line %h op %s%s\n  got  %p\n  want %p",
           it.kind.name(),
           line,
           it.req.op.name(),
           forward,
           got,
           ex.commit
           ));
    end
    // The owner is also read at F4 inside the filter, because a replay or a
    // retry commits the same whether or not it saw itself as the owner.
    if (h_f4_owned[slot(t-1)] !== owned || (owned && h_f4_owner[slot(t-1)] !== HTID_W'(owner)))
      fail($sformatf(
           "%s line %h saw owner %0d/%0d at F4, want %0d/%0d%s",
           it.kind.name(),
           line,
           h_f4_owned[slot(t-1)],
           h_f4_owner[slot(t-1)],
           owned,
           owner,
           forward
           ));
    if (got_pin !== ex.pin) fail($sformatf("pin %0d, want %0d", got_pin, ex.pin));
    takes = h_takes[slot(t-1)];
    if (takes !== {ex.take_alloc, ex.take_handover, ex.take_bi, ex.drop})
      fail($sformatf(
           "pool and BI takes %b, want %b",
           takes,
           {
             ex.take_alloc, ex.take_handover, ex.take_bi, ex.drop
           }
           ));
    if (err_valid_o !== expect_err) begin
      fail($sformatf("error log %0d, want %0d", err_valid_o, expect_err));
    end else if (expect_err) begin
      rb_err_t want;
      want.code = expect_fatal ? ERR_ECC_FATAL : ERR_ECC_CORRECTED;
      want.info = {4'd0, 8'(expect_way), 16'(set)};
      if (err_o !== want) fail($sformatf("error %p, want %p", err_o, want));
    end

    // apply
    model_row[set] = ex.row;
    touched[set]   = 1;
    commit_cycle[set].push_back(t);
    if (commit_cycle[set].size() > 8) void'(commit_cycle[set].pop_front());
    if (ex.rotate) model_rotate = (int'(ex.commit.way) + 1) % FILTER_WAYS;
    if (ex.commit.victim_valid) model_handover[ex.commit.victim_bi] = ex.commit.handover_htid;
    rec = '{
        cycle: t,
        set: set,
        line: line,
        line_owner: ex.line_owner,
        line_origin: (it.kind == PK_REPLAY && it.htid >= TRACKERS) ? FROM_BI_REPLAY : FROM_REQUEST,
        victim_origin: ex.commit.victim_from_valid ? FROM_GIFT : FROM_VICTIM,
        victim_valid: ex.commit.victim_valid,
        victim_line: ex.commit.victim_line,
        victim_bi: ex.commit.victim_bi,
        pin: ex.pin,
        way: ex.commit.way,
        scrub: 0
    };
    records.push_back(rec);
    while (records.size() > 8) void'(records.pop_front());

    n_commit++;
    if (ex.commit.action != ACT_LINK) begin
      int state = 0;
      bit hit = 0;
      for (int w = 0; w < FILTER_WAYS; w++) begin
        if (row[w].state != FS_I && row[w].tag == tag_of(line)) begin
          state = int'(row[w].state);
          hit   = 1;
        end
      end
      if (it.kind == PK_DECLINE) begin
        n_decline[int'(it.req.op)][state]++;
        if (!hit) n_decline_miss++;
      end else begin
        table_seen[int'(it.req.op)][state]++;
        if (ex.commit.plan.stash) begin
          n_stash_placed[int'(it.req.op)][state]++;
          if (cross_used) n_stash_cross++;
        end else if (it.req.op inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE,
                                       REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}) begin
          n_stash_dropped++;
          if ($onehot(ex.why)) begin
            for (int r = 0; r < DROP_REASONS; r++) if (ex.why[r]) n_stash_drop_only[r]++;
          end
        end
      end
      if (it.kind != PK_DECLINE) last_plan[line] = ex.commit.plan;
    end
    if (ex.commit.action == ACT_LINK) n_link++;
    if (ex.commit.park == PARK_WAY) n_park_way++;
    if (ex.commit.park == PARK_BI) n_park_bi++;
    if (ex.commit.victim_valid) n_victim++;
    if (ex.commit.victim_from_valid) n_gift++;
    if (it.kind == PK_REPLAY) n_replay++;
    if (it.kind == PK_RETRY) n_retry++;
    if (distance > 0) begin
      int kind = int'(it.kind);
      forward_seen[kind][origin][distance]++;
      if (owned != view_owned || owner != view_owner) forward_changed[kind][origin][distance]++;
    end
    if (expect_err && expect_fatal) n_err_fatal++;
    if (expect_err && !expect_fatal) n_err_corrected++;

    apply_to_owners(it, ex);
  endfunction

  // TRACKERS AND BI ENTRIES
  function automatic void apply_to_owners(item_t it, expect_t ex);
    int h = int'(ex.commit.htid);
    int tracker = h;
    bit start = ex.commit.action == ACT_START;
    if (ex.commit.action == ACT_LINK) begin
      olist[h].push_back(it);
      if (ex.pin) begin
        opin[h] = 1;
        oway[h] = int'(ex.commit.way);
      end
      if (ost[h] == O_DRAIN) begin
        n_drain_link++;
        push_replay(h);
      end
      else if (ost[h] == O_FREE || ost[h] == O_HANDOVER)
        fail($sformatf("link to idle owner %0d", h));
      return;
    end
    if (it.kind == PK_DECLINE) begin
      if (ost[h] != O_DECLINE) fail($sformatf("decline replay of %0d that did not decline", h));
      oqueued[h] = 0;
      ost[h] = O_LIVE;
      otimer[h] = random_range(1, 4);
      return;
    end
    if (it.kind == PK_REPLAY) begin
      item_t head = olist[h].pop_front();
      if (head.entry != it.entry) fail("replay is not the head of its list");
      oqueued[h] = 0;
      if (h >= TRACKERS) begin
        tracker = model_handover[h];
        olist[tracker] = olist[h];
        olist[h].delete();
        ost[h] = O_FREE;
        bi_taken[h-TRACKERS] = 0;
      end
    end
    if (it.kind == PK_RETRY) begin
      oqueued[h] = 0;
      gift_v[h]  = 0;
    end
    if (it.kind == PK_NEW) olist[tracker].delete();
    ost[tracker] = start ? O_LIVE : O_PARKED;
    oline[tracker] = it.req.line;
    opin[tracker] = ex.pin;
    oway[tracker] = int'(ex.commit.way);
    opark[tracker] = ex.commit.park;
    oreq[tracker] = it.req;
    otimer[tracker] = start ? random_range(life_min, life_max) : random_range(retry_min, retry_max);
    odecline[tracker] = start && ex.commit.plan.stash && random_range(1, 100) <= decline_rate;
    if (ex.commit.victim_valid) begin
      int b = int'(ex.commit.victim_bi);
      ost[b] = O_LIVE;
      oline[b] = ex.commit.victim_line;
      otimer[b] = random_range(bi_life_min, bi_life_max);
      olist[b].delete();
      if (ex.commit.victim_from_valid) begin
        int from = int'(ex.commit.victim_from_htid);
        olist[b] = olist[from];
        olist[from].delete();
        ost[from]  = O_HANDOVER;
        opin[from] = 0;
      end
    end
  endfunction

  function automatic void finish_owner(int h);
    if (h < TRACKERS && opin[h]) begin
      for (int p = 0; p < TRACKERS; p++) begin
        if (ost[p] == O_PARKED && opark[p] == PARK_WAY && !gift_v[p] && !oqueued[p] && set_of(
                oline[p]
            ) == set_of(
                oline[h]
            )) begin
          gift_v[p] = 1;
          gift_w[p] = oway[h];
          gift_f[p] = h;
          ost[h] = O_GIFTING;
          push_retry(p);
          return;
        end
      end
    end
    if (olist[h].size() > 0) push_replay(h);
    else begin
      ost[h] = O_DRAIN;
      otimer[h] = DRAIN_CYCLES;
    end
  endfunction

  function automatic void step_owners();
    for (int h = 0; h < HTIDS; h++) begin
      if (ost[h] inside {O_LIVE, O_PARKED, O_DRAIN}) begin
        if (otimer[h] > 0) otimer[h]--;
        if (otimer[h] == 0) begin
          case (ost[h])
            O_LIVE: begin
              if (odecline[h]) push_decline(h);
              else finish_owner(h);
            end
            O_PARKED: begin
              if (!oqueued[h]) push_retry(h);
              otimer[h] = random_range(retry_min, retry_max);
            end
            O_DRAIN: begin
              ost[h]  = O_FREE;
              opin[h] = 0;
              if (h < TRACKERS) pool_free[h] = 1;
              else begin
                bi_taken[h-TRACKERS] = 0;
                ost[ohandover_of(h)] = O_FREE;
                pool_free[ohandover_of(h)] = 1;
              end
            end
            default: ;
          endcase
        end
      end
    end
  endfunction

  function automatic int ohandover_of(int bi);
    return model_handover[bi];
  endfunction

  // CYCLE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_model();
      since_reset = -1;
      a1_valid_i <= 1'b0;
      ecc_inject_valid_i <= 1'b0;
      ecc_inject_set_i <= '0;
      ecc_inject_way_i <= '0;
      ecc_inject_mask_i <= '0;
      inject_request = 0;
      drive_views();
    end else begin
      cycle();
    end
  end

  task automatic drive_views();
    logic [HTIDS-1:0] ov;
    logic [HTIDS-1:0][LINE_W-1:0] ol;
    logic [TRACKERS-1:0] pv;
    logic [TRACKERS-1:0][WAY_W-1:0] pw;
    logic [TRACKERS-1:0] gv;
    logic [TRACKERS-1:0][WAY_W-1:0] gw;
    logic [TRACKERS-1:0][HTID_W-1:0] gf;
    int low = -1;
    int high = -1;
    int bi_low = -1;
    for (int h = 0; h < HTIDS; h++) begin
      ov[h] = is_owner_state(ost[h]);
      ol[h] = oline[h];
    end
    for (int t = 0; t < TRACKERS; t++) begin
      pv[t] = opin[t] && (ost[t] inside {O_LIVE, O_HANDOFF, O_GIFTING, O_DRAIN, O_DECLINE});
      pw[t] = WAY_W'(oway[t]);
      gv[t] = gift_v[t];
      gw[t] = WAY_W'(gift_w[t]);
      gf[t] = HTID_W'(gift_f[t]);
      if (pool_free[t]) begin
        if (low < 0) low = t;
        high = t;
      end
    end
    for (int b = BI_ENTRIES - 1; b >= 0; b--) if (!bi_taken[b]) bi_low = b;
    owner_valid_i <= ov;
    owner_line_i <= ol;
    pin_valid_i <= pv;
    pin_way_i <= pw;
    gift_valid_i <= gv;
    gift_way_i <= gw;
    gift_from_htid_i <= gf;
    alloc_htid_i <= HTID_W'((low < 0) ? 0 : low);
    handover_htid_i <= HTID_W'((high < 0) ? 0 : high);
    handover_ok_i <= (free_count() - reserved) >= 1;
    bi_free_ok_i <= !bi_block && bi_low >= 0;
    bi_free_id_i <= HTID_W'(TRACKERS + ((bi_low < 0) ? 0 : bi_low));
    for (int a = 0; a < AGENTS; a++) agent_part_i[a] <= PART_W'(map_agent[a]);
    for (int p = 0; p < IO_PORTS; p++) io_part_i[p] <= PART_W'(map_io[p]);
    for (int p = 0; p < PARTITIONS; p++) stash_cross_i[p] <= map_cross[p];
  endtask

  task automatic cycle();
    since_reset++;

    // record what the DUT saw this cycle
    h_owner_valid[slot(now)] = owner_valid_i;
    h_owner_line[slot(now)] = owner_line_i;
    h_pin_valid[slot(now)] = pin_valid_i;
    h_pin_way[slot(now)] = pin_way_i;
    h_gift_valid[slot(now)] = gift_valid_i;
    h_gift_way[slot(now)] = gift_way_i;
    h_gift_from[slot(now)] = gift_from_htid_i;
    h_alloc[slot(now)] = alloc_htid_i;
    h_handover_ok[slot(now)] = handover_ok_i;
    h_handover[slot(now)] = handover_htid_i;
    h_bi_ok[slot(now)] = bi_free_ok_i;
    h_bi_id[slot(now)] = bi_free_id_i;
    h_takes[slot(now)] = {take_alloc_o, take_handover_o, take_bi_o, drop_reservation_o};
    h_f4_owned[slot(now)] = u_dut.u_commit.f4_owner.valid;
    h_f4_owner[slot(now)] = u_dut.u_commit.f4_owner.htid;
    for (int a = 0; a < AGENTS; a++) h_agent_part[slot(now)][a] = int'(agent_part_i[a]);
    for (int p = 0; p < IO_PORTS; p++) h_io_part[slot(now)][p] = int'(io_part_i[p]);
    for (int p = 0; p < PARTITIONS; p++) h_cross[slot(now)][p] = stash_cross_i[p];

    // sweep
    if (since_reset < ROWS_PER_BANK) begin
      if (sweep_done_o !== 1'b0 || hold_o !== 1'b1)
        fail("sweep_done or hold wrong during the sweep");
      for (int b = 0; b < FILTER_BANKS; b++) begin
        if (bank_write[b] !== 1'b1 || bank_row[b] !== ROW_W'(since_reset) || bank_data[b] !== '0)
          fail($sformatf("sweep write of bank %0d wrong", b));
      end
    end else begin
      if (sweep_done_o !== 1'b1) fail("sweep_done low after the sweep");
      if (since_reset == ROWS_PER_BANK && hold_o !== 1'b0)
        fail("hold high in the first cycle after the sweep");
    end
    if (since_reset < ROWS_PER_BANK) begin
      for (int b = 0; b < FILTER_BANKS; b++) begin
        int set = int'({bank_row[b], BANK_W'(b)});
        write_cycle[set].push_back(now);
        write_data[set].push_back('0);
        shadow[set] = '0;
      end
    end else begin
      // Done follows the corrupted write by one cycle.
      if (ecc_inject_done_o != inject_written) begin
        fail(ecc_inject_done_o ? "injection done without a write" : "injection done missing");
      end
      inject_written = 1'b0;
      if (hold_o) n_hold++;
      for (int b = 0; b < FILTER_BANKS; b++) begin
        if (bank_write[b]) begin
          int set = int'({bank_row[b], BANK_W'(b)});
          logic [FROW_W-1:0] want = encode_row(model_row[set]);
          if (ecc_inject_valid_i && !inject_applied && set == int'(ecc_inject_set_i)
              && bank_data[b] === (want ^ (FROW_W'(ecc_inject_mask_i)
                                           << (FCODE_W * int'(ecc_inject_way_i))))) begin
            inject_applied = 1'b1;
            inject_written = 1'b1;
            n_inject++;
          end else if (bank_data[b] !== want) begin
            fail($sformatf("row of set %0d written wrong", set));
          end
          shadow[set] = bank_data[b];
          write_cycle[set].push_back(now);
          write_data[set].push_back(bank_data[b]);
          drain_cycle[set].push_back(now);
          while (write_cycle[set].size() > 4) begin
            void'(write_cycle[set].pop_front());
            void'(write_data[set].pop_front());
          end
          if (drain_cycle[set].size() > 8) void'(drain_cycle[set].pop_front());
        end
      end
    end
    if (ecc_inject_done_o) begin
      ecc_inject_valid_i <= 1'b0;
    end else if (inject_request) begin
      inject_applied = 1'b0;
      ecc_inject_set_i   <= SET_W'(inject_set);
      ecc_inject_way_i   <= WAY_W'(inject_bit / FCODE_W);
      ecc_inject_mask_i  <= ((FCODE_W'(1) << inject_count) - FCODE_W'(1)) << (inject_bit % FCODE_W);
      ecc_inject_valid_i <= 1'b1;
    end
    inject_request = 0;

    // pool and BI takes at F4
    if (take_alloc_o) begin
      if (!pool_free[alloc_htid_i] || reserved == 0) fail("alloc of a busy tracker");
      pool_free[alloc_htid_i] = 0;
      reserved--;
    end
    if (drop_reservation_o) reserved--;
    if (take_handover_o) begin
      if (!pool_free[handover_htid_i]) fail("handover of a busy tracker");
      pool_free[handover_htid_i] = 0;
      ost[handover_htid_i] = O_HANDOVER;
    end
    if (take_bi_o) bi_taken[bi_free_id_i-TRACKERS] = 1;

    // scrub or commit at F5
    if (pipe_q.size() > 0 && pipe_q[0].kind == PK_SCRUB && pipe_q[0].f5_at == now) check_scrub();
    else if (commit_valid_o === 1'b1) check_commit(commit_o, commit_pin_o);
    else if (commit_valid_o !== 1'b0) fail("commit_valid unknown");
    else if (err_valid_o !== 1'b0) fail("error without a commit or scrub");
    if (scrub_free_valid_o !== (scrub_free_due == now)) begin
      fail($sformatf("scrub free %0d, want %0d", scrub_free_valid_o, scrub_free_due == now));
    end else if (scrub_free_valid_o) begin
      if (scrub_free_set_o !== SET_W'(scrub_free_want)) fail("scrub free names the wrong set");
      n_scrub_free++;
    end
    if (hold_o && since_reset >= ROWS_PER_BANK && ((a1_busy && a1_item.kind == PK_SCRUB)
                                                  || (f1_busy && f1_item.kind == PK_SCRUB)))
      n_scrub_held++;

    step_owners();

    // pipeline entry
    if (!hold_o) begin
      if (f1_busy) pipe_q[pipe_q.size()-1].f5_at = now + 4;
      if (a1_busy) begin
        f1_item = a1_item;
        f1_item.f1_first = now + 1;
        pipe_q.push_back(f1_item);
        f1_busy = 1;
      end else f1_busy = 0;
      a1_busy = 0;
    end
    if (!a1_busy && since_reset + 1 >= ROWS_PER_BANK && (!hold_o || since_reset + 1 == ROWS_PER_BANK)) begin
      if (replay_q.size() > 0) begin
        a1_item = replay_q.pop_front();
        a1_busy = 1;
      end else if (gen_on && scrub_rate > 0 && random_range(1, 100) <= scrub_rate) begin
        a1_item = blank_item();
        a1_item.kind = PK_SCRUB;
        a1_item.req.line = LINE_W'(hot_sets[random_range(0, hot_sets.size()-1)]);
        a1_busy = 1;
      end else if (gen_on && random_range(
              1, 100
          ) <= gen_rate && free_count() - reserved > HANDOVER_RESERVE) begin
        a1_item = blank_item();
        a1_item.kind = PK_NEW;
        a1_item.entry = next_entry;
        next_entry = (next_entry + 1) % REQ_ENTRIES;
        a1_item.partition = random_range(0, PARTITIONS - 1);
        a1_item.req = random_request();
        reserved++;
        a1_busy = 1;
      end
    end
    a1_valid_i <= a1_busy;
    a1_tag_i <= '{
        kind: a1_item.kind,
        entry: ENTRY_W'(a1_item.entry),
        htid: HTID_W'(a1_item.htid),
        partition: PART_W'(a1_item.partition),
        line: a1_item.req.line
    };
    if (f1_busy && f1_item.kind == PK_SCRUB) f1_req_i <= '0;
    else f1_req_i <= f1_busy ? f1_item.req : rb_req_t'({$urandom, $urandom, $urandom});
    if (map_churn > 0 && random_range(1, 100) <= map_churn) churn_map();
    drive_views();
    if (now > CYCLE_LIMIT) $fatal(1, "FAIL tb_filter: cycle watchdog at %0d cycles", now);
    now++;
  endtask

  // TEST STEPS
  task automatic reset_dut();
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni <= 1'b1;
  endtask

  task automatic wait_sweep();
    wait (since_reset >= ROWS_PER_BANK);
  endtask

  task automatic clear_stats();
    n_commit = 0;
    n_link = 0;
    n_drain_link = 0;
    n_park_way = 0;
    n_park_bi = 0;
    n_victim = 0;
    n_gift = 0;
    n_replay = 0;
    n_retry = 0;
    n_hold = 0;
    n_err_corrected = 0;
    n_err_fatal = 0;
    n_inject = 0;
    n_scrub = 0;
    n_scrub_clean = 0;
    n_scrub_corrected = 0;
    n_scrub_fatal = 0;
    n_scrub_newer = 0;
    n_scrub_held = 0;
    n_scrub_free = 0;
    for (int op = 0; op < 16; op++) begin
      for (int state = 0; state < 4; state++) begin
        n_stash_placed[op][state] = 0;
        n_decline[op][state] = 0;
      end
    end
    foreach (n_stash_drop_only[r]) n_stash_drop_only[r] = 0;
    n_stash_dropped = 0;
    n_stash_cross = 0;
    n_decline_miss = 0;
    last_plan.delete();
    foreach (forward_seen[kind, origin, distance]) begin
      forward_seen[kind][origin][distance] = 0;
      forward_changed[kind][origin][distance] = 0;
    end
  endtask

  function automatic bit all_idle();
    if (a1_busy || f1_busy || pipe_q.size() > 0 || replay_q.size() > 0) return 0;
    for (int h = 0; h < HTIDS; h++) if (ost[h] != O_FREE) return 0;
    return 1;
  endfunction

  task automatic quiesce(int limit = 20000);
    int waited = 0;
    gen_on   = 0;
    bi_block = 0;
    while (!all_idle() && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (!all_idle()) fail("traffic did not drain");
    repeat (QUIET_CYCLES) @(posedge clk_i);
  endtask

  task automatic check_rows();
    for (int s = 0; s < FILTER_SETS; s++) begin
      if (touched[s] && shadow[s] !== encode_row(model_row[s]))
        fail($sformatf("RAM row of set %0d differs from the model at the end", s));
    end
    if (reserved != 0) fail($sformatf("%0d reservations left", reserved));
    if (free_count() != TRACKERS) fail("trackers left taken");
  endtask

  task automatic wait_idle_pipe();
    do @(posedge clk_i); while (a1_busy || f1_busy || pipe_q.size() > 0 || replay_q.size() > 0);
    repeat (10) @(posedge clk_i);
  endtask

  task automatic issue(rb_req_op_e op, int set, int tag, int agent);
    item_t it = blank_item();
    it.kind = PK_NEW;
    it.entry = next_entry;
    next_entry = (next_entry + 1) % REQ_ENTRIES;
    it.req.op = op;
    it.req.src = AGENT_W'(agent);
    if (op inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                   REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}) begin
      it.req.io  = 1;
      it.req.src = AGENT_W'(agent % IO_PORTS);
    end
    it.req.line = {TAG_W'(tag), SET_W'(set)};
    reserved++;
    replay_q.push_back(it);
  endtask

  task automatic issue_stash(rb_req_op_e op, logic [LINE_W-1:0] line, int agent, int target);
    issue(op, set_of(line), int'(tag_of(line)), agent);
    replay_q[replay_q.size()-1].req.stash_tgt = AGENT_W'(target);
  endtask

  // Requests queued at a falling edge enter A1 at the next rising edge, one
  // per cycle in queue order, so spacing counts whole cycles.
  task automatic issue_line(rb_req_op_e op, logic [LINE_W-1:0] line, int agent);
    issue(op, set_of(line), int'(tag_of(line)), agent);
  endtask

  task automatic wait_entry(rb_pipe_kind_e kind, int htid);
    int waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
    end while (!(a1_busy && a1_item.kind == kind && a1_item.htid == htid) && waited < 2000);
    if (waited >= 2000) fail($sformatf("no %s of %0d entered", kind.name(), htid));
  endtask

  // Ends the life of an owner at the next rising edge, where its replay or
  // retry enters A1 behind any request issued at the same falling edge.
  function automatic void finish_now(int htid);
    otimer[htid] = 1;
  endfunction

  function automatic void finish_all();
    for (int h = 0; h < HTIDS; h++) if (ost[h] inside {O_LIVE, O_PARKED}) otimer[h] = 1;
  endfunction

  function automatic int owner_of(logic [LINE_W-1:0] line, owner_state_e state);
    for (int h = 0; h < HTIDS; h++) if (ost[h] == state && oline[h] == line) return h;
    fail($sformatf("no owner of line %h in state %s", line, state.name()));
    return 0;
  endfunction

  task automatic inject(int set, int count, int bit_index);
    inject_set = set;
    inject_count = count;
    inject_bit = bit_index;
    inject_request = 1;
  endtask

  task automatic expect_count(string what, int value, int low);
    if (value < low) fail($sformatf("%0s: %0d, want at least %0d", what, value, low));
  endtask

  // TESTS
  task automatic test_sweep_first_cycle();
    hot_sets = '{0, 1, 2, 3};
    reset_dut();
    wait (since_reset == ROWS_PER_BANK - 2);
    issue(REQ_READ_SHARED, 5, 3, 1);
    @(posedge clk_i);
    @(posedge clk_i);
    if (!a1_valid_i || !sweep_done_o) fail("no access in the first cycle after the sweep");
    gen_on = 1;
    repeat (300) @(posedge clk_i);
    quiesce();
    check_rows();
  endtask

  task automatic test_random(int cycles);
    hot_sets  = '{3, 4, 11, 12, 19, 27};
    tag_count = 22;
    life_min  = 2;
    life_max  = 60;
    reset_dut();
    wait_sweep();

    // Clean shared lines are rare in random traffic, so every opcode first
    // meets one: O(1){1,2} loses its owner to a WriteBack and leaves S{2}.
    // These lines go to three sets outside the hot ones, three to a set. A
    // request parked in their set would be given the way of the next line to
    // finish, and that line would leave for a BI entry before its opcode.
    foreach (table_ops[i]) begin
      int set = 5 + 8 * (i % 3);
      issue(REQ_READ_SHARED, set, 100 + i, 1);
      issue(REQ_READ_SHARED, set, 100 + i, 2);
      issue(REQ_WRITE_BACK, set, 100 + i, 1);
      issue(table_ops[i], set, 100 + i, 2 + i % 2);
    end
    wait_idle_pipe();

    gen_on   = 1;
    gen_rate = 80;
    repeat (cycles / 2) @(posedge clk_i);
    bi_block = 1;
    repeat (200) @(posedge clk_i);
    bi_block = 0;
    repeat (cycles / 2) @(posedge clk_i);
    quiesce();
    check_rows();
    expect_count("links", n_link, 1);
    expect_count("links in a drain", n_drain_link, 1);
    expect_count("victims", n_victim, 1);
    expect_count("replays", n_replay, 1);
    expect_count("BI-wait parks", n_park_bi, 1);
    foreach (table_seen[op, state]) begin
      rb_req_op_e code = rb_req_op_e'(op);
      if (op == int'(REQ_WRITE_BACK))
        $display(
            "[%0s] WriteBack decisions on state %0d: %0d", test_name, state, table_seen[op][state]
        );
      if (rb_req_op_e'(op) inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK,
                                   REQ_EVICT, REQ_ATOMIC, REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL,
                                   REQ_WRITE_UNIQUE_PTL})
        expect_count($sformatf("%s decisions on state %0d", code.name(), state),
                     table_seen[op][state], 1);
    end
  endtask

  task automatic test_same_set();
    hot_sets  = '{9};
    tag_count = 12;
    life_min  = 1;
    life_max  = 6;
    reset_dut();
    wait_sweep();
    gen_on   = 1;
    gen_rate = 100;
    repeat (1500) @(posedge clk_i);
    quiesce();
    check_rows();
    expect_count("commits", n_commit, 800);
  endtask

  task automatic test_ecc_single();
    int bit_index = 3 * FCODE_W + 10;
    hot_sets = '{20};
    life_min = 1;
    life_max = 4;
    reset_dut();
    wait_sweep();
    for (int tag = 0; tag < 6; tag++) issue(REQ_READ_SHARED, 20, tag, tag);
    wait_idle_pipe();
    inject(20, 1, bit_index);
    issue(REQ_READ_SHARED, 20, 1, 7);
    wait_idle_pipe();
    if (n_inject != 1) fail("injection not applied");
    op_mode  = 1;
    gen_on   = 1;
    gen_rate = 100;
    repeat (40) @(posedge clk_i);
    op_mode = 0;
    quiesce();
    check_rows();
    if (n_err_corrected != 1 || n_err_fatal != 0)
      fail($sformatf(
           "%0d corrected and %0d fatal errors, want 1 and 0", n_err_corrected, n_err_fatal));
  endtask

  task automatic test_ecc_double();
    int bit_index = 2 * FCODE_W + 40;
    hot_sets = '{33};
    life_min = 1;
    life_max = 4;
    reset_dut();
    wait_sweep();
    for (int tag = 0; tag < 4; tag++) issue(REQ_READ_SHARED, 33, tag, tag);
    wait_idle_pipe();
    inject(33, 2, bit_index);
    issue(REQ_READ_SHARED, 33, 0, 5);
    quiesce();
    if (n_inject != 1) fail("injection not applied");
    issue(REQ_READ_SHARED, 33, 2, 6);
    quiesce();
    check_rows();
    if (n_err_fatal != 1) fail($sformatf("%0d fatal errors, want 1", n_err_fatal));
    if (model_row[33][2].state != FS_U || model_row[33][2].owner != 6)
      fail("lost way was not reused by the next miss");
  endtask

  task automatic test_queue_full();
    hot_sets.delete();
    for (int row = 0; row < 24; row++) hot_sets.push_back(row * FILTER_BANKS + 2);
    tag_count = 4;
    life_min  = 1;
    life_max  = 3;
    reset_dut();
    wait_sweep();
    gen_on   = 1;
    gen_rate = 100;
    repeat (800) @(posedge clk_i);
    quiesce();
    check_rows();
    expect_count("hold cycles", n_hold, 10);
  endtask

  task automatic test_way_wait();
    hot_sets = '{40};
    life_min = 300;
    life_max = 400;
    reset_dut();
    wait_sweep();
    for (int tag = 0; tag < FILTER_WAYS; tag++) issue(REQ_READ_SHARED, 40, tag, tag % AGENTS);
    wait_idle_pipe();
    issue(REQ_READ_UNIQUE, 40, 100, 3);
    issue(REQ_READ_SHARED, 40, 101, 4);
    issue(REQ_READ_SHARED, 40, 100, 5);
    life_min = 5;
    life_max = 20;
    quiesce();
    check_rows();
    expect_count("way-wait parks", n_park_way, 2);
    expect_count("way hand-overs", n_gift, 1);
    expect_count("links", n_link, 1);
  endtask

  task automatic test_bi_wait();
    hot_sets = '{50};
    life_min = 2;
    life_max = 5;
    reset_dut();
    wait_sweep();
    for (int tag = 0; tag < FILTER_WAYS; tag++) issue(REQ_READ_SHARED, 50, tag, tag % AGENTS);
    quiesce();
    bi_block = 1;
    issue(REQ_READ_SHARED, 50, 200, 2);
    repeat (100) @(posedge clk_i);
    expect_count("BI-wait parks", n_park_bi, 1);
    bi_block = 0;
    quiesce();
    check_rows();
    expect_count("victims", n_victim, 1);
  endtask

  task automatic test_reset_mid_traffic();
    hot_sets  = '{6, 7, 14, 15};
    tag_count = 20;
    life_min  = 2;
    life_max  = 30;
    reset_dut();
    wait_sweep();
    gen_on   = 1;
    gen_rate = 90;
    repeat (700) @(posedge clk_i);
    #3;
    reset_dut();
    wait (since_reset == ROWS_PER_BANK / 2);
    #3;
    reset_dut();
    wait (since_reset == ROWS_PER_BANK - 2);
    issue(REQ_READ_UNIQUE, 6, 1, 2);
    @(posedge clk_i);
    @(posedge clk_i);
    if (!a1_valid_i || !sweep_done_o) fail("no access in the first cycle after the sweep");
    wait_sweep();
    repeat (500) @(posedge clk_i);
    quiesce();
    check_rows();
  endtask

  // Same-line requests in flight together. Each burst sends two or three
  // requests to one line with a fixed spacing, so that the youngest finds the
  // owner named by an older decision at every forwarding distance: F4 from F5,
  // F3 from F5, F2 from F5 and F2 from the history register.
  task automatic test_same_line();
    int set = 5;
    int tag = 0;
    reset_dut();
    wait_sweep();

    // behind a new owner
    life_min = 40;
    life_max = 40;
    for (int count = 2; count <= 3; count++) begin
      for (int spacing = 1; spacing <= FORWARD_DEPTH + 1; spacing++) begin
        logic [LINE_W-1:0] line = {TAG_W'(tag), SET_W'(set)};
        quiesce();
        @(negedge clk_i);
        issue_line(REQ_READ_UNIQUE, line, 0);
        for (int k = 1; k < count; k++) begin
          repeat (spacing) @(negedge clk_i);
          issue_line(table_ops[(tag + k) % $size(table_ops)], line, k);
        end
        tag++;
      end
    end
    quiesce();

    // behind an eviction, then behind the replay of the BI list head
    set = 6;
    life_min = 2;
    life_max = 6;
    bi_life_min = 40;
    bi_life_max = 40;
    for (int way = 0; way < FILTER_WAYS; way++) issue(REQ_READ_SHARED, set, way, way % AGENTS);
    quiesce();
    for (int count = 2; count <= 3; count++) begin
      for (int spacing = 1; spacing <= FORWARD_DEPTH; spacing++) begin
        logic [LINE_W-1:0] victim;
        int bi;
        // Nothing in the set is pinned, so the victim is the way at the pointer.
        for (int w = 0; w < FILTER_WAYS; w++)
        if (model_row[set][w].state == FS_I) fail("eviction set has a free way");
        victim = {model_row[set][model_rotate].tag, SET_W'(set)};
        @(negedge clk_i);
        issue(REQ_READ_SHARED, set, 300 + tag, 1);
        for (int k = 1; k < count; k++) begin
          repeat (spacing) @(negedge clk_i);
          issue_line(k == 1 ? REQ_READ_UNIQUE : REQ_READ_SHARED, victim, 2 + k);
        end
        wait_idle_pipe();
        bi = owner_of(victim, O_LIVE);
        if (bi < TRACKERS) fail("victim line not owned by a BI entry");
        wait_entry(PK_REPLAY, bi);
        for (int k = 1; k < count; k++) begin
          repeat ((k == 1) ? spacing - 1 : spacing) @(negedge clk_i);
          issue_line(REQ_READ_SHARED, victim, 4 + k);
        end
        quiesce();
        tag++;
      end
    end

    // behind a retry given a way, and behind a list head that replays
    set = 8;
    for (int count = 2; count <= 3; count++) begin
      for (int spacing = 1; spacing <= FORWARD_DEPTH; spacing++) begin
        logic [LINE_W-1:0] parked = {TAG_W'(100), SET_W'(set)};
        logic [LINE_W-1:0] held = {TAG_W'(0), SET_W'(set)};
        logic [LINE_W-1:0] given = {TAG_W'(1), SET_W'(set)};
        int waiter;
        life_min  = 2000;
        life_max  = 2000;
        retry_min = 2000;
        retry_max = 2000;
        for (int way = 0; way < FILTER_WAYS; way++) issue(REQ_READ_SHARED, set, way, way % AGENTS);
        issue_line(REQ_READ_UNIQUE, parked, 1);
        issue_line(REQ_READ_SHARED, held, 2);
        wait_idle_pipe();
        waiter   = owner_of(parked, O_PARKED);
        life_min = 2;
        life_max = 6;

        // The owner of the given line ends first, so its way goes to the
        // parked request and the list head of the held line replays later.
        @(negedge clk_i);
        issue_line(REQ_READ_SHARED, parked, 4);
        repeat (spacing) @(negedge clk_i);
        finish_now(owner_of(given, O_LIVE));
        wait_entry(PK_RETRY, waiter);
        for (int k = 1; k < count; k++) begin
          repeat ((k == 1) ? spacing - 1 : spacing) @(negedge clk_i);
          issue_line(table_ops[(set + k) % $size(table_ops)], given, 5 + k);
        end
        wait_idle_pipe();

        @(negedge clk_i);
        issue_line(REQ_READ_SHARED, held, 3);
        repeat (spacing) @(negedge clk_i);
        finish_now(owner_of(held, O_LIVE));
        wait_idle_pipe();

        retry_min = 8;
        retry_max = 30;
        finish_all();
        quiesce();
        set++;
      end
    end
    check_rows();

    for (int kind = 0; kind < 3; kind++) begin
      for (int origin = 0; origin < ORIGINS; origin++) begin
        rb_pipe_kind_e kind_name = rb_pipe_kind_e'(kind);
        origin_e origin_name = origin_e'(origin);
        string counts = "";
        for (int distance = 1; distance <= FORWARD_DEPTH; distance++)
        counts = {
          counts,
          $sformatf(
              " %0d/%0d",
              forward_changed[kind][origin][distance],
              forward_seen[kind][origin][distance]
          )
        };
        $display("[%0s] %s behind %s, changed/seen at 1..%0d back:%s", test_name, kind_name.name(),
                 origin_name.name(), FORWARD_DEPTH, counts);
      end
    end
    for (int distance = 1; distance <= FORWARD_DEPTH; distance++) begin
      for (int origin = 0; origin < ORIGINS; origin++) begin
        origin_e origin_name = origin_e'(origin);
        expect_count($sformatf("new requests whose owner changed %0d back, %s", distance,
                               origin_name.name()),
                     forward_changed[PK_NEW][origin][distance], 1);
      end
      expect_count($sformatf("replays behind a link %0d back", distance),
                   forward_seen[PK_REPLAY][FROM_REQUEST][distance], 1);
      expect_count($sformatf("retries behind a link %0d back", distance),
                   forward_seen[PK_RETRY][FROM_REQUEST][distance], 1);
    end
  endtask

  // STASH TESTS
  function automatic int table_total(int counts[16][4]);
    int total = 0;
    for (int op = 0; op < 16; op++) for (int state = 0; state < 4; state++) total += counts[op][state];
    return total;
  endfunction

  function automatic logic [AGENTS-1:0] agent_set(int members[$]);
    logic [AGENTS-1:0] mask = '0;
    foreach (members[i]) mask[members[i]] = 1'b1;
    return mask;
  endfunction

  function automatic logic [LINE_W-1:0] line_at(int set, int tag);
    return {TAG_W'(tag), SET_W'(set)};
  endfunction

  int none[$];  // no agent

  // The model's entry for a line, which every bank write is checked against
  function automatic void expect_entry(string what, logic [LINE_W-1:0] line, rb_fstate_e state,
                                       int owner, int members[$]);
    int set = set_of(line);
    rb_fentry_t got = '0;
    rb_fentry_t want = '0;
    for (int w = 0; w < FILTER_WAYS; w++)
    if (model_row[set][w].state != FS_I && model_row[set][w].tag == tag_of(line))
      got = model_row[set][w];
    if (state != FS_I) begin
      want.tag = tag_of(line);
      want.state = state;
      want.owner = (state inside {FS_O, FS_U}) ? AGENT_W'(owner) : '0;
      want.sharers = agent_set(members);
    end
    if (got !== want) fail($sformatf("%0s: entry %p, want %p", what, got, want));
  endfunction

  function automatic void expect_plan(string what, logic [LINE_W-1:0] line, bit stash,
                                      rb_snp_op_e snp_op, int targets[$], rb_moesi_e grant,
                                      bit if_dirty, bit forward, int forward_agent);
    rb_plan_t got;
    if (!last_plan.exists(line)) begin
      fail($sformatf("%0s: no decision seen", what));
      return;
    end
    got = last_plan[line];
    if (got.stash !== stash || got.snp_op !== snp_op || got.snp_targets !== agent_set(targets) ||
        got.grant !== grant || got.grant_m_if_dirty !== if_dirty || got.stash_fwd !== forward ||
        got.stash_fwd_agent !== AGENT_W'(forward_agent) || got.mem_read !== 1'b0 ||
        got.comp_data !== 1'b0)
      fail($sformatf("%0s: plan %p", what, got));
  endfunction

  // Builds one entry shape on a line: I, S{2,3}, S{2,7}, S{2,5}, O(1){1,2},
  // U(1) or U(6).
  task automatic build_entry(logic [LINE_W-1:0] line, string shape);
    case (shape)
      "I": ;
      "S23", "S27", "S25": begin
        issue_line(REQ_READ_SHARED, line, 1);
        issue_line(REQ_READ_SHARED, line, 2);
        issue_line(REQ_WRITE_BACK, line, 1);
        issue_line(REQ_READ_SHARED, line, (shape == "S23") ? 3 : (shape == "S27") ? 7 : 5);
      end
      "O12": begin
        issue_line(REQ_READ_SHARED, line, 1);
        issue_line(REQ_READ_SHARED, line, 2);
      end
      "U1": issue_line(REQ_READ_SHARED, line, 1);
      "U6": issue_line(REQ_READ_SHARED, line, 6);
      default: fail($sformatf("unknown entry shape %0s", shape));
    endcase
  endtask

  // Every row of the stash tables, with T = 5 and R = 6, first accepted and
  // then declined. After a decline the replay has taken T out again. Each
  // pass builds at most 8 entries in a set of its own, so that no entry is
  // a victim and no stash on I finds its set full at 8 ways.
  task automatic test_stash_rows();
    string shapes[7] = '{"I", "S23", "S27", "O12", "U1", "U6", "S25"};
    life_min = 2;
    life_max = 6;
    reset_dut();
    wait_sweep();
    for (int pass = 0; pass < 2; pass++) begin
      int base = pass * 40;
      int set = 60 + pass * 4;
      decline_rate = (pass == 0) ? 0 : 100;
      foreach (shapes[i]) begin
        build_entry(line_at(set, base + i), shapes[i]);
        build_entry(line_at(set + 1, base + i), shapes[i]);
        build_entry(line_at(set + 2, base + i), shapes[i]);
        build_entry(line_at(set + 3, base + i), shapes[i]);
      end
      build_entry(line_at(set, base + 7), "S27");
      quiesce();
      expect_entry("built S{2,3}", line_at(set, base + 1), FS_S, 0, '{2, 3});
      expect_entry("built O(1){1,2}", line_at(set, base + 3), FS_O, 1, '{1, 2});
      expect_entry("built U(1)", line_at(set, base + 4), FS_U, 1, '{1});
      for (int i = 0; i < 6; i++) begin
        issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, base + i), 6, 5);
        issue_stash(REQ_STASH_ONCE_UNIQUE, line_at(set + 1, base + i), 6, 5);
      end
      // the sharer picked above T differs from the one above R
      issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, base + 7), 1, 5);
      issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set + 2, base + 0), 0, 5);
      issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set + 2, base + 6), 1, 5);
      issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set + 2, base + 3), 2, 5);
      issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set + 2, base + 4), 3, 5);
      issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set + 3, base + 0), 0, 5);
      issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set + 3, base + 6), 1, 5);
      issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set + 3, base + 3), 2, 5);
      issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set + 3, base + 4), 3, 5);
      quiesce();

      // StashOnceShared, decided as a ReadShared by T
      expect_plan("StashOnceShared on I", line_at(set, base + 0), 1, SNP_STASH_SHARED, '{5}, ST_E,
                  0, 0, 0);
      expect_plan("StashOnceShared on S{2,3}", line_at(set, base + 1), 1, SNP_STASH_SHARED, '{5},
                  ST_S, 0, 1, 2);
      expect_plan("StashOnceShared on S{2,7}", line_at(set, base + 2), 1, SNP_STASH_SHARED, '{5},
                  ST_S, 0, 1, 7);
      expect_plan("StashOnceShared from 1 on S{2,7}", line_at(set, base + 7), 1, SNP_STASH_SHARED,
                  '{5}, ST_S, 0, 1, 7);
      expect_plan("StashOnceShared on O(1)", line_at(set, base + 3), 1, SNP_STASH_SHARED, '{5},
                  ST_S, 0, 1, 1);
      expect_plan("StashOnceShared on U(1)", line_at(set, base + 4), 1, SNP_STASH_SHARED, '{5},
                  ST_S, 0, 1, 1);
      expect_plan("StashOnceShared on U(R)", line_at(set, base + 5), 1, SNP_STASH_SHARED, '{5},
                  ST_S, 0, 1, 6);

      // StashOnceUnique
      expect_plan("StashOnceUnique on I", line_at(set + 1, base + 0), 1, SNP_STASH_UNIQUE, '{5},
                  ST_E, 0, 0, 0);
      expect_plan("StashOnceUnique on S{2,3}", line_at(set + 1, base + 1), 1, SNP_UNIQUE, '{2, 3},
                  ST_E, 1, 0, 0);
      expect_plan("StashOnceUnique on O(1)", line_at(set + 1, base + 3), 1, SNP_UNIQUE, '{1, 2},
                  ST_E, 1, 0, 0);
      expect_plan("StashOnceUnique on U(1)", line_at(set + 1, base + 4), 1, SNP_UNIQUE, '{1},
                  ST_E, 1, 0, 0);
      expect_plan("StashOnceUnique on U(R)", line_at(set + 1, base + 5), 1, SNP_UNIQUE, '{6},
                  ST_E, 1, 0, 0);

      // write stashes snoop T with the other holders
      expect_plan("WriteUniqueFullStash on I", line_at(set + 2, base + 0), 1, SNP_NONE, none, ST_M,
                  0, 0, 0);
      expect_plan("WriteUniquePtlStash on S{2,5}", line_at(set + 2, base + 6), 1, SNP_UNIQUE,
                  '{2, 5}, ST_M, 0, 0, 0);
      expect_plan("WriteUniqueFullStash on O(1)", line_at(set + 2, base + 3), 1, SNP_UNIQUE,
                  '{1, 2}, ST_M, 0, 0, 0);
      expect_plan("WriteUniquePtlStash on U(1)", line_at(set + 2, base + 4), 1, SNP_UNIQUE, '{1},
                  ST_M, 0, 0, 0);

      if (pass == 0) begin
        expect_entry("StashOnceShared on I", line_at(set, base + 0), FS_U, 5, '{5});
        expect_entry("StashOnceShared on S", line_at(set, base + 1), FS_S, 0, '{2, 3, 5});
        expect_entry("StashOnceShared on S", line_at(set, base + 7), FS_S, 0, '{2, 5, 7});
        expect_entry("StashOnceShared on O", line_at(set, base + 3), FS_O, 1, '{1, 2, 5});
        expect_entry("StashOnceShared on U", line_at(set, base + 4), FS_O, 1, '{1, 5});
        for (int i = 0; i < 6; i++)
        expect_entry("StashOnceUnique", line_at(set + 1, base + i), FS_U, 5, '{5});
        foreach (shapes[i]) begin
          if (i inside {0, 3, 4, 6}) begin
            expect_entry("full write stash", line_at(set + 2, base + i), FS_U, 5, '{5});
            expect_entry("partial write stash", line_at(set + 3, base + i), FS_U, 5, '{5});
          end
        end
      end else begin
        expect_entry("declined StashOnceShared from I", line_at(set, base + 0), FS_I, 0, none);
        expect_entry("declined StashOnceShared from S", line_at(set, base + 1), FS_S, 0, '{2, 3});
        expect_entry("declined StashOnceShared from S", line_at(set, base + 7), FS_S, 0, '{2, 7});
        expect_entry("declined StashOnceShared from O", line_at(set, base + 3), FS_O, 1, '{1, 2});
        expect_entry("declined StashOnceShared from U", line_at(set, base + 4), FS_O, 1, '{1});
        for (int i = 0; i < 6; i++)
        expect_entry("declined StashOnceUnique", line_at(set + 1, base + i), FS_I, 0, none);
        foreach (shapes[i]) begin
          if (i inside {0, 3, 4, 6}) begin
            expect_entry("declined write stash", line_at(set + 2, base + i), FS_I, 0, none);
            expect_entry("declined write stash", line_at(set + 3, base + i), FS_I, 0, none);
          end
        end
      end
    end
    check_rows();
    foreach (n_stash_placed[op, state]) begin
      rb_req_op_e code = rb_req_op_e'(op);
      if (code inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE, REQ_WRITE_UNIQUE_FULL_STASH,
                       REQ_WRITE_UNIQUE_PTL_STASH}) begin
        expect_count($sformatf("%s placed on state %0d", code.name(), state),
                     n_stash_placed[op][state], 1);
      end
    end
    expect_count("StashOnceShared declines on U", n_decline[REQ_STASH_ONCE_SHARED][FS_U], 1);
    expect_count("StashOnceShared declines on S", n_decline[REQ_STASH_ONCE_SHARED][FS_S], 1);
    expect_count("StashOnceShared declines on O", n_decline[REQ_STASH_ONCE_SHARED][FS_O], 1);
    expect_count("StashOnceUnique declines", n_decline[REQ_STASH_ONCE_UNIQUE][FS_U], 1);
    expect_count("full write stash declines", n_decline[REQ_WRITE_UNIQUE_FULL_STASH][FS_U], 1);
    expect_count("partial write stash declines", n_decline[REQ_WRITE_UNIQUE_PTL_STASH][FS_U], 1);
    if (n_stash_dropped != 0) fail($sformatf("%0d stashes dropped", n_stash_dropped));
  endtask

  // Each drop reason alone: T holds the line, T is R, and a partition check
  // that only the requester's cross bit passes.
  task automatic test_stash_drops();
    int set = 64;
    life_min = 2;
    life_max = 6;
    reset_dut();
    wait_sweep();
    build_entry(line_at(set, 0), "S25");
    build_entry(line_at(set, 1), "S25");
    quiesce();

    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 0), 6, 5);
    issue_stash(REQ_STASH_ONCE_UNIQUE, line_at(set, 1), 6, 5);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 2), 5, 5);
    issue_stash(REQ_STASH_ONCE_UNIQUE, line_at(set, 3), 5, 5);
    quiesce();
    expect_entry("StashOnceShared to a holder", line_at(set, 0), FS_S, 0, '{2, 5});
    expect_entry("StashOnceUnique to a holder", line_at(set, 1), FS_S, 0, '{2, 5});
    expect_entry("StashOnceShared to itself", line_at(set, 2), FS_I, 0, none);
    expect_entry("StashOnceUnique to itself", line_at(set, 3), FS_I, 0, none);
    for (int tag = 0; tag < 4; tag++)
    expect_plan("dropped StashOnce", line_at(set, tag), 0, SNP_NONE, none, ST_I, 0, 0, 0);
    if (last_plan[line_at(set, 0)].txn !== TXN_STASH) fail("dropped StashOnce is not TXN_STASH");

    // Requester in partition 1, T in partition 2, I/O port 0 in partition 3
    map_agent[6] = 1;
    map_agent[5] = 2;
    map_io[0] = 3;
    map_cross[2] = 1;
    repeat (4) @(posedge clk_i);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 4), 6, 5);
    issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set, 5), 0, 5);
    quiesce();
    expect_entry("StashOnceShared across partitions", line_at(set, 4), FS_I, 0, none);
    expect_entry("write stash across partitions", line_at(set, 5), FS_I, 0, none);
    expect_plan("dropped write stash", line_at(set, 5), 0, SNP_NONE, none, ST_I, 0, 0, 0);
    if (last_plan[line_at(set, 5)].txn !== TXN_IO_WRITE) fail("dropped write stash is not a write");
    map_cross[1] = 1;
    map_cross[3] = 1;
    repeat (4) @(posedge clk_i);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 4), 6, 5);
    issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set, 5), 0, 5);
    quiesce();
    check_rows();
    expect_count("held drops", n_stash_drop_only[DROP_HELD], 2);
    expect_count("self drops", n_stash_drop_only[DROP_SELF], 2);
    expect_count("partition drops", n_stash_drop_only[DROP_PART], 2);
    expect_count("stashes across partitions", n_stash_cross, 2);
  endtask

  // Reset, then fill every way of the set with an idle shared line.
  task automatic fill_set(int set);
    life_min = 2;
    life_max = 6;
    decline_rate = 0;
    reset_dut();
    wait_sweep();
    for (int way = 0; way < FILTER_WAYS; way++) issue(REQ_READ_SHARED, set, way, 1 + way % 4);
    quiesce();
  endtask

  // A stash that misses in a set without a free way is dropped, whether the
  // ways hold idle lines or live transactions. It takes no victim and never
  // parks. A stash to a line of the full set uses that line's way.
  task automatic test_stash_full_set();
    int set = 70;
    fill_set(set);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 100), 6, 5);
    issue_stash(REQ_STASH_ONCE_UNIQUE, line_at(set, 101), 6, 5);
    issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line_at(set, 102), 0, 5);
    issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set, 103), 1, 5);
    quiesce();
    for (int tag = 100; tag < 104; tag++)
    expect_entry("stash into a full set", line_at(set, tag), FS_I, 0, none);
    issue_stash(REQ_STASH_ONCE_UNIQUE, line_at(set, 3), 6, 5);
    quiesce();
    expect_entry("stash to a line of a full set", line_at(set, 3), FS_U, 5, '{5});

    // every way pinned by a live transaction
    set = 71;
    life_min = 200;
    life_max = 200;
    for (int way = 0; way < FILTER_WAYS; way++) issue(REQ_READ_SHARED, set, way, 1 + way % 4);
    wait_idle_pipe();
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 100), 6, 5);
    issue_stash(REQ_WRITE_UNIQUE_PTL_STASH, line_at(set, 101), 2, 5);
    wait_idle_pipe();
    life_min = 2;
    life_max = 6;
    finish_all();
    quiesce();
    check_rows();
    expect_count("full-set drops", n_stash_drop_only[DROP_FULL], 6);
    if (n_victim != 0 || n_park_way != 0 || n_park_bi != 0)
      fail($sformatf("%0d victims and %0d parks in a stash test", n_victim, n_park_way + n_park_bi));
  endtask

  // An Evict leaves its way I but pinned. A stash and a read that link
  // behind it in a full set take that way over on their replay, without a
  // drop or a victim.
  task automatic test_stash_freed_way();
    int set = 72;
    fill_set(set);
    life_min = 40;
    life_max = 40;
    issue(REQ_EVICT, set, 0, 1);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 0), 6, 5);
    issue(REQ_EVICT, set, 1, 2);
    issue(REQ_READ_SHARED, set, 1, 7);
    wait_idle_pipe();
    life_min = 2;
    life_max = 6;
    quiesce();
    check_rows();
    expect_entry("stash after an Evict", line_at(set, 0), FS_U, 5, '{5});
    expect_entry("read after an Evict", line_at(set, 1), FS_U, 7, '{7});
    expect_count("links", n_link, 2);
    if (n_stash_dropped != 0 || n_victim != 0 || n_park_way != 0 || n_park_bi != 0)
      fail($sformatf("%0d stash drops, %0d victims and %0d parks", n_stash_dropped, n_victim,
                     n_park_way + n_park_bi));
  endtask

  // The row a stash placed is lost to an uncorrectable error before T
  // declines, so the replay misses and changes nothing.
  task automatic test_stash_decline_lost();
    int set = 80;
    life_min = 30;
    life_max = 30;
    decline_rate = 100;
    reset_dut();
    wait_sweep();
    issue(REQ_READ_SHARED, set, 0, 1);
    quiesce();
    inject(set, 2, FCODE_W + 20);
    issue_stash(REQ_STASH_ONCE_SHARED, line_at(set, 1), 6, 5);
    quiesce();
    check_rows();
    if (n_inject != 1) fail("injection not applied");
    expect_count("decline replays that missed", n_decline_miss, 1);
    expect_entry("line lost before the decline", line_at(set, 1), FS_I, 0, none);
    expect_entry("other line of the set", line_at(set, 0), FS_U, 1, '{1});
  endtask

  // Stashes among random traffic, with full sets, declines and map writes.
  // SCRUBS
  task automatic issue_scrub(int set);
    item_t it = blank_item();
    it.kind = PK_SCRUB;
    it.req.line = LINE_W'(set);
    replay_q.push_back(it);
  endtask

  // Leaves an error of count bits in one way of the RAM row, carried by the
  // write of a request that hits the row.
  task automatic plant_error(int set, int count, int way);
    inject(set, count, way * FCODE_W + 9);
    issue(REQ_READ_SHARED, set, 0, 1);
    wait_idle_pipe();
    if (!inject_applied) fail($sformatf("no error planted in set %0d", set));
  endtask

  task automatic test_scrub_stage_hazards();
    int set = 44;
    int count_before;
    int scrub_logs;
    int request_logs;
    hot_sets = '{44};
    life_min = 1;
    life_max = 4;
    reset_dut();
    wait_sweep();
    for (int tag = 0; tag < 4; tag++) issue(REQ_READ_SHARED, set, tag, tag);
    wait_idle_pipe();

    // a clean row is neither written nor logged
    issue_scrub(set);
    wait_idle_pipe();
    if (n_scrub_clean != 1) fail("a scrub of a clean row did something");

    // A same-set request one to five slots ahead of the scrub and behind it.
    // With an error in the row, the older of the two logs it, and the younger
    // decides on the forwarded or queued row.
    for (int corrupt = 0; corrupt < 2; corrupt++) begin
      for (int scrub_first = 0; scrub_first < 2; scrub_first++) begin
        for (int distance = 1; distance <= 5; distance++) begin
          if (corrupt) plant_error(set, 1, distance % 4);
          scrub_logs   = n_scrub_corrected;
          request_logs = n_err_corrected;
          @(negedge clk_i);
          if (scrub_first) issue_scrub(set);
          else issue(REQ_READ_UNIQUE, set, distance % 4, 4 + distance % 4);
          repeat (distance) @(negedge clk_i);
          if (scrub_first) issue(REQ_READ_UNIQUE, set, distance % 4, 4 + distance % 4);
          else issue_scrub(set);
          wait_idle_pipe();
          scrub_logs   = n_scrub_corrected - scrub_logs;
          request_logs = n_err_corrected - request_logs;
          if (scrub_logs + request_logs != corrupt || (corrupt && (scrub_logs == 1) != scrub_first))
            fail($sformatf(
                 "distance %0d, scrub %0s: %0d logs by the scrub and %0d by the request",
                 distance,
                 scrub_first ? "first" : "second",
                 scrub_logs,
                 request_logs
                 ));
        end
      end
    end

    // a single-bit error alone is written back corrected, and a second pass is clean
    count_before = n_scrub_corrected;
    plant_error(set, 1, 2);
    issue_scrub(set);
    wait_idle_pipe();
    if (n_scrub_corrected != count_before + 1) fail("a scrub missed a single-bit error");
    count_before = n_scrub_clean;
    issue_scrub(set);
    wait_idle_pipe();
    if (n_scrub_clean != count_before + 1) fail("a corrected row was found again");

    // an armed injection lands on the scrub's corrective write
    plant_error(set, 1, 1);
    inject(set, 1, 3 * FCODE_W + 5);
    @(negedge clk_i);
    @(negedge clk_i);
    count_before = n_scrub_corrected;
    issue_scrub(set);
    wait_idle_pipe();
    if (!inject_applied) fail("the scrub's write did not carry the armed injection");
    issue_scrub(set);
    wait_idle_pipe();
    if (n_scrub_corrected != count_before + 2) fail("the error left by the scrub's write was not found");

    // a double-bit error invalidates the way and frees it
    count_before = n_scrub_free;
    plant_error(set, 2, 0);
    if (model_row[set][0].state == FS_I) fail("way 0 is not valid before the double-bit error");
    issue_scrub(set);
    wait_idle_pipe();
    if (n_scrub_fatal != 1 || n_scrub_free != count_before + 1) fail("a scrub missed a double-bit error");
    if (model_row[set][0].state != FS_I) fail("the uncorrectable way was not invalidated");
    issue(REQ_READ_SHARED, set, 0, 6);
    wait_idle_pipe();

    // scrubs in traffic that fills the write queue
    hot_sets.delete();
    for (int row = 0; row < 24; row++) hot_sets.push_back(row * FILTER_BANKS + 3);
    tag_count  = 4;
    scrub_rate = 15;
    gen_on     = 1;
    gen_rate   = 100;
    repeat (1500) @(posedge clk_i);
    scrub_rate = 0;
    quiesce();
    check_rows();
    expect_count("scrubs held by a full write queue", n_scrub_held, 1);
    expect_count("scrubs that decided on a newer row", n_scrub_newer, 10);
    $display("[%0s] scrubs %0d clean %0d corrected %0d fatal %0d on a newer row %0d held %0d",
             test_name, n_scrub, n_scrub_clean, n_scrub_corrected, n_scrub_fatal, n_scrub_newer,
             n_scrub_held);
  endtask

  task automatic test_stash_random(int cycles);
    hot_sets  = '{90, 91, 98, 106};
    tag_count = 22;
    life_min  = 2;
    life_max  = 40;
    stash_mix = 35;
    decline_rate = 50;
    reset_dut();
    wait_sweep();
    foreach (map_agent[a]) map_agent[a] = random_range(0, 2);
    foreach (map_io[p]) map_io[p] = random_range(0, 2);
    map_cross[0] = 1;
    gen_on   = 1;
    gen_rate = 80;
    map_churn = 2;
    repeat (cycles) @(posedge clk_i);
    map_churn = 0;
    quiesce();
    check_rows();
    for (int r = 0; r < DROP_REASONS; r++)
    expect_count($sformatf("drops for reason %0d alone", r), n_stash_drop_only[r], 1);
    expect_count("stashes across partitions", n_stash_cross, 1);
    // Clean shared lines are rare in random traffic, so the rows on S are
    // left to the directed test.
    foreach (n_stash_placed[op, state]) begin
      rb_req_op_e code = rb_req_op_e'(op);
      if (state != FS_S && code inside {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE,
                                        REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH})
        expect_count($sformatf("%s placed on state %0d", code.name(), state),
                     n_stash_placed[op][state], 1);
    end
    expect_count("StashOnceShared declines on O", n_decline[REQ_STASH_ONCE_SHARED][FS_O], 1);
    expect_count("StashOnceShared declines on U", n_decline[REQ_STASH_ONCE_SHARED][FS_U], 1);
    expect_count("StashOnceUnique declines", n_decline[REQ_STASH_ONCE_UNIQUE][FS_U], 1);
    expect_count("write stash declines", n_decline[REQ_WRITE_UNIQUE_PTL_STASH][FS_U], 1);
  endtask

  task automatic run(string name);
    int errors_before = errors;
    test_name = name;
    clear_stats();
    gen_on = 0;
    bi_block = 0;
    op_mode = 0;
    agent_count = 8;
    tag_count = 20;
    gen_rate = 100;
    retry_min = 8;
    retry_max = 30;
    bi_life_min = 10;
    bi_life_max = 40;
    fixed_tags.delete();
    stash_mix = 0;
    decline_rate = 50;
    map_churn = 0;
    scrub_rate = 0;
    clear_map();
    case (name)
      "sweep_first_cycle": test_sweep_first_cycle();
      "random": test_random(6000);
      "same_set": test_same_set();
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      "queue_full": test_queue_full();
      "way_wait": test_way_wait();
      "bi_wait": test_bi_wait();
      "reset_mid_traffic": test_reset_mid_traffic();
      "same_line": test_same_line();
      "stash_rows": test_stash_rows();
      "stash_drops": test_stash_drops();
      "stash_full_set": test_stash_full_set();
      "stash_freed_way": test_stash_freed_way();
      "stash_decline_lost": test_stash_decline_lost();
      "stash_random": test_stash_random(6000);
      "scrub_stage_hazards": test_scrub_stage_hazards();
      default: fail("unknown test");
    endcase
    if (table_total(n_stash_placed) > 0 || n_stash_dropped > 0)
      $display(
          "[%0s] stashes placed %0d dropped %0d (held %0d, self %0d, full %0d, partition %0d alone) across partitions %0d declines %0d (%0d missed)",
          name, table_total(n_stash_placed), n_stash_dropped,
          n_stash_drop_only[DROP_HELD], n_stash_drop_only[DROP_SELF], n_stash_drop_only[DROP_FULL],
          n_stash_drop_only[DROP_PART], n_stash_cross, table_total(n_decline),
          n_decline_miss);
    $display(
        "[%0s] commits %0d links %0d (%0d in a drain) victims %0d gifts %0d parks way %0d bi %0d replays %0d retries %0d holds %0d ecc %0d/%0d",
        name, n_commit, n_link, n_drain_link, n_victim, n_gift, n_park_way, n_park_bi, n_replay,
        n_retry, n_hold, n_err_corrected, n_err_fatal);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %0s", name);
    end else begin
      failed++;
      $display("FAIL %0s", name);
    end
  endtask

  // Every test is reached through one call of run, because the coverage build
  // copies a task's whole body, with every test below it, at each call.
  initial begin
    string only;
    string names[$];
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("test=%s", only)) names = '{only};
    else begin
      names = '{
          "sweep_first_cycle",
          "same_set",
          "ecc_single",
          "ecc_double",
          "queue_full",
          "way_wait",
          "bi_wait",
          "random",
          "reset_mid_traffic",
          "same_line",
          "stash_rows",
          "stash_drops",
          "stash_full_set",
          "stash_freed_way",
          "stash_decline_lost",
          "stash_random",
          "scrub_stage_hazards"
      };
    end
    foreach (names[i]) run(names[i]);
    $display("%0d passed, %0d failed in %0d cycles", passed, failed, now);
    if (failed > 0 || errors > 0) $fatal(1, "tb_filter: %0d errors", errors);
    $finish;
  end

endmodule
