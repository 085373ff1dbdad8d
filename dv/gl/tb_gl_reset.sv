// Reset of the slice netlist from unknown state, with every control output checked for X.

`timescale 1ns / 1ps

module tb_gl_reset;
  import rb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;
  localparam int APB_READ_CYCLE = 16;  // after reset, a register read that must complete

  logic clk;
  logic rst_ni;
  int errors;

  // UNUSED INPUTS
  rb_req_flit_t req_flit;
  rb_rsp_flit_t rsp_in_flit;
  rb_dat_flit_t dat_in_flit;
  assign req_flit = '0;
  assign rsp_in_flit = '0;
  assign dat_in_flit = '0;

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
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // APB MASTER
  logic apb_psel;
  logic apb_penable;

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

  rb_home_slice dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .slice_id_i     ('0),
      .req_valid_i    (1'b0),
      .req_flit_i     (req_flit),
      .req_lcrd_o     (req_lcrd),
      .rsp_in_valid_i (1'b0),
      .rsp_in_flit_i  (rsp_in_flit),
      .rsp_in_lcrd_o  (rsp_in_lcrd),
      .dat_in_valid_i (1'b0),
      .dat_in_flit_i  (dat_in_flit),
      .dat_in_lcrd_o  (dat_in_lcrd),
      .snp_valid_o    (snp_valid),
      .snp_flit_o     (snp_flit),
      .snp_lcrd_i     (1'b0),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_flit_o (rsp_out_flit),
      .rsp_out_lcrd_i (1'b0),
      .dat_out_valid_o(dat_out_valid),
      .dat_out_flit_o (dat_out_flit),
      .dat_out_lcrd_i (1'b0),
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
      .mem_rvalid_i   (1'b0),
      .mem_rready_o   (mem_rready),
      .mem_rid_i      ('0),
      .mem_rdata_i    ('0),
      .mem_rresp_i    ('0),
      .mem_rlast_i    (1'b0),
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
      .io_arvalid_i   ('0),
      .io_arready_o   (io_arready),
      .io_arid_i      ('0),
      .io_araddr_i    ('0),
      .io_arlen_i     ('0),
      .io_arsize_i    ('0),
      .io_arburst_i   ('0),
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
      .apb_paddr_i    ('0),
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

  // CHECK
  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(
            {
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
            }
        )) begin
      errors++;
      $display(
          "FAIL %s cycle %0d: control output unknown (lcrd %b%b%b valid %b%b%b mem %b%b%b%b%b io %b %b %b %b %b apb %b%b irq %b)",
          phase, cycle, req_lcrd, rsp_in_lcrd, dat_in_lcrd, snp_valid, rsp_out_valid,
          dat_out_valid, mem_awvalid, mem_wvalid, mem_bready, mem_arvalid, mem_rready, io_awready,
          io_wready, io_bvalid, io_arready, io_rvalid, apb_pready, apb_pslverr, irq);
    end
    if ($isunknown(apb_prdata)) begin
      errors++;
      $display("FAIL %s cycle %0d: apb_prdata_o unknown (%h)", phase, cycle, apb_prdata);
    end
  endtask

  // SEQUENCE
  // The reset is asserted at time zero, so every register starts as X until
  // the asynchronous reset reaches it. Registers without a reset stay X.
  initial begin
    int read_cycles;
    errors = 0;
    rst_ni = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.1 check_known("reset", 0);
    @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1 check_known("after reset", cycle);
      if (cycle == APB_READ_CYCLE) begin
        apb_psel = 1'b1;
      end else if (cycle == APB_READ_CYCLE + 1) begin
        apb_penable = 1'b1;
      end else if (apb_penable && apb_pready) begin
        apb_psel = 1'b0;
        apb_penable = 1'b0;
      end
    end

    if (apb_psel) begin
      errors++;
      $display("FAIL APB read at cycle %0d did not complete", APB_READ_CYCLE);
    end
    if (errors == 0) begin
      $display("PASS gate-level reset: %0d cycles after reset with every control output known",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
