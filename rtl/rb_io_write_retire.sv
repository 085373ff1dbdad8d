// Retires an I/O port's write lines in per-ID order and sends each burst's B.
`include "rb_assert.svh"

module rb_io_write_retire
  import rb_pkg::*;
#(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7,
    parameter int EXTRAS   = 4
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
    output logic               full_o,           // no room for a slotless entry

    // slot state
    input logic [IO_SLOTS-1:0] taken_i,
    input logic                wdone_valid_i,
    input logic [  SLOT_W-1:0] wdone_slot_i,

    output logic [IO_SLOTS-1:0] freed_o,

    // AXI4 write response
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic [IO_ID_W-1:0] bid_o,
    output logic [        1:0] bresp_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    logic               err;
  } response_t;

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

  // WRITE ORDER
  // A line retires once its write is done and every older line of its ID has
  // retired. The last line of a burst, or its slotless entry, sends the B.
  logic                            extra_free;
  logic                            write_order_valid;
  logic                            write_order_take;
  // Extra entries hold no slot, so their pick bits free nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [IO_SLOTS+EXTRAS-1:0] write_order_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        IO_ID_W-1:0] write_order_id;
  logic                            write_order_last;
  logic                            write_order_err;
  logic                            response_full;
  logic                            response_room_q;  // a B can be queued this cycle
  logic                            response_empty;
  response_t                       response_in;
  response_t                       response_head;

  assign full_o = !extra_free;

  rb_io_order #(
      .SLOTS       (IO_SLOTS),
      .SLOT_W      (SLOT_W),
      .EXTRAS      (EXTRAS),
      .DATA_W      (1),
      .WHOLE_BURSTS(1'b0)
  ) u_write_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push_i),
      .push_extra_i  (!push_has_slot_i),
      .push_slot_i   (push_slot_i),
      .push_id_i     (push_id_i),
      .push_first_i  (1'b0),
      .push_last_i   (push_last_i),
      .push_hold_i   (1'b0),
      .push_data_i   (push_err_i),
      .extra_free_o  (extra_free),
      .release_i     (1'b0),
      .release_slot_i('0),
      .ready_i       (done_q),
      .last_ok_i     (response_room_q),
      .pick_valid_o  (write_order_valid),
      .take_i        (1'b1),
      .pick_o        (write_order_pick),
      .pick_id_o     (write_order_id),
      .pick_last_o   (write_order_last),
      .pick_data_o   (write_order_err)
  );

  // Every pick is taken, and the pick and its fields are zero when there is none.
  assign write_order_take = write_order_valid;
  assign freed_o = write_order_pick[IO_SLOTS-1:0];

  // B CHANNEL
  // A B picked from the order waits a cycle in a staging register before it
  // joins the queue, which keeps the queue's write and count logic off the end
  // of the pick. The room for a B is registered from what the stage and the
  // queue will hold in the next cycle, because it gates every entry of the
  // pick. Three places keep one B per cycle at full load.
  localparam int RESPONSES = 3;
  localparam int RESPONSE_COUNT_W = $clog2(RESPONSES + 1);

  logic      [RESPONSE_COUNT_W-1:0] response_count;
  logic      [RESPONSE_COUNT_W-1:0] response_held;
  logic      [RESPONSE_COUNT_W-1:0] response_next;
  logic                             response_push;
  logic                             response_pop;
  logic                             staged_q;
  response_t                        staged_response_q;

  assign response_in = '{id: write_order_id, err: write_order_err};
  assign response_push = staged_q;
  assign response_pop = bvalid_o && bready_i;
  assign response_held = response_count + RESPONSE_COUNT_W'(staged_q);
  assign response_next = response_held + RESPONSE_COUNT_W'(write_order_last) -
                         RESPONSE_COUNT_W'(response_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_room_q   <= 1'b1;
      staged_q          <= 1'b0;
      staged_response_q <= '0;
    end else begin
      response_room_q <= (response_next < RESPONSE_COUNT_W'(RESPONSES));
      staged_q        <= write_order_last;
      if (write_order_last) begin
        staged_response_q <= response_in;
      end
    end
  end

  rb_fifo #(
      .DEPTH(RESPONSES),
      .WIDTH($bits(response_t))
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (response_push),
      .push_data_i(staged_response_q),
      .full_o     (response_full),
      .pop_i      (response_pop),
      .pop_data_o (response_head),
      .empty_o    (response_empty),
      .count_o    (response_count)
  );

  assign bvalid_o = !response_empty;
  assign bid_o    = response_head.id;
  assign bresp_o  = response_head.err ? RESP_SLVERR : RESP_OKAY;

  // CHECKS
  `RB_ASSERT_HANDSHAKE(WriteResponseHeld, bvalid_o, bready_i, {bid_o, bresp_o})
  `RB_ASSERT_IMPL(ResponseRoom, response_push, !response_full)
  `RB_ASSERT_IMPL(RetireOnlyDone, write_order_take,
                  (write_order_pick[IO_SLOTS-1:0] & ~done_q) == '0)
  `RB_ASSERT(ResponseRoomMatchesCount,
             response_room_q == (response_held < RESPONSE_COUNT_W'(RESPONSES)))
  `RB_ASSERT_IMPL(PickWithinRoom, write_order_last, response_room_q)

endmodule
