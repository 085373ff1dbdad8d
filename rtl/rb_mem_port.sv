// AXI4 memory master: one beat per line, reads ordered behind older writes to their line.
`include "rb_assert.svh"

module rb_mem_port
  import rb_pkg::*;
#(
    parameter int WR_SLOTS = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,

    // tracker requests
    input  logic                    mrd_valid_i,
    output logic                    mrd_ready_o,
    input  rb_mem_rd_t              mrd_i,
    output logic                    mrd_done_valid_o,
    output logic       [HTID_W-1:0] mrd_done_htid_o,
    output logic                    mrd_done_err_o,
    input  logic                    mwr_valid_i,
    output logic                    mwr_ready_o,
    input  rb_mem_wr_t              mwr_i,
    output logic                    mwr_taken_valid_o,
    output logic       [HTID_W-1:0] mwr_taken_htid_o,

    // data buffer
    output logic                 buf_wr_valid_o,
    input  logic                 buf_wr_ready_i,
    output logic [   HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BITS-1:0] buf_wr_data_o,
    output logic                 buf_rd_valid_o,
    input  logic                 buf_rd_ready_i,
    output logic [   HTID_W-1:0] buf_rd_htid_o,
    input  logic [LINE_BITS-1:0] buf_rd_data_i,

    // AXI4 master
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [  MEM_ID_W-1:0] awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output logic [           2:0] awsize_o,
    output logic [           1:0] awburst_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    input  logic [  MEM_ID_W-1:0] bid_i,
    input  logic [           1:0] bresp_i,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    output logic [  MEM_ID_W-1:0] arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [           7:0] arlen_o,
    output logic [           2:0] arsize_o,
    output logic [           1:0] arburst_o,
    input  logic                  rvalid_i,
    output logic                  rready_o,
    input  logic [  MEM_ID_W-1:0] rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rlast_i,

    output logic    err_valid_o,       // write responses
    output rb_err_t err_o,
    output logic    read_err_valid_o,  // read responses
    output rb_err_t read_err_o
);

  localparam int SLOT_W = $clog2(WR_SLOTS);
  localparam int ORDER_W = $clog2(WR_SLOTS);
  localparam int READS_W = $clog2(MEM_READS + 1);
  localparam logic [2:0] SIZE_LINE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  assign awlen_o   = '0;
  assign awsize_o  = SIZE_LINE;
  assign awburst_o = BURST_INCR;
  assign arlen_o   = '0;
  assign arsize_o  = SIZE_LINE;
  assign arburst_o = BURST_INCR;
  assign wlast_o   = 1'b1;
  // READY stays low in reset and rises in the first cycle after it.
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign bready_o = awake_q;

  // Writes to one line share an AXI ID, so the memory keeps them in order.
  function automatic logic [MEM_ID_W-1:0] write_id(logic [LINE_W-1:0] line);
    logic [MEM_ID_W-1:0] id = '0;
    for (int b = 0; b < LINE_W; b++) id[b%MEM_ID_W] ^= line[b];
    return id;
  endfunction

  // WRITE TABLE
  logic slot_valid_q[WR_SLOTS];
  logic [HTID_W-1:0] slot_htid_q[WR_SLOTS];
  logic [LINE_W-1:0] slot_line_q[WR_SLOTS];
  logic [LINE_BYTES-1:0] slot_strb_q[WR_SLOTS];
  logic [ORDER_W-1:0] slot_order_q[WR_SLOTS];  // older writes outstanding on the same ID
  logic [MEM_ID_W-1:0] slot_id_q[WR_SLOTS];
  logic [MEM_ID_W-1:0] insert_id;
  logic b_valid_q;
  logic [WR_SLOTS-1:0] b_match;  // outstanding writes of the answered ID
  logic [WR_SLOTS-1:0] b_hit;  // the oldest of them, at most one
  logic [MEM_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic slot_free_found;
  logic [SLOT_W-1:0] slot_free;
  logic write_accept;
  logic b_done;
  logic [SLOT_W-1:0] b_slot;
  logic b_slot_found;
  logic [ORDER_W-1:0] insert_order;

  always_comb begin
    slot_free_found = 1'b0;
    slot_free       = '0;
    for (int s = WR_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        slot_free_found = 1'b1;
        slot_free       = SLOT_W'(s);
      end
    end
  end

  // Writes wait one cycle in an input register, which also holds the ID, so
  // insertion does not start from the tracker's scheduler.
  logic       in_valid_q;
  rb_mem_wr_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (mwr_ready_o) begin
      in_valid_q <= mwr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mwr_valid_i && mwr_ready_o) begin
      in_q      <= mwr_i;
      insert_id <= write_id(mwr_i.line);
    end
  end

  always_comb begin
    insert_order = '0;
    for (int s = 0; s < WR_SLOTS; s++) begin
      if (slot_valid_q[s] && slot_id_q[s] == insert_id && !b_hit[s]) begin
        insert_order = insert_order + 1'b1;
      end
    end
  end

  // slots taken by AW and W queues are bounded by the table, so the queues never overflow
  logic aw_queue_full;
  logic w_queue_full;

  assign write_accept = in_valid_q && slot_free_found && !aw_queue_full && !w_queue_full;
  assign mwr_ready_o  = !in_valid_q || write_accept;

  // B is registered first, then matches the oldest outstanding write of its ID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= bvalid_i && bready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bvalid_i && bready_o) begin
      b_id_q   <= bid_i;
      b_resp_q <= bresp_i;
    end
  end

  always_comb begin
    b_slot_found = 1'b0;
    b_slot       = '0;
    for (int s = 0; s < WR_SLOTS; s++) begin
      b_match[s] = b_valid_q && slot_valid_q[s] && slot_id_q[s] == b_id_q;
      b_hit[s]   = b_match[s] && slot_order_q[s] == '0;
      if (b_hit[s]) begin
        b_slot_found = 1'b1;
        b_slot       = SLOT_W'(s);
      end
    end
  end

  assign b_done = |b_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < WR_SLOTS; s++) begin
        slot_valid_q[s] <= 1'b0;
        slot_order_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < WR_SLOTS; s++) begin
        if (b_match[s] && !b_hit[s]) slot_order_q[s] <= slot_order_q[s] - 1'b1;
        if (b_hit[s]) slot_valid_q[s] <= 1'b0;
      end
      if (write_accept) begin
        slot_valid_q[slot_free] <= 1'b1;
        slot_order_q[slot_free] <= insert_order;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_accept) begin
      slot_htid_q[slot_free] <= in_q.htid;
      slot_line_q[slot_free] <= in_q.line;
      slot_strb_q[slot_free] <= in_q.strb;
      slot_id_q[slot_free]   <= insert_id;
    end
  end

  // AW QUEUE AND CHANNEL
  logic              aw_queue_empty;
  logic [SLOT_W-1:0] aw_queue_head;
  logic              aw_load;

  rb_fifo #(
      .DEPTH(WR_SLOTS),
      .WIDTH(SLOT_W)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (write_accept),
      .push_data_i(slot_free),
      .full_o     (aw_queue_full),
      .pop_i      (aw_load),
      .pop_data_o (aw_queue_head),
      .empty_o    (aw_queue_empty),
      .count_o    ()
  );

  assign aw_load = !aw_queue_empty && (!awvalid_o || awready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
    end else if (aw_load) begin
      awvalid_o <= 1'b1;
    end else if (awready_i) begin
      awvalid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      awid_o   <= slot_id_q[aw_queue_head];
      awaddr_o <= pa_of(slot_line_q[aw_queue_head], slice_id_i);
    end
  end

  // W PATH
  // Data is read from the buffer only while the W stage has room for it. The
  // room test leaves out the W handshake of the cycle, to keep WREADY off the
  // data-buffer read, so the stage holds three lines to take one per cycle.
  localparam int W_DEPTH = 3;
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);

  logic                  w_queue_empty;
  logic [    SLOT_W-1:0] w_queue_head;
  logic                  w_read;
  logic                  w_read_q;
  logic [    SLOT_W-1:0] w_read_slot_q;
  logic                  w_out_full;
  logic                  w_out_empty;
  logic [ W_COUNT_W-1:0] w_out_count;
  logic [LINE_BYTES-1:0] w_out_strb;

  rb_fifo #(
      .DEPTH(WR_SLOTS),
      .WIDTH(SLOT_W)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (write_accept),
      .push_data_i(slot_free),
      .full_o     (w_queue_full),
      .pop_i      (w_read),
      .pop_data_o (w_queue_head),
      .empty_o    (w_queue_empty),
      .count_o    ()
  );

  assign buf_rd_valid_o = !w_queue_empty &&
      ((W_COUNT_W + 1)'(w_out_count) + (W_COUNT_W + 1)'(w_read_q) < (W_COUNT_W + 1)'(W_DEPTH));
  assign buf_rd_htid_o = slot_htid_q[w_queue_head];
  assign w_read = buf_rd_valid_o && buf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_read_q <= 1'b0;
    end else begin
      w_read_q <= w_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_read) w_read_slot_q <= w_queue_head;
  end

  rb_fifo #(
      .DEPTH(W_DEPTH),
      .WIDTH(LINE_BYTES + LINE_BITS)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (w_read_q),
      .push_data_i({slot_strb_q[w_read_slot_q], buf_rd_data_i}),
      .full_o     (w_out_full),
      .pop_i      (wvalid_o && wready_i),
      .pop_data_o ({w_out_strb, wdata_o}),
      .empty_o    (w_out_empty),
      .count_o    (w_out_count)
  );

  assign wvalid_o = !w_out_empty;
  assign wstrb_o = w_out_strb;

  // the line has left the buffer once its data sits in the W stage
  assign mwr_taken_valid_o = w_read_q;
  assign mwr_taken_htid_o = slot_htid_q[w_read_slot_q];

  // READ PATH
  logic                       rd_queue_full;
  logic                       rd_queue_empty;
  rb_mem_rd_t                 rd_head;
  logic                       rd_blocked;
  logic                       ar_load;
  logic       [  READS_W-1:0] reads_q;
  logic                       r_valid_q;
  logic       [   HTID_W-1:0] r_htid_q;
  logic       [LINE_BITS-1:0] r_data_q;
  logic                       r_err_q;
  logic                       r_take;
  logic                       r_write;

  rb_fifo #(
      .DEPTH(4),
      .WIDTH($bits(rb_mem_rd_t))
  ) u_rd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mrd_valid_i && mrd_ready_o),
      .push_data_i(mrd_i),
      .full_o     (rd_queue_full),
      .pop_i      (ar_load),
      .pop_data_o (rd_head),
      .empty_o    (rd_queue_empty),
      .count_o    ()
  );

  assign mrd_ready_o = !rd_queue_full;

  // a read waits while any older write to its line is queued or unanswered
  always_comb begin
    rd_blocked = 1'b0;
    for (int s = 0; s < WR_SLOTS; s++) begin
      if (slot_valid_q[s] && slot_line_q[s] == rd_head.line) rd_blocked = 1'b1;
    end
  end

  assign ar_load = !rd_queue_empty && !rd_blocked && (!arvalid_o || arready_i)
                   && (reads_q < READS_W'(MEM_READS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
    end else if (ar_load) begin
      arvalid_o <= 1'b1;
    end else if (arready_i) begin
      arvalid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      arid_o   <= MEM_ID_W'(rd_head.htid);
      araddr_o <= pa_of(rd_head.line, slice_id_i);
    end
  end

  // reads counted from the AR load, so the limit holds with AR held by the memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + READS_W'(ar_load) - READS_W'(rvalid_i && rready_o);
    end
  end

  // R STAGE
  assign r_write  = r_valid_q && buf_wr_ready_i;
  assign rready_o = awake_q && (!r_valid_q || r_write);
  assign r_take   = rvalid_i && rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (r_take) begin
      r_valid_q <= 1'b1;
    end else if (r_write) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_htid_q <= HTID_W'(rid_i);
      r_data_q <= rdata_i;
      r_err_q  <= (rresp_i != RESP_OKAY);
    end
  end

  assign buf_wr_valid_o = r_valid_q;
  assign buf_wr_htid_o  = r_htid_q;
  assign buf_wr_data_o  = r_data_q;

  // The buffer writes a line the cycle after it is presented, so the tracker
  // hears of the read in the cycle of the RAM write and reads it later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrd_done_valid_o <= 1'b0;
    end else begin
      mrd_done_valid_o <= r_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_write) begin
      mrd_done_htid_o <= r_htid_q;
      mrd_done_err_o  <= r_err_q;
    end
  end

  // ERRORS
  // Reads and writes log on outputs of their own, because a failed read can
  // leave the R stage in the cycle that a failed B is matched.
  logic write_failed;
  logic read_failed;

  assign write_failed = b_done && b_resp_q != RESP_OKAY;
  assign read_failed  = r_write && r_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o      <= 1'b0;
      err_o            <= '0;
      read_err_valid_o <= 1'b0;
      read_err_o       <= '0;
    end else begin
      err_valid_o      <= write_failed;
      read_err_valid_o <= read_failed;
      if (write_failed) begin
        err_o.code <= ERR_MEM_WRITE;
        err_o.info <= 28'(slot_htid_q[b_slot]);
      end
      if (read_failed) begin
        read_err_o.code <= ERR_MEM_READ;
        read_err_o.info <= 28'(r_htid_q);
      end
    end
  end

  // CHECKS
  `RB_ASSERT_HANDSHAKE(ArStable, arvalid_o, arready_i, {arid_o, araddr_o})
  `RB_ASSERT_HANDSHAKE(AwStable, awvalid_o, awready_i, {awid_o, awaddr_o})
  `RB_ASSERT_HANDSHAKE(WStable, wvalid_o, wready_i, {wdata_o, wstrb_o})
  `RB_ASSERT_IMPL(BMatchesWrite, b_valid_q, b_slot_found)
  `RB_ASSERT_IMPL(RLastSet, rvalid_i, rlast_i)
  `RB_ASSERT_IMPL(WStageHasRoom, w_read_q, !w_out_full)
  `RB_ASSERT(ReadsBounded, reads_q <= READS_W'(MEM_READS))
  `RB_ASSERT_NEXT(WriteErrorLogged, write_failed, err_valid_o && err_o.code == ERR_MEM_WRITE)
  `RB_ASSERT_NEXT(ReadErrorLogged, read_failed, read_err_valid_o && read_err_o.code == ERR_MEM_READ)
  `RB_COVER(ReadAndWriteFailTogether, write_failed && read_failed)

`ifndef SYNTHESIS
  // Reads outstanding per HTID, for the rule that no write meets an older read of its line.
  logic              read_open        [HTIDS];
  logic [LINE_W-1:0] read_line        [HTIDS];
  logic              write_meets_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < HTIDS; h++) read_open[h] <= 1'b0;
    end else begin
      if (r_take) read_open[rid_i] <= 1'b0;
      if (mrd_valid_i && mrd_ready_o) begin
        read_open[mrd_i.htid] <= 1'b1;
        read_line[mrd_i.htid] <= mrd_i.line;
      end
    end
  end

  always_comb begin
    write_meets_read = 1'b0;
    for (int h = 0; h < HTIDS; h++) begin
      if (read_open[h] && read_line[h] == in_q.line) write_meets_read = 1'b1;
    end
  end

  `RB_ASSERT_IMPL(NoWriteAfterOpenRead, write_accept, !write_meets_read)
`endif

endmodule
