// Proof harness for R and B order per AXI ID of an I/O port's read output and write retire.
module io_order_check
  import rb_pkg::*;
#(
    parameter bit CHECK_WRITE = 1'b0,  // prove B order, else R order
    parameter int SLOTS       = 3,
    parameter int EXTRAS      = 2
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

  localparam int SLOT_W = 2;
  localparam int IDS = 2;  // IDs used, out of 2^IO_ID_W
  localparam int ID_W = $clog2(IDS);
  // Burst numbers per ID, more than can be outstanding. A read burst can also
  // have lines in the four stages past the order unit.
  localparam int SEQ_W = CHECK_WRITE ? 3 : $clog2(SLOTS + EXTRAS + 5);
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

    // READ ORDER STATE
    // As on the write side, every entry carries its line number among the
    // lines of its ID and its burst number from its push. Lines past the order
    // unit carry their burst number through the head register, the line read
    // and the R queue. The invariants below tie the chains, the burst lock,
    // the held wrap line and the slot pipeline to these numbers, which makes
    // the R order inductive.
    localparam int ENTRIES = SLOTS + EXTRAS;
    localparam int INDEX_W = $clog2(ENTRIES);
    localparam int LINE_W = 3;  // line numbers per ID, more than there are entries
    localparam int STAGES = 4;  // two queued lines, the line in flight, the head register
    localparam int FLIGHT = 2;
    localparam int HEAD = 3;
    // Fields of a queued R line and of a read command
    localparam int LAST_BIT = 0;
    localparam int RESP_LSB = 9;
    localparam int ID_LSB = 11;
    localparam int DATA_LSB = ID_LSB + IO_ID_W;
    localparam int COMMAND_SLOT_LSB = HTID_W + 1;

    // Entry data of the read order
    typedef struct packed {
      logic [SLOT_W-1:0] slot;
      logic [7:0]        beats;
      logic              zero;
      logic              free;
    } entry_data_t;

    logic        [ENTRIES-1:0]              entry_valid;
    logic        [ENTRIES-1:0]              entry_head_q;
    logic        [ENTRIES-1:0]              entry_tail;
    logic        [ENTRIES-1:0]              entry_first;
    logic        [ENTRIES-1:0]              entry_last;
    logic        [ENTRIES-1:0]              entry_hold;
    logic        [ENTRIES-1:0]              entry_has_next;
    logic        [ENTRIES-1:0][IO_ID_W-1:0] entry_id;
    logic        [ENTRIES-1:0][INDEX_W-1:0] entry_next;
    entry_data_t [ENTRIES-1:0]              entry_data;
    logic        [ENTRIES-1:0]              entry_pick;
    logic        [ENTRIES-1:0]              successor;
    logic                                   successor_valid;
    logic        [INDEX_W-1:0]              successor_index;
    logic        [ EXTRAS-1:0]              extra_free;
    logic        [ EXTRAS-1:0]              extra_back;
    logic        [INDEX_W-1:0]              push_entry;
    logic                                   locked;
    logic                                   pick_load;
    logic        [IO_ID_W-1:0]              pick_id;
    logic                                   head_empty;
    entry_data_t                            head_data;
    logic        [IO_ID_W-1:0]              head_id;
    logic                                   head_last;
    logic                                   after_last;
    logic        [  SLOTS-1:0]              loaded;
    logic        [        7:0]              beat;
    logic                                   flight_valid;
    logic        [IO_ID_W-1:0]              flight_id;
    logic        [        1:0]              flight_resp;
    logic                                   flight_last;
    logic                                   flight_zero;
    logic        [        1:0]              line_count;
    logic                                   line_head;
    logic                                   line_tail;
    logic        [        1:0]              command_count;
    logic                                   command_head;
    logic                                   return_valid_q;
    logic        [ SLOT_W-1:0]              return_slot_q;

    assign entry_valid = u_read_out.u_read_order.valid_q;
    assign entry_head_q = u_read_out.u_read_order.head_q;
    assign entry_tail = u_read_out.u_read_order.tail_q;
    assign entry_first = u_read_out.u_read_order.first_q;
    assign entry_last = u_read_out.u_read_order.last_q;
    assign entry_hold = u_read_out.u_read_order.hold_q;
    assign entry_has_next = u_read_out.u_read_order.has_next_q;
    assign entry_id = u_read_out.u_read_order.id_q;
    assign entry_next = u_read_out.u_read_order.next_q;
    assign entry_data = u_read_out.u_read_order.data_q;
    assign entry_pick = u_read_out.u_read_order.pick_o;
    assign successor_valid = u_read_out.u_read_order.succ_valid_q;
    assign successor_index = u_read_out.u_read_order.succ_q;
    assign successor = u_read_out.u_read_order.succ;
    assign extra_free = u_read_out.u_read_order.extra_free_q;
    assign extra_back = u_read_out.u_read_order.extra_back_q;
    assign push_entry = u_read_out.u_read_order.push_entry;
    assign locked = u_read_out.u_read_order.locked_q;
    assign pick_load = u_read_out.read_order_load;
    assign pick_id = u_read_out.pick_id;
    assign head_empty = u_read_out.read_order_empty;
    assign head_id = u_read_out.read_order_head.id;
    assign head_last = u_read_out.read_order_head.last;
    assign after_last = u_read_out.after_last_q;
    assign loaded = u_read_out.loaded_q;
    assign beat = u_read_out.beat_q;
    assign flight_valid = u_read_out.r_flight_q;
    assign flight_id = u_read_out.r_flight_id_q;
    assign flight_resp = u_read_out.r_flight_resp_q;
    assign flight_last = u_read_out.r_flight_last_q;
    assign flight_zero = u_read_out.r_flight_zero_q;
    assign line_count = u_read_out.u_read_lines.count_q;
    assign line_head = u_read_out.u_read_lines.head_q;
    assign line_tail = u_read_out.u_read_lines.tail_q;
    assign command_count = u_read_out.u_read_commands.count_q;
    assign command_head = u_read_out.u_read_commands.head_q;
    assign return_valid_q = u_read_out.return_valid_q;
    assign return_slot_q = u_read_out.return_slot_q;
    assign head_data = {
      u_read_out.read_order_head.slot,
      u_read_out.read_order_head.beats,
      u_read_out.read_order_head.zero,
      u_read_out.read_order_head.free
    };

    logic [1:0][LINE_BITS+IO_ID_W+10:0] line_stored;
    logic [1:0][SLOT_W+HTID_W:0] command_stored;

    for (genvar q = 0; q < 2; q++) begin : g_queue
      assign line_stored[q]    = u_read_out.u_read_lines.store_q[q];
      assign command_stored[q] = u_read_out.u_read_commands.store_q[q];
    end

    // Ghost numbers
    logic [ENTRIES-1:0][LINE_W-1:0] entry_line_q;
    logic [ENTRIES-1:0][ SEQ_W-1:0] entry_seq_q;
    logic [    IDS-1:0][LINE_W-1:0] lines_pushed_q;
    logic [    IDS-1:0][LINE_W-1:0] lines_taken_q;
    logic [  SEQ_W-1:0]             head_seq_q;
    logic [  SEQ_W-1:0]             flight_seq_q;
    logic [        1:0][ SEQ_W-1:0] line_seq_q;  // by queue position
    logic [  SEQ_W-1:0]             pick_seq;

    always_comb begin
      pick_seq = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_pick[e]) pick_seq = pick_seq | entry_seq_q[e];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_line_q   <= '0;
        entry_seq_q    <= '0;
        lines_pushed_q <= '0;
        lines_taken_q  <= '0;
        head_seq_q     <= '0;
        flight_seq_q   <= '0;
        line_seq_q     <= '0;
      end else begin
        if (rd_push) begin
          entry_line_q[push_entry]        <= lines_pushed_q[rd_id[ID_W-1:0]];
          entry_seq_q[push_entry]         <= rd_seq;
          lines_pushed_q[rd_id[ID_W-1:0]] <= lines_pushed_q[rd_id[ID_W-1:0]] + 1'b1;
        end
        if (pick_load) begin
          lines_taken_q[pick_id[ID_W-1:0]] <= lines_taken_q[pick_id[ID_W-1:0]] + 1'b1;
          head_seq_q <= pick_seq;
        end
        if (line_go) begin
          flight_seq_q <= head_seq_q;
        end
        if (flight_valid) begin
          line_seq_q[line_tail] <= flight_seq_q;
        end
      end
    end

    // Lines past the order unit, oldest first
    logic [STAGES-1:0] stage_valid;
    logic [STAGES-1:0][IO_ID_W-1:0] stage_id;
    logic [STAGES-1:0][SEQ_W-1:0] stage_seq;
    logic [STAGES-1:0] stage_last;
    logic [STAGES-1:0] stage_zero;
    logic [STAGES-1:0][1:0] stage_resp;
    logic [STAGES-1:0][SEQ_W-1:0] stage_expect;
    logic [STAGES-1:0] stage_follows;  // same ID as the open burst before it
    logic open_after;  // the youngest line past the order unit is not last
    logic [IO_ID_W-1:0] open_after_id;

    always_comb begin
      for (int q = 0; q < 2; q++) begin
        stage_valid[q] = 32'(line_count) > q;
        stage_id[q]    = line_stored[line_head^1'(q)][DATA_LSB-1:ID_LSB];
        stage_seq[q]   = line_seq_q[line_head^1'(q)];
        stage_last[q]  = line_stored[line_head^1'(q)][LAST_BIT];
        stage_resp[q]  = line_stored[line_head^1'(q)][RESP_LSB+1:RESP_LSB];
        stage_zero[q]  = !line_stored[line_head^1'(q)][DATA_LSB+SEQ_W];
      end
      stage_valid[FLIGHT] = flight_valid;
      stage_id[FLIGHT]    = flight_id;
      stage_seq[FLIGHT]   = flight_seq_q;
      stage_last[FLIGHT]  = flight_last;
      stage_resp[FLIGHT]  = flight_resp;
      stage_zero[FLIGHT]  = flight_zero;
      stage_valid[HEAD]   = !head_empty;
      stage_id[HEAD]      = head_id;
      stage_seq[HEAD]     = head_seq_q;
      stage_last[HEAD]    = head_last;
      stage_resp[HEAD]    = SLVERR;
      stage_zero[HEAD]    = head_data.zero;
      open_after          = r_open_q;
      open_after_id       = r_open_id_q;
      for (int k = 0; k < STAGES; k++) begin
        stage_expect[k]  = rd_done_q[stage_id[k][ID_W-1:0]];
        stage_follows[k] = !open_after || stage_id[k] == open_after_id;
        for (int j = 0; j < k; j++) begin
          if (stage_valid[j] && stage_last[j] && stage_id[j] == stage_id[k]) begin
            stage_expect[k] = stage_expect[k] + 1'b1;
          end
        end
        if (stage_valid[k]) begin
          open_after    = !stage_last[k];
          open_after_id = stage_id[k];
        end
      end
    end

    // Per-ID view of the chains
    logic [IDS-1:0][2:0] id_entries;
    logic [IDS-1:0][2:0] id_heads;
    logic [IDS-1:0][2:0] id_tails;
    logic [IDS-1:0][SEQ_W-1:0] id_head_seq;
    logic [IDS-1:0][SEQ_W-1:0] id_tail_seq;
    logic [IDS-1:0] id_open;
    logic [IDS-1:0][SEQ_W-1:0] id_unanswered;  // oldest burst with lines in the chain
    logic [ENTRIES-1:0] entry_head;
    logic [ENTRIES-1:0][2:0] entry_links_in;
    logic [ENTRIES-1:0][LINE_W-1:0] entry_place;
    logic [ENTRIES-1:0][SEQ_W-1:0] entry_age;
    logic [ENTRIES-1:0] entry_again;  // second visit of a held line
    logic [SLOTS-1:0][2:0] slot_finals;  // visits that free the slot, and the free on its way
    logic [SLOTS-1:0][2:0] slot_keeps;  // first visits of a held line
    logic [SLOTS-1:0][2:0] slot_agains;
    logic [SLOTS-1:0][2:0] slot_requests;  // read data requested, not yet in the store

    assign entry_head = entry_head_q | successor;

    always_comb begin
      entry_links_in = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        entry_again[e] = e >= SLOTS && !entry_data[e].zero;
        if (entry_valid[e] && entry_has_next[e] && 32'(entry_next[e]) < ENTRIES) begin
          entry_links_in[entry_next[e]] = entry_links_in[entry_next[e]] + 1'b1;
        end
      end
      for (int x = 0; x < IDS; x++) begin
        id_entries[x]    = '0;
        id_heads[x]      = '0;
        id_tails[x]      = '0;
        id_head_seq[x]   = '0;
        id_tail_seq[x]   = '0;
        id_open[x]       = rd_in_burst_q && rd_cur_id_q == IO_ID_W'(x);
        id_unanswered[x] = rd_done_q[x];
        for (int e = 0; e < ENTRIES; e++) begin
          if (entry_valid[e] && entry_id[e] == IO_ID_W'(x)) begin
            id_entries[x] = id_entries[x] + 1'b1;
            if (entry_head[e]) begin
              id_heads[x]    = id_heads[x] + 1'b1;
              id_head_seq[x] = id_head_seq[x] | entry_seq_q[e];
            end
            if (entry_tail[e]) begin
              id_tails[x]    = id_tails[x] + 1'b1;
              id_tail_seq[x] = id_tail_seq[x] | entry_seq_q[e];
            end
          end
        end
        for (int k = 0; k < STAGES; k++) begin
          if (stage_valid[k] && stage_last[k] && stage_id[k] == IO_ID_W'(x)) begin
            id_unanswered[x] = id_unanswered[x] + 1'b1;
          end
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        entry_place[e] = entry_line_q[e] - lines_taken_q[entry_id[e][ID_W-1:0]];
        entry_age[e]   = entry_seq_q[e] - id_unanswered[entry_id[e][ID_W-1:0]];
      end
      for (int s = 0; s < SLOTS; s++) begin
        slot_finals[s] = 3'(rd_freed_q[s]);
        slot_keeps[s] = '0;
        slot_agains[s] = '0;
        slot_requests[s] = 3'(rd_pending_q[s]) +
            3'(rd_cmd_valid_q && rd_cmd_slot_q == SLOT_W'(s)) +
            3'(return_valid_q && return_slot_q == SLOT_W'(s));
        for (int q = 0; q < 2; q++) begin
          if (32'(command_count) > q && command_stored[command_head^1'(q)][SLOT_W+HTID_W:COMMAND_SLOT_LSB]
              == SLOT_W'(s)) begin
            slot_requests[s] = slot_requests[s] + 1'b1;
          end
        end
        if (entry_valid[s]) begin
          if (entry_data[s].free) slot_finals[s] = slot_finals[s] + 1'b1;
          else slot_keeps[s] = slot_keeps[s] + 1'b1;
        end
        if (!head_empty && !head_data.zero && head_data.slot == SLOT_W'(s)) begin
          if (head_data.free) slot_finals[s] = slot_finals[s] + 1'b1;
          else slot_keeps[s] = slot_keeps[s] + 1'b1;
        end
        for (int e = SLOTS; e < ENTRIES; e++) begin
          if (entry_valid[e] && entry_again[e] && entry_data[e].slot == SLOT_W'(s)) begin
            slot_finals[s] = slot_finals[s] + 1'b1;
            slot_agains[s] = slot_agains[s] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        // Open burst on the push side
        assert (after_last == !rd_in_burst_q);
        if (rd_in_burst_q) begin
          assert (rd_cur_id_q < IO_ID_W'(IDS));
          assert (rd_cur_seq_q == rd_pushed_q[rd_cur_id_q[ID_W-1:0]] - 1'b1);
          assert (!rd_zero_q[rd_cur_id_q[ID_W-1:0]][rd_cur_seq_q]);
        end
        if (rd_has_keep_q) begin
          assert (rd_in_burst_q && 32'(rd_keep_slot_q) < SLOTS);
          assert (entry_valid[rd_keep_slot_q] && entry_hold[rd_keep_slot_q]);
          assert (entry_id[rd_keep_slot_q] == rd_cur_id_q && entry_seq_q[rd_keep_slot_q] == rd_cur_seq_q);
          assert (entry_first[rd_keep_slot_q] && !entry_last[rd_keep_slot_q] &&
                  !entry_data[rd_keep_slot_q].free);
        end

        // Lines past the order unit
        assert (3'(line_count) + 3'(flight_valid) <= 3'd2);
        assert (32'(command_count) <= 2);
        assert (line_tail == (line_head ^ (line_count == 2'd1)));
        assert (command_count != 2'd1 || u_read_out.u_read_commands.tail_q != command_head);
        assert (command_count == 2'd1 || u_read_out.u_read_commands.tail_q == command_head);
        assert (beat == 0 || (line_count != 0 && r_open_q && r_open_id_q == stage_id[0] &&
                              beat <= line_stored[line_head][RESP_LSB-1:1]));
        assert (locked == open_after);
        for (int k = 0; k < STAGES; k++) begin
          if (stage_valid[k]) begin
            assert (stage_id[k] < IO_ID_W'(IDS));
            assert (stage_follows[k]);
            assert (stage_seq[k] == stage_expect[k]);
            assert (stage_seq[k] - rd_done_q[stage_id[k][ID_W-1:0]] <
                    rd_pushed_q[stage_id[k][ID_W-1:0]] - rd_done_q[stage_id[k][ID_W-1:0]]);
            assert (stage_zero[k] == rd_zero_q[stage_id[k][ID_W-1:0]][stage_seq[k]]);
            assert (!stage_zero[k] || (stage_last[k] && stage_resp[k] == SLVERR));
            assert (!rd_in_burst_q || stage_id[k] != rd_cur_id_q || stage_seq[k] != rd_cur_seq_q ||
                    !stage_last[k]);
          end
        end
        for (int q = 0; q < 2; q++) begin
          if (stage_valid[q] && !stage_zero[q]) begin
            assert (line_stored[line_head^1'(q)][DATA_LSB+SEQ_W-1:DATA_LSB] == stage_seq[q]);
          end
        end
        if (flight_valid && !flight_zero) begin
          assert (line_data_q[SEQ_W:0] == {1'b1, flight_seq_q});
        end
        assert (head_empty || !head_data.zero || !head_data.free);
        if (!head_empty && !head_data.zero) begin
          assert (32'(head_data.slot) < SLOTS);
          assert (rd_returned_q[head_data.slot]);
          assert (rd_tag_q[head_data.slot] == head_seq_q);
        end

        // Chains per ID
        for (int x = 0; x < IDS; x++) begin
          assert (lines_pushed_q[x] - lines_taken_q[x] == LINE_W'(id_entries[x]));
          assert (id_heads[x] == 3'(id_entries[x] != 0));
          assert (id_tails[x] == 3'(id_entries[x] != 0));
          if (id_entries[x] != 0) begin
            assert (id_head_seq[x] == id_unanswered[x]);
            assert (id_tail_seq[x] == rd_pushed_q[x] - 1'b1);
          end else begin
            assert (id_unanswered[x] == rd_pushed_q[x] - SEQ_W'(id_open[x]));
            assert ((locked && open_after_id == IO_ID_W'(x)) == id_open[x]);
          end
        end
        assert ((successor & ~(entry_valid & ~entry_head_q)) == '0);
        assert (!successor_valid || 32'(successor_index) < ENTRIES);

        // Pickers: an offered candidate is one requesting entry.
        for (int e = 0; e < ENTRIES; e++) begin
          if (u_read_out.u_read_order.u_pick.offered[0] && u_read_out.u_read_order.u_pick.candidate[0][e]) begin
            assert (u_read_out.u_read_order.u_pick.candidate[0] == (16'(1) << e));
            assert (u_read_out.u_read_order.with_last_req[e]);
          end
          if (u_read_out.u_read_order.u_pick_no_last.offered[0] && u_read_out.u_read_order.u_pick_no_last.candidate[0][e]) begin
            assert (u_read_out.u_read_order.u_pick_no_last.candidate[0] == (16'(1) << e));
            assert (u_read_out.u_read_order.no_last_req[e]);
          end
        end
        for (int e = 0; e < ENTRIES; e++) begin
          assert (!entry_head_q[e] || entry_valid[e]);
          assert (!entry_tail[e] || entry_valid[e]);
          assert (!entry_hold[e] || (entry_valid[e] && rd_has_keep_q && 32'(rd_keep_slot_q) == e));
          if (entry_valid[e]) begin
            assert (entry_id[e] < IO_ID_W'(IDS));
            assert (entry_has_next[e] == !entry_tail[e]);
            assert (entry_links_in[e] == 3'(!entry_head[e]));
            assert (entry_head[e] == (entry_place[e] == 0));
            assert (entry_place[e] < lines_pushed_q[entry_id[e][ID_W-1:0]] -
                    lines_taken_q[entry_id[e][ID_W-1:0]]);
            assert (!entry_tail[e] ||
                    entry_line_q[e] == lines_pushed_q[entry_id[e][ID_W-1:0]] - 1'b1);
            assert (entry_data[e].zero == rd_zero_q[entry_id[e][ID_W-1:0]][entry_seq_q[e]]);
            assert (!entry_data[e].zero ||
                    (e >= SLOTS && entry_last[e] && entry_first[e] && !entry_data[e].free));
            assert (!entry_again[e] || (entry_last[e] && entry_data[e].free));
            assert (e >= SLOTS || (entry_data[e].slot == SLOT_W'(e) && rd_busy_q[e] &&
                                   rd_tag_q[e] == entry_seq_q[e]));
            if (entry_again[e]) begin
              assert (32'(entry_data[e].slot) < SLOTS);
              assert (rd_tag_q[entry_data[e].slot] == entry_seq_q[e]);
              assert (entry_valid[entry_data[e].slot] || rd_returned_q[entry_data[e].slot]);
              assert (!entry_valid[entry_data[e].slot] ||
                      (entry_id[entry_data[e].slot] == entry_id[e] &&
                       !entry_data[entry_data[e].slot].free));
              assert (head_empty || head_data.zero || head_data.slot != entry_data[e].slot ||
                      head_id == entry_id[e]);
            end
            assert (entry_seq_q[e] - id_unanswered[entry_id[e][ID_W-1:0]] <
                    rd_pushed_q[entry_id[e][ID_W-1:0]] - id_unanswered[entry_id[e][ID_W-1:0]]);
            assert (!entry_last[e] ||
                    !(id_open[entry_id[e][ID_W-1:0]] && entry_seq_q[e] == rd_cur_seq_q));
            assert (!entry_tail[e] || entry_last[e] == !id_open[entry_id[e][ID_W-1:0]]);
            if (entry_head[e]) begin
              assert (entry_first[e] == !(locked && entry_id[e] == open_after_id));
            end
            if (entry_has_next[e]) begin
              assert (32'(entry_next[e]) < ENTRIES);
              assert (entry_valid[entry_next[e]]);
              assert (entry_id[entry_next[e]] == entry_id[e]);
              assert (!entry_head[entry_next[e]]);
              assert (entry_line_q[entry_next[e]] == entry_line_q[e] + 1'b1);
              assert (entry_seq_q[entry_next[e]] == entry_seq_q[e] + SEQ_W'(entry_last[e]));
              assert (entry_first[entry_next[e]] == entry_last[e]);
            end
          end
        end

        // Older lines of an ID carry older bursts
        for (int e = 0; e < ENTRIES; e++) begin
          for (int f = 0; f < ENTRIES; f++) begin
            if (e != f && entry_valid[e] && entry_valid[f] && entry_id[e] == entry_id[f]) begin
              assert (entry_place[e] != entry_place[f]);
            end
            if (e != f && entry_valid[e] && entry_valid[f] && entry_id[e] == entry_id[f] &&
                entry_place[e] < entry_place[f]) begin
              assert ((SEQ_W + 1)'(entry_age[e]) + (SEQ_W + 1)'(entry_last[e]) <=
                      (SEQ_W + 1)'(entry_age[f]));
            end
          end
        end

        // Slots, their visits and their read data
        for (int s = 0; s < SLOTS; s++) begin
          assert (rd_busy_q[s] == (slot_finals[s] != 0 || slot_keeps[s] != 0));
          assert (slot_finals[s] <= 3'd1 && slot_keeps[s] <= 3'd1 && slot_agains[s] <= 3'd1);
          assert (!rd_freed_q[s] || (slot_keeps[s] == 0 && rd_returned_q[s]));
          assert (slot_keeps[s] == 0 || slot_agains[s] == 1 ||
                  (rd_has_keep_q && 32'(rd_keep_slot_q) == s));
          assert (!(rd_has_keep_q && 32'(rd_keep_slot_q) == s) || slot_finals[s] == 0);
          assert (loaded[s] == rd_returned_q[s]);
          assert (slot_requests[s] + 3'(rd_returned_q[s] && rd_busy_q[s]) == 3'(rd_busy_q[s]));
        end
        for (int i = 0; i < EXTRAS; i++) begin
          assert (2'(entry_valid[SLOTS+i]) + 2'(extra_back[i]) + 2'(extra_free[i]) == 2'd1);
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

    // WRITE ORDER STATE
    // Every entry carries two ghost numbers from its push: its line number
    // among the lines of its ID and its burst number. The invariants below tie
    // the chains, the B queue and the slot flags to these numbers, which makes
    // the B order inductive.
    localparam int ENTRIES = SLOTS + EXTRAS;
    localparam int INDEX_W = $clog2(ENTRIES);
    localparam int LINE_W = 3;  // line numbers per ID, more than there are entries
    localparam int RESPONSES = 3;
    localparam int QUEUE_W = $clog2(RESPONSES);

    logic [            ENTRIES-1:0]              entry_valid;
    logic [            ENTRIES-1:0]              entry_head_q;
    logic [            ENTRIES-1:0]              entry_tail;
    logic [            ENTRIES-1:0]              entry_last;
    logic [            ENTRIES-1:0]              entry_has_next;
    logic [            ENTRIES-1:0][IO_ID_W-1:0] entry_id;
    logic [            ENTRIES-1:0][INDEX_W-1:0] entry_next;
    logic [            ENTRIES-1:0]              entry_err;
    logic [            ENTRIES-1:0]              entry_pick;
    logic [            ENTRIES-1:0]              successor;
    logic                                        successor_valid;
    logic [            INDEX_W-1:0]              successor_index;
    logic [             EXTRAS-1:0]              extra_free;
    logic [             EXTRAS-1:0]              extra_back;
    logic [            INDEX_W-1:0]              push_entry;
    logic                                        pick_valid;
    logic [            IO_ID_W-1:0]              pick_id;
    logic [              SLOTS-1:0]              slot_done;
    logic                                        response_room;
    logic                                        response_push;
    logic [$clog2(RESPONSES+1)-1:0]              response_count;
    logic [            QUEUE_W-1:0]              response_head;
    logic [            QUEUE_W-1:0]              response_tail;
    logic                                        staged;  // B between the pick and the queue
    logic [            IO_ID_W-1:0]              staged_id;
    logic                                        staged_err;
    logic [          RESPONSES-1:0][IO_ID_W-1:0] response_id;  // mirror of the queue
    logic [          RESPONSES-1:0]              response_err;

    assign entry_valid     = u_write_retire.u_write_order.valid_q;
    assign entry_head_q    = u_write_retire.u_write_order.head_q;
    assign entry_tail      = u_write_retire.u_write_order.tail_q;
    assign entry_last      = u_write_retire.u_write_order.last_q;
    assign entry_has_next  = u_write_retire.u_write_order.has_next_q;
    assign entry_id        = u_write_retire.u_write_order.id_q;
    assign entry_next      = u_write_retire.u_write_order.next_q;
    assign entry_err       = u_write_retire.u_write_order.data_q;
    assign entry_pick      = u_write_retire.write_order_pick;
    assign successor_valid = u_write_retire.u_write_order.succ_valid_q;
    assign successor_index = u_write_retire.u_write_order.succ_q;
    assign successor       = u_write_retire.u_write_order.succ;
    assign extra_free      = u_write_retire.u_write_order.extra_free_q;
    assign extra_back      = u_write_retire.u_write_order.extra_back_q;
    assign push_entry      = u_write_retire.u_write_order.push_entry;
    assign pick_valid      = u_write_retire.write_order_valid;
    assign pick_id         = u_write_retire.write_order_id;
    assign slot_done       = u_write_retire.done_q;
    assign response_room   = u_write_retire.response_room_q;
    assign response_push   = u_write_retire.u_responses.push;
    assign response_count  = u_write_retire.u_responses.count_q;
    assign response_head   = u_write_retire.u_responses.head_q;
    assign response_tail   = u_write_retire.u_responses.tail_q;
    assign staged          = u_write_retire.staged_q;
    assign staged_id       = u_write_retire.staged_response_q.id;
    assign staged_err      = u_write_retire.staged_response_q.err;

    // The queue contents are mirrored in flops, which the solver handles
    // more easily than the memory of the queue.
    logic [RESPONSES-1:0][IO_ID_W:0] response_stored;

    for (genvar r = 0; r < RESPONSES; r++) begin : g_response
      assign response_stored[r] = u_write_retire.u_responses.store_q[r];
    end

    // Ghost numbers
    logic [  ENTRIES-1:0][LINE_W-1:0] entry_line_q;
    logic [  ENTRIES-1:0][ SEQ_W-1:0] entry_seq_q;
    logic [      IDS-1:0][LINE_W-1:0] lines_pushed_q;
    logic [      IDS-1:0][LINE_W-1:0] lines_taken_q;
    logic [RESPONSES-1:0][ SEQ_W-1:0] response_seq_q;  // by queue position
    logic [    SEQ_W-1:0]             staged_seq_q;
    logic [    SEQ_W-1:0]             pick_seq;

    always_comb begin
      pick_seq = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_pick[e]) pick_seq = pick_seq | entry_seq_q[e];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_line_q   <= '0;
        entry_seq_q    <= '0;
        lines_pushed_q <= '0;
        lines_taken_q  <= '0;
        response_seq_q <= '0;
        response_id    <= '0;
        response_err   <= '0;
        staged_seq_q   <= '0;
      end else begin
        if (wr_push) begin
          entry_line_q[push_entry]        <= lines_pushed_q[wr_id[ID_W-1:0]];
          entry_seq_q[push_entry]         <= wr_seq;
          lines_pushed_q[wr_id[ID_W-1:0]] <= lines_pushed_q[wr_id[ID_W-1:0]] + 1'b1;
        end
        if (pick_valid) begin
          lines_taken_q[pick_id[ID_W-1:0]] <= lines_taken_q[pick_id[ID_W-1:0]] + 1'b1;
        end
        if (u_write_retire.write_order_last) begin
          staged_seq_q <= pick_seq;
        end
        if (response_push) begin
          response_seq_q[response_tail] <= staged_seq_q;
          response_id[response_tail]    <= staged_id;
          response_err[response_tail]   <= staged_err;
        end
      end
    end

    // Per-ID view of the chains and the B queue
    logic [      IDS-1:0][       2:0] id_entries;  // valid entries of the ID
    logic [      IDS-1:0][       2:0] id_heads;
    logic [      IDS-1:0][       2:0] id_tails;
    logic [      IDS-1:0][ SEQ_W-1:0] id_head_seq;
    logic [      IDS-1:0][ SEQ_W-1:0] id_tail_seq;
    logic [      IDS-1:0][       1:0] id_queued;  // Bs of the ID staged or in the queue
    logic [      IDS-1:0]             id_open;  // burst of the ID still being pushed
    logic [      IDS-1:0][ SEQ_W-1:0] id_unanswered;  // oldest burst without a queued B
    logic [  ENTRIES-1:0]             entry_head;
    logic [  ENTRIES-1:0][       2:0] entry_links_in;  // valid entries linked to it
    logic [  ENTRIES-1:0][LINE_W-1:0] entry_place;  // lines of its ID ahead of it
    logic [  ENTRIES-1:0][ SEQ_W-1:0] entry_age;  // bursts of its ID ahead of it without a B
    logic [RESPONSES-1:0]             queue_used;
    logic [RESPONSES-1:0][QUEUE_W-1:0] queue_slot;  // queue position, oldest first
    logic [RESPONSES-1:0][  SEQ_W-1:0] queue_ahead;  // older queued Bs of the same ID
    logic [    SEQ_W-1:0]              staged_ahead;

    assign entry_head = entry_head_q | successor;

    always_comb begin
      entry_links_in = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e] && entry_has_next[e] && 32'(entry_next[e]) < ENTRIES) begin
          entry_links_in[entry_next[e]] = entry_links_in[entry_next[e]] + 1'b1;
        end
      end
      for (int q = 0; q < RESPONSES; q++) begin
        queue_used[q] = 32'(response_count) > q;
        queue_slot[q] = (32'(response_head) + q >= RESPONSES) ?
            QUEUE_W'(32'(response_head) + q - RESPONSES) : QUEUE_W'(32'(response_head) + q);
      end
      for (int x = 0; x < IDS; x++) begin
        id_entries[x]  = '0;
        id_heads[x]    = '0;
        id_tails[x]    = '0;
        id_head_seq[x] = '0;
        id_tail_seq[x] = '0;
        id_queued[x]   = '0;
        id_open[x]     = wr_in_burst_q && wr_cur_id_q == IO_ID_W'(x);
        for (int e = 0; e < ENTRIES; e++) begin
          if (entry_valid[e] && entry_id[e] == IO_ID_W'(x)) begin
            id_entries[x] = id_entries[x] + 1'b1;
            if (entry_head[e]) begin
              id_heads[x]    = id_heads[x] + 1'b1;
              id_head_seq[x] = id_head_seq[x] | entry_seq_q[e];
            end
            if (entry_tail[e]) begin
              id_tails[x]    = id_tails[x] + 1'b1;
              id_tail_seq[x] = id_tail_seq[x] | entry_seq_q[e];
            end
          end
        end
        for (int q = 0; q < RESPONSES; q++) begin
          if (queue_used[q] && response_id[queue_slot[q]] == IO_ID_W'(x)) begin
            id_queued[x] = id_queued[x] + 1'b1;
          end
        end
        if (staged && staged_id == IO_ID_W'(x)) begin
          id_queued[x] = id_queued[x] + 1'b1;
        end
        id_unanswered[x] = wr_done_q[x] + SEQ_W'(id_queued[x]);
      end
      staged_ahead = '0;
      for (int q = 0; q < RESPONSES; q++) begin
        queue_ahead[q] = '0;
        for (int p = 0; p < q; p++) begin
          if (queue_used[p] && response_id[queue_slot[p]] == response_id[queue_slot[q]]) begin
            queue_ahead[q] = queue_ahead[q] + 1'b1;
          end
        end
        if (queue_used[q] && response_id[queue_slot[q]] == staged_id) begin
          staged_ahead = staged_ahead + 1'b1;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        entry_place[e] = entry_line_q[e] - lines_taken_q[entry_id[e][ID_W-1:0]];
        entry_age[e]   = entry_seq_q[e] - id_unanswered[entry_id[e][ID_W-1:0]];
      end
    end

    always_comb begin
      if (rst_ni) begin
        // B queue
        assert (32'(response_count) + 32'(staged) <= RESPONSES);
        assert (32'(response_head) < RESPONSES && 32'(response_tail) < RESPONSES);
        assert (32'(response_tail) == (32'(response_head) + 32'(response_count)) % RESPONSES);
        assert (response_room == (32'(response_count) + 32'(staged) < RESPONSES));
        if (staged) begin
          assert (staged_id < IO_ID_W'(IDS));
          assert (staged_seq_q == wr_done_q[staged_id[ID_W-1:0]] + staged_ahead);
          assert (staged_seq_q - wr_done_q[staged_id[ID_W-1:0]] <
                  wr_pushed_q[staged_id[ID_W-1:0]] - wr_done_q[staged_id[ID_W-1:0]]);
          assert (wr_closed_q[staged_id[ID_W-1:0]][staged_seq_q]);
          assert (staged_err == wr_err_q[staged_id[ID_W-1:0]][staged_seq_q]);
        end
        for (int q = 0; q < RESPONSES; q++) begin
          if (queue_used[q]) begin
            assert (response_stored[queue_slot[q]] ==
                    {response_id[queue_slot[q]], response_err[queue_slot[q]]});
            assert (response_id[queue_slot[q]] < IO_ID_W'(IDS));
            assert (response_seq_q[queue_slot[q]] ==
                    wr_done_q[response_id[queue_slot[q]][ID_W-1:0]] + queue_ahead[q]);
            assert (response_seq_q[queue_slot[q]] - wr_done_q[response_id[queue_slot[q]][ID_W-1:0]]
                    < wr_pushed_q[response_id[queue_slot[q]][ID_W-1:0]] -
                    wr_done_q[response_id[queue_slot[q]][ID_W-1:0]]);
            assert (wr_closed_q[response_id[queue_slot[q]][ID_W-1:0]][response_seq_q[queue_slot[q]]]);
            assert (response_err[queue_slot[q]] == wr_err_q[response_id[queue_slot[q]][ID_W-1:0]][
                    response_seq_q[queue_slot[q]]]);
          end
        end

        // Bursts still open on the write side
        if (wr_in_burst_q) begin
          assert (wr_cur_id_q < IO_ID_W'(IDS));
          assert (wr_cur_seq_q == wr_pushed_q[wr_cur_id_q[ID_W-1:0]] - 1'b1);
          assert (!wr_err_q[wr_cur_id_q[ID_W-1:0]][wr_cur_seq_q]);
        end

        // Chains per ID
        for (int x = 0; x < IDS; x++) begin
          assert (lines_pushed_q[x] - lines_taken_q[x] == LINE_W'(id_entries[x]));
          assert (id_heads[x] == 3'(id_entries[x] != 0));
          assert (id_tails[x] == 3'(id_entries[x] != 0));
          if (id_entries[x] != 0) begin
            assert (id_head_seq[x] == id_unanswered[x]);
            assert (id_tail_seq[x] == wr_pushed_q[x] - 1'b1);
          end else begin
            assert (id_unanswered[x] == wr_pushed_q[x] - SEQ_W'(id_open[x]));
          end
        end
        assert ((successor & ~(entry_valid & ~entry_head_q)) == '0);
        assert (!successor_valid || 32'(successor_index) < ENTRIES);

        // Pickers: an offered candidate is one requesting entry.
        for (int e = 0; e < ENTRIES; e++) begin
          if (u_write_retire.u_write_order.u_pick.offered[0] && u_write_retire.u_write_order.u_pick.candidate[0][e]) begin
            assert (u_write_retire.u_write_order.u_pick.candidate[0] == (16'(1) << e));
            assert (u_write_retire.u_write_order.with_last_req[e]);
          end
          if (u_write_retire.u_write_order.u_pick_no_last.offered[0] && u_write_retire.u_write_order.u_pick_no_last.candidate[0][e]) begin
            assert (u_write_retire.u_write_order.u_pick_no_last.candidate[0] == (16'(1) << e));
            assert (u_write_retire.u_write_order.no_last_req[e]);
          end
        end
        for (int e = 0; e < ENTRIES; e++) begin
          assert (!entry_head_q[e] || entry_valid[e]);
          assert (!entry_tail[e] || entry_valid[e]);
          if (entry_valid[e]) begin
            assert (entry_id[e] < IO_ID_W'(IDS));
            assert (entry_has_next[e] == !entry_tail[e]);
            assert (entry_links_in[e] == 3'(!entry_head[e]));
            assert (entry_head[e] == (entry_place[e] == 0));
            assert (entry_place[e] < lines_pushed_q[entry_id[e][ID_W-1:0]] -
                    lines_taken_q[entry_id[e][ID_W-1:0]]);
            assert (!entry_tail[e] ||
                    entry_line_q[e] == lines_pushed_q[entry_id[e][ID_W-1:0]] - 1'b1);
            assert (entry_err[e] == wr_err_q[entry_id[e][ID_W-1:0]][entry_seq_q[e]]);
            assert (!entry_err[e] || (e >= SLOTS && entry_last[e]));
            assert (entry_seq_q[e] - id_unanswered[entry_id[e][ID_W-1:0]] <
                    wr_pushed_q[entry_id[e][ID_W-1:0]] - id_unanswered[entry_id[e][ID_W-1:0]]);
            assert (wr_closed_q[entry_id[e][ID_W-1:0]][entry_seq_q[e]] ==
                    !(id_open[entry_id[e][ID_W-1:0]] && entry_seq_q[e] == wr_cur_seq_q));
            assert (!entry_last[e] ||
                    !(id_open[entry_id[e][ID_W-1:0]] && entry_seq_q[e] == wr_cur_seq_q));
            assert (!entry_tail[e] || entry_last[e] == !id_open[entry_id[e][ID_W-1:0]]);
            if (entry_has_next[e]) begin
              assert (32'(entry_next[e]) < ENTRIES);
              assert (entry_valid[entry_next[e]]);
              assert (entry_id[entry_next[e]] == entry_id[e]);
              assert (!entry_head[entry_next[e]]);
              assert (entry_line_q[entry_next[e]] == entry_line_q[e] + 1'b1);
              assert (entry_seq_q[entry_next[e]] == entry_seq_q[e] + SEQ_W'(entry_last[e]));
            end
          end
        end

        // Older lines of an ID carry older bursts
        for (int e = 0; e < ENTRIES; e++) begin
          for (int f = 0; f < ENTRIES; f++) begin
            if (e != f && entry_valid[e] && entry_valid[f] && entry_id[e] == entry_id[f]) begin
              assert (entry_place[e] != entry_place[f]);
            end
            if (e != f && entry_valid[e] && entry_valid[f] && entry_id[e] == entry_id[f] &&
                entry_place[e] < entry_place[f]) begin
              assert ((SEQ_W + 1)'(entry_age[e]) + (SEQ_W + 1)'(entry_last[e]) <=
                      (SEQ_W + 1)'(entry_age[f]));
            end
          end
        end

        // Slots and extra entries
        for (int s = 0; s < SLOTS; s++) begin
          assert (wr_busy_q[s] == (entry_valid[s] || wr_freed_q[s]));
          assert (!(entry_valid[s] && wr_freed_q[s]));
          assert (wr_pending_q[s] == (entry_valid[s] && !slot_done[s]));
          if (entry_valid[s]) begin
            assert (wr_slot_seq_q[s] == entry_seq_q[s]);
            assert (wr_slot_id_q[s] == entry_id[s][ID_W-1:0]);
          end
        end
        for (int i = 0; i < EXTRAS; i++) begin
          assert (2'(entry_valid[SLOTS+i]) + 2'(extra_back[i]) + 2'(extra_free[i]) == 2'd1);
        end
      end
    end

    // REACHED
    // A B passes a burst of another ID that still waits, a full B queue holds
    // back a done last line, a burst of two lines waits, and a push links
    // behind a tail that leaves in the same cycle.
    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        cover (b_fire && bid == 1 && wr_waiting[0][wr_done_q[0]]);
        cover (!response_room && |(entry_head & entry_last & ~entry_err &{EXTRAS'(0), slot_done}));
        cover (|(entry_valid & ~entry_last & entry_has_next));
        cover (u_write_retire.u_write_order.behind_pick);
      end
    end
  end

endmodule
