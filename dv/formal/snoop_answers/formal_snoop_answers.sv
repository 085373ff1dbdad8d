// Proof harness for the snoop engine's answer count: a job finishes exactly when every target has answered once.
module formal_snoop_answers
  `include "snoop_engine_env.svh"

  // SHADOW STATE
  // Per HTID: the job is live until it finishes, and owed_q holds the targets
  // whose answer has not yet counted.
  logic [  HTIDS-1:0]              live_q;
  logic [  HTIDS-1:0][ AGENTS-1:0] owed_q;
  logic [  HTIDS-1:0]              forward_q;
  logic [  HTIDS-1:0]              offer_q;
  logic [  HTIDS-1:0][AGENT_W-1:0] requester_q;
  logic [  HTIDS-1:0]              done_q;
  logic [  HTIDS-1:0]              data_q;
  logic [  HTIDS-1:0]              dirty_q;
  logic [  HTIDS-1:0]              failed_q;
  logic                            header_q;  // a data header was taken last cycle
  logic [ HTID_W-1:0]              header_htid_q;
  logic [AGENT_W-1:0]              header_agent_q;

  // ANSWERS THAT COUNT
  // A SnpResp or data header counts when it comes from a target still owed
  // on a live job of that HTID and no data of that agent is in flight. A
  // forward job counts a failed SnpResp from its target or the requester's
  // CompAck. An offer counts only a SnpResp without fwd_failed. A SnpResp
  // and a header of one agent in one cycle count once, as the SnpResp.
  logic [ HTID_W-1:0]              rsp_htid;
  logic [AGENT_W-1:0]              rsp_agent;
  logic [ HTID_W-1:0]              hdr_htid;
  logic [AGENT_W-1:0]              hdr_agent;
  logic                            rsp_known;
  logic                            hdr_known;
  logic                            rsp_answer;
  logic                            ack_answer;
  logic                            hdr_answer;

  assign rsp_htid  = rsp_ev.htid;
  assign rsp_agent = rsp_ev.agent;
  assign hdr_htid  = dat_hdr_i.htid;
  assign hdr_agent = dat_hdr_i.agent;
  assign rsp_known = 32'(rsp_htid) < HTIDS;
  assign hdr_known = 32'(hdr_htid) < HTIDS;

  always_comb begin
    rsp_answer = 1'b0;
    ack_answer = 1'b0;
    hdr_answer = 1'b0;
    if (rsp_ev_valid && rsp_known && live_q[rsp_htid]) begin
      rsp_answer = rsp_ev.opcode == RSP_SNP_RESP && owed_q[rsp_htid][rsp_agent] &&
          rsp_ev.fwd_failed == forward_q[rsp_htid] &&
          !(header_q && header_htid_q == rsp_htid && header_agent_q == rsp_agent);
      ack_answer = rsp_ev.opcode == RSP_COMP_ACK && forward_q[rsp_htid] &&
          rsp_agent == requester_q[rsp_htid];
    end
    if (dat_hdr_valid_i && hdr_known && live_q[hdr_htid]) begin
      hdr_answer = dat_hdr_i.opcode == DAT_SNP_RESP_DATA && !forward_q[hdr_htid] &&
          !offer_q[hdr_htid] && owed_q[hdr_htid][hdr_agent] &&
          !(header_q && header_htid_q == hdr_htid && header_agent_q == hdr_agent) &&
          !(rsp_answer && rsp_htid == hdr_htid && rsp_agent == hdr_agent);
    end
  end

  // NEXT SHADOW STATE
  // A taken header counts at its data event a cycle later.
  logic [HTIDS-1:0][AGENTS-1:0] owed_after;
  logic [HTIDS-1:0]             finish;

  always_comb begin
    owed_after = owed_q;
    if (rsp_answer) owed_after[rsp_htid][rsp_agent] = 1'b0;
    if (ack_answer) owed_after[rsp_htid] = '0;
    if (header_q) owed_after[header_htid_q][header_agent_q] = 1'b0;
    for (int h = 0; h < HTIDS; h++) begin
      finish[h] = live_q[h] && owed_q[h] != '0 && owed_after[h] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      owed_q   <= '0;
      done_q   <= '0;
      data_q   <= '0;
      dirty_q  <= '0;
      failed_q <= '0;
      header_q <= 1'b0;
    end else begin
      live_q   <= live_q & ~finish;
      owed_q   <= owed_after;
      done_q   <= finish;
      header_q <= dat_take;
      if (header_q) begin
        data_q[header_htid_q]  <= 1'b1;
        dirty_q[header_htid_q] <= dirty_q[header_htid_q] || dat_ev_i.dirty;
      end
      if (rsp_answer && rsp_ev.fwd_failed) failed_q[rsp_htid] <= 1'b1;
      if (job_accept) begin
        live_q[job.htid]   <= 1'b1;
        owed_q[job.htid]   <= job.targets;
        data_q[job.htid]   <= 1'b0;
        dirty_q[job.htid]  <= 1'b0;
        failed_q[job.htid] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    header_htid_q  <= hdr_htid;
    header_agent_q <= hdr_agent;
    if (job_accept) begin
      forward_q[job.htid]   <= is_forward(job.op);
      offer_q[job.htid]     <= is_offer(job.op);
      requester_q[job.htid] <= job.fwd_agent;
    end
  end

  // INTERFACE RULES
  // Jobs follow the tracker and BI rules, and the data event follows every
  // taken header. Answers are otherwise free, strays and repeats included,
  // and may come before the snoop that asks for them.
  always_comb begin
    if (rst_ni) begin
      if (job_accept) begin
        assume (32'(job.htid) < HTIDS);
        assume (!live_q[job.htid]);
        assume (job.op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE, SNP_UNIQUE,
                               SNP_STASH_SHARED, SNP_STASH_UNIQUE});
        assume (job.targets != '0);
        if (is_forward(job.op) || is_offer(job.op)) begin
          assume ($countones(job.targets) == 1 && !job.data_valid);
        end
        if (job.data_valid) assume (job.targets[job.data_agent]);
      end
      if (header_q) begin
        assume (dat_ev_valid_i);
        assume (dat_ev_i.htid == header_htid_q);
        assume (dat_ev_i.agent == header_agent_q);
        assume (dat_ev_i.opcode == DAT_SNP_RESP_DATA);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // exactly the answers that count are taken
      assert (rsp_take == (rsp_answer || ack_answer));
      assert (dat_take == hdr_answer);

      // a job is busy while live and done in the cycle after its last answer
      assert (busy == live_q);
      assert (done == done_q);
      assert (data == data_q);
      assert (dirty == dirty_q);
      assert (fwd_failed == failed_q);

      // BI and late jobs are taken one at a time, and each waits at most one
      // cycle free of tracker jobs
      assert (!(bi_accept && late_accept));
      assert (bi_wait_q <= 2'd1 && late_wait_q <= 2'd1);
    end
  end

  // INDUCTION INVARIANTS
  // The engine's records match the shadow ones, and a header in flight
  // belongs to a target still owed on a live job.
  always_comb begin
    if (rst_ni) begin
      assert (u_engine.dat_take_q == header_q);
      if (header_q) begin
        assert (u_engine.dat_htid_q == header_htid_q);
        assert (u_engine.dat_agent_q == header_agent_q);
        assert (32'(header_htid_q) < HTIDS);
        assert (live_q[header_htid_q] && owed_q[header_htid_q][header_agent_q]);
        assert (!forward_q[header_htid_q] && !offer_q[header_htid_q]);
      end
      if (bi_wait_q != '0) assert (!u_engine.late_turn_q);
      if (late_wait_q != '0) assert (u_engine.late_turn_q);
      for (int h = 0; h < HTIDS; h++) begin
        assert (u_engine.pending_q[h] == owed_q[h]);
        assert (live_q[h] == (owed_q[h] != '0));
        if (live_q[h]) begin
          assert (u_engine.forward_q[h] == forward_q[h]);
          assert (u_engine.offer_q[h] == offer_q[h]);
          if (offer_q[h]) assert ($countones(owed_q[h]) == 1);
          if (forward_q[h]) begin
            assert (u_engine.requester_q[h] == requester_q[h]);
            assert ($countones(owed_q[h]) == 1);
          end
        end
      end
    end
  end

  // COVERS
  always_comb begin
    if (rst_ni) begin
      cover (done[0] && dirty[0]);
      cover (done[HTIDS-1] && fwd_failed[HTIDS-1]);
      cover (done[1] && !data[1] && !fwd_failed[1]);
      cover (done[2] && offer_q[2]);
      cover (late_accept && bi_job_valid_i);
      cover (bi_accept && late_job_valid_i);
    end
  end

endmodule
