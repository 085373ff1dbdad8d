// Tracker resource scheduler: one round-robin grant per cycle into a short output queue.
module rb_trk_sched #(
    parameter int N = 4,
    parameter int W = 1,
    parameter int DEPTH = 3,
    parameter bit BYPASS = 1'b0,  // an empty queue passes the pick out in its grant cycle
    parameter bit GATED = 1'b0,  // a request may drop before its grant
    localparam int PTR_W = $clog2(DEPTH),
    localparam int SPAN = 2 ** PTR_W,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [N-1:0]        req_i,    // from registered requester state
    input  logic [N-1:0][W-1:0] data_i,   // stable while requested
    output logic [N-1:0]        grant_o,  // request taken, one cycle after the pick
    output logic                valid_o,
    output logic [W-1:0]        data_o,
    input  logic                ready_i
);

  logic                    pick_valid_q;
  logic [    N-1:0]        pick_grant_q;
  logic                    arb_valid;
  logic [    N-1:0]        arb_grant;
  logic [    W-1:0]        picked;
  logic [    W-1:0]        queued;
  logic                    space;
  logic                    pick;

  logic [DEPTH-1:0][W-1:0] queue_q;
  logic [ SPAN-1:0][W-1:0] queue_padded;  // queue_q padded to every pointer value
  logic [PTR_W-1:0]        head_q;
  logic [PTR_W-1:0]        tail_q;
  logic [CNT_W-1:0]        count_q;
  logic                    empty;
  logic                    push;
  logic                    pop;

  // PICK
  // The previous pick is masked because its requester drops only a cycle after its grant.
  rb_group_arb #(
      .N    (N),
      .GATED(GATED)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i & ~pick_grant_q),
      .advance_i(space),
      .valid_o  (arb_valid),
      .grant_o  (arb_grant),
      .idx_o    ()
  );

  assign space = (32'(count_q) + 32'(pick_valid_q)) < DEPTH;
  assign pick  = arb_valid && space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_grant_q <= '0;
    end else begin
      pick_valid_q <= pick;
      pick_grant_q <= space ? arb_grant : '0;
    end
  end

  assign grant_o = pick_grant_q;

  // The registered one-hot grant selects the data, which keeps the select fanout low.
  always_comb begin
    picked = '0;
    for (int i = 0; i < N; i++) picked |= data_i[i] & {W{pick_grant_q[i]}};
  end

  // OUTPUT QUEUE
  assign empty = count_q == '0;
  assign queue_padded = (SPAN * W)'(queue_q);
  assign queued = queue_padded[head_q];

  if (BYPASS) begin : g_bypass
    assign valid_o = !empty || pick_valid_q;
    assign data_o  = empty ? picked : queued;
    assign push    = pick_valid_q && !(empty && ready_i);
  end else begin : g_queued
    assign valid_o = !empty;
    assign data_o  = queued;
    assign push    = pick_valid_q;
  end

  assign pop = !empty && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= (32'(tail_q) == DEPTH - 1) ? '0 : tail_q + 1'b1;
      if (pop) head_q <= (32'(head_q) == DEPTH - 1) ? '0 : head_q + 1'b1;
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[tail_q] <= picked;
  end

  `include "rb_assert.svh"
  `RB_ASSERT_HANDSHAKE(a_out_handshake, valid_o, ready_i, data_o)
  `RB_ASSERT_IMPL(a_no_overflow, push && !pop, 32'(count_q) < DEPTH)
  `RB_ASSERT(a_count_bounded, 32'(count_q) <= DEPTH)
  `RB_ASSERT(a_grant_onehot, $onehot0(grant_o))
  `RB_ASSERT_KNOWN(a_valid_known, valid_o)

endmodule
