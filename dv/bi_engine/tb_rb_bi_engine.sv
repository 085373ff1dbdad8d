// Unit testbench of the back-invalidation engine, with models of the filter, request side, snoop engine and memory port.
module tb_rb_bi_engine;
  import rb_pkg::*;

  localparam int LINK_REACH = 4;  // cycles from an owner-view read in F1 to its LINK commit
  localparam int NEVER = 32'h3fff_ffff;
  localparam int FINISH_SLACK = 2;  // cycles from the last step to leaving the owner view
  localparam int REPLAY_MIN = 5;  // cycles from a handoff push to its replay commit

  typedef enum int {
    E_FREE,
    E_TAKEN,
    E_LIVE
  } estate_e;

  typedef struct {
    estate_e           state;
    int                commit_cycle;
    logic [LINE_W-1:0] line;
    logic [AGENTS-1:0] sharers;
    int                handover;
    bit                has_list;
    int                list_since;
    bit                job_seen;
    bit                done_sent;
    int                done_cycle;
    bit                dirty;
    bit                mwr_seen;
    bit                taken_sent;
    int                taken_cycle;
    int                last_high;
    bit                fell;
    int                fall_cycle;
    int                free_since;
    bit                relinked;
    bit                pushed;
    int                replay_at;
    bit                replayed;
    int                partition;        // of the commit that chose the victim
    bit                gifted;
    int                giver_partition;
  } entry_t;

  typedef struct {
    int b;
    bit value;
    int at;
  } list_event_t;

  typedef struct {
    int htid;
    int at;
  } taken_t;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                     take_bi;
  logic                                     bi_free_ok;
  logic        [    HTID_W-1:0]             bi_free_id;
  logic        [        BI_W:0]             bi_free_soon;
  logic                                     commit_valid;
  rb_commit_t                               commit;
  logic        [BI_ENTRIES-1:0]             owner_valid;
  logic        [BI_ENTRIES-1:0][LINE_W-1:0] owner_line;
  logic        [BI_ENTRIES-1:0]             list_nonempty;
  logic                                     list_move_valid;
  logic        [    HTID_W-1:0]             list_move_from;
  logic        [    HTID_W-1:0]             list_move_to;
  logic                                     handoff_valid;
  logic        [    HTID_W-1:0]             handoff_htid;
  logic                                     handoff_ready;
  logic                                     bi_job_valid;
  logic                                     bi_job_ready;
  rb_snp_job_t                              bi_job;
  logic        [BI_ENTRIES-1:0]             snp_done;
  logic        [BI_ENTRIES-1:0]             snp_dirty;
  logic                                     mwr_valid;
  logic                                     mwr_ready;
  rb_mem_wr_t                               mwr;
  logic                                     mwr_taken_valid;
  logic        [    HTID_W-1:0]             mwr_taken_htid;
  logic                                     free_valid;
  logic        [    HTID_W-1:0]             free_htid;
  logic                                     bw_charge;
  logic        [    PART_W-1:0]             bw_charge_part;

  rb_bi_engine dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .take_bi_i        (take_bi),
      .bi_free_ok_o     (bi_free_ok),
      .bi_free_id_o     (bi_free_id),
      .bi_free_soon_o   (bi_free_soon),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .owner_valid_o    (owner_valid),
      .owner_line_o     (owner_line),
      .list_nonempty_i  (list_nonempty),
      .list_move_valid_o(list_move_valid),
      .list_move_from_o (list_move_from),
      .list_move_to_o   (list_move_to),
      .handoff_valid_o  (handoff_valid),
      .handoff_htid_o   (handoff_htid),
      .handoff_ready_i  (handoff_ready),
      .bi_job_valid_o   (bi_job_valid),
      .bi_job_ready_i   (bi_job_ready),
      .bi_job_o         (bi_job),
      .snp_done_i       (snp_done),
      .snp_dirty_i      (snp_dirty),
      .mwr_valid_o      (mwr_valid),
      .mwr_ready_i      (mwr_ready),
      .mwr_o            (mwr),
      .mwr_taken_valid_i(mwr_taken_valid),
      .mwr_taken_htid_i (mwr_taken_htid),
      .bw_charge_o      (bw_charge),
      .bw_charge_part_o (bw_charge_part),
      .free_valid_o     (free_valid),
      .free_htid_o      (free_htid)
  );

  // MODEL STATE
  entry_t      ent                   [BI_ENTRIES];
  bit          tracker_free          [  TRACKERS];
  int          tracker_back_at       [  TRACKERS];  // a handed-over tracker returns to the pool
  list_event_t list_events           [         $];
  taken_t      taken_q               [         $];
  int          done_at               [BI_ENTRIES];
  bit          victim_due;
  int          victim_bi_due;
  bit          last_replay;
  int          last_replay_entry;
  int          soon_least;
  int          soon_most;

  // knobs
  int          take_percent;
  int          link_percent;
  int          job_ready_percent;
  int          mwr_ready_percent;
  int          handoff_ready_percent;
  int          done_latency_min;
  int          done_latency_max;
  int          late_link_percent;
  int          done_link_percent;  // LINK in the cycle of a clean snoop end
  int          taken_delay_max;
  int          zero_sharer_percent;
  int          gift_percent;
  int          replay_delay_max;
  bit          takes_on;

  // results
  int          lives;
  int          jobs;
  int          writes;
  int          handoffs;
  int          frees;
  int          gifts;
  int          links;
  int          late_links;
  int          done_links;
  int          relinks;
  int          replays;
  int          early_links;
  int          max_busy;
  int          max_snooping;
  int          charges;
  int          gift_charges;  // charged to a parked tracker of another partition than the giver

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic int entry_of(int htid);
    return htid - TRACKERS;
  endfunction

  function automatic bit line_owned(logic [LINE_W-1:0] line);
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (ent[b].state inside {E_TAKEN, E_LIVE} && ent[b].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    do begin
      line = {$urandom(), $urandom()};
      if (chance(30)) line[LINE_W-1:8] = '0;
    end while (line_owned(
        line
    ));
    return line;
  endfunction

  function automatic logic [AGENTS-1:0] random_sharers();
    logic [AGENTS-1:0] sharers;
    if (chance(zero_sharer_percent)) return '0;
    sharers = '0;
    case ($urandom_range(
        2
    ))
      0: sharers[$urandom_range(AGENTS-1)] = 1'b1;
      1: sharers = AGENTS'({$urandom(), $urandom()});
      default: sharers = '1;
    endcase
    if (sharers == '0) sharers[0] = 1'b1;
    return sharers;
  endfunction

  function automatic int free_tracker();
    int start;
    start = $urandom_range(TRACKERS - 1);
    for (int i = 0; i < TRACKERS; i++) begin
      int t;
      t = (start + i) % TRACKERS;
      if (tracker_free[t]) return t;
    end
    return -1;
  endfunction

  function automatic int count_busy();
    int busy;
    busy = 0;
    for (int b = 0; b < BI_ENTRIES; b++) if (ent[b].state != E_FREE) busy++;
    return busy;
  endfunction

  // A LINK is legal from the cycle after the commit until LINK_REACH cycles after the last
  // cycle the owner view showed the entry, and never after its head's replay, which sends
  // later requests to the handover tracker.
  function automatic int link_deadline(int b);
    return (ent[b].fell ? ent[b].last_high : NEVER) + LINK_REACH;
  endfunction

  // The window stays open whatever the engine did, so an entry freed too early meets a LINK
  // that would be lost.
  // A clean snoop end of an entry with no list yet
  function automatic bit clean_end(int b);
    return snp_done[b] && !snp_dirty[b] && !ent[b].has_list;
  endfunction

  function automatic bit linkable(int b);
    return ent[b].state != E_TAKEN && ent[b].commit_cycle != NEVER && !ent[b].replayed &&
        cycle > ent[b].commit_cycle && cycle <= link_deadline(b);
  endfunction

  // Cycle of the step after which the entry hands over or drains, NEVER before it
  function automatic int last_step(int b);
    if (ent[b].sharers == '0) return ent[b].commit_cycle;
    if (!ent[b].done_sent) return NEVER;
    if (!ent[b].dirty) return ent[b].done_cycle;
    return ent[b].taken_sent ? ent[b].taken_cycle : NEVER;
  endfunction

  // The entry has done every step that must come before it hands over or frees.
  function automatic bit steps_done(int b);
    if (ent[b].sharers != '0 && !ent[b].done_sent) return 1'b0;
    if (ent[b].dirty && !ent[b].taken_sent) return 1'b0;
    return 1'b1;
  endfunction

  // The request side shows a list change a cycle after its commit.
  task automatic schedule_list(int b, bit value);
    list_event_t item;
    item.b     = b;
    item.value = value;
    item.at    = cycle + 1;
    list_events.push_back(item);
  endtask

  task automatic add_to_list(int b);
    if (!ent[b].has_list) begin
      schedule_list(b, 1'b1);
      ent[b].list_since = cycle;
    end
    ent[b].has_list = 1'b1;
  endtask

  task automatic end_life(int b);
    ent[b].state      = E_FREE;
    ent[b].free_since = cycle + 1;
  endtask

  function automatic int due_replay();
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (ent[b].state == E_LIVE && ent[b].pushed && !ent[b].replayed && ent[b].replay_at <= cycle)
        return b;
    end
    return -1;
  endfunction

  // The head's replay takes the line over: the entry frees, its list goes to the handover
  // tracker, and that tracker runs the request and comes back to the pool later.
  task automatic replay_commit(ref rb_commit_t c, input int b);
    commit_valid      = 1'b1;
    c.kind            = PK_REPLAY;
    c.action          = chance(80) ? ACT_START : ACT_PARK;
    c.htid            = HTID_W'(TRACKERS + b);
    c.req.line        = ent[b].line;
    last_replay       = 1'b1;
    last_replay_entry = b;
    ent[b].replayed   = 1'b1;
    replays++;
  endtask

  // INPUT DRIVE
  // Inputs change a moment after the edge. They are chosen from what the outputs showed
  // before that edge.
  task automatic drive();
    rb_commit_t c;
    int         link_target;
    int         replay_target;

    // list_nonempty follows the request side
    for (int i = 0; i < list_events.size(); i++) begin
      if (list_events[i].at <= cycle) begin
        list_nonempty[list_events[i].b] = list_events[i].value;
        list_events.delete(i);
        i--;
      end
    end

    // handover trackers come back after their replays
    for (int t = 0; t < TRACKERS; t++) begin
      if (tracker_back_at[t] <= cycle) begin
        tracker_free[t]    = 1'b1;
        tracker_back_at[t] = NEVER;
      end
    end

    // snoop engine answers
    for (int b = 0; b < BI_ENTRIES; b++) begin
      snp_done[b] = 1'b0;
      if (done_at[b] <= cycle) begin
        done_at[b]        = NEVER;
        snp_done[b]       = 1'b1;
        snp_dirty[b]      = chance(50);
        ent[b].done_sent  = 1'b1;
        ent[b].done_cycle = cycle;
        ent[b].dirty      = snp_dirty[b];
      end else if (!ent[b].done_sent) begin
        snp_dirty[b] = $urandom_range(1);
      end
    end

    // memory port takes writes, with tracker writes mixed in
    mwr_taken_valid = 1'b0;
    mwr_taken_htid  = '0;
    if (taken_q.size() != 0 && taken_q[0].at <= cycle) begin
      taken_t item;
      item            = taken_q.pop_front();
      mwr_taken_valid = 1'b1;
      mwr_taken_htid  = HTID_W'(item.htid);
      if (item.htid >= TRACKERS) begin
        ent[entry_of(item.htid)].taken_sent  = 1'b1;
        ent[entry_of(item.htid)].taken_cycle = cycle;
      end
    end else if (chance(5)) begin
      mwr_taken_valid = 1'b1;
      mwr_taken_htid  = HTID_W'($urandom_range(TRACKERS - 1));
    end

    // F5 commit: a due victim, a due replay (both may share the commit), else a LINK or some
    // other traffic
    c             = '0;
    c.kind        = rb_pipe_kind_e'($urandom_range(2));
    c.action      = ACT_START;
    c.htid        = HTID_W'($urandom_range(TRACKERS - 1));
    c.req.line    = {$urandom(), $urandom()};
    c.partition   = PART_W'($urandom_range(PARTITIONS - 1));
    commit_valid  = chance(50);
    last_replay   = 1'b0;
    replay_target = due_replay();
    if (victim_due) begin
      int b;
      int t;
      bit gift;
      b = victim_bi_due;
      t = free_tracker();
      gift = chance(gift_percent);
      commit_valid = 1'b1;
      c.action = chance(80) ? ACT_START : ACT_PARK;
      if (replay_target >= 0 && !gift) begin
        replay_commit(c, replay_target);
        c.action = ACT_START;
      end
      c.victim_valid = 1'b1;
      c.victim_bi = HTID_W'(TRACKERS + b);
      c.victim_line = random_line();
      c.victim_entry = '0;
      c.victim_entry.tag = tag_of(c.victim_line);
      c.victim_entry.state = rb_fstate_e'($urandom_range(3));
      c.victim_entry.sharers = random_sharers();
      c.handover_htid = HTID_W'(t);
      tracker_free[t] = 1'b0;
      ent[b] = '{
          state: E_LIVE,
          commit_cycle: cycle,
          line: c.victim_line,
          sharers: c.victim_entry.sharers,
          handover: t,
          has_list: 1'b0,
          list_since: NEVER,
          job_seen: 1'b0,
          done_sent: 1'b0,
          done_cycle: NEVER,
          dirty: 1'b0,
          mwr_seen: 1'b0,
          taken_sent: 1'b0,
          taken_cycle: NEVER,
          last_high: cycle,
          fell: 1'b0,
          fall_cycle: NEVER,
          free_since: NEVER,
          relinked: 1'b0,
          pushed: 1'b0,
          replay_at: NEVER,
          replayed: 1'b0,
          partition: int'(c.partition),
          gifted: 1'b0,
          giver_partition: -1
      };
      lives++;
      // A gifted way commits with the parked tracker's retry, so the commit
      // carries the parked tracker's partition, and the finished giver is
      // put in another one.
      if (gift) begin
        c.kind                 = PK_RETRY;
        c.victim_from_valid    = 1'b1;
        c.victim_from_htid     = HTID_W'(t);
        ent[b].gifted          = 1'b1;
        ent[b].giver_partition = (ent[b].partition + 1 + $urandom_range(PARTITIONS - 2)) %
            PARTITIONS;
        gifts++;
        if (chance(70)) add_to_list(b);
      end
      victim_due = 1'b0;
    end else if (replay_target >= 0) begin
      replay_commit(c, replay_target);
    end else begin
      link_target = -1;
      for (int b = 0; b < BI_ENTRIES; b++) begin
        if (linkable(
                b
            ) && (chance(
                link_percent
            ) || (ent[b].fell && cycle == link_deadline(
                b
            ) && chance(
                late_link_percent
            )) || (clean_end(
                b
            ) && chance(
                done_link_percent
            )))) begin
          link_target = b;
          break;
        end
      end
      if (link_target >= 0) begin
        int b;
        b            = link_target;
        commit_valid = 1'b1;
        c.kind       = PK_NEW;
        c.action     = ACT_LINK;
        c.htid       = HTID_W'(TRACKERS + b);
        c.req.line   = ent[b].line;
        if (ent[b].fell && cycle == link_deadline(b)) late_links++;
        if (cycle == ent[b].commit_cycle + 1) early_links++;
        if (clean_end(b)) done_links++;
        if (ent[b].state != E_LIVE) fail($sformatf("LINK for entry %0d is lost, it is free", b));
        if (ent[b].fell && !ent[b].has_list && ent[b].state == E_LIVE) begin
          ent[b].relinked = 1'b1;
          relinks++;
        end
        add_to_list(b);
        links++;
      end else if (commit_valid && chance(30)) begin
        c.action = ACT_LINK;
      end
    end
    commit  = c;

    // F4 take of the offered entry; its victim commits in the next cycle
    take_bi = 1'b0;
    if (takes_on && bi_free_ok && chance(take_percent) && free_tracker() >= 0) begin
      int b;
      b = entry_of(int'(bi_free_id));
      if (b < 0 || b >= BI_ENTRIES || ent[b].state != E_FREE)
        fail($sformatf("HTID %0d offered, which is no free entry", bi_free_id));
      take_bi = 1'b1;
      victim_due = 1'b1;
      victim_bi_due = b;
      ent[b].state = E_TAKEN;
    end

    bi_job_ready  = chance(job_ready_percent);
    mwr_ready     = chance(mwr_ready_percent);
    handoff_ready = chance(handoff_ready_percent);
  endtask

  // OUTPUT CHECKS
  // Outputs are read just before the next edge, so a valid with its ready is a transfer.
  task automatic observe();
    int busy;
    int snooping;

    // offer of the lowest free entry
    if (bi_free_ok) begin
      int offered;
      offered = entry_of(int'(bi_free_id));
      if (offered < 0 || offered >= BI_ENTRIES) begin
        fail($sformatf("offered HTID %0d is not a BI entry", bi_free_id));
      end else begin
        if (!take_bi && ent[offered].state != E_FREE)
          fail($sformatf("entry %0d offered while busy", offered));
        for (int b = 0; b < offered; b++) begin
          if (ent[b].state == E_FREE && ent[b].free_since < cycle)
            fail($sformatf("entry %0d offered while lower entry %0d is free", offered, b));
        end
      end
    end else begin
      for (int b = 0; b < BI_ENTRIES; b++) begin
        if (ent[b].state == E_FREE && ent[b].free_since < cycle)
          fail($sformatf("no entry offered while entry %0d is free", b));
      end
    end

    // free count, a cycle behind the entries: at least those surely free and at most those
    // free or able to drain
    if (int'(bi_free_soon) < soon_least || int'(bi_free_soon) > soon_most)
      fail($sformatf("free count %0d, expected %0d to %0d", bi_free_soon, soon_least, soon_most));
    soon_least = int'(take_bi);
    soon_most  = int'(take_bi);
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (ent[b].state == E_FREE || (ent[b].state == E_LIVE && steps_done(b) && !ent[b].pushed))
        soon_most++;
      if (ent[b].state == E_FREE && ent[b].free_since < cycle) soon_least++;
    end

    // owner view
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (owner_valid[b]) begin
        if (ent[b].state != E_LIVE) begin
          fail($sformatf("entry %0d in the owner view while not live", b));
        end else if (ent[b].fell && !ent[b].relinked) begin
          fail($sformatf("entry %0d came back into the owner view with no LINK", b));
        end else if (owner_line[b] != ent[b].line) begin
          fail($sformatf("entry %0d shows a wrong line", b));
        end
        if (ent[b].state == E_LIVE && ent[b].relinked) ent[b].fell = 1'b0;
        ent[b].last_high = cycle;
      end else if (ent[b].state == E_LIVE && cycle > ent[b].commit_cycle) begin
        if (ent[b].pushed) fail($sformatf("entry %0d left the owner view before its replay", b));
        if (!ent[b].fell && !ent[b].relinked) begin
          if (!steps_done(
                  b
              ) || (ent[b].dirty && ent[b].taken_cycle == cycle) ||
                  (!ent[b].dirty && ent[b].done_cycle == cycle))
            fail($sformatf("entry %0d left the owner view before its last step", b));
          if (ent[b].has_list && ent[b].list_since < cycle) begin
            fail($sformatf("entry %0d left the owner view with a non-empty list", b));
          end else if (ent[b].has_list) begin
            ent[b].relinked = 1'b1;
            relinks++;
          end
          ent[b].fell       = 1'b1;
          ent[b].fall_cycle = cycle;
        end
      end
      if (ent[b].state == E_LIVE && !ent[b].fell && !ent[b].has_list && last_step(
              b
          ) != NEVER && cycle > last_step(
              b
          ) + FINISH_SLACK)
        fail($sformatf("entry %0d with an empty list stayed in the owner view", b));
    end

    // snoop jobs
    if (bi_job_valid && bi_job_ready) begin
      int b;
      b = entry_of(int'(bi_job.htid));
      if (b < 0 || b >= BI_ENTRIES || ent[b].state != E_LIVE) begin
        fail($sformatf("job for HTID %0d, which is no live entry", bi_job.htid));
      end else begin
        if (ent[b].job_seen) fail($sformatf("second job for entry %0d", b));
        if (ent[b].sharers == '0) fail($sformatf("job for entry %0d with no sharers", b));
        if (bi_job.op != SNP_UNIQUE) fail($sformatf("job for entry %0d is not SnpUnique", b));
        if (bi_job.targets != ent[b].sharers)
          fail($sformatf(
               "job for entry %0d has targets %h, not %h", b, bi_job.targets, ent[b].sharers));
        if (bi_job.line != ent[b].line) fail($sformatf("job for entry %0d has a wrong line", b));
        if (bi_job.data_valid || bi_job.fwd_agent != '0 || bi_job.fwd_txn_id != '0)
          fail($sformatf("job for entry %0d asks for data or a forward", b));
        ent[b].job_seen = 1'b1;
        done_at[b]      = cycle + 1 + done_latency_min + $urandom_range(done_latency_max);
        jobs++;
      end
    end

    // memory writes, each charged to its entry's partition as it is sent
    if (bw_charge !== (mwr_valid && mwr_ready)) begin
      fail($sformatf("charge %b with write valid %b and ready %b", bw_charge, mwr_valid, mwr_ready));
    end
    if (mwr_valid && mwr_ready) begin
      int b;
      b = entry_of(int'(mwr.htid));
      if (b < 0 || b >= BI_ENTRIES || ent[b].state != E_LIVE) begin
        fail($sformatf("write for HTID %0d, which is no live entry", mwr.htid));
      end else begin
        if (int'(bw_charge_part) != ent[b].partition) begin
          fail($sformatf("write of entry %0d charged to partition %0d, its victim's commit was %0d",
                         b, bw_charge_part, ent[b].partition));
        end
        charges++;
        if (ent[b].gifted && ent[b].giver_partition != ent[b].partition) gift_charges++;
        if (!ent[b].done_sent || !ent[b].dirty) fail($sformatf("entry %0d writes clean data", b));
        if (ent[b].mwr_seen) fail($sformatf("second write for entry %0d", b));
        if (mwr.line != ent[b].line) fail($sformatf("write for entry %0d has a wrong line", b));
        if (mwr.strb != '1) fail($sformatf("write for entry %0d is not a full line", b));
        ent[b].mwr_seen = 1'b1;
        taken_q.push_back('{htid: int'(mwr.htid), at: cycle + 1 + $urandom_range(taken_delay_max)
                          });
        writes++;
      end
    end

    // handoffs of the entry's own head
    if (handoff_valid && handoff_ready) begin
      int b;
      b = entry_of(int'(handoff_htid));
      if (b < 0 || b >= BI_ENTRIES || ent[b].state != E_LIVE) begin
        fail($sformatf("handoff of HTID %0d, which is no live entry", handoff_htid));
      end else begin
        if (ent[b].pushed) fail($sformatf("second handoff of entry %0d", b));
        if (!ent[b].has_list) fail($sformatf("entry %0d hands over an empty list", b));
        if (!steps_done(b)) fail($sformatf("entry %0d hands over before its last step", b));
        if (!owner_valid[b]) fail($sformatf("entry %0d hands over out of the owner view", b));
        ent[b].pushed    = 1'b1;
        ent[b].replay_at = cycle + REPLAY_MIN + $urandom_range(replay_delay_max);
        handoffs++;
      end
    end

    // list move in the replay's own cycle, and nowhere else
    if (last_replay) begin
      int b;
      b = last_replay_entry;
      if (!list_move_valid || int'(list_move_from) != TRACKERS + b ||
          int'(list_move_to) != ent[b].handover)
        fail($sformatf("the move of entry %0d is missing or wrong in its replay cycle", b));
      schedule_list(b, 1'b0);
      tracker_back_at[ent[b].handover] = cycle + 1 + $urandom_range(20);
      end_life(b);
    end else if (list_move_valid) begin
      fail($sformatf("list move from HTID %0d with no replay commit", list_move_from));
    end

    // frees of drained entries
    if (free_valid) begin
      int found;
      found = -1;
      for (int b = 0; b < BI_ENTRIES; b++) begin
        if (ent[b].state == E_LIVE && ent[b].handover == int'(free_htid)) found = b;
      end
      if (found < 0) begin
        fail($sformatf("free of tracker %0d, which is no live entry's handover tracker", free_htid
             ));
      end else begin
        int b;
        b = found;
        if (ent[b].has_list) fail($sformatf("entry %0d frees with a non-empty list", b));
        if (!steps_done(b)) fail($sformatf("entry %0d frees before its write is taken", b));
        if (!ent[b].fell || cycle < ent[b].fall_cycle + DRAIN_CYCLES)
          fail($sformatf("entry %0d frees before its drain ends", b));
        tracker_free[ent[b].handover] = 1'b1;
        end_life(b);
        frees++;
      end
    end

    // concurrency
    busy     = count_busy();
    snooping = 0;
    for (int b = 0; b < BI_ENTRIES; b++) begin
      if (ent[b].state == E_LIVE && ent[b].job_seen && !ent[b].done_sent) snooping++;
    end
    if (busy > max_busy) max_busy = busy;
    if (snooping > max_snooping) max_snooping = snooping;
  endtask

  task automatic step();
    cycle++;
    drive();
    @(negedge clk);
    observe();
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    step();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) tick();
  endtask

  task automatic wait_idle(int limit, string phase);
    int waited;
    takes_on = 1'b0;
    waited   = 0;
    while (count_busy() != 0 || victim_due) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s did not drain: %0d entries busy", phase, count_busy()));
        break;
      end
    end
    wait_cycles(4);
    if (owner_valid != '0) fail($sformatf("%s: owner view not empty when idle", phase));
    if (!bi_free_ok || int'(bi_free_id) != TRACKERS)
      fail($sformatf("%s: entry 0 not offered", phase));
    for (int t = 0; t < TRACKERS; t++) begin
      if (!tracker_free[t] && tracker_back_at[t] == NEVER)
        fail($sformatf("%s: handover tracker %0d never came back", phase, t));
    end
  endtask

  task automatic reset_models();
    for (int b = 0; b < BI_ENTRIES; b++) begin
      ent[b].state        = E_FREE;
      ent[b].free_since   = cycle;
      ent[b].line         = '0;
      ent[b].commit_cycle = NEVER;
      done_at[b]          = NEVER;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      tracker_free[t]    = 1'b1;
      tracker_back_at[t] = NEVER;
    end
    list_events.delete();
    taken_q.delete();
    victim_due  = 1'b0;
    last_replay = 1'b0;
    soon_least  = BI_ENTRIES;
    soon_most   = BI_ENTRIES;
  endtask

  task automatic quiet_inputs();
    take_bi         = 1'b0;
    commit_valid    = 1'b0;
    commit          = '0;
    list_nonempty   = '0;
    handoff_ready   = 1'b0;
    bi_job_ready    = 1'b0;
    snp_done        = '0;
    snp_dirty       = '0;
    mwr_ready       = 1'b0;
    mwr_taken_valid = 1'b0;
    mwr_taken_htid  = '0;
  endtask

  // Reset is raised a moment after an edge, in the middle of whatever is running.
  task automatic apply_reset();
    rst_n = 1'b0;
    quiet_inputs();
    repeat (3) begin
      @(negedge clk);
      if ({bi_job_valid, mwr_valid, list_move_valid, handoff_valid, free_valid, owner_valid,
           bw_charge} != '0)
        fail("a valid output is high in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_models();
  endtask

  task automatic set_knobs(int take, int link, int ready, int done_max, int zero_sharers, int gift);
    take_percent          = take;
    link_percent          = link;
    job_ready_percent     = ready;
    mwr_ready_percent     = ready;
    handoff_ready_percent = ready;
    done_latency_min      = 0;
    done_latency_max      = done_max;
    late_link_percent     = 30;
    done_link_percent     = 0;
    taken_delay_max       = 12;
    zero_sharer_percent   = zero_sharers;
    gift_percent          = gift;
    replay_delay_max      = 12;
  endtask

  // TESTS
  task automatic test_random(int cycles, string phase);
    takes_on = 1'b1;
    wait_cycles(cycles);
    wait_idle(4000, phase);
  endtask

  // With every job taken at once and slow answers, every entry must be snooping together.
  task automatic test_concurrency();
    set_knobs(100, 0, 100, 0, 0, 0);
    done_latency_min = 200;
    max_busy         = 0;
    max_snooping     = 0;
    takes_on         = 1'b1;
    wait_cycles(400);
    $display("concurrency: %0d of %0d entries busy, %0d snooping at once", max_busy, BI_ENTRIES,
             max_snooping);
    if (max_busy != BI_ENTRIES || max_snooping != BI_ENTRIES)
      fail($sformatf("only %0d entries snooped at once, not %0d", max_snooping, BI_ENTRIES));
    wait_idle(4000, "concurrency");
  endtask

  // LINKs at the last legal cycle of every entry
  task automatic test_late_links();
    int late_before;
    late_before = late_links;
    set_knobs(30, 0, 80, 20, 30, 20);
    late_link_percent = 100;
    takes_on = 1'b1;
    repeat (1500) begin
      tick();
    end
    wait_idle(4000, "late links");
    if (late_links == late_before) fail("no LINK reached an entry at the end of its window");
  endtask

  // LINKs in the cycle that a clean snoop ends, before the entry has a list
  task automatic test_links_at_done();
    int done_before;
    done_before = done_links;
    set_knobs(40, 0, 80, 20, 0, 0);
    done_link_percent = 100;
    takes_on = 1'b1;
    repeat (1500) begin
      tick();
    end
    wait_idle(4000, "links at snoop ends");
    done_link_percent = 0;
    if (done_links == done_before) fail("no LINK reached an entry in the cycle of its snoop end");
  endtask

  // Every victim a gifted way, so each charge goes to a parked tracker whose
  // partition differs from its giver's.
  task automatic test_gift_charges();
    int gift_before;
    gift_before = gift_charges;
    set_knobs(60, 5, 70, 20, 0, 100);
    takes_on = 1'b1;
    repeat (1500) begin
      tick();
    end
    wait_idle(4000, "gift charges");
    $display("gift charges: %0d writes charged to the parked tracker's partition",
             gift_charges - gift_before);
    if (gift_charges - gift_before < 20) fail("too few writes of gifted ways were charged");
  endtask

  // Reset with entries in every step, then a take in the first cycle after reset.
  task automatic test_reset_mid_traffic();
    set_knobs(60, 10, 60, 30, 20, 20);
    takes_on = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_cycles(60 + $urandom_range(200));
      if (count_busy() < 3) fail("reset test started with too few busy entries");
      apply_reset();
      if (!bi_free_ok || int'(bi_free_id) != TRACKERS) fail("entry 0 not offered after reset");
      takes_on = 1'b1;
      take_percent = 100;
      step();
      if (!take_bi) fail("no take in the first cycle after reset");
      take_percent = 60;
    end
    wait_idle(4000, "reset in mid-traffic");
  endtask

  // MAIN
  initial begin
    errors      = 0;
    cycle       = 0;
    lives       = 0;
    jobs        = 0;
    writes      = 0;
    replays     = 0;
    relinks     = 0;
    handoffs    = 0;
    frees       = 0;
    gifts       = 0;
    links       = 0;
    late_links  = 0;
    done_links  = 0;
    early_links = 0;
    charges     = 0;
    gift_charges = 0;
    takes_on    = 1'b0;
    set_knobs(50, 8, 70, 40, 25, 20);
    apply_reset();

    // a take in the first cycle out of reset
    takes_on     = 1'b1;
    take_percent = 100;
    step();
    if (!take_bi) fail("no take in the first cycle after reset");

    set_knobs(50, 8, 70, 40, 25, 20);
    test_random(3000, "random traffic");
    set_knobs(90, 20, 30, 80, 10, 40);
    test_random(3000, "busy entries under backpressure");
    set_knobs(20, 3, 100, 5, 60, 10);
    test_random(2000, "short lives");
    test_concurrency();
    test_late_links();
    test_links_at_done();
    test_gift_charges();
    test_reset_mid_traffic();

    $display(
        "%0d lives: %0d jobs, %0d writes, %0d gifts, %0d LINKs (%0d in the cycle after the commit, %0d at the end of the window, %0d after leaving the owner view), %0d handoffs, %0d replays, %0d frees",
        lives, jobs, writes, gifts, links, early_links, late_links, relinks, handoffs, replays,
        frees);
    $display("%0d writes charged, %0d of them for gifted ways", charges, gift_charges);
    if (jobs == 0 || writes == 0 || gifts == 0 || handoffs == 0 || replays == 0 || frees == 0 ||
        early_links == 0 || relinks == 0)
      fail("a step of the engine was never exercised");
    if (errors == 0) begin
      $display("PASS tb_bi_engine (%0d cycles)", cycle);
    end else begin
      $display("FAIL tb_bi_engine: %0d errors", errors);
      $fatal(1, "tb_bi_engine failed");
    end
    $finish;
  end

  // cycle watchdog: a passing run takes about 20,000 cycles
  initial begin
    #1_000_000;
    $fatal(1, "FAIL tb_bi_engine: cycle watchdog after 100,000 cycles");
  end

endmodule
