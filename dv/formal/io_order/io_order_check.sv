// Proof harness for R and B order per AXI ID of an I/O port's read output and write retire.
module io_order_check
  import rb_pkg::*;
#(
    parameter bit CHECK_WRITE = 1'b0  // prove B order, else R order
) (
    input logic clk_i,
    input logic rst_ni,

    // read visits
    input logic               rd_push,
    input logic [        1:0] rd_slot,
    input logic [IO_ID_W-1:0] rd_id,
    input logic [        7:0] rd_beats,
    input logic               rd_last,
    input logic               rd_zero,
    input logic               rd_keep,
    input logic               rd_again,
    // home answers for reads
    input logic               rd_cmd_go,
    input logic [        1:0] rd_cmd_slot,
    input logic               rd_cmd_err,
    input logic               rd_hold,
    input logic               buf_rd_ready,
    input logic               line_go,
    input logic               rready,

    // write lines
    input logic               wr_push,
    input logic               wr_has_slot,
    input logic [        1:0] wr_slot,
    input logic [IO_ID_W-1:0] wr_id,
    input logic               wr_last,
    input logic               wr_err,
    input logic               wdone_go,
    input logic [        1:0] wdone_slot,
    input logic               bready
);

  localparam int SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int EXTRAS = 2;
  localparam int IDS = 2;  // IDs used, out of 2^IO_ID_W
  localparam int ID_W = $clog2(IDS);
  localparam int SEQ_W = 4;  // burst numbers per ID, more than can be outstanding
  localparam int SEQS = 1 << SEQ_W;
  localparam logic [1:0] SLVERR = 2'b10;

  // RESET
  // The first cycle is in reset, and no reset follows.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  if (!CHECK_WRITE) begin : g_read
    // READ OUTPUT
    logic                  rd_full;
    logic [     SLOTS-1:0] rd_taken;
    logic                  rd_cmd_valid_q;
    logic [    SLOT_W-1:0] rd_cmd_slot_q;
    logic                  rd_cmd_err_q;
    logic                  rd_cmd_ready;
    logic                  buf_rd_valid;
    logic [    HTID_W-1:0] buf_rd_htid;
    logic                  return_valid;
    logic [    SLOT_W-1:0] return_slot;
    logic                  line_want;
    logic                  line_store;
    logic [    SLOT_W-1:0] line_slot;
    logic [ LINE_BITS-1:0] line_data_q;
    logic                  rd_free_valid;
    logic [    SLOT_W-1:0] rd_free_slot;
    logic                  rvalid;
    logic [   IO_ID_W-1:0] rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [           1:0] rresp;
    logic                  rlast;

    rb_io_read_out #(
        .IO_SLOTS(SLOTS),
        .SLOT_W  (SLOT_W),
        .EXTRAS  (EXTRAS)
    ) u_read_out (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (rd_push),
        .push_slot_i      (rd_slot),
        .push_beats_i     (rd_beats),
        .push_id_i        (rd_id),
        .push_last_i      (rd_last),
        .push_zero_i      (rd_zero),
        .push_free_i      (!rd_zero && !rd_keep),
        .push_keep_i      (rd_keep),
        .push_again_i     (rd_again),
        .full_o           (rd_full),
        .taken_i          (rd_taken),
        .rdata_cmd_valid_i(rd_cmd_valid_q),
        .rdata_cmd_ready_o(rd_cmd_ready),
        .rdata_cmd_slot_i (rd_cmd_slot_q),
        .rdata_cmd_htid_i ('0),
        .rdata_cmd_err_i  (rd_cmd_err_q),
        .hold_i           (rd_hold),
        .buf_rd_valid_o   (buf_rd_valid),
        .buf_rd_ready_i   (buf_rd_ready),
        .buf_rd_htid_o    (buf_rd_htid),
        .return_valid_o   (return_valid),
        .return_slot_o    (return_slot),
        .line_want_o      (line_want),
        .line_store_o     (line_store),
        .line_slot_o      (line_slot),
        .line_go_i        (line_go),
        .line_data_i      (line_data_q),
        .free_valid_o     (rd_free_valid),
        .free_slot_o      (rd_free_slot),
        .rvalid_o         (rvalid),
        .rready_i         (rready),
        .rid_o            (rid),
        .rdata_o          (rdata),
        .rresp_o          (rresp),
        .rlast_o          (rlast)
    );

    // READ SLOTS AND BURSTS
    logic [  SLOTS-1:0]            rd_busy_q;
    logic [  SLOTS-1:0]            rd_freed_q;  // back in the pool a cycle later
    logic [  SLOTS-1:0]            rd_pending_q;  // no command yet
    logic [  SLOTS-1:0]            rd_returned_q;
    logic [  SLOTS-1:0][SEQ_W-1:0] rd_tag_q;  // burst number of the slot's line
    logic                          rd_in_burst_q;
    logic [IO_ID_W-1:0]            rd_cur_id_q;
    logic [  SEQ_W-1:0]            rd_cur_seq_q;
    logic                          rd_has_keep_q;
    logic [ SLOT_W-1:0]            rd_keep_slot_q;
    logic [    IDS-1:0][SEQ_W-1:0] rd_pushed_q;  // bursts begun, per ID
    logic [    IDS-1:0][SEQ_W-1:0] rd_done_q;  // bursts ended on R
    logic [    IDS-1:0][ SEQS-1:0] rd_zero_q;  // burst refused
    logic                          r_open_q;
    logic [IO_ID_W-1:0]            r_open_id_q;
    logic                          rd_slotted;
    logic [  SEQ_W-1:0]            rd_seq;
    logic                          r_fire;
    logic [  SEQ_W-1:0]            r_expect;

    // Visits follow the segment rules of the port: bursts one at a time, a
    // refused burst as one zero visit, a slot per new line, and a wrap's start
    // line held from its first visit to its second.
    always_comb begin
      if (rd_push) begin
        assume (rd_id < IO_ID_W'(IDS));
        assume (rd_beats < 8'd2);
        assume (!rd_in_burst_q || rd_id == rd_cur_id_q);
        assume (!(rd_zero && (rd_keep || rd_again)) && !(rd_keep && rd_again));
        assume (!rd_zero || (!rd_in_burst_q && rd_last));
        assume (!rd_keep || (!rd_in_burst_q && !rd_last));
        assume (!rd_again || (rd_has_keep_q && rd_last && rd_slot == rd_keep_slot_q));
        assume (!(rd_has_keep_q && rd_last) || rd_again);
        assume (!(rd_zero || rd_again) || !rd_full);
        assume (rd_zero || rd_again || (32'(rd_slot) < SLOTS && !rd_busy_q[rd_slot]));
      end
    end

    assign rd_slotted = rd_push && !rd_zero && !rd_again;
    assign rd_taken   = rd_slotted ? (SLOTS'(1) << rd_slot) : '0;
    assign rd_seq     = rd_in_burst_q ? rd_cur_seq_q : rd_pushed_q[rd_id[ID_W-1:0]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_busy_q      <= '0;
        rd_freed_q     <= '0;
        rd_pending_q   <= '0;
        rd_returned_q  <= '0;
        rd_tag_q       <= '0;
        rd_in_burst_q  <= 1'b0;
        rd_cur_id_q    <= '0;
        rd_cur_seq_q   <= '0;
        rd_has_keep_q  <= 1'b0;
        rd_keep_slot_q <= '0;
        rd_pushed_q    <= '0;
        rd_zero_q      <= '0;
      end else begin
        rd_freed_q <= rd_free_valid ? (SLOTS'(1) << rd_free_slot) : '0;
        rd_busy_q  <= rd_busy_q & ~rd_freed_q;
        if (return_valid) begin
          rd_returned_q[return_slot] <= 1'b1;
        end
        if (rd_cmd_go && (!rd_cmd_valid_q || rd_cmd_ready) && rd_pending_q[rd_cmd_slot]) begin
          rd_pending_q[rd_cmd_slot] <= 1'b0;
        end
        if (rd_push) begin
          rd_in_burst_q <= !rd_last;
          if (!rd_in_burst_q) begin
            rd_cur_id_q <= rd_id;
            rd_cur_seq_q <= rd_seq;
            rd_pushed_q[rd_id[ID_W-1:0]] <= rd_seq + 1'b1;
            rd_zero_q[rd_id[ID_W-1:0]][rd_seq] <= rd_zero;
          end
          if (rd_keep) begin
            rd_has_keep_q  <= 1'b1;
            rd_keep_slot_q <= rd_slot;
          end
          if (rd_again) begin
            rd_has_keep_q <= 1'b0;
          end
        end
        if (rd_slotted) begin
          rd_busy_q[rd_slot]     <= 1'b1;
          rd_pending_q[rd_slot]  <= 1'b1;
          rd_returned_q[rd_slot] <= 1'b0;
          rd_tag_q[rd_slot]      <= rd_seq;
        end
      end
    end

    // HOME AND LINE STORE
    // A command names a slot whose request is out, once, and holds until taken.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_cmd_valid_q <= 1'b0;
        rd_cmd_slot_q  <= '0;
        rd_cmd_err_q   <= 1'b0;
      end else if (!rd_cmd_valid_q || rd_cmd_ready) begin
        rd_cmd_valid_q <= rd_cmd_go && rd_pending_q[rd_cmd_slot];
        rd_cmd_slot_q  <= rd_cmd_slot;
        rd_cmd_err_q   <= rd_cmd_err;
      end
    end

    // Line data is a set marker bit over the burst number, and a refused
    // burst's zero data has the marker clear. Only these bits are checked, which
    // keeps the rest of the line out of the proof.
    always_ff @(posedge clk_i) begin
      line_data_q <= LINE_BITS'({1'b1, rd_tag_q[line_slot]});
    end

    always_comb begin
      assume (!line_go || line_want);
    end

    // R ORDER
    assign r_fire   = rvalid && rready;
    assign r_expect = rd_done_q[rid[ID_W-1:0]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_done_q   <= '0;
        r_open_q    <= 1'b0;
        r_open_id_q <= '0;
      end else if (r_fire) begin
        r_open_q    <= !rlast;
        r_open_id_q <= rid;
        if (rlast) begin
          rd_done_q[rid[ID_W-1:0]] <= r_expect + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        if (line_go && line_store) begin
          assert (rd_busy_q[line_slot] && rd_returned_q[line_slot]);
        end
        if (rd_free_valid) begin
          assert (rd_busy_q[rd_free_slot] && !rd_freed_q[rd_free_slot]);
        end
        if (r_fire) begin
          assert (rid < IO_ID_W'(IDS));
          assert (r_expect != rd_pushed_q[rid[ID_W-1:0]]);
          assert (!r_open_q || rid == r_open_id_q);
          if (rd_zero_q[rid[ID_W-1:0]][r_expect]) begin
            assert (rresp == SLVERR && !rdata[SEQ_W]);
          end else begin
            assert (rdata[SEQ_W:0] == {1'b1, r_expect});
          end
        end
      end
    end

    // REACHED
    // An R passes a burst of another ID that still waits.
    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        cover (r_fire && rlast && rid == 1 && rd_done_q[0] != rd_pushed_q[0]);
      end
    end
  end else begin : g_write
    // WRITE RETIRE
    logic               wr_full;
    logic [  SLOTS-1:0] wr_taken;
    logic [  SLOTS-1:0] wr_freed;
    logic               bvalid;
    logic [IO_ID_W-1:0] bid;
    logic [        1:0] bresp;

    rb_io_write_retire #(
        .IO_SLOTS(SLOTS),
        .SLOT_W  (SLOT_W),
        .EXTRAS  (EXTRAS)
    ) u_write_retire (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (wr_push),
        .push_has_slot_i(wr_has_slot),
        .push_slot_i    (wr_slot),
        .push_last_i    (wr_last),
        .push_id_i      (wr_id),
        .push_err_i     (wr_err),
        .full_o         (wr_full),
        .taken_i        (wr_taken),
        .wdone_valid_i  (wdone_go),
        .wdone_slot_i   (wdone_slot),
        .freed_o        (wr_freed),
        .bvalid_o       (bvalid),
        .bready_i       (bready),
        .bid_o          (bid),
        .bresp_o        (bresp)
    );

    // WRITE SLOTS AND BURSTS
    logic [  SLOTS-1:0]            wr_busy_q;
    logic [  SLOTS-1:0]            wr_freed_q;
    logic [  SLOTS-1:0]            wr_pending_q;  // line write not done
    logic [  SLOTS-1:0][SEQ_W-1:0] wr_slot_seq_q;
    logic [  SLOTS-1:0][ ID_W-1:0] wr_slot_id_q;
    logic                          wr_in_burst_q;
    logic [IO_ID_W-1:0]            wr_cur_id_q;
    logic [  SEQ_W-1:0]            wr_cur_seq_q;
    logic [    IDS-1:0][SEQ_W-1:0] wr_pushed_q;
    logic [    IDS-1:0][SEQ_W-1:0] wr_done_q;  // bursts answered on B
    logic [    IDS-1:0][ SEQS-1:0] wr_err_q;
    logic [    IDS-1:0][ SEQS-1:0] wr_closed_q;  // last line pushed
    logic [    IDS-1:0][ SEQS-1:0] wr_waiting;  // some line write not done
    logic [  SEQ_W-1:0]            wr_seq;
    logic                          b_fire;
    logic [  SEQ_W-1:0]            b_expect;

    // Lines follow the port's rules: bursts one at a time, a slot per requested
    // line, and a slotless entry only to end a burst, which a refused burst is.
    always_comb begin
      if (wr_push) begin
        assume (wr_id < IO_ID_W'(IDS));
        assume (!wr_in_burst_q || wr_id == wr_cur_id_q);
        assume (wr_has_slot || (wr_last && !wr_full));
        assume (!wr_has_slot || (32'(wr_slot) < SLOTS && !wr_busy_q[wr_slot]));
        assume (!wr_err || (!wr_has_slot && !wr_in_burst_q));
      end
      if (wdone_go) begin
        assume (32'(wdone_slot) < SLOTS && wr_pending_q[wdone_slot]);
      end
    end

    assign wr_taken = (wr_push && wr_has_slot) ? (SLOTS'(1) << wr_slot) : '0;
    assign wr_seq   = wr_in_burst_q ? wr_cur_seq_q : wr_pushed_q[wr_id[ID_W-1:0]];

    // A burst waits while any of its lines is pending
    always_comb begin
      wr_waiting = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (wr_pending_q[s]) begin
          wr_waiting[wr_slot_id_q[s]][wr_slot_seq_q[s]] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_busy_q     <= '0;
        wr_freed_q    <= '0;
        wr_pending_q  <= '0;
        wr_slot_seq_q <= '0;
        wr_slot_id_q  <= '0;
        wr_in_burst_q <= 1'b0;
        wr_cur_id_q   <= '0;
        wr_cur_seq_q  <= '0;
        wr_pushed_q   <= '0;
        wr_err_q      <= '0;
        wr_closed_q   <= '0;
      end else begin
        wr_freed_q <= wr_freed;
        wr_busy_q  <= wr_busy_q & ~wr_freed_q;
        if (wdone_go) begin
          wr_pending_q[wdone_slot] <= 1'b0;
        end
        if (wr_push) begin
          wr_in_burst_q <= !wr_last;
          if (!wr_in_burst_q) begin
            wr_cur_id_q <= wr_id;
            wr_cur_seq_q <= wr_seq;
            wr_pushed_q[wr_id[ID_W-1:0]] <= wr_seq + 1'b1;
            wr_err_q[wr_id[ID_W-1:0]][wr_seq] <= wr_err;
          end
          wr_closed_q[wr_id[ID_W-1:0]][wr_seq] <= wr_last;
          if (wr_has_slot) begin
            wr_busy_q[wr_slot]     <= 1'b1;
            wr_pending_q[wr_slot]  <= 1'b1;
            wr_slot_seq_q[wr_slot] <= wr_seq;
            wr_slot_id_q[wr_slot]  <= wr_id[ID_W-1:0];
          end
        end
      end
    end

    // B ORDER
    assign b_fire   = bvalid && bready;
    assign b_expect = wr_done_q[bid[ID_W-1:0]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_done_q <= '0;
      end else if (b_fire) begin
        wr_done_q[bid[ID_W-1:0]] <= b_expect + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        assert ((wr_freed & ~(wr_busy_q & ~wr_freed_q & ~wr_pending_q)) == '0);
        if (b_fire) begin
          assert (bid < IO_ID_W'(IDS));
          assert (b_expect != wr_pushed_q[bid[ID_W-1:0]]);
          assert (wr_closed_q[bid[ID_W-1:0]][b_expect] && !wr_waiting[bid[ID_W-1:0]][b_expect]);
          assert ((bresp == SLVERR) == wr_err_q[bid[ID_W-1:0]][b_expect]);
        end
      end
    end

    // REACHED
    // A B passes a burst of another ID that still waits.
    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        cover (b_fire && bid == 1 && wr_waiting[0][wr_done_q[0]]);
      end
    end
  end

endmodule
