// Retires an I/O port's write lines in request order and sends each burst's B.
`include "rb_assert.svh"

module rb_io_write_retire
  import rb_pkg::*;
#(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // one entry per requested line, or per burst that ends without a request
    input  logic               push_i,
    input  logic               push_has_slot_i,
    input  logic [ SLOT_W-1:0] push_slot_i,
    input  logic               push_last_i,      // last line of the burst
    input  logic [IO_ID_W-1:0] push_id_i,
    input  logic               push_err_i,       // refused burst
    output logic               full_o,

    // slot state
    input logic [IO_SLOTS-1:0] taken_i,
    input logic                wdone_valid_i,
    input logic [  SLOT_W-1:0] wdone_slot_i,

    output logic              free_valid_o,
    output logic [SLOT_W-1:0] free_slot_o,

    // AXI4 write response
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic [IO_ID_W-1:0] bid_o,
    output logic [        1:0] bresp_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic               has_slot;
    logic [SLOT_W-1:0]  slot;
    logic               last;
    logic [IO_ID_W-1:0] id;
    logic               err;
  } write_entry_t;

  // WRITE ORDER
  // The queue head is copied into a register, which keeps the queue mux out
  // of the retire path.
  write_entry_t write_order_in;
  write_entry_t write_order_queue_head;
  logic         write_order_queue_empty;
  logic         write_order_load;
  write_entry_t write_order_head;
  logic         write_order_empty;
  logic         write_order_pop;

  always_comb begin
    write_order_in          = '0;
    write_order_in.has_slot = push_has_slot_i;
    write_order_in.slot     = push_slot_i;
    write_order_in.last     = push_last_i;
    write_order_in.id       = push_id_i;
    write_order_in.err      = push_err_i;
  end

  rb_fifo #(
      .DEPTH(IO_SLOTS),
      .WIDTH($bits(write_entry_t))
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(write_order_in),
      .full_o     (full_o),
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

  // WRITES DONE
  logic [IO_SLOTS-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_q & ~taken_i;
      if (wdone_valid_i) begin
        done_q[wdone_slot_i] <= 1'b1;
      end
    end
  end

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

  assign bvalid_o     = bvalid_q;
  assign bid_o        = bid_q;
  assign bresp_o      = berr_q ? RESP_SLVERR : RESP_OKAY;

  assign free_valid_o = write_order_pop && write_order_head.has_slot;
  assign free_slot_o  = write_order_head.slot;

  // CHECKS
  `RB_ASSERT_HANDSHAKE(WriteResponseHeld, bvalid_o, bready_i, {bid_o, bresp_o})

endmodule
