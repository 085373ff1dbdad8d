// Proof harness for the snoop engine's expansion: every target of a job gets one snoop flit.
module formal_snoop_expansion
  `include "snoop_engine_env.svh"

  // SHADOW STATE
  // Per HTID: the targets of its job that have not had their snoop yet, and
  // what the snoop must carry.
  logic       [HTIDS-1:0][ AGENTS-1:0] unsent_q;
  rb_snp_op_e [HTIDS-1:0]              op_q;
  logic       [HTIDS-1:0]              data_valid_q;
  logic       [HTIDS-1:0][AGENT_W-1:0] data_agent_q;
  logic                                sent;

  assign sent = snp_valid && snp_ready_i && 32'(snp.htid) < HTIDS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
    end else begin
      if (sent) unsent_q[snp.htid][snp.tgt] <= 1'b0;
      if (job_accept) unsent_q[job.htid] <= job.targets;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_accept) begin
      op_q[job.htid]         <= job.op;
      data_valid_q[job.htid] <= job.data_valid;
      data_agent_q[job.htid] <= job.data_agent;
    end
  end

  // INTERFACE RULES
  // Jobs follow the tracker and BI rules. An HTID is busy at least until
  // every target has answered, and no target answers before its snoop, so a
  // new job never finds the last job of its HTID still being expanded. No
  // answers are driven, because the expansion does not read them.
  always_comb begin
    if (rst_ni) begin
      if (job_accept) begin
        assume (32'(job.htid) < HTIDS);
        assume (unsent_q[job.htid] == '0);
        assume (job.op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE, SNP_UNIQUE,
                               SNP_STASH_SHARED, SNP_STASH_UNIQUE});
        assume (job.targets != '0);
        if (is_forward(job.op) || is_offer(job.op)) begin
          assume ($countones(job.targets) == 1 && !job.data_valid);
        end
        if (job.data_valid) assume (job.targets[job.data_agent]);
      end
      assume (!rsp_next_valid_i);
      assume (!dat_hdr_valid_i);
      assume (!dat_ev_valid_i);
    end
  end

  // PROPERTIES
  rb_snp_op_e snoop_op;

  always_comb begin
    snoop_op = SNP_NONE;
    if (32'(snp.htid) < HTIDS) begin
      snoop_op = op_q[snp.htid];
      if (data_valid_q[snp.htid] && data_agent_q[snp.htid] == snp.tgt) snoop_op = SNP_UNIQUE_DATA;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a snoop goes only to a target of its job that has not had one yet
      if (snp_valid) begin
        assert (32'(snp.htid) < HTIDS);
        assert (unsent_q[snp.htid][snp.tgt]);
        assert (snp.opcode == snoop_op);
      end

      // the job queue never overflows
      assert (!(u_engine.queue_push && u_engine.queue_full));
    end
  end

  // INDUCTION INVARIANTS
  // Every job not yet expanded sits once in the queue RAM, the queue head or
  // the expansion register and matches its HTID's shadow record, and the jobs
  // placed there are exactly the HTIDs with snoops still to send.
  localparam int DEPTH = HTIDS;
  localparam int PLACES = DEPTH + 2;

  rb_snp_job_t [PLACES-1:0] place_job;
  logic        [PLACES-1:0] place_valid;
  logic        [ HTIDS-1:0] waiting;
  int                       ram_count;
  int                       read_ptr;
  int                       write_ptr;

  assign ram_count = 32'(u_engine.u_queue.ram_count_q);
  assign read_ptr  = 32'(u_engine.u_queue.read_ptr_q);
  assign write_ptr = 32'(u_engine.u_queue.write_ptr_q);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      int offset;
      offset = (i >= read_ptr) ? i - read_ptr : i + DEPTH - read_ptr;
      place_job[i] = rb_snp_job_t'(u_engine.u_queue.u_ram.g_flops.mem_q[i]);
      place_valid[i] = offset < ram_count;
    end
    place_job[DEPTH] = rb_snp_job_t'(u_engine.queue_head);
    place_valid[DEPTH] = u_engine.queue_valid;
    place_job[DEPTH+1] = u_engine.current_q;
    place_job[DEPTH+1].targets = u_engine.remaining_q;
    place_valid[DEPTH+1] = u_engine.current_valid_q;
    for (int h = 0; h < HTIDS; h++) waiting[h] = unsent_q[h] != '0;
  end

  always_comb begin
    if (rst_ni) begin
      assert (read_ptr < DEPTH && write_ptr < DEPTH && ram_count <= DEPTH);
      assert (write_ptr == ((read_ptr + ram_count >= DEPTH) ? read_ptr + ram_count - DEPTH :
                                                             read_ptr + ram_count));
      assert (32'(u_engine.u_queue.count_q) == ram_count + 32'(u_engine.queue_valid));
      assert (32'(u_engine.u_queue.count_q) + 32'(u_engine.current_valid_q) == 32'($countones(
          waiting
      )));
      if (u_engine.current_valid_q) begin
        assert (u_engine.one_left_q == ($countones(u_engine.remaining_q) == 1));
      end
      for (int p = 0; p < PLACES; p++) begin
        if (place_valid[p]) begin
          assert (32'(place_job[p].htid) < HTIDS);
          assert (place_job[p].targets != '0);
          assert (unsent_q[place_job[p].htid] == place_job[p].targets);
          assert (op_q[place_job[p].htid] == place_job[p].op);
          assert (data_valid_q[place_job[p].htid] == place_job[p].data_valid);
          assert (data_agent_q[place_job[p].htid] == place_job[p].data_agent);
          for (int q = p + 1; q < PLACES; q++) begin
            if (place_valid[q]) assert (place_job[p].htid != place_job[q].htid);
          end
        end
      end
    end
  end

  // COVERS
  always_comb begin
    if (rst_ni) begin
      cover (sent && unsent_q[snp.htid] == (AGENTS'(1) << snp.tgt) && op_q[snp.htid] == SNP_UNIQUE);
      cover (32'(u_engine.u_queue.count_q) == HTIDS - 1);
    end
  end

endmodule
