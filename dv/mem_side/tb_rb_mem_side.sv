// Memory port, data buffer, mesh inbound and egress against an AXI memory model.
`timescale 1ns / 1ps

module tb_rb_mem_side;
  import rb_pkg::*;

  localparam int LINES = 24;  // few lines, so reads and writes meet often
  localparam int CYCLE_LIMIT = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                  mrd_valid, mrd_ready, mrd_done_valid, mrd_done_err;
  rb_mem_rd_t            mrd;
  logic [HTID_W-1:0]     mrd_done_htid;
  logic                  mwr_valid, mwr_ready, mwr_taken_valid;
  rb_mem_wr_t            mwr;
  logic [HTID_W-1:0]     mwr_taken_htid;
  logic                  mp_buf_wr_valid, mp_buf_wr_ready, mp_buf_rd_valid, mp_buf_rd_ready;
  logic [HTID_W-1:0]     mp_buf_wr_htid, mp_buf_rd_htid;
  logic [LINE_BITS-1:0]  mp_buf_wr_data, buf_rd_data;
  logic                  awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic                  arvalid, arready, rvalid, rready, rlast;
  logic [MEM_ID_W-1:0]   awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0]            awlen, arlen;
  logic [2:0]            awsize, arsize;
  logic [1:0]            awburst, arburst, bresp, rresp;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  mp_err_valid, mp_read_err_valid, mi_err_valid, eg_err_valid;
  rb_err_t               mp_err, mp_read_err, mi_err, eg_err;

  logic                  dat_in_valid, dat_in_lcrd, rsp_in_valid, rsp_in_lcrd;
  rb_dat_flit_t          dat_in_flit;
  rb_rsp_flit_t          rsp_in_flit;
  logic                  rsp_ev_valid, dat_ev_valid;
  rb_rsp_flit_t          rsp_ev;
  rb_dat_hdr_t           dat_ev;
  logic                  mi_buf_wr_valid, mi_buf_wr_accept;
  logic                  mi_dat_hdr_valid, mi_unexp_valid;
  rb_dat_hdr_t           mi_dat_hdr;
  rb_err_t               mi_unexp;
  logic                  mi_refuse;  // the trackers and the engine take no DAT flit
  logic [HTID_W-1:0]     mi_buf_wr_htid;
  logic [LINE_BITS-1:0]  mi_buf_wr_data;

  logic                  trk_dat_valid, trk_dat_ready, dat_sent_valid;
  rb_dat_hdr_t           trk_dat;
  logic [HTID_W-1:0]     dat_sent_htid;
  logic                  eg_buf_rd_valid;
  logic [HTID_W-1:0]     eg_buf_rd_htid;
  logic                  dat_out_valid, dat_out_lcrd;
  rb_dat_flit_t          dat_out_flit;

  logic                  io_wr_valid, io_wr_ready;
  logic [HTID_W-1:0]     io_wr_htid;
  logic [LINE_BYTES-1:0] io_wr_strb;
  logic [LINE_BITS-1:0]  io_wr_data;
  logic                  atm_wr_valid, atm_wr_ready;
  logic [HTID_W-1:0]     atm_wr_htid;
  logic [LINE_BYTES-1:0] atm_wr_strb;
  logic [LINE_BITS-1:0]  atm_wr_data;

  logic                  snp_req_valid, snp_req_ready, trk_rsp_valid, trk_rsp_ready;
  logic                  ing_rsp_valid, ing_rsp_ready;
  rb_snp_flit_t          snp_req;
  rb_rsp_flit_t          trk_rsp, ing_rsp;
  logic                  snp_out_valid, snp_out_lcrd, rsp_out_valid, rsp_out_lcrd;
  rb_snp_flit_t          snp_out_flit;
  rb_rsp_flit_t          rsp_out_flit;

  logic [SLICE_W-1:0] slice_id = 4'h5;
  logic link_open = 1'b1;

  // DUT
  rb_mem_port u_mem_port (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .slice_id_i       (slice_id),
    .mrd_valid_i      (mrd_valid),
    .mrd_ready_o      (mrd_ready),
    .mrd_i            (mrd),
    .mrd_done_valid_o (mrd_done_valid),
    .mrd_done_htid_o  (mrd_done_htid),
    .mrd_done_err_o   (mrd_done_err),
    .mwr_valid_i      (mwr_valid),
    .mwr_ready_o      (mwr_ready),
    .mwr_i            (mwr),
    .mwr_taken_valid_o(mwr_taken_valid),
    .mwr_taken_htid_o (mwr_taken_htid),
    .buf_wr_valid_o   (mp_buf_wr_valid),
    .buf_wr_ready_i   (mp_buf_wr_ready),
    .buf_wr_htid_o    (mp_buf_wr_htid),
    .buf_wr_data_o    (mp_buf_wr_data),
    .buf_rd_valid_o   (mp_buf_rd_valid),
    .buf_rd_ready_i   (mp_buf_rd_ready),
    .buf_rd_htid_o    (mp_buf_rd_htid),
    .buf_rd_data_i    (buf_rd_data),
    .awvalid_o        (awvalid),
    .awready_i        (awready),
    .awid_o           (awid),
    .awaddr_o         (awaddr),
    .awlen_o          (awlen),
    .awsize_o         (awsize),
    .awburst_o        (awburst),
    .wvalid_o         (wvalid),
    .wready_i         (wready),
    .wdata_o          (wdata),
    .wstrb_o          (wstrb),
    .wlast_o          (wlast),
    .bvalid_i         (bvalid),
    .bready_o         (bready),
    .bid_i            (bid),
    .bresp_i          (bresp),
    .arvalid_o        (arvalid),
    .arready_i        (arready),
    .arid_o           (arid),
    .araddr_o         (araddr),
    .arlen_o          (arlen),
    .arsize_o         (arsize),
    .arburst_o        (arburst),
    .rvalid_i         (rvalid),
    .rready_o         (rready),
    .rid_i            (rid),
    .rdata_i          (rdata),
    .rresp_i          (rresp),
    .rlast_i          (rlast),
    .err_valid_o      (mp_err_valid),
    .err_o            (mp_err),
    .read_err_valid_o (mp_read_err_valid),
    .read_err_o       (mp_read_err)
  );

  rb_mesh_in u_mesh_in (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .open_i         (link_open),
    .rsp_valid_i    (rsp_in_valid),
    .rsp_flit_i     (rsp_in_flit),
    .rsp_lcrd_o     (rsp_in_lcrd),
    .dat_valid_i    (dat_in_valid),
    .dat_flit_i     (dat_in_flit),
    .dat_lcrd_o     (dat_in_lcrd),
    .rsp_ev_valid_o (rsp_ev_valid),
    .rsp_ev_o       (rsp_ev),
    .dat_hdr_valid_o(mi_dat_hdr_valid),
    .dat_hdr_o      (mi_dat_hdr),
    .dat_accept_i   (mi_dat_hdr_valid && !mi_refuse),
    .dat_ev_valid_o (dat_ev_valid),
    .dat_ev_o       (dat_ev),
    .buf_wr_valid_o (mi_buf_wr_valid),
    .buf_wr_accept_o(mi_buf_wr_accept),
    .buf_wr_htid_o  (mi_buf_wr_htid),
    .buf_wr_data_o  (mi_buf_wr_data),
    .slot_wr_valid_o(),
    .err_valid_o    (mi_err_valid),
    .err_o          (mi_err),
    .unexp_valid_o  (mi_unexp_valid),
    .unexp_o        (mi_unexp)
  );

  rb_data_buffer u_data_buffer (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .dat_wr_valid_i (mi_buf_wr_valid),
    .dat_wr_accept_i(mi_buf_wr_accept),
    .dat_wr_htid_i  (mi_buf_wr_htid),
    .dat_wr_data_i  (mi_buf_wr_data),
    .mem_wr_valid_i (mp_buf_wr_valid),
    .mem_wr_ready_o (mp_buf_wr_ready),
    .mem_wr_htid_i  (mp_buf_wr_htid),
    .mem_wr_data_i  (mp_buf_wr_data),
    .io_wr_valid_i  (io_wr_valid),
    .io_wr_ready_o  (io_wr_ready),
    .io_wr_htid_i   (io_wr_htid),
    .io_wr_strb_i   (io_wr_strb),
    .io_wr_data_i   (io_wr_data),
    .atm_wr_valid_i (atm_wr_valid),
    .atm_wr_ready_o (atm_wr_ready),
    .atm_wr_htid_i  (atm_wr_htid),
    .atm_wr_strb_i  (atm_wr_strb),
    .atm_wr_data_i  (atm_wr_data),
    .egr_rd_valid_i (eg_buf_rd_valid),
    .egr_rd_ready_o (),
    .egr_rd_htid_i  (eg_buf_rd_htid),
    .mem_rd_valid_i (mp_buf_rd_valid),
    .mem_rd_ready_o (mp_buf_rd_ready),
    .mem_rd_htid_i  (mp_buf_rd_htid),
    .io_rd_valid_i  (1'b0),
    .io_rd_ready_o  (),
    .io_rd_htid_i   ('0),
    .atm_rd_valid_i (1'b0),
    .atm_rd_ready_o (),
    .atm_rd_htid_i  ('0),
    .rd_data_o      (buf_rd_data)
  );

  rb_egress u_egress (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .snp_req_valid_i (snp_req_valid),
    .snp_req_ready_o (snp_req_ready),
    .snp_req_i       (snp_req),
    .trk_rsp_valid_i (trk_rsp_valid),
    .trk_rsp_ready_o (trk_rsp_ready),
    .trk_rsp_i       (trk_rsp),
    .ing_rsp_valid_i (ing_rsp_valid),
    .ing_rsp_ready_o (ing_rsp_ready),
    .ing_rsp_i       (ing_rsp),
    .trk_dat_valid_i (trk_dat_valid),
    .trk_dat_ready_o (trk_dat_ready),
    .trk_dat_i       (trk_dat),
    .dat_sent_valid_o(dat_sent_valid),
    .dat_sent_htid_o (dat_sent_htid),
    .buf_rd_valid_o  (eg_buf_rd_valid),
    .buf_rd_htid_o   (eg_buf_rd_htid),
    .buf_rd_data_i   (buf_rd_data),
    .snp_valid_o     (snp_out_valid),
    .snp_flit_o      (snp_out_flit),
    .snp_lcrd_i      (snp_out_lcrd),
    .rsp_valid_o     (rsp_out_valid),
    .rsp_flit_o      (rsp_out_flit),
    .rsp_lcrd_i      (rsp_out_lcrd),
    .dat_valid_o     (dat_out_valid),
    .dat_flit_o      (dat_out_flit),
    .dat_lcrd_i      (dat_out_lcrd),
    .err_valid_o     (eg_err_valid),
    .err_o           (eg_err)
  );


  // CONTROLS
  int unsigned ready_pct = 70;  // AXI ready probability
  int unsigned min_latency = 1;
  int unsigned max_latency = 30;
  bit          hold_writes = 1'b0;  // AW and W held off
  int unsigned read_error_pct = 0;
  int unsigned write_error_pct = 0;
  longint      r_release = 0;  // no R or B is offered before these cycles
  longint      b_release = 0;
  bit          steady = 1'b0;  // R and B offered once released, without random gaps
  int          errors = 0;

  // AXI MEMORY MODEL
  logic [LINE_W-1:0] requested_line[HTIDS];
  logic [LINE_BITS-1:0] memory[logic [AXI_ADDR_W-1:0]];

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    longint                due;
  } read_job_t;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
  } aw_job_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_beat_t;

  read_job_t reads[$];
  int        max_outstanding = 0;
  w_beat_t   w_beats[$];
  aw_job_t   aws[$];
  logic [MEM_ID_W-1:0] b_ids[$];
  logic [1:0] b_resps[$];
  longint cycle = 0;

  function automatic logic [LINE_BITS-1:0] mem_read(logic [AXI_ADDR_W-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return {8{addr, 16'hbeef}};
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    arready <= ($urandom_range(99) < ready_pct);
    awready <= !hold_writes && ($urandom_range(99) < ready_pct);
    wready  <= !hold_writes && ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      reads.delete();
      aws.delete();
      w_beats.delete();
      b_ids.delete();
    end else begin
      if (arvalid && arready) begin
        if (arlen != 0 || arsize != 3'd6 || arburst != 2'b01) begin
          $error("bad AR attributes");
          errors++;
        end
        if (araddr[SLICE_LSB+:SLICE_W] != slice_id || araddr[OFFSET_W-1:0] != 0) begin
          $error("AR address %h outside this slice or not line aligned", araddr);
          errors++;
        end
        if (araddr != pa_of(requested_line[arid], slice_id)) begin
          $error("AR for HTID %0d carries %h, requested line %h", arid, araddr,
                 requested_line[arid]);
          errors++;
        end
        reads.push_back('{arid, araddr, cycle + $urandom_range(max_latency, min_latency)});
        if (reads.size() + int'(rvalid) > MEM_READS) begin
          $error("%0d reads outstanding, over the limit of %0d", reads.size() + int'(rvalid),
                 MEM_READS);
          errors++;
        end
        if (reads.size() > max_outstanding) max_outstanding = reads.size();
      end
      if (awvalid && awready) aws.push_back('{awid, awaddr});
      if (wvalid && wready) begin
        if (!wlast) begin
          $error("WLAST missing");
          errors++;
        end
        w_beats.push_back('{wdata, wstrb});
      end
      // AXI lets W run ahead of its AW, so beats pair up in order
      while (aws.size() != 0 && w_beats.size() != 0) begin
        automatic aw_job_t job = aws.pop_front();
        automatic w_beat_t beat = w_beats.pop_front();
        automatic logic [LINE_BITS-1:0] line = mem_read(job.addr);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (beat.strb[b]) line[b*8+:8] = beat.data[b*8+:8];
        end
        memory[job.addr] = line;
        b_ids.push_back(job.id);
        b_resps.push_back(($urandom_range(99) < write_error_pct) ? 2'b10 : 2'b00);
      end

      // R: any ready job, in any order
      if (rvalid && rready) rvalid <= 1'b0;
      if (!rvalid || rready) begin
        automatic int pick = -1;
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= cycle && cycle >= r_release && pick < 0
              && (steady || $urandom_range(3) != 0)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          rvalid <= 1'b1;
          rid    <= reads[pick].id;
          rdata  <= mem_read(reads[pick].addr);
          rresp  <= ($urandom_range(99) < read_error_pct) ? 2'b10 : 2'b00;
          rlast  <= 1'b1;
          reads.delete(pick);
        end
      end

      // B in write order
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_ids.size() != 0 && cycle >= b_release
          && (steady || $urandom_range(1))) begin
        bvalid <= 1'b1;
        bid    <= b_ids.pop_front();
        bresp  <= b_resps.pop_front();
      end
    end
  end

  // MESH DAT OUT CREDITS
  int dat_out_owed = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      dat_out_lcrd <= 1'b0;
      dat_out_owed = LINK_CREDITS;
    end else begin
      automatic bit give = (dat_out_owed > 0) && ($urandom_range(99) < ready_pct);
      if (dat_out_valid) dat_out_owed++;
      dat_out_lcrd <= give;
      if (give) dat_out_owed--;
    end
  end

  // MESH SNP AND RSP OUT
  // The receiver holds LINK_CREDITS buffers and frees them at random.
  bit extra_snp_credit = 1'b0;
  int snp_out_held = 0;
  int rsp_out_held = 0;
  int snp_out_owed = 0;
  int rsp_out_owed = 0;
  rb_snp_flit_t snp_seen[$];
  rb_rsp_flit_t rsp_seen[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      snp_out_lcrd <= 1'b0;
      rsp_out_lcrd <= 1'b0;
      snp_out_owed = LINK_CREDITS;
      rsp_out_owed = LINK_CREDITS;
      snp_out_held = 0;
      rsp_out_held = 0;
    end else begin
      automatic bit give_snp;
      automatic bit give_rsp;
      if (snp_out_valid) begin
        snp_seen.push_back(snp_out_flit);
        snp_out_held++;
      end
      if (rsp_out_valid) begin
        rsp_seen.push_back(rsp_out_flit);
        rsp_out_held++;
      end
      if (snp_out_held > LINK_CREDITS || rsp_out_held > LINK_CREDITS) begin
        $error("egress sent more flits than the receiver has buffers");
        errors++;
      end
      if (snp_out_held > 0 && $urandom_range(99) < ready_pct) begin
        snp_out_held--;
        snp_out_owed++;
      end
      if (rsp_out_held > 0 && $urandom_range(99) < ready_pct) begin
        rsp_out_held--;
        rsp_out_owed++;
      end
      give_snp = snp_out_owed > 0 || extra_snp_credit;
      if (extra_snp_credit && snp_out_owed == 0) extra_snp_credit = 1'b0;
      give_rsp = rsp_out_owed > 0;
      snp_out_lcrd <= give_snp;
      rsp_out_lcrd <= give_rsp;
      if (give_snp && snp_out_owed > 0) snp_out_owed--;
      if (give_rsp) rsp_out_owed--;
    end
  end

  // MESH RSP IN
  int rsp_in_credits = 0;
  rb_rsp_flit_t rsp_ev_seen[$];
  always @(posedge clk) begin
    if (!rst_n) rsp_in_credits = 0;
    else if (rsp_in_lcrd) rsp_in_credits++;
    if (rsp_ev_valid) rsp_ev_seen.push_back(rsp_ev);
  end

  // MESH DAT IN CREDITS
  int dat_in_credits = 0;
  always @(posedge clk) begin
    if (!rst_n) dat_in_credits = 0;
    else if (dat_in_lcrd) dat_in_credits++;
  end

  // TRACKER SIDE DRIVERS
  int merges_checked = 0;
  bit link_errors_expected = 1'b0;
  semaphore read_port = new(1);
  semaphore write_port = new(1);
  semaphore dat_in_port = new(1);
  semaphore dat_out_port = new(1);
  logic [LINE_BITS-1:0] expect_line[HTIDS];
  bit done_seen[HTIDS];
  bit taken_seen[HTIDS];
  bit sent_seen[HTIDS];
  bit err_seen[HTIDS];
  int read_errors_logged = 0;
  rb_err_t unexpected_log[$];
  int write_errors_logged = 0;
  rb_err_t memory_errors[$];
  longint r_taken_cycle = 0;
  longint b_taken_cycle = 0;

  always @(posedge clk) begin
    if (mrd_done_valid) begin
      done_seen[mrd_done_htid] = 1'b1;
      err_seen[mrd_done_htid]  = mrd_done_err;
    end
    if (mwr_taken_valid) taken_seen[mwr_taken_htid] = 1'b1;
    if (dat_sent_valid) sent_seen[dat_sent_htid] = 1'b1;
    if (mp_read_err_valid && mp_read_err.code == ERR_MEM_READ) read_errors_logged++;
    if (mp_err_valid && mp_err.code == ERR_MEM_WRITE) write_errors_logged++;
    if (mp_err_valid) memory_errors.push_back(mp_err);
    if (mp_read_err_valid) memory_errors.push_back(mp_read_err);
    if (rvalid && rready) r_taken_cycle = cycle;
    if (bvalid && bready) b_taken_cycle = cycle;
    if ((mi_err_valid || eg_err_valid) && !link_errors_expected) begin
      $error("unexpected link error %p %p", mi_err, eg_err);
      errors++;
    end
    if (mi_unexp_valid) unexpected_log.push_back(mi_unexp);
  end

  logic [LINE_BITS-1:0] last_dat_out;
  rb_dat_hdr_t          last_dat_hdr;
  bit                   dat_out_seen;
  always @(posedge clk) begin
    if (dat_out_valid) begin
      last_dat_out = dat_out_flit.data;
      last_dat_hdr = dat_out_flit.hdr;
      dat_out_seen = 1'b1;
    end
  end

  task automatic memory_read(input logic [HTID_W-1:0] htid, input logic [LINE_W-1:0] line,
                             output bit poisoned);
    done_seen[htid] = 1'b0;
    read_port.get(1);
    @(negedge clk);
    mrd_valid   = 1'b1;
    mrd         = '{htid: htid, line: line};
    requested_line[htid] = line;
    while (!mrd_ready) @(negedge clk);
    @(negedge clk);
    mrd_valid = 1'b0;
    read_port.put(1);
    while (!done_seen[htid]) @(posedge clk);
    poisoned = err_seen[htid];
  endtask

  task automatic send_dat_out(input logic [HTID_W-1:0] htid, output logic [LINE_BITS-1:0] data);
    dat_out_port.get(1);
    sent_seen[htid] = 1'b0;
    dat_out_seen    = 1'b0;
    @(negedge clk);
    trk_dat_valid = 1'b1;
    trk_dat       = '{opcode: DAT_COMP_DATA, agent: '0, htid: htid, txn_id: '0, state: ST_E,
                      dirty: 1'b0, poison: 1'b0};
    while (!trk_dat_ready) @(negedge clk);
    @(negedge clk);
    trk_dat_valid = 1'b0;
    while (!dat_out_seen) @(posedge clk);
    data = last_dat_out;
    if (last_dat_hdr.htid != htid) begin
      $error("DAT out carries HTID %0d, expected %0d", last_dat_hdr.htid, htid);
      errors++;
    end
    dat_out_port.put(1);
  endtask

  task automatic fill_from_mesh(input logic [HTID_W-1:0] htid, input logic [LINE_BITS-1:0] data);
    dat_in_port.get(1);
    while (dat_in_credits == 0) @(posedge clk);
    @(negedge clk);
    dat_in_credits--;
    dat_in_valid = 1'b1;
    dat_in_flit  = '{hdr: '{opcode: DAT_COPY_BACK, agent: '0, htid: htid, txn_id: '0,
                            state: ST_I, dirty: 1'b1, poison: 1'b0}, data: data};
    @(negedge clk);
    dat_in_valid = 1'b0;
    dat_in_port.put(1);
    repeat (3) @(posedge clk);
  endtask

  task automatic memory_write(input logic [HTID_W-1:0] htid, input logic [LINE_W-1:0] line);
    taken_seen[htid] = 1'b0;
    write_port.get(1);
    @(negedge clk);
    mwr_valid = 1'b1;
    mwr       = '{htid: htid, line: line, strb: '1};
    while (!mwr_ready) @(negedge clk);
    @(negedge clk);
    mwr_valid = 1'b0;
    write_port.put(1);
    while (!taken_seen[htid]) @(posedge clk);
  endtask

  // A line read from memory, then an I/O write or an atomic result on top under its byte mask.
  task automatic partial_merge(input logic [HTID_W-1:0] htid, input logic [LINE_W-1:0] line,
                               input logic [LINE_BITS-1:0] memory_data);
    logic [LINE_BITS-1:0] io_data;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BITS-1:0] seen;
    bit poisoned;
    io_data = random_line();
    strb = {$urandom(), $urandom()};
    for (int b = 0; b < LINE_BYTES; b++) begin
      expected[b*8+:8] = strb[b] ? io_data[b*8+:8] : memory_data[b*8+:8];
    end
    memory_read(htid, line, poisoned);
    read_port.get(1);
    @(negedge clk);
    if ($urandom_range(1)) begin
      atm_wr_valid = 1'b1;
      atm_wr_htid  = htid;
      atm_wr_strb  = strb;
      atm_wr_data  = io_data;
      while (!atm_wr_ready) @(negedge clk);
      @(negedge clk);
      atm_wr_valid = 1'b0;
    end else begin
      io_wr_valid = 1'b1;
      io_wr_htid  = htid;
      io_wr_strb  = strb;
      io_wr_data  = io_data;
      while (!io_wr_ready) @(negedge clk);
      @(negedge clk);
      io_wr_valid = 1'b0;
    end
    read_port.put(1);
    repeat (2) @(negedge clk);
    send_dat_out(htid, seen);
    if (seen !== expected) begin
      $error("merged line wrong: %h expected %h", seen[127:0], expected[127:0]);
      errors++;
    end
    merges_checked++;
  endtask

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // Golden copy of each line as the slice should see it once its writes were taken.
  logic [LINE_BITS-1:0] golden[LINES];
  logic [LINE_W-1:0]    line_addr[LINES];
  bit                   line_busy[LINES];

  int reads_checked = 0;
  int writes_done = 0;

  task automatic line_job(input int worker, input int line_index);
    logic [HTID_W-1:0] htid = HTID_W'(worker);
    logic [LINE_BITS-1:0] data;
    bit poisoned;
    if ($urandom_range(7) == 0) begin
      partial_merge(htid, line_addr[line_index], golden[line_index]);
    end else if ($urandom_range(1)) begin
      memory_read(htid, line_addr[line_index], poisoned);
      send_dat_out(htid, data);
      if (!poisoned && data !== golden[line_index]) begin
        $error("read of line %0d returned stale or wrong data: %h expected %h", line_index,
               data[63:0], golden[line_index][63:0]);
        errors++;
      end
      reads_checked++;
    end else begin
      data = random_line();
      fill_from_mesh(htid, data);
      memory_write(htid, line_addr[line_index]);
      golden[line_index] = data;
      writes_done++;
    end
  endtask

  task automatic worker(input int id, input int jobs);
    for (int j = 0; j < jobs; j++) begin
      int line_index;
      do begin
        line_index = $urandom_range(LINES - 1);
        if (line_busy[line_index]) @(posedge clk);
      end while (line_busy[line_index]);
      line_busy[line_index] = 1'b1;
      line_job(id, line_index);
      line_busy[line_index] = 1'b0;
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  // TESTS
  task automatic reset_dut();
    rst_n         = 1'b0;
    mrd_valid     = 1'b0;
    mwr_valid     = 1'b0;
    trk_dat_valid = 1'b0;
    dat_in_valid  = 1'b0;
    io_wr_valid   = 1'b0;
    atm_wr_valid  = 1'b0;
    snp_req_valid = 1'b0;
    trk_rsp_valid = 1'b0;
    ing_rsp_valid = 1'b0;
    rsp_in_valid  = 1'b0;
    mi_refuse     = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (LINK_CREDITS + 2) @(posedge clk);
  endtask

  // Random reads and writes from many HTIDs on few lines.
  task automatic test_random();
    for (int l = 0; l < LINES; l++) begin
      line_addr[l] = LINE_W'($urandom()) ^ LINE_W'(l);
      golden[l]    = {8{pa_of(line_addr[l], slice_id), 16'hbeef}};
      line_busy[l] = 1'b0;
    end
    for (int w = 0; w < 16; w++) begin
      automatic int id = w * 9;
      fork
        worker(id, 60);
      join_none
    end
    wait fork;
  endtask

  // A write then a read of its line, with AW and W held off.
  task automatic test_write_then_read_held();
    logic [LINE_BITS-1:0] data = random_line();
    logic [LINE_BITS-1:0] seen;
    logic [LINE_W-1:0] line = LINE_W'(38'h12_3456_789a);
    bit poisoned;
    hold_writes = 1'b1;
    fill_from_mesh(8'd3, data);
    memory_write(8'd3, line);
    fork
      memory_read(8'd4, line, poisoned);
      begin
        repeat (200) @(posedge clk);
        if (done_seen[4]) begin
          $error("read finished while the older write was still held");
          errors++;
        end
        hold_writes = 1'b0;
      end
    join
    send_dat_out(8'd4, seen);
    if (seen !== data) begin
      $error("read after held write returned old data");
      errors++;
    end
  endtask

  // Error responses: reads come back poisoned, writes are logged.
  task automatic test_errors();
    bit poisoned;
    logic [LINE_BITS-1:0] data;
    int before_reads = read_errors_logged;
    int before_writes = write_errors_logged;
    read_error_pct  = 100;
    write_error_pct = 100;
    memory_read(8'd7, LINE_W'(38'h0abc), poisoned);
    if (!poisoned) begin
      $error("read error not reported to the tracker");
      errors++;
    end
    fill_from_mesh(8'd8, random_line());
    memory_write(8'd8, LINE_W'(38'h0abd));
    repeat (100) @(posedge clk);
    read_error_pct  = 0;
    write_error_pct = 0;
    if (read_errors_logged == before_reads || write_errors_logged == before_writes) begin
      $error("memory errors not logged");
      errors++;
    end
    memory_read(8'd9, LINE_W'(38'h0abe), poisoned);
    send_dat_out(8'd9, data);
    if (poisoned) begin
      $error("clean read reported poisoned");
      errors++;
    end
  endtask

  // A failed read and a failed write of another line, with R taken offset cycles
  // after B (before it when negative). Each must be logged once.
  task automatic error_pair(input int offset);
    logic [HTID_W-1:0] writer = 8'd20;
    logic [HTID_W-1:0] reader = 8'd21;
    logic [LINE_W-1:0] write_line = LINE_W'(38'h2_0000_0c40);
    logic [LINE_W-1:0] read_line = LINE_W'(38'h2_0000_0c41);
    rb_err_t expected_read;
    rb_err_t expected_write;
    longint start;
    bit poisoned;
    int reads_seen = 0;
    int writes_seen = 0;
    expected_read = '{code: ERR_MEM_READ, info: 28'(reader)};
    expected_write = '{code: ERR_MEM_WRITE, info: 28'(writer)};

    // hold both answers until the memory has both accesses
    steady = 1'b1;
    read_error_pct = 100;
    write_error_pct = 100;
    r_release = cycle + 100000;
    b_release = cycle + 100000;
    fill_from_mesh(writer, random_line());
    memory_write(writer, write_line);
    fork
      memory_read(reader, read_line, poisoned);
      begin
        while (b_ids.size() == 0 || reads.size() == 0) @(posedge clk);
        repeat (max_latency + 2) @(posedge clk);
        memory_errors.delete();
        @(negedge clk);
        start = cycle + 4;
        r_release = start + (offset > 0 ? offset : 0);
        b_release = start + (offset < 0 ? -offset : 0);
      end
    join
    repeat (30) @(posedge clk);
    r_release = 0;
    b_release = 0;
    steady = 1'b0;
    read_error_pct = 0;
    write_error_pct = 0;

    if (r_taken_cycle - b_taken_cycle != longint'(offset)) begin
      $error("error pair at offset %0d: R taken in cycle %0d, B in cycle %0d", offset,
             r_taken_cycle, b_taken_cycle);
      errors++;
    end
    if (!poisoned) begin
      $error("error pair at offset %0d: read not reported poisoned", offset);
      errors++;
    end
    foreach (memory_errors[i]) begin
      if (memory_errors[i] == expected_read) reads_seen++;
      else if (memory_errors[i] == expected_write) writes_seen++;
      else begin
        $error("error pair at offset %0d: stray error %p", offset, memory_errors[i]);
        errors++;
      end
    end
    if (reads_seen != 1 || writes_seen != 1) begin
      $error("error pair at offset %0d: read error logged %0d times, write error %0d times",
             offset, reads_seen, writes_seen);
      errors++;
    end
  endtask

  task automatic test_error_pairs();
    for (int offset = -4; offset <= 4; offset++) error_pair(offset);
  endtask

  // A DAT flit that nothing takes, or whose HTID is out of range, is logged and writes nothing.
  function automatic rb_err_t unexpected_dat(logic [HTID_W-1:0] htid);
    rb_err_t e;
    e.code = ERR_UNEXPECTED;
    e.info = {7'd0, 1'b0, 1'b1, 3'(DAT_COPY_BACK), 8'd0, 8'(htid)};
    return e;
  endfunction

  task automatic test_refused_dat();
    logic [LINE_BITS-1:0] kept = random_line();
    logic [LINE_BITS-1:0] seen;
    int events = 0;
    unexpected_log.delete();
    fill_from_mesh(8'd12, kept);
    mi_refuse = 1'b1;
    fork
      begin
        fill_from_mesh(8'd12, random_line());
        mi_refuse = 1'b0;
        fill_from_mesh(HTID_W'(HTIDS), random_line());
      end
      repeat (40) begin
        @(posedge clk);
        if (dat_ev_valid) events++;
      end
    join
    send_dat_out(8'd12, seen);
    if (seen !== kept) begin
      $error("a refused DAT flit overwrote its line");
      errors++;
    end
    if (events != 0) begin
      $error("%0d events from refused DAT flits", events);
      errors++;
    end
    if (unexpected_log.size() != 2 || unexpected_log[0] != unexpected_dat(8'd12)
        || unexpected_log[1] != unexpected_dat(HTID_W'(HTIDS))) begin
      $error("refused DAT flits logged %p", unexpected_log);
      errors++;
    end
    unexpected_log.delete();
  endtask

  // More reads than the port may have outstanding, against a slow memory.
  task automatic test_read_limit();
    bit poisoned[HTIDS];
    min_latency = 600;
    max_latency = 620;
    ready_pct = 100;
    max_outstanding = 0;
    for (int h = 0; h < HTIDS; h++) begin
      automatic int htid = h;
      fork
        memory_read(HTID_W'(htid), LINE_W'(38'h100000 + htid), poisoned[htid]);
      join_none
    end
    wait fork;
    if (max_outstanding != MEM_READS) begin
      $error("reads outstanding peaked at %0d, the port allows %0d", max_outstanding, MEM_READS);
      errors++;
    end
    min_latency = 1;
    max_latency = 30;
  endtask

  function automatic rb_rsp_flit_t random_rsp(int tag);
    rb_rsp_flit_t flit;
    flit.opcode = rb_rsp_op_e'($urandom_range(4));
    flit.agent  = AGENT_W'($urandom());
    flit.htid   = HTID_W'(tag);
    flit.txn_id = TXN_W'(tag >> HTID_W);
    flit.state  = ST_S;
    flit.fwd_failed = 1'b0;
    flit.err = 1'b0;
    flit.shared_credit = 1'b0;
    flit.count = COUNT_W'($urandom());
    return flit;
  endfunction

  // Two RSP sources and the SNP source under credit backpressure, and RSP in.
  task automatic test_egress_channels();
    rb_rsp_flit_t trk_sent[$];
    rb_rsp_flit_t ing_sent[$];
    rb_snp_flit_t snp_sent[$];
    rb_rsp_flit_t rsp_in_sent[$];
    int trk_count = 0;
    int ing_count = 0;
    snp_seen.delete();
    rsp_seen.delete();
    rsp_ev_seen.delete();
    ready_pct = 30;
    fork
      for (int i = 0; i < 300; i++) begin
        @(negedge clk);
        trk_rsp_valid = 1'b1;
        trk_rsp = random_rsp(i);
        trk_sent.push_back(trk_rsp);
        do @(posedge clk); while (!trk_rsp_ready);
        @(negedge clk);
        trk_rsp_valid = 1'b0;
      end
      begin
        @(negedge clk);
        for (int i = 0; i < 300; i++) begin
          ing_rsp_valid = 1'b1;
          ing_rsp = random_rsp(i + 1000);
          ing_sent.push_back(ing_rsp);
          do @(posedge clk); while (!ing_rsp_ready);
          @(negedge clk);
          if ($urandom_range(3) == 0) begin
            ing_rsp_valid = 1'b0;
            @(negedge clk);
          end
        end
        ing_rsp_valid = 1'b0;
      end
      for (int i = 0; i < 200; i++) begin
        @(negedge clk);
        snp_req_valid = 1'b1;
        snp_req = '{opcode: SNP_UNIQUE, tgt: AGENT_W'(i), htid: HTID_W'(i),
                    addr: (PA_W - OFFSET_W)'(i * 3), fwd_agent: '0, fwd_txn_id: TXN_W'(i)};
        snp_sent.push_back(snp_req);
        do @(posedge clk); while (!snp_req_ready);
        @(negedge clk);
        snp_req_valid = 1'b0;
      end
      for (int i = 0; i < 300; i++) begin
        while (rsp_in_credits == 0) @(posedge clk);
        @(negedge clk);
        rsp_in_credits--;
        rsp_in_valid = 1'b1;
        rsp_in_flit = random_rsp(i + 2000);
        rsp_in_sent.push_back(rsp_in_flit);
        @(negedge clk);
        rsp_in_valid = 1'b0;
      end
    join
    ing_rsp_valid = 1'b0;
    repeat (400) @(posedge clk);

    // every flit once, each source in its own order
    foreach (rsp_seen[i]) begin
      if (trk_count < trk_sent.size() && rsp_seen[i] == trk_sent[trk_count]) trk_count++;
      else if (ing_count < ing_sent.size() && rsp_seen[i] == ing_sent[ing_count]) ing_count++;
      else begin
        $error("RSP out flit %0d is not the next flit of either source", i);
        errors++;
        break;
      end
    end
    if (trk_count != 300 || ing_count != 300 || rsp_seen.size() != 600) begin
      $error("RSP out delivered %0d and %0d of 300 each", trk_count, ing_count);
      errors++;
    end
    if (snp_seen != snp_sent) begin
      $error("SNP out lost, duplicated or reordered flits (%0d of %0d)", snp_seen.size(),
             snp_sent.size());
      errors++;
    end
    if (rsp_ev_seen != rsp_in_sent) begin
      $error("RSP in lost, duplicated or reordered flits (%0d of %0d)", rsp_ev_seen.size(),
             rsp_in_sent.size());
      errors++;
    end
    ready_pct = 70;
  endtask

  // The stash fields sit in bits of existing fields, so the offers, forwards
  // to a target and StashDone must leave unchanged, and SnpResps that accept
  // or decline must arrive unchanged.
  task automatic test_stash_flits();
    localparam int FLITS = 60;
    rb_rsp_flit_t                         rsp_sent   [$];
    rb_snp_flit_t                         snp_sent   [$];
    rb_rsp_flit_t                         rsp_in_sent[$];
    rb_rsp_flit_t                         probe;
    logic         [$bits(rb_rsp_flit_t)-1:0] probe_bits;
    snp_seen.delete();
    rsp_seen.delete();
    rsp_ev_seen.delete();

    // stash_accept is RSP bit 4, shared with shared_credit
    probe = '0;
    probe.shared_credit = 1'b1;
    probe_bits = probe;
    if (!rsp_stash_accept(probe) || probe_bits != ($bits(rb_rsp_flit_t))'(16)) begin
      $error("stash_accept is not RSP bit 4 (flit %h)", probe_bits);
      errors++;
    end

    ready_pct = 30;
    fork
      for (int i = 0; i < FLITS; i++) begin
        rb_rsp_flit_t flit;
        @(negedge clk);
        flit = '0;
        flit.opcode = RSP_STASH_DONE;
        flit.agent = AGENT_W'(i);
        flit.htid = HTID_W'(TRACKERS - 1 - i % TRACKERS);
        flit.txn_id = TXN_W'(255 - i);
        trk_rsp_valid = 1'b1;
        trk_rsp = flit;
        rsp_sent.push_back(flit);
        do @(posedge clk); while (!trk_rsp_ready);
        @(negedge clk);
        trk_rsp_valid = 1'b0;
      end
      for (int i = 0; i < FLITS; i++) begin
        rb_snp_flit_t flit;
        @(negedge clk);
        flit = '0;
        flit.htid = HTID_W'(i);
        flit.addr = (PA_W - OFFSET_W)'({$urandom(), $urandom()});
        case (i % 3)
          0: begin
            flit.opcode = SNP_STASH_SHARED;
            flit.tgt = AGENT_W'(AGENTS - 1 - i);
          end
          1: begin
            flit.opcode = SNP_STASH_UNIQUE;
            flit.tgt = AGENT_W'(i);
          end
          default: begin
            // forward from a holder to T under T's own txn_id
            flit.opcode = SNP_SHARED_FWD;
            flit.tgt = AGENT_W'(i);
            flit.fwd_agent = AGENT_W'(AGENTS - 1 - i);
            flit.fwd_txn_id = TXN_W'(3 * i + 1);
          end
        endcase
        snp_req_valid = 1'b1;
        snp_req = flit;
        snp_sent.push_back(flit);
        do @(posedge clk); while (!snp_req_ready);
        @(negedge clk);
        snp_req_valid = 1'b0;
      end
      for (int i = 0; i < FLITS; i++) begin
        rb_rsp_flit_t flit;
        while (rsp_in_credits == 0) @(posedge clk);
        @(negedge clk);
        rsp_in_credits--;
        flit = '0;
        flit.opcode = RSP_SNP_RESP;
        flit.agent = AGENT_W'(i);
        flit.htid = HTID_W'(i);
        flit.state = ST_I;
        flit.shared_credit = i[0];
        flit.txn_id = i[0] ? TXN_W'(5 * i + 2) : '0;
        rsp_in_valid = 1'b1;
        rsp_in_flit = flit;
        rsp_in_sent.push_back(flit);
        @(negedge clk);
        rsp_in_valid = 1'b0;
      end
    join
    repeat (200) @(posedge clk);

    if (rsp_seen != rsp_sent) begin
      $error("StashDone flits changed, lost or reordered (%0d of %0d)", rsp_seen.size(),
             rsp_sent.size());
      errors++;
    end
    if (snp_seen != snp_sent) begin
      $error("offers or forwards to T changed, lost or reordered (%0d of %0d)", snp_seen.size(),
             snp_sent.size());
      errors++;
    end
    if (rsp_ev_seen != rsp_in_sent) begin
      $error("SnpResps to offers changed, lost or reordered (%0d of %0d)", rsp_ev_seen.size(),
             rsp_in_sent.size());
      errors++;
    end
    foreach (rsp_ev_seen[i]) begin
      if (rsp_stash_accept(rsp_ev_seen[i]) != i[0] ||
          rsp_ev_seen[i].txn_id != (i[0] ? TXN_W'(5 * i + 2) : '0)) begin
        $error("SnpResp %0d reads accept %0b txn_id %0d", i, rsp_stash_accept(rsp_ev_seen[i]),
               rsp_ev_seen[i].txn_id);
        errors++;
        break;
      end
    end
    ready_pct = 70;
  endtask

  // A seventeenth SNP credit is refused and logged with the SNP channel bit.
  task automatic test_outbound_overflow();
    int logged = 0;
    repeat (40) @(posedge clk);
    extra_snp_credit = 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (eg_err_valid && eg_err.code == ERR_LINK_CREDIT && eg_err.info == 28'h8) logged++;
    end
    extra_snp_credit = 1'b0;
    if (logged != 1) begin
      $error("extra SNP credit logged %0d times, expected once", logged);
      errors++;
    end
  endtask

  // Before the link opens the sender holds no credit, so a flit is dropped and logged.
  task automatic test_link_closed();
    int logged = 0;
    int events = 0;
    int returned = 0;
    rst_n = 1'b0;
    link_open = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    fork
      begin
        @(negedge clk);
        dat_in_valid = 1'b1;
        dat_in_flit  = '{hdr: '{opcode: DAT_COPY_BACK, agent: '0, htid: HTID_W'(5), txn_id: '0,
                                state: ST_I, dirty: 1'b1, poison: 1'b0}, data: '0};
        @(negedge clk);
        dat_in_valid = 1'b0;
      end
      repeat (12) begin
        @(posedge clk);
        if (mi_err_valid && mi_err.code == ERR_LINK_CREDIT) logged++;
        if (dat_ev_valid) events++;
        if (dat_in_lcrd || rsp_in_lcrd) returned++;
      end
    join
    link_open = 1'b1;
    repeat (LINK_CREDITS + 4) begin
      @(posedge clk);
      if (dat_in_lcrd) returned++;
    end
    if (logged != 1 || events != 0 || returned != LINK_CREDITS) begin
      $error("closed link: %0d logged, %0d taken, %0d credits; expected 1, 0 and %0d", logged,
             events, returned, LINK_CREDITS);
      errors++;
    end
    dat_in_credits = LINK_CREDITS;
  endtask

  initial begin
    fork
      begin
        reset_dut();
        test_random();
        ready_pct = 20;
        test_random();
        ready_pct = 90;
        test_write_then_read_held();
        test_errors();
        test_error_pairs();
        test_refused_dat();
        test_read_limit();
        test_egress_channels();
        test_stash_flits();
        reset_dut();
        link_errors_expected = 1'b1;
        test_outbound_overflow();
        test_link_closed();
        reset_dut();
        link_errors_expected = 1'b0;
        test_random();
      end
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $fatal(1, "FAIL: mem_side cycle watchdog");
      end
    join_any
    if (unexpected_log.size() != 0) begin
      $error("DAT flits refused outside the refusal test: %p", unexpected_log);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: mem_side with %0d errors", errors);
    if (reads_checked < 1000 || writes_done < 1000 || merges_checked < 100) begin
      $fatal(1, "FAIL: mem_side ran only %0d reads and %0d writes", reads_checked, writes_done);
    end
    $display("PASS: mem_side (%0d reads checked, %0d merges, %0d writes, %0d cycles)",
             reads_checked, merges_checked, writes_done, cycle);
    $finish;
  end

endmodule
