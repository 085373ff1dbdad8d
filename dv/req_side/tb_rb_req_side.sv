// Testbench of the request side: ingress, request buffer, arbiter and scrubber against filter and tracker models.

module tb_rb_req_side;
  import rb_pkg::*;

  localparam int WEIGHT_W = 8;
  localparam logic [SLICE_W-1:0] SLICE = 4'd5;
  localparam int SWEEP_CYCLES = 24;
  localparam int LINGER = 4;  // model tracker stays owner after finishing

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned now = 0;
  always @(posedge clk) now <= now + 1;

  // SOURCE ROUND ROBIN
  // The mesh REQ and the I/O ports take turns: the pick is the first source
  // with a request at or after the one that follows the last pick.
  int source_rr_checks = 0;

  always @(posedge clk) begin
    if (rst_n && u_ingress.source_any) begin
      automatic int sources = IO_PORTS + 1;
      automatic int expect_source = -1;
      for (int k = 0; k < sources && expect_source < 0; k++) begin
        automatic int s = (int'(u_ingress.source_ptr_q) + k) % sources;
        if (u_ingress.source_req[s]) expect_source = s;
      end
      if (int'(u_ingress.source_sel) != expect_source) begin
        fail($sformatf(
             "ingress picked source %0d, round robin gives %0d", u_ingress.source_sel, expect_source
             ));
      end
      if ($countones(u_ingress.source_req) > 1) source_rr_checks++;
    end
  end

  // DUT SIGNALS
  logic                                               sweep_done;
  logic                                               req_valid;
  rb_req_flit_t                                       req_flit;
  logic                                               req_lcrd;
  logic          [        IO_PORTS-1:0]               io_valid;
  logic          [        IO_PORTS-1:0]               io_next;
  rb_req_t       [        IO_PORTS-1:0]               io_req;
  logic          [        IO_PORTS-1:0]               io_ready;
  logic          [          AGENTS-1:0][  PART_W-1:0] agent_part;
  logic          [        IO_PORTS-1:0][  PART_W-1:0] io_part;
  logic          [      PARTITIONS-1:0][   CAP_W-1:0] part_cap;
  logic          [      PARTITIONS-1:0][WEIGHT_W-1:0] part_weight;
  logic                                               alloc_valid;
  rb_req_t                                            alloc_req;
  logic          [          PART_W-1:0]               alloc_part;
  logic                                               alloc_shared;
  logic                                               release_valid;
  logic                                               release_shared;
  logic          [          PART_W-1:0]               release_part;
  logic                                               release_io;
  logic          [         AGENT_W-1:0]               release_src;
  logic                                               rsp_valid;
  rb_rsp_flit_t                                       rsp_flit;
  logic                                               rsp_ready;
  logic                                               err_valid;
  rb_err_t                                            err;
  logic                                               link_err_valid;
  rb_err_t                                            link_err;
  logic          [      PARTITIONS-1:0]               queue_nonempty;
  logic          [      PARTITIONS-1:0][ ENTRY_W-1:0] queue_head;
  logic                                               queue_pop;
  logic          [          PART_W-1:0]               queue_pop_part;
  logic                                               replay_valid;
  rb_pipe_kind_e                                      replay_kind;
  logic          [         ENTRY_W-1:0]               replay_entry;
  logic          [          HTID_W-1:0]               replay_htid;
  logic                                               replay_pop;
  logic          [         ENTRY_W-1:0]               lookup_entry;
  logic          [          LINE_W-1:0]               lookup_line;
  logic          [          PART_W-1:0]               lookup_part;
  logic                                               payload_re;
  logic          [         ENTRY_W-1:0]               payload_raddr;
  rb_req_t                                            payload_rdata;
  logic                                               commit_valid;
  rb_commit_t                                         commit;
  logic          [           HTIDS-1:0]               list_nonempty;
  logic                                               handoff_valid;
  logic          [          HTID_W-1:0]               handoff_htid;
  logic                                               handoff_ready;
  logic                                               retry_valid;
  logic          [          HTID_W-1:0]               retry_htid;
  logic                                               retry_ready;
  logic                                               list_move_valid;
  logic          [          HTID_W-1:0]               list_move_from;
  logic          [          HTID_W-1:0]               list_move_to;
  logic                                               hold;
  logic                                               skip_grant;
  logic                                               can_reserve;
  logic                                               reserve;
  logic          [      PARTITIONS-1:0]               park_full;
  logic          [          HTID_W-1:0]               retry_rd_htid;
  rb_req_t                                            retry_rd_req;
  logic          [          PART_W-1:0]               retry_rd_part;
  logic                                               a1_valid;
  rb_pipe_tag_t                                       a1_tag;
  rb_req_t                                            f1_req;
  logic                                               scrub_enable;
  logic          [SCRUB_INTERVAL_W-1:0]               scrub_interval;
  logic                                               scrub_interval_write;
  logic          [           SET_W-1:0]               scrub_set;
  logic          [  SCRUB_PASSES_W-1:0]               scrub_passes;
  logic                                               scrub_owed;
  logic                                               scrub_forced;
  logic                                               scrub_issue;
  logic          [      PARTITIONS-1:0]               bw_wait;
  logic          [      PARTITIONS-1:0]               bw_open;

  // DUT
  rb_ingress u_ingress (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (SLICE),
      .sweep_done_i    (sweep_done),
      .req_valid_i     (req_valid),
      .req_flit_i      (req_flit),
      .req_lcrd_o      (req_lcrd),
      .io_req_valid_i  (io_valid),
      .io_req_next_i   (io_next),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_ready),
      .agent_part_i    (agent_part),
      .io_part_i       (io_part),
      .part_cap_i      (part_cap),
      .bw_wait_i       (bw_wait),
      .bw_open_i       (bw_open),
      .alloc_valid_o   (alloc_valid),
      .alloc_req_o     (alloc_req),
      .alloc_part_o    (alloc_part),
      .alloc_shared_o  (alloc_shared),
      .release_valid_i (release_valid),
      .release_shared_i(release_shared),
      .release_part_i  (release_part),
      .release_io_i    (release_io),
      .release_src_i   (release_src),
      .ing_rsp_valid_o (rsp_valid),
      .ing_rsp_o       (rsp_flit),
      .ing_rsp_ready_i (rsp_ready),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .link_err_valid_o(link_err_valid),
      .link_err_o      (link_err)
  );

  rb_req_buffer u_buffer (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_req_i      (alloc_req),
      .alloc_part_i     (alloc_part),
      .alloc_shared_i   (alloc_shared),
      .release_valid_o  (release_valid),
      .release_shared_o (release_shared),
      .release_part_o   (release_part),
      .release_io_o     (release_io),
      .release_src_o    (release_src),
      .queue_nonempty_o (queue_nonempty),
      .queue_head_o     (queue_head),
      .queue_pop_i      (queue_pop),
      .queue_pop_part_i (queue_pop_part),
      .replay_valid_o   (replay_valid),
      .replay_kind_o    (replay_kind),
      .replay_entry_o   (replay_entry),
      .replay_htid_o    (replay_htid),
      .replay_pop_i     (replay_pop),
      .lookup_entry_i   (lookup_entry),
      .lookup_line_o    (lookup_line),
      .lookup_part_o    (lookup_part),
      .payload_re_i     (payload_re),
      .payload_raddr_i  (payload_raddr),
      .payload_rdata_o  (payload_rdata),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .list_nonempty_o  (list_nonempty),
      .handoff_valid_i  (handoff_valid),
      .handoff_htid_i   (handoff_htid),
      .handoff_ready_o  (handoff_ready),
      .retry_valid_i    (retry_valid),
      .retry_htid_i     (retry_htid),
      .retry_decline_i  (1'b0),
      .retry_ready_o    (retry_ready),
      .list_move_valid_i(list_move_valid),
      .list_move_from_i (list_move_from),
      .list_move_to_i   (list_move_to)
  );

  rb_arbiter u_arbiter (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hold_i          (hold),
      .can_reserve_i   (can_reserve),
      .reserve_o       (reserve),
      .park_full_i     (park_full),
      .part_weight_i   (part_weight),
      .bw_wait_i       (bw_wait),
      .skip_grant_i    (skip_grant),
      .scrub_owed_i    (scrub_owed),
      .scrub_forced_i  (scrub_forced),
      .scrub_set_i     (scrub_set),
      .scrub_issue_o   (scrub_issue),
      .queue_nonempty_i(queue_nonempty),
      .queue_head_i    (queue_head),
      .queue_pop_o     (queue_pop),
      .queue_pop_part_o(queue_pop_part),
      .replay_valid_i  (replay_valid),
      .replay_kind_i   (replay_kind),
      .replay_entry_i  (replay_entry),
      .replay_htid_i   (replay_htid),
      .replay_pop_o    (replay_pop),
      .lookup_entry_o  (lookup_entry),
      .lookup_line_i   (lookup_line),
      .lookup_part_i   (lookup_part),
      .retry_rd_htid_o (retry_rd_htid),
      .retry_rd_req_i  (retry_rd_req),
      .retry_rd_part_i (retry_rd_part),
      .payload_re_o    (payload_re),
      .payload_raddr_o (payload_raddr),
      .payload_rdata_i (payload_rdata),
      .a1_valid_o      (a1_valid),
      .a1_tag_o        (a1_tag),
      .f1_req_o        (f1_req)
  );

  rb_filter_scrub u_scrub (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sweep_done_i    (sweep_done),
      .enable_i        (scrub_enable),
      .interval_i      (scrub_interval),
      .interval_write_i(scrub_interval_write),
      .set_o           (scrub_set),
      .passes_o        (scrub_passes),
      .owed_o          (scrub_owed),
      .forced_o        (scrub_forced),
      .issue_i         (scrub_issue)
  );

  // FAILURE COUNT
  int failures = 0;

  // A broken structure fails on every later cycle too, so the run stops early.
  function automatic void fail(string msg);
    failures++;
    $error("t=%0d %s", now, msg);
    if (failures >= 20) $fatal(1, "FAIL tb_req_side: stopped after %0d failures", failures);
  endfunction

  // SCRUBBER MODEL
  // An owed scrub is kept as the cycle its raise is seen in. The next raise
  // is due E cycles after the scrubber starts to run, after an INTERVAL write
  // while it runs, or after the raise before it.
  localparam int SCRUB_INTERVAL_MIN = 16;
  localparam int SCRUB_FORCE_AGE = 64;

  longint unsigned scrub_raised[$];  // owed scrubs, oldest first
  longint unsigned scrub_next_raise = 0;
  bit scrub_was_running = 0;
  int scrub_model_set = 0;
  longint unsigned scrub_model_passes = 0;
  int scrub_expect_sets[$];  // sets of the scrubs on their way to F1
  longint unsigned scrub_issue_cycles[$];  // issue cycles since the last clear
  longint unsigned scrub_wrap_cycles[$];  // issue cycles of the last set
  int scrub_waits = 0;  // cycles a forced scrub was kept out by a hold, skip or replay
  int scrub_waits_at[$];  // scrub_waits when each issue was made
  int scrub_lost = 0;
  int scrub_issues = 0;
  int scrub_forced_ahead = 0;  // forced scrubs granted while a new request was ready
  int scrub_free_slots = 0;  // scrubs granted while no new request was ready
  int scrub_replay_waits = 0;  // forced scrubs kept out by a replay
  int scrub_skip_waits = 0;  // forced scrubs kept out by a skipped grant
  int scrub_hold_waits = 0;
  int scrub_dropped = 0;  // owed scrubs dropped by a disable
  int scrub_commits = 0;  // scrubs that reached F4

  function automatic int scrub_period(logic [SCRUB_INTERVAL_W-1:0] interval);
    return (int'(interval) < SCRUB_INTERVAL_MIN) ? SCRUB_INTERVAL_MIN : int'(interval);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_raised.delete();
      scrub_was_running = 0;
      scrub_model_set = 0;
      scrub_model_passes = 0;
    end else begin
      automatic bit running = scrub_enable && sweep_done;
      automatic bit owed = scrub_enable && scrub_raised.size() > 0;
      automatic
      bit
      forced = owed && (scrub_raised.size() == 2 || now - scrub_raised[0] >= SCRUB_FORCE_AGE);
      if (scrub_owed !== owed || scrub_forced !== forced) begin
        fail($sformatf(
             "scrubber owed %0b forced %0b, the model gives %0b %0b with %0d owed",
             scrub_owed,
             scrub_forced,
             owed,
             forced,
             scrub_raised.size()
             ));
      end
      if (int'(scrub_set) != scrub_model_set || longint'(scrub_passes) != scrub_model_passes) begin
        fail($sformatf(
             "scrubber at set %0d pass %0d, the model at %0d %0d",
             scrub_set,
             scrub_passes,
             scrub_model_set,
             scrub_model_passes
             ));
      end

      if (scrub_issue) begin
        if (!owed) fail("scrub issued with none owed");
        else void'(scrub_raised.pop_front());
        scrub_expect_sets.push_back(scrub_model_set);
        scrub_issue_cycles.push_back(now);
        scrub_waits_at.push_back(scrub_waits);
        scrub_issues++;
        if (scrub_model_set == FILTER_SETS - 1) begin
          scrub_model_set = 0;
          scrub_model_passes++;
          scrub_wrap_cycles.push_back(now);
        end else begin
          scrub_model_set++;
        end
      end else if (forced) begin
        scrub_waits++;
      end

      if (!running) begin
        scrub_dropped += scrub_raised.size();
        scrub_raised.delete();
        scrub_was_running = 0;
      end else begin
        if (!scrub_was_running || scrub_interval_write) begin
          scrub_next_raise = now + longint'(scrub_period(scrub_interval));
        end
        if (scrub_next_raise == now + 1) begin
          if (scrub_raised.size() < 2) scrub_raised.push_back(now + 1);
          else scrub_lost++;
          scrub_next_raise = now + 1 + longint'(scrub_period(scrub_interval));
        end
        scrub_was_running = 1;
      end
    end
  end

  function automatic void scrub_clear_log();
    scrub_issue_cycles.delete();
    scrub_wrap_cycles.delete();
    scrub_waits_at.delete();
    scrub_waits = 0;
    scrub_lost = 0;
    scrub_forced_ahead = 0;
    scrub_free_slots = 0;
    scrub_replay_waits = 0;
    scrub_skip_waits = 0;
    scrub_hold_waits = 0;
    scrub_commits = 0;
  endfunction

  // TEST CONTROLS
  int hold_pct = 0;
  bit hold_force = 0;
  int skip_pct = 0;
  int park_pct = 0;
  int life_min = 4;
  int life_max = 30;
  int rsp_ready_pct = 100;
  bit mesh_enable = 1;
  bit walk_enable = 1;
  bit wrong_slice_enable = 0;
  int wrong_slice_pct = 0;
  bit park_full_force = 0;
  int tracker_limit = TRACKERS;  // trackers the model may use
  bit cap_check = 0;
  int cap_max_seen[PARTITIONS];
  bit agent_stall[AGENTS];
  logic [PARTITIONS-1:0] park_full_value = '0;
  bit park_next = 0;  // the next starting request parks
  int gift_pct = 0;  // a finishing tracker gives its way to a parked one
  int victim_pct = 0;  // a starting request evicts a line into a BI entry
  int victim_lines = 0;  // victims are drawn from lines below this
  bit victim_next = 0;  // the next starting request evicts victim_next_line
  logic [LINE_W-1:0] victim_next_line = '0;
  int bi_life_min = 8;
  int bi_life_max = 40;
  int move_link_pct = 0;  // BI entries that wait for a LINK to move with
  int move_ahead_pct = 0;  // BI entries that move ahead of a request for their line
  int move_wait = 16;  // longest such wait after the BI entry is done

  // REQUEST BOOKKEEPING
  // A request is known by {io, src, txn_id}.
  typedef int key_t;

  function automatic key_t key_of(logic io, logic [AGENT_W-1:0] src, logic [TXN_W-1:0] txn);
    return key_t'({io, src, txn});
  endfunction

  logic [LINE_W-1:0] key_line[key_t];
  int key_seq[key_t];  // arrival order at the ingress
  int key_entry[key_t];
  int key_shared_part[key_t];  // partition of a shared entry in use
  rb_req_op_e key_op[key_t];
  logic [AGENT_W-1:0] key_stash_tgt[key_t];  // zero for a request that is not a stash
  bit key_sent[key_t];  // sent, not yet arrived
  bit key_queued[key_t];  // arrived, not yet owning a tracker
  int last_owned_seq[logic [LINE_W-1:0]];
  int arrival_count = 0;
  int owned_count = 0;
  int sent_count = 0;
  int arrivals_at_start = 0;
  int bypass_hits = 0;
  int masked_hits = 0;
  int prev_hits = 0;
  int link_forwards = 0;  // replay of a tail whose link is still being written
  int stash_arrivals = 0;
  int stash_expected = 0;
  int stash_payloads = 0;  // stash records read at F1

  function automatic int arrival_count_since_reset();
    return arrival_count - arrivals_at_start;
  endfunction

  function automatic void expect_arrival(key_t key, logic [LINE_W-1:0] line, rb_req_op_e op,
                                         logic [AGENT_W-1:0] stash_tgt);
    key_sent[key] = 1;
    key_line[key] = line;
    key_op[key] = op;
    key_stash_tgt[key] = stash_tgt;
    if (is_stash(op)) stash_expected++;
  endfunction

  // expected errors, by code and INFO
  int expect_err     [int];
  int expect_err_comp[key_t];

  function automatic int err_key(rb_err_e code, logic [27:0] info);
    return int'({code, info});
  endfunction

  // INFO of a REQ flit with an opcode not valid on the mesh: agent and bit 20
  function automatic logic [27:0] unexpected_req_info(int agent);
    return (28'(agent) << 8) | (28'd1 << 20);
  endfunction

  function automatic logic [27:0] bad_stash_info(int agent, logic [TXN_W-1:0] txn,
                                                 logic [STASH_TGT_W-1:0] target);
    return (28'(target) << 16) | (28'(txn) << 8) | 28'(agent);
  endfunction

  // MESH AGENT MODELS
  typedef struct {
    rb_req_op_e             op;
    logic [PA_W-1:0]        addr;
    logic [STASH_TGT_W-1:0] stash_tgt;
  } job_t;

  job_t         backlog       [  AGENTS] [$];
  int           res_cred      [  AGENTS];
  int           sh_cred       [  AGENTS];
  int           next_txn      [  AGENTS];
  int           link_cred = 0;
  int           agent_ptr = 0;
  rb_req_flit_t inject_q      [       $];

  // I/O PORT MODELS
  rb_req_t      io_backlog    [IO_PORTS] [$];
  int           io_txn        [IO_PORTS];

  // TRACKER MODEL
  typedef enum int {
    T_FREE,
    T_BUSY,
    T_PARKED,
    T_RETRY_REQ,
    T_RETRY_WAIT,
    T_LINGER,
    T_HANDOFF_REQ,
    T_HANDOFF_WAIT,
    T_GIVER,         // finished, keeps line and list for a parked tracker's retry
    T_HANDOVER,      // reserved by a BI entry
    T_MOVED          // took a BI entry's list in the last cycle
  } tstate_e;

  tstate_e tstate[TRACKERS];
  logic [LINE_W-1:0] tline[TRACKERS];
  rb_req_t treq[TRACKERS];
  logic [PART_W-1:0] tpart[TRACKERS];
  longint unsigned tdone[TRACKERS];
  int reserved_count = 0;
  int handoff_q[$];
  int retry_q[$];
  int gift_from[TRACKERS];  // giver promised to a parked tracker
  int gift_bi[TRACKERS];
  bit moved_nonempty[TRACKERS];
  longint unsigned moved_at[TRACKERS];

  // BI ENTRY MODEL
  // A BI entry owns its victim line until it moves its pending list to its
  // handover tracker. HTID of entry b is TRACKERS + b.
  typedef enum int {
    B_FREE,
    B_PROMISED,  // kept for a hand-over that commits with a retry
    B_BUSY
  } bstate_e;

  bstate_e                      bstate     [BI_ENTRIES];
  logic            [LINE_W-1:0] bline      [BI_ENTRIES];
  int                           bhand      [BI_ENTRIES];
  longint unsigned              bdone      [BI_ENTRIES];
  bit                           bwait_link [BI_ENTRIES];
  bit                           bmove_ahead[BI_ENTRIES];

  assign retry_rd_req  = treq[retry_rd_htid];
  assign retry_rd_part = tpart[retry_rd_htid];

  // PIPELINE MODEL (F1 to F4, then the commit register)
  typedef struct {
    bit           valid;
    rb_pipe_tag_t tag;
    rb_req_t      req;
  } stage_t;

  stage_t f1_stage, f2_stage, f3_stage, f4_stage, commit_stage;

  // STATISTICS
  int grants_by_part[PARTITIONS];
  int replay_grants = 0;
  int new_grants = 0;
  bit count_grants = 0;
  bit skip_owed;  // a skip request whose grant is still to be withheld
  int skip_gap;  // cycles without a hold since the last skip request
  int skips_requested = 0;
  int skips_taken = 0;
  int skips_with_work = 0;  // skips that withheld a grant that was due
  int resets_applied = 0;
  int starve_cycles = 0;
  int order_watch_key = -1;  // a request that must never issue as new
  int err_seen = 0;

  function automatic void check_error(rb_err_t logged);
    automatic int code = err_key(logged.code, logged.info);
    err_seen++;
    if (expect_err.exists(code) && expect_err[code] > 0) expect_err[code]--;
    else fail($sformatf("unexpected error code %0d info %07h", logged.code, logged.info));
  endfunction
  int gift_commits = 0;
  int victim_commits = 0;
  int list_moves = 0;
  int moves_with_link = 0;  // LINK to the source list in the cycle of its move
  int links_at_move = 0;  // LINK to the destination list in the cycle of its move
  int moves_then_handoff = 0;  // destination hands off in the next cycle
  int lists_moved = 0;  // moves and hand-overs that carried a non-empty list
  longint unsigned move_seen_at = 0;
  int move_seen_to = -1;
  bit watch_enable = 0;
  int gate_replays = 0;  // replays of a partition with its wait flag set
  int gate_retries = 0;  // retries of a parked tracker of such a partition
  int gate_held_cycles = 0;  // cycles with such a partition's request queued
  int agent_shared_grants[PARTITIONS];
  int io_shared_grants[IO_PORTS];
  int reserved_grants[PARTITIONS];  // reserved credits sent to a partition's agents
  int agent_arrivals[PARTITIONS];
  logic [LINE_W-1:0] watch_line = '0;
  int watch_served[$];  // arrival numbers of the watched line, in service order

  // DEMAND AND SHARED GRANTS
  // An agent's demand flag is the demand bit of the latest request the home
  // took from it, and a CreditReturn clears it. The flits are followed through
  // the link in the order they were sent, and the flags move when the ingress
  // takes them. An I/O port has demand while it offers a request.
  rb_req_flit_t link_flits[$];
  rb_req_flit_t uncredited_q[$];  // sent with no link credit, for the ingress to drop
  logic req_uncredited;
  bit demand_flag[AGENTS];
  int demand_grant_checks = 0;
  int demand_clears = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_flits.delete();
      for (int a = 0; a < AGENTS; a++) demand_flag[a] = 0;
    end else begin
      if (u_ingress.grant_valid) begin
        automatic int r = 0;
        for (int i = REQUESTERS - 1; i >= 0; i--) begin
          if (u_ingress.grant_onehot[i]) r = i;
        end
        if (!$onehot(u_ingress.grant_onehot)) begin
          fail("shared grant is not one requester");
        end else if (r < AGENTS && !demand_flag[r]) begin
          fail($sformatf("shared credit granted to agent %0d, whose demand flag is clear", r));
        end else if (r >= AGENTS && !io_valid[r-AGENTS]) begin
          fail($sformatf("shared credit granted to I/O port %0d, which has no request", r - AGENTS
               ));
        end else if (r < AGENTS && (bw_wait[agent_part[r]] || !bw_open[agent_part[r]])) begin
          fail($sformatf("shared credit granted to agent %0d, whose regulator stops it", r));
        end else if (r >= AGENTS && bw_wait[io_part[r-AGENTS]]) begin
          fail($sformatf("shared credit granted to I/O port %0d, whose wait flag is set", r - AGENTS
               ));
        end
        if (r < AGENTS) agent_shared_grants[agent_part[r]]++;
        else io_shared_grants[r-AGENTS]++;
        demand_grant_checks++;
      end
      if (req_valid && !req_uncredited) link_flits.push_back(req_flit);
      if (u_ingress.link_pop) begin
        if (link_flits.size() == 0) begin
          fail("the ingress took a flit that was never sent");
        end else begin
          automatic rb_req_flit_t flit = link_flits.pop_front();
          if (flit.src != u_ingress.link_head.src) fail("link flits taken out of order");
          demand_flag[flit.src] = (flit.opcode != REQ_CREDIT_RETURN) && flit.demand;
          if (!demand_flag[flit.src]) demand_clears++;
        end
      end
    end
  end

  // MODEL RESET
  task automatic reset_models();
    for (int a = 0; a < AGENTS; a++) begin
      backlog[a].delete();
      res_cred[a] = 0;
      sh_cred[a]  = 0;
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      io_backlog[i].delete();
    end
    for (int t = 0; t < TRACKERS; t++) begin
      tstate[t] = T_FREE;
      treq[t] = '0;
      gift_from[t] = -1;
    end
    for (int b = 0; b < BI_ENTRIES; b++) bstate[b] = B_FREE;
    park_next = 0;
    victim_next = 0;
    move_seen_to = -1;
    link_cred = 0;
    inject_q.delete();
    uncredited_q.delete();
    handoff_q.delete();
    retry_q.delete();
    reserved_count = 0;
    key_line.delete();
    key_seq.delete();
    key_entry.delete();
    key_shared_part.delete();
    key_op.delete();
    key_stash_tgt.delete();
    for (int a = 0; a < AGENTS; a++) agent_stall[a] = 0;
    key_sent.delete();
    key_queued.delete();
    last_owned_seq.delete();
    expect_err.delete();
    expect_err_comp.delete();
    f1_stage = '{valid: 0, tag: '0, req: '0};
    f2_stage = f1_stage;
    f3_stage = f1_stage;
    f4_stage = f1_stage;
    commit_stage = f1_stage;
    order_watch_key = -1;
    scrub_expect_sets.delete();
  endtask

  // TRAFFIC HELPERS
  function automatic logic [PA_W-1:0] addr_of(logic [LINE_W-1:0] line);
    return pa_of(line, SLICE) | PA_W'($urandom_range(63));
  endfunction

  function automatic rb_req_op_e random_op();
    case ($urandom_range(
        5
    ))
      0: return REQ_READ_SHARED;
      1: return REQ_READ_UNIQUE;
      2: return REQ_CLEAN_UNIQUE;
      3: return REQ_WRITE_BACK;
      4: return REQ_EVICT;
      default: return REQ_ATOMIC;
    endcase
  endfunction

  function automatic void add_agent_job(int a, logic [LINE_W-1:0] line, rb_req_op_e op);
    job_t job;
    job.op        = op;
    job.addr      = addr_of(line);
    job.stash_tgt = '0;
    backlog[a].push_back(job);
  endfunction

  function automatic void add_stash_job(int a, logic [LINE_W-1:0] line, rb_req_op_e op, int target);
    job_t job;
    job.op        = op;
    job.addr      = addr_of(line);
    job.stash_tgt = STASH_TGT_W'(target);
    backlog[a].push_back(job);
  endfunction

  function automatic void add_io_job(int i, logic [LINE_W-1:0] line);
    rb_req_t req;
    req        = '0;
    req.op     = ($urandom_range(1) != 0) ? REQ_READ_ONCE : REQ_WRITE_UNIQUE_PTL;
    req.io     = 1'b1;
    req.src    = AGENT_W'(i);
    req.txn_id = TXN_W'(io_txn[i]);
    req.line   = line;
    io_txn[i]  = (io_txn[i] + 1) % 256;
    io_backlog[i].push_back(req);
  endfunction

  function automatic logic [LINE_W-1:0] random_line(int hot_lines);
    if (hot_lines > 0 && $urandom_range(99) < 40) begin
      return LINE_W'($urandom_range(hot_lines - 1));
    end
    return {$urandom(), $urandom()} & {LINE_W{1'b1}};
  endfunction

  function automatic int traffic_left();
    int n = 0;
    for (int a = 0; a < AGENTS; a++) n += backlog[a].size();
    for (int i = 0; i < IO_PORTS; i++) n += io_backlog[i].size() + int'(io_valid[i]);
    return n + inject_q.size();
  endfunction

  function automatic int trackers_busy();
    int n = 0;
    for (int t = 0; t < TRACKERS; t++) n += int'(tstate[t] != T_FREE);
    for (int b = 0; b < BI_ENTRIES; b++) n += int'(bstate[b] != B_FREE);
    return n;
  endfunction

  // ENTRY PARTITION WALK
  // Every entry must be reached exactly once through the arrival queues, the
  // chains, the in-flight heads and the pending lists, or be free.
  int visit_mark[REQ_ENTRIES];
  int visited;

  function automatic void visit(int e, string where);
    if (e < 0 || e >= REQ_ENTRIES) begin
      fail($sformatf("walk: entry %0d out of range in %s", e, where));
      return;
    end
    if (visit_mark[e] != 0) begin
      fail($sformatf("walk: entry %0d reached twice (%s)", e, where));
      return;
    end
    visit_mark[e] = 1;
    visited++;
  endfunction

  // A link commit writes the old tail's pointer a cycle later, so the walk
  // takes a pending write into account.
  function automatic int next_of(int e);
    if (u_buffer.link_write && int'(u_buffer.link_addr) == e) return u_buffer.link_entry;
    return u_buffer.next_q[e];
  endfunction

  function automatic void walk_chain(int head);
    int cursor;
    int steps;
    if (u_buffer.chain_tail_q[head] == ENTRY_W'(head)) return;
    cursor = u_buffer.next_q[head];
    steps  = 0;
    forever begin
      visit(cursor, "chain");
      if (cursor == u_buffer.chain_tail_q[head] || steps > REQ_ENTRIES) break;
      cursor = u_buffer.next_q[cursor];
      steps++;
    end
  endfunction

  function automatic void walk_in_flight(stage_t stage);
    if (stage.valid && stage.tag.kind == PK_NEW) begin
      visit(stage.tag.entry, "in flight");
      walk_chain(stage.tag.entry);
    end
  endfunction

  function automatic void walk_buffer();
    int free_entries;
    visited = 0;
    for (int e = 0; e < REQ_ENTRIES; e++) visit_mark[e] = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      int cursor = u_buffer.queue_head_q[p];
      for (int k = 0; k < int'(u_buffer.queue_count_q[p]); k++) begin
        visit(cursor, "queue");
        walk_chain(cursor);
        cursor = u_buffer.queue_next_q[cursor];
      end
    end
    if (a1_valid && a1_tag.kind == PK_NEW) begin
      visit(a1_tag.entry, "A1");
      walk_chain(a1_tag.entry);
    end
    walk_in_flight(f1_stage);
    walk_in_flight(f2_stage);
    walk_in_flight(f3_stage);
    walk_in_flight(f4_stage);
    walk_in_flight(commit_stage);
    for (int h = 0; h < HTIDS; h++) begin
      if (u_buffer.list_nonempty_o[h]) begin
        int cursor = u_buffer.u_lists.list_head_now[h];
        int steps = 0;
        forever begin
          visit(cursor, $sformatf("list %0d", h));
          if (cursor == u_buffer.u_lists.list_tail_now[h] || steps > REQ_ENTRIES) break;
          cursor = next_of(cursor);
          steps++;
        end
      end
    end
    free_entries = (REQ_ENTRIES - int'(u_buffer.fresh_q)) + int'(u_buffer.free_count);
    if (visited + free_entries != REQ_ENTRIES) begin
      fail($sformatf(
           "walk: %0d reached + %0d free != %0d entries", visited, free_entries, REQ_ENTRIES));
    end
  endfunction

  // OWNERSHIP CHECK
  // A request owns a tracker exactly once, and the requests for one line do
  // so in the order they arrived.
  function automatic void check_owned(rb_req_t req);
    key_t key = key_of(req.io, req.src, req.txn_id);
    if (!key_queued.exists(key)) begin
      fail($sformatf("request %0h owns a tracker but is not waiting", key));
      return;
    end
    foreach (key_queued[other]) begin
      if (key_line[other] == req.line && key_seq[other] < key_seq[key]) begin
        fail($sformatf(
             "line %0h: arrival %0d served while arrival %0d still waits",
             req.line,
             key_seq[key],
             key_seq[other]
             ));
        break;
      end
    end
    if (last_owned_seq.exists(req.line) && last_owned_seq[req.line] > key_seq[key]) begin
      fail($sformatf(
           "line %0h served out of order: arrival %0d after %0d",
           req.line,
           key_seq[key],
           last_owned_seq[req.line]
           ));
    end
    last_owned_seq[req.line] = key_seq[key];
    if (watch_enable && req.line == watch_line) watch_served.push_back(key_seq[key]);
    key_queued.delete(key);
    key_shared_part.delete(key);
    owned_count++;
  endfunction

  // Returns an HTID, so BI entries come back as TRACKERS + b.
  function automatic int find_owner(logic [LINE_W-1:0] line);
    for (int t = 0; t < TRACKERS; t++) begin
      if (!(tstate[t] inside {T_FREE, T_HANDOVER}) && tline[t] == line) return t;
    end
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (bstate[b] == B_BUSY && bline[b] == line) return TRACKERS + b;
    end
    return -1;
  endfunction

  function automatic int free_bi();
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (bstate[b] == B_FREE) return b;
    end
    return -1;
  endfunction

  function automatic int highest_free_tracker();
    for (int t = tracker_limit - 1; t >= 0; t--) begin
      if (tstate[t] == T_FREE) return t;
    end
    return -1;
  endfunction

  // oldest-numbered parked tracker that has not been promised a way yet
  function automatic int gift_taker();
    for (int t = 0; t < TRACKERS; t++) begin
      if (tstate[t] inside {T_PARKED, T_RETRY_REQ, T_RETRY_WAIT} && gift_from[t] < 0) return t;
    end
    return -1;
  endfunction

  function automatic longint unsigned bi_life();
    return now + longint'($urandom_range(bi_life_max, bi_life_min));
  endfunction

  function automatic void open_bi(int b, logic [LINE_W-1:0] line, int handover);
    bstate[b] = B_BUSY;
    bline[b] = line;
    bhand[b] = handover;
    bdone[b] = bi_life();
    bwait_link[b] = (move_link_pct > 0) && ($urandom_range(99) < move_link_pct);
    bmove_ahead[b] = (move_ahead_pct > 0) && ($urandom_range(99) < move_ahead_pct);
    tstate[handover] = T_HANDOVER;
  endfunction

  function automatic int free_trackers();
    int n = 0;
    for (int t = 0; t < tracker_limit; t++) n += int'(tstate[t] == T_FREE);
    return n;
  endfunction

  function automatic int lowest_free_tracker();
    for (int t = 0; t < tracker_limit; t++) begin
      if (tstate[t] == T_FREE) return t;
    end
    return -1;
  endfunction

  function automatic longint unsigned life();
    return now + longint'($urandom_range(life_max, life_min));
  endfunction

  // VICTIM OF A STARTING REQUEST
  // The victim line must have no owner, and the handover tracker may only
  // come from trackers that no reservation is counting on.
  function automatic void add_victim(ref rb_commit_t c);
    logic [LINE_W-1:0] line;
    int b;
    int handover;
    if (victim_next) begin
      line = victim_next_line;
      victim_next = 0;
    end else if (victim_pct > 0 && victim_lines > 0 && $urandom_range(99) < victim_pct) begin
      line = LINE_W'($urandom_range(victim_lines - 1));
    end else begin
      return;
    end
    b = free_bi();
    handover = highest_free_tracker();
    if (line == c.req.line || find_owner(
            line
        ) >= 0 || b < 0 || handover < 0 || free_trackers() - reserved_count < 1) begin
      return;
    end
    c.victim_valid  = 1'b1;
    c.victim_bi     = HTID_W'(TRACKERS + b);
    c.victim_line   = line;
    c.handover_htid = HTID_W'(handover);
    open_bi(b, line, handover);
    victim_commits++;
  endfunction

  // FILTER DECISION (model of F4)
  function automatic rb_commit_t decide(stage_t stage);
    rb_commit_t c;
    int owner;
    int t;
    c           = '0;
    c.kind      = stage.tag.kind;
    c.entry     = stage.tag.entry;
    c.partition = stage.tag.partition;
    c.req       = stage.req;
    case (stage.tag.kind)
      PK_NEW: begin
        owner = find_owner(stage.req.line);
        reserved_count--;
        if (owner >= 0) begin
          c.action = ACT_LINK;
          c.htid   = HTID_W'(owner);
          if (owner < TRACKERS && tstate[owner] == T_LINGER) tdone[owner] = now + LINGER;
        end else begin
          t = lowest_free_tracker();
          if (t < 0) begin
            fail("no free tracker for a reserved request");
            return c;
          end
          c.htid   = HTID_W'(t);
          tline[t] = stage.req.line;
          treq[t]  = stage.req;
          tpart[t] = stage.tag.partition;
          tdone[t] = life();
          if (park_next || $urandom_range(99) < park_pct) begin
            c.action = ACT_PARK;
            c.park = PARK_WAY;
            tstate[t] = T_PARKED;
            park_next = 0;
          end else begin
            c.action  = ACT_START;
            tstate[t] = T_BUSY;
            add_victim(c);
          end
          check_owned(stage.req);
        end
      end
      PK_REPLAY: begin
        t = stage.tag.htid;
        if (tstate[t] != T_HANDOFF_WAIT) begin
          fail($sformatf("replay for tracker %0d that is not in handoff", t));
        end
        c.action = ACT_START;
        c.htid = HTID_W'(t);
        treq[t] = stage.req;
        tdone[t] = life();
        tstate[t] = T_BUSY;
        check_owned(stage.req);
      end
      default: begin
        t = stage.tag.htid;
        if (tstate[t] != T_RETRY_WAIT) begin
          fail($sformatf("retry for tracker %0d that is not parked", t));
        end
        c.action = ACT_START;
        c.htid = HTID_W'(t);
        tdone[t] = life();
        tstate[t] = T_BUSY;
        // a promised way brings the giver's line and list into a BI entry
        if (gift_from[t] >= 0) begin
          int giver = gift_from[t];
          int b = gift_bi[t];
          c.victim_valid      = 1'b1;
          c.victim_bi         = HTID_W'(TRACKERS + b);
          c.victim_line       = tline[giver];
          c.handover_htid     = HTID_W'(giver);
          c.victim_from_valid = 1'b1;
          c.victim_from_htid  = HTID_W'(giver);
          open_bi(b, tline[giver], giver);
          gift_from[t] = -1;
          gift_commits++;
        end
      end
    endcase
    return c;
  endfunction

  // BI ENTRY LIST MOVE
  // Returns the entry that moves its list to its handover tracker in this
  // cycle, or -1. An entry marked to move ahead is taken before the commit of
  // the cycle is decided, and only with a request for its line at F4 (or after
  // move_wait), so that request links to the new owner in the cycle of the
  // move. Any other entry is taken after the decision. The move is driven
  // from move_to, because the freed entry can be opened again for another
  // line by a commit later in the same cycle.
  int move_to;

  function automatic int take_move(bit ahead, bit commit_next_valid, rb_commit_t commit_next);
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (bstate[b] == B_BUSY && now >= bdone[b] && bmove_ahead[b] == ahead) begin
        int htid = TRACKERS + b;
        int handover = bhand[b];
        bit linked = commit_next_valid && commit_next.kind == PK_NEW &&
            commit_next.action == ACT_LINK && int'(commit_next.htid) == htid;
        bit due = now >= bdone[b] + longint'(move_wait);
        bit ready;
        if (ahead) begin
          ready = due || (f4_stage.valid && f4_stage.tag.kind == PK_NEW &&
                          f4_stage.req.line == bline[b]);
        end else begin
          ready = !bwait_link[b] || linked || due;
        end
        if (ready) begin
          tline[handover] = bline[b];
          tstate[handover] = T_MOVED;
          moved_nonempty[handover] = list_nonempty[htid] || linked;
          moved_at[handover] = now;
          bstate[b] = B_FREE;
          move_to = handover;
          list_moves++;
          return b;
        end
      end
    end
    return -1;
  endfunction

  // PER-CYCLE MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid       <= 1'b0;
      req_uncredited  <= 1'b0;
      io_valid        <= '0;
      io_next         <= '0;
      rsp_ready       <= 1'b0;
      commit_valid    <= 1'b0;
      handoff_valid   <= 1'b0;
      retry_valid     <= 1'b0;
      can_reserve     <= 1'b0;
      hold            <= 1'b1;  // the filter holds from reset
      skip_grant      <= 1'b0;
      skip_owed       <= 1'b0;
      skip_gap        <= 0;
      park_full       <= '0;
      list_move_valid <= 1'b0;
    end else begin
      rb_commit_t next_commit;
      bit         next_commit_valid;
      int         moving;
      // OBSERVE
      if (req_lcrd) begin
        link_cred++;
        if (link_cred > LINK_CREDITS) fail("link credits beyond the buffer size");
      end

      if (rsp_valid && rsp_ready) begin
        automatic int a = rsp_flit.agent;
        if (rsp_flit.opcode == RSP_CREDIT_GRANT) begin
          if (rsp_flit.count == 0) fail("empty credit grant");
          if (rsp_flit.shared_credit) begin
            sh_cred[a] += rsp_flit.count;
          end else begin
            res_cred[a] += rsp_flit.count;
            reserved_grants[agent_part[a]] += rsp_flit.count;
          end
          if (res_cred[a] > RESERVED_CREDITS) fail($sformatf("agent %0d over reserved", a));
        end else if (rsp_flit.opcode == RSP_COMP && rsp_flit.err) begin
          automatic key_t key = key_of(1'b0, rsp_flit.agent, rsp_flit.txn_id);
          if (rsp_flit.state != ST_I) fail("error Comp with a state other than I");
          if (rsp_flit.htid != '0) fail("error Comp with an HTID other than 0");
          if (expect_err_comp.exists(key)) expect_err_comp.delete(key);
          else fail($sformatf("unexpected error Comp for %0h", key));
        end else begin
          fail("unexpected RSP flit from the ingress");
        end
      end

      if (err_valid) check_error(err);
      if (link_err_valid) check_error(link_err);

      if (alloc_valid) begin
        automatic key_t key = key_of(alloc_req.io, alloc_req.src, alloc_req.txn_id);
        if (!key_sent.exists(key)) fail($sformatf("arrival %0h was never sent", key));
        else if (key_line[key] != alloc_req.line) fail("arrival with the wrong line");
        else if (key_op[key] != alloc_req.op)
          fail($sformatf("arrival %0h with opcode %0d", key, alloc_req.op));
        else if (key_stash_tgt[key] != alloc_req.stash_tgt) begin
          fail($sformatf(
               "arrival %0h with stash target %0d, sent %0d",
               key,
               alloc_req.stash_tgt,
               key_stash_tgt[key]
               ));
        end
        if (is_stash(alloc_req.op)) stash_arrivals++;
        key_sent.delete(key);
        key_queued[key] = 1;
        key_seq[key] = arrival_count++;
        if (alloc_shared) key_shared_part[key] = alloc_part;
        if (!alloc_req.io) agent_arrivals[alloc_part]++;
      end

      if (u_buffer.commit_bypass) bypass_hits++;
      if (u_buffer.link_forward && u_buffer.commit_replay) link_forwards++;
      if (u_buffer.i2_valid_q && ((u_buffer.prev_match_q ? u_buffer.prev_head_vec_q :
                                   u_buffer.match_q) & ~u_buffer.cam_valid_q) != '0) begin
        masked_hits++;
      end
      if (u_buffer.i2_valid_q && u_buffer.prev_match_q) prev_hits++;

      if (u_buffer.i2_valid_q) begin
        key_entry[key_of(u_buffer.i2_req_q.io, u_buffer.i2_req_q.src, u_buffer.i2_req_q.txn_id)] =
            u_buffer.alloc_entry;
      end

      for (int i = 0; i < IO_PORTS; i++) begin
        if (io_valid[i] && io_ready[i]) begin
          void'(io_backlog[i].pop_front());
        end
      end

      if (reserve) reserved_count++;

      if (queue_pop && count_grants) begin
        grants_by_part[queue_pop_part]++;
        new_grants++;
        if (queue_nonempty != '1) starve_cycles++;
      end
      if (replay_pop) replay_grants++;
      if (replay_valid && !hold && !skip_owed && queue_pop) begin
        fail("new request granted ahead of a replay");
      end

      // ISSUE GATE
      // A partition with its wait flag set gets no new grant, and its replays
      // and retries go on as usual.
      if (queue_pop && bw_wait[queue_pop_part]) begin
        fail($sformatf("new request of partition %0d granted with its wait flag set", queue_pop_part
             ));
      end
      if (replay_pop && replay_kind == PK_REPLAY && bw_wait[lookup_part]) gate_replays++;
      if (replay_pop && replay_kind == PK_RETRY && bw_wait[tpart[replay_htid]]) gate_retries++;
      if ((queue_nonempty & bw_wait) != '0) gate_held_cycles++;

      // SCRUB SLOT
      // A scrub fills a slot without a hold, a skip or a replay, when no new
      // request is ready or once it is forced.
      begin
        automatic bit slot = !hold && !skip_owed && !replay_valid;
        automatic bit new_ready = can_reserve && |(queue_nonempty & ~park_full & ~bw_wait);
        automatic bit want = slot && scrub_owed && (scrub_forced || !new_ready);
        if (scrub_issue !== want) begin
          fail($sformatf(
               "scrub issue %0b, expected %0b (hold %0b skip %0b replay %0b owed %0b forced %0b new %0b)",
               scrub_issue,
               want,
               hold,
               skip_owed,
               replay_valid,
               scrub_owed,
               scrub_forced,
               new_ready
               ));
        end
        if (scrub_issue && (queue_pop || replay_pop || reserve)) begin
          fail("scrub granted together with a request");
        end
        if (slot && new_ready && scrub_owed && scrub_forced && queue_pop) begin
          fail("new request granted in place of a forced scrub");
        end
        if (scrub_issue && new_ready) scrub_forced_ahead++;
        if (scrub_issue && !new_ready) scrub_free_slots++;
        if (scrub_owed && scrub_forced && !scrub_issue) begin
          if (hold) scrub_hold_waits++;
          else if (skip_owed) scrub_skip_waits++;
          else if (replay_valid) scrub_replay_waits++;
        end
      end

      // A skip request withholds the grant of the next cycle without a hold,
      // and only that one.
      if (!hold && skip_owed) begin
        if (replay_pop || queue_pop || scrub_issue) fail("grant in the cycle of a skip request");
        if (replay_valid || (can_reserve && |(queue_nonempty & ~park_full & ~bw_wait))) begin
          skips_with_work++;
        end
        skips_taken++;
      end
      if (!hold && !skip_owed && replay_valid && !replay_pop) begin
        fail("replay not granted in a cycle without a hold or a skip");
      end
      if (!hold && !skip_owed && !replay_valid && can_reserve &&
          |(queue_nonempty & ~park_full & ~bw_wait) &&
          !(scrub_owed && scrub_forced) && !queue_pop) begin
        fail("new request not granted in a cycle without a hold or a skip");
      end
      if (a1_valid && a1_tag.kind == PK_NEW && order_watch_key >= 0 && key_entry.exists(
              order_watch_key
          ) && key_queued.exists(
              order_watch_key
          ) && a1_tag.entry == ENTRY_W'(key_entry[order_watch_key])) begin
        fail("the younger same-line request reached the pipeline as a new request");
      end

      if (handoff_valid && handoff_ready) begin
        tstate[handoff_q.pop_front()] = T_HANDOFF_WAIT;
      end
      if (retry_valid && retry_ready) begin
        tstate[retry_q.pop_front()] = T_RETRY_WAIT;
      end

      if (handoff_valid && handoff_ready && int'(handoff_htid) == move_seen_to &&
          now == move_seen_at + 1) begin
        moves_then_handoff++;
      end
      if (list_move_valid && list_nonempty[list_move_from]) lists_moved++;
      if (commit_valid && commit.victim_valid && commit.victim_from_valid &&
          list_nonempty[commit.victim_from_htid]) begin
        lists_moved++;
      end
      if (list_move_valid) begin
        move_seen_at = now;
        move_seen_to = list_move_to;
        if (commit_valid && commit.kind == PK_NEW && commit.action == ACT_LINK &&
            commit.htid == list_move_from) begin
          moves_with_link++;
        end
        if (commit_valid && commit.kind == PK_NEW && commit.action == ACT_LINK &&
            commit.htid == list_move_to) begin
          links_at_move++;
        end
      end

      if (walk_enable) walk_buffer();

      // A partition's charge seen from outside (shared credits held by its
      // agents plus its shared entries in use) never passes its cap.
      if (cap_check) begin
        int charge[PARTITIONS];
        for (int p = 0; p < PARTITIONS; p++) charge[p] = 0;
        for (int a = 0; a < AGENTS; a++) charge[agent_part[a]] += sh_cred[a];
        foreach (key_shared_part[key]) charge[key_shared_part[key]]++;
        for (int p = 0; p < PARTITIONS; p++) begin
          if (charge[p] > int'(part_cap[p])) begin
            fail($sformatf(
                 "partition %0d holds %0d shared credits over its cap of %0d",
                 p,
                 charge[p],
                 part_cap[p]
                 ));
          end
          if (charge[p] > cap_max_seen[p]) cap_max_seen[p] = charge[p];
        end
      end

      // BI ENTRIES AHEAD OF THE DECISION
      list_move_valid <= 1'b0;
      moving = take_move(1'b1, 1'b0, '0);

      // PIPELINE AND COMMIT
      next_commit_valid = f4_stage.valid && f4_stage.tag.kind != PK_SCRUB;
      next_commit = '0;
      if (f4_stage.valid && f4_stage.tag.kind == PK_SCRUB) scrub_commits++;
      if (next_commit_valid) begin
        next_commit = decide(f4_stage);
        commit_valid <= 1'b1;
        commit       <= next_commit;
        commit_stage = f4_stage;
      end else begin
        commit_valid <= 1'b0;
        commit_stage.valid = 0;
      end
      f4_stage = f3_stage;
      f3_stage = f2_stage;
      if (!hold) begin
        if (f1_stage.valid && f1_stage.tag.kind == PK_SCRUB) begin
          automatic rb_pipe_tag_t scrub_tag = '0;
          scrub_tag.kind = PK_SCRUB;
          if (scrub_expect_sets.size() == 0) fail("scrub at F1 that was never issued");
          else scrub_tag.line = LINE_W'(scrub_expect_sets.pop_front());
          if (f1_stage.tag != scrub_tag) begin
            fail($sformatf("scrub tag %p, expected %p", f1_stage.tag, scrub_tag));
          end
          if (f1_req != '0) fail("scrub with a request payload at F1");
        end else if (f1_stage.valid) begin
          automatic key_t key = key_of(f1_req.io, f1_req.src, f1_req.txn_id);
          if (f1_req.line != f1_stage.tag.line) fail("F1 payload does not match the A1 line");
          if (f1_stage.tag.kind inside {PK_RETRY, PK_DECLINE} &&
              f1_stage.tag.partition != tpart[f1_stage.tag.htid]) begin
            fail($sformatf(
                 "retry of tracker %0d tagged with partition %0d, not %0d",
                 f1_stage.tag.htid,
                 f1_stage.tag.partition,
                 tpart[f1_stage.tag.htid]
                 ));
          end
          if (f1_stage.tag.kind != PK_RETRY) begin
            if (!key_queued.exists(key)) fail($sformatf("F1 payload %0h is not waiting", key));
            else if (key_entry[key] != int'(f1_stage.tag.entry))
              fail("F1 payload of another entry");
            else if (f1_req.op != key_op[key] || f1_req.stash_tgt != key_stash_tgt[key])
              fail($sformatf(
                   "F1 payload %0h has opcode %0d and stash target %0d",
                   key,
                   f1_req.op,
                   f1_req.stash_tgt
                   ));
            else if (is_stash(f1_req.op)) stash_payloads++;
          end
        end
        f2_stage = '{valid: f1_stage.valid, tag: f1_stage.tag, req: f1_req};
        f1_stage = '{valid: a1_valid, tag: a1_tag, req: '0};
      end else begin
        f2_stage.valid = 0;
      end

      // TRACKERS
      for (int t = 0; t < TRACKERS; t++) begin
        case (tstate[t])
          T_BUSY: begin
            if (now >= tdone[t]) begin
              automatic int taker = gift_taker();
              automatic int b = free_bi();
              if (gift_pct > 0 && taker >= 0 && b >= 0 && $urandom_range(99) < gift_pct) begin
                tstate[t] = T_GIVER;
                gift_from[taker] = t;
                gift_bi[taker] = b;
                bstate[b] = B_PROMISED;
              end else begin
                tstate[t] = T_LINGER;
                tdone[t]  = now + LINGER;
              end
            end
          end
          T_MOVED: begin
            // A list moved ahead of this cycle's decision reaches the buffer
            // at the next edge, so the new owner acts a cycle later.
            if (now != moved_at[t]) begin
              if (moved_nonempty[t]) begin
                tstate[t] = T_HANDOFF_REQ;
                handoff_q.push_back(t);
              end else begin
                tstate[t] = T_LINGER;
                tdone[t]  = now + LINGER;
              end
            end
          end
          T_LINGER: begin
            if (list_nonempty[t]) begin
              tstate[t] = T_HANDOFF_REQ;
              handoff_q.push_back(t);
            end else if (now >= tdone[t]) begin
              tstate[t] = T_FREE;
            end
          end
          T_PARKED: begin
            if (now >= tdone[t]) begin
              tstate[t] = T_RETRY_REQ;
              retry_q.push_back(t);
            end
          end
          default: ;
        endcase
      end

      // BI ENTRIES
      // One list move per cycle. A LINK commit issued at this edge to the
      // moving list reaches the buffer in the same cycle as the move.
      if (moving < 0) moving = take_move(1'b0, next_commit_valid, next_commit);
      if (moving >= 0) begin
        list_move_valid <= 1'b1;
        list_move_from  <= HTID_W'(TRACKERS + moving);
        list_move_to    <= HTID_W'(move_to);
      end

      // DRIVE: MESH REQ
      req_valid <= 1'b0;
      req_uncredited <= 1'b0;
      if (uncredited_q.size() > 0) begin
        req_valid      <= 1'b1;
        req_uncredited <= 1'b1;
        req_flit       <= uncredited_q.pop_front();
      end else if (link_cred > 0 && inject_q.size() > 0) begin
        req_valid <= 1'b1;
        req_flit  <= inject_q.pop_front();
        link_cred--;
      end else if (link_cred > 0 && mesh_enable) begin
        for (int k = 0; k < AGENTS; k++) begin
          automatic int a = (agent_ptr + k) % AGENTS;
          rb_req_flit_t flit;
          flit = '0;
          flit.src = AGENT_W'(a);
          if (agent_stall[a]) begin
            continue;
          end else if (backlog[a].size() > 0 && (res_cred[a] > 0 || sh_cred[a] > 0)) begin
            automatic job_t job = backlog[a].pop_front();
            key_t key;
            flit.opcode        = job.op;
            flit.txn_id        = TXN_W'(next_txn[a]);
            flit.addr          = job.addr;
            flit.shared_credit = (res_cred[a] == 0);
            flit.demand        = (backlog[a].size() > 0);
            flit.atomic_op     = AOP_ADD;
            flit.atomic_size   = 2'd3;
            if (is_stash_once(job.op)) begin
              {flit.atomic_op, flit.atomic_size, flit.count} = job.stash_tgt;
            end
            next_txn[a] = (next_txn[a] + 1) % 256;
            if (flit.shared_credit) sh_cred[a]--;
            else res_cred[a]--;
            if (wrong_slice_enable && $urandom_range(99) < wrong_slice_pct) begin
              flit.addr[SLICE_LSB+:SLICE_W] = SLICE + 1'b1;
            end
            key = key_of(1'b0, flit.src, flit.txn_id);
            if (slice_of(flit.addr) != SLICE) begin
              expect_err[err_key(ERR_WRONG_SLICE, 28'(a))] += 1;
              expect_err_comp[key] = 1;
            end else if (is_stash_once(job.op) && int'(job.stash_tgt) >= AGENTS) begin
              automatic
              int
              code = err_key(
                  ERR_BAD_STASH, bad_stash_info(a, flit.txn_id, job.stash_tgt)
              );
              expect_err[code] += 1;
              expect_err_comp[key] = 1;
            end else begin
              expect_arrival(key, line_of(flit.addr), job.op, is_stash_once(job.op
                             ) ? AGENT_W'(job.stash_tgt) : '0);
              sent_count++;
            end
          end else if (backlog[a].size() == 0 && sh_cred[a] > 0) begin
            flit.opcode = REQ_CREDIT_RETURN;
            flit.count  = COUNT_W'((sh_cred[a] > 15) ? 15 : sh_cred[a]);
            sh_cred[a] -= int'(flit.count);
          end else begin
            continue;
          end
          req_valid <= 1'b1;
          req_flit  <= flit;
          link_cred--;
          agent_ptr = (a + 1) % AGENTS;
          break;
        end
      end

      // DRIVE: I/O PORTS
      for (int i = 0; i < IO_PORTS; i++) begin
        logic taken;
        taken = io_valid[i] && io_ready[i];
        if ((!io_valid[i] || taken) && io_backlog[i].size() > 0) begin
          automatic rb_req_t req = io_backlog[i][0];
          automatic key_t key = key_of(1'b1, req.src, req.txn_id);
          io_valid[i] <= 1'b1;
          io_next[i]  <= io_backlog[i].size() > 1;
          io_req[i]   <= req;
          expect_arrival(key, req.line, req.op, req.stash_tgt);
          sent_count++;
        end else if (taken) begin
          io_valid[i] <= 1'b0;
          io_next[i]  <= 1'b0;
        end else begin
          io_next[i] <= io_valid[i] && io_backlog[i].size() > 1;
        end
      end

      // DRIVE: RSP READY, HOLD, TRACKER SIDE
      rsp_ready <= ($urandom_range(99) < rsp_ready_pct);
      hold      <= hold_force || ($urandom_range(99) < hold_pct);

      // DRIVE: SKIP REQUESTS
      // At least SNOOP_WAIT_LIMIT cycles without a hold lie between two
      // requests, as in the slice, where each needs that many commits with a
      // tracker job.
      begin
        bit owed_next;
        bit pulse;
        int gap_next;
        owed_next = skip_grant || (skip_owed && hold);
        gap_next = skip_grant ? 0 : skip_gap + int'(!hold);
        pulse = !owed_next && gap_next >= SNOOP_WAIT_LIMIT && ($urandom_range(99) < skip_pct);
        skip_owed  <= owed_next;
        skip_grant <= pulse;
        skip_gap   <= gap_next;
        if (pulse) skips_requested++;
      end
      handoff_valid <= (handoff_q.size() > 0);
      if (handoff_q.size() > 0) handoff_htid <= HTID_W'(handoff_q[0]);
      retry_valid <= (retry_q.size() > 0);
      if (retry_q.size() > 0) retry_htid <= HTID_W'(retry_q[0]);
      can_reserve <= (free_trackers() - reserved_count) > HANDOVER_RESERVE;
      if (park_full_force) begin
        park_full <= park_full_value;
      end else begin
        logic [PARTITIONS-1:0] full;
        int parked[PARTITIONS];
        for (int p = 0; p < PARTITIONS; p++) parked[p] = 0;
        for (int t = 0; t < TRACKERS; t++) begin
          if (tstate[t] inside {T_PARKED, T_RETRY_REQ, T_RETRY_WAIT}) parked[tpart[t]]++;
        end
        for (int p = 0; p < PARTITIONS; p++) full[p] = (parked[p] >= PARK_LIMIT);
        park_full <= full;
      end
    end
  end

  // RESET AND SWEEP
  task automatic apply_reset(int cycles);
    #3;
    rst_n = 1'b0;
    sweep_done = 1'b0;
    scrub_enable = 1'b0;
    scrub_interval = SCRUB_INTERVAL_RESET;
    scrub_interval_write = 1'b0;
    resets_applied++;
    reset_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_sweep();
    repeat (SWEEP_CYCLES) @(negedge clk);
    sweep_done = 1'b1;
  endtask

  task automatic default_registers();
    bw_wait = '0;
    bw_open = '1;
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'(a % PARTITIONS);
    for (int i = 0; i < IO_PORTS; i++) io_part[i] = PART_W'(i);
    for (int p = 0; p < PARTITIONS; p++) begin
      part_cap[p]    = CAP_W'(SHARED_POOL);
      part_weight[p] = WEIGHT_W'(1);
    end
  endtask

  task automatic set_defaults();
    hold_pct           = 0;
    hold_force         = 0;
    skip_pct           = 20;
    park_pct           = 0;
    life_min           = 4;
    life_max           = 30;
    rsp_ready_pct      = 100;
    mesh_enable        = 1;
    walk_enable        = 1;
    wrong_slice_enable = 0;
    wrong_slice_pct    = 0;
    park_full_force    = 0;
    count_grants       = 0;
    tracker_limit      = TRACKERS;
    cap_check          = 0;
    gift_pct           = 0;
    victim_pct         = 0;
    victim_lines       = 0;
    bi_life_min        = 8;
    bi_life_max        = 40;
    move_link_pct      = 0;
    move_ahead_pct     = 0;
    move_wait          = 16;
    watch_enable       = 0;
  endtask

  task automatic start_test(string name);
    $display("---- %s", name);
    set_defaults();
    default_registers();
    apply_reset(5);
    finish_sweep();
    // every agent must get its four reserved credits
    repeat (AGENTS + 40) @(negedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      if (res_cred[a] != RESERVED_CREDITS)
        fail($sformatf("agent %0d has %0d reserved credits after the sweep", a, res_cred[a]));
    end
    if (link_cred != LINK_CREDITS) fail($sformatf("%0d link credits after the sweep", link_cred));
    arrivals_at_start = arrival_count;
    owned_count = 0;
    replay_grants = 0;
    gift_commits = 0;
    victim_commits = 0;
    list_moves = 0;
    moves_with_link = 0;
    links_at_move = 0;
    moves_then_handoff = 0;
    lists_moved = 0;
    stash_arrivals = 0;
    stash_expected = 0;
    stash_payloads = 0;
    watch_served.delete();
  endtask

  // DRAIN AND CONSERVATION CHECK
  task automatic drain_and_check(string name, int limit);
    int quiet = 0;
    int cycles = 0;
    hold_force = 0;
    hold_pct = 0;
    park_pct = 0;
    rsp_ready_pct = 100;
    mesh_enable = 1;
    while (quiet < 60 && cycles < limit) begin
      @(negedge clk);
      cycles++;
      if (traffic_left() == 0 && key_sent.size() == 0 && key_queued.size() == 0 &&
          trackers_busy() == 0 && !rsp_valid && !req_valid && link_cred == LINK_CREDITS) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 60) begin
      fail($sformatf(
           "%s: no quiescence after %0d cycles (left %0d, sent %0d, waiting %0d, trackers %0d)",
           name,
           limit,
           traffic_left(),
           key_sent.size(),
           key_queued.size(),
           trackers_busy()
           ));
    end
    for (int a = 0; a < AGENTS; a++) begin
      if (res_cred[a] != RESERVED_CREDITS || sh_cred[a] != 0) begin
        fail($sformatf(
             "%s: agent %0d ends with %0d reserved and %0d shared credits",
             name,
             a,
             res_cred[a],
             sh_cred[a]
             ));
      end
      if (u_ingress.reserved_used_q[a] != 0 || u_ingress.unused_q[a] != 0) begin
        fail($sformatf("%s: agent %0d still counted at home", name, a));
      end
    end
    if (u_ingress.u_charges.pool_used_q != 0)
      fail($sformatf("%s: pool ends with %0d in use", name, u_ingress.u_charges.pool_used_q));
    for (int p = 0; p < PARTITIONS; p++) begin
      if (u_ingress.u_charges.charge_q[p] != 0)
        fail($sformatf("%s: partition %0d ends charged", name, p));
      if (u_buffer.queue_count_q[p] != 0) fail($sformatf("%s: queue %0d not empty", name, p));
    end
    if (u_ingress.io_credit_q != '0) fail($sformatf("%s: I/O credit left", name));
    if ((REQ_ENTRIES - int'(u_buffer.fresh_q)) + int'(u_buffer.free_count) != REQ_ENTRIES) begin
      fail($sformatf("%s: entries not all free", name));
    end
    if (list_nonempty != '0) fail($sformatf("%s: pending list left", name));
    foreach (expect_err[code]) begin
      if (expect_err[code] != 0) fail($sformatf("%s: expected error %0h not seen", name, code));
    end
    if (expect_err_comp.size() != 0)
      fail($sformatf("%s: %0d error Comps missing", name, expect_err_comp.size()));
    $display("%s: %0d requests served, %0d replays, drained in %0d cycles", name, owned_count,
             replay_grants, cycles);
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(int cycles, int hot_lines, int per_agent, bit remap);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if ($urandom_range(99) < 30) begin
        int a = $urandom_range(AGENTS - 1);
        if (backlog[a].size() < per_agent) add_agent_job(a, random_line(hot_lines), random_op());
      end
      if ($urandom_range(99) < 5) begin
        int i = $urandom_range(IO_PORTS - 1);
        if (io_backlog[i].size() < 4) add_io_job(i, random_line(hot_lines));
      end
      if (remap && $urandom_range(999) < 5) begin
        // rewrite one map word of eight agents, or one cap
        int word = $urandom_range(AGENTS / 8 - 1);
        for (int k = 0; k < 8; k++) agent_part[word*8+k] = PART_W'($urandom_range(PARTITIONS - 1));
      end
      if (remap && $urandom_range(999) < 3) begin
        io_part[$urandom_range(IO_PORTS-1)] = PART_W'($urandom_range(PARTITIONS - 1));
      end
      if (remap && $urandom_range(999) < 5) begin
        part_cap[$urandom_range(PARTITIONS-1)] = CAP_W'($urandom_range(SHARED_POOL, 1));
      end
    end
  endtask

  // TESTS
  task automatic test_random();
    start_test("random traffic with map and cap changes");
    hold_pct = 10;
    park_pct = 5;
    wrong_slice_enable = 1;
    wrong_slice_pct = 2;
    gift_pct = 30;
    victim_pct = 5;
    victim_lines = 48;
    move_link_pct = 50;
    random_traffic(8000, 48, 24, 1);
    drain_and_check("random", 20000);
    $display("random: %0d hand-over commits, %0d victims, %0d list moves, %0d with a LINK",
             gift_commits, victim_commits, list_moves, moves_with_link);
    $display("random: %0d moves and hand-overs carried a waiting list", lists_moved);
    if (gift_commits == 0 || victim_commits == 0 || lists_moved == 0)
      fail("random traffic moved no pending list");
  endtask

  task automatic test_wrr();
    int weights[PARTITIONS] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int total_weight = 0;
    start_test("weighted round robin under saturation");
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'(a / (AGENTS / PARTITIONS));
    for (int p = 0; p < PARTITIONS; p++) begin
      part_weight[p] = WEIGHT_W'(weights[p]);
      total_weight += weights[p];
      grants_by_part[p] = 0;
    end
    walk_enable = 0;
    life_min = 1;
    life_max = 3;
    // the pipeline takes a request on a quarter of the cycles, so the queues fill
    hold_pct = 75;
    // keep every agent backlogged
    for (int c = 0; c < 4400; c++) begin
      @(negedge clk);
      for (int a = 0; a < AGENTS; a++) begin
        while (backlog[a].size() < 24) add_agent_job(a, random_line(0), REQ_READ_SHARED);
      end
      if (c == 400) begin
        count_grants = 1;
        new_grants = 0;
        starve_cycles = 0;
      end
    end
    count_grants = 0;
    for (int a = 0; a < AGENTS; a++) backlog[a].delete();
    begin
      real share;
      real expected;
      $display("wrr: %0d grants, %0d with some partition empty", new_grants, starve_cycles);
      for (int p = 0; p < PARTITIONS; p++) begin
        share = real'(grants_by_part[p]) / real'(new_grants);
        expected = real'(weights[p]) / real'(total_weight);
        $display("wrr: partition %0d weight %0d grants %0d share %.4f expected %.4f", p,
                 weights[p], grants_by_part[p], share, expected);
        if (share < expected - 0.02 || share > expected + 0.02) begin
          fail($sformatf("partition %0d share %.4f outside %.4f +- 0.02", p, share, expected));
        end
      end
      if (new_grants < 800) fail($sformatf("only %0d grants in the window", new_grants));
      if (starve_cycles * 50 > new_grants) fail("the partitions were not saturated");
    end
    walk_enable = 1;
    drain_and_check("wrr", 20000);
  endtask

  task automatic wait_until_replays(int n);
    for (int c = 0; c < 2000 && int'(u_buffer.u_lists.u_replay.count_q) < n; c++) @(negedge clk);
    if (int'(u_buffer.u_lists.u_replay.count_q) < n) fail("replays did not queue");
  endtask

  task automatic test_replay_first();
    int replays_before;
    int new_before;
    int t;
    start_test("replay ahead of new traffic");
    life_min = 200;
    life_max = 200;
    // owners with waiters: agents 0..3 own lines 100..103, agents 4..11 link behind them
    for (int k = 0; k < 4; k++) add_agent_job(k, LINE_W'(100 + k), REQ_READ_UNIQUE);
    repeat (30) @(negedge clk);
    for (int k = 4; k < ((AGENTS < 12) ? AGENTS : 12); k++)
      add_agent_job(k, LINE_W'(100 + (k % 4)), REQ_READ_UNIQUE);
    repeat (REQUESTERS + 40) @(negedge clk);
    // new traffic piles up behind a hold while the owners finish
    hold_force = 1;
    for (int k = 0; k < AGENTS; k++) add_agent_job(k, random_line(0), REQ_READ_SHARED);
    life_min = 2;
    life_max = 2;
    for (int h = 0; h < TRACKERS; h++) begin
      if (tstate[h] == T_BUSY) tdone[h] = now;
    end
    wait_until_replays(4);
    repeat (4) @(negedge clk);
    if (queue_nonempty == '0) fail("no new traffic waiting behind the replays");
    replays_before = replay_grants;
    new_before = new_grants;
    count_grants = 1;
    new_grants = 0;
    hold_force = 0;
    // the first four grants after the hold must be the four replays
    t = 0;
    while (replay_grants - replays_before < 4 && t < 100) begin
      @(negedge clk);
      t++;
      if (new_grants != 0 && replay_grants - replays_before < 4) begin
        fail("a new request was granted before the waiting replays");
        break;
      end
    end
    if (replay_grants - replays_before < 4) fail("replays not granted");
    count_grants = 0;
    drain_and_check("replay first", 20000);
  endtask

  task automatic test_same_line_order();
    key_t key_a;
    key_t key_b;
    int   entry_a;
    int   entry_b;
    start_test("same line across partitions");
    // partition 1 has the backlog, agent 0 joins it, and the last agent is alone in partition 2
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'(1);
    agent_part[AGENTS-1] = PART_W'(2);
    part_weight[1] = WEIGHT_W'(1);
    part_weight[2] = WEIGHT_W'(15);
    repeat (REQUESTERS + 40) @(negedge clk);
    hold_force = 1;
    // a backlog of at least 40 in partition 1
    for (int a = 1; a < AGENTS - 1; a++) begin
      for (int k = 0; k < (40 + AGENTS - 3) / (AGENTS - 2); k++)
      add_agent_job(a, random_line(0), REQ_READ_SHARED);
    end
    for (int c = 0; c < 2000 && u_buffer.queue_count_q[1] < 40; c++) @(negedge clk);
    if (u_buffer.queue_count_q[1] < 40) fail("partition 1 backlog did not reach 40");
    @(negedge clk);
    mesh_enable = 0;
    // ReadUnique L from agent 0 (partition 1), then the last agent (partition 2) a cycle later
    begin
      rb_req_flit_t flit;
      flit = '0;
      flit.opcode = REQ_READ_UNIQUE;
      flit.src = AGENT_W'(0);
      flit.txn_id = TXN_W'(200);
      flit.addr = pa_of(LINE_W'(38'h2a5a5), SLICE);
      flit.shared_credit = (res_cred[0] == 0);
      if (flit.shared_credit) sh_cred[0]--;
      else res_cred[0]--;
      key_a = key_of(1'b0, flit.src, flit.txn_id);
      expect_arrival(key_a, line_of(flit.addr), flit.opcode, '0);
      inject_q.push_back(flit);
      @(negedge clk);
      flit.src = AGENT_W'(AGENTS - 1);
      flit.txn_id = TXN_W'(201);
      flit.shared_credit = 1'b0;
      res_cred[AGENTS-1]--;
      key_b = key_of(1'b0, flit.src, flit.txn_id);
      expect_arrival(key_b, line_of(flit.addr), flit.opcode, '0);
      inject_q.push_back(flit);
    end
    order_watch_key = key_b;
    repeat (12) @(negedge clk);
    if (!key_entry.exists(key_a) || !key_entry.exists(key_b)) begin
      fail("same-line requests were not allocated");
    end else begin
      entry_a = key_entry[key_a];
      entry_b = key_entry[key_b];
      if (!u_buffer.cam_valid_q[entry_a]) fail("the older request is not a queued head");
      if (u_buffer.cam_valid_q[entry_b]) fail("the younger request became a head of its own");
      if (u_buffer.next_q[entry_a] != ENTRY_W'(entry_b) ||
          u_buffer.chain_tail_q[entry_a] != ENTRY_W'(entry_b)) begin
        fail("the younger request is not chained behind the older one");
      end
      if (u_buffer.queue_count_q[2] != 0) fail("partition 2 has a queued request");
    end
    mesh_enable = 1;
    hold_force  = 0;
    for (int c = 0; c < 5000 && (key_queued.exists(key_a) || key_queued.exists(key_b)); c++) begin
      @(negedge clk);
    end
    if (key_queued.exists(key_a) || key_queued.exists(key_b)) fail("same-line requests not served");
    if (last_owned_seq[LINE_W'(38'h2a5a5)] != key_seq[key_b])
      fail("the younger request was not last");
    order_watch_key = -1;
    drain_and_check("same line", 20000);
  endtask

  task automatic test_commit_race();
    // arrivals for a line whose head commits around the CAM compare
    start_test("arrivals racing the commit of their head");
    life_min = 2;
    life_max = 12;
    hold_pct = 20;
    for (int c = 0; c < 3000; c++) begin
      @(negedge clk);
      if ($urandom_range(99) < 60) begin
        int a = $urandom_range(AGENTS - 1);
        if (backlog[a].size() < 6) add_agent_job(a, LINE_W'($urandom_range(3)), REQ_READ_UNIQUE);
      end
    end
    drain_and_check("commit race", 20000);
    // short lists, so that a replayed head is often its list's tail
    life_min = 1;
    life_max = 4;
    hold_pct = 0;
    for (int c = 0; c < 6000; c++) begin
      @(negedge clk);
      if ($urandom_range(99) < 8) begin
        int a = $urandom_range(AGENTS - 1);
        if (backlog[a].size() < 2) add_agent_job(a, LINE_W'(7), REQ_READ_UNIQUE);
      end
    end
    drain_and_check("commit race, short lists", 20000);
    $display("commit race: %0d same-cycle commits, %0d stale matches, %0d back-to-back arrivals",
             bypass_hits, masked_hits, prev_hits);
    $display("commit race: %0d replays of a tail linked a cycle before", link_forwards);
    if (bypass_hits == 0 || masked_hits == 0 || prev_hits == 0 || link_forwards == 0)
      fail("commit race cases not reached");
  endtask

  task automatic test_overflow();
    rb_req_flit_t flit;
    start_test("credit overflow");
    hold_force  = 1;
    mesh_enable = 0;
    // five reserved requests from agent 3, which holds four credits
    for (int k = 0; k < 5; k++) begin
      key_t key;
      flit = '0;
      flit.opcode = REQ_READ_SHARED;
      flit.src = AGENT_W'(3);
      flit.txn_id = TXN_W'(k);
      flit.addr = pa_of(LINE_W'(1000 + k), SLICE);
      key = key_of(1'b0, flit.src, flit.txn_id);
      if (k < 4) begin
        res_cred[3]--;
        expect_arrival(key, line_of(flit.addr), flit.opcode, '0);
      end else begin
        expect_err[err_key(ERR_CREDIT, 28'd3)] += 1;
      end
      inject_q.push_back(flit);
    end
    // a shared request from an agent with no shared credit
    flit.src = AGENT_W'(4);
    flit.txn_id = TXN_W'(9);
    flit.shared_credit = 1'b1;
    expect_err[err_key(ERR_CREDIT, 28'd4)] += 1;
    inject_q.push_back(flit);
    // a credit return larger than what the agent holds
    flit = '0;
    flit.opcode = REQ_CREDIT_RETURN;
    flit.src = AGENT_W'(5);
    flit.count = COUNT_W'(3);
    expect_err[err_key(ERR_CREDIT, 28'd5)] += 1;
    inject_q.push_back(flit);
    repeat (REQUESTERS + 40) @(negedge clk);
    if (arrival_count_since_reset() != 4) fail("overflowed request took an entry");
    if (u_ingress.reserved_used_q[3] != RESERVED_CREDITS) fail("agent 3 reserved count wrong");
    if (u_ingress.u_charges.pool_used_q != 0) fail("pool charged by a dropped request");
    hold_force  = 0;
    mesh_enable = 1;
    drain_and_check("overflow", 20000);
  endtask

  // REQ FLITS PAST THE LINK CREDIT
  // A flit sent while the mesh holds no REQ link credit is dropped and logged
  // with channel bit 0, whether or not the buffer has room, and the home
  // returns exactly its 16 credits.
  localparam logic [27:0] LINK_INFO_REQ = 28'd1;

  function automatic rb_req_flit_t read_flit(int a, int txn, logic [LINE_W-1:0] line,
                                             logic [SLICE_W-1:0] slice);
    rb_req_flit_t flit;
    flit = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.src = AGENT_W'(a);
    flit.txn_id = TXN_W'(txn);
    flit.addr = pa_of(line, slice);
    return flit;
  endfunction

  task automatic send_uncredited(rb_req_flit_t flit);
    uncredited_q.push_back(flit);
    expect_err[err_key(ERR_LINK_CREDIT, LINK_INFO_REQ)] += 1;
  endtask

  task automatic test_link_credit_overflow();
    int sender = 0;
    int quiet = 0;
    int cycles = 0;
    int last = AGENTS - 1;
    $display("---- REQ flits past the link credit");
    set_defaults();
    default_registers();
    mesh_enable = 0;
    apply_reset(5);
    arrivals_at_start = arrival_count;
    owned_count = 0;
    replay_grants = 0;

    // During the sweep, from an agent with no credit of either kind
    repeat (SWEEP_CYCLES - 8) @(negedge clk);
    send_uncredited(read_flit(3, 70, LINE_W'(3000), SLICE));
    repeat (8) @(negedge clk);

    // In the first cycles after the sweep, while all 16 credits are owed
    sweep_done = 1'b1;
    send_uncredited(read_flit(3, 71, LINE_W'(3001), SLICE));
    repeat (100) @(negedge clk);
    if (link_cred != LINK_CREDITS) begin
      fail($sformatf("%0d REQ link credits after the sweep, not %0d", link_cred, LINK_CREDITS));
    end
    if (arrival_count_since_reset() != 0) fail("a flit past its link credit took an entry");
    for (int a = 0; a < AGENTS; a++) begin
      if (res_cred[a] != RESERVED_CREDITS)
        fail($sformatf("agent %0d has %0d reserved credits after the sweep", a, res_cred[a]));
    end

    // With the RSP out channel held, refused requests fill the error queue and
    // then the link buffer, until the mesh has spent every credit.
    rsp_ready_pct = 0;
    while (quiet < 8 && cycles < 400 && sender < last) begin
      @(negedge clk);
      cycles++;
      while (sender < last && res_cred[sender] == 0) sender++;
      if (sender == last) break;
      if (link_cred > 0 && inject_q.size() == 0) begin
        rb_req_flit_t flit;
        flit = read_flit(sender, 80 + res_cred[sender], LINE_W'(3100), SLICE + 4'd1);
        res_cred[sender]--;
        expect_err[err_key(ERR_WRONG_SLICE, 28'(sender))] += 1;
        expect_err_comp[key_of(1'b0, flit.src, flit.txn_id)] = 1;
        inject_q.push_back(flit);
        quiet = 0;
      end else if (link_cred == 0 && inject_q.size() == 0) begin
        quiet++;
      end
    end
    if (quiet < 8) fail("the mesh kept REQ link credits while the ingress was stopped");
    if (sender == last) fail("the agents ran out of credits before the link buffer filled");

    // Into the full buffer, then into the first free place while its credit is
    // still owed, from an agent that holds a reserved credit
    send_uncredited(read_flit(last, 90, LINE_W'(3200), SLICE));
    repeat (8) @(negedge clk);
    rsp_ready_pct = 100;
    cycles = 0;
    while (!u_ingress.link_pop && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    if (!u_ingress.link_pop) fail("the link buffer did not drain after the RSP out channel opened");
    if (link_cred != 0) fail("the mesh got a REQ link credit back before it was due");

    // Two in a row while the buffered requests log their own errors, so that
    // each link-credit error meets a busy flit error
    send_uncredited(read_flit(last, 91, LINE_W'(3201), SLICE));
    send_uncredited(read_flit(last, 92, LINE_W'(3202), SLICE));
    drain_and_check("REQ flits past the link credit", 20000);
    if (arrival_count_since_reset() != 0) fail("a flit past its link credit took an entry");
  endtask

  task automatic test_wrong_slice();
    rb_req_flit_t flit;
    start_test("wrong slice");
    mesh_enable = 0;
    for (int k = 0; k < 6; k++) begin
      flit = '0;
      flit.opcode = REQ_READ_UNIQUE;
      flit.src = AGENT_W'(k);
      flit.txn_id = TXN_W'(50 + k);
      flit.addr = pa_of(LINE_W'(77), SLICE + 4'd3);
      flit.shared_credit = 1'b0;
      res_cred[k]--;
      expect_err[err_key(ERR_WRONG_SLICE, 28'(k))] += 1;
      expect_err_comp[key_of(1'b0, flit.src, flit.txn_id)] = 1;
      inject_q.push_back(flit);
    end
    // an opcode that only the I/O ports use
    flit.opcode = REQ_READ_ONCE;
    flit.src = AGENT_W'(7);
    flit.txn_id = TXN_W'(60);
    flit.addr = pa_of(LINE_W'(78), SLICE);
    res_cred[7]--;
    expect_err[err_key(ERR_UNEXPECTED, unexpected_req_info(7))] += 1;
    expect_err_comp[key_of(1'b0, flit.src, flit.txn_id)] = 1;
    inject_q.push_back(flit);
    repeat (60) @(negedge clk);
    if (arrival_count_since_reset() != 0) fail("a misaddressed request took an entry");
    mesh_enable = 1;
    // then ordinary traffic with a few misaddressed requests mixed in
    wrong_slice_enable = 1;
    wrong_slice_pct = 10;
    rsp_ready_pct = 60;
    random_traffic(2000, 16, 8, 0);
    drain_and_check("wrong slice", 20000);
  endtask

  // One REQ flit on a reserved credit, with the outcome the interface gives for
  // it: refused for a wrong slice first, then for a target beyond the agents.
  task automatic send_checked(rb_req_op_e op, int a, int txn, logic [LINE_W-1:0] line,
                              logic [SLICE_W-1:0] slice, logic [STASH_TGT_W-1:0] fields);
    rb_req_flit_t flit;
    key_t key;
    flit = '0;
    flit.opcode = op;
    flit.src = AGENT_W'(a);
    flit.txn_id = TXN_W'(txn);
    flit.addr = pa_of(line, slice);
    {flit.atomic_op, flit.atomic_size, flit.count} = fields;
    key = key_of(1'b0, flit.src, flit.txn_id);
    if (res_cred[a] == 0) fail($sformatf("agent %0d has no reserved credit for a stash case", a));
    res_cred[a]--;
    if (op == REQ_CREDIT_RETURN || (op > REQ_ATOMIC && !is_stash_once(op))) begin
      expect_err[err_key(ERR_UNEXPECTED, unexpected_req_info(a))] += 1;
      expect_err_comp[key] = 1;
    end else if (slice != SLICE) begin
      expect_err[err_key(ERR_WRONG_SLICE, 28'(a))] += 1;
      expect_err_comp[key] = 1;
    end else if (is_stash_once(op) && int'(fields) >= AGENTS) begin
      expect_err[err_key(ERR_BAD_STASH, bad_stash_info(a, flit.txn_id, fields))] += 1;
      expect_err_comp[key] = 1;
    end else begin
      expect_arrival(key, line, op, is_stash_once(op) ? AGENT_W'(fields) : '0);
    end
    inject_q.push_back(flit);
  endtask

  task automatic wait_for_credits();
    int c = 0;
    while (c < 400) begin
      automatic bit all = 1;
      for (int a = 0; a < AGENTS; a++) all &= (res_cred[a] == RESERVED_CREDITS);
      if (all && inject_q.size() == 0 && key_sent.size() == 0 && expect_err_comp.size() == 0) break;
      @(negedge clk);
      c++;
    end
    if (c == 400) fail("reserved credits did not come back");
  endtask

  task automatic test_stash();
    localparam int TARGETS = 1 << STASH_TGT_W;
    int bad_targets[4] = '{AGENTS, AGENTS + 1, TARGETS / 2, TARGETS - 1};
    int directed;
    rb_req_flit_t flit;
    start_test("stash requests at the ingress");
    mesh_enable = 0;

    // stash_tgt is REQ bits [8:0], over atomic_op, atomic_size and count
    begin
      logic [$bits(rb_req_flit_t)-1:0] bits;
      bits = ($bits(rb_req_flit_t))'(9'h1A5);
      if (req_stash_tgt(rb_req_flit_t'(bits)) != 9'h1A5) fail("stash_tgt is not REQ bits [8:0]");
    end

    // targets of the build, the requester itself and the last agent included
    for (int a = 0; a < AGENTS; a++) begin
      send_checked(REQ_STASH_ONCE_SHARED, a, 10, LINE_W'(300 + a), SLICE,
                   STASH_TGT_W'((a + 1) % AGENTS));
      send_checked(REQ_STASH_ONCE_UNIQUE, a, 11, LINE_W'(300 + a), SLICE,
                   STASH_TGT_W'((a * 7 + 3) % AGENTS));
      send_checked(REQ_STASH_ONCE_SHARED, a, 12, LINE_W'(400 + a), SLICE, STASH_TGT_W'(a));
      send_checked(REQ_STASH_ONCE_UNIQUE, a, 13, LINE_W'(400 + a), SLICE, STASH_TGT_W'(AGENTS - 1));
    end
    wait_for_credits();
    directed = stash_arrivals;
    if (directed != 4 * AGENTS) fail($sformatf("%0d of %0d stashes arrived", directed, 4 * AGENTS));

    // targets beyond the build, refused with their credit back and no entry
    for (int k = 0; k < 4; k++) begin
      for (int a = 0; a < AGENTS; a++) begin
        send_checked((a % 2 == 0) ? REQ_STASH_ONCE_SHARED : REQ_STASH_ONCE_UNIQUE, a, 20 + k,
                     LINE_W'(500 + a), SLICE, STASH_TGT_W'(bad_targets[k]));
      end
    end
    wait_for_credits();
    if (stash_arrivals != directed) fail("a stash with a target beyond the agents took an entry");

    // check order: a wrong slice hides a bad target, and a missing credit hides both
    send_checked(REQ_STASH_ONCE_UNIQUE, 0, 30, LINE_W'(600), SLICE + 4'd1,
                 STASH_TGT_W'(TARGETS - 1));
    send_checked(REQ_STASH_ONCE_SHARED, 1, 31, LINE_W'(601), SLICE + 4'd2, STASH_TGT_W'(0));
    flit = '0;
    flit.opcode = REQ_STASH_ONCE_SHARED;
    flit.src = AGENT_W'(2);
    flit.txn_id = TXN_W'(32);
    flit.addr = pa_of(LINE_W'(602), SLICE);
    flit.shared_credit = 1'b1;
    {flit.atomic_op, flit.atomic_size, flit.count} = STASH_TGT_W'(TARGETS - 1);
    expect_err[err_key(ERR_CREDIT, 28'd2)] += 1;
    inject_q.push_back(flit);

    // the same bits in other requests are not a target
    send_checked(REQ_READ_UNIQUE, 3, 33, LINE_W'(603), SLICE, STASH_TGT_W'(TARGETS - 1));
    send_checked(REQ_ATOMIC, 3, 34, LINE_W'(604), SLICE, {AOP_CAS, 2'd3, 4'd0});

    // the write stashes and the unused codes stay refused on the mesh
    send_checked(REQ_WRITE_UNIQUE_FULL_STASH, 4 % AGENTS, 35, LINE_W'(605), SLICE, STASH_TGT_W'(1));
    send_checked(REQ_WRITE_UNIQUE_PTL_STASH, 5 % AGENTS, 36, LINE_W'(606), SLICE, STASH_TGT_W'(1));
    send_checked(rb_req_op_e'(4'd15), 6 % AGENTS, 37, LINE_W'(607), SLICE, STASH_TGT_W'(1));
    send_checked(rb_req_op_e'(4'd7), 7 % AGENTS, 38, LINE_W'(608), SLICE, STASH_TGT_W'(1));

    // write stashes of the I/O ports pass with their target
    for (int i = 0; i < IO_PORTS; i++) begin
      rb_req_t req;
      req           = '0;
      req.op        = (i % 2 == 0) ? REQ_WRITE_UNIQUE_FULL_STASH : REQ_WRITE_UNIQUE_PTL_STASH;
      req.io        = 1'b1;
      req.src       = AGENT_W'(i);
      req.txn_id    = TXN_W'(io_txn[i]);
      req.line      = LINE_W'(700 + i);
      req.stash_tgt = AGENT_W'(AGENTS - 1 - i);
      io_txn[i]     = (io_txn[i] + 1) % 256;
      io_backlog[i].push_back(req);
    end
    wait_for_credits();
    repeat (40) @(negedge clk);
    if (stash_arrivals != directed + IO_PORTS) fail("write stashes of the I/O ports lost");

    // random traffic with stashes mixed in
    mesh_enable = 1;
    rsp_ready_pct = 70;
    hold_pct = 10;
    park_pct = 5;
    for (int c = 0; c < 2000; c++) begin
      if (c % 4 == 0) begin
        automatic int a = $urandom_range(AGENTS - 1);
        automatic
        int
        target = ($urandom_range(
            99
        ) < 85) ? $urandom_range(
            AGENTS - 1
        ) : $urandom_range(
            TARGETS - 1, AGENTS
        );
        if (backlog[a].size() < 8) begin
          add_stash_job(a, random_line(16), ($urandom_range(1
                        ) != 0) ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, target);
        end
      end
      random_traffic(1, 16, 8, 0);
    end
    drain_and_check("stash", 20000);
    $display("stash: %0d stashes arrived, %0d stash records read at F1", stash_arrivals,
             stash_payloads);
    if (stash_arrivals != stash_expected)
      fail($sformatf("%0d stashes arrived, %0d expected", stash_arrivals, stash_expected));
    if (stash_payloads < stash_arrivals) fail("stash records missing at F1");
  endtask

  task automatic test_reset_mid_traffic();
    start_test("reset in mid-traffic");
    hold_pct = 10;
    park_pct = 5;
    random_traffic(1500, 32, 16, 1);
    // reset lands between clock edges while everything is busy
    apply_reset(3);
    default_registers();
    // I/O port 0 and agent 0 are waiting when the sweep ends
    add_io_job(0, LINE_W'(4242));
    add_agent_job(0, LINE_W'(4243), REQ_READ_SHARED);
    repeat (SWEEP_CYCLES) begin
      @(negedge clk);
      if (io_ready != '0) fail("I/O request accepted before the sweep ended");
      if (rsp_valid || req_lcrd) fail("credits before the sweep ended");
    end
    sweep_done = 1'b1;
    arrivals_at_start = arrival_count;
    begin
      int c = 0;
      while (arrival_count_since_reset() < 2 && c < 20) begin
        @(negedge clk);
        c++;
      end
      $display("reset: first two requests arrived %0d cycles after the sweep ended", c);
      if (c > 8) fail("requests waiting at the end of the sweep were not taken at once");
    end
    random_traffic(1500, 32, 16, 1);
    drain_and_check("reset", 20000);
  endtask

  // The sweep after reset holds the pipeline throughout, and here the hold
  // lasts until requests have queued behind it. No skip has been asked for
  // since the reset, so the first cycle without a hold must grant.
  task automatic test_hold_from_reset();
    int waited = 0;
    int granted_before;
    start_test("requests behind the hold of the sweep");
    hold_force = 1;
    apply_reset(3);
    default_registers();
    for (int a = 0; a < 4; a++) add_agent_job(a, random_line(0), REQ_READ_SHARED);
    finish_sweep();
    arrivals_at_start = arrival_count;
    while (queue_nonempty == '0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (queue_nonempty == '0) fail("no request queued behind the hold after reset");
    repeat (4) @(negedge clk);
    granted_before = new_grants;
    count_grants   = 1;
    hold_force     = 0;
    @(negedge clk);
    @(negedge clk);
    if (hold || new_grants == granted_before) begin
      fail("no grant in the first cycle without a hold after reset");
    end
    count_grants = 0;
    drain_and_check("hold from reset", 20000);
  endtask

  task automatic test_caps_and_remap();
    int moved;
    int before_from;
    int before_to;
    start_test("partition caps and a remap with unused credits");
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'((a < AGENTS / 4) ? 1 : 0);
    part_cap[1] = CAP_W'(6);
    repeat (REQUESTERS + 40) @(negedge clk);
    for (int p = 0; p < PARTITIONS; p++) cap_max_seen[p] = 0;
    cap_check = 1;
    hold_pct  = 30;
    for (int c = 0; c < 2000; c++) begin
      @(negedge clk);
      for (int a = 0; a < AGENTS / 4; a++) begin
        while (backlog[a].size() < 30) add_agent_job(a, random_line(0), REQ_READ_SHARED);
      end
    end
    for (int a = 0; a < AGENTS / 4; a++) backlog[a].delete();
    $display("caps: partition 1 reached %0d of its cap of 6", cap_max_seen[1]);
    if (cap_max_seen[1] < 5) fail("partition 1 never came near its cap");
    repeat (300) @(negedge clk);

    // the last agent builds up unused shared credits, then moves from partition 4 to 6
    agent_part[AGENTS-1] = PART_W'(4);
    repeat (20) @(negedge clk);
    for (int k = 0; k < 12; k++) add_agent_job(AGENTS - 1, random_line(0), REQ_READ_SHARED);
    for (int c = 0; c < 200 && backlog[AGENTS-1].size() > 6; c++) @(negedge clk);
    agent_stall[AGENTS-1] = 1;
    repeat (60) @(negedge clk);
    moved = u_ingress.unused_q[AGENTS-1];
    before_from = u_ingress.u_charges.charge_q[4];
    before_to = u_ingress.u_charges.charge_q[6];
    $display("remap: the last agent holds %0d unused shared credits", moved);
    if (moved < 5) fail("the last agent did not build up shared credits");
    agent_part[AGENTS-1] = PART_W'(6);
    repeat (3) @(negedge clk);
    if (int'(u_ingress.u_charges.charge_q[4]) != before_from - moved ||
        int'(u_ingress.u_charges.charge_q[6]) != before_to + moved) begin
      fail($sformatf(
           "remap moved %0d->%0d and %0d->%0d, expected %0d credits",
           before_from,
           u_ingress.u_charges.charge_q[4],
           before_to,
           u_ingress.u_charges.charge_q[6],
           moved
           ));
    end
    agent_stall[AGENTS-1] = 0;
    cap_check = 0;
    drain_and_check("caps", 20000);
  endtask

  task automatic test_tracker_pressure();
    start_test("few trackers");
    tracker_limit = 6;
    life_min = 10;
    life_max = 60;
    park_pct = 10;
    gift_pct = 50;
    victim_pct = 5;
    victim_lines = 16;
    move_link_pct = 50;
    random_traffic(2500, 16, 10, 0);
    drain_and_check("few trackers", 40000);
    $display("few trackers: %0d hand-over commits, %0d victims, %0d list moves, %0d lists carried",
             gift_commits, victim_commits, list_moves, lists_moved);
    if (gift_commits == 0 || lists_moved == 0) fail("few trackers: no pending list moved");
  endtask

  // LIST MOVE HELPERS
  task automatic wait_for_owner(logic [LINE_W-1:0] line, output int owner);
    owner = -1;
    for (int c = 0; c < 400 && owner < 0; c++) begin
      @(negedge clk);
      owner = find_owner(line);
    end
    if (owner < 0) fail($sformatf("line %0h never got an owner", line));
  endtask

  function automatic int bi_of_line(logic [LINE_W-1:0] line);
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (bstate[b] == B_BUSY && bline[b] == line) return b;
    end
    return -1;
  endfunction

  task automatic send_requests(int first, int count, logic [LINE_W-1:0] line);
    for (int k = first; k < first + count; k++) add_agent_job(k % AGENTS, line, REQ_READ_UNIQUE);
  endtask

  // Long-lived owners are ended so that the drain can finish.
  task automatic end_long_lives();
    life_min = 2;
    life_max = 6;
    for (int t = 0; t < TRACKERS; t++) begin
      if (tstate[t] inside {T_BUSY, T_PARKED}) tdone[t] = now;
    end
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (bstate[b] == B_BUSY) bdone[b] = now;
    end
  endtask

  task automatic check_watched(string name, int expected);
    if (watch_served.size() != expected) begin
      fail($sformatf(
           "%s: %0d requests of the line served, expected %0d", name, watch_served.size(), expected
           ));
    end
    for (int k = 1; k < watch_served.size(); k++) begin
      if (watch_served[k] <= watch_served[k-1])
        fail($sformatf("%s: line served out of order", name));
    end
  endtask

  task automatic test_handover_move();
    localparam logic [LINE_W-1:0] LineA = LINE_W'(500);
    localparam logic [LINE_W-1:0] LineB = LINE_W'(501);
    int giver;
    int parked;
    int bi;
    int bi_htid;
    start_test("pending list handed to a BI entry and moved back with a LINK");
    life_min = 100000;
    life_max = 100000;
    bi_life_min = 100000;
    bi_life_max = 100000;
    watch_enable = 1;
    watch_line = LineA;

    // owner of line A, a tracker parked on line B, five waiters on line A
    add_agent_job(0, LineA, REQ_READ_UNIQUE);
    wait_for_owner(LineA, giver);
    park_next = 1;
    add_agent_job(1 % AGENTS, LineB, REQ_READ_UNIQUE);
    wait_for_owner(LineB, parked);
    if (giver < 0 || parked < 0) return;
    if (tstate[parked] != T_PARKED) fail("the line B request did not park");
    send_requests(2, 5, LineA);
    repeat (REQUESTERS + 40) @(negedge clk);
    if (!list_nonempty[giver]) fail("no pending list behind the owner of line A");

    // the owner finishes and keeps its way for the parked tracker
    gift_pct = 100;
    tdone[giver] = now;
    for (int c = 0; c < 20 && tstate[giver] != T_GIVER; c++) @(negedge clk);
    gift_pct = 0;
    if (tstate[giver] != T_GIVER) fail("the owner of line A did not keep its way");
    send_requests(7, 2, LineA);
    repeat (REQUESTERS + 40) @(negedge clk);

    // the retry of the parked tracker carries the hand-over
    life_min = 2;
    life_max = 6;
    tdone[parked] = now;
    for (int c = 0; c < 400 && gift_commits == 0; c++) @(negedge clk);
    bi = bi_of_line(LineA);
    if (gift_commits != 1 || bi < 0) begin
      fail("no hand-over commit for line A");
      return;
    end
    bi_htid = TRACKERS + bi;
    repeat (3) @(negedge clk);
    if (list_nonempty[giver] || !list_nonempty[bi_htid]) begin
      fail($sformatf(
           "hand-over left the list at %0d (%0b) instead of BI entry %0d (%0b)",
           giver,
           list_nonempty[giver],
           bi_htid,
           list_nonempty[bi_htid]
           ));
    end

    // three more link behind the BI entry, which then waits for a fourth
    send_requests(9, 3, LineA);
    repeat (REQUESTERS + 40) @(negedge clk);
    move_wait = 1000;
    bwait_link[bi] = 1;
    bdone[bi] = now;
    repeat (20) @(negedge clk);
    if (bstate[bi] != B_BUSY) fail("the BI entry moved its list before the LINK came");
    send_requests(12, 1, LineA);
    for (int c = 0; c < 400 && bstate[bi] == B_BUSY; c++) @(negedge clk);
    repeat (3) @(negedge clk);
    if (list_moves != 1 || moves_with_link != 1) begin
      fail($sformatf(
           "%0d moves, %0d with a LINK to the source list, expected one each",
           list_moves,
           moves_with_link
           ));
    end
    if (moves_then_handoff != 1) fail("the new owner did not hand off in the cycle after the move");
    if (list_nonempty[bi_htid]) fail("the BI entry kept a list after the move");

    // newcomers link to the new owner while its list replays
    send_requests(13, 3, LineA);
    end_long_lives();
    drain_and_check("hand-over move", 20000);
    check_watched("hand-over move", 15);
  endtask

  task automatic test_victim_move();
    localparam logic [LINE_W-1:0] LineC = LINE_W'(600);
    localparam logic [LINE_W-1:0] LineD = LINE_W'(601);
    int bi;
    int bi_htid;
    int handover;
    start_test("pending list of an evicted line moved to its handover tracker");
    life_min = 100000;
    life_max = 100000;
    bi_life_min = 100000;
    bi_life_max = 100000;
    watch_enable = 1;
    watch_line = LineC;

    // a request to line D evicts line C into a BI entry
    victim_next = 1;
    victim_next_line = LineC;
    add_agent_job(0, LineD, REQ_READ_SHARED);
    for (int c = 0; c < 400 && victim_commits == 0; c++) @(negedge clk);
    bi = bi_of_line(LineC);
    if (victim_commits != 1 || bi < 0) begin
      fail("line C was not evicted");
      return;
    end
    bi_htid  = TRACKERS + bi;
    handover = bhand[bi];

    // six requests wait behind the BI entry
    send_requests(1, 6, LineC);
    repeat (REQUESTERS + 40) @(negedge clk);
    if (!list_nonempty[bi_htid] || list_nonempty[handover])
      fail("line C list is not at the BI entry");

    // the BI entry moves its list at once, then newcomers link to the new owner
    life_min  = 30;
    life_max  = 30;
    bdone[bi] = now;
    for (int c = 0; c < 20 && bstate[bi] == B_BUSY; c++) @(negedge clk);
    repeat (3) @(negedge clk);
    if (list_moves != 1) fail($sformatf("%0d list moves, expected one", list_moves));
    if (list_nonempty[bi_htid] || !list_nonempty[handover]) begin
      fail("the move did not take line C list to the handover tracker");
    end
    send_requests(7, 3, LineC);
    repeat (REQUESTERS + 40) @(negedge clk);
    end_long_lives();
    drain_and_check("victim move", 20000);
    check_watched("victim move", 9);
  endtask

  task automatic test_link_at_move();
    localparam logic [LINE_W-1:0] LineE = LINE_W'(700);
    localparam logic [LINE_W-1:0] LineF = LINE_W'(701);
    int bi;
    int bi_htid;
    int handover;
    start_test("request linking to the handover tracker in the cycle of the move");
    life_min = 100000;
    life_max = 100000;
    bi_life_min = 100000;
    bi_life_max = 100000;
    watch_enable = 1;
    watch_line = LineE;

    // a request to line F evicts line E into a BI entry
    victim_next = 1;
    victim_next_line = LineE;
    add_agent_job(0, LineF, REQ_READ_SHARED);
    for (int c = 0; c < 400 && victim_commits == 0; c++) @(negedge clk);
    bi = bi_of_line(LineE);
    if (victim_commits != 1 || bi < 0) begin
      fail("line E was not evicted");
      return;
    end
    bi_htid = TRACKERS + bi;
    handover = bhand[bi];
    bmove_ahead[bi] = 1;

    // six requests wait behind the BI entry, which is done but keeps its list
    send_requests(1, 6, LineE);
    repeat (REQUESTERS + 40) @(negedge clk);
    if (!list_nonempty[bi_htid] || list_nonempty[handover])
      fail("line E list is not at the BI entry");
    life_min  = 30;
    life_max  = 30;
    move_wait = 1000;
    bdone[bi] = now;
    repeat (20) @(negedge clk);
    if (bstate[bi] != B_BUSY) fail("the BI entry moved its list before a request came");

    // the seventh request links to the handover tracker in the cycle of the move
    send_requests(7, 1, LineE);
    for (int c = 0; c < 400 && bstate[bi] == B_BUSY; c++) @(negedge clk);
    repeat (3) @(negedge clk);
    if (list_moves != 1 || links_at_move != 1) begin
      fail($sformatf(
           "%0d moves, %0d with a LINK to the destination list, expected one each",
           list_moves,
           links_at_move
           ));
    end
    if (list_nonempty[bi_htid] || !list_nonempty[handover]) begin
      fail("the move did not take line E list to the handover tracker");
    end

    send_requests(8, 3, LineE);
    repeat (REQUESTERS + 40) @(negedge clk);
    end_long_lives();
    drain_and_check("link at move", 20000);
    check_watched("link at move", 10);
  endtask

  task automatic test_moves_ahead();
    start_test("random traffic with list moves ahead of the decision");
    hold_pct = 10;
    park_pct = 5;
    gift_pct = 30;
    victim_pct = 10;
    victim_lines = 16;
    move_link_pct = 30;
    move_ahead_pct = 50;
    random_traffic(4000, 16, 12, 0);
    drain_and_check("moves ahead", 20000);
    $display("moves ahead: %0d list moves, %0d with a LINK to the source, %0d to the destination",
             list_moves, moves_with_link, links_at_move);
    if (links_at_move == 0) fail("moves ahead: no LINK reached a list in the cycle it moved there");
  endtask

  // SCRUB HELPERS
  // A write is driven as the register block drives it: the new value and the
  // strobe appear together in the cycle the write takes effect.
  task automatic scrub_write_interval(int value);
    scrub_interval = SCRUB_INTERVAL_W'(value);
    scrub_interval_write = 1'b1;
    @(negedge clk);
    scrub_interval_write = 1'b0;
  endtask

  task automatic wait_scrub_issues(int count, int limit);
    int cycles = 0;
    while (scrub_issue_cycles.size() < count && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (scrub_issue_cycles.size() < count) begin
      fail($sformatf(
           "%0d of %0d scrubs issued in %0d cycles", scrub_issue_cycles.size(), count, limit));
    end
  endtask

  task automatic keep_backlogged(int cycles, int depth);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int a = 0; a < AGENTS; a++) begin
        while (backlog[a].size() < depth) add_agent_job(a, random_line(0), REQ_READ_SHARED);
      end
    end
  endtask

  function automatic void stop_backlog();
    for (int a = 0; a < AGENTS; a++) backlog[a].delete();
  endfunction

  // The n-th scrub of a run issues within n x E + min(E, 64) cycles of its
  // start, plus one cycle for every cycle a forced scrub was kept out.
  function automatic void check_issue_bound(string name, longint unsigned start, int period,
                                            int first, int count);
    int late = 0;
    for (int n = 1; n <= count && first + n - 1 < scrub_issue_cycles.size(); n++) begin
      longint unsigned bound = start + longint'(n * period) +
          longint'((period < SCRUB_FORCE_AGE) ? period : SCRUB_FORCE_AGE) +
          longint'(scrub_waits_at[first+n-1]);
      if (scrub_issue_cycles[first+n-1] > bound) begin
        if (late == 0) begin
          fail($sformatf(
               "%s: scrub %0d issued at cycle %0d, bound %0d",
               name,
               n,
               scrub_issue_cycles[first+n-1] - start,
               bound - start
               ));
        end
        late++;
      end
    end
  endfunction

  // SCRUB TESTS
  // With nothing else to issue a scrub issues in the cycle it is raised, so
  // the n-th scrub of a run issues E x n cycles after the start.
  task automatic scrub_idle_passes(int interval, int passes);
    longint unsigned start;
    int period = (interval < SCRUB_INTERVAL_MIN) ? SCRUB_INTERVAL_MIN : interval;
    int exact = 0;
    scrub_clear_log();
    scrub_write_interval(interval);
    start = now;
    scrub_enable = 1'b1;
    wait_scrub_issues(passes * FILTER_SETS, passes * FILTER_SETS * period + 100);
    for (int n = 1; n <= scrub_issue_cycles.size(); n++) begin
      if (scrub_issue_cycles[n-1] == start + longint'(n * period)) exact++;
      else if (exact == n - 1) begin
        fail($sformatf(
             "idle E=%0d: scrub %0d issued at cycle %0d, expected %0d",
             period,
             n,
             scrub_issue_cycles[n-1] - start,
             n * period
             ));
      end
    end
    for (int k = 1; k <= scrub_wrap_cycles.size(); k++) begin
      $display("scrub idle E=%0d: pass %0d ended %0d cycles after the start, bound %0d", period, k,
               scrub_wrap_cycles[k-1] - start, k * FILTER_SETS * period + 64);
      if (scrub_wrap_cycles[k-1] - start > longint'(k * FILTER_SETS * period + 64)) begin
        fail($sformatf("idle E=%0d: pass %0d took too long", period, k));
      end
    end
    if (scrub_wrap_cycles.size() != passes)
      fail($sformatf("idle: %0d wraps", scrub_wrap_cycles.size()));
    if (scrub_free_slots != scrub_issue_cycles.size()) fail("idle: a scrub was not in a free slot");
    if (scrub_lost != 0) fail("idle: a raise was lost");
  endtask

  task automatic test_scrub_idle_and_reset();
    start_test("scrub passes on an idle slice, then a reset in mid-pass");
    skip_pct = 0;
    scrub_idle_passes(0, 2);
    if (scrub_passes != 2 || scrub_set != '0) fail("scrubber not at set 0 after two passes");
    scrub_enable = 1'b0;
    scrub_idle_passes(100, 1);
    if (scrub_passes != 3) fail($sformatf("%0d passes, expected 3", scrub_passes));

    // reset in mid-pass under traffic, with the enable written in the first
    // cycle after the reset
    scrub_write_interval(16);
    skip_pct = 20;
    hold_pct = 10;
    random_traffic(600, 32, 16, 0);
    if (scrub_set == '0) fail("no scrub issued before the reset");
    apply_reset(3);
    if (scrub_set != '0 || scrub_passes != '0 || scrub_owed || scrub_forced) begin
      fail("scrubber not at its reset values in reset");
    end
    default_registers();
    scrub_enable = 1'b1;
    scrub_clear_log();
    repeat (SWEEP_CYCLES) begin
      @(negedge clk);
      if (scrub_issue_cycles.size() != 0) fail("scrub issued before the sweep ended");
    end
    sweep_done = 1'b1;
    begin
      longint unsigned start = now;
      hold_pct = 0;
      skip_pct = 0;
      wait_scrub_issues(2, 3 * int'(SCRUB_INTERVAL_RESET));
      if (scrub_issue_cycles.size() > 0 &&
          scrub_issue_cycles[0] != start + longint'(SCRUB_INTERVAL_RESET)) begin
        fail($sformatf(
             "first scrub after reset at cycle %0d, expected %0d",
             scrub_issue_cycles[0] - start,
             SCRUB_INTERVAL_RESET
             ));
      end
      if (scrub_passes != '0 || scrub_set != SET_W'(2))
        fail("first scrubs after reset not sets 0 and 1");
    end
    scrub_enable = 1'b0;
    drain_and_check("scrub idle and reset", 20000);
  endtask

  // A stream that fills every slot. The queues are filled behind a hold first
  // and kept backlogged, so a scrub goes in only once forced.
  task automatic test_scrub_saturated();
    longint unsigned start;
    int issues;
    int window;
    start_test("scrub pass under a saturated stream");
    walk_enable = 0;
    life_min = 1;
    life_max = 3;
    hold_force = 1;
    keep_backlogged(200, 16);
    hold_force = 0;
    keep_backlogged(20, 16);
    scrub_clear_log();
    scrub_write_interval(16);
    start = now;
    scrub_enable = 1'b1;
    count_grants = 1;
    new_grants = 0;
    while (scrub_wrap_cycles.size() == 0 && now < start + longint'(FILTER_SETS * 16 + 2000)) begin
      keep_backlogged(1, 16);
    end
    count_grants = 0;
    window = int'(now - start);
    issues = scrub_issue_cycles.size();
    check_issue_bound("saturated", start, 16, 0, issues);
    if (scrub_wrap_cycles.size() == 0) begin
      fail("saturated: no pass ended");
    end else begin
      $display("scrub saturated E=16: pass ended %0d cycles after the start, bound %0d + %0d waits",
               scrub_wrap_cycles[0] - start, FILTER_SETS * 16 + 64, scrub_waits_at[FILTER_SETS-1]);
      if (scrub_wrap_cycles[0] - start >
          longint'(FILTER_SETS * 16 + 64 + scrub_waits_at[FILTER_SETS-1])) begin
        fail("saturated: the pass took too long");
      end
    end
    $display("scrub saturated: %0d scrubs, %0d forced ahead of new requests, %0d in free slots",
             issues, scrub_forced_ahead, scrub_free_slots);
    $display("scrub saturated: %0d new grants in %0d cycles, %0d skip and %0d hold waits",
             new_grants, window, scrub_skip_waits, scrub_hold_waits);
    if (scrub_forced_ahead * 2 < issues) fail("saturated: most scrubs were not forced ahead");
    if (issues > (window + 15) / 16 + 2)
      fail("saturated: scrubs took more than their share of slots");
    if (scrub_lost != 0) fail($sformatf("saturated: %0d raises lost", scrub_lost));
    scrub_enable = 1'b0;
    stop_backlog();
    walk_enable = 1;
    drain_and_check("scrub saturated", 20000);
  endtask

  // Random traffic with every other source of an empty or taken slot, at the
  // shortest interval.
  task automatic test_scrub_random();
    longint unsigned start;
    start_test("scrubs in random traffic with holds, skips, replays and parking");
    hold_pct = 10;
    park_pct = 5;
    skip_pct = 50;
    gift_pct = 30;
    victim_pct = 5;
    victim_lines = 48;
    scrub_clear_log();
    scrub_write_interval(16);
    start = now;
    scrub_enable = 1'b1;
    random_traffic(6000, 24, 24, 1);
    check_issue_bound("random", start, 16, 0, scrub_issue_cycles.size());
    $display(
        "scrub random: %0d scrubs, %0d forced ahead, %0d free, waits: %0d hold %0d skip %0d replay",
        scrub_issue_cycles.size(), scrub_forced_ahead, scrub_free_slots, scrub_hold_waits,
        scrub_skip_waits, scrub_replay_waits);
    if (scrub_forced_ahead == 0 || scrub_free_slots == 0) fail("random: a scrub slot rule unused");
    scrub_enable = 1'b0;
    drain_and_check("scrub random", 20000);
    if (scrub_commits != scrub_issue_cycles.size()) begin
      fail($sformatf(
           "random: %0d scrubs issued, %0d passed F4", scrub_issue_cycles.size(), scrub_commits));
    end
  endtask

  // Replays queue behind a hold while scrubs become forced. Every replay is
  // granted before the scrub.
  task automatic test_scrub_behind_replays();
    int replays_before;
    start_test("forced scrubs behind replays");
    skip_pct = 0;
    life_min = 200;
    life_max = 200;
    for (int k = 0; k < 4; k++) add_agent_job(k, LINE_W'(300 + k), REQ_READ_UNIQUE);
    repeat (30) @(negedge clk);
    for (int k = 4; k < ((AGENTS < 12) ? AGENTS : 12); k++) begin
      add_agent_job(k, LINE_W'(300 + (k % 4)), REQ_READ_UNIQUE);
    end
    repeat (REQUESTERS + 40) @(negedge clk);
    hold_force = 1;
    scrub_clear_log();
    scrub_write_interval(16);
    scrub_enable = 1'b1;
    for (int k = 0; k < AGENTS; k++) add_agent_job(k, random_line(0), REQ_READ_SHARED);
    life_min = 2;
    life_max = 2;
    for (int h = 0; h < TRACKERS; h++) begin
      if (tstate[h] == T_BUSY) tdone[h] = now;
    end
    wait_until_replays(4);
    repeat (40) @(negedge clk);
    if (!scrub_owed || !scrub_forced) fail("no forced scrub behind the hold");
    if (scrub_issue_cycles.size() != 0) fail("scrub issued during the hold");
    replays_before = replay_grants;
    hold_force = 0;
    while (scrub_issue_cycles.size() == 0 && replay_grants - replays_before < 100) @(negedge clk);
    if (replay_grants - replays_before < 4) begin
      fail($sformatf(
           "a forced scrub issued after only %0d of 4 replays", replay_grants - replays_before));
    end
    if (scrub_replay_waits == 0) fail("the forced scrub never waited behind a replay");
    wait_scrub_issues(2, 100);
    scrub_enable = 1'b0;
    drain_and_check("scrub behind replays", 20000);
  endtask

  // A skip request in a cycle with a forced scrub owed leaves the slot empty.
  task automatic test_scrub_skip();
    int skipped = 0;
    start_test("forced scrubs and skipped grants");
    skip_pct   = 100;
    hold_force = 1;
    keep_backlogged(100, 8);
    hold_force = 0;
    scrub_clear_log();
    scrub_write_interval(16);
    scrub_enable = 1'b1;
    keep_backlogged(3000, 8);
    if (scrub_skip_waits == 0) fail("no forced scrub met a skipped grant");
    $display("scrub skip: %0d scrubs, %0d forced scrub cycles skipped", scrub_issue_cycles.size(),
             scrub_skip_waits);
    scrub_enable = 1'b0;
    stop_backlog();
    drain_and_check("scrub skip", 20000);
  endtask

  // INTERVAL lowered and raised in mid-count on an idle slice, and owed
  // scrubs kept across a write.
  task automatic test_scrub_interval_change();
    longint unsigned write_at;
    int first;
    start_test("scrub interval changed in mid-count");
    skip_pct = 0;
    scrub_clear_log();
    scrub_write_interval(1000);
    scrub_enable = 1'b1;
    repeat (400) @(negedge clk);
    write_at = now;
    scrub_write_interval(16);
    wait_scrub_issues(3, 100);
    if (scrub_issue_cycles.size() >= 3 && (scrub_issue_cycles[0] != write_at + 16 ||
        scrub_issue_cycles[2] != write_at + 48)) begin
      fail($sformatf(
           "lowered: scrubs at %0d and %0d after the write, expected 16 and 48",
           scrub_issue_cycles[0] - write_at,
           scrub_issue_cycles[2] - write_at
           ));
    end

    // raised just after a scrub
    first = scrub_issue_cycles.size();
    while (scrub_issue_cycles.size() == first) @(negedge clk);
    write_at = now;
    scrub_write_interval(1000);
    wait_scrub_issues(first + 2, 2100);
    if (scrub_issue_cycles.size() >= first + 2 && scrub_issue_cycles[first+1] != write_at + 1000)
    begin
      fail($sformatf(
           "raised: next scrub %0d cycles after the write, expected 1000",
           scrub_issue_cycles[first+1] - write_at
           ));
    end

    // owed scrubs stay owed across a write
    scrub_write_interval(16);
    hold_force = 1;
    repeat (40) @(negedge clk);
    if (scrub_raised.size() != 2) fail("two scrubs not owed behind the hold");
    first = scrub_issue_cycles.size();
    scrub_write_interval(2000);
    repeat (4) @(negedge clk);
    if (!scrub_owed || !scrub_forced || scrub_raised.size() != 2)
      fail("owed scrubs lost at a write");
    if (scrub_hold_waits == 0) fail("the forced scrubs did not wait behind the hold");
    hold_force = 0;
    wait_scrub_issues(first + 2, 10);
    scrub_enable = 1'b0;
    drain_and_check("scrub interval change", 20000);
  endtask

  // A disable drops the owed scrub and keeps the pointer, and the next enable
  // scrubs the set that was owed, E cycles later.
  task automatic test_scrub_disable();
    int owed_set;
    int passes;
    int issued;
    longint unsigned enable_at;
    start_test("scrubber disabled with a scrub owed");
    skip_pct = 0;
    scrub_clear_log();
    scrub_write_interval(100);
    scrub_enable = 1'b1;
    keep_backlogged(450, 8);
    hold_force = 1;
    while (!scrub_owed) keep_backlogged(1, 8);
    keep_backlogged(2, 8);
    if (!scrub_owed || scrub_forced) fail("no scrub owed and waiting behind the hold");
    owed_set = scrub_set;
    passes = scrub_passes;
    issued = scrub_issue_cycles.size();
    scrub_enable = 1'b0;
    @(negedge clk);
    if (scrub_owed || scrub_raised.size() != 0) fail("owed scrub kept after the disable");
    hold_force = 0;
    keep_backlogged(300, 8);
    if (scrub_issue_cycles.size() != issued) fail("scrub issued while disabled");
    if (int'(scrub_set) != owed_set || int'(scrub_passes) != passes) begin
      fail("pointer or pass count changed while disabled");
    end
    stop_backlog();
    repeat (200) @(negedge clk);
    enable_at = now;
    scrub_enable = 1'b1;
    wait_scrub_issues(issued + 1, 200);
    if (scrub_issue_cycles.size() > issued && scrub_issue_cycles[issued] != enable_at + 100) begin
      fail($sformatf(
           "first scrub %0d cycles after the enable, expected 100",
           scrub_issue_cycles[issued] - enable_at
           ));
    end
    if (int'(scrub_set) != (owed_set + 1) % FILTER_SETS) fail("the owed set was skipped");
    scrub_enable = 1'b0;
    drain_and_check("scrub disable", 20000);
  endtask

  // REGULATOR TESTS
  // The wait flags and gates are driven between edges, as the registers of
  // the regulator would drive them.
  task automatic keep_partition_busy(int first, int last, int hot_lines, int depth);
    for (int a = first; a <= last; a++) begin
      while (backlog[a].size() < depth) add_agent_job(a, random_line(hot_lines), REQ_READ_UNIQUE);
    end
  endtask

  task automatic clear_regulator_counts();
    gate_replays = 0;
    gate_retries = 0;
    gate_held_cycles = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      agent_shared_grants[p] = 0;
      reserved_grants[p] = 0;
      agent_arrivals[p] = 0;
      grants_by_part[p] = 0;
    end
    for (int i = 0; i < IO_PORTS; i++) io_shared_grants[i] = 0;
  endtask

  task automatic test_issue_gate();
    int half;
    int released;
    start_test("issue gate of a partition with its wait flag set");
    half = AGENTS / 2;
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'((a < half) ? 1 : 0);
    repeat (REQUESTERS + 40) @(negedge clk);
    life_min = 10;
    life_max = 40;
    park_pct = 30;

    // Partition 1 sends to a few hot lines, so its requests link behind
    // owners and replay, and some of its trackers park and retry. The flag
    // is raised while one of its trackers is parked.
    for (int c = 0; c < 2000; c++) begin
      bit parked = 0;
      @(negedge clk);
      keep_partition_busy(0, half - 1, 6, 6);
      keep_partition_busy(half, AGENTS - 1, 0, 6);
      for (int t = 0; t < TRACKERS; t++) begin
        if (tstate[t] == T_PARKED && tpart[t] == PART_W'(1) && now + 10 < tdone[t]) parked = 1;
      end
      if (c >= 300 && parked) break;
    end
    clear_regulator_counts();
    count_grants = 1;
    bw_wait[1]   = 1'b1;
    for (int c = 0; c < 2000; c++) begin
      @(negedge clk);
      keep_partition_busy(0, half - 1, 6, 6);
      keep_partition_busy(half, AGENTS - 1, 0, 6);
    end
    $display(
        "issue gate: %0d replays and %0d retries of the flagged partition, %0d new grants of the other, %0d cycles held",
        gate_replays, gate_retries, grants_by_part[0], gate_held_cycles);
    if (grants_by_part[1] != 0) fail("the flagged partition was granted new requests");
    if (gate_replays == 0) fail("no replay of the flagged partition was issued");
    if (gate_retries == 0) fail("no retry of the flagged partition was issued");
    if (grants_by_part[0] < 200) fail("the other partition was not served while the flag was set");
    if (gate_held_cycles < 1500) fail("the flagged partition had no queued request to hold");

    // The partition is eligible again in the cycle its flag clears.
    bw_wait[1] = 1'b0;
    released   = 0;
    for (int c = 0; c < 40 && grants_by_part[1] == 0; c++) begin
      @(negedge clk);
      released++;
    end
    $display("issue gate: first new grant of the partition %0d cycles after the flag cleared",
             released);
    if (grants_by_part[1] == 0) fail("the partition got no new grant after its flag cleared");
    count_grants = 0;
    for (int a = 0; a < AGENTS; a++) backlog[a].delete();
    drain_and_check("issue gate", 40000);
  endtask

  task automatic test_credit_stop();
    int quarter;
    int stopped_port;
    start_test("shared credits stopped by a regulator");
    quarter = AGENTS / 4;
    stopped_port = 2;  // I/O port 2 is in partition 2 by default
    for (int a = 0; a < AGENTS; a++) agent_part[a] = PART_W'((a < quarter) ? 2 : 0);
    repeat (REQUESTERS + 40) @(negedge clk);
    life_min = 20;
    life_max = 60;
    hold_pct = 30;

    // Wait flag set: no shared credit to the partition's agents or its port.
    // The agents share hot lines with the other partition, so their requests
    // link behind its owners and replay, which frees their reserved entries.
    for (int c = 0; c < 300; c++) begin
      @(negedge clk);
      keep_partition_busy(0, quarter - 1, 6, 20);
      keep_partition_busy(quarter, AGENTS - 1, 6, 4);
    end
    clear_regulator_counts();
    bw_wait[2] = 1'b1;
    for (int c = 0; c < 1500; c++) begin
      @(negedge clk);
      keep_partition_busy(0, quarter - 1, 6, 20);
      keep_partition_busy(quarter, AGENTS - 1, 6, 4);
      if (io_backlog[stopped_port].size() < 4) add_io_job(stopped_port, random_line(0));
      if (io_backlog[0].size() < 4) add_io_job(0, random_line(0));
    end
    $display(
        "credit stop, wait flag: %0d reserved credits and %0d arrivals for the agents, %0d shared grants to the others",
        reserved_grants[2], agent_arrivals[2], agent_shared_grants[0] + io_shared_grants[0]);
    if (agent_shared_grants[2] != 0 || io_shared_grants[stopped_port] != 0) begin
      fail("the flagged partition was granted a shared credit");
    end
    if (reserved_grants[2] < 8 || agent_arrivals[2] < 8) begin
      fail("the flagged partition's agents did not keep their reserved credits");
    end
    if (io_shared_grants[0] == 0) fail("the port of another partition got no shared credit");

    // Gate closed with the flag clear: the agents still get none, the port
    // gets its credits again.
    clear_regulator_counts();
    bw_wait[2] = 1'b0;
    bw_open[2] = 1'b0;
    for (int c = 0; c < 1500; c++) begin
      @(negedge clk);
      keep_partition_busy(0, quarter - 1, 0, 20);
      keep_partition_busy(quarter, AGENTS - 1, 0, 4);
      if (io_backlog[stopped_port].size() < 4) add_io_job(stopped_port, random_line(0));
    end
    $display(
        "credit stop, gate closed: %0d shared grants to the port, %0d reserved credits for the agents",
        io_shared_grants[stopped_port], reserved_grants[2]);
    if (agent_shared_grants[2] != 0) fail("an agent got a shared credit while its gate was closed");
    if (io_shared_grants[stopped_port] < 5)
      fail("the port got no shared credit with the flag clear");
    if (reserved_grants[2] < 20)
      fail("the agents' reserved credits stopped while the gate was closed");

    // Both clear: the agents get shared credits again.
    clear_regulator_counts();
    bw_open[2] = 1'b1;
    for (int c = 0; c < 600; c++) begin
      @(negedge clk);
      keep_partition_busy(0, quarter - 1, 0, 20);
    end
    $display("credit stop, released: %0d shared grants to the agents", agent_shared_grants[2]);
    if (agent_shared_grants[2] == 0) fail("the agents got no shared credit after the release");
    for (int a = 0; a < AGENTS; a++) backlog[a].delete();
    for (int i = 0; i < IO_PORTS; i++) io_backlog[i].delete();
    drain_and_check("credit stop", 40000);
  endtask

  // MAIN
  initial begin
    sweep_done = 1'b0;
    scrub_enable = 1'b0;
    scrub_interval = SCRUB_INTERVAL_RESET;
    scrub_interval_write = 1'b0;
    default_registers();
    for (int a = 0; a < AGENTS; a++) next_txn[a] = 0;
    for (int i = 0; i < IO_PORTS; i++) io_txn[i] = 0;
    list_move_from = '0;
    list_move_to   = '0;

    test_random();
    test_same_line_order();
    test_commit_race();
    test_replay_first();
    test_wrr();
    test_overflow();
    test_wrong_slice();
    test_stash();
    test_caps_and_remap();
    test_tracker_pressure();
    test_handover_move();
    test_victim_move();
    test_reset_mid_traffic();
    test_hold_from_reset();
    test_link_at_move();
    test_moves_ahead();
    test_scrub_idle_and_reset();
    test_scrub_saturated();
    test_scrub_random();
    test_scrub_behind_replays();
    test_scrub_skip();
    test_scrub_interval_change();
    test_scrub_disable();
    test_issue_gate();
    test_credit_stop();
    test_link_credit_overflow();

    if (source_rr_checks == 0) fail("no cycle had two request sources to arbitrate");
    if (demand_grant_checks == 0 || demand_clears == 0) fail("demand flags were not exercised");
    if (skips_taken > skips_requested || skips_taken + resets_applied < skips_requested) begin
      fail($sformatf(
           "%0d skip requests but %0d grants skipped, over %0d resets",
           skips_requested,
           skips_taken,
           resets_applied
           ));
    end
    if (skips_with_work < 100)
      fail($sformatf("only %0d skips withheld a due grant", skips_with_work));
    $display("%0d skip requests, %0d withheld a due grant", skips_requested, skips_with_work);
    $display("demand flag checked on %0d shared grants, cleared %0d times", demand_grant_checks,
             demand_clears);
    $display("source round robin checked on %0d contended picks", source_rr_checks);
    if (failures == 0) begin
      $display("PASS tb_req_side");
    end else begin
      $display("FAIL tb_req_side: %0d failures", failures);
      $fatal(1, "tb_req_side failed");
    end
    $finish;
  end

  initial begin
    #40000000;
    $fatal(1, "tb_req_side: time-out");
  end

endmodule
