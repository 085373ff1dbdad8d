// Home node slice: snoop filter, trackers and request buffer behind the mesh and AXI ports.
module rb_home_slice
  import rb_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [SLICE_W-1:0]                    slice_id_i,

  // MESH IN
  input  logic                                  req_valid_i,
  input  rb_req_flit_t                          req_flit_i,
  output logic                                  req_lcrd_o,
  input  logic                                  rsp_in_valid_i,
  input  rb_rsp_flit_t                          rsp_in_flit_i,
  output logic                                  rsp_in_lcrd_o,
  input  logic                                  dat_in_valid_i,
  input  rb_dat_flit_t                          dat_in_flit_i,
  output logic                                  dat_in_lcrd_o,

  // MESH OUT
  output logic                                  snp_valid_o,
  output rb_snp_flit_t                          snp_flit_o,
  input  logic                                  snp_lcrd_i,
  output logic                                  rsp_out_valid_o,
  output rb_rsp_flit_t                          rsp_out_flit_o,
  input  logic                                  rsp_out_lcrd_i,
  output logic                                  dat_out_valid_o,
  output rb_dat_flit_t                          dat_out_flit_o,
  input  logic                                  dat_out_lcrd_i,

  // MEMORY MASTER
  output logic                                  mem_awvalid_o,
  input  logic                                  mem_awready_i,
  output logic [MEM_ID_W-1:0]                   mem_awid_o,
  output logic [AXI_ADDR_W-1:0]                 mem_awaddr_o,
  output logic [7:0]                            mem_awlen_o,
  output logic [2:0]                            mem_awsize_o,
  output logic [1:0]                            mem_awburst_o,
  output logic                                  mem_wvalid_o,
  input  logic                                  mem_wready_i,
  output logic [AXI_DATA_W-1:0]                 mem_wdata_o,
  output logic [AXI_STRB_W-1:0]                 mem_wstrb_o,
  output logic                                  mem_wlast_o,
  input  logic                                  mem_bvalid_i,
  output logic                                  mem_bready_o,
  input  logic [MEM_ID_W-1:0]                   mem_bid_i,
  input  logic [1:0]                            mem_bresp_i,
  output logic                                  mem_arvalid_o,
  input  logic                                  mem_arready_i,
  output logic [MEM_ID_W-1:0]                   mem_arid_o,
  output logic [AXI_ADDR_W-1:0]                 mem_araddr_o,
  output logic [7:0]                            mem_arlen_o,
  output logic [2:0]                            mem_arsize_o,
  output logic [1:0]                            mem_arburst_o,
  input  logic                                  mem_rvalid_i,
  output logic                                  mem_rready_o,
  input  logic [MEM_ID_W-1:0]                   mem_rid_i,
  input  logic [AXI_DATA_W-1:0]                 mem_rdata_i,
  input  logic [1:0]                            mem_rresp_i,
  input  logic                                  mem_rlast_i,

  // I/O SLAVES
  input  logic [IO_PORTS-1:0]                   io_awvalid_i,
  output logic [IO_PORTS-1:0]                   io_awready_o,
  input  logic [IO_PORTS-1:0][IO_ID_W-1:0]      io_awid_i,
  input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0]   io_awaddr_i,
  input  logic [IO_PORTS-1:0][7:0]              io_awlen_i,
  input  logic [IO_PORTS-1:0][2:0]              io_awsize_i,
  input  logic [IO_PORTS-1:0][1:0]              io_awburst_i,
  input  logic [IO_PORTS-1:0]                   io_awlock_i,
  input  logic [IO_PORTS-1:0]                   io_wvalid_i,
  output logic [IO_PORTS-1:0]                   io_wready_o,
  input  logic [IO_PORTS-1:0][AXI_DATA_W-1:0]   io_wdata_i,
  input  logic [IO_PORTS-1:0][AXI_STRB_W-1:0]   io_wstrb_i,
  input  logic [IO_PORTS-1:0]                   io_wlast_i,
  output logic [IO_PORTS-1:0]                   io_bvalid_o,
  input  logic [IO_PORTS-1:0]                   io_bready_i,
  output logic [IO_PORTS-1:0][IO_ID_W-1:0]      io_bid_o,
  output logic [IO_PORTS-1:0][1:0]              io_bresp_o,
  input  logic [IO_PORTS-1:0]                   io_arvalid_i,
  output logic [IO_PORTS-1:0]                   io_arready_o,
  input  logic [IO_PORTS-1:0][IO_ID_W-1:0]      io_arid_i,
  input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0]   io_araddr_i,
  input  logic [IO_PORTS-1:0][7:0]              io_arlen_i,
  input  logic [IO_PORTS-1:0][2:0]              io_arsize_i,
  input  logic [IO_PORTS-1:0][1:0]              io_arburst_i,
  input  logic [IO_PORTS-1:0]                   io_arlock_i,
  output logic [IO_PORTS-1:0]                   io_rvalid_o,
  input  logic [IO_PORTS-1:0]                   io_rready_i,
  output logic [IO_PORTS-1:0][IO_ID_W-1:0]      io_rid_o,
  output logic [IO_PORTS-1:0][AXI_DATA_W-1:0]   io_rdata_o,
  output logic [IO_PORTS-1:0][1:0]              io_rresp_o,
  output logic [IO_PORTS-1:0]                   io_rlast_o,

  // REGISTERS
  input  logic                                  apb_psel_i,
  input  logic                                  apb_penable_i,
  input  logic                                  apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]                 apb_paddr_i,
  input  logic [APB_DATA_W-1:0]                 apb_pwdata_i,
  output logic [APB_DATA_W-1:0]                 apb_prdata_o,
  output logic                                  apb_pready_o,
  output logic                                  apb_pslverr_o,

  output logic                                  irq_o
);

  // Port shell: the units are integrated here as they land.
  assign req_lcrd_o      = 1'b0;
  assign rsp_in_lcrd_o   = 1'b0;
  assign dat_in_lcrd_o   = 1'b0;
  assign snp_valid_o     = 1'b0;
  assign snp_flit_o      = '0;
  assign rsp_out_valid_o = 1'b0;
  assign rsp_out_flit_o  = '0;
  assign dat_out_valid_o = 1'b0;
  assign dat_out_flit_o  = '0;

  assign mem_awvalid_o = 1'b0;
  assign mem_awid_o    = '0;
  assign mem_awaddr_o  = '0;
  assign mem_awlen_o   = '0;
  assign mem_awsize_o  = 3'd6;
  assign mem_awburst_o = 2'b01;
  assign mem_wvalid_o  = 1'b0;
  assign mem_wdata_o   = '0;
  assign mem_wstrb_o   = '0;
  assign mem_wlast_o   = 1'b1;
  assign mem_bready_o  = 1'b0;
  assign mem_arvalid_o = 1'b0;
  assign mem_arid_o    = '0;
  assign mem_araddr_o  = '0;
  assign mem_arlen_o   = '0;
  assign mem_arsize_o  = 3'd6;
  assign mem_arburst_o = 2'b01;
  assign mem_rready_o  = 1'b0;

  // I/O ports accept nothing until their unit is built
  assign io_awready_o = '0;
  assign io_wready_o  = '0;
  assign io_bvalid_o  = '0;
  assign io_bid_o     = '0;
  assign io_bresp_o   = '0;
  assign io_arready_o = '0;
  assign io_rvalid_o  = '0;
  assign io_rid_o     = '0;
  assign io_rdata_o   = '0;
  assign io_rresp_o   = '0;
  assign io_rlast_o   = '0;

  assign apb_prdata_o  = '0;
  assign apb_pready_o  = apb_psel_i & apb_penable_i;
  assign apb_pslverr_o = 1'b1;

  assign irq_o = 1'b0;

endmodule
