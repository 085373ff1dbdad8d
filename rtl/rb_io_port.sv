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
  localparam int QUEUE2_COUNT_W = 2;  // count of a two-entry queue
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [7:0]         beats;  // minus one
    logic [IO_ID_W-1:0] id;
    logic               last;
    logic               zero;   // refused burst, no slot
    logic               free;   // last visit of the slot
  } read_entry_t;

  typedef struct packed {
    logic               has_slot;
    logic [SLOT_W-1:0]  slot;
    logic               last;
    logic [IO_ID_W-1:0] id;
    logic               err;
  } write_entry_t;

  typedef struct packed {
    logic [LINE_BITS-1:0] data;
    logic [IO_ID_W-1:0]   id;
    logic [1:0]           resp;
    logic [7:0]           beats;
    logic                 last;
  } r_line_t;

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

  // A line read from the store lands in its two-entry queue a cycle later, so
  // the read needs room after this cycle's pop.
  function automatic logic has_room(logic [QUEUE2_COUNT_W-1:0] count, logic flight, logic pop);
    return (3'(count) + 3'(flight)) < (3'd2 + 3'(pop));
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
  // Both sides compete for the slot pick and the request queue, and a turn
  // bit alternates them when both are ready in one cycle.
  logic                  req_full;
  logic                  read_order_full;
  logic                  write_order_full;
  logic                  return_valid_q;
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
  assign rd_want = rd_valid && !read_order_full && (!rd_new || (pick_valid_q && !req_full));
  assign rd_slot = rd_again ? read_keep_slot_q : pick_q;

  assign wr_mask = wr_again ? (write_keep_strb_q | wr_strb) : wr_strb;
  assign wr_any = (wr_mask != '0);
  assign wr_alloc = !wr_refused && (wr_keep || (!wr_again && wr_any));
  assign wr_req = !wr_refused && !wr_keep && wr_any;
  assign wr_entry = !wr_keep && (wr_req || wr_last);
  assign wr_store = wr_alloc || (wr_again && wr_any);
  assign wr_all_but_store   = wr_valid && (!wr_alloc || pick_valid_q) && (!wr_req || !req_full) &&
                    (!wr_entry || !write_order_full);
  assign wr_want = wr_all_but_store && (!wr_store || !return_valid_q);
  assign wr_slot = wr_again ? write_keep_slot_q : pick_q;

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
        read_keep_slot_q <= pick_q;
      end
      if (wr_go && wr_keep) begin
        write_keep_slot_q <= pick_q;
        write_keep_strb_q <= wr_strb;
      end
    end
  end

  // REQUEST QUEUE
  logic    req_push;
  rb_req_t req_in;
  logic    req_empty;

  assign req_push = (rd_go && rd_new) || (wr_go && wr_req);

  always_comb begin
    req_in        = '0;
    req_in.io     = 1'b1;
    req_in.src    = AGENT_W'(PORT);
    req_in.op     = REQ_READ_ONCE;
    req_in.txn_id = TXN_W'(pick_q);
    req_in.line   = rd_line;
    if (!(rd_go && rd_new)) begin
      req_in.op     = (wr_mask == '1) ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL;
      req_in.txn_id = TXN_W'(wr_slot);
      req_in.line   = wr_line;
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
  read_entry_t read_order_in;
  read_entry_t read_order_queue_head;
  logic read_order_queue_empty;
  logic read_order_load;
  read_entry_t read_order_head;
  logic read_order_empty;
  logic read_order_pop;

  always_comb begin
    read_order_in       = '0;
    read_order_in.slot  = rd_slot;
    read_order_in.beats = rd_beats;
    read_order_in.id    = rd_id;
    read_order_in.last  = rd_last;
    read_order_in.zero  = rd_refused;
    read_order_in.free  = !rd_refused && !rd_keep;
  end

  rb_fifo #(
      .DEPTH(IO_SLOTS),
      .WIDTH($bits(read_entry_t))
  ) u_read_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_go),
      .push_data_i(read_order_in),
      .full_o     (read_order_full),
      .pop_i      (read_order_load),
      .pop_data_o (read_order_queue_head),
      .empty_o    (read_order_queue_empty),
      .count_o    ()
  );

  assign read_order_load = !read_order_queue_empty && (read_order_empty || read_order_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_order_empty <= 1'b1;
      read_order_head  <= '0;
    end else begin
      if (read_order_load) begin
        read_order_empty <= 1'b0;
        read_order_head  <= read_order_queue_head;
      end else if (read_order_pop) begin
        read_order_empty <= 1'b1;
      end
    end
  end

  // WRITE ORDER
  // Also with a head register, which keeps the queue mux out of the retire path.
  write_entry_t write_order_in;
  write_entry_t write_order_queue_head;
  logic         write_order_queue_empty;
  logic         write_order_load;
  write_entry_t write_order_head;
  logic         write_order_empty;
  logic         write_order_pop;

  always_comb begin
    write_order_in          = '0;
    write_order_in.has_slot = wr_req;
    write_order_in.slot     = wr_slot;
    write_order_in.last     = wr_last;
    write_order_in.id       = wr_id;
    write_order_in.err      = wr_refused;
  end

  rb_fifo #(
      .DEPTH(IO_SLOTS),
      .WIDTH($bits(write_entry_t))
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wr_go && wr_entry),
      .push_data_i(write_order_in),
      .full_o     (write_order_full),
      .pop_i      (write_order_load),
      .pop_data_o (write_order_queue_head),
      .empty_o    (write_order_queue_empty),
      .count_o    ()
  );

  assign write_order_load = !write_order_queue_empty && (write_order_empty || write_order_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_order_empty <= 1'b1;
      write_order_head  <= '0;
    end else begin
      if (write_order_load) begin
        write_order_empty <= 1'b0;
        write_order_head  <= write_order_queue_head;
      end else if (write_order_pop) begin
        write_order_empty <= 1'b1;
      end
    end
  end

  // READ DATA FROM THE DATA BUFFER
  logic              read_cmd_full;
  logic              read_cmd_empty;
  logic [SLOT_W-1:0] read_cmd_slot;
  logic [HTID_W-1:0] read_cmd_htid;
  logic              read_cmd_err;
  logic              read_cmd_pop;
  logic [SLOT_W-1:0] return_slot_q;
  logic              return_err_q;

  assign rdata_cmd_ready_o = !read_cmd_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(SLOT_W + HTID_W + 1)
  ) u_read_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rdata_cmd_valid_i && rdata_cmd_ready_o),
      .push_data_i({SLOT_W'(rdata_cmd_slot_i), rdata_cmd_htid_i, rdata_cmd_err_i}),
      .full_o     (read_cmd_full),
      .pop_i      (read_cmd_pop),
      .pop_data_o ({read_cmd_slot, read_cmd_htid, read_cmd_err}),
      .empty_o    (read_cmd_empty),
      .count_o    ()
  );

  // Returned data takes the line write port in the cycle it arrives, so no
  // read is started while a write segment waits only for that port.
  assign buf_rd_valid_o = !read_cmd_empty && !(wr_all_but_store && wr_store);
  assign buf_rd_htid_o  = read_cmd_htid;
  assign read_cmd_pop   = buf_rd_valid_o && buf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
      return_slot_q  <= '0;
      return_err_q   <= 1'b0;
    end else begin
      return_valid_q <= read_cmd_pop;
      if (read_cmd_pop) begin
        return_slot_q <= read_cmd_slot;
        return_err_q  <= read_cmd_err;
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
      if (return_valid_q) begin
        loaded_q[return_slot_q] <= 1'b1;
        bad_q[return_slot_q]    <= return_err_q;
      end
      if (wdone_valid_i) begin
        done_q[SLOT_W'(wdone_slot_i)] <= 1'b1;
      end
    end
  end

  // STORE READ PORT USERS
  logic r_line_empty;
  logic [QUEUE2_COUNT_W-1:0] r_line_count;
  logic r_line_pop;
  logic copy_empty;
  logic [QUEUE2_COUNT_W-1:0] copy_count;
  logic copy_pop;
  logic write_cmd_full;
  logic write_cmd_empty;
  logic [SLOT_W-1:0] write_cmd_slot;
  logic [HTID_W-1:0] write_cmd_htid;
  logic r_flight_q;
  logic [IO_ID_W-1:0] r_flight_id_q;
  logic [1:0] r_flight_resp_q;
  logic [7:0] r_flight_beats_q;
  logic r_flight_last_q;
  logic r_flight_zero_q;  // refused reads carry zero data and never touch the store
  logic copy_flight_q;
  logic [HTID_W-1:0] copy_flight_htid_q;
  logic read_turn_q;  // 1 favours copies
  logic r_line_want;
  logic r_line_store;
  logic copy_want;
  logic both;
  logic r_line_go;
  logic copy_go;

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
    store_we    = return_valid_q || (wr_go && wr_store);
    store_waddr = return_valid_q ? return_slot_q : wr_slot;
    store_wdata = return_valid_q ? buf_rd_data_i : wr_data;
    for (int b = 0; b < LINE_BYTES; b++) begin
      store_wmask[b*BYTE_W+:BYTE_W] = {BYTE_W{return_valid_q || wr_strb[b]}};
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
      .raddr_i(write_cmd_slot),
      .rdata_o(mask_rdata),
      .we_i   (wr_go && wr_req),
      .waddr_i(wr_slot),
      .wdata_i(wr_mask),
      .wmask_i('1)
  );

  // STORE READ ARBITRATION
  // R lines and copies to the data buffer share the read port under a turn bit.
  assign wdata_cmd_ready_o = !write_cmd_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(SLOT_W + HTID_W)
  ) u_write_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wdata_cmd_valid_i && wdata_cmd_ready_o),
      .push_data_i({SLOT_W'(wdata_cmd_slot_i), wdata_cmd_htid_i}),
      .full_o     (write_cmd_full),
      .pop_i      (copy_go),
      .pop_data_o ({write_cmd_slot, write_cmd_htid}),
      .empty_o    (write_cmd_empty),
      .count_o    ()
  );

  assign r_line_want = !read_order_empty && has_room(
      r_line_count, r_flight_q, r_line_pop
  ) && (read_order_head.zero || loaded_q[read_order_head.slot]);
  assign r_line_store = !read_order_head.zero;
  assign copy_want = !write_cmd_empty && has_room(copy_count, copy_flight_q, copy_pop);
  assign both = r_line_want && r_line_store && copy_want;
  assign r_line_go = r_line_want && !(both && read_turn_q);
  assign copy_go = copy_want && !(both && !read_turn_q);

  assign read_order_pop = r_line_go;
  assign store_re = (r_line_go && r_line_store) || copy_go;
  assign store_raddr = copy_go ? write_cmd_slot : read_order_head.slot;
  assign mask_re = copy_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q        <= 1'b0;
      r_flight_q         <= 1'b0;
      r_flight_id_q      <= '0;
      r_flight_resp_q    <= RESP_OKAY;
      r_flight_beats_q   <= '0;
      r_flight_last_q    <= 1'b0;
      r_flight_zero_q    <= 1'b0;
      copy_flight_q      <= 1'b0;
      copy_flight_htid_q <= '0;
    end else begin
      if (both) begin
        read_turn_q <= !read_turn_q;
      end
      r_flight_q <= r_line_go;
      copy_flight_q <= copy_go;
      if (r_line_go) begin
        r_flight_id_q <= read_order_head.id;
        r_flight_resp_q  <= (read_order_head.zero || bad_q[read_order_head.slot]) ?
                            RESP_SLVERR : RESP_OKAY;
        r_flight_beats_q <= read_order_head.beats;
        r_flight_last_q <= read_order_head.last;
        r_flight_zero_q <= read_order_head.zero;
      end
      if (copy_go) begin
        copy_flight_htid_q <= write_cmd_htid;
      end
    end
  end

  // R CHANNEL
  r_line_t       r_line_in;
  r_line_t       r_line_head;
  logic    [7:0] beat_q;
  logic          line_done;

  assign r_line_in = '{
          data: r_flight_zero_q ? '0 : store_rdata,
          id: r_flight_id_q,
          resp: r_flight_resp_q,
          beats: r_flight_beats_q,
          last: r_flight_last_q
      };

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(r_line_t))
  ) u_read_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (r_flight_q),
      .push_data_i(r_line_in),
      .full_o     (),
      .pop_i      (r_line_pop),
      .pop_data_o (r_line_head),
      .empty_o    (r_line_empty),
      .count_o    (r_line_count)
  );

  assign line_done  = (beat_q == r_line_head.beats);
  assign rvalid_o   = !r_line_empty;
  assign rid_o      = r_line_head.id;
  assign rdata_o    = r_line_head.data;
  assign rresp_o    = r_line_head.resp;
  assign rlast_o    = r_line_head.last && line_done;
  assign r_line_pop = rvalid_o && rready_i && line_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rvalid_o && rready_i) begin
      beat_q <= line_done ? '0 : beat_q + 8'd1;
    end
  end

  // COPY TO THE DATA BUFFER
  copy_t copy_in;
  copy_t copy_head;

  assign copy_in = '{data: store_rdata, strb: mask_rdata, htid: copy_flight_htid_q};

  rb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(copy_t))
  ) u_copies (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (copy_flight_q),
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
  logic               write_order_ok;

  assign write_order_ok = !write_order_empty &&
                          (!write_order_head.has_slot || done_q[write_order_head.slot]);
  assign write_order_pop = write_order_ok && (!write_order_head.last || !bvalid_q || bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bid_q    <= '0;
      berr_q   <= 1'b0;
    end else if (write_order_pop && write_order_head.last) begin
      bvalid_q <= 1'b1;
      bid_q    <= write_order_head.id;
      berr_q   <= write_order_head.err;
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
    if (r_line_go && read_order_head.free) begin
      freed = freed | decode(read_order_head.slot);
    end
    if (write_order_pop && write_order_head.has_slot) begin
      freed = freed | decode(write_order_head.slot);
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
  `RB_ASSERT_IMPL(AllocHasPick, alloc, pick_valid_q && free_q[pick_q])
  `RB_ASSERT(FreesAreBusy, (freed & free_q) == '0)
  `RB_ASSERT_IMPL(OneStoreWriter, return_valid_q, !(wr_go && wr_store))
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
