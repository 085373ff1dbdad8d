// Brings an I/O port's read lines in from the data buffer and sends them on R in per-ID order.
`include "rb_assert.svh"

module rb_io_read_out
  import rb_pkg::*;
#(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7,
    parameter int EXTRAS   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // one entry per line visit, in the order the bursts were accepted
    input  logic               push_i,
    input  logic [ SLOT_W-1:0] push_slot_i,
    input  logic [        7:0] push_beats_i,  // minus one
    input  logic [IO_ID_W-1:0] push_id_i,
    input  logic               push_last_i,   // last visit of the burst
    input  logic               push_zero_i,   // refused burst, no slot
    input  logic               push_free_i,   // last visit of the slot
    input  logic               push_keep_i,   // first visit of a line visited again
    input  logic               push_again_i,  // that second visit
    output logic               full_o,        // no room for a refused burst or a second visit

    input logic [IO_SLOTS-1:0] taken_i,

    // tracker hands over read data held in the data buffer
    input  logic              rdata_cmd_valid_i,
    output logic              rdata_cmd_ready_o,
    input  logic [SLOT_W-1:0] rdata_cmd_slot_i,
    input  logic [HTID_W-1:0] rdata_cmd_htid_i,
    input  logic              rdata_cmd_err_i,
    input  logic              hold_i,             // start no data-buffer read this cycle
    output logic              buf_rd_valid_o,
    input  logic              buf_rd_ready_i,
    output logic [HTID_W-1:0] buf_rd_htid_o,
    output logic              return_valid_o,     // buf_rd data goes into the store
    output logic [SLOT_W-1:0] return_slot_o,

    // line store read
    output logic                 line_want_o,
    output logic                 line_store_o,  // the line is read from the store
    output logic [   SLOT_W-1:0] line_slot_o,
    input  logic                 line_go_i,
    input  logic [LINE_BITS-1:0] line_data_i,   // the cycle after line_go_i

    output logic              free_valid_o,
    output logic [SLOT_W-1:0] free_slot_o,

    // AXI4 read data
    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic [   IO_ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o
);

  localparam int QUEUE2_COUNT_W = 2;  // count of a two-entry queue
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [7:0]         beats;
    logic [IO_ID_W-1:0] id;
    logic               last;
    logic               zero;
    logic               free;
  } read_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [7:0]        beats;
    logic              zero;
    logic              free;
  } order_data_t;

  typedef struct packed {
    logic [LINE_BITS-1:0] data;
    logic [IO_ID_W-1:0]   id;
    logic [1:0]           resp;
    logic [7:0]           beats;
    logic                 last;
  } r_line_t;

  // A line read from the store lands in its two-entry queue a cycle later, so
  // the read needs room after this cycle's pop.
  function automatic logic has_room(logic [QUEUE2_COUNT_W-1:0] count, logic flight, logic pop);
    return (3'(count) + 3'(flight)) < (3'd2 + 3'(pop));
  endfunction

  // READ ORDER
  // Lines leave in per-ID order, one burst at a time. The pick is copied into
  // a register so that the entry mux stays out of the store address path.
  logic                       read_order_extra;
  logic                       read_order_valid;
  logic                       read_order_load;
  read_entry_t                read_order_pick;
  read_entry_t                read_order_head;
  logic                       read_order_empty;
  logic                       read_order_pop;
  logic                       extra_free;
  logic                       after_last_q;  // the next push starts a burst
  order_data_t                order_in;
  order_data_t                order_out;
  logic        [ IO_ID_W-1:0] pick_id;
  logic                       pick_last;
  logic        [IO_SLOTS-1:0] loaded_q;  // read data is in the line store
  logic        [IO_SLOTS-1:0] bad_q;  // read data came with an error

  assign read_order_extra = push_zero_i || push_again_i;
  assign full_o = !extra_free;
  assign order_in = '{
          slot: push_slot_i,
          beats: push_beats_i,
          zero: push_zero_i,
          free: push_free_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= 1'b1;
    end else if (push_i) begin
      after_last_q <= push_last_i;
    end
  end

  rb_io_order #(
      .SLOTS       (IO_SLOTS),
      .SLOT_W      (SLOT_W),
      .EXTRAS      (EXTRAS),
      .DATA_W      ($bits(order_data_t)),
      .WHOLE_BURSTS(1'b1)
  ) u_read_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push_i),
      .push_extra_i  (read_order_extra),
      .push_slot_i   (push_slot_i),
      .push_id_i     (push_id_i),
      .push_first_i  (after_last_q),
      .push_last_i   (push_last_i),
      .push_hold_i   (push_keep_i),
      .push_data_i   (order_in),
      .extra_free_o  (extra_free),
      .release_i     (push_i && push_again_i),
      .release_slot_i(push_slot_i),
      .ready_i       (loaded_q),
      .last_ok_i     (1'b1),
      .pick_valid_o  (read_order_valid),
      .take_i        (read_order_empty || read_order_pop),
      .pick_o        (),
      .pick_id_o     (pick_id),
      .pick_last_o   (pick_last),
      .pick_data_o   (order_out)
  );

  assign read_order_pick = '{
          slot: order_out.slot,
          beats: order_out.beats,
          id: pick_id,
          last: pick_last,
          zero: order_out.zero,
          free: order_out.free
      };
  assign read_order_load = read_order_valid && (read_order_empty || read_order_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_order_empty <= 1'b1;
      read_order_head  <= '0;
    end else begin
      if (read_order_load) begin
        read_order_empty <= 1'b0;
        read_order_head  <= read_order_pick;
      end else if (read_order_pop) begin
        read_order_empty <= 1'b1;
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
  logic              return_valid_q;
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
      .push_data_i({rdata_cmd_slot_i, rdata_cmd_htid_i, rdata_cmd_err_i}),
      .full_o     (read_cmd_full),
      .pop_i      (read_cmd_pop),
      .pop_data_o ({read_cmd_slot, read_cmd_htid, read_cmd_err}),
      .empty_o    (read_cmd_empty),
      .count_o    ()
  );

  assign buf_rd_valid_o = !read_cmd_empty && !hold_i;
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

  assign return_valid_o = return_valid_q;
  assign return_slot_o  = return_slot_q;

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
      bad_q    <= '0;
    end else begin
      loaded_q <= loaded_q & ~taken_i;
      bad_q    <= bad_q & ~taken_i;
      if (return_valid_q) begin
        loaded_q[return_slot_q] <= 1'b1;
        bad_q[return_slot_q]    <= return_err_q;
      end
    end
  end

  // LINE READ
  logic                      r_line_empty;
  logic [QUEUE2_COUNT_W-1:0] r_line_count;
  logic                      r_line_pop;
  logic                      r_flight_q;
  logic [       IO_ID_W-1:0] r_flight_id_q;
  logic [               1:0] r_flight_resp_q;
  logic [               7:0] r_flight_beats_q;
  logic                      r_flight_last_q;
  logic                      r_flight_zero_q;  // refused reads carry zero data

  assign line_want_o = !read_order_empty && has_room(r_line_count, r_flight_q, r_line_pop);
  assign line_store_o = !read_order_head.zero;
  assign line_slot_o = read_order_head.slot;
  assign read_order_pop = line_go_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_flight_q       <= 1'b0;
      r_flight_id_q    <= '0;
      r_flight_resp_q  <= RESP_OKAY;
      r_flight_beats_q <= '0;
      r_flight_last_q  <= 1'b0;
      r_flight_zero_q  <= 1'b0;
    end else begin
      r_flight_q <= line_go_i;
      if (line_go_i) begin
        r_flight_id_q <= read_order_head.id;
        r_flight_resp_q  <= (read_order_head.zero || bad_q[read_order_head.slot]) ?
                            RESP_SLVERR : RESP_OKAY;
        r_flight_beats_q <= read_order_head.beats;
        r_flight_last_q <= read_order_head.last;
        r_flight_zero_q <= read_order_head.zero;
      end
    end
  end

  assign free_valid_o = line_go_i && read_order_head.free;
  assign free_slot_o  = read_order_head.slot;

  // R CHANNEL
  r_line_t       r_line_in;
  r_line_t       r_line_head;
  logic    [7:0] beat_q;
  logic          line_done;

  assign r_line_in = '{
          data: r_flight_zero_q ? '0 : line_data_i,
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

  // CHECKS
  `RB_ASSERT_IMPL(GoOnlyWhenWanted, line_go_i, line_want_o)
  `RB_ASSERT_HANDSHAKE(ReadDataHeld, rvalid_o, rready_i, {rid_o, rdata_o, rresp_o, rlast_o})
  `RB_ASSERT_HANDSHAKE(ReadCommandHeld, rdata_cmd_valid_i, rdata_cmd_ready_o, {
                       rdata_cmd_slot_i, rdata_cmd_htid_i, rdata_cmd_err_i})
  `RB_ASSERT_IMPL(LoadedWhenRead, line_go_i && line_store_o, loaded_q[read_order_head.slot])

`ifndef SYNTHESIS
  // A burst's beats leave together
  logic               burst_open_q;
  logic [IO_ID_W-1:0] burst_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      burst_id_q   <= '0;
    end else if (rvalid_o && rready_i) begin
      burst_open_q <= !rlast_o;
      burst_id_q   <= rid_o;
    end
  end

  `RB_ASSERT_IMPL(BurstBeatsTogether, rvalid_o && burst_open_q, rid_o == burst_id_q)
`endif

endmodule
