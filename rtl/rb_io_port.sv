// AXI4 I/O-coherent slave port that splits bursts into per-line internal requests.
`include "rb_assert.svh"

module rb_io_port
  import rb_pkg::*;
#(
    parameter int PORT     = 0,
    parameter int IO_SLOTS = 128
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               open_i,

    // AXI4 write address
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [   IO_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [ IO_USER_W-1:0] awuser_i,   // {TARGET, STASH}
    // Exclusive accesses are done as normal ones, so the lock bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  awlock_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 write data
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,

    // AXI4 write response
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic [IO_ID_W-1:0] bid_o,
    output logic [        1:0] bresp_o,

    // AXI4 read address
    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [   IO_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  arlock_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read data
    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic [   IO_ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,

    // internal requests to the ingress
    output logic    req_valid_o,
    output logic    req_next_o,   // a second request waits behind req_o
    output rb_req_t req_o,
    input  logic    req_ready_i,

    // tracker copies a write line into the data buffer
    input  logic                  wdata_cmd_valid_i,
    output logic                  wdata_cmd_ready_o,
    input  logic [     TXN_W-1:0] wdata_cmd_slot_i,
    input  logic [    HTID_W-1:0] wdata_cmd_htid_i,
    output logic                  buf_wr_valid_o,
    input  logic                  buf_wr_ready_i,
    output logic [    HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BYTES-1:0] buf_wr_strb_o,
    output logic [ LINE_BITS-1:0] buf_wr_data_o,

    // tracker hands over read data held in the data buffer
    input  logic                 rdata_cmd_valid_i,
    output logic                 rdata_cmd_ready_o,
    input  logic [    TXN_W-1:0] rdata_cmd_slot_i,
    input  logic [   HTID_W-1:0] rdata_cmd_htid_i,
    input  logic                 rdata_cmd_err_i,
    output logic                 buf_rd_valid_o,
    input  logic                 buf_rd_ready_i,
    output logic [   HTID_W-1:0] buf_rd_htid_o,
    input  logic [LINE_BITS-1:0] buf_rd_data_i,

    // a line write has finished at the home
    input logic             wdone_valid_i,
    input logic [TXN_W-1:0] wdone_slot_i,

    // refused bursts and bad stash targets
    output logic    err_valid_o,
    output rb_err_t err_o
);

  localparam int SLOT_W = (IO_SLOTS > 1) ? $clog2(IO_SLOTS) : 1;

  function automatic logic [IO_SLOTS-1:0] decode(logic [SLOT_W-1:0] slot);
    return IO_SLOTS'(1) << slot;
  endfunction

  // OPEN
  // Registered so that READY stays low in reset whatever open_i does.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_i;
    end
  end

  // READ SIDE
  logic                  rd_valid;
  logic                  rd_ready;
  logic    [ LINE_W-1:0] rd_line;
  logic    [IO_ID_W-1:0] rd_id;
  logic    [        7:0] rd_beats;
  logic                  rd_last;
  logic                  rd_refused;
  logic                  rd_keep;
  logic                  rd_again;
  logic                  read_err_valid;
  rb_err_t               read_err;
  logic                  read_err_taken;

  rb_io_read #(
      .PORT(PORT)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .open_i           (open_q),
      .arvalid_i        (arvalid_i),
      .arready_o        (arready_o),
      .arid_i           (arid_i),
      .araddr_i         (araddr_i),
      .arlen_i          (arlen_i),
      .arsize_i         (arsize_i),
      .arburst_i        (arburst_i),
      .segment_valid_o  (rd_valid),
      .segment_ready_i  (rd_ready),
      .segment_line_o   (rd_line),
      .segment_id_o     (rd_id),
      .segment_beats_o  (rd_beats),
      .segment_last_o   (rd_last),
      .segment_refused_o(rd_refused),
      .segment_keep_o   (rd_keep),
      .segment_again_o  (rd_again),
      .err_valid_o      (read_err_valid),
      .err_o            (read_err),
      .err_taken_i      (read_err_taken)
  );

  // WRITE SIDE
  logic                     wr_valid;
  logic                     wr_ready;
  logic    [    LINE_W-1:0] wr_line;
  logic    [   IO_ID_W-1:0] wr_id;
  logic    [ LINE_BITS-1:0] wr_data;
  logic    [LINE_BYTES-1:0] wr_strb;
  logic                     wr_last;
  logic                     wr_refused;
  logic                     wr_keep;
  logic                     wr_again;
  logic                     wr_stash;
  logic    [   AGENT_W-1:0] wr_target;
  logic                     write_err_valid;
  rb_err_t                  write_err;
  logic                     write_err_taken;

  rb_io_write #(
      .PORT(PORT)
  ) u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .open_i           (open_q),
      .awvalid_i        (awvalid_i),
      .awready_o        (awready_o),
      .awid_i           (awid_i),
      .awaddr_i         (awaddr_i),
      .awlen_i          (awlen_i),
      .awsize_i         (awsize_i),
      .awburst_i        (awburst_i),
      .awuser_i         (awuser_i),
      .wvalid_i         (wvalid_i),
      .wready_o         (wready_o),
      .wdata_i          (wdata_i),
      .wstrb_i          (wstrb_i),
      .wlast_i          (wlast_i),
      .segment_valid_o  (wr_valid),
      .segment_ready_i  (wr_ready),
      .segment_line_o   (wr_line),
      .segment_id_o     (wr_id),
      .segment_data_o   (wr_data),
      .segment_strb_o   (wr_strb),
      .segment_last_o   (wr_last),
      .segment_refused_o(wr_refused),
      .segment_keep_o   (wr_keep),
      .segment_again_o  (wr_again),
      .segment_stash_o  (wr_stash),
      .segment_target_o (wr_target),
      .err_valid_o      (write_err_valid),
      .err_o            (write_err),
      .err_taken_i      (write_err_taken)
  );

  // ERROR MERGE
  assign write_err_taken = write_err_valid;
  assign read_err_taken  = read_err_valid && !write_err_valid;
  assign err_valid_o     = write_err_valid || read_err_valid;
  assign err_o           = write_err_valid ? write_err : read_err;

  // SLOT POOL
  logic [IO_SLOTS-1:0] free;
  logic [IO_SLOTS-1:0] freed;
  logic [IO_SLOTS-1:0] taken;
  logic [  SLOT_W-1:0] pick;
  logic                pick_valid;
  logic                alloc;

  rb_io_slot_pool #(
      .IO_SLOTS(IO_SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_slot_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc),
      .freed_i     (freed),
      .pick_o      (pick),
      .pick_valid_o(pick_valid),
      .taken_o     (taken),
      .free_o      (free)
  );

  // SEGMENT ARBITRATION
  // Both sides compete for the slot pick and the request queue, and a turn
  // bit alternates them when both are ready in one cycle.
  logic                  req_full;
  logic                  read_order_full;
  logic                  write_order_full;
  logic                  return_valid;
  logic [    SLOT_W-1:0] read_keep_slot_q;
  logic [    SLOT_W-1:0] write_keep_slot_q;
  logic [LINE_BYTES-1:0] write_keep_strb_q;
  logic                  turn_q;  // 1 favours the write side

  logic                  rd_new;
  logic                  rd_want;
  logic                  rd_go;
  logic [    SLOT_W-1:0] rd_slot;
  logic [LINE_BYTES-1:0] wr_mask;
  logic                  wr_any;
  logic                  wr_alloc;
  logic                  wr_req;
  logic                  wr_entry;
  logic                  wr_store;
  logic                  wr_all_but_store;
  logic                  wr_want;
  logic                  wr_go;
  logic [    SLOT_W-1:0] wr_slot;
  logic                  conflict;

  assign rd_new = !rd_refused && !rd_again;
  assign rd_want = rd_valid && !(read_order_full && (rd_refused || rd_again)) &&
                   (!rd_new || (pick_valid && !req_full));
  assign rd_slot = rd_again ? read_keep_slot_q : pick;

  assign wr_mask = wr_again ? (write_keep_strb_q | wr_strb) : wr_strb;
  assign wr_any = (wr_mask != '0);
  assign wr_alloc = !wr_refused && (wr_keep || (!wr_again && wr_any));
  assign wr_req = !wr_refused && !wr_keep && wr_any;
  assign wr_entry = !wr_keep && (wr_req || wr_last);
  assign wr_store = wr_alloc || (wr_again && wr_any);
  assign wr_all_but_store   = wr_valid && (!wr_alloc || pick_valid) && (!wr_req || !req_full) &&
                    (!wr_entry || wr_req || !write_order_full);
  assign wr_want = wr_all_but_store && (!wr_store || !return_valid);
  assign wr_slot = wr_again ? write_keep_slot_q : pick;

  assign conflict = rd_want && rd_new && wr_want && (wr_alloc || wr_req);
  assign rd_go = rd_want && !(conflict && turn_q);
  assign wr_go = wr_want && !(conflict && !turn_q);
  assign rd_ready = rd_go;
  assign wr_ready = wr_go;
  assign alloc = (rd_go && rd_new) || (wr_go && wr_alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q            <= 1'b0;
      read_keep_slot_q  <= '0;
      write_keep_slot_q <= '0;
      write_keep_strb_q <= '0;
    end else begin
      if (conflict) begin
        turn_q <= !turn_q;
      end
      if (rd_go && rd_keep) begin
        read_keep_slot_q <= pick;
      end
      if (wr_go && wr_keep) begin
        write_keep_slot_q <= pick;
        write_keep_strb_q <= wr_strb;
      end
    end
  end

  // REQUEST QUEUE
  // The ingress grants credits to the first two requests of the queue. A
  // third entry lets a new request in while the second waits behind the one
  // being taken, so the port can send a request every cycle.
  localparam int REQ_DEPTH = 3;
  localparam int REQ_COUNT_W = $clog2(REQ_DEPTH + 1);

  logic                      req_push;
  rb_req_t                   req_in;
  logic                      req_empty;
  logic    [REQ_COUNT_W-1:0] req_count;

  assign req_push = (rd_go && rd_new) || (wr_go && wr_req);

  always_comb begin
    req_in        = '0;
    req_in.io     = 1'b1;
    req_in.src    = AGENT_W'(PORT);
    req_in.op     = REQ_READ_ONCE;
    req_in.txn_id = TXN_W'(pick);
    req_in.line   = rd_line;
    if (!(rd_go && rd_new)) begin
      if (wr_stash) begin
        req_in.op = (wr_mask == '1) ? REQ_WRITE_UNIQUE_FULL_STASH : REQ_WRITE_UNIQUE_PTL_STASH;
      end else begin
        req_in.op = (wr_mask == '1) ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL;
      end
      req_in.txn_id    = TXN_W'(wr_slot);
      req_in.line      = wr_line;
      req_in.stash_tgt = wr_stash ? wr_target : '0;
    end
  end

  rb_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(rb_req_t))
  ) u_req_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (req_push),
      .push_data_i(req_in),
      .full_o     (req_full),
      .pop_i      (req_valid_o && req_ready_i),
      .pop_data_o (req_o),
      .empty_o    (req_empty),
      .count_o    (req_count)
  );

  assign req_valid_o = !req_empty;
  assign req_next_o  = (req_count >= REQ_COUNT_W'(2));

  // READ DATA OUT
  logic                 read_hold;
  logic [   SLOT_W-1:0] return_slot;
  logic                 line_want;
  logic                 line_store;
  logic [   SLOT_W-1:0] line_slot;
  logic                 line_go;
  logic [LINE_BITS-1:0] line_data;
  logic                 read_free_valid;
  logic [   SLOT_W-1:0] read_free_slot;

  // Returned data takes the line write port in the cycle it arrives. A write
  // segment turned away by it holds back the next data-buffer read, so the
  // write waits at most two cycles. The hold is registered because the
  // segment checks are too late for the data-buffer read address.
  logic                 read_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_q <= 1'b0;
    end else begin
      read_hold_q <= wr_all_but_store && wr_store && return_valid;
    end
  end

  assign read_hold = read_hold_q;

  rb_io_read_out #(
      .IO_SLOTS(IO_SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_read_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (rd_go),
      .push_slot_i      (rd_slot),
      .push_beats_i     (rd_beats),
      .push_id_i        (rd_id),
      .push_last_i      (rd_last),
      .push_zero_i      (rd_refused),
      .push_free_i      (!rd_refused && !rd_keep),
      .push_keep_i      (rd_keep),
      .push_again_i     (rd_again),
      .full_o           (read_order_full),
      .taken_i          (taken),
      .rdata_cmd_valid_i(rdata_cmd_valid_i),
      .rdata_cmd_ready_o(rdata_cmd_ready_o),
      .rdata_cmd_slot_i (SLOT_W'(rdata_cmd_slot_i)),
      .rdata_cmd_htid_i (rdata_cmd_htid_i),
      .rdata_cmd_err_i  (rdata_cmd_err_i),
      .hold_i           (read_hold),
      .buf_rd_valid_o   (buf_rd_valid_o),
      .buf_rd_ready_i   (buf_rd_ready_i),
      .buf_rd_htid_o    (buf_rd_htid_o),
      .return_valid_o   (return_valid),
      .return_slot_o    (return_slot),
      .line_want_o      (line_want),
      .line_store_o     (line_store),
      .line_slot_o      (line_slot),
      .line_go_i        (line_go),
      .line_data_i      (line_data),
      .free_valid_o     (read_free_valid),
      .free_slot_o      (read_free_slot),
      .rvalid_o         (rvalid_o),
      .rready_i         (rready_i),
      .rid_o            (rid_o),
      .rdata_o          (rdata_o),
      .rresp_o          (rresp_o),
      .rlast_o          (rlast_o)
  );

  // LINE STORE
  rb_io_line_store #(
      .IO_SLOTS(IO_SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_line_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .return_valid_i   (return_valid),
      .return_slot_i    (return_slot),
      .return_data_i    (buf_rd_data_i),
      .segment_valid_i  (wr_go && wr_store),
      .segment_slot_i   (wr_slot),
      .segment_data_i   (wr_data),
      .segment_strb_i   (wr_strb),
      .mask_valid_i     (wr_go && wr_req),
      .mask_i           (wr_mask),
      .line_want_i      (line_want),
      .line_store_i     (line_store),
      .line_slot_i      (line_slot),
      .line_go_o        (line_go),
      .line_data_o      (line_data),
      .wdata_cmd_valid_i(wdata_cmd_valid_i),
      .wdata_cmd_ready_o(wdata_cmd_ready_o),
      .wdata_cmd_slot_i (SLOT_W'(wdata_cmd_slot_i)),
      .wdata_cmd_htid_i (wdata_cmd_htid_i),
      .buf_wr_valid_o   (buf_wr_valid_o),
      .buf_wr_ready_i   (buf_wr_ready_i),
      .buf_wr_htid_o    (buf_wr_htid_o),
      .buf_wr_strb_o    (buf_wr_strb_o),
      .buf_wr_data_o    (buf_wr_data_o)
  );

  // WRITE RETIRE
  logic [IO_SLOTS-1:0] write_freed;

  rb_io_write_retire #(
      .IO_SLOTS(IO_SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_write_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (wr_go && wr_entry),
      .push_has_slot_i(wr_req),
      .push_slot_i    (wr_slot),
      .push_last_i    (wr_last),
      .push_id_i      (wr_id),
      .push_err_i     (wr_refused),
      .full_o         (write_order_full),
      .taken_i        (taken),
      .wdone_valid_i  (wdone_valid_i),
      .wdone_slot_i   (SLOT_W'(wdone_slot_i)),
      .freed_o        (write_freed),
      .bvalid_o       (bvalid_o),
      .bready_i       (bready_i),
      .bid_o          (bid_o),
      .bresp_o        (bresp_o)
  );

  // SLOT FREES
  always_comb begin
    freed = write_freed;
    if (read_free_valid) begin
      freed = freed | decode(read_free_slot);
    end
    if (wr_go && wr_again && !wr_any) begin
      freed = freed | decode(write_keep_slot_q);
    end
  end

  // CHECKS
  // A wrap that visits its first line twice holds that line's slot while its
  // other lines pass through. Reads and writes can each hold one, so fewer
  // than three slots can deadlock.
  `RB_ASSERT(SlotCountInRange, IO_SLOTS >= 3 && IO_SLOTS <= (1 << TXN_W))
  `RB_ASSERT_IMPL(WriteDoneSlotBusy, wdone_valid_i,
                  32'(wdone_slot_i) < IO_SLOTS && !free[SLOT_W'(wdone_slot_i)])
  `RB_ASSERT_IMPL(ReadCommandSlotBusy, rdata_cmd_valid_i,
                  32'(rdata_cmd_slot_i) < IO_SLOTS && !free[SLOT_W'(rdata_cmd_slot_i)])
  `RB_ASSERT_IMPL(WriteCommandSlotBusy, wdata_cmd_valid_i,
                  32'(wdata_cmd_slot_i) < IO_SLOTS && !free[SLOT_W'(wdata_cmd_slot_i)])
  `RB_ASSERT_IMPL(RequestsOnlyWhenOpen, req_valid_o, open_q)
  `RB_ASSERT_HANDSHAKE(RequestHeld, req_valid_o, req_ready_i, req_o)

  // A read report that meets a write report waits in its own log for the
  // next cycle, and its burst waits behind it, so neither report is lost.
  `RB_ASSERT_IMPL(WriteLogTakenAtOnce, write_err_valid, write_err_taken)
  `RB_ASSERT_HANDSHAKE(ReadLogHeld, read_err_valid, read_err_taken, read_err)

endmodule
