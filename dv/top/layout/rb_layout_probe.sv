// Builds each mesh flit from separate field inputs so the testbench can check its bit layout.
module rb_layout_probe
  import rb_pkg::*;
(
  // REQ
  input  logic [3:0]           req_opcode_i,
  input  logic [AGENT_W-1:0]   req_src_i,
  input  logic [TXN_W-1:0]     req_txn_id_i,
  input  logic [PA_W-1:0]      req_addr_i,
  input  logic                 req_shared_credit_i,
  input  logic                 req_demand_i,
  input  logic [2:0]           req_atomic_op_i,
  input  logic [1:0]           req_atomic_size_i,
  input  logic [COUNT_W-1:0]   req_count_i,
  output rb_req_flit_t         req_o,
  output logic [STASH_TGT_W-1:0] req_stash_tgt_o,

  // SNP
  input  logic [2:0]           snp_opcode_i,
  input  logic [AGENT_W-1:0]   snp_tgt_i,
  input  logic [HTID_W-1:0]    snp_htid_i,
  input  logic [PA_W-1:OFFSET_W] snp_addr_i,
  input  logic [AGENT_W-1:0]   snp_fwd_agent_i,
  input  logic [TXN_W-1:0]     snp_fwd_txn_id_i,
  output rb_snp_flit_t         snp_o,

  // RSP
  input  logic [2:0]           rsp_opcode_i,
  input  logic [AGENT_W-1:0]   rsp_agent_i,
  input  logic [HTID_W-1:0]    rsp_htid_i,
  input  logic [TXN_W-1:0]     rsp_txn_id_i,
  input  logic [2:0]           rsp_state_i,
  input  logic                 rsp_fwd_failed_i,
  input  logic                 rsp_err_i,
  input  logic                 rsp_shared_credit_i,
  input  logic [COUNT_W-1:0]   rsp_count_i,
  output rb_rsp_flit_t         rsp_o,
  output logic                 rsp_stash_accept_o,

  // DAT
  input  logic [1:0]           dat_opcode_i,
  input  logic [AGENT_W-1:0]   dat_agent_i,
  input  logic [HTID_W-1:0]    dat_htid_i,
  input  logic [TXN_W-1:0]     dat_txn_id_i,
  input  logic [2:0]           dat_state_i,
  input  logic                 dat_dirty_i,
  input  logic                 dat_poison_i,
  input  logic [LINE_BITS-1:0] dat_data_i,
  output rb_dat_flit_t         dat_o
);

  always_comb begin
    req_o               = '0;
    req_o.opcode        = rb_req_op_e'(req_opcode_i);
    req_o.src           = req_src_i;
    req_o.txn_id        = req_txn_id_i;
    req_o.addr          = req_addr_i;
    req_o.shared_credit = req_shared_credit_i;
    req_o.demand        = req_demand_i;
    req_o.atomic_op     = rb_atomic_op_e'(req_atomic_op_i);
    req_o.atomic_size   = req_atomic_size_i;
    req_o.count         = req_count_i;
  end

  always_comb begin
    snp_o            = '0;
    snp_o.opcode     = rb_snp_op_e'(snp_opcode_i);
    snp_o.tgt        = snp_tgt_i;
    snp_o.htid       = snp_htid_i;
    snp_o.addr       = snp_addr_i;
    snp_o.fwd_agent  = snp_fwd_agent_i;
    snp_o.fwd_txn_id = snp_fwd_txn_id_i;
  end

  always_comb begin
    rsp_o               = '0;
    rsp_o.opcode        = rb_rsp_op_e'(rsp_opcode_i);
    rsp_o.agent         = rsp_agent_i;
    rsp_o.htid          = rsp_htid_i;
    rsp_o.txn_id        = rsp_txn_id_i;
    rsp_o.state         = rb_moesi_e'(rsp_state_i);
    rsp_o.fwd_failed    = rsp_fwd_failed_i;
    rsp_o.err           = rsp_err_i;
    rsp_o.shared_credit = rsp_shared_credit_i;
    rsp_o.count         = rsp_count_i;
  end

  // Stash fields through the package's own accessors
  assign req_stash_tgt_o    = req_stash_tgt(req_o);
  assign rsp_stash_accept_o = rsp_stash_accept(rsp_o);

  always_comb begin
    dat_o            = '0;
    dat_o.hdr.opcode = rb_dat_op_e'(dat_opcode_i);
    dat_o.hdr.agent  = dat_agent_i;
    dat_o.hdr.htid   = dat_htid_i;
    dat_o.hdr.txn_id = dat_txn_id_i;
    dat_o.hdr.state  = rb_moesi_e'(dat_state_i);
    dat_o.hdr.dirty  = dat_dirty_i;
    dat_o.hdr.poison = dat_poison_i;
    dat_o.data       = dat_data_i;
  end

endmodule
