// Unit testbench of the snoop engine against a model of its job queue, flits and answer accounting.
`timescale 1ns / 1ps

module tb_rb_snoop_engine;
  import rb_pkg::*;

  localparam int CYCLE_LIMIT = 200000;
  localparam int OUT_OF_RANGE = (1 << HTID_W) - HTIDS;  // HTID values past the last one
  localparam int SIDE_BOUND = SNOOP_WAIT_LIMIT + 7;  // a side job alone
  localparam int SIDE_BOUND_BOTH = 2 * SIDE_BOUND + 1;  // beside a job on the other side port

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic         [SLICE_W-1:0] slice_id = 4'hb;
  logic                       job_valid;
  rb_snp_job_t                job;
  logic                       bi_job_valid;
  logic                       bi_job_ready;
  rb_snp_job_t                bi_job;
  logic                       late_job_valid;
  logic                       late_job_ready;
  rb_snp_job_t                late_job;
  logic                       skip_grant;
  logic                       snp_valid;
  logic                       snp_ready;
  rb_snp_flit_t               snp;
  logic                       rsp_next_valid;
  rb_rsp_flit_t               rsp_next;
  logic                       rsp_ev_valid;
  rb_rsp_flit_t               rsp_ev;
  logic                       rsp_take;
  logic                       dat_hdr_valid;
  rb_dat_hdr_t                dat_hdr;
  logic                       dat_take;
  logic                       dat_ev_valid;
  rb_dat_hdr_t                dat_ev;
  logic         [  HTIDS-1:0] busy;
  logic         [  HTIDS-1:0] done;
  logic         [  HTIDS-1:0] data;
  logic         [  HTIDS-1:0] dirty;
  logic         [  HTIDS-1:0] fwd_failed;

  rb_snoop_engine u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (slice_id),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .bi_job_valid_i  (bi_job_valid),
      .bi_job_ready_o  (bi_job_ready),
      .bi_job_i        (bi_job),
      .late_job_valid_i(late_job_valid),
      .late_job_ready_o(late_job_ready),
      .late_job_i      (late_job),
      .skip_grant_o    (skip_grant),
      .snp_valid_o     (snp_valid),
      .snp_ready_i     (snp_ready),
      .snp_o           (snp),
      .rsp_next_valid_i(rsp_next_valid),
      .rsp_next_i      (rsp_next),
      .rsp_ev_valid_i  (rsp_ev_valid),
      .rsp_ev_i        (rsp_ev),
      .rsp_take_o      (rsp_take),
      .dat_hdr_valid_i (dat_hdr_valid),
      .dat_hdr_i       (dat_hdr),
      .dat_take_o      (dat_take),
      .dat_ev_valid_i  (dat_ev_valid),
      .dat_ev_i        (dat_ev),
      .busy_o          (busy),
      .done_o          (done),
      .data_o          (data),
      .dirty_o         (dirty),
      .fwd_failed_o    (fwd_failed)
  );

  // MODEL STATE
  typedef struct {
    rb_snp_job_t       job;
    logic [AGENTS-1:0] left;  // targets still to be snooped
  } queued_t;

  typedef struct {
    int           due;
    bit           is_dat;
    rb_rsp_flit_t rsp;
    rb_dat_hdr_t  hdr;
  } answer_t;

  queued_t job_queue[$];
  answer_t answers[$];
  logic [AGENTS-1:0] owed[HTIDS];
  int requester[HTIDS];
  bit requester_is_late[HTIDS];  // a late forward, retired by T's CompAck

  logic [HTIDS-1:0] live;
  logic [HTIDS-1:0] forward;
  logic [HTIDS-1:0] offer;
  logic [HTIDS-1:0] flag_data;
  logic [HTIDS-1:0] flag_dirty;
  logic [HTIDS-1:0] flag_failed;
  logic [HTIDS-1:0] done_due;
  int start_agent;

  // A data header taken in the previous cycle, whose event is due now
  bit claim_valid;
  int claim_htid;
  int claim_agent;

  // A header that a tracker takes, whose event the engine must ignore
  bit other_event;
  rb_dat_hdr_t event_hdr;

  // KNOBS
  bit in_reset = 1'b1;
  int job_pct = 40;
  int bi_pct = 10;
  int late_pct = 10;
  int ready_pct = 100;
  int bad_pct = 8;
  int max_latency = 20;
  int fwd_success_pct = 60;
  int max_targets = AGENTS;
  bit single_only = 1'b0;
  bit answers_on = 1'b1;
  bit jobs_on = 1'b1;
  bit first_job = 1'b0;  // force a job in the next cycle

  // Answers and jobs that a directed test places in the next cycle
  bit forced_rsp_valid = 1'b0;
  rb_rsp_flit_t forced_rsp;
  bit forced_dat_valid = 1'b0;
  rb_dat_hdr_t forced_dat;
  bit forced_job_valid = 1'b0;
  rb_snp_job_t forced_job;

  // Per-cycle test state
  int rsp_bad_kind;  // kind of unexpected answer on each lane, or -1
  int dat_bad_kind;
  bit rsp_collision;
  bit collision_dat_valid;  // data header that meets this cycle's SnpResp
  rb_dat_hdr_t collision_dat;

  // The RSP lane is drawn a cycle ahead, because the engine sees each event
  // on rsp_next a cycle before it arrives.
  int next_bad_kind = -1;
  bit next_collision = 1'b0;
  bit next_collision_dat_valid = 1'b0;
  rb_dat_hdr_t next_collision_dat;
  bit bi_accepted = 1'b0;
  int bi_wait = 0;
  bit late_accepted = 1'b0;
  int late_wait = 0;
  bit held_valid = 1'b0;
  rb_snp_flit_t held_flit;

  // ARBITER AND FILTER MODEL
  // Tracker jobs come from the F5 commit. The model has a request for every
  // slot, so each cycle that is neither held nor skipped grants one, and a
  // job may be driven only in a cycle whose F5 slot is full. A skip request
  // is kept until the next cycle without a hold, which grants nothing. A
  // hold stalls A1 and F1 and sends an empty slot on to F2.
  int hold_pct = 0;
  bit pipe_hold = 1'b0;
  bit pipe_skip = 1'b0;  // skip request seen in the cycle
  bit pipe_owed = 1'b0;
  bit pipe_a1 = 1'b1;
  bit pipe_f1 = 1'b1;
  bit pipe_f2 = 1'b1;
  bit pipe_f3 = 1'b1;
  bit pipe_f4 = 1'b1;
  bit pipe_f5 = 1'b1;

  // SIDE JOB WAITS
  int bi_age = 0;  // cycles the BI job has waited untaken
  int late_age = 0;
  bit bi_beside = 1'b0;  // a late job waited at some point beside it
  bit late_beside = 1'b0;
  bit bi_was_waiting = 1'b0;
  bit late_was_waiting = 1'b0;
  bit bi_over = 1'b0;  // its bound has been reported
  bit late_over = 1'b0;
  bit slot_check = 1'b0;  // every full slot must carry a tracker job
  int side_count = 0;  // cycles in a row with a side job waiting untaken

  // COUNTS
  int cycle = 0;
  int errors = 0;
  int flits = 0;
  int jobs_taken = 0;
  int bi_taken = 0;
  int late_taken = 0;
  int late_forwards = 0;  // late forwards served by the holder, retired by T's CompAck
  int offers_sent = 0;
  int offers_answered = 0;
  int offers_accepted = 0;
  int side_both = 0;  // cycles in which a BI and a late job both waited
  int dones = 0;
  int double_dones = 0;
  int rsp_taken = 0;
  int dat_taken = 0;
  int dirty_answers = 0;
  int fwd_successes = 0;
  int fwd_failures = 0;
  int bad_sent[20];
  int bad_refused[20];
  int collisions = 0;
  int other_events = 0;
  int idle_starts = 0;
  int resets = 0;
  int first_jobs = 0;  // jobs in the first cycle after a reset
  int abandoned = 0;  // jobs open at a reset
  int skip_requests = 0;
  int missed_slots = 0;  // full slots with no free HTID for a tracker job
  int bi_wait_max[2] = '{0, 0};  // alone, beside a late job
  int late_wait_max[2] = '{0, 0};
  int bound_waits[2] = '{0, 0};  // side jobs taken after waiting past the limit

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic bit is_forward(rb_snp_op_e op);
    return (op == SNP_SHARED_FWD) || (op == SNP_UNIQUE_FWD);
  endfunction

  function automatic bit is_offer(rb_snp_op_e op);
    return (op == SNP_STASH_SHARED) || (op == SNP_STASH_UNIQUE);
  endfunction

  function automatic int random_agent();
    return $urandom_range(AGENTS - 1);
  endfunction

  function automatic int count_ones(logic [AGENTS-1:0] bits);
    int total = 0;
    for (int a = 0; a < AGENTS; a++) total += bits[a];
    return total;
  endfunction

  // A bit still owed, without the one whose data answer is in flight
  function automatic bit owes(int htid, int agent);
    if (htid >= HTIDS) return 1'b0;
    if (claim_valid && claim_htid == htid && claim_agent == agent) return 1'b0;
    return owed[htid][agent];
  endfunction

  // PA[47:6] of a slice-local line: the slice number sits in PA[15:12].
  function automatic logic [PA_W-1:OFFSET_W] line_address(logic [LINE_W-1:0] line);
    logic [PA_W-1:OFFSET_W] address;
    address[SLICE_LSB-1:OFFSET_W] = line[SLICE_LSB-OFFSET_W-1:0];
    address[SLICE_LSB+SLICE_W-1:SLICE_LSB] = slice_id;
    address[PA_W-1:SLICE_LSB+SLICE_W] = line[LINE_W-1:SLICE_LSB-OFFSET_W];
    return address;
  endfunction

  // JOB GENERATION
  function automatic rb_snp_job_t make_job(int htid, bit from_bi);
    rb_snp_job_t result;
    int          choice;
    int          count;
    result.htid       = HTID_W'(htid);
    result.line       = {$urandom, $urandom};
    result.fwd_agent  = AGENT_W'(random_agent());
    result.fwd_txn_id = TXN_W'($urandom);
    result.data_valid = 1'b0;
    result.data_agent = AGENT_W'(random_agent());  // ignored unless data_valid
    result.targets    = '0;
    choice            = from_bi ? 99 : $urandom_range(99);
    if (choice < 20) result.op = SNP_SHARED_FWD;
    else if (choice < 40) result.op = SNP_UNIQUE_FWD;
    else if (choice < 50) result.op = SNP_ONCE;
    else if (choice < 55) result.op = SNP_STASH_SHARED;
    else if (choice < 60) result.op = SNP_STASH_UNIQUE;
    else result.op = SNP_UNIQUE;
    if (is_forward(result.op) || is_offer(result.op) || result.op == SNP_ONCE || single_only) begin
      count = 1;
    end else begin
      choice = $urandom_range(99);
      if (choice < 45) count = $urandom_range(1, 3);
      else if (choice < 85) count = $urandom_range(1, AGENTS / 2);
      else count = $urandom_range(AGENTS / 2, AGENTS);
      if (count > max_targets) count = max_targets;
    end
    while (count_ones(result.targets) < count) result.targets[random_agent()] = 1'b1;
    if (is_forward(result.op)) begin
      // the requester is never the holder it is served by
      while (result.targets[result.fwd_agent]) result.fwd_agent = AGENT_W'(random_agent());
    end
    if (result.op == SNP_UNIQUE && !from_bi && $urandom_range(99) < 40) begin
      result.data_valid = 1'b1;
      do result.data_agent = AGENT_W'(random_agent()); while (!result.targets[result.data_agent]);
    end
    return result;
  endfunction

  // A late job names one target of a tracker: an offer to T, or a SnpSharedFwd
  // to a holder P that serves T, whose CompAck retires it.
  function automatic rb_snp_job_t make_late_job(int htid);
    rb_snp_job_t result;
    int          choice = $urandom_range(99);
    result                         = '0;
    result.htid                    = HTID_W'(htid);
    result.line                    = {$urandom, $urandom};
    result.targets[random_agent()] = 1'b1;
    if (choice < 35) begin
      result.op = SNP_STASH_SHARED;
    end else if (choice < 70) begin
      result.op = SNP_STASH_UNIQUE;
    end else begin
      result.op         = SNP_SHARED_FWD;
      result.fwd_txn_id = TXN_W'($urandom);
      do result.fwd_agent = AGENT_W'(random_agent()); while (result.targets[result.fwd_agent]);
    end
    return result;
  endfunction

  function automatic int free_htid(int low, int high, int exclude);
    int candidates[$];
    for (int h = low; h <= high; h++) begin
      if (!live[h] && h != exclude) candidates.push_back(h);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // ANSWERS
  // The holder answers a snoop by the rules for its opcode, some cycles later.
  task automatic schedule_answer(rb_snp_flit_t flit);
    answer_t answer;
    int      choice = $urandom_range(99);
    answer.due        = cycle + $urandom_range(1, max_latency);
    answer.is_dat     = 1'b0;
    answer.rsp        = '0;
    answer.rsp.opcode = RSP_SNP_RESP;
    answer.rsp.agent  = flit.tgt;
    answer.rsp.htid   = flit.htid;
    answer.rsp.txn_id = TXN_W'($urandom);
    answer.rsp.state  = ST_I;
    answer.hdr        = '0;
    answer.hdr.opcode = DAT_SNP_RESP_DATA;
    answer.hdr.agent  = flit.tgt;
    answer.hdr.htid   = flit.htid;
    answer.hdr.txn_id = TXN_W'($urandom);
    answer.hdr.dirty  = $urandom_range(1);
    answer.hdr.state  = (flit.opcode == SNP_ONCE) ? (answer.hdr.dirty ? ST_O : ST_S) : ST_I;
    case (flit.opcode)
      SNP_SHARED_FWD, SNP_UNIQUE_FWD: begin
        if (choice < fwd_success_pct) begin
          answer.rsp.opcode = RSP_COMP_ACK;
          answer.rsp.agent  = flit.fwd_agent;
          answer.rsp.txn_id = flit.fwd_txn_id;
        end else begin
          answer.rsp.fwd_failed = 1'b1;
        end
      end
      SNP_STASH_SHARED, SNP_STASH_UNIQUE: begin
        answer.rsp.shared_credit = (choice < 50);  // stash_accept
        offers_sent++;
      end
      SNP_ONCE:        answer.is_dat = (choice < 70);
      SNP_UNIQUE_DATA: answer.is_dat = (choice < 80);
      default:         answer.is_dat = (choice < 50);
    endcase
    answers.push_back(answer);
  endtask

  function automatic rb_rsp_flit_t snoop_response(int agent, int htid);
    rb_rsp_flit_t flit = '0;
    flit.opcode = RSP_SNP_RESP;
    flit.agent  = AGENT_W'(agent);
    flit.htid   = HTID_W'(htid);
    return flit;
  endfunction

  function automatic rb_dat_hdr_t dirty_data(int agent, int htid);
    return '{
        opcode: DAT_SNP_RESP_DATA,
        agent: AGENT_W'(agent),
        htid: HTID_W'(htid),
        txn_id: '0,
        state: ST_I,
        dirty: 1'b1,
        poison: 1'b0
    };
  endfunction

  // First answer on one lane that is due by the given cycle, or -1
  function automatic int due_answer(bit is_dat, int by);
    foreach (answers[i]) begin
      if (answers[i].is_dat == is_dat && answers[i].due <= by) return i;
    end
    return -1;
  endfunction

  function automatic void forget_answers(int htid);
    for (int i = answers.size() - 1; i >= 0; i--) begin
      if ((answers[i].is_dat ? int'(answers[i].hdr.htid) : int'(answers[i].rsp.htid)) == htid) begin
        answers.delete(i);
      end
    end
  endfunction

  function automatic int busy_offer();
    int candidates[$];
    for (int h = 0; h < HTIDS; h++) if (live[h] && offer[h]) candidates.push_back(h);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Picks a busy HTID matching the wish for a forward job, or -1.
  function automatic int busy_htid(int want_forward);
    int candidates[$];
    for (int h = 0; h < HTIDS; h++) begin
      if (live[h] && (want_forward < 0 || forward[h] == want_forward[0])) candidates.push_back(h);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int owed_agent(int htid);
    int candidates[$];
    for (int a = 0; a < AGENTS; a++) if (owes(htid, a)) candidates.push_back(a);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int not_owed_agent(int htid);
    int candidates[$];
    for (int a = 0; a < AGENTS; a++) if (!owed[htid][a]) candidates.push_back(a);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int idle_or_outside();
    int htid;
    if (OUT_OF_RANGE > 0 && $urandom_range(2) == 0) return HTIDS + $urandom_range(OUT_OF_RANGE - 1);
    htid = free_htid(0, HTIDS - 1, -1);
    if (htid < 0 && OUT_OF_RANGE > 0) htid = HTIDS;
    return htid;
  endfunction

  // Builds an RSP flit that the engine must refuse, of kind 0 to 9, or
  // returns 0 when the model state allows none of that kind now.
  function automatic bit make_bad_rsp(int kind, output rb_rsp_flit_t flit);
    int htid = -1;
    int agent = -1;
    flit        = '0;
    flit.txn_id = TXN_W'($urandom);
    flit.opcode = RSP_SNP_RESP;
    case (kind)
      0: begin  // SnpResp from an agent that owes nothing
        htid = busy_htid(-1);
        if (htid >= 0) agent = not_owed_agent(htid);
        if (htid >= 0 && agent >= 0) flit.fwd_failed = forward[htid];
      end
      1: begin  // SnpResp to an idle or unknown HTID
        htid = idle_or_outside();
        agent = random_agent();
        flit.fwd_failed = $urandom_range(1);
      end
      2: begin  // SnpResp without fwd_failed to a forward
        htid = busy_htid(1);
        if (htid >= 0) agent = owed_agent(htid);
      end
      3: begin  // SnpResp with fwd_failed to a job that is not a forward
        htid = busy_htid(0);
        if (htid >= 0) agent = owed_agent(htid);
        flit.fwd_failed = 1'b1;
      end
      4: begin  // CompAck to a job that is not a forward
        htid        = busy_htid(0);
        agent       = random_agent();
        flit.opcode = RSP_COMP_ACK;
      end
      5: begin  // CompAck to a forward from another agent than the requester
        htid        = busy_htid(1);
        flit.opcode = RSP_COMP_ACK;
        if (htid >= 0) begin
          do agent = random_agent(); while (agent == requester[htid]);
        end
      end
      6: begin  // CompAck to an idle or unknown HTID
        htid        = idle_or_outside();
        agent       = random_agent();
        flit.opcode = RSP_COMP_ACK;
      end
      7: begin  // home-to-agent opcodes from an agent that is owed
        htid = busy_htid(-1);
        if (htid >= 0) agent = owed_agent(htid);
        case ($urandom_range(
            2
        ))
          0: flit.opcode = RSP_COMP;
          1: flit.opcode = RSP_DATA_PULL;
          default: flit.opcode = RSP_CREDIT_GRANT;
        endcase
        flit.fwd_failed = $urandom_range(1);
      end
      8: begin  // SnpResp from the agent whose data is in flight
        if (claim_valid) begin
          htid  = claim_htid;
          agent = claim_agent;
        end
      end
      default: begin  // SnpResp with fwd_failed from the target of an offer
        htid = busy_offer();
        if (htid >= 0) agent = owed_agent(htid);
        flit.fwd_failed    = 1'b1;
        flit.shared_credit = $urandom_range(1);
      end
    endcase
    if (htid < 0 || agent < 0) return 1'b0;
    flit.htid  = HTID_W'(htid);
    flit.agent = AGENT_W'(agent);
    return 1'b1;
  endfunction

  // Builds a DAT header that the engine must refuse, of kind 0 to 5.
  function automatic bit make_bad_dat(int kind, output rb_dat_hdr_t hdr);
    int htid = -1;
    int agent = -1;
    hdr        = '0;
    hdr.opcode = DAT_SNP_RESP_DATA;
    hdr.dirty  = $urandom_range(1);
    hdr.txn_id = TXN_W'($urandom);
    case (kind)
      0: begin  // from an agent that owes nothing
        htid = busy_htid(0);
        if (htid >= 0) agent = not_owed_agent(htid);
      end
      1: begin  // to an idle or unknown HTID
        htid  = idle_or_outside();
        agent = random_agent();
      end
      2: begin  // data to a forward
        htid = busy_htid(1);
        if (htid >= 0) agent = owed_agent(htid);
      end
      3: begin  // other data opcodes from an agent that is owed
        htid = busy_htid(0);
        if (htid >= 0) agent = owed_agent(htid);
        case ($urandom_range(
            2
        ))
          0: hdr.opcode = DAT_COMP_DATA;
          1: hdr.opcode = DAT_COPY_BACK;
          default: hdr.opcode = DAT_ATOMIC_DATA;
        endcase
      end
      4: begin  // a second answer from the agent whose data is in flight
        if (claim_valid) begin
          htid  = claim_htid;
          agent = claim_agent;
        end
      end
      default: begin  // data from the target of an offer
        htid = busy_offer();
        if (htid >= 0) agent = owed_agent(htid);
      end
    endcase
    if (htid < 0 || agent < 0) return 1'b0;
    hdr.htid  = HTID_W'(htid);
    hdr.agent = AGENT_W'(agent);
    return 1'b1;
  endfunction

  // DRIVE
  // Inputs change at the falling edge; a BI job stays until it is taken.
  task automatic drive();
    int htid;
    int due;
    rsp_ev_valid = rsp_next_valid;
    rsp_ev = rsp_next;
    rsp_bad_kind = next_bad_kind;
    rsp_collision = next_collision;
    collision_dat_valid = next_collision_dat_valid;
    collision_dat = next_collision_dat;
    rsp_next_valid = 1'b0;
    rsp_next = '0;
    next_bad_kind = -1;
    next_collision = 1'b0;
    next_collision_dat_valid = 1'b0;
    dat_hdr_valid = 1'b0;
    dat_hdr = '0;
    dat_bad_kind = -1;

    // data event of a header taken last cycle
    dat_ev_valid = claim_valid || other_event;
    dat_ev = dat_ev_valid ? event_hdr : rb_dat_hdr_t'($bits(rb_dat_hdr_t)'($urandom));

    // arbiter and filter, one cycle on
    pipe_f5 = pipe_f4;
    pipe_f4 = pipe_f3;
    pipe_f3 = pipe_f2;
    pipe_f2 = pipe_f1 && !pipe_hold;
    if (!pipe_hold) begin
      pipe_f1 = pipe_a1;
      pipe_a1 = !pipe_owed;
    end
    pipe_owed = pipe_skip || (pipe_owed && pipe_hold);
    pipe_hold = ($urandom_range(99) < hold_pct);

    // tracker job
    job_valid = 1'b0;
    job = rb_snp_job_t'($bits(rb_snp_job_t)'({$urandom, $urandom, $urandom, $urandom}));
    if (forced_job_valid) begin
      job_valid        = 1'b1;
      job              = forced_job;
      forced_job_valid = 1'b0;
    end else if (first_job || (pipe_f5 && jobs_on && $urandom_range(99) < job_pct)) begin
      htid = free_htid(0, TRACKERS - 1, late_job_valid ? int'(late_job.htid) : -1);
      if (htid >= 0) begin
        job_valid = 1'b1;
        job       = make_job(htid, 1'b0);
      end else if (slot_check) begin
        missed_slots++;
      end
    end
    if (first_job && job_valid) first_jobs++;
    first_job = 1'b0;

    // BI job, dropped after the edge that took it
    if (bi_accepted) bi_job_valid = 1'b0;
    bi_accepted = 1'b0;
    if (!bi_job_valid && jobs_on && $urandom_range(99) < bi_pct) begin
      htid = free_htid(TRACKERS, HTIDS - 1, -1);
      if (htid >= 0) begin
        bi_job_valid = 1'b1;
        bi_job       = make_job(htid, 1'b1);
      end
    end

    // late job, held until taken, on a tracker HTID that has no job
    if (late_accepted) late_job_valid = 1'b0;
    late_accepted = 1'b0;
    if (!late_job_valid && jobs_on && $urandom_range(99) < late_pct) begin
      htid = free_htid(0, TRACKERS - 1, job_valid ? int'(job.htid) : -1);
      if (htid >= 0) begin
        late_job_valid = 1'b1;
        late_job       = make_late_job(htid);
      end
    end

    snp_ready = ($urandom_range(99) < ready_pct);

    // RSP lane of the next cycle
    if (forced_rsp_valid) begin
      rsp_next_valid   = 1'b1;
      rsp_next         = forced_rsp;
      forced_rsp_valid = 1'b0;
    end else if (answers_on) begin
      if ($urandom_range(99) < bad_pct) begin
        int kind = $urandom_range(9);
        if (make_bad_rsp(kind, rsp_next)) begin
          rsp_next_valid = 1'b1;
          next_bad_kind  = kind;
        end
      end
      if (!rsp_next_valid) begin
        due = due_answer(1'b0, cycle);
        if (due >= 0) begin
          rsp_next_valid = 1'b1;
          rsp_next       = answers[due].rsp;
          answers.delete(due);
        end
      end
      // a SnpResp from the same agent joins a data header in one cycle
      if (!rsp_next_valid && $urandom_range(99) < 5) begin
        due = due_answer(1'b1, cycle + 1);
        if (due >= 0) begin
          next_collision_dat_valid = 1'b1;
          next_collision_dat       = answers[due].hdr;
          answers.delete(due);
          rsp_next_valid = 1'b1;
          rsp_next       = snoop_response(next_collision_dat.agent, next_collision_dat.htid);
          next_collision = 1'b1;
        end
      end
    end

    // DAT lane
    if (forced_dat_valid) begin
      dat_hdr_valid    = 1'b1;
      dat_hdr          = forced_dat;
      forced_dat_valid = 1'b0;
    end else if (collision_dat_valid) begin
      dat_hdr_valid = 1'b1;
      dat_hdr       = collision_dat;
    end else if (answers_on) begin
      if (rsp_ev_valid && rsp_bad_kind < 0 && rsp_ev.opcode == RSP_SNP_RESP &&
          !rsp_ev.fwd_failed && $urandom_range(
              99
          ) < 5) begin
        // the same agent answers twice in one cycle
        dat_hdr_valid = 1'b1;
        dat_hdr       = dirty_data(rsp_ev.agent, rsp_ev.htid);
        rsp_collision = 1'b1;
      end else if ($urandom_range(99) < bad_pct) begin
        int kind = $urandom_range(5);
        if (make_bad_dat(kind, dat_hdr)) begin
          dat_hdr_valid = 1'b1;
          dat_bad_kind  = kind;
        end
      end
      if (!dat_hdr_valid) begin
        due = due_answer(1'b1, cycle);
        if (due >= 0) begin
          dat_hdr_valid = 1'b1;
          dat_hdr       = answers[due].hdr;
          answers.delete(due);
        end
      end
    end
  endtask

  // EXPECTED TAKES
  function automatic bit expect_rsp_take();
    int htid = int'(rsp_ev.htid);
    int agent = int'(rsp_ev.agent);
    if (!rsp_ev_valid || htid >= HTIDS || !live[htid]) return 1'b0;
    if (rsp_ev.opcode == RSP_SNP_RESP)
      return owes(htid, agent) && (rsp_ev.fwd_failed == forward[htid]);
    if (rsp_ev.opcode == RSP_COMP_ACK) return forward[htid] && (agent == requester[htid]);
    return 1'b0;
  endfunction

  function automatic bit expect_dat_take(bit rsp_taken);
    int htid = int'(dat_hdr.htid);
    int agent = int'(dat_hdr.agent);
    if (!dat_hdr_valid || htid >= HTIDS || !live[htid]) return 1'b0;
    if (dat_hdr.opcode != DAT_SNP_RESP_DATA || forward[htid] || offer[htid] || !owes(htid, agent))
      return 1'b0;
    // a SnpResp from the same agent in the same cycle is taken first
    if (rsp_taken && rsp_ev.htid == dat_hdr.htid && rsp_ev.agent == dat_hdr.agent) return 1'b0;
    return 1'b1;
  endfunction

  // SIDE JOB BOUND
  // A side job is taken within SIDE_BOUND cycles of its valid rising, or
  // within SIDE_BOUND_BOTH cycles if a job on the other side port waited
  // beside it, because the two take turns.
  task automatic check_side_wait(input string port, input bit valid, input bit taken,
                                 input bit was_waiting, input bit other_valid, input int htid,
                                 inout int age, inout bit beside, inout bit over,
                                 inout int longest[2], inout int bound_count);
    int limit;
    if (valid) begin
      if (!was_waiting) begin
        age    = 0;
        beside = 1'b0;
        over   = 1'b0;
      end
      if (other_valid) beside = 1'b1;
      limit = beside ? SIDE_BOUND_BOTH : SIDE_BOUND;
      if (age > limit && !over) begin
        fail($sformatf("%s job on HTID %0d waited %0d cycles, bound %0d", port, htid, age, limit));
        over = 1'b1;
      end
      if (taken) begin
        if (age > longest[beside]) longest[beside] = age;
        if (age >= SNOOP_WAIT_LIMIT) bound_count++;
      end else begin
        age++;
      end
    end
  endtask

  task automatic check_side_waits();
    bit bi_in;
    bit late_in;
    bi_in   = bi_job_valid && bi_job_ready && !job_valid;
    late_in = late_job_valid && late_job_ready && !job_valid;

    // skip request, raised when side jobs have waited SNOOP_WAIT_LIMIT cycles
    if (skip_grant !== (side_count == SNOOP_WAIT_LIMIT)) begin
      fail($sformatf("skip_grant %b after %0d cycles with a side job waiting untaken", skip_grant,
                     side_count));
    end
    if ((bi_job_valid || late_job_valid) && !bi_in && !late_in) side_count++;
    else side_count = 0;

    check_side_wait("BI", bi_job_valid, bi_in, bi_was_waiting, late_job_valid, int'(bi_job.htid),
                    bi_age, bi_beside, bi_over, bi_wait_max, bound_waits[0]);
    check_side_wait("late", late_job_valid, late_in, late_was_waiting, bi_job_valid,
                    int'(late_job.htid), late_age, late_beside, late_over, late_wait_max,
                    bound_waits[1]);
    bi_was_waiting   = bi_job_valid && !bi_in;
    late_was_waiting = late_job_valid && !late_in;
  endtask

  // A side job left untaken in a cycle without a tracker job may wait one
  // more cycle at most, for its turn beside the other side port.
  task automatic check_free_cycle(input string port, input bit valid, input bit ready,
                                  inout int waited);
    if (valid && !job_valid && !ready) waited++;
    else waited = 0;
    if (waited > 1) fail($sformatf("%s job left waiting with no tracker job", port));
  endtask

  // CHECK AND UPDATE
  // Runs once the inputs of a cycle have settled, before its rising edge.
  task automatic evaluate();
    bit                      expect_rsp;
    bit                      expect_dat;
    bit                      ready_before;
    logic        [HTIDS-1:0] cleared = '0;
    rb_snp_job_t             taken_job;
    bit                      job_in = 1'b0;

    if (in_reset) begin
      if (snp_valid !== 1'b0) fail("snoop flit offered in reset");
      if (bi_job_ready !== 1'b0) fail("BI job port ready in reset");
      if (late_job_ready !== 1'b0) fail("late job port ready in reset");
      return;
    end

    // BI ready must not follow BI valid within the cycle
    ready_before = bi_job_ready;
    bi_job_valid = !bi_job_valid;
    #0.01;
    if (bi_job_ready !== ready_before) fail("BI ready depends on BI valid");
    bi_job_valid = !bi_job_valid;
    #0.01;
    ready_before   = late_job_ready;
    late_job_valid = !late_job_valid;
    #0.01;
    if (late_job_ready !== ready_before) fail("late ready depends on late valid");
    late_job_valid = !late_job_valid;
    #0.01;
    if (job_valid && bi_job_ready) fail("BI job port ready beside a tracker job");
    if (job_valid && late_job_ready) fail("late job port ready beside a tracker job");
    if (bi_job_valid && bi_job_ready && late_job_valid && late_job_ready) begin
      fail("BI and late jobs taken in one cycle");
    end
    if (bi_job_valid && late_job_valid && !job_valid) side_both++;
    pipe_skip = skip_grant;
    if (skip_grant) skip_requests++;
    check_side_waits();
    check_free_cycle("BI", bi_job_valid, bi_job_ready, bi_wait);
    check_free_cycle("late", late_job_valid, late_job_ready, late_wait);

    // answers
    expect_rsp = expect_rsp_take();
    expect_dat = expect_dat_take(expect_rsp);
    if (rsp_take !== expect_rsp) begin
      fail($sformatf(
           "rsp_take %b, expected %b (opcode %0d agent %0d htid %0d fwd_failed %b)",
           rsp_take,
           expect_rsp,
           rsp_ev.opcode,
           rsp_ev.agent,
           rsp_ev.htid,
           rsp_ev.fwd_failed
           ));
    end
    if (dat_take !== expect_dat) begin
      fail($sformatf(
           "dat_take %b, expected %b (opcode %0d agent %0d htid %0d)",
           dat_take,
           expect_dat,
           dat_hdr.opcode,
           dat_hdr.agent,
           dat_hdr.htid
           ));
    end
    // An unexpected answer drawn a cycle ahead can turn expected on arrival,
    // when a job starts on its HTID in between, and then counts as normal.
    if (rsp_bad_kind >= 0 && !expect_rsp) begin
      bad_sent[rsp_bad_kind]++;
      if (!rsp_take) bad_refused[rsp_bad_kind]++;
    end
    if (dat_bad_kind >= 0) begin
      bad_sent[10+dat_bad_kind]++;
      if (!dat_take) bad_refused[10+dat_bad_kind]++;
    end
    if (rsp_collision && expect_rsp && dat_hdr_valid && !expect_dat &&
        rsp_ev.htid == dat_hdr.htid && rsp_ev.agent == dat_hdr.agent) begin
      collisions++;
    end

    // data event of last cycle's header
    if (claim_valid) begin
      owed[claim_htid][claim_agent] = 1'b0;
      flag_data[claim_htid]         = 1'b1;
      if (event_hdr.dirty) flag_dirty[claim_htid] = 1'b1;
      cleared[claim_htid] = 1'b1;
    end
    if (other_event) other_events++;

    // SnpResp or CompAck
    if (expect_rsp) begin
      int htid = int'(rsp_ev.htid);
      rsp_taken++;
      if (rsp_ev.opcode == RSP_COMP_ACK) begin
        owed[htid] = '0;
        fwd_successes++;
        if (htid < TRACKERS && offer[htid] == 1'b0 && requester_is_late[htid]) late_forwards++;
      end else begin
        if (offer[htid]) begin
          offers_answered++;
          if (rsp_ev.shared_credit) offers_accepted++;
        end
        owed[htid][rsp_ev.agent] = 1'b0;
        if (rsp_ev.fwd_failed) begin
          flag_failed[htid] = 1'b1;
          fwd_failures++;
        end
      end
      cleared[htid] = 1'b1;
    end

    // this cycle's header, applied at its event
    claim_valid = expect_dat;
    other_event = 1'b0;
    if (expect_dat) begin
      claim_htid  = int'(dat_hdr.htid);
      claim_agent = int'(dat_hdr.agent);
      event_hdr   = dat_hdr;
      dat_taken++;
      if (dat_hdr.dirty) dirty_answers++;
    end else if (dat_hdr_valid && dat_hdr.opcode != DAT_SNP_RESP_DATA && $urandom_range(1)) begin
      // a tracker takes it
      other_event = 1'b1;
      event_hdr   = dat_hdr;
    end

    // completions, seen a cycle later
    done_due = '0;
    for (int h = 0; h < HTIDS; h++) begin
      if (cleared[h] && live[h] && owed[h] == '0) begin
        done_due[h] = 1'b1;
        live[h]     = 1'b0;
      end
    end

    // snoop flit, which holds while it waits for ready
    if (held_valid && snp !== held_flit) fail("snoop flit changed while it waited");
    held_valid = snp_valid && !snp_ready;
    held_flit  = snp;
    if (snp_valid !== (job_queue.size() != 0)) begin
      fail($sformatf("snp_valid %b with %0d jobs queued", snp_valid, job_queue.size()));
    end
    if (snp_valid && snp_ready && job_queue.size() != 0) begin
      rb_snp_flit_t expected = '0;
      rb_snp_job_t  head = job_queue[0].job;
      int           target = -1;
      for (int k = 0; k < AGENTS; k++) begin
        int agent = (start_agent + k) % AGENTS;
        if (job_queue[0].left[agent] && target < 0) target = agent;
      end
      expected.opcode = (head.data_valid && int'(head.data_agent) == target) ?
          SNP_UNIQUE_DATA : head.op;
      expected.tgt = AGENT_W'(target);
      expected.htid = head.htid;
      expected.addr = line_address(head.line);
      if (is_forward(head.op)) begin
        expected.fwd_agent  = head.fwd_agent;
        expected.fwd_txn_id = head.fwd_txn_id;
      end
      if (snp !== expected) begin
        fail($sformatf("flit %p, expected %p", snp, expected));
      end
      flits++;
      schedule_answer(expected);
      job_queue[0].left[target] = 1'b0;
      if (job_queue[0].left == '0) begin
        void'(job_queue.pop_front());
        start_agent = (start_agent + 1) % AGENTS;
      end
    end

    // job intake
    if (job_valid) begin
      taken_job = job;
      job_in    = 1'b1;
    end else if (bi_job_valid && bi_job_ready) begin
      taken_job   = bi_job;
      job_in      = 1'b1;
      bi_accepted = 1'b1;
      bi_taken++;
    end else if (late_job_valid && late_job_ready) begin
      taken_job     = late_job;
      job_in        = 1'b1;
      late_accepted = 1'b1;
      late_taken++;
    end
    if (job_in) begin
      int htid = int'(taken_job.htid);
      if (live[htid]) fail($sformatf("test chose busy HTID %0d", htid));
      if (job_queue.size() == 0) idle_starts++;
      owed[htid]              = taken_job.targets;
      live[htid]              = 1'b1;
      forward[htid]           = is_forward(taken_job.op);
      offer[htid]             = is_offer(taken_job.op);
      requester_is_late[htid] = late_accepted && is_forward(taken_job.op);
      requester[htid]         = int'(taken_job.fwd_agent);
      flag_data[htid]         = 1'b0;
      flag_dirty[htid]        = 1'b0;
      flag_failed[htid]       = 1'b0;
      job_queue.push_back('{job: taken_job, left: taken_job.targets});
      jobs_taken++;
    end
  endtask

  // Registered outputs, a cycle after the events that set them
  task automatic check_outputs();
    if (in_reset) begin
      if (done !== '0 || busy !== '0) fail("done or busy in reset");
      return;
    end
    if (done !== done_due) fail($sformatf("done %h, expected %h", done, done_due));
    if (busy !== live) fail($sformatf("busy %h, expected %h", busy, live));
    if (data !== flag_data) fail($sformatf("data %h, expected %h", data, flag_data));
    if (dirty !== flag_dirty) fail($sformatf("dirty %h, expected %h", dirty, flag_dirty));
    if (fwd_failed !== flag_failed) begin
      fail($sformatf("fwd_failed %h, expected %h", fwd_failed, flag_failed));
    end
    dones += $countones(done_due);
    if ($countones(done_due) > 1) double_dones++;
  endtask

  // One clock cycle, entered and left at the falling edge
  task automatic tick();
    check_outputs();
    drive();
    #0.5;
    evaluate();
    @(negedge clk);
    cycle++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  // RESET
  task automatic clear_model();
    job_queue.delete();
    answers.delete();
    foreach (owed[h]) owed[h] = '0;
    live                     = '0;
    forward                  = '0;
    offer                    = '0;
    flag_data                = '0;
    flag_dirty               = '0;
    flag_failed              = '0;
    done_due                 = '0;
    start_agent              = 0;
    claim_valid              = 1'b0;
    other_event              = 1'b0;
    forced_rsp_valid         = 1'b0;
    forced_dat_valid         = 1'b0;
    forced_job_valid         = 1'b0;
    rsp_next_valid           = 1'b0;
    next_bad_kind            = -1;
    next_collision           = 1'b0;
    next_collision_dat_valid = 1'b0;
  endtask

  // Reset asserted at a falling edge in the middle of whatever runs, then a
  // job in the first cycle after it.
  task automatic reset_dut(int cycles);
    rst_n          = 1'b0;
    in_reset       = 1'b1;
    job_valid      = 1'b0;
    bi_job_valid   = 1'b0;
    bi_accepted    = 1'b0;
    late_job_valid = 1'b0;
    late_accepted  = 1'b0;
    abandoned += $countones(live) + $countones(done_due);
    rsp_ev_valid  = 1'b0;
    dat_hdr_valid = 1'b0;
    dat_ev_valid  = 1'b0;
    clear_model();
    held_valid       = 1'b0;
    pipe_hold        = 1'b0;
    pipe_skip        = 1'b0;
    pipe_owed        = 1'b0;
    pipe_a1          = 1'b1;
    pipe_f1          = 1'b1;
    pipe_f2          = 1'b1;
    pipe_f3          = 1'b1;
    pipe_f4          = 1'b1;
    pipe_f5          = 1'b1;
    bi_was_waiting   = 1'b0;
    late_was_waiting = 1'b0;
    side_count       = 0;
    repeat (cycles) begin
      #0.5;
      evaluate();
      @(negedge clk);
      check_outputs();
      cycle++;
    end
    rst_n     = 1'b1;
    in_reset  = 1'b0;
    first_job = 1'b1;
    resets++;
  endtask

  // Runs with no new jobs until every job has finished.
  task automatic drain();
    int limit = 0;
    bit saved = jobs_on;
    jobs_on = 1'b0;
    while ((live != '0 || job_queue.size() != 0 || (bi_job_valid && !bi_accepted) ||
            (late_job_valid && !late_accepted)) &&
           limit < 5000) begin
      tick();
      limit++;
    end
    jobs_on = saved;
    if (live != '0 || job_queue.size() != 0) fail("jobs still open after the drain");
  endtask

  // KNOB SETTINGS
  task automatic default_knobs();
    single_only = 1'b0;
    bad_pct     = 8;
    bi_pct      = 10;
    late_pct    = 10;
    job_pct     = 40;
    max_latency = 20;
    max_targets = AGENTS;
  endtask

  // Single-target tracker jobs in every free slot, answered quickly
  task automatic stream_knobs();
    drain();
    single_only = 1'b1;
    bad_pct     = 0;
    job_pct     = 100;
    ready_pct   = 100;
    max_latency = 6;
  endtask

  // DIRECTED TESTS
  // An idle engine sends a job's first flit in the next cycle.
  int latency_max = 0;

  task automatic test_latency();
    rb_snp_job_t one_job;
    int          sent_at;
    drain();
    answers_on = 1'b0;
    jobs_on    = 1'b0;
    ready_pct  = 100;
    for (int trial = 0; trial < 20; trial++) begin
      int htid = free_htid(0, TRACKERS - 1, -1);
      forced_job       = make_job(htid, 1'b0);
      forced_job_valid = 1'b1;
      tick();
      sent_at = -1;
      for (int wait_cycles = 1; wait_cycles <= 4 && sent_at < 0; wait_cycles++) begin
        if (snp_valid) sent_at = wait_cycles;
        tick();
      end
      if (sent_at != 1) fail($sformatf("first flit %0d cycles after the job", sent_at));
      if (sent_at > latency_max) latency_max = sent_at;
      while (job_queue.size() != 0) tick();
      answers_on = 1'b1;
      drain();
      answers_on = 1'b0;
    end
    answers_on = 1'b1;
    jobs_on    = 1'b1;
  endtask

  // A SnpUnique to one agent, sent from an idle engine
  task automatic force_snoop_unique(int htid, int agent);
    forced_job            = make_job(htid, 1'b0);
    forced_job.op         = SNP_UNIQUE;
    forced_job.data_valid = 1'b0;
    forced_job.targets    = AGENTS'(1) << agent;
    forced_job_valid      = 1'b1;
    tick();
  endtask

  // An RSP answer and a data event close two HTIDs in one cycle.
  task automatic test_two_done();
    int earlier = double_dones;
    int first;
    int second;
    drain();
    answers_on = 1'b0;
    jobs_on    = 1'b0;
    first      = free_htid(0, TRACKERS - 1, -1);
    force_snoop_unique(first, 3);
    second = free_htid(0, TRACKERS - 1, first);
    force_snoop_unique(second, 5);
    while (job_queue.size() != 0) tick();
    forget_answers(first);
    forget_answers(second);
    // data header for the second, then its event beside the SnpResp of the
    // first, which is drawn a cycle ahead of its arrival
    forced_dat       = dirty_data(5, second);
    forced_dat_valid = 1'b1;
    forced_rsp       = snoop_response(3, first);
    forced_rsp_valid = 1'b1;
    tick();
    tick();
    tick();
    if (double_dones == earlier) fail("two HTIDs did not finish in one cycle");
    if (!data[second] || !dirty[second] || data[first]) fail("flags of the two finished HTIDs");
    answers_on = 1'b1;
    jobs_on    = 1'b1;
  endtask

  // A write stash to a line that every agent holds: the SnpUnique to all of
  // them, then the offer to T on the same HTID, which T answers a second time.
  // The offer's SnpResp counts whether it accepts or declines, and its txn_id
  // is T's own.
  task automatic test_offer_count();
    int          htid;
    int          target;
    int          answers_before;
    int          offers_before;
    int          accepted_before;
    int          late_before;
    int          waited;
    rb_snp_job_t snoop_all;
    for (int trial = 0; trial < 4; trial++) begin
      drain();
      jobs_on            = 1'b0;
      answers_on         = 1'b1;
      answers_before     = rsp_taken + dat_taken;
      offers_before      = offers_answered;
      accepted_before    = offers_accepted;
      htid               = free_htid(0, TRACKERS - 1, -1);
      snoop_all          = '0;
      snoop_all.htid     = HTID_W'(htid);
      snoop_all.op       = SNP_UNIQUE;
      snoop_all.targets  = '1;
      snoop_all.line     = {$urandom, $urandom};
      forced_job         = snoop_all;
      forced_job_valid   = 1'b1;
      tick();
      drain();

      // offer to T, answered by hand
      answers_on     = 1'b0;
      target         = random_agent();
      late_before    = late_taken;
      late_job       = '0;
      late_job.htid  = HTID_W'(htid);
      late_job.op    = SNP_STASH_UNIQUE;
      late_job.line  = snoop_all.line;
      late_job.targets[target] = 1'b1;
      late_job_valid = 1'b1;
      waited         = 0;
      while ((late_taken == late_before || job_queue.size() != 0) && waited < 200) begin
        tick();
        waited++;
      end
      if (waited >= 200) fail("the offer after a snoop of every agent was not sent");
      forget_answers(htid);
      forced_rsp               = snoop_response(target, htid);
      forced_rsp.state         = ST_I;
      forced_rsp.shared_credit = trial[0];  // stash_accept
      forced_rsp.txn_id        = trial[0] ? TXN_W'($urandom) : '0;
      forced_rsp_valid         = 1'b1;
      run(4);
      if (live[htid]) fail($sformatf("offer on HTID %0d still open after its answer", htid));
      answers_on = 1'b1;
      drain();
      if (rsp_taken + dat_taken - answers_before != AGENTS + 1) begin
        fail($sformatf("%0d answers taken for a snoop of every agent and an offer, expected %0d",
                       rsp_taken + dat_taken - answers_before, AGENTS + 1));
      end
      if (offers_answered - offers_before != 1 || offers_accepted - accepted_before != trial[0]) begin
        fail("the offer's answer was not counted with its accept bit");
      end
    end
    jobs_on = 1'b1;
  endtask

  // Single-target jobs every cycle leave at one flit per cycle.
  real throughput;

  task automatic test_stream();
    int flits_before;
    int jobs_before;
    int window = 3000;
    stream_knobs();
    bi_pct   = 0;
    late_pct = 0;
    run(50);
    flits_before = flits;
    jobs_before  = jobs_taken;
    run(window);
    throughput = real'(flits - flits_before) / real'(window);
    if (jobs_taken - jobs_before != window) fail("the stream ran short of free HTIDs");
    if (flits - flits_before != window) begin
      fail($sformatf("stream sent %0d flits in %0d cycles", flits - flits_before, window));
    end
    default_knobs();
  endtask

  // A tracker job in every full slot while BI and late jobs wait, first one
  // side port at a time, then both, then both under random filter holds.
  // Every side job must be taken within its bound.
  task automatic test_side_wait();
    int requests_before;
    int bi_before;
    int late_before;
    stream_knobs();
    slot_check      = 1'b1;
    requests_before = skip_requests;
    bi_before       = bi_taken;
    late_before     = late_taken;
    bi_pct          = 100;
    late_pct        = 0;
    run(1500);
    bi_pct   = 0;
    late_pct = 100;
    run(1500);
    bi_pct   = 100;
    late_pct = 100;
    run(2000);
    hold_pct = 10;
    run(3000);
    hold_pct   = 0;
    slot_check = 1'b0;
    if (missed_slots != 0) fail($sformatf("%0d full slots found no free HTID", missed_slots));
    if (skip_requests - requests_before < 300 || bi_taken - bi_before < 200 ||
        late_taken - late_before < 200) begin
      fail($sformatf("side wait: %0d skip requests, %0d BI and %0d late jobs taken",
                     skip_requests - requests_before, bi_taken - bi_before,
                     late_taken - late_before));
    end
    if (bound_waits[0] < 100 || bound_waits[1] < 100) begin
      fail($sformatf("only %0d BI and %0d late jobs waited out the limit", bound_waits[0],
                     bound_waits[1]));
    end
    default_knobs();
  endtask

  // MAIN
  initial begin
    job_valid      = 1'b0;
    bi_job_valid   = 1'b0;
    late_job_valid = 1'b0;
    late_job       = '0;
    snp_ready      = 1'b0;
    rsp_next_valid = 1'b0;
    rsp_ev_valid   = 1'b0;
    dat_hdr_valid  = 1'b0;
    dat_ev_valid   = 1'b0;
    foreach (bad_sent[i]) begin
      bad_sent[i]    = 0;
      bad_refused[i] = 0;
    end
    fork
      begin
        @(negedge clk);
        reset_dut(3);
        test_latency();
        run(10000);
        ready_pct = 35;
        job_pct   = 60;
        run(10000);
        ready_pct = 80;
        run(3000 + $urandom_range(500));
        reset_dut(2);
        run(10000);
        test_two_done();
        test_offer_count();
        max_targets = 2;
        job_pct     = 70;
        max_latency = 4;
        run(10000);
        default_knobs();
        test_stream();
        test_side_wait();
        ready_pct = 60;
        run(4000);
        // BI and late jobs waiting side by side, with no tracker job to take the cycle
        job_pct     = 0;
        bi_pct      = 100;
        late_pct    = 100;
        max_latency = 3;
        ready_pct   = 100;
        max_targets = 2;
        run(3000);
        ready_pct = 60;
        default_knobs();
        run(2000);
        drain();
        jobs_on = 1'b0;
        run(5);
      end
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $fatal(1, "FAIL: snoop_engine cycle watchdog");
      end
    join_any

    // activity floor, so that a quiet run cannot pass
    if (jobs_taken < 5000 || flits < 20000 || dones != jobs_taken - abandoned || bi_taken < 500) begin
      fail($sformatf(
           "activity: %0d jobs, %0d flits, %0d done, %0d open at a reset, %0d BI",
           jobs_taken,
           flits,
           dones,
           abandoned,
           bi_taken
           ));
    end
    if (fwd_successes < 200 || fwd_failures < 200 || dirty_answers < 200 || collisions < 20) begin
      fail($sformatf(
           "answers: %0d forwards served, %0d failed, %0d dirty, %0d collisions",
           fwd_successes,
           fwd_failures,
           dirty_answers,
           collisions
           ));
    end
    for (int kind = 0; kind < 16; kind++) begin
      if (bad_sent[kind] < 20)
        fail($sformatf("unexpected answer kind %0d sent only %0d times", kind, bad_sent[kind]));
      if (bad_refused[kind] != bad_sent[kind]) begin
        fail($sformatf(
             "unexpected answer kind %0d taken %0d times", kind, bad_sent[kind] - bad_refused[kind]
             ));
      end
    end
    if (late_taken < 500 || offers_answered < 200 || offers_accepted < 50 ||
        offers_answered - offers_accepted < 50 || late_forwards < 50 || side_both < 200) begin
      fail($sformatf(
           "late jobs: %0d taken, %0d offers answered, %0d accepted, %0d forwards served, %0d both waiting",
           late_taken,
           offers_answered,
           offers_accepted,
           late_forwards,
           side_both
           ));
    end
    if (double_dones < 2 || other_events < 50 || resets < 2 || first_jobs != resets) begin
      fail($sformatf(
           "%0d double completions, %0d tracker events, %0d resets, %0d first jobs",
           double_dones,
           other_events,
           resets,
           first_jobs
           ));
    end
    if (errors != 0) $fatal(1, "FAIL: snoop_engine with %0d errors", errors);
    $display("PASS: snoop_engine (%0d jobs, %0d flits, %0d unexpected answers refused, %0d cycles)",
             jobs_taken, flits, bad_refused.sum(), cycle);
    $display("%0d BI jobs, %0d forwards served and %0d failed, %0d data answers (%0d dirty)",
             bi_taken, fwd_successes, fwd_failures, dat_taken, dirty_answers);
    $display("%0d SnpResp or CompAck taken, %0d cycles with two completions, %0d double answers",
             rsp_taken, double_dones, collisions);
    $display("%0d jobs found the engine idle, %0d resets", idle_starts, resets);
    $display(
        "%0d late jobs, %0d offers answered (%0d accepted), %0d late forwards served, %0d cycles with BI and late jobs both waiting",
        late_taken, offers_answered, offers_accepted, late_forwards, side_both);
    $display(
        "throughput %.3f flits per cycle on single-target jobs, first flit %0d cycle after an idle job",
        throughput, latency_max);
    $display(
        "%0d skip requests, longest side wait %0d BI and %0d late alone, %0d and %0d beside the other",
        skip_requests, bi_wait_max[0], late_wait_max[0], bi_wait_max[1], late_wait_max[1]);
    $finish;
  end

endmodule
