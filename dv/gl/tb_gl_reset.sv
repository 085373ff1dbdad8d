// Reset of the slice netlist from unknown state, carried through the filter sweep and a little traffic.

`timescale 1ns / 1ps

module tb_gl_reset;
  import rb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int SWEEP_CYCLES = FILTER_SETS / FILTER_BANKS;
  localparam int SWEEP_LIMIT = SWEEP_CYCLES + 8;  // STATUS.SWEEP_DONE reads 1 from here on
  localparam int SETTLE_CYCLES = 8;  // idle cycles that show nothing more comes
  localparam int MEM_LATENCY = 12;
  localparam int COUNT_LAG = 2 * TRACKERS;  // done reports behind a request's last message
  localparam int WATCHDOG_CYCLES = 1000;
  localparam int ERROR_LIMIT = 40;

  localparam logic [SLICE_W-1:0] SLICE_ID = 4'h6;
  localparam logic [AGENT_W-1:0] AGENT = AGENT_W'(AGENTS - 3);
  localparam logic [TXN_W-1:0] TXN = 8'h5a;
  localparam logic [LINE_W-1:0] AGENT_LINE = LINE_W'('h2_4681_3579);
  localparam logic [LINE_W-1:0] IO_LINE = LINE_W'('h1_3570_0c00);  // PA[11:6] zero
  localparam int IO_BEATS = 2;  // port 0, one beat on the others
  localparam int IO_LINES = IO_BEATS + IO_PORTS - 1;
  localparam logic [IO_ID_W-1:0] IO_ID = 8'h40;

  // Registers read at the end, after COMPLETIONS has counted every request
  localparam int VERIFY_READS = 7;
  localparam logic [APB_ADDR_W-1:0] VERIFY_ADDR[VERIFY_READS] = '{
      REG_COUNTERS + 12'h4,
      REG_BW_READS,
      REG_BW_WRITES,
      REG_ERR_COUNT,
      REG_ERR_FIRST,
      REG_ERR_INFO,
      REG_STATUS
  };
  localparam logic [APB_DATA_W-1:0] VERIFY_VALUE[VERIFY_READS] = '{
      '0,
      APB_DATA_W'(1 + IO_LINES),
      '0,
      '0,
      '0,
      '0,
      {24'h0, SLICE_ID, 4'b0001}
  };

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [2:0] LINE_SIZE = 3'd6;

  // channel indices
  localparam int REQ = 0;
  localparam int RSP = 1;
  localparam int DAT = 2;
  localparam int SNP = 0;
  localparam string IN_NAME[3] = '{"REQ", "RSP in", "DAT in"};
  localparam string OUT_NAME[3] = '{"SNP", "RSP out", "DAT out"};

  typedef enum int {
    SWEEP,    // STATUS polled until the sweep has ended
    OPEN,     // link credits and reserved CreditGrants
    TRAFFIC,  // ReadShared and I/O reads
    COUNT,    // completion counter polled
    VERIFY,   // final register reads
    DONE
  } phase_e;

  logic clk;
  logic rst_ni;

  // MESH INPUTS
  logic req_valid;
  rb_req_flit_t req_flit;
  logic rsp_in_valid;
  rb_rsp_flit_t rsp_in_flit;
  logic [2:0] out_lcrd;

  // MEMORY SLAVE
  logic mem_rvalid;
  logic [MEM_ID_W-1:0] mem_rid;
  logic [AXI_DATA_W-1:0] mem_rdata;

  // I/O MASTERS
  logic [IO_PORTS-1:0] io_arvalid_in;
  logic [IO_PORTS-1:0][IO_ID_W-1:0] io_arid_in;
  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0] io_araddr_in;
  logic [IO_PORTS-1:0][7:0] io_arlen_in;
  logic [IO_PORTS-1:0][2:0] io_arsize_in;
  logic [IO_PORTS-1:0][1:0] io_arburst_in;

  // APB MASTER
  logic apb_psel;
  logic apb_penable;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_ADDR_W-1:0] apb_next_addr;

  // CONTROL OUTPUTS
  logic req_lcrd;
  logic rsp_in_lcrd;
  logic dat_in_lcrd;
  logic snp_valid;
  logic rsp_out_valid;
  logic dat_out_valid;
  logic mem_awvalid;
  logic mem_wvalid;
  logic mem_bready;
  logic mem_arvalid;
  logic mem_rready;
  logic [IO_PORTS-1:0] io_awready;
  logic [IO_PORTS-1:0] io_wready;
  logic [IO_PORTS-1:0] io_bvalid;
  logic [IO_PORTS-1:0] io_arready;
  logic [IO_PORTS-1:0] io_rvalid;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // DATA OUTPUTS
  rb_snp_flit_t snp_flit;
  rb_rsp_flit_t rsp_out_flit;
  rb_dat_flit_t dat_out_flit;
  logic [MEM_ID_W-1:0] mem_awid;
  logic [AXI_ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic [AXI_DATA_W-1:0] mem_wdata;
  logic [AXI_STRB_W-1:0] mem_wstrb;
  logic mem_wlast;
  logic [MEM_ID_W-1:0] mem_arid;
  logic [AXI_ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic [IO_PORTS-1:0][IO_ID_W-1:0] io_bid;
  logic [IO_PORTS-1:0][1:0] io_bresp;
  logic [IO_PORTS-1:0][IO_ID_W-1:0] io_rid;
  logic [IO_PORTS-1:0][AXI_DATA_W-1:0] io_rdata;
  logic [IO_PORTS-1:0][1:0] io_rresp;
  logic [IO_PORTS-1:0] io_rlast;
  logic [APB_DATA_W-1:0] apb_prdata;

  // Every control output but PSLVERR, which is free while PREADY is low
  logic [5*IO_PORTS+12:0] controls;
  assign controls = {
    req_lcrd,
    rsp_in_lcrd,
    dat_in_lcrd,
    snp_valid,
    rsp_out_valid,
    dat_out_valid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    mem_arvalid,
    mem_rready,
    io_awready,
    io_wready,
    io_bvalid,
    io_arready,
    io_rvalid,
    apb_pready,
    irq
  };

  rb_home_slice dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .slice_id_i     (SLICE_ID),
      .req_valid_i    (req_valid),
      .req_flit_i     (req_flit),
      .req_lcrd_o     (req_lcrd),
      .rsp_in_valid_i (rsp_in_valid),
      .rsp_in_flit_i  (rsp_in_flit),
      .rsp_in_lcrd_o  (rsp_in_lcrd),
      .dat_in_valid_i (1'b0),
      .dat_in_flit_i  ('0),
      .dat_in_lcrd_o  (dat_in_lcrd),
      .snp_valid_o    (snp_valid),
      .snp_flit_o     (snp_flit),
      .snp_lcrd_i     (out_lcrd[SNP]),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_flit_o (rsp_out_flit),
      .rsp_out_lcrd_i (out_lcrd[RSP]),
      .dat_out_valid_o(dat_out_valid),
      .dat_out_flit_o (dat_out_flit),
      .dat_out_lcrd_i (out_lcrd[DAT]),
      .mem_awvalid_o  (mem_awvalid),
      .mem_awready_i  (1'b1),
      .mem_awid_o     (mem_awid),
      .mem_awaddr_o   (mem_awaddr),
      .mem_awlen_o    (mem_awlen),
      .mem_awsize_o   (mem_awsize),
      .mem_awburst_o  (mem_awburst),
      .mem_wvalid_o   (mem_wvalid),
      .mem_wready_i   (1'b1),
      .mem_wdata_o    (mem_wdata),
      .mem_wstrb_o    (mem_wstrb),
      .mem_wlast_o    (mem_wlast),
      .mem_bvalid_i   (1'b0),
      .mem_bready_o   (mem_bready),
      .mem_bid_i      ('0),
      .mem_bresp_i    ('0),
      .mem_arvalid_o  (mem_arvalid),
      .mem_arready_i  (1'b1),
      .mem_arid_o     (mem_arid),
      .mem_araddr_o   (mem_araddr),
      .mem_arlen_o    (mem_arlen),
      .mem_arsize_o   (mem_arsize),
      .mem_arburst_o  (mem_arburst),
      .mem_rvalid_i   (mem_rvalid),
      .mem_rready_o   (mem_rready),
      .mem_rid_i      (mem_rid),
      .mem_rdata_i    (mem_rdata),
      .mem_rresp_i    (AXI_OKAY),
      .mem_rlast_i    (1'b1),
      .io_awvalid_i   ('0),
      .io_awready_o   (io_awready),
      .io_awid_i      ('0),
      .io_awaddr_i    ('0),
      .io_awlen_i     ('0),
      .io_awsize_i    ('0),
      .io_awburst_i   ('0),
      .io_awlock_i    ('0),
      .io_awuser_i    ('0),
      .io_wvalid_i    ('0),
      .io_wready_o    (io_wready),
      .io_wdata_i     ('0),
      .io_wstrb_i     ('0),
      .io_wlast_i     ('0),
      .io_bvalid_o    (io_bvalid),
      .io_bready_i    ('1),
      .io_bid_o       (io_bid),
      .io_bresp_o     (io_bresp),
      .io_arvalid_i   (io_arvalid_in),
      .io_arready_o   (io_arready),
      .io_arid_i      (io_arid_in),
      .io_araddr_i    (io_araddr_in),
      .io_arlen_i     (io_arlen_in),
      .io_arsize_i    (io_arsize_in),
      .io_arburst_i   (io_arburst_in),
      .io_arlock_i    ('0),
      .io_rvalid_o    (io_rvalid),
      .io_rready_i    ('1),
      .io_rid_o       (io_rid),
      .io_rdata_o     (io_rdata),
      .io_rresp_o     (io_rresp),
      .io_rlast_o     (io_rlast),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   ('0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .irq_o          (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #0.938 clk = ~clk;
  end

  // STATE
  int cycle;  // since rst_ni rose
  phase_e phase;
  int phase_start;
  int errors;

  int in_credits[3];  // link credits the mesh holds for the slice's inputs
  int in_pulses[3];
  int in_first[3];
  int out_owed[3];  // credits the mesh still returns to the slice
  int out_given[3];
  int out_taken[3];

  int first_grants;
  bit granted[AGENTS];
  int returned[AGENTS];  // reserved credits granted after the first CreditGrant
  int spent[AGENTS];
  int grants_done_cycle;
  int rsp_out_first;

  int read_sent_cycle;
  int comp_data_cycle;
  int ack_sent_cycle;
  logic [HTID_W-1:0] read_htid;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [LINE_W-1:0]   line;
    int                  due;
  } mem_read_t;
  mem_read_t mem_queue[$];
  int mem_reads;
  bit read_seen[logic [LINE_W-1:0]];
  bit read_done[logic [LINE_W-1:0]];
  logic [MEM_ID_W-1:0] read_id[logic [LINE_W-1:0]];

  bit io_accepted[IO_PORTS];
  int io_beats[IO_PORTS];
  int io_ready_first;
  int io_accept_cycle[IO_PORTS];

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;
  apb_state_e apb_state;
  int sweep_zero_cycle;  // last access that read SWEEP_DONE 0
  int sweep_done_cycle;  // first access that read it 1
  int last_message_cycle;
  int completions;
  int verify_index;

  // FAILURE REPORT
  function automatic void fail(string text);
    errors++;
    $display("FAIL cycle %0d (%s): %s", cycle, phase.name(), text);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL stopped after %0d failures", errors);
      $finish;
    end
  endfunction

  // MEMORY CONTENTS
  function automatic logic [LINE_BITS-1:0] line_data(logic [LINE_W-1:0] line);
    logic [LINE_BITS-1:0] data;
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      data[32*word+:32] = 32'(line) * 32'h9e37_79b9 + 32'(word) * 32'h0101_0103;
    end
    return data;
  endfunction

  function automatic logic [LINE_W-1:0] io_line(int port, int beat);
    return IO_LINE + LINE_W'(4 * port + beat);
  endfunction

  function automatic bit expected_line(logic [LINE_W-1:0] line);
    if (line == AGENT_LINE) return 1'b1;
    for (int port = 0; port < IO_PORTS; port++) begin
      for (int beat = 0; beat < (port == 0 ? IO_BEATS : 1); beat++) begin
        if (line == io_line(port, beat)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CONTROL OUTPUTS
  function automatic string control_text();
    return $sformatf(
        "lcrd %b%b%b valid %b%b%b mem aw %b w %b b %b ar %b r %b io aw %b w %b b %b ar %b r %b apb %b%b irq %b",
        req_lcrd,
        rsp_in_lcrd,
        dat_in_lcrd,
        snp_valid,
        rsp_out_valid,
        dat_out_valid,
        mem_awvalid,
        mem_wvalid,
        mem_bready,
        mem_arvalid,
        mem_rready,
        io_awready,
        io_wready,
        io_bvalid,
        io_arready,
        io_rvalid,
        apb_pready,
        apb_pslverr,
        irq
    );
  endfunction

  function automatic void check_known();
    if ($isunknown({controls, apb_pslverr})) fail({"control output unknown: ", control_text()});
    if ($isunknown(apb_prdata)) fail($sformatf("apb_prdata_o unknown (%h)", apb_prdata));
  endfunction

  function automatic void check_reset(int reset_cycle);
    if (controls !== '0) begin
      fail($sformatf("reset cycle %0d, control output not 0: %s", reset_cycle, control_text()));
    end
  endfunction

  // SWEEP ORDER
  // Link credits, CreditGrants and I/O READYs may start in the cycle the
  // sweep ends. The sweep takes SWEEP_CYCLES from the cycle rst_ni rises, so
  // the earliest is cycle SWEEP_CYCLES - 1, and never a cycle in which
  // STATUS read SWEEP_DONE as 0.
  function automatic void check_opened(string what);
    if (cycle < SWEEP_CYCLES - 1 || cycle <= sweep_zero_cycle) begin
      fail($sformatf(
           "%s before the sweep has ended (SWEEP_DONE read 0 in cycle %0d)", what, sweep_zero_cycle
           ));
    end
  endfunction

  // MESH INPUT SIDE
  function automatic void sample_inbound();
    logic pulse[3];
    pulse = '{req_lcrd, rsp_in_lcrd, dat_in_lcrd};
    for (int channel = 0; channel < 3; channel++) begin
      if (pulse[channel]) begin
        check_opened({IN_NAME[channel], " link credit"});
        if (in_pulses[channel] == 0) in_first[channel] = cycle;
        in_pulses[channel]++;
        in_credits[channel]++;
        if (in_credits[channel] > LINK_CREDITS) begin
          fail($sformatf(
               "%s link credit %0d returned with %0d already held",
               IN_NAME[channel],
               in_pulses[channel],
               LINK_CREDITS
               ));
        end
      end
    end

    if (req_valid) begin
      in_credits[REQ]--;
      spent[AGENT]++;
      read_sent_cycle = cycle;
    end
    if (rsp_in_valid) begin
      in_credits[RSP]--;
      ack_sent_cycle = cycle;
    end
  endfunction

  // MESH OUTPUT SIDE
  function automatic void take_flit(int channel);
    out_taken[channel]++;
    out_owed[channel]++;
    if (out_taken[channel] > out_given[channel]) begin
      fail($sformatf(
           "%s flit %0d sent with %0d link credits given",
           OUT_NAME[channel],
           out_taken[channel],
           out_given[channel]
           ));
    end
  endfunction

  function automatic void sample_rsp_out();
    rb_rsp_flit_t flit;
    flit = rsp_out_flit;
    take_flit(RSP);
    if (rsp_out_first < 0) rsp_out_first = cycle;
    check_opened("RSP out flit");
    if ($isunknown(flit)) begin
      fail($sformatf("RSP out flit unknown (%h)", flit));
    end else if (flit.opcode != RSP_CREDIT_GRANT) begin
      fail($sformatf("unexpected RSP out %s to agent %0d", flit.opcode.name(), flit.agent));
    end else if (flit.shared_credit || flit.htid != '0 || flit.txn_id != '0 ||
                 flit.state != ST_I || flit.fwd_failed || flit.err) begin
      fail($sformatf(
           "CreditGrant to agent %0d: shared %b or unused fields not zero (%h)",
           flit.agent,
           flit.shared_credit,
           flit
           ));
    end else if (flit.count == '0) begin
      fail($sformatf("CreditGrant to agent %0d with count 0", flit.agent));
    end else if (!granted[flit.agent]) begin
      granted[flit.agent] = 1'b1;
      first_grants++;
      if (flit.count != RESERVED_CREDITS) begin
        fail($sformatf(
             "first CreditGrant to agent %0d with count %0d, not %0d",
             flit.agent,
             flit.count,
             RESERVED_CREDITS
             ));
      end
      if (first_grants == AGENTS) grants_done_cycle = cycle;
    end else begin
      returned[flit.agent] += flit.count;
      if (returned[flit.agent] > spent[flit.agent]) begin
        fail($sformatf(
             "agent %0d granted %0d reserved credits after its first, %0d spent",
             flit.agent,
             returned[flit.agent],
             spent[flit.agent]
             ));
      end
    end
  endfunction

  function automatic void sample_dat_out();
    rb_dat_flit_t flit;
    flit = dat_out_flit;
    take_flit(DAT);
    if ($isunknown(flit)) begin
      fail($sformatf("DAT out flit unknown (header %h)", flit.hdr));
    end else if (comp_data_cycle >= 0) begin
      fail($sformatf("second DAT out flit (%s to agent %0d)", flit.hdr.opcode.name(), flit.hdr.agent
           ));
    end else if (flit.hdr.opcode != DAT_COMP_DATA || flit.hdr.agent != AGENT ||
                 flit.hdr.txn_id != TXN) begin
      fail($sformatf(
           "unexpected DAT out %s to agent %0d, txn_id %h",
           flit.hdr.opcode.name(),
           flit.hdr.agent,
           flit.hdr.txn_id
           ));
    end else begin
      comp_data_cycle = cycle;
      read_htid = flit.hdr.htid;
      if (!read_done[AGENT_LINE]) fail("CompData before the memory read returned");
      else if (flit.hdr.htid != read_id[AGENT_LINE]) begin
        fail($sformatf(
             "CompData HTID %0d, the memory read used ARID %0d", flit.hdr.htid, read_id[AGENT_LINE]
             ));
      end
      if (flit.hdr.state != ST_E || flit.hdr.dirty || flit.hdr.poison) begin
        fail($sformatf(
             "CompData state %s dirty %b poison %b, expected E, clean, unpoisoned",
             flit.hdr.state.name(),
             flit.hdr.dirty,
             flit.hdr.poison
             ));
      end
      if (flit.data != line_data(AGENT_LINE)) fail("CompData data differs from memory");
    end
  endfunction

  function automatic void sample_outbound();
    logic given[3];
    given = '{out_lcrd[SNP], out_lcrd[RSP], out_lcrd[DAT]};
    for (int channel = 0; channel < 3; channel++) begin
      if (given[channel]) begin
        out_owed[channel]--;
        out_given[channel]++;
      end
    end
    if (snp_valid) begin
      take_flit(SNP);
      fail($sformatf("unexpected snoop (%h)", snp_flit));
    end
    if (rsp_out_valid) sample_rsp_out();
    if (dat_out_valid) sample_dat_out();
  endfunction

  // MEMORY SLAVE
  function automatic void sample_memory();
    logic [LINE_W-1:0] line;
    if (mem_awvalid || mem_wvalid) fail("memory write, none expected");
    if (mem_arvalid) begin
      if ($isunknown({mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst})) begin
        fail("memory AR fields unknown");
      end else begin
        line = line_of(mem_araddr);
        mem_reads++;
        if (mem_arlen != 8'd0 || mem_arsize != LINE_SIZE || mem_arburst != AXI_INCR ||
            mem_araddr[OFFSET_W-1:0] != '0 || slice_of(
                mem_araddr
            ) != SLICE_ID) begin
          fail($sformatf(
               "memory AR not one line beat: addr %h len %0d size %0d burst %0d",
               mem_araddr,
               mem_arlen,
               mem_arsize,
               mem_arburst
               ));
        end
        if (!is_tracker(mem_arid)) fail($sformatf("memory ARID %0d is no tracker HTID", mem_arid));
        foreach (mem_queue[index]) begin
          if (mem_queue[index].id == mem_arid) begin
            fail($sformatf("memory ARID %0d already outstanding", mem_arid));
          end
        end
        if (!expected_line(line)) fail($sformatf("memory read of unexpected line %h", line));
        else if (read_seen.exists(line)) fail($sformatf("second memory read of line %h", line));
        read_seen[line] = 1'b1;
        read_id[line]   = mem_arid;
        mem_queue.push_back('{id: mem_arid, line: line, due: cycle + MEM_LATENCY});
      end
    end
    if (mem_rvalid && mem_rready) begin
      read_done[mem_queue[0].line] = 1'b1;
      void'(mem_queue.pop_front());
    end
  endfunction

  // I/O MASTERS
  function automatic void sample_io();
    if (io_ready_first < 0 && (|{io_awready, io_wready, io_arready})) begin
      io_ready_first = cycle;
      check_opened("I/O READY");
    end
    if (io_bvalid != '0) fail($sformatf("I/O B on ports %b, no write sent", io_bvalid));

    for (int port = 0; port < IO_PORTS; port++) begin
      if (io_arvalid_in[port] && io_arready[port]) begin
        io_accepted[port] = 1'b1;
        io_accept_cycle[port] = cycle;
      end
      if (io_rvalid[port]) begin
        automatic int beats = (port == 0) ? IO_BEATS : 1;
        automatic int beat = io_beats[port];
        if ($isunknown({io_rid[port], io_rresp[port], io_rlast[port], io_rdata[port]})) begin
          fail($sformatf("I/O port %0d R beat unknown", port));
        end else if (!io_accepted[port] || beat >= beats) begin
          fail($sformatf("I/O port %0d R beat %0d not asked for", port, beat));
        end else begin
          if (io_rid[port] != IO_ID + IO_ID_W'(port) || io_rresp[port] != AXI_OKAY ||
              io_rlast[port] != (beat == beats - 1)) begin
            fail($sformatf(
                 "I/O port %0d R beat %0d: id %h resp %0d last %b",
                 port,
                 beat,
                 io_rid[port],
                 io_rresp[port],
                 io_rlast[port]
                 ));
          end
          if (io_rdata[port] != line_data(io_line(port, beat))) begin
            fail($sformatf("I/O port %0d R beat %0d data differs from memory", port, beat));
          end
        end
        io_beats[port]++;
      end
    end
  endfunction

  function automatic bit io_complete();
    for (int port = 0; port < IO_PORTS; port++) begin
      if (io_beats[port] != ((port == 0) ? IO_BEATS : 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // REGISTER READS
  function automatic void start_read(logic [APB_ADDR_W-1:0] addr);
    apb_next_addr = addr;
    apb_state = APB_SETUP;
  endfunction

  function automatic void read_done_status(logic [APB_DATA_W-1:0] data);
    if (data[31:8] != '0 || data[7:4] != SLICE_ID || data[3:1] != '0) begin
      fail($sformatf("STATUS reads %h, slice %0d, IRQ and reserved bits 0 expected", data, SLICE_ID
           ));
    end
    if (data[0]) begin
      sweep_done_cycle = cycle;
      phase = OPEN;
      phase_start = cycle;
    end else begin
      sweep_zero_cycle = cycle;
      if (cycle >= SWEEP_LIMIT) begin
        fail($sformatf("STATUS.SWEEP_DONE still 0, limit %0d cycles", SWEEP_LIMIT));
      end
    end
  endfunction

  function automatic void read_finished(logic [APB_DATA_W-1:0] data);
    case (phase)
      SWEEP:   read_done_status(data);
      COUNT: begin
        completions = data;
        if (completions > 1 + IO_LINES) begin
          fail($sformatf(
               "COMPLETIONS of partition 0 reads %0d, %0d requests sent", completions, 1 + IO_LINES
               ));
        end else if (completions == 1 + IO_LINES) begin
          phase = VERIFY;
          phase_start = cycle;
          verify_index = 0;
        end else if (cycle > last_message_cycle + COUNT_LAG) begin
          fail($sformatf(
               "COMPLETIONS of partition 0 reads %0d, %0d cycles after the last message",
               completions,
               cycle - last_message_cycle
               ));
          phase = VERIFY;
          verify_index = 0;
        end
      end
      VERIFY: begin
        if (data != VERIFY_VALUE[verify_index]) begin
          fail($sformatf(
               "register %h reads %h, expected %h",
               VERIFY_ADDR[verify_index],
               data,
               VERIFY_VALUE[verify_index]
               ));
        end
        verify_index++;
        if (verify_index == VERIFY_READS) begin
          phase = DONE;
          phase_start = cycle;
        end
      end
      default: fail($sformatf("register read finished in phase %s", phase.name()));
    endcase
  endfunction

  function automatic void sample_apb();
    if (apb_state == APB_ACCESS) begin
      if (apb_pready !== 1'b1) begin
        fail("APB access without PREADY, no wait states expected");
      end else begin
        apb_state = APB_IDLE;
        if (apb_pslverr) fail($sformatf("PSLVERR on a read of %h", apb_paddr));
        read_finished(apb_prdata);
      end
    end else if (apb_state == APB_SETUP) begin
      apb_state = APB_ACCESS;
    end
  endfunction

  // SEQUENCE
  function automatic bit opened();
    foreach (in_credits[channel]) begin
      if (in_pulses[channel] < LINK_CREDITS) return 1'b0;
    end
    return first_grants == AGENTS;
  endfunction

  function automatic bit traffic_complete();
    foreach (in_credits[channel]) begin
      if (in_credits[channel] != LINK_CREDITS) return 1'b0;
    end
    return ack_sent_cycle >= 0 && returned[AGENT] == spent[AGENT] && io_complete() &&
        mem_queue.size() == 0 && read_seen.num() == 1 + IO_LINES;
  endfunction

  function automatic void advance();
    case (phase)
      SWEEP:   if (apb_state == APB_IDLE) start_read(REG_STATUS);
      OPEN: begin
        if (!opened()) phase_start = cycle;
        else if (cycle >= phase_start + SETTLE_CYCLES) begin
          phase = TRAFFIC;
          phase_start = cycle;
        end
      end
      TRAFFIC: begin
        if (traffic_complete()) begin
          last_message_cycle = cycle;
          phase = COUNT;
          phase_start = cycle;
        end
      end
      COUNT:   if (apb_state == APB_IDLE) start_read(REG_COUNTERS);
      VERIFY:  if (apb_state == APB_IDLE) start_read(VERIFY_ADDR[verify_index]);
      default: ;
    endcase
  endfunction

  // One flit each on REQ and RSP in, sent only against a link credit
  function automatic void drive();
    req_valid = phase == TRAFFIC && read_sent_cycle < 0 && granted[AGENT] && in_credits[REQ] > 0;
    req_flit  = '0;
    if (req_valid) begin
      req_flit.opcode = REQ_READ_SHARED;
      req_flit.src = AGENT;
      req_flit.txn_id = TXN;
      req_flit.addr = pa_of(AGENT_LINE, SLICE_ID);
    end

    rsp_in_valid = comp_data_cycle >= 0 && ack_sent_cycle < 0 && in_credits[RSP] > 0;
    rsp_in_flit  = '0;
    if (rsp_in_valid) begin
      rsp_in_flit.opcode = RSP_COMP_ACK;
      rsp_in_flit.agent  = AGENT;
      rsp_in_flit.htid   = read_htid;
      rsp_in_flit.txn_id = TXN;
    end

    for (int channel = 0; channel < 3; channel++) out_lcrd[channel] = out_owed[channel] > 0;

    mem_rvalid = mem_queue.size() > 0 && mem_queue[0].due <= cycle;
    mem_rid = mem_rvalid ? mem_queue[0].id : '0;
    mem_rdata = mem_rvalid ? line_data(mem_queue[0].line) : '0;

    for (int port = 0; port < IO_PORTS; port++) io_arvalid_in[port] = !io_accepted[port];

    if (apb_state == APB_SETUP) apb_paddr = apb_next_addr;
    apb_psel = apb_state != APB_IDLE;
    apb_penable = apb_state == APB_ACCESS;
  endfunction

  function automatic void report_open();
    $display(
        "cycle %0d: SWEEP_DONE read 1 (0 in cycle %0d), link credits from cycles %0d, %0d, %0d",
        sweep_done_cycle, sweep_zero_cycle, in_first[REQ], in_first[RSP], in_first[DAT]);
    $display("cycle %0d: %0d reserved CreditGrants sent, the first in cycle %0d",
             grants_done_cycle, first_grants, rsp_out_first);
    $display("cycle %0d: first I/O READY; ARs taken in cycles %0d %0d %0d %0d", io_ready_first,
             io_accept_cycle[0], io_accept_cycle[1], io_accept_cycle[2], io_accept_cycle[3]);
    $display("cycle %0d: ReadShared sent; CompData in cycle %0d; CompAck in cycle %0d",
             read_sent_cycle, comp_data_cycle, ack_sent_cycle);
  endfunction

  function automatic void report_missing();
    $display("FAIL watchdog: phase %s not finished after %0d cycles", phase.name(), cycle);
    for (int channel = 0; channel < 3; channel++) begin
      $display("  %s: %0d link credits returned, %0d held", IN_NAME[channel], in_pulses[channel],
               in_credits[channel]);
    end
    $display("  reserved CreditGrants %0d of %0d; agent %0d returned %0d of %0d", first_grants,
             AGENTS, AGENT, returned[AGENT], spent[AGENT]);
    $display("  ReadShared sent %0d, CompData %0d, CompAck %0d; memory reads %0d, %0d unanswered",
             read_sent_cycle, comp_data_cycle, ack_sent_cycle, mem_reads, mem_queue.size());
    $display("  I/O ARs taken %b%b%b%b, R beats %0d %0d %0d %0d", io_accepted[3], io_accepted[2],
             io_accepted[1], io_accepted[0], io_beats[0], io_beats[1], io_beats[2], io_beats[3]);
  endfunction

  // MAIN LOOP
  // Inputs change just after a rising edge and outputs are sampled at the
  // falling edge, where they hold what the next rising edge takes. The reset
  // is asserted at time zero, so every register starts as X until the
  // asynchronous reset reaches it. Registers without a reset stay X.
  initial begin
    errors = 0;
    cycle = 0;
    phase = SWEEP;
    phase_start = 0;
    rst_ni = 1'b0;
    for (int channel = 0; channel < 3; channel++) begin
      in_credits[channel] = 0;
      in_pulses[channel]  = 0;
      in_first[channel]   = -1;
      out_owed[channel]   = 0;
      out_given[channel]  = 0;
      out_taken[channel]  = 0;
    end
    first_grants = 0;
    grants_done_cycle = -1;
    rsp_out_first = -1;
    foreach (granted[agent]) begin
      granted[agent] = 1'b0;
      returned[agent] = 0;
      spent[agent] = 0;
    end
    read_sent_cycle = -1;
    comp_data_cycle = -1;
    ack_sent_cycle = -1;
    read_htid = '0;
    mem_reads = 0;
    io_ready_first = -1;
    foreach (io_accepted[port]) begin
      io_accepted[port] = 1'b1;  // nothing offered in reset
      io_beats[port] = 0;
      io_accept_cycle[port] = -1;
      io_arid_in[port] = IO_ID + IO_ID_W'(port);
      io_araddr_in[port] = pa_of(io_line(port, 0), SLICE_ID);
      io_arlen_in[port] = (port == 0) ? 8'(IO_BEATS - 1) : 8'd0;
      io_arsize_in[port] = LINE_SIZE;
      io_arburst_in[port] = AXI_INCR;
    end
    apb_state = APB_IDLE;
    apb_paddr = '0;
    apb_next_addr = '0;
    sweep_zero_cycle = -1;
    sweep_done_cycle = -1;
    last_message_cycle = -1;
    completions = 0;
    verify_index = 0;
    drive();

    for (int reset_cycle = 1; reset_cycle <= RESET_CYCLES; reset_cycle++) begin
      @(negedge clk);
      check_reset(reset_cycle);
    end

    // A mesh returns every link credit from the first cycle after reset,
    // and the I/O masters and the APB master start at once.
    rst_ni = 1'b1;
    for (int channel = 0; channel < 3; channel++) out_owed[channel] = LINK_CREDITS;
    foreach (io_accepted[port]) io_accepted[port] = 1'b0;
    advance();

    while (phase != DONE || cycle < phase_start + SETTLE_CYCLES) begin
      @(posedge clk);
      #0.1 cycle++;
      drive();

      @(negedge clk);
      check_known();
      if (cycle == 1 && {mem_rready, mem_bready} !== 2'b11) begin
        fail($sformatf(
             "mem_rready_o %b, mem_bready_o %b in the first cycle after reset",
             mem_rready,
             mem_bready
             ));
      end
      if (irq !== 1'b0) fail("irq_o raised, no error expected");
      sample_inbound();
      sample_outbound();
      sample_memory();
      sample_io();
      sample_apb();
      advance();

      if (cycle >= WATCHDOG_CYCLES) begin
        report_missing();
        errors++;
        break;
      end
    end

    report_open();
    foreach (returned[agent]) begin
      if (returned[agent] != spent[agent]) begin
        fail($sformatf(
             "agent %0d got %0d reserved credits back for %0d spent",
             agent,
             returned[agent],
             spent[agent]
             ));
      end
    end
    for (int channel = 0; channel < 3; channel++) begin
      if (out_given[channel] != LINK_CREDITS + out_taken[channel]) begin
        fail($sformatf(
             "%s: %0d link credits given for %0d flits",
             OUT_NAME[channel],
             out_given[channel],
             out_taken[channel]
             ));
      end
    end
    if (errors == 0) begin
      $display(
          "PASS gate-level reset: %0d cycles after reset with every control output known, through the sweep, %0d link credits on each input, %0d reserved CreditGrants, a ReadShared and %0d I/O read bursts",
          cycle, LINK_CREDITS, first_grants, IO_PORTS);
    end
    $finish;
  end

endmodule
