  // SKIP REQUESTS
  // The snoop engine asks for a skipped grant only after SNOOP_WAIT_LIMIT
  // commits with a tracker job, each granted in a cycle without a hold, so at
  // least that many such cycles lie between two requests.
  localparam int GAP_W = $clog2(SNOOP_WAIT_LIMIT + 1);

  logic [GAP_W-1:0] since_skip_q;  // cycles without a hold since the last request

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_skip_q <= GAP_W'(SNOOP_WAIT_LIMIT);
    end else if (skip_grant_i) begin
      since_skip_q <= '0;
    end else if (!hold_i && (since_skip_q != GAP_W'(SNOOP_WAIT_LIMIT))) begin
      since_skip_q <= since_skip_q + 1'b1;
    end
  end

  always_comb begin
    if (!rst_ni || (since_skip_q != GAP_W'(SNOOP_WAIT_LIMIT))) begin
      assume (!skip_grant_i);
    end
  end

  // A request waits only through held cycles, so none can join it.
  always_comb begin
    if (rst_ni) begin
      if (u_arbiter.skip_q) begin
        assert (since_skip_q == '0);
      end
    end
  end
