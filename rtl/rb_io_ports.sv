// The four I/O slave ports with their shares of the data buffer and the tracker commands.
module rb_io_ports
  import rb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               open_i,

    // AXI4 slaves
    input  logic [IO_PORTS-1:0]                 awvalid_i,
    output logic [IO_PORTS-1:0]                 awready_o,
    input  logic [IO_PORTS-1:0][   IO_ID_W-1:0] awid_i,
    input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0] awaddr_i,
    input  logic [IO_PORTS-1:0][           7:0] awlen_i,
    input  logic [IO_PORTS-1:0][           2:0] awsize_i,
    input  logic [IO_PORTS-1:0][           1:0] awburst_i,
    input  logic [IO_PORTS-1:0]                 awlock_i,
    input  logic [IO_PORTS-1:0][ IO_USER_W-1:0] awuser_i,
    input  logic [IO_PORTS-1:0]                 wvalid_i,
    output logic [IO_PORTS-1:0]                 wready_o,
    input  logic [IO_PORTS-1:0][AXI_DATA_W-1:0] wdata_i,
    input  logic [IO_PORTS-1:0][AXI_STRB_W-1:0] wstrb_i,
    input  logic [IO_PORTS-1:0]                 wlast_i,
    output logic [IO_PORTS-1:0]                 bvalid_o,
    input  logic [IO_PORTS-1:0]                 bready_i,
    output logic [IO_PORTS-1:0][   IO_ID_W-1:0] bid_o,
    output logic [IO_PORTS-1:0][           1:0] bresp_o,
    input  logic [IO_PORTS-1:0]                 arvalid_i,
    output logic [IO_PORTS-1:0]                 arready_o,
    input  logic [IO_PORTS-1:0][   IO_ID_W-1:0] arid_i,
    input  logic [IO_PORTS-1:0][AXI_ADDR_W-1:0] araddr_i,
    input  logic [IO_PORTS-1:0][           7:0] arlen_i,
    input  logic [IO_PORTS-1:0][           2:0] arsize_i,
    input  logic [IO_PORTS-1:0][           1:0] arburst_i,
    input  logic [IO_PORTS-1:0]                 arlock_i,
    output logic [IO_PORTS-1:0]                 rvalid_o,
    input  logic [IO_PORTS-1:0]                 rready_i,
    output logic [IO_PORTS-1:0][   IO_ID_W-1:0] rid_o,
    output logic [IO_PORTS-1:0][AXI_DATA_W-1:0] rdata_o,
    output logic [IO_PORTS-1:0][           1:0] rresp_o,
    output logic [IO_PORTS-1:0]                 rlast_o,

    // internal requests to the ingress
    output logic    [IO_PORTS-1:0] req_valid_o,
    output logic    [IO_PORTS-1:0] req_next_o,
    output rb_req_t [IO_PORTS-1:0] req_o,
    input  logic    [IO_PORTS-1:0] req_ready_i,

    // tracker commands and write completions
    input  logic                   cmd_valid_i,
    output logic                   cmd_ready_o,
    input  rb_io_cmd_t             cmd_i,
    input  logic                   wdone_valid_i,
    input  logic       [ IO_W-1:0] wdone_port_i,
    input  logic       [TXN_W-1:0] wdone_slot_i,

    // data buffer
    output logic                  buf_wr_valid_o,
    input  logic                  buf_wr_ready_i,
    output logic [    HTID_W-1:0] buf_wr_htid_o,
    output logic [LINE_BYTES-1:0] buf_wr_strb_o,
    output logic [ LINE_BITS-1:0] buf_wr_data_o,
    output logic                  buf_rd_valid_o,
    input  logic                  buf_rd_ready_i,
    output logic [    HTID_W-1:0] buf_rd_htid_o,
    input  logic [ LINE_BITS-1:0] buf_rd_data_i,

    // buffer handshakes, registered, for the trackers
    output logic                  landed_valid_o,
    output logic [    HTID_W-1:0] landed_htid_o,
    output logic [LINE_BYTES-1:0] landed_strb_o,
    output logic                  read_out_valid_o,
    output logic [    HTID_W-1:0] read_out_htid_o,

    // refused bursts and bad stash targets
    output logic    [IO_PORTS-1:0] err_valid_o,
    output rb_err_t [IO_PORTS-1:0] err_o
);

  logic [IO_PORTS-1:0]                 wdata_cmd_valid;
  logic [IO_PORTS-1:0]                 wdata_cmd_ready;
  logic [IO_PORTS-1:0]                 rdata_cmd_valid;
  logic [IO_PORTS-1:0]                 rdata_cmd_ready;
  logic [IO_PORTS-1:0]                 wdone_valid;
  logic [IO_PORTS-1:0]                 port_wr_valid;
  logic [IO_PORTS-1:0]                 port_wr_ready;
  logic [IO_PORTS-1:0][    HTID_W-1:0] port_wr_htid;
  logic [IO_PORTS-1:0][LINE_BYTES-1:0] port_wr_strb;
  logic [IO_PORTS-1:0][ LINE_BITS-1:0] port_wr_data;
  logic [IO_PORTS-1:0]                 port_rd_valid;
  logic [IO_PORTS-1:0]                 port_rd_ready;
  logic [IO_PORTS-1:0][    HTID_W-1:0] port_rd_htid;

  // COMMANDS
  // One command per cycle for all ports. A port whose command queue is full holds up the others
  // only until its own AXI master drains it.
  always_comb begin
    for (int p = 0; p < IO_PORTS; p++) begin
      wdata_cmd_valid[p] = cmd_valid_i && cmd_i.write && cmd_i.port == IO_W'(p);
      rdata_cmd_valid[p] = cmd_valid_i && !cmd_i.write && cmd_i.port == IO_W'(p);
      wdone_valid[p]     = wdone_valid_i && wdone_port_i == IO_W'(p);
    end
  end

  assign cmd_ready_o = cmd_i.write ? wdata_cmd_ready[cmd_i.port] : rdata_cmd_ready[cmd_i.port];

  // PORTS
  for (genvar p = 0; p < IO_PORTS; p++) begin : g_port
    rb_io_port #(
        .PORT(p)
    ) u_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .slice_id_i       (slice_id_i),
        .open_i           (open_i),
        .awvalid_i        (awvalid_i[p]),
        .awready_o        (awready_o[p]),
        .awid_i           (awid_i[p]),
        .awaddr_i         (awaddr_i[p]),
        .awlen_i          (awlen_i[p]),
        .awsize_i         (awsize_i[p]),
        .awburst_i        (awburst_i[p]),
        .awlock_i         (awlock_i[p]),
        .awuser_i         (awuser_i[p]),
        .wvalid_i         (wvalid_i[p]),
        .wready_o         (wready_o[p]),
        .wdata_i          (wdata_i[p]),
        .wstrb_i          (wstrb_i[p]),
        .wlast_i          (wlast_i[p]),
        .bvalid_o         (bvalid_o[p]),
        .bready_i         (bready_i[p]),
        .bid_o            (bid_o[p]),
        .bresp_o          (bresp_o[p]),
        .arvalid_i        (arvalid_i[p]),
        .arready_o        (arready_o[p]),
        .arid_i           (arid_i[p]),
        .araddr_i         (araddr_i[p]),
        .arlen_i          (arlen_i[p]),
        .arsize_i         (arsize_i[p]),
        .arburst_i        (arburst_i[p]),
        .arlock_i         (arlock_i[p]),
        .rvalid_o         (rvalid_o[p]),
        .rready_i         (rready_i[p]),
        .rid_o            (rid_o[p]),
        .rdata_o          (rdata_o[p]),
        .rresp_o          (rresp_o[p]),
        .rlast_o          (rlast_o[p]),
        .req_valid_o      (req_valid_o[p]),
        .req_next_o       (req_next_o[p]),
        .req_o            (req_o[p]),
        .req_ready_i      (req_ready_i[p]),
        .wdata_cmd_valid_i(wdata_cmd_valid[p]),
        .wdata_cmd_ready_o(wdata_cmd_ready[p]),
        .wdata_cmd_slot_i (cmd_i.slot),
        .wdata_cmd_htid_i (cmd_i.htid),
        .buf_wr_valid_o   (port_wr_valid[p]),
        .buf_wr_ready_i   (port_wr_ready[p]),
        .buf_wr_htid_o    (port_wr_htid[p]),
        .buf_wr_strb_o    (port_wr_strb[p]),
        .buf_wr_data_o    (port_wr_data[p]),
        .rdata_cmd_valid_i(rdata_cmd_valid[p]),
        .rdata_cmd_ready_o(rdata_cmd_ready[p]),
        .rdata_cmd_slot_i (cmd_i.slot),
        .rdata_cmd_htid_i (cmd_i.htid),
        .rdata_cmd_err_i  (cmd_i.err),
        .buf_rd_valid_o   (port_rd_valid[p]),
        .buf_rd_ready_i   (port_rd_ready[p]),
        .buf_rd_htid_o    (port_rd_htid[p]),
        .buf_rd_data_i    (buf_rd_data_i),
        .wdone_valid_i    (wdone_valid[p]),
        .wdone_slot_i     (wdone_slot_i),
        .err_valid_o      (err_valid_o[p]),
        .err_o            (err_o[p])
    );
  end

  // DATA BUFFER WRITES
  logic                wr_any;
  logic [IO_PORTS-1:0] wr_grant;
  logic [    IO_W-1:0] wr_port;
  logic                wr_take;

  rb_rr_arb #(
      .N(IO_PORTS)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (port_wr_valid),
      .advance_i(wr_take),
      .valid_o  (wr_any),
      .grant_o  (wr_grant),
      .idx_o    (wr_port)
  );

  assign buf_wr_valid_o = wr_any;
  assign buf_wr_htid_o  = port_wr_htid[wr_port];
  assign buf_wr_strb_o  = port_wr_strb[wr_port];
  assign buf_wr_data_o  = port_wr_data[wr_port];
  assign port_wr_ready  = wr_grant & {IO_PORTS{buf_wr_ready_i}};
  assign wr_take        = wr_any && buf_wr_ready_i;

  // DATA BUFFER READS
  // Read data comes back on the shared bus a cycle after the grant, and only the granted port
  // takes it.
  logic                rd_any;
  logic [IO_PORTS-1:0] rd_grant;
  logic [    IO_W-1:0] rd_port;
  logic                rd_take;

  rb_rr_arb #(
      .N(IO_PORTS)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (port_rd_valid),
      .advance_i(rd_take),
      .valid_o  (rd_any),
      .grant_o  (rd_grant),
      .idx_o    (rd_port)
  );

  assign buf_rd_valid_o = rd_any;
  assign buf_rd_htid_o  = port_rd_htid[rd_port];
  assign port_rd_ready  = rd_grant & {IO_PORTS{buf_rd_ready_i}};
  assign rd_take        = rd_any && buf_rd_ready_i;

  // HANDSHAKE EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_valid_o   <= 1'b0;
      read_out_valid_o <= 1'b0;
    end else begin
      landed_valid_o   <= wr_take;
      read_out_valid_o <= rd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      landed_htid_o <= buf_wr_htid_o;
      landed_strb_o <= buf_wr_strb_o;
    end
    if (rd_take) read_out_htid_o <= buf_rd_htid_o;
  end

  `include "rb_assert.svh"
  `RB_ASSERT_HANDSHAKE(a_cmd_held, cmd_valid_i, cmd_ready_o, cmd_i)
  `RB_ASSERT_IMPL(a_cmd_port_exists, cmd_valid_i, 32'(cmd_i.port) < IO_PORTS)
  `RB_ASSERT(a_one_write_grant, $onehot0(port_wr_ready))
  `RB_ASSERT(a_one_read_grant, $onehot0(port_rd_ready))
  `RB_ASSERT_KNOWN(a_events_known, {landed_valid_o, read_out_valid_o})

endmodule
