// Proof harness: request credits are conserved at the ingress, per agent and in the shared pool.

module formal_ingress_credits
  import rb_pkg::*;
#(
    localparam int SUM_W = CAP_W + 6,
    localparam int WIDE = 8,
    localparam int UNUSED_LIMIT = 15,  // shared credits an agent may hold
    localparam int USED_PARTITIONS = 2,  // map registers name partitions 0 and 1 only
    localparam int USED_IO_PORTS = 1,  // the other I/O ports stay idle
    localparam int LINK_W = $clog2(LINK_CREDITS + 1)
) (
    input logic clk_i,

    // FREE INPUTS
    input logic                                    sweep_done_i,
    input logic                                    req_valid_i,
    input rb_req_flit_t                            req_flit_i,
    input logic         [  IO_PORTS-1:0]           io_req_valid_i,
    input logic         [  IO_PORTS-1:0]           io_req_next_i,
    input rb_req_t      [  IO_PORTS-1:0]           io_req_i,
    input logic         [    AGENTS-1:0][PART_W-1:0] agent_part_i,
    input logic         [  IO_PORTS-1:0][PART_W-1:0] io_part_i,
    input logic         [PARTITIONS-1:0][ CAP_W-1:0] part_cap_i,
    input logic         [PARTITIONS-1:0]           bw_wait_i,
    input logic         [PARTITIONS-1:0]           bw_open_i,
    input logic                                    release_valid_i,
    input logic                                    release_shared_i,
    input logic         [    PART_W-1:0]           release_part_i,
    input logic                                    release_io_i,
    input logic         [   AGENT_W-1:0]           release_src_i,
    input logic                                    ing_rsp_ready_i
);

  // RESET
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  // DESIGN
  logic         [IO_PORTS-1:0] io_req_ready;
  logic                        alloc_valid;
  rb_req_t                     alloc_req;
  logic         [  PART_W-1:0] alloc_part;
  logic                        alloc_shared;
  logic                        rsp_valid;
  rb_rsp_flit_t                rsp;
  logic                        lcrd;

  rb_ingress u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      ('0),
      .sweep_done_i    (sweep_done_i),
      .req_valid_i     (req_valid_i),
      .req_flit_i      (req_flit_i),
      .req_lcrd_o      (lcrd),
      .io_req_valid_i  (io_req_valid_i),
      .io_req_next_i   (io_req_next_i),
      .io_req_i        (io_req_i),
      .io_req_ready_o  (io_req_ready),
      .agent_part_i    (agent_part_i),
      .io_part_i       (io_part_i),
      .part_cap_i      (part_cap_i),
      .bw_wait_i       (bw_wait_i),
      .bw_open_i       (bw_open_i),
      .alloc_valid_o   (alloc_valid),
      .alloc_req_o     (alloc_req),
      .alloc_part_o    (alloc_part),
      .alloc_shared_o  (alloc_shared),
      .release_valid_i (release_valid_i),
      .release_shared_i(release_shared_i),
      .release_part_i  (release_part_i),
      .release_io_i    (release_io_i),
      .release_src_i   (release_src_i),
      .ing_rsp_valid_o (rsp_valid),
      .ing_rsp_o       (rsp),
      .ing_rsp_ready_i (ing_rsp_ready_i),
      .err_valid_o     (),
      .err_o           (),
      .link_err_valid_o(),
      .link_err_o      ()
  );

  // MESH LINK CREDITS
  // The mesh adds one credit per pulse and spends one per flit it sends. It
  // may also send a flit with no credit, which the home must drop, so such a
  // flit spends no credit of either kind.
  logic [LINK_W-1:0] link_held_q;
  logic              req_credited;

  assign req_credited = req_valid_i && (link_held_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_held_q <= '0;
    end else begin
      link_held_q <= link_held_q + LINK_W'(lcrd) - LINK_W'(req_credited);
    end
  end

  // AGENTS
  // Each agent holds the credits its grants brought and spends them on the
  // flits it sends. The link carries at most one flit at a time, because the
  // ingress sees only the head of its link buffer.
  logic [AGENTS-1:0][COUNT_W:0] reserved_held_q;
  logic [AGENTS-1:0][COUNT_W:0] shared_held_q;
  logic                         grant_taken;
  logic                         flit_return;
  logic                         link_empty;

  assign grant_taken = rsp_valid && ing_rsp_ready_i && (rsp.opcode == RSP_CREDIT_GRANT);
  assign flit_return = req_flit_i.opcode == REQ_CREDIT_RETURN;
  assign link_empty = u_ingress.u_link.count_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_held_q <= '0;
      shared_held_q   <= '0;
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        logic [COUNT_W:0] reserved_next;
        logic [COUNT_W:0] shared_next;
        reserved_next = reserved_held_q[a];
        shared_next   = shared_held_q[a];
        if (grant_taken && (rsp.agent == AGENT_W'(a))) begin
          if (rsp.shared_credit) begin
            shared_next = shared_next + (COUNT_W + 1)'(rsp.count);
          end else begin
            reserved_next = reserved_next + (COUNT_W + 1)'(rsp.count);
          end
        end
        if (req_credited && (req_flit_i.src == AGENT_W'(a))) begin
          if (flit_return) begin
            shared_next = shared_next - (COUNT_W + 1)'(req_flit_i.count);
          end else if (req_flit_i.shared_credit) begin
            shared_next = shared_next - 1'b1;
          end else begin
            reserved_next = reserved_next - 1'b1;
          end
        end
        reserved_held_q[a] <= reserved_next;
        shared_held_q[a]   <= shared_next;
      end
    end
  end

  // REQUEST BUFFER
  // Entries in use, reserved ones per agent and shared ones per partition
  // they were charged to. A release names an entry in use.
  logic [    AGENTS-1:0][COUNT_W:0] reserved_entries_q;
  logic [PARTITIONS-1:0][ CAP_W:0] shared_entries_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_entries_q <= '0;
      shared_entries_q   <= '0;
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        reserved_entries_q[a] <= reserved_entries_q[a] +
            (COUNT_W + 1)'(alloc_valid && !alloc_shared && (alloc_req.src == AGENT_W'(a))) -
            (COUNT_W + 1)'(release_valid_i && !release_shared_i && (release_src_i == AGENT_W'(a)));
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        shared_entries_q[p] <= shared_entries_q[p] +
            (CAP_W + 1)'(alloc_valid && alloc_shared && (alloc_part == PART_W'(p))) -
            (CAP_W + 1)'(release_valid_i && release_shared_i && (release_part_i == PART_W'(p)));
      end
    end
  end

  // INTERFACE RULES
  logic [IO_PORTS-1:0]          io_held_q;
  logic [IO_PORTS-1:0]          io_next_held_q;
  logic [IO_PORTS-1:0]          io_next_q;
  rb_req_t [IO_PORTS-1:0]       io_req_q;

  always_ff @(posedge clk_i) begin
    io_held_q      <= rst_ni ? (io_req_valid_i & ~io_req_ready) : '0;
    io_next_held_q <= rst_ni ? (io_req_next_i & ~io_req_ready) : '0;
    io_next_q      <= rst_ni ? io_req_next_i : '0;
    io_req_q       <= io_req_i;
  end

  always_comb begin
    // requests only after reset, one flit on the link at a time
    if (!rst_ni) begin
      assume (!req_valid_i && (io_req_valid_i == '0) && !release_valid_i && !sweep_done_i);
    end
    if (req_credited) begin
      assume (link_empty);
      if (flit_return) begin
        assume ((req_flit_i.count != '0) &&
                ((COUNT_W + 1)'(req_flit_i.count) <= shared_held_q[req_flit_i.src]));
      end else if (req_flit_i.shared_credit) begin
        assume (shared_held_q[req_flit_i.src] != '0);
      end else begin
        assume (reserved_held_q[req_flit_i.src] != '0);
      end
    end

    // I/O requests are held until taken, with the same payload, and a second
    // queued request stays queued until it is the one taken
    for (int i = 0; i < IO_PORTS; i++) begin
      if (io_held_q[i]) begin
        assume (io_req_valid_i[i] && (io_req_i[i] == io_req_q[i]));
      end
      if (io_req_next_i[i]) begin
        assume (io_req_valid_i[i]);
      end
      if (io_next_held_q[i]) begin
        assume (io_req_next_i[i]);
      end
      if (io_next_q[i]) begin
        assume (io_req_valid_i[i]);
      end
    end

    // a release names an entry in use
    if (release_valid_i) begin
      if (release_shared_i) begin
        assume (shared_entries_q[release_part_i] != '0);
      end else begin
        assume (!release_io_i && (reserved_entries_q[release_src_i] != '0));
      end
    end

    // idle I/O ports
    for (int i = USED_IO_PORTS; i < IO_PORTS; i++) begin
      assume (!io_req_valid_i[i] && !io_req_next_i[i]);
    end

    // the map names the first partitions only
    for (int a = 0; a < AGENTS; a++) begin
      assume (agent_part_i[a] < PART_W'(USED_PARTITIONS));
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      assume (io_part_i[i] < PART_W'(USED_PARTITIONS));
    end
  end

  // CREDITS IN TRANSIT
  // The flit in the link buffer and the grant in the RSP out register.
  rb_req_flit_t head;
  logic         head_valid;
  logic         head_return;

  assign head = u_ingress.link_head;
  assign head_valid = u_ingress.link_head_valid;
  assign head_return = head.opcode == REQ_CREDIT_RETURN;

  logic [AGENTS-1:0][COUNT_W:0] reserved_moving;
  logic [AGENTS-1:0][COUNT_W:0] shared_moving;

  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      reserved_moving[a] = '0;
      shared_moving[a]   = '0;
      if (head_valid && (head.src == AGENT_W'(a))) begin
        if (head_return) begin
          shared_moving[a] = (COUNT_W + 1)'(head.count);
        end else if (head.shared_credit) begin
          shared_moving[a] = 1;
        end else begin
          reserved_moving[a] = 1;
        end
      end
      if (rsp_valid && (rsp.opcode == RSP_CREDIT_GRANT) && (rsp.agent == AGENT_W'(a))) begin
        if (rsp.shared_credit) begin
          shared_moving[a] = shared_moving[a] + (COUNT_W + 1)'(rsp.count);
        end else begin
          reserved_moving[a] = reserved_moving[a] + (COUNT_W + 1)'(rsp.count);
        end
      end
      if (alloc_valid && !alloc_shared && (alloc_req.src == AGENT_W'(a))) begin
        reserved_moving[a] = reserved_moving[a] + 1'b1;
      end
    end
  end

  // POOL TERMS
  // Unused shared credits of every requester and shared entries in use,
  // in total and per partition.
  logic [SUM_W-1:0]                  unused_total;
  logic [SUM_W-1:0]                  entries_total;
  logic [PARTITIONS-1:0][SUM_W-1:0]  unused_in;
  logic [PARTITIONS-1:0][SUM_W-1:0]  entries_in;

  always_comb begin
    unused_total = '0;
    entries_total = SUM_W'(alloc_valid && alloc_shared);
    for (int p = 0; p < PARTITIONS; p++) begin
      unused_in[p]  = '0;
      entries_in[p] = SUM_W'(shared_entries_q[p]) + SUM_W'(alloc_valid && alloc_shared &&
                                                            (alloc_part == PART_W'(p)));
      entries_total = entries_total + SUM_W'(shared_entries_q[p]);
    end
    for (int a = 0; a < AGENTS; a++) begin
      unused_total = unused_total + SUM_W'(u_ingress.unused_q[a]);
    end
    for (int i = 0; i < IO_PORTS; i++) begin
      unused_total = unused_total + SUM_W'(u_ingress.io_credit_q[i]);
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (u_ingress.u_charges.part_q[a] == PART_W'(p)) begin
          unused_in[p] = unused_in[p] + SUM_W'(u_ingress.unused_q[a]);
        end
      end
      for (int i = 0; i < IO_PORTS; i++) begin
        if (u_ingress.u_charges.part_q[AGENTS+i] == PART_W'(p)) begin
          unused_in[p] = unused_in[p] + SUM_W'(u_ingress.io_credit_q[i]);
        end
      end
    end
  end

  // PROPERTIES
  // The cap tests are made a cycle ahead, against the caps of that cycle.
  logic [PARTITIONS-1:0][CAP_W-1:0] cap_q;
  logic [     SUM_W-1:0]            pool_held;

  always_ff @(posedge clk_i) cap_q <= rst_ni ? part_cap_i : '0;

  assign pool_held = SUM_W'(u_ingress.u_charges.pool_used_q) + SUM_W'(u_ingress.u_charges.grant_held_q);

  always_comb begin
    if (rst_ni) begin
      // per agent: reserved entries in use, owed, in transit and held make four
      for (int a = 0; a < AGENTS; a++) begin
        assert (WIDE'(reserved_held_q[a]) + WIDE'(reserved_moving[a]) +
                WIDE'(u_ingress.grant_reserved_q[a]) +
                WIDE'(reserved_entries_q[a]) ==
                (u_ingress.sweep_seen_q ? WIDE'(RESERVED_CREDITS) : '0));
        assert ((COUNT_W + 1)'(u_ingress.reserved_used_q[a]) == reserved_entries_q[a] +
                (COUNT_W + 1)'(alloc_valid && !alloc_shared && (alloc_req.src == AGENT_W'(a))));
      end

      // per agent: the home's unused count is what the agent holds or has in transit
      for (int a = 0; a < AGENTS; a++) begin
        assert (WIDE'(u_ingress.unused_q[a]) ==
                WIDE'(shared_held_q[a]) + WIDE'(shared_moving[a]) +
                WIDE'(u_ingress.grant_shared_q[a]));
      end

      // pool: free credits, unused credits and shared entries in use make the pool
      assert (pool_held <= SUM_W'(SHARED_POOL));
      assert (pool_held == unused_total + entries_total);

`ifdef FORMAL_CHARGES
      // Partitions past the used ones have no members, so their charge is
      // checked to be zero and the sums below run over the used ones only.
      for (int p = USED_PARTITIONS; p < PARTITIONS; p++) begin
        assert (u_ingress.u_charges.charge_q[p] == '0);
      end
      if (alloc_valid && alloc_shared) begin
        assert (alloc_part < PART_W'(USED_PARTITIONS));
      end

      for (int p = 0; p < USED_PARTITIONS; p++) begin
        // each charge is its members' unused credits and its entries
        assert (SUM_W'(u_ingress.u_charges.charge_q[p]) + SUM_W'(u_ingress.u_charges.grant_held_in_q[p]) ==
                unused_in[p] + entries_in[p]);
        assert (u_ingress.u_charges.charge_q[p] <= CAP_W'(SHARED_POOL));

        // a grant never takes a partition past its cap
        if (u_ingress.grant_valid && u_ingress.u_charges.grant_in[p]) begin
          assert (SUM_W'(u_ingress.u_charges.charge_q[p]) + SUM_W'(u_ingress.u_charges.grant_held_in_q[p]) <
                  SUM_W'(cap_q[p]));
        end

        // the registered cap test holds for the charge it was made for
        if (u_ingress.u_charges.part_open_q[p]) begin
          assert (SUM_W'(u_ingress.u_charges.charge_q[p]) + SUM_W'(u_ingress.u_charges.grant_held_in_q[p]) <
                  SUM_W'(cap_q[p]));
        end
      end
`endif

      // agents that keep the rules are never refused for credit
      assert (!(u_ingress.take_mesh && u_ingress.mesh_no_credit));

      // the home counts the mesh's link credits as the mesh does, and the
      // credits held, in the pulse register, buffered and owed make 16
      assert (u_ingress.lcrd_held_q == link_held_q);
      assert (u_ingress.lcrd_none_q == (link_held_q == '0));
      assert (u_ingress.link_overflow == (req_valid_i && !req_credited));
      if (u_ingress.sweep_seen_q) begin
        assert (32'(link_held_q) + 32'(lcrd) + 32'(u_ingress.link_count) +
                32'(u_ingress.lcrd_owed_q) == LINK_CREDITS);
      end else begin
        assert ((link_held_q == '0) && !lcrd && (u_ingress.link_count == '0) &&
                (u_ingress.lcrd_owed_q == '0));
      end

      // strengthening: the link holds at most the one flit, in the bypass register
      assert (u_ingress.u_link.count_q ==
              u_ingress.u_link.ram_count_q + u_ingress.u_link.head_valid_q);
      assert (u_ingress.u_link.count_q <= 1);
      assert (u_ingress.u_link.ram_count_q == '0);
      assert (!u_ingress.u_link.head_from_ram_q);
      assert (!head_valid || !head_return || (head.count != '0));
      for (int i = USED_IO_PORTS; i < IO_PORTS; i++) begin
        assert (!u_ingress.io_credit_q[i]);
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        assert (u_ingress.u_charges.part_q[r] < PART_W'(USED_PARTITIONS));
      end
      assert ($countones(u_ingress.u_charges.grant_held_in_q) == 32'(u_ingress.u_charges.grant_held_q));
      assert (u_ingress.u_charges.pool_used_q <= CAP_W'(SHARED_POOL));
      for (int p = 0; p < PARTITIONS; p++) begin
        assert (shared_entries_q[p] <= (CAP_W + 1)'(SHARED_POOL));
        if (p >= USED_PARTITIONS) begin
          assert (!u_ingress.u_charges.grant_held_in_q[p]);
          assert (shared_entries_q[p] == '0);
        end
      end
      for (int a = 0; a < AGENTS; a++) begin
        assert (reserved_held_q[a] <= (COUNT_W + 1)'(RESERVED_CREDITS));
        assert (reserved_entries_q[a] <= (COUNT_W + 1)'(RESERVED_CREDITS));
        assert (shared_held_q[a] <= (COUNT_W + 1)'(UNUSED_LIMIT));
      end
      if (u_ingress.move_valid) begin
        assert (u_ingress.move_idx < $clog2(REQUESTERS)'(REQUESTERS));
        assert (u_ingress.u_charges.move_from_q == u_ingress.u_charges.part_q[u_ingress.move_idx]);
        assert (u_ingress.u_charges.move_to_q < PART_W'(USED_PARTITIONS));
      end
    end
  end

endmodule
