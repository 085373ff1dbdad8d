// Snoop engine that expands snoop jobs into unicast flits and counts the answers per HTID.
`include "rb_assert.svh"

module rb_snoop_engine
  import rb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,

    // jobs
    input  logic        job_valid_i,
    input  rb_snp_job_t job_i,
    input  logic        bi_job_valid_i,
    output logic        bi_job_ready_o,
    input  rb_snp_job_t bi_job_i,
    input  logic        late_job_valid_i,
    output logic        late_job_ready_o,
    input  rb_snp_job_t late_job_i,
    output logic        skip_grant_o,

    // snoop flits to the egress
    output logic         snp_valid_o,
    input  logic         snp_ready_i,
    output rb_snp_flit_t snp_o,

    // answers, of which only the fields that decide a take are read
    input  logic         rsp_next_valid_i,  // rsp_ev_i of the next cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_rsp_flit_t rsp_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         rsp_ev_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_rsp_flit_t rsp_ev_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         rsp_take_o,        // read only with rsp_ev_valid_i
    input  logic         dat_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_dat_hdr_t  dat_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         dat_take_o,
    input  logic         dat_ev_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_dat_hdr_t  dat_ev_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // per HTID
    output logic [HTIDS-1:0] busy_o,
    output logic [HTIDS-1:0] done_o,
    output logic [HTIDS-1:0] data_o,
    output logic [HTIDS-1:0] dirty_o,
    output logic [HTIDS-1:0] fwd_failed_o
);

  localparam int JOB_W = $bits(rb_snp_job_t);
  localparam int WAIT_BOUND = SNOOP_WAIT_LIMIT + SKIP_TO_COMMIT;
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);

  // Number of set bits, saturated at three, as an adder tree.
  function automatic logic [1:0] count_to_three(logic [AGENTS-1:0] bits);
    logic [1:0] level[AGENTS];
    logic [2:0] sum;
    for (int i = 0; i < AGENTS; i++) begin
      level[i] = {1'b0, bits[i]};
    end
    for (int width = AGENTS; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        sum = {1'b0, level[2*i]} + {1'b0, level[2*i+1]};
        level[i] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
    return level[0];
  endfunction

  // Exactly one bit set. Written apart from count_to_three so that synthesis
  // does not share one tree behind the late load select.
  function automatic logic single_one(logic [AGENTS-1:0] bits);
    return (bits != '0) && ((bits & AGENTS'(bits_above(PREFIX_W'(bits), AGENTS))) == '0);
  endfunction

  function automatic logic [AGENT_W-1:0] index_of(logic [AGENTS-1:0] onehot);
    logic [AGENT_W-1:0] index;
    index = '0;
    for (int i = 0; i < AGENTS; i++) begin
      if (onehot[i]) index = index | AGENT_W'(i);
    end
    return index;
  endfunction

  function automatic logic is_forward(rb_snp_op_e op);
    return (op == SNP_SHARED_FWD) || (op == SNP_UNIQUE_FWD);
  endfunction

  function automatic logic is_offer(rb_snp_op_e op);
    return (op == SNP_STASH_SHARED) || (op == SNP_STASH_UNIQUE);
  endfunction

  // JOB INTAKE
  // BI and late jobs wait for a cycle without a tracker job, and for the first
  // cycle after reset, so that neither port accepts while the engine is in
  // reset. When both wait they take turns.
  logic        running_q;
  logic        late_turn_q;
  logic        bi_turn;
  logic        late_turn;
  logic        bi_take;
  logic        late_take;
  logic        side_take;
  logic        take_job;
  rb_snp_job_t side_job;
  rb_snp_job_t in_job;

  // Neither ready reads its own valid.
  assign bi_turn = !(late_job_valid_i && late_turn_q);
  assign late_turn = !(bi_job_valid_i && !late_turn_q);
  assign bi_job_ready_o = running_q && !job_valid_i && bi_turn;
  assign late_job_ready_o = running_q && !job_valid_i && late_turn;
  assign bi_take = bi_job_valid_i && bi_job_ready_o;
  assign late_take = late_job_valid_i && late_job_ready_o;
  assign side_take = bi_take || late_take;
  assign side_job = late_take ? late_job_i : bi_job_i;
  assign take_job = job_valid_i || side_take;
  assign in_job = job_valid_i ? job_i : side_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      late_turn_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (bi_take) begin
        late_turn_q <= 1'b1;
      end else if (late_take) begin
        late_turn_q <= 1'b0;
      end
    end
  end

  // SIDE JOB WAIT
  // Tracker jobs have no ready, so a side job that has waited
  // SNOOP_WAIT_LIMIT cycles asks the arbiter to leave out one grant. That
  // empty slot reaches the F5 commit SKIP_TO_COMMIT cycles later at the most,
  // because a filter hold only delays it by making empty slots of its own.
  logic              side_waiting;
  logic [WAIT_W-1:0] wait_q;  // cycles a side job has waited untaken
  logic              skip_grant_q;

  assign side_waiting = (bi_job_valid_i || late_job_valid_i) && !side_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      skip_grant_q <= 1'b0;
    end else begin
      if (!side_waiting) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
      skip_grant_q <= side_waiting && (wait_q == WAIT_W'(SNOOP_WAIT_LIMIT - 1));
    end
  end

  assign skip_grant_o = skip_grant_q;

  // JOB QUEUE
  // A job goes straight to the expansion register when nothing is queued
  // ahead of it, so an idle engine sends its first flit a cycle after the job.
  logic                     queue_push;
  logic                     queue_pop;
  logic                     queue_full;
  logic                     queue_valid;
  logic        [ JOB_W-1:0] queue_head;
  logic                     advance;
  logic                     load;
  rb_snp_job_t              load_job;

  logic                     current_valid_q;
  // The target vector is copied into remaining_q, so its own copy is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  rb_snp_job_t              current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [AGENTS-1:0] remaining_q;
  logic                     one_left_q;
  logic        [AGENTS-1:0] start_mask_q;  // agents at or above the start agent
  logic                     send;
  logic                     finish;

  assign send = current_valid_q && snp_ready_i;
  assign finish = send && one_left_q;
  assign advance = !current_valid_q || finish;
  // The pop is formed with snp_ready_i as the last input, because the queue
  // counters behind it leave little of the cycle.
  assign queue_pop = (queue_valid && !current_valid_q) ||
      (queue_valid && current_valid_q && one_left_q && snp_ready_i);
  assign load = advance && (queue_valid || take_job);
  assign queue_push = take_job && !(advance && !queue_valid);
  assign load_job = queue_valid ? rb_snp_job_t'(queue_head) : in_job;

  rb_ram_fifo #(
      .DEPTH(HTIDS),
      .WIDTH(JOB_W)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push),
      .push_data_i (in_job),
      .full_o      (queue_full),
      .pop_i       (queue_pop),
      .head_valid_o(queue_valid),
      .head_o      (queue_head),
      .count_o     ()
  );

  // EXPANSION
  logic [ AGENTS-1:0] start_masked;
  logic [ AGENTS-1:0] grant;
  logic [ AGENTS-1:0] remaining_d;
  logic [        1:0] left_count;
  logic               load_single;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   PA_W-1:0] line_pa;  // offset bits stay zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AGENT_W-1:0] target;

  assign start_masked = remaining_q & start_mask_q;
  assign grant = (|start_masked) ? AGENTS'(lowest_one(
      PREFIX_W'(start_masked), AGENTS
  )) : AGENTS'(lowest_one(
      PREFIX_W'(remaining_q), AGENTS
  ));
  assign target = index_of(grant);
  assign left_count = count_to_three(remaining_q);
  assign load_single = single_one(load_job.targets);
  assign remaining_d = load ? load_job.targets : remaining_q & ~grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      remaining_q     <= '0;
      one_left_q      <= 1'b0;
      start_mask_q    <= '1;
    end else begin
      if (advance) begin
        current_valid_q <= load;
      end
      if (load || send) begin
        remaining_q <= remaining_d;
      end
      if (load) begin
        one_left_q <= load_single;
      end else if (send) begin
        one_left_q <= (left_count == 2'd2);
      end
      if (finish) begin
        start_mask_q <= (start_mask_q[AGENTS-2:0] == '0) ? '1 : start_mask_q << 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      current_q <= load_job;
    end
  end

  // SNOOP FLIT
  assign line_pa = pa_of(current_q.line, slice_id_i);
  assign snp_valid_o = current_valid_q;

  always_comb begin
    snp_o = '0;
    snp_o.opcode = current_q.op;
    if (current_q.data_valid && (target == current_q.data_agent)) begin
      snp_o.opcode = SNP_UNIQUE_DATA;
    end
    snp_o.tgt  = target;
    snp_o.htid = current_q.htid;
    snp_o.addr = line_pa[PA_W-1:OFFSET_W];
    if (is_forward(current_q.op)) begin
      snp_o.fwd_agent  = current_q.fwd_agent;
      snp_o.fwd_txn_id = current_q.fwd_txn_id;
    end
  end

  // PER-HTID RECORDS
  logic [  HTIDS-1:0][ AGENTS-1:0] pending_q;
  logic [  HTIDS-1:0]              busy_q;
  logic [  HTIDS-1:0]              forward_q;
  logic [  HTIDS-1:0]              offer_q;  // answered by SnpResp only
  logic [  HTIDS-1:0][AGENT_W-1:0] requester_q;  // CompAck sender of a forward
  logic [  HTIDS-1:0]              done_q;
  logic [  HTIDS-1:0]              data_q;
  logic [  HTIDS-1:0]              dirty_q;
  logic [  HTIDS-1:0]              failed_q;

  // DAT VERDICT OF THE PREVIOUS CYCLE
  logic                            dat_take_q;
  logic [ HTID_W-1:0]              dat_htid_q;
  logic [AGENT_W-1:0]              dat_agent_q;
  logic                            dat_apply;

  assign dat_apply = dat_take_q && dat_ev_valid_i;

  // DAT JUDGEMENT
  // A data answer taken last cycle keeps its pending bit until its event, so a
  // second answer from that agent is refused. A SnpResp and a data header from
  // one agent for one HTID in the same cycle are one answer too many, and the
  // SnpResp is taken. For that HTID and agent a SnpResp without fwd_failed is
  // taken exactly when the header would be, so comparing the two flits stands
  // in for the SnpResp verdict. An offer is answered by a SnpResp alone, so
  // data to an offer is refused and logged as unexpected.
  logic              dat_in_flight;
  logic              dat_is_snoop;
  logic              dat_beaten;
  logic [ HTIDS-1:0] dat_match;
  logic [AGENTS-1:0] hdr_agent_bit;

  assign hdr_agent_bit = AGENTS'(1) << dat_hdr_i.agent;
  assign dat_in_flight = dat_take_q && (dat_htid_q == dat_hdr_i.htid) &&
      (dat_agent_q == dat_hdr_i.agent);
  assign dat_is_snoop = dat_hdr_valid_i && (dat_hdr_i.opcode == DAT_SNP_RESP_DATA) &&
      !dat_in_flight;
  assign dat_beaten = rsp_ev_valid_i && (rsp_ev_i.opcode == RSP_SNP_RESP) &&
      !rsp_ev_i.fwd_failed && (rsp_ev_i.htid == dat_hdr_i.htid) &&
      (rsp_ev_i.agent == dat_hdr_i.agent);

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      dat_match[h] = (dat_hdr_i.htid == HTID_W'(h)) && busy_q[h] && !forward_q[h] &&
          !offer_q[h] && (|(pending_q[h] & hdr_agent_bit));
    end
  end

  assign dat_take_o = dat_is_snoop && !dat_beaten && (|dat_match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_take_q <= 1'b0;
    end else begin
      dat_take_q <= dat_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take_o) begin
      dat_htid_q  <= dat_hdr_i.htid;
      dat_agent_q <= dat_hdr_i.agent;
    end
  end

  // ANSWER ACCOUNTING
  // The verdict on this cycle's RSP event was made a cycle ago. The empty
  // test is split around it: each HTID checks its vector without the
  // answering agent's bit, and the verdict only picks the result. Tracker and
  // BI and late jobs are decoded apart to keep the port select off the path
  // into the vectors.
  logic                          rsp_take_q;
  logic                          rsp_taken;
  logic                          rsp_is_ack;
  logic                          rsp_sets_failed;
  logic [AGENTS-1:0]             rsp_agent_bit;
  logic [AGENTS-1:0]             dat_agent_bit;
  logic [ HTIDS-1:0]             rsp_hit;
  logic [ HTIDS-1:0]             dat_hit;
  logic [ HTIDS-1:0]             tracker_hit;
  logic [ HTIDS-1:0]             bi_hit;
  logic [ HTIDS-1:0]             late_hit;
  logic [ HTIDS-1:0]             job_hit;
  logic [ HTIDS-1:0]             done_d;
  logic [ HTIDS-1:0][AGENTS-1:0] pending_d;
  logic [ HTIDS-1:0][AGENTS-1:0] after_dat;

  assign rsp_taken       = rsp_take_q && rsp_ev_valid_i;
  assign rsp_agent_bit   = AGENTS'(1) << rsp_ev_i.agent;
  assign dat_agent_bit   = AGENTS'(1) << dat_agent_q;
  assign rsp_is_ack      = rsp_ev_i.opcode == RSP_COMP_ACK;
  assign rsp_sets_failed = (rsp_ev_i.opcode == RSP_SNP_RESP) && rsp_ev_i.fwd_failed;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      logic rest_empty;
      logic rsp_empties;
      rsp_hit[h] = rsp_taken && (rsp_ev_i.htid == HTID_W'(h));
      dat_hit[h] = dat_apply && (dat_htid_q == HTID_W'(h));
      tracker_hit[h] = job_valid_i && (job_i.htid == HTID_W'(h));
      bi_hit[h] = bi_take && (bi_job_i.htid == HTID_W'(h));
      late_hit[h] = late_take && (late_job_i.htid == HTID_W'(h));
      job_hit[h] = tracker_hit[h] || bi_hit[h] || late_hit[h];
      after_dat[h] = dat_hit[h] ? pending_q[h] & ~dat_agent_bit : pending_q[h];
      rest_empty = (after_dat[h] & ~rsp_agent_bit) == '0;
      rsp_empties = rsp_is_ack || rest_empty;
      done_d[h] = busy_q[h] && (rsp_hit[h] ? rsp_empties : dat_hit[h] && (after_dat[h] == '0));
      if (tracker_hit[h]) begin
        pending_d[h] = job_i.targets;
      end else if (bi_hit[h]) begin
        pending_d[h] = bi_job_i.targets;
      end else if (late_hit[h]) begin
        pending_d[h] = late_job_i.targets;
      end else if (rsp_hit[h]) begin
        pending_d[h] = rsp_is_ack ? '0 : after_dat[h] & ~rsp_agent_bit;
      end else begin
        pending_d[h] = after_dat[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Cleared row by row, because at 64 agents the array is wider than lint
      // accepts for one fill.
      for (int h = 0; h < HTIDS; h++) begin
        pending_q[h] <= '0;
      end
      busy_q    <= '0;
      forward_q <= '0;
      offer_q   <= '0;
      done_q    <= '0;
      data_q    <= '0;
      dirty_q   <= '0;
      failed_q  <= '0;
    end else begin
      pending_q <= pending_d;
      done_q    <= done_d;
      for (int h = 0; h < HTIDS; h++) begin
        if (job_hit[h]) begin
          busy_q[h]    <= 1'b1;
          forward_q[h] <= tracker_hit[h] ? is_forward(job_i.op) : is_forward(side_job.op);
          offer_q[h]   <= tracker_hit[h] ? is_offer(job_i.op) : is_offer(side_job.op);
          data_q[h]    <= 1'b0;
          dirty_q[h]   <= 1'b0;
          failed_q[h]  <= 1'b0;
        end else begin
          if (done_d[h]) begin
            busy_q[h] <= 1'b0;
          end
          if (dat_hit[h]) begin
            data_q[h]  <= 1'b1;
            dirty_q[h] <= dirty_q[h] || dat_ev_i.dirty;
          end
          if (rsp_hit[h] && rsp_sets_failed) begin
            failed_q[h] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < HTIDS; h++) begin
      if (job_hit[h]) begin
        requester_q[h] <= tracker_hit[h] ? job_i.fwd_agent : side_job.fwd_agent;
      end
    end
  end

  // RSP JUDGEMENT
  // The next RSP event is judged a cycle ahead, so rsp_take_o comes from a
  // register. Each HTID judges it against its own record, so an HTID beyond
  // the last one matches nothing. What changes the records in this cycle is
  // then applied by comparing flits, which keeps the long reductions on
  // registered state:
  // - A data event removes its agent's bit.
  // - A taken CompAck ends its HTID. A taken SnpResp removes its agent's bit,
  //   and on a forward it also ends the HTID, whose only target it was.
  // - A job starts an idle HTID.
  // - A data header taken now refuses a SnpResp from its agent next cycle.
  logic              next_is_snoop;
  logic              next_is_ack;
  logic              next_after_dat;
  logic              next_after_rsp;
  logic              next_same_rsp;
  logic              next_job_here;
  logic              next_in_flight;
  logic              snoop_ok;
  logic              ack_ok;
  logic              rsp_take_d;
  logic [ HTIDS-1:0] snoop_match;
  logic [ HTIDS-1:0] ack_match;
  logic [AGENTS-1:0] next_agent_bit;

  assign next_agent_bit = AGENTS'(1) << rsp_next_i.agent;
  assign next_is_snoop = rsp_next_valid_i && (rsp_next_i.opcode == RSP_SNP_RESP);
  assign next_is_ack = rsp_next_valid_i && (rsp_next_i.opcode == RSP_COMP_ACK);

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      logic next_here;
      next_here = (rsp_next_i.htid == HTID_W'(h)) && busy_q[h];
      snoop_match[h] = next_here && (|(pending_q[h] & next_agent_bit)) &&
          (rsp_next_i.fwd_failed == forward_q[h]);
      ack_match[h] = next_here && forward_q[h] && (rsp_next_i.agent == requester_q[h]);
    end
  end

  assign next_after_dat = dat_apply && (dat_htid_q == rsp_next_i.htid) &&
      (dat_agent_q == rsp_next_i.agent);
  assign next_same_rsp = rsp_taken && (rsp_ev_i.htid == rsp_next_i.htid);
  assign next_after_rsp = next_same_rsp && (rsp_is_ack || (rsp_ev_i.agent == rsp_next_i.agent));
  assign next_job_here = take_job && (in_job.htid == rsp_next_i.htid);
  assign next_in_flight = (dat_hdr_i.htid == rsp_next_i.htid) &&
      (dat_hdr_i.agent == rsp_next_i.agent) && dat_take_o;

  assign snoop_ok = ((|snoop_match) && !next_after_dat && !next_after_rsp) ||
      (next_job_here && in_job.targets[rsp_next_i.agent] &&
       (rsp_next_i.fwd_failed == is_forward(
      in_job.op
  )));
  assign ack_ok = ((|ack_match) && !next_same_rsp) || (next_job_here && is_forward(
      in_job.op
  ) && (rsp_next_i.agent == in_job.fwd_agent));
  assign rsp_take_d = (next_is_snoop && snoop_ok && !next_in_flight) || (next_is_ack && ack_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_take_q <= 1'b0;
    end else begin
      rsp_take_q <= rsp_take_d;
    end
  end

  assign rsp_take_o   = rsp_take_q;
  assign busy_o       = busy_q;
  assign done_o       = done_q;
  assign data_o       = data_q;
  assign dirty_o      = dirty_q;
  assign fwd_failed_o = failed_q;

  // CHECKS
  // The checks judge this cycle's RSP event again from the records, which
  // the verdict made a cycle ahead must match.
  logic [HTIDS-1:0] pending_any;
  logic [HTIDS-1:0] emptied;
  logic [HTIDS-1:0] pending_one;
  logic             rsp_owed;
  logic             hdr_owed;
  logic             rsp_in_flight;
  logic             rsp_judged;

  always_comb begin
    for (int h = 0; h < HTIDS; h++) begin
      pending_any[h] = |pending_q[h];
      pending_one[h] = (pending_q[h] & (pending_q[h] - 1)) == '0 && pending_q[h] != '0;
      emptied[h] = busy_q[h] && !job_hit[h] && (pending_d[h] == '0);
    end
  end

  assign rsp_owed = 32'(rsp_ev_i.htid) < HTIDS && |(pending_q[rsp_ev_i.htid] & rsp_agent_bit);
  assign hdr_owed = 32'(dat_hdr_i.htid) < HTIDS && |(pending_q[dat_hdr_i.htid] & hdr_agent_bit);
  assign rsp_in_flight = dat_take_q && (dat_htid_q == rsp_ev_i.htid) &&
      (dat_agent_q == rsp_ev_i.agent);

  always_comb begin
    rsp_judged = 1'b0;
    for (int h = 0; h < HTIDS; h++) begin
      if (rsp_ev_i.htid == HTID_W'(h) && busy_q[h]) begin
        rsp_judged = (rsp_ev_i.opcode == RSP_SNP_RESP && |(pending_q[h] & rsp_agent_bit) &&
                      !rsp_in_flight && rsp_ev_i.fwd_failed == forward_q[h]) ||
            (rsp_is_ack && forward_q[h] && rsp_ev_i.agent == requester_q[h]);
      end
    end
  end

  `RB_ASSERT_IMPL(RspEventWasNext, rsp_ev_valid_i, $past(rsp_next_valid_i))
  `RB_ASSERT_IMPL(RspEventFlit, rsp_ev_valid_i, rsp_ev_i == $past(rsp_next_i))
  `RB_ASSERT_IMPL(RspVerdictMatches, rsp_ev_valid_i, rsp_take_o == rsp_judged)
  `RB_ASSERT(ForwardOwesOne, (busy_q & forward_q & ~pending_one) == '0)
  `RB_ASSERT_HANDSHAKE(SnpStable, snp_valid_o, snp_ready_i, snp_o)
  `RB_ASSERT_KNOWN(SnpValidKnown, snp_valid_o)
  `RB_ASSERT_KNOWN(JobValidKnown, job_valid_i)
  `RB_ASSERT_IMPL(JobHtidInRange, take_job, 32'(in_job.htid) < HTIDS)
  `RB_ASSERT_IMPL(JobToIdleHtid, take_job, !busy_q[in_job.htid])
  `RB_ASSERT_IMPL(JobHasOpcode, take_job, in_job.op != SNP_NONE)
  `RB_ASSERT_IMPL(JobHasTargets, take_job, in_job.targets != '0)
  `RB_ASSERT_IMPL(ForwardHasOneTarget, take_job && is_forward(in_job.op), $onehot(in_job.targets))
  `RB_ASSERT_IMPL(ForwardHasNoDataAgent, take_job && is_forward(in_job.op), !in_job.data_valid)
  `RB_ASSERT_IMPL(DataInTargets, take_job && in_job.data_valid, in_job.targets[in_job.data_agent])
  `RB_ASSERT_IMPL(OfferHasOneTarget, take_job && is_offer(in_job.op), $onehot(in_job.targets)
                  && !in_job.data_valid)
  `RB_ASSERT_IMPL(LateJobToTracker, late_job_valid_i, 32'(late_job_i.htid) < TRACKERS)
  `RB_ASSERT_IMPL(LateJobOneTarget, late_job_valid_i, $onehot(late_job_i.targets))
  `RB_ASSERT_HANDSHAKE(LateJobHeld, late_job_valid_i, late_job_ready_o, late_job_i)
  `RB_ASSERT(OneSideJob, !(bi_take && late_take))
  `RB_ASSERT_KNOWN(LateJobValidKnown, late_job_valid_i)
  `RB_ASSERT(QueueNoOverflow, !(queue_push && queue_full))
  `RB_ASSERT(PendingOnlyWhenBusy, pending_any == busy_q)
  `RB_ASSERT(DoneOnlyAfterBusy, (done_q & ~$past(busy_q)) == '0)
  `RB_ASSERT(DoneEndsBusy, (done_q & busy_q) == '0)
  `RB_ASSERT(NoAnswerForNewJob, (job_hit & (rsp_hit | dat_hit)) == '0)
  `RB_ASSERT(DoneWhenAllAnswered, done_d == emptied)
  `RB_ASSERT_IMPL(SnpRespTakenOnce, rsp_take_o && rsp_ev_valid_i && rsp_ev_i.opcode == RSP_SNP_RESP,
                  rsp_owed && !rsp_in_flight)
  `RB_ASSERT_IMPL(DataTakenOnce, dat_take_o, hdr_owed && !dat_in_flight)
  `RB_ASSERT_IMPL(OfferTakesNoData, dat_take_o, !offer_q[dat_hdr_i.htid])
  `RB_ASSERT_IMPL(SnoopToRemainingTarget, current_valid_q, $onehot(grant) && |(grant & remaining_q))
  `RB_ASSERT_IMPL(OneLeftMatches, current_valid_q, one_left_q == (left_count == 2'd1))
  `RB_ASSERT_IMPL(ExpansionHasTargets, current_valid_q, remaining_q != '0)
  `RB_ASSERT_IMPL(DataEventFollowsTake, dat_take_q, dat_ev_valid_i)
  `RB_ASSERT_IMPL(DataEventHtid, dat_take_q, dat_ev_i.htid == dat_htid_q)
  `RB_ASSERT_IMPL(DataEventAgent, dat_take_q, dat_ev_i.agent == dat_agent_q)
  `RB_ASSERT_IMPL(DataEventOpcode, dat_take_q, dat_ev_i.opcode == DAT_SNP_RESP_DATA)
  `RB_ASSERT(StartMaskNotEmpty, start_mask_q != '0)
  `RB_ASSERT(SideWaitBounded, wait_q <= WAIT_W'(WAIT_BOUND))
  `RB_COVER(SideJobsBothWait, bi_job_valid_i && late_job_valid_i && !job_valid_i)

endmodule
