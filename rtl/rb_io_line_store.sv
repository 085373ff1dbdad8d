// Line and byte-mask store of an I/O port, and the copies of write lines to the data buffer.
`include "rb_assert.svh"

module rb_io_line_store
  import rb_pkg::*;
#(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // store writes, read data first
    input logic                  return_valid_i,
    input logic [    SLOT_W-1:0] return_slot_i,
    input logic [ LINE_BITS-1:0] return_data_i,
    input logic                  segment_valid_i,
    input logic [    SLOT_W-1:0] segment_slot_i,
    input logic [ LINE_BITS-1:0] segment_data_i,
    input logic [LINE_BYTES-1:0] segment_strb_i,
    input logic                  mask_valid_i,     // a write line's request mask
    input logic [LINE_BYTES-1:0] mask_i,

    // R line reads
    input  logic                 line_want_i,
    input  logic                 line_store_i,  // the line is read from the store
    input  logic [   SLOT_W-1:0] line_slot_i,
    output logic                 line_go_o,
    output logic [LINE_BITS-1:0] line_data_o,   // the cycle after line_go_o

    // tracker copies a write line into the data buffer
    input  logic                  wdata_cmd_valid_i,
    output logic                  wdata_cmd_ready_o,
    input  logic [    SLOT_W-1:0] wdata_cmd_slot_i,
    input  logic [    HTID_W-1:0] wdata_cmd_htid_i,
    output logic                  buf_wr_valid_o,
    input  logic                  buf_wr_ready_i,
    output logic [    HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BYTES-1:0] buf_wr_strb_o,
    output logic [ LINE_BITS-1:0] buf_wr_data_o
);

  localparam int BYTE_W = 8;
  localparam int QUEUE2_COUNT_W = 2;  // count of a two-entry queue

  typedef struct packed {
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] strb;
    logic [HTID_W-1:0]     htid;
  } copy_t;

  // A line read from the store lands in its two-entry queue a cycle later, so
  // the read needs room after this cycle's pop.
  function automatic logic has_room(logic [QUEUE2_COUNT_W-1:0] count, logic flight, logic pop);
    return (3'(count) + 3'(flight)) < (3'd2 + 3'(pop));
  endfunction

  // LINE STORE
  logic                  store_we;
  logic [    SLOT_W-1:0] store_waddr;
  logic [ LINE_BITS-1:0] store_wdata;
  logic [ LINE_BITS-1:0] store_wmask;
  logic                  store_re;
  logic [    SLOT_W-1:0] store_raddr;
  logic [ LINE_BITS-1:0] store_rdata;
  logic                  mask_re;
  logic [LINE_BYTES-1:0] mask_rdata;
  logic [    SLOT_W-1:0] write_cmd_slot;

  always_comb begin
    store_we    = return_valid_i || segment_valid_i;
    store_waddr = return_valid_i ? return_slot_i : segment_slot_i;
    store_wdata = return_valid_i ? return_data_i : segment_data_i;
    for (int b = 0; b < LINE_BYTES; b++) begin
      store_wmask[b*BYTE_W+:BYTE_W] = {BYTE_W{return_valid_i || segment_strb_i[b]}};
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
      .we_i   (mask_valid_i),
      .waddr_i(segment_slot_i),
      .wdata_i(mask_i),
      .wmask_i('1)
  );

  assign line_data_o = store_rdata;

  // STORE READ ARBITRATION
  // R lines and copies to the data buffer share the read port under a turn bit.
  logic                      copy_empty;
  logic [QUEUE2_COUNT_W-1:0] copy_count;
  logic                      copy_pop;
  logic                      write_cmd_full;
  logic                      write_cmd_empty;
  logic [        HTID_W-1:0] write_cmd_htid;
  logic                      copy_flight_q;
  logic [        HTID_W-1:0] copy_flight_htid_q;
  logic                      read_turn_q;  // 1 favours copies
  logic                      copy_want;
  logic                      both;
  logic                      copy_go;

  assign wdata_cmd_ready_o = !write_cmd_full;

  rb_fifo #(
      .DEPTH(2),
      .WIDTH(SLOT_W + HTID_W)
  ) u_write_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wdata_cmd_valid_i && wdata_cmd_ready_o),
      .push_data_i({wdata_cmd_slot_i, wdata_cmd_htid_i}),
      .full_o     (write_cmd_full),
      .pop_i      (copy_go),
      .pop_data_o ({write_cmd_slot, write_cmd_htid}),
      .empty_o    (write_cmd_empty),
      .count_o    ()
  );

  assign copy_want = !write_cmd_empty && has_room(copy_count, copy_flight_q, copy_pop);
  assign both = line_want_i && line_store_i && copy_want;
  assign line_go_o = line_want_i && !(both && read_turn_q);
  assign copy_go = copy_want && !(both && !read_turn_q);

  assign store_re = (line_go_o && line_store_i) || copy_go;
  assign store_raddr = copy_go ? write_cmd_slot : line_slot_i;
  assign mask_re = copy_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q        <= 1'b0;
      copy_flight_q      <= 1'b0;
      copy_flight_htid_q <= '0;
    end else begin
      if (both) begin
        read_turn_q <= !read_turn_q;
      end
      copy_flight_q <= copy_go;
      if (copy_go) begin
        copy_flight_htid_q <= write_cmd_htid;
      end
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

  // CHECKS
  `RB_ASSERT_IMPL(OneStoreWriter, return_valid_i, !segment_valid_i)
  `RB_ASSERT_IMPL(MaskWithSegment, mask_valid_i, segment_valid_i)
  `RB_ASSERT_HANDSHAKE(BufferWriteHeld, buf_wr_valid_o, buf_wr_ready_i, {
                       buf_wr_htid_o, buf_wr_strb_o, buf_wr_data_o})
  `RB_ASSERT_HANDSHAKE(WriteCommandHeld, wdata_cmd_valid_i, wdata_cmd_ready_o, {wdata_cmd_slot_i,
                                                                                wdata_cmd_htid_i})

endmodule
