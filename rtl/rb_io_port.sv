// AXI4 I/O-coherent slave port that turns bursts into per-line internal requests through line slots.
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

    // refused bursts
    output logic    err_valid_o,
    output rb_err_t err_o
);

  localparam int SLOT_W = (IO_SLOTS > 1) ? $clog2(IO_SLOTS) : 1;
  localparam int BYTE_W = 8;
  localparam int CNT2_W = 2;  // count of a two-entry queue
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [7:0]         beats;  // minus one
    logic [IO_ID_W-1:0] id;
    logic               last;
    logic               zero;   // refused burst, no slot
    logic               free;   // last visit of the slot
  } rseg_t;

  typedef struct packed {
    logic               has_slot;
    logic [SLOT_W-1:0]  slot;
    logic               last;
    logic [IO_ID_W-1:0] id;
    logic               err;
  } bline_t;

  typedef struct packed {
    logic [LINE_BITS-1:0] data;
    logic [IO_ID_W-1:0]   id;
    logic [1:0]           resp;
    logic [7:0]           beats;
    logic                 last;
  } rline_t;

  typedef struct packed {
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] strb;
    logic [HTID_W-1:0]     htid;
  } copy_t;

  function automatic logic [IO_SLOTS-1:0] lowest(logic [IO_SLOTS-1:0] bits);
    logic [IO_SLOTS-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < IO_SLOTS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [SLOT_W-1:0] encode(logic [IO_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (onehot[i]) index = index | SLOT_W'(i);
    end
    return index;
  endfunction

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
  logic                  rs_valid;
  logic                  rs_ready;
  logic    [ LINE_W-1:0] rs_line;
  logic    [IO_ID_W-1:0] rs_id;
  logic    [        7:0] rs_beats;
  logic                  rs_last;
  logic                  rs_refused;
  logic                  rs_keep;
  logic                  rs_again;
  logic                  read_err_valid;
  rb_err_t               read_err;
  logic                  read_err_taken;

  rb_io_read #(
      .PORT(PORT)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   (slice_id_i),
      .open_i       (open_q),
      .arvalid_i    (arvalid_i),
      .arready_o    (arready_o),
      .arid_i       (arid_i),
      .araddr_i     (araddr_i),
      .arlen_i      (arlen_i),
      .arsize_i     (arsize_i),
      .arburst_i    (arburst_i),
      .seg_valid_o  (rs_valid),
      .seg_ready_i  (rs_ready),
      .seg_line_o   (rs_line),
      .seg_id_o     (rs_id),
      .seg_beats_o  (rs_beats),
      .seg_last_o   (rs_last),
      .seg_refused_o(rs_refused),
      .seg_keep_o   (rs_keep),
      .seg_again_o  (rs_again),
      .err_valid_o  (read_err_valid),
      .err_o        (read_err),
      .err_taken_i  (read_err_taken)
  );

  // WRITE SIDE
  logic                     ws_valid;
  logic                     ws_ready;
  logic    [    LINE_W-1:0] ws_line;
  logic    [   IO_ID_W-1:0] ws_id;
  logic    [ LINE_BITS-1:0] ws_data;
  logic    [LINE_BYTES-1:0] ws_strb;
  logic                     ws_last;
  logic                     ws_refused;
  logic                     ws_keep;
  logic                     ws_again;
  logic                     write_err_valid;
  rb_err_t                  write_err;
  logic                     write_err_taken;

  rb_io_write #(
      .PORT(PORT)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   (slice_id_i),
      .open_i       (open_q),
      .awvalid_i    (awvalid_i),
      .awready_o    (awready_o),
      .awid_i       (awid_i),
      .awaddr_i     (awaddr_i),
      .awlen_i      (awlen_i),
      .awsize_i     (awsize_i),
      .awburst_i    (awburst_i),
      .wvalid_i     (wvalid_i),
      .wready_o     (wready_o),
      .wdata_i      (wdata_i),
      .wstrb_i      (wstrb_i),
      .wlast_i      (wlast_i),
      .seg_valid_o  (ws_valid),
      .seg_ready_i  (ws_ready),
      .seg_line_o   (ws_line),
      .seg_id_o     (ws_id),
      .seg_data_o   (ws_data),
      .seg_strb_o   (ws_strb),
      .seg_last_o   (ws_last),
      .seg_refused_o(ws_refused),
      .seg_keep_o   (ws_keep),
      .seg_again_o  (ws_again),
      .err_valid_o  (write_err_valid),
      .err_o        (write_err),
      .err_taken_i  (write_err_taken)
  );

  // ERROR MERGE
  assign write_err_taken = write_err_valid;
  assign read_err_taken  = read_err_valid && !write_err_valid;
  assign err_valid_o     = write_err_valid || read_err_valid;
  assign err_o           = write_err_valid ? write_err : read_err;

  // SLOT POOL
  logic [IO_SLOTS-1:0] free_q;
  logic [IO_SLOTS-1:0] freed_q;  // frees reach the pool a cycle late
  logic [IO_SLOTS-1:0] freed;
  logic [IO_SLOTS-1:0] taken;
  logic [IO_SLOTS-1:0] after_take;
  logic [IO_SLOTS-1:0] after_wait;
  logic [  SLOT_W-1:0] pick_q;
  logic                pick_valid_q;
  logic                alloc;

  assign taken      = alloc ? decode(pick_q) : '0;
  assign after_take = lowest((free_q & ~decode(pick_q)) | freed_q);
  assign after_wait = lowest(free_q | freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      freed_q      <= '0;
      pick_q       <= '0;
      pick_valid_q <= 1'b1;
    end else begin
      free_q  <= (free_q & ~taken) | freed_q;
      freed_q <= freed;
      if (alloc) begin
        pick_q       <= encode(after_take);
        pick_valid_q <= (after_take != '0);
      end else if (!pick_valid_q) begin
        pick_q       <= encode(after_wait);
        pick_valid_q <= (after_wait != '0);
      end
    end
  end

  // SEGMENT ARBITRATION
  // Both sides compete for the slot pick and the request queue; a turn bit
  // alternates them when both are ready in one cycle.
  logic                  req_full;
  logic                  rseg_full;
  logic                  bline_full;
  logic                  ret_valid_q;
  logic [    SLOT_W-1:0] rkeep_slot_q;
  logic [    SLOT_W-1:0] wkeep_slot_q;
  logic [LINE_BYTES-1:0] wkeep_strb_q;
  logic                  turn_q;  // 1 favours the write side

  logic                  rs_new;
  logic                  rs_want;
  logic                  rs_go;
  logic [    SLOT_W-1:0] rs_slot;
  logic [LINE_BYTES-1:0] ws_mask;
  logic                  ws_any;
  logic                  ws_alloc;
  logic                  ws_req;
  logic                  ws_entry;
  logic                  ws_ram;
  logic                  ws_set;
  logic                  ws_want;
  logic                  ws_go;
  logic [    SLOT_W-1:0] ws_slot;
  logic                  conflict;

  assign rs_new = !rs_refused && !rs_again;
  assign rs_want = rs_valid && !rseg_full && (!rs_new || (pick_valid_q && !req_full));
  assign rs_slot = rs_again ? rkeep_slot_q : pick_q;

  assign ws_mask = ws_again ? (wkeep_strb_q | ws_strb) : ws_strb;
  assign ws_any = (ws_mask != '0);
  assign ws_alloc = !ws_refused && (ws_keep || (!ws_again && ws_any));
  assign ws_req = !ws_refused && !ws_keep && ws_any;
  assign ws_entry = !ws_keep && (ws_req || ws_last);
  assign ws_ram = ws_alloc || (ws_again && ws_any);
  assign ws_set   = ws_valid && (!ws_alloc || pick_valid_q) && (!ws_req || !req_full) &&
                    (!ws_entry || !bline_full);
  assign ws_want = ws_set && (!ws_ram || !ret_valid_q);
  assign ws_slot = ws_again ? wkeep_slot_q : pick_q;

  assign conflict = rs_want && rs_new && ws_want && (ws_alloc || ws_req);
  assign rs_go = rs_want && !(conflict && turn_q);
  assign ws_go = ws_want && !(conflict && !turn_q);
  assign rs_ready = rs_go;
  assign ws_ready = ws_go;
  assign alloc = (rs_go && rs_new) || (ws_go && ws_alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q       <= 1'b0;
      rkeep_slot_q <= '0;
      wkeep_slot_q <= '0;
      wkeep_strb_q <= '0;
    end else begin
      if (conflict) begin
        turn_q <= !turn_q;
      end
      if (rs_go && rs_keep) begin
        rkeep_slot_q <= pick_q;
      end
      if (ws_go && ws_keep) begin
        wkeep_slot_q <= pick_q;
        wkeep_strb_q <= ws_strb;
      end
    end
  end

  // REQUEST QUEUE
  logic    req_push;
  rb_req_t req_in;
  logic    req_empty;

  assign req_push = (rs_go && rs_new) || (ws_go && ws_req);

  always_comb begin
    req_in        = '0;
    req_in.io     = 1'b1;
    req_in.src    = AGENT_W'(PORT);
    req_in.op     = REQ_READ_ONCE;
    req_in.txn_id = TXN_W'(pick_q);
    req_in.line   = rs_line;
    if (!(rs_go && rs_new)) begin
      req_in.op     = (ws_mask == '1) ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL;
      req_in.txn_id = TXN_W'(ws_slot);
      req_in.line   = ws_line;
    end
  end

  rb_fifo #(
      .DEPTH(2),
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
      .count_o    ()
  );

  assign req_valid_o = !req_empty;

  // READ ORDER
  // The queue head is copied into a register so that the 128-way read mux
  // stays out of the store address path.
  rseg_t rseg_in;
  rseg_t rseg_queue_head;
  logic  rseg_queue_empty;
  logic  rseg_load;
  rseg_t rseg_head;
  logic  rseg_empty;
  logic  rseg_pop;

  always_comb begin
    rseg_in       = '0;
    rseg_in.slot  = rs_slot;
    rseg_in.beats = rs_beats;
    rseg_in.id    = rs_id;
    rseg_in.last  = rs_last;
    rseg_in.zero  = rs_refused;
    rseg_in.free  = !rs_refused && !rs_keep;
  end

  rb_fifo #(
      .DEPTH(IO_SLOTS),
      .WIDTH($bits(rseg_t))
  ) u_read_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rs_go),
      .push_data_i(rseg_in),
      .full_o     (rseg_full),
      .pop_i      (rseg_load),
      .pop_data_o (rseg_queue_head),
      .empty_o    (rseg_queue_empty),
      .count_o    ()
  );

  assign rseg_load = !rseg_queue_empty && (rseg_empty || rseg_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rseg_empty <= 1'b1;
      rseg_head  <= '0;
    end else begin
      if (rseg_load) begin
        rseg_empty <= 1'b0;
        rseg_head  <= rseg_queue_head;
      end else if (rseg_pop) begin
        rseg_empty <= 1'b1;
      end
    end
  end

  // WRITE ORDER
  bline_t bline_in;
  bline_t bline_head;
  logic   bline_empty;
  logic   bline_pop;

  always_comb begin
    bline_in          = '0;
    bline_in.has_slot = ws_req;
    bline_in.slot     = ws_slot;
    bline_in.last     = ws_last;
    bline_in.id       = ws_id;
    bline_in.err      = ws_refused;
  end

  rb_fifo #(
      .DEPTH(IO_SLOTS),
      .WIDTH($bits(bline_t))
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ws_go && ws_entry),
      .push_data_i(bline_in),
      .full_o     (bline_full),
      .pop_i      (bline_pop),
      .pop_data_o (bline_head),
      .empty_o    (bline_empty),
      .count_o    ()
  );

  // READ DATA FROM THE DATA BUFFER
  logic              rcmd_full;
  logic              rcmd_empty;
  logic [SLOT_W-1:0] rcmd_slot;
  logic [HTID_W-1:0] rcmd_htid;
  logic              rcmd_err;
  logic              rcmd_pop;
  logic [SLOT_W-1:0] ret_slot_q;
  logic              ret_err_q;

  assign rdata_cmd_ready_o = !rcmd_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(SLOT_W + HTID_W + 1)
  ) u_read_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rdata_cmd_valid_i && rdata_cmd_ready_o),
      .push_data_i({SLOT_W'(rdata_cmd_slot_i), rdata_cmd_htid_i, rdata_cmd_err_i}),
      .full_o     (rcmd_full),
      .pop_i      (rcmd_pop),
      .pop_data_o ({rcmd_slot, rcmd_htid, rcmd_err}),
      .empty_o    (rcmd_empty),
      .count_o    ()
  );

  // Returned data takes the line write port in the cycle it arrives, so no
  // read is started while a write segment waits only for that port.
  assign buf_rd_valid_o = !rcmd_empty && !(ws_set && ws_ram);
  assign buf_rd_htid_o  = rcmd_htid;
  assign rcmd_pop       = buf_rd_valid_o && buf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_slot_q  <= '0;
      ret_err_q   <= 1'b0;
    end else begin
      ret_valid_q <= rcmd_pop;
      if (rcmd_pop) begin
        ret_slot_q <= rcmd_slot;
        ret_err_q  <= rcmd_err;
      end
    end
  end

  // SLOT STATE
  logic [IO_SLOTS-1:0] loaded_q;  // read data is in the line store
  logic [IO_SLOTS-1:0] bad_q;  // read data came with an error
  logic [IO_SLOTS-1:0] done_q;  // line write finished at the home

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
      bad_q    <= '0;
      done_q   <= '0;
    end else begin
      loaded_q <= loaded_q & ~taken;
      bad_q    <= bad_q & ~taken;
      done_q   <= done_q & ~taken;
      if (ret_valid_q) begin
        loaded_q[ret_slot_q] <= 1'b1;
        bad_q[ret_slot_q]    <= ret_err_q;
      end
      if (wdone_valid_i) begin
        done_q[SLOT_W'(wdone_slot_i)] <= 1'b1;
      end
    end
  end

  // STORE READ PORT USERS
  logic rline_empty;
  logic [CNT2_W-1:0] rline_count;
  logic rline_pop;
  logic copy_empty;
  logic [CNT2_W-1:0] copy_count;
  logic copy_pop;
  logic wcmd_full;
  logic wcmd_empty;
  logic [SLOT_W-1:0] wcmd_slot;
  logic [HTID_W-1:0] wcmd_htid;
  logic r_flight_q;
  logic [IO_ID_W-1:0] r_flight_id_q;
  logic [1:0] r_flight_resp_q;
  logic [7:0] r_flight_beats_q;
  logic r_flight_last_q;
  logic r_flight_zero_q;  // refused reads carry zero data and never touch the store
  logic c_flight_q;
  logic [HTID_W-1:0] c_flight_htid_q;
  logic read_turn_q;  // 1 favours copies
  logic r_want;
  logic r_store;
  logic c_want;
  logic both;
  logic r_go;
  logic c_go;

  // LINE STORE
  logic store_we;
  logic [SLOT_W-1:0] store_waddr;
  logic [LINE_BITS-1:0] store_wdata;
  logic [LINE_BITS-1:0] store_wmask;
  logic store_re;
  logic [SLOT_W-1:0] store_raddr;
  logic [LINE_BITS-1:0] store_rdata;
  logic mask_re;
  logic [LINE_BYTES-1:0] mask_rdata;

  always_comb begin
    store_we    = ret_valid_q || (ws_go && ws_ram);
    store_waddr = ret_valid_q ? ret_slot_q : ws_slot;
    store_wdata = ret_valid_q ? buf_rd_data_i : ws_data;
    for (int b = 0; b < LINE_BYTES; b++) begin
      store_wmask[b*BYTE_W+:BYTE_W] = {BYTE_W{ret_valid_q || ws_strb[b]}};
    end
  end

  rb_ram_1r1w #(
      .DEPTH(IO_SLOTS),
      .WIDTH(LINE_BITS)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .wmask_i(store_wmask)
  );

  rb_ram_1r1w #(
      .DEPTH(IO_SLOTS),
      .WIDTH(LINE_BYTES)
  ) u_masks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (mask_re),
      .raddr_i(wcmd_slot),
      .rdata_o(mask_rdata),
      .we_i   (ws_go && ws_req),
      .waddr_i(ws_slot),
      .wdata_i(ws_mask),
      .wmask_i('1)
  );

  // STORE READ ARBITRATION
  // R lines and copies to the data buffer share the read port. Each has a
  // two-entry output queue, and a read starts only when its line will find room.
  assign wdata_cmd_ready_o = !wcmd_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(SLOT_W + HTID_W)
  ) u_write_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wdata_cmd_valid_i && wdata_cmd_ready_o),
      .push_data_i({SLOT_W'(wdata_cmd_slot_i), wdata_cmd_htid_i}),
      .full_o     (wcmd_full),
      .pop_i      (c_go),
      .pop_data_o ({wcmd_slot, wcmd_htid}),
      .empty_o    (wcmd_empty),
      .count_o    ()
  );

  assign r_want = !rseg_empty && (rseg_head.zero || loaded_q[rseg_head.slot]) &&
                  ((rline_count + CNT2_W'(r_flight_q)) < (CNT2_W'(2) + CNT2_W'(rline_pop)));
  assign r_store = !rseg_head.zero;
  assign c_want = !wcmd_empty &&
                  ((copy_count + CNT2_W'(c_flight_q)) < (CNT2_W'(2) + CNT2_W'(copy_pop)));
  assign both = r_want && r_store && c_want;
  assign r_go = r_want && !(both && read_turn_q);
  assign c_go = c_want && !(both && !read_turn_q);

  assign rseg_pop = r_go;
  assign store_re = (r_go && r_store) || c_go;
  assign store_raddr = c_go ? wcmd_slot : rseg_head.slot;
  assign mask_re = c_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q      <= 1'b0;
      r_flight_q       <= 1'b0;
      r_flight_id_q    <= '0;
      r_flight_resp_q  <= RESP_OKAY;
      r_flight_beats_q <= '0;
      r_flight_last_q  <= 1'b0;
      r_flight_zero_q  <= 1'b0;
      c_flight_q       <= 1'b0;
      c_flight_htid_q  <= '0;
    end else begin
      if (both) begin
        read_turn_q <= !read_turn_q;
      end
      r_flight_q <= r_go;
      c_flight_q <= c_go;
      if (r_go) begin
        r_flight_id_q    <= rseg_head.id;
        r_flight_resp_q  <= (rseg_head.zero || bad_q[rseg_head.slot]) ? RESP_SLVERR : RESP_OKAY;
        r_flight_beats_q <= rseg_head.beats;
        r_flight_last_q  <= rseg_head.last;
        r_flight_zero_q  <= rseg_head.zero;
      end
      if (c_go) begin
        c_flight_htid_q <= wcmd_htid;
      end
    end
  end

  // R CHANNEL
  rline_t       rline_in;
  rline_t       rline_head;
  logic   [7:0] beat_q;
  logic         seg_done;

  assign rline_in = '{
          data: r_flight_zero_q ? '0 : store_rdata,
          id: r_flight_id_q,
          resp: r_flight_resp_q,
          beats: r_flight_beats_q,
          last: r_flight_last_q
      };

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(rline_t))
  ) u_read_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (r_flight_q),
      .push_data_i(rline_in),
      .full_o     (),
      .pop_i      (rline_pop),
      .pop_data_o (rline_head),
      .empty_o    (rline_empty),
      .count_o    (rline_count)
  );

  assign seg_done  = (beat_q == rline_head.beats);
  assign rvalid_o  = !rline_empty;
  assign rid_o     = rline_head.id;
  assign rdata_o   = rline_head.data;
  assign rresp_o   = rline_head.resp;
  assign rlast_o   = rline_head.last && seg_done;
  assign rline_pop = rvalid_o && rready_i && seg_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rvalid_o && rready_i) begin
      beat_q <= seg_done ? '0 : beat_q + 8'd1;
    end
  end

  // COPY TO THE DATA BUFFER
  copy_t copy_in;
  copy_t copy_head;

  assign copy_in = '{data: store_rdata, strb: mask_rdata, htid: c_flight_htid_q};

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(copy_t))
  ) u_copies (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (c_flight_q),
      .push_data_i(copy_in),
      .full_o     (),
      .pop_i      (copy_pop),
      .pop_data_o (copy_head),
      .empty_o    (copy_empty),
      .count_o    (copy_count)
  );

  assign buf_wr_valid_o = !copy_empty;
  assign buf_wr_htid_o  = copy_head.htid;
  assign buf_wr_strb_o  = copy_head.strb;
  assign buf_wr_data_o  = copy_head.data;
  assign copy_pop       = buf_wr_valid_o && buf_wr_ready_i;

  // B CHANNEL
  // Lines retire in issue order, so a burst's B follows every line write of
  // the burst and every older burst.
  logic               bvalid_q;
  logic [IO_ID_W-1:0] bid_q;
  logic               berr_q;
  logic               bline_ok;

  assign bline_ok  = !bline_empty && (!bline_head.has_slot || done_q[bline_head.slot]);
  assign bline_pop = bline_ok && (!bline_head.last || !bvalid_q || bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bid_q    <= '0;
      berr_q   <= 1'b0;
    end else if (bline_pop && bline_head.last) begin
      bvalid_q <= 1'b1;
      bid_q    <= bline_head.id;
      berr_q   <= bline_head.err;
    end else if (bready_i) begin
      bvalid_q <= 1'b0;
    end
  end

  assign bvalid_o = bvalid_q;
  assign bid_o    = bid_q;
  assign bresp_o  = berr_q ? RESP_SLVERR : RESP_OKAY;

  // SLOT FREES
  always_comb begin
    freed = '0;
    if (r_go && rseg_head.free) begin
      freed = freed | decode(rseg_head.slot);
    end
    if (bline_pop && bline_head.has_slot) begin
      freed = freed | decode(bline_head.slot);
    end
    if (ws_go && ws_again && !ws_any) begin
      freed = freed | decode(wkeep_slot_q);
    end
  end

  // CHECKS
  `RB_ASSERT(SlotsFitTxnId, IO_SLOTS <= (1 << TXN_W))
  `RB_ASSERT_IMPL(AllocHasPick, alloc, pick_valid_q && free_q[pick_q])
  `RB_ASSERT(FreesAreBusy, (freed & free_q) == '0)
  `RB_ASSERT_IMPL(OneStoreWriter, ret_valid_q, !(ws_go && ws_ram))
  `RB_ASSERT_IMPL(WriteDoneSlotBusy, wdone_valid_i,
                  32'(wdone_slot_i) < IO_SLOTS && !free_q[SLOT_W'(wdone_slot_i)])
  `RB_ASSERT_IMPL(ReadCommandSlotBusy, rdata_cmd_valid_i,
                  32'(rdata_cmd_slot_i) < IO_SLOTS && !free_q[SLOT_W'(rdata_cmd_slot_i)])
  `RB_ASSERT_IMPL(WriteCommandSlotBusy, wdata_cmd_valid_i,
                  32'(wdata_cmd_slot_i) < IO_SLOTS && !free_q[SLOT_W'(wdata_cmd_slot_i)])
  `RB_ASSERT_IMPL(RequestsOnlyWhenOpen, req_valid_o, open_q)
  `RB_ASSERT_HANDSHAKE(RequestHeld, req_valid_o, req_ready_i, req_o)
  `RB_ASSERT_HANDSHAKE(BufferWriteHeld, buf_wr_valid_o, buf_wr_ready_i, {
                       buf_wr_htid_o, buf_wr_strb_o, buf_wr_data_o})
  `RB_ASSERT_HANDSHAKE(ReadDataHeld, rvalid_o, rready_i, {rid_o, rdata_o, rresp_o, rlast_o})
  `RB_ASSERT_HANDSHAKE(WriteResponseHeld, bvalid_o, bready_i, {bid_o, bresp_o})
  `RB_ASSERT_HANDSHAKE(ReadCommandHeld, rdata_cmd_valid_i, rdata_cmd_ready_o, {
                       rdata_cmd_slot_i, rdata_cmd_htid_i, rdata_cmd_err_i})
  `RB_ASSERT_HANDSHAKE(WriteCommandHeld, wdata_cmd_valid_i, wdata_cmd_ready_o, {wdata_cmd_slot_i,
                                                                                wdata_cmd_htid_i})

endmodule
