#include "testbench.h"

#include "foreign_home.h"

namespace rb {

Checker& checker() {
  static Checker instance;
  return instance;
}

// Verilator gives a port of W bits the smallest of 8, 16, 32 or 64 bits, or 32-bit words
constexpr int expected_capacity(int width) {
  return width <= 8 ? 8 : width <= 16 ? 16 : width <= 32 ? 32 : width <= 64 ? 64 : 32 * ((width + 31) / 32);
}
template <class T>
constexpr int capacity() {
  return 8 * int(sizeof(T));
}
static_assert(capacity<decltype(Vrb_home_slice::req_flit_i)>() == expected_capacity(ReqFlit::WIDTH),
              "REQ flit width differs from the design's");
static_assert(capacity<decltype(Vrb_home_slice::snp_flit_o)>() == expected_capacity(SnpFlit::WIDTH),
              "SNP flit width differs from the design's");
static_assert(capacity<decltype(Vrb_home_slice::rsp_in_flit_i)>() == expected_capacity(RspFlit::WIDTH),
              "RSP flit width differs from the design's");
static_assert(capacity<decltype(Vrb_home_slice::dat_in_flit_i)>() == expected_capacity(DatFlit::WIDTH),
              "DAT flit width differs from the design's");

MeshConfig MeshConfig::plain(int latency) {
  MeshConfig mesh;
  for (ChannelConfig* channel : {&mesh.req, &mesh.rsp_in, &mesh.dat_in, &mesh.snp, &mesh.rsp_out, &mesh.dat_out,
                                 &mesh.direct})
    *channel = ChannelConfig{latency, 0, 0, 0, 0};
  return mesh;
}

MeshConfig MeshConfig::congested(int latency) {
  MeshConfig mesh;
  for (ChannelConfig* channel : {&mesh.req, &mesh.rsp_in, &mesh.dat_in, &mesh.snp, &mesh.rsp_out, &mesh.dat_out,
                                 &mesh.direct})
    *channel = ChannelConfig{latency, 0.3, 12, 0.2, 0.25};
  return mesh;
}

Testbench::Testbench(VerilatedContext* context, uint64_t seed, unsigned slice)
    : memory(random_), context_(context), random_(seed), slice_(slice) {
  dut_ = std::make_unique<Vrb_home_slice>(context_);
  for (int agent = 0; agent < AGENTS; agent++) agents.push_back(new Agent(agent, *this));
  reference_ = std::make_unique<Reference>(memory, agents, slice_);
  for (int port = 0; port < IO_PORTS; port++) {
    IoMaster* master = new IoMaster(port, random_);
    master->on_read_beat = [this](int, uint64_t pa, int bytes, const LineData& data, bool first) {
      reference_->io_read_beat(pa, bytes, data, first);
    };
    master->on_write_done = [this](int, const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines) {
      reference_->io_write_done(lines);
    };
    master->on_write_issued = [this](int port, const IoBurst& burst,
                                     const std::map<uint64_t, std::pair<uint64_t, LineData>>& lines) {
      reference_->io_write_issued(port, lines, burst.stash, burst.target);
    };
    io.push_back(master);
  }
  reserved_requests_in_mesh_.assign(AGENTS, 0);
  reserved_grants_in_mesh_.assign(AGENTS, 0);
  shared_requests_in_mesh_.assign(AGENTS, 0);
  shared_returns_in_mesh_.assign(AGENTS, 0);
  shared_grants_in_mesh_.assign(AGENTS, 0);
  memory.slice = slice_;
  req_.label = "REQ";
  rsp_in_.label = "RSP in";
  dat_in_.label = "DAT in";
  snp_.label = "SNP";
  rsp_out_.label = "RSP out";
  dat_out_.label = "DAT out";

  // Inbound deliveries at the home
  req_.on_overrun = [](const Packet<ReqFlit>& packet, uint64_t) {
    checker().note("REQ in with no link credit: %s", packet.flit.str().c_str());
  };
  req_.on_deliver = [this](const Packet<ReqFlit>& packet, uint64_t now) {
    if (packet.flit.opcode == ReqOp::CREDIT_RETURN) {
      checker().note("REQ in: %s", packet.flit.str().c_str());
      if (!packet.meta.ignored) shared_returns_in_mesh_[packet.meta.src] -= packet.flit.count;
      return;
    }
    if (packet.meta.credited) {
      if (packet.meta.shared_credit) {
        shared_requests_in_mesh_[packet.meta.src]--;
      } else {
        reserved_requests_in_mesh_[packet.meta.src]--;
      }
    }
    requests_accepted++;
    checker().note("REQ in: %s", packet.flit.str().c_str());
    reference_->request_arrived(packet.meta.request, now);
    if (on_request) on_request(packet.flit, packet.meta);
  };
  rsp_in_.on_deliver = [this](const Packet<RspFlit>& packet, uint64_t now) {
    checker().note("RSP in: %s", packet.flit.str().c_str());
    if (packet.flit.opcode == RspOp::COMP_ACK && packet.meta.stash_target)
      reference_->stash_ack_arrived(packet.meta.src, packet.meta.line, now);
    else if (packet.flit.opcode == RspOp::COMP_ACK)
      reference_->close_arrived(packet.meta.request, now);
    if (packet.flit.opcode == RspOp::SNP_RESP && packet.meta.offer)
      reference_->offer_arrived(packet.meta.src, packet.meta.line, now);
    if (on_rsp_in) on_rsp_in(packet.flit, packet.meta);
  };
  dat_in_.on_deliver = [this](const Packet<DatFlit>& packet, uint64_t now) {
    checker().note("DAT in: %s line %010llx", packet.flit.str().c_str(), (unsigned long long)packet.meta.line);
    reference_->data_arrived(packet.flit, packet.meta.line);
    if (packet.flit.opcode == DatOp::COPY_BACK) reference_->close_arrived(packet.meta.request, now);
    if (on_dat_in) on_dat_in(packet.flit, packet.meta);
  };

  // Outbound deliveries at the agents
  snp_.on_deliver = [this](const Packet<SnpFlit>& packet, uint64_t) {
    agents[packet.dst]->receive_snoop(packet.flit, packet.meta);
  };
  rsp_out_.on_deliver = [this](const Packet<RspFlit>& packet, uint64_t) { deliver_rsp(packet.flit, packet.meta); };
  dat_out_.on_deliver = [this](const Packet<DatFlit>& packet, uint64_t) {
    comp_data++;
    if (on_dat_out) on_dat_out(packet.flit);
    agents[packet.dst]->receive_dat(packet.flit, packet.meta);
  };
  direct_.on_deliver = [this](const Packet<DatFlit>& packet, uint64_t) {
    comp_data++;
    agents[packet.dst]->receive_dat(packet.flit, packet.meta);
  };

  memory.on_read_accept = [this](uint64_t pa) { reference_->memory_read(pa); };
  memory.on_read_data = [this](uint64_t pa, bool error) { reference_->memory_read_data(pa, error); };
  memory.on_write_response = [this](uint64_t pa, bool error) { reference_->memory_write_response(pa, error); };

  configure(MeshConfig::plain(4));
}

Testbench::~Testbench() {
  dut_->final();
  for (Agent* agent : agents) delete agent;
  for (IoMaster* master : io) delete master;
}

void Testbench::configure(const MeshConfig& mesh) {
  mesh_ = mesh;
  req_.config = mesh.req;
  rsp_in_.config = mesh.rsp_in;
  dat_in_.config = mesh.dat_in;
  snp_.config = mesh.snp;
  rsp_out_.config = mesh.rsp_out;
  dat_out_.config = mesh.dat_out;
  direct_.config = mesh.direct;
}

void Testbench::extra_link_credits(int snp, int rsp, int dat) {
  snp_.extra_credits = snp;
  rsp_out_.extra_credits = rsp;
  dat_out_.extra_credits = dat;
}

void Testbench::reset(int cycles) {
  in_reset_ = true;
  reset_start = now_;
  req_.reset();
  rsp_in_.reset();
  dat_in_.reset();
  snp_.reset();
  rsp_out_.reset();
  dat_out_.reset();
  direct_.reset();
  memory.reset();
  for (Agent* agent : agents) agent->reset();
  for (IoMaster* master : io) master->reset();
  reference_->reset();
  std::fill(reserved_requests_in_mesh_.begin(), reserved_requests_in_mesh_.end(), 0);
  std::fill(reserved_grants_in_mesh_.begin(), reserved_grants_in_mesh_.end(), 0);
  std::fill(shared_requests_in_mesh_.begin(), shared_requests_in_mesh_.end(), 0);
  std::fill(shared_returns_in_mesh_.begin(), shared_returns_in_mesh_.end(), 0);
  std::fill(shared_grants_in_mesh_.begin(), shared_grants_in_mesh_.end(), 0);
  apb_ = ApbState();
  reset_edge_ = now_ > 0 && dut_->rst_ni != 0;
  dut_->rst_ni = 0;
  dut_->eval();
  for (int i = 0; i < cycles; i++) cycle();
  in_reset_ = false;
  reset_done = now_;
  last_progress_ = now_;
}

// SENDING
void Testbench::send_req(int agent, const ReqFlit& flit, const Meta& meta) {
  if (meta.past_link_credit) {
    req_.send_past_credit(agent, flit, meta, now_);
    return;
  }
  if (flit.opcode == ReqOp::CREDIT_RETURN) {
    shared_returns_in_mesh_[agent] += flit.count;
  } else if (meta.credited) {
    if (meta.shared_credit) {
      shared_requests_in_mesh_[agent]++;
    } else {
      reserved_requests_in_mesh_[agent]++;
    }
  }
  req_.send(agent, flit, meta, now_, random_);
}

void Testbench::send_past_credit(int agent, const ReqFlit& flit, uint64_t at) {
  Meta meta;
  meta.credited = false;
  meta.past_link_credit = true;
  req_.send_past_credit_at(agent, flit, meta, now_, at);
}

void Testbench::send_past_credit(int agent, const RspFlit& flit, uint64_t at) {
  Meta meta;
  meta.past_link_credit = true;
  rsp_in_.send_past_credit_at(agent, flit, meta, now_, at);
}

void Testbench::send_past_credit(int agent, const DatFlit& flit, uint64_t at) {
  Meta meta;
  meta.past_link_credit = true;
  dat_in_.send_past_credit_at(agent, flit, meta, now_, at);
}

long Testbench::credits_returned(Inbound channel) const {
  return channel == Inbound::REQ ? req_.returned() : channel == Inbound::RSP ? rsp_in_.returned() : dat_in_.returned();
}

long Testbench::credited_flits(Inbound channel) const {
  return channel == Inbound::REQ ? req_.taken() : channel == Inbound::RSP ? rsp_in_.taken() : dat_in_.taken();
}

long Testbench::past_credit_flits(Inbound channel) const {
  return channel == Inbound::REQ   ? req_.overruns()
         : channel == Inbound::RSP ? rsp_in_.overruns()
                                   : dat_in_.overruns();
}

void Testbench::send_bad_credit_return(int agent, unsigned count) {
  ReqFlit flit;
  flit.opcode = ReqOp::CREDIT_RETURN;
  flit.src = unsigned(agent);
  flit.count = count;
  Meta meta;
  meta.shared_credit = true;
  meta.credited = false;
  meta.ignored = true;
  req_.send(agent, flit, meta, now_, random_);
}

void Testbench::send_rsp(int agent, const RspFlit& flit, const Meta& meta) {
  if (meta.foreign) {
    if (foreign_home)
      foreign_home->receive_rsp(agent, flit, meta);
    else
      checker().error("agent %d: %s for a home of another slice, which the test has not set up", agent,
                      flit.str().c_str());
    return;
  }
  rsp_in_.send(agent, flit, meta, now_ + mesh_.turnaround, random_);
}

void Testbench::send_dat(int agent, const DatFlit& flit, const Meta& meta) {
  dat_in_.send(agent, flit, meta, now_ + mesh_.turnaround, random_);
}

void Testbench::send_direct(int agent, int target, const DatFlit& flit, const Meta& meta) {
  direct_.send(agent, target, flit, meta, now_ + mesh_.turnaround, random_);
}

void Testbench::deliver_rsp(const RspFlit& flit, const Meta& meta) {
  if (flit.opcode == RspOp::CREDIT_GRANT) {
    if (flit.shared_credit) {
      shared_grants_in_mesh_[flit.agent] -= flit.count;
    } else {
      reserved_grants_in_mesh_[flit.agent] -= flit.count;
    }
  }
  agents[flit.agent]->receive_rsp(flit, meta);
}

// CYCLE
void Testbench::drive() {
  Vrb_home_slice& dut = *dut_;
  dut.rst_ni = !in_reset_;
  dut.slice_id_i = slice_;

  // Mesh in
  req_offer_ = in_reset_ ? nullptr : req_.drive(now_, random_);
  rsp_offer_ = in_reset_ ? nullptr : rsp_in_.drive(now_, random_);
  dat_offer_ = in_reset_ ? nullptr : dat_in_.drive(now_, random_);
  dut.req_valid_i = req_offer_ != nullptr;
  to_port(dut.req_flit_i, req_offer_ ? req_offer_->flit.pack() : Bits(), ReqFlit::WIDTH);
  dut.rsp_in_valid_i = rsp_offer_ != nullptr;
  to_port(dut.rsp_in_flit_i, rsp_offer_ ? rsp_offer_->flit.pack() : Bits(), RspFlit::WIDTH);
  dut.dat_in_valid_i = dat_offer_ != nullptr;
  to_port(dut.dat_in_flit_i, dat_offer_ ? dat_offer_->flit.pack() : Bits(), DatFlit::WIDTH);

  // Mesh out credits
  dut.snp_lcrd_i = !in_reset_ && snp_.drive(random_);
  dut.rsp_out_lcrd_i = !in_reset_ && rsp_out_.drive(random_);
  dut.dat_out_lcrd_i = !in_reset_ && dat_out_.drive(random_);

  // Memory
  MemoryDrive idle;
  const MemoryDrive& memory_drive = in_reset_ ? idle : memory.drive(now_);
  dut.mem_arready_i = memory_drive.arready;
  dut.mem_awready_i = memory_drive.awready;
  dut.mem_wready_i = memory_drive.wready;
  dut.mem_rvalid_i = memory_drive.rvalid;
  dut.mem_rid_i = memory_drive.rid;
  dut.mem_rresp_i = memory_drive.rresp;
  dut.mem_rlast_i = memory_drive.rlast;
  Bits data;
  data.set_words(0, memory_drive.rdata.data(), LINE_WORDS);
  to_port(dut.mem_rdata_i, data, LINE_BITS);
  dut.mem_bvalid_i = memory_drive.bvalid;
  dut.mem_bid_i = memory_drive.bid;
  dut.mem_bresp_i = memory_drive.bresp;

  // I/O masters
  Bits aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_user, w_data, w_strb, ar_id, ar_addr, ar_len, ar_size, ar_burst;
  unsigned aw_valid = 0, aw_lock = 0, w_valid = 0, w_last = 0, b_ready = 0, ar_valid = 0, ar_lock = 0, r_ready = 0;
  for (int port = 0; port < IO_PORTS && !in_reset_; port++) {
    const IoMaster::Drive& master = io[port]->drive();
    aw_valid |= unsigned(master.awvalid) << port;
    aw_lock |= unsigned(master.awlock) << port;
    w_valid |= unsigned(master.wvalid) << port;
    w_last |= unsigned(master.wlast) << port;
    b_ready |= unsigned(master.bready) << port;
    ar_valid |= unsigned(master.arvalid) << port;
    ar_lock |= unsigned(master.arlock) << port;
    r_ready |= unsigned(master.rready) << port;
    aw_id.set(port * IO_ID_W, IO_ID_W, master.awid);
    aw_addr.set(port * PA_W, PA_W, master.awaddr);
    aw_len.set(port * 8, 8, master.awlen);
    aw_size.set(port * 3, 3, master.awsize);
    aw_burst.set(port * 2, 2, master.awburst);
    aw_user.set(port * IO_USER_W, IO_USER_W, master.awuser);
    w_data.set_words(port * LINE_BITS, master.wdata.data(), LINE_WORDS);
    w_strb.set(port * LINE_BYTES, LINE_BYTES, master.wstrb);
    ar_id.set(port * IO_ID_W, IO_ID_W, master.arid);
    ar_addr.set(port * PA_W, PA_W, master.araddr);
    ar_len.set(port * 8, 8, master.arlen);
    ar_size.set(port * 3, 3, master.arsize);
    ar_burst.set(port * 2, 2, master.arburst);
  }
  dut.io_awvalid_i = aw_valid;
  dut.io_awlock_i = aw_lock;
  dut.io_wvalid_i = w_valid;
  dut.io_wlast_i = w_last;
  dut.io_bready_i = b_ready;
  dut.io_arvalid_i = ar_valid;
  dut.io_arlock_i = ar_lock;
  dut.io_rready_i = r_ready;
  to_port(dut.io_awid_i, aw_id, IO_PORTS * IO_ID_W);
  to_port(dut.io_awaddr_i, aw_addr, IO_PORTS * PA_W);
  to_port(dut.io_awlen_i, aw_len, IO_PORTS * 8);
  to_port(dut.io_awsize_i, aw_size, IO_PORTS * 3);
  to_port(dut.io_awburst_i, aw_burst, IO_PORTS * 2);
  to_port(dut.io_awuser_i, aw_user, IO_PORTS * IO_USER_W);
  to_port(dut.io_wdata_i, w_data, IO_PORTS * LINE_BITS);
  to_port(dut.io_wstrb_i, w_strb, IO_PORTS * LINE_BYTES);
  to_port(dut.io_arid_i, ar_id, IO_PORTS * IO_ID_W);
  to_port(dut.io_araddr_i, ar_addr, IO_PORTS * PA_W);
  to_port(dut.io_arlen_i, ar_len, IO_PORTS * 8);
  to_port(dut.io_arsize_i, ar_size, IO_PORTS * 3);
  to_port(dut.io_arburst_i, ar_burst, IO_PORTS * 2);

  // APB
  dut.apb_psel_i = apb_.busy;
  dut.apb_penable_i = apb_.busy && apb_.enable;
  dut.apb_pwrite_i = apb_.write;
  dut.apb_paddr_i = apb_.address;
  dut.apb_pwdata_i = apb_.data;
  if (in_reset_ && probe_reset) drive_reset_probe();
}

// Transfers offered on every input while the slice is in reset, none of which it may take
void Testbench::drive_reset_probe() {
  Vrb_home_slice& dut = *dut_;
  ReqFlit request;
  request.opcode = ReqOp::READ_SHARED;
  request.src = unsigned(random_.range(0, AGENTS - 1));
  request.addr = pa_of(random_.next() & ((1ULL << LINE_W) - 1), slice_);
  request.shared_credit = true;
  RspFlit ack;
  ack.opcode = RspOp::COMP_ACK;
  ack.htid = unsigned(random_.range(0, TRACKERS - 1));
  DatFlit data;
  data.opcode = DatOp::COPY_BACK;
  data.htid = ack.htid;
  dut.req_valid_i = 1;
  to_port(dut.req_flit_i, request.pack(), ReqFlit::WIDTH);
  dut.rsp_in_valid_i = 1;
  to_port(dut.rsp_in_flit_i, ack.pack(), RspFlit::WIDTH);
  dut.dat_in_valid_i = 1;
  to_port(dut.dat_in_flit_i, data.pack(), DatFlit::WIDTH);
  dut.snp_lcrd_i = 1;
  dut.rsp_out_lcrd_i = 1;
  dut.dat_out_lcrd_i = 1;
  dut.mem_arready_i = dut.mem_awready_i = dut.mem_wready_i = 1;
  dut.mem_rvalid_i = dut.mem_bvalid_i = 1;
  dut.mem_rlast_i = 1;
  dut.mem_rresp_i = dut.mem_bresp_i = AXI_SLVERR;
  const unsigned all_ports = (1u << IO_PORTS) - 1;
  dut.io_awvalid_i = dut.io_wvalid_i = dut.io_arvalid_i = all_ports;
  dut.io_bready_i = dut.io_rready_i = all_ports;
  dut.io_wlast_i = all_ports;
  dut.apb_psel_i = 1;
  dut.apb_penable_i = 1;
  dut.apb_pwrite_i = 1;
  dut.apb_paddr_i = 0x004;
  dut.apb_pwdata_i = 0;
}

void Testbench::sample_and_step() {
  Vrb_home_slice& dut = *dut_;
  dut.clk_i = 0;
  dut.eval();

  // Outputs as the clock edge sees them
  bool req_credit = dut.req_lcrd_o, rsp_credit = dut.rsp_in_lcrd_o, dat_credit = dut.dat_in_lcrd_o;
  bool snp_valid = dut.snp_valid_o, rsp_valid = dut.rsp_out_valid_o, dat_valid = dut.dat_out_valid_o;
  SnpFlit snp = snp_valid ? SnpFlit::unpack(from_port(dut.snp_flit_o)) : SnpFlit();
  RspFlit rsp = rsp_valid ? RspFlit::unpack(from_port(dut.rsp_out_flit_o)) : RspFlit();
  DatFlit dat = dat_valid ? DatFlit::unpack(from_port(dut.dat_out_flit_o)) : DatFlit();
  MemorySample memory_sample;
  memory_sample.arvalid = dut.mem_arvalid_o;
  memory_sample.arid = dut.mem_arid_o;
  memory_sample.araddr = dut.mem_araddr_o;
  memory_sample.arlen = dut.mem_arlen_o;
  memory_sample.arsize = dut.mem_arsize_o;
  memory_sample.arburst = dut.mem_arburst_o;
  memory_sample.rready = dut.mem_rready_o;
  memory_sample.awvalid = dut.mem_awvalid_o;
  memory_sample.awid = dut.mem_awid_o;
  memory_sample.awaddr = dut.mem_awaddr_o;
  memory_sample.awlen = dut.mem_awlen_o;
  memory_sample.awsize = dut.mem_awsize_o;
  memory_sample.awburst = dut.mem_awburst_o;
  memory_sample.wvalid = dut.mem_wvalid_o;
  from_port(dut.mem_wdata_o).get_words(0, memory_sample.wdata.data(), LINE_WORDS);
  memory_sample.wstrb = dut.mem_wstrb_o;
  memory_sample.wlast = dut.mem_wlast_o;
  memory_sample.bready = dut.mem_bready_o;
  bool apb_ready = dut.apb_pready_o;
  uint32_t apb_data = dut.apb_prdata_o;
  bool apb_error = dut.apb_pslverr_o;
  irq = dut.irq_o;
  bool io_ready = dut.io_awready_o || dut.io_wready_o || dut.io_arready_o;
  bool io_valid = dut.io_bvalid_o || dut.io_rvalid_o;
  std::vector<IoMaster::Sample> io_sample(IO_PORTS);
  {
    Bits b_id = from_port(dut.io_bid_o), b_resp = from_port(dut.io_bresp_o), r_id = from_port(dut.io_rid_o);
    Bits r_resp = from_port(dut.io_rresp_o), r_data = from_port(dut.io_rdata_o);
    for (int port = 0; port < IO_PORTS; port++) {
      IoMaster::Sample& sample = io_sample[port];
      sample.awready = (dut.io_awready_o >> port) & 1;
      sample.wready = (dut.io_wready_o >> port) & 1;
      sample.arready = (dut.io_arready_o >> port) & 1;
      sample.bvalid = (dut.io_bvalid_o >> port) & 1;
      sample.rvalid = (dut.io_rvalid_o >> port) & 1;
      sample.rlast = (dut.io_rlast_o >> port) & 1;
      sample.bid = unsigned(b_id.get(port * IO_ID_W, IO_ID_W));
      sample.bresp = unsigned(b_resp.get(port * 2, 2));
      sample.rid = unsigned(r_id.get(port * IO_ID_W, IO_ID_W));
      sample.rresp = unsigned(r_resp.get(port * 2, 2));
      r_data.get_words(port * LINE_BITS, sample.rdata.data(), LINE_WORDS);
    }
  }

  dut.clk_i = 1;
  dut.eval();

  // Every valid, credit and READY output, apb_pready_o and irq_o are low from the first cycle of reset. At
  // power-up the simulator sees no falling edge of rst_ni before its first evaluation, so the flops reset only at
  // the first clock edge and the check starts a cycle later.
  if (in_reset_ && (reset_edge_ || now_ > reset_start)) {
    std::string active;
    const std::pair<bool, const char*> outputs[] = {
        {req_credit, "req_lcrd"},          {rsp_credit, "rsp_in_lcrd"},       {dat_credit, "dat_in_lcrd"},
        {snp_valid, "snp_valid"},          {rsp_valid, "rsp_out_valid"},      {dat_valid, "dat_out_valid"},
        {memory_sample.arvalid, "mem_arvalid"}, {memory_sample.awvalid, "mem_awvalid"},
        {memory_sample.wvalid, "mem_wvalid"},   {memory_sample.rready, "mem_rready"},
        {memory_sample.bready, "mem_bready"},   {io_ready, "an I/O READY"},   {io_valid, "an I/O VALID"},
        {apb_ready, "apb_pready"},         {irq, "irq"}};
    for (auto& [high, name] : outputs)
      if (high) active += std::string(" ") + name;
    if (!active.empty())
      checker().error("outputs active in cycle %llu of reset:%s", (unsigned long long)(now_ - reset_start),
                      active.c_str());
  }
  if (in_reset_) return;

  // Nothing opens before the filter sweep can have ended
  if (now_ + 2 < reset_done + SWEEP_CYCLES) {
    if (req_credit || rsp_credit || dat_credit || io_ready)
      checker().error("link credit or I/O READY %llu cycles after reset, before the %d-cycle sweep can end",
                      (unsigned long long)(now_ - reset_done), SWEEP_CYCLES);
    if (rsp_valid && rsp.opcode == RspOp::CREDIT_GRANT)
      checker().error("CreditGrant %llu cycles after reset, before the %d-cycle sweep can end",
                      (unsigned long long)(now_ - reset_done), SWEEP_CYCLES);
  }
  check_unused_fields(snp_valid, snp, rsp_valid, rsp, dat_valid, dat);

  // Mesh in
  req_.step(req_credit, now_);
  rsp_in_.step(rsp_credit, now_);
  dat_in_.step(dat_credit, now_);

  // Mesh out
  if (snp_valid) checker().note("SNP out: %s", snp.str().c_str());
  if (rsp_valid) checker().note("RSP out: %s", rsp.str().c_str());
  if (dat_valid) checker().note("DAT out: %s", dat.str().c_str());
  if (memory_sample.arvalid && memory.drive_state().arready)
    checker().note("AR: id %u addr %012llx", memory_sample.arid, (unsigned long long)memory_sample.araddr);
  if (memory_sample.awvalid && memory.drive_state().awready)
    checker().note("AW: id %u addr %012llx", memory_sample.awid, (unsigned long long)memory_sample.awaddr);
  if (snp_valid) reference_->snoop_emitted(snp, now_);
  if (snp_valid && on_snoop) on_snoop(snp);
  if (rsp_valid) {
    if (rsp.opcode == RspOp::CREDIT_GRANT) {
      if (rsp.agent < unsigned(AGENTS)) {
        if (rsp.shared_credit) {
          shared_grants_in_mesh_[rsp.agent] += rsp.count;
        } else {
          reserved_grants_in_mesh_[rsp.agent] += rsp.count;
        }
      }
    } else if (rsp.opcode != RspOp::COMP && rsp.opcode != RspOp::DATA_PULL && rsp.opcode != RspOp::STASH_DONE) {
      checker().error("RSP out carries %s", rsp.str().c_str());
    }
  }
  if (dat_valid && dat.opcode != DatOp::COMP_DATA) checker().error("DAT out carries %s", dat.str().c_str());
  snp_.step(snp_valid, snp, int(snp.tgt), Meta(), now_, random_);
  rsp_out_.step(rsp_valid, rsp, int(rsp.agent), Meta(), now_, random_);
  dat_out_.step(dat_valid, dat, int(dat.agent), Meta(), now_, random_);

  memory.step(memory_sample, now_);
  for (int port = 0; port < IO_PORTS; port++) io[port]->step(io_sample[port]);

  // APB
  if (apb_.busy) {
    if (!apb_.enable) {
      apb_.enable = true;
    } else if (apb_ready) {
      apb_.busy = false;
      apb_.read = apb_data;
      apb_.error = apb_error;
    }
  }

  // Agents
  snp_.deliver(now_);
  rsp_out_.deliver(now_);
  dat_out_.deliver(now_);
  direct_.deliver(now_);
  for (Agent* agent : agents) agent->tick();
  if (foreign_home) foreign_home->tick();
}

void Testbench::check_credits() {
  long shared = 0;
  for (int agent = 0; agent < AGENTS; agent++) {
    int reserved = agents[agent]->reserved_credits() + reserved_requests_in_mesh_[agent] +
                   reserved_grants_in_mesh_[agent];
    if (reserved > RESERVED_CREDITS)
      checker().error("agent %d: %d reserved credits held or in flight, more than %d (credit created)", agent,
                      reserved, RESERVED_CREDITS);

    // The home counts a shared credit as unused from its grant until the request or return reaches it
    int unused = agents[agent]->shared_credits() + shared_requests_in_mesh_[agent] + shared_returns_in_mesh_[agent] +
                 shared_grants_in_mesh_[agent];
    if (unused > SHARED_HELD_MAX)
      checker().error("agent %d: %d unused shared credits, more than %d", agent, unused, SHARED_HELD_MAX);
    shared += unused;
  }
  if (shared > SHARED_POOL)
    checker().error("%ld shared credits held or in flight, more than the pool of %d (credit created)", shared,
                    SHARED_POOL);
}

// Fields a message does not use must be zero
void Testbench::check_unused_fields(bool snp_valid, const SnpFlit& snp, bool rsp_valid, const RspFlit& rsp,
                                    bool dat_valid, const DatFlit& dat) {
  if (snp_valid) {
    bool forward = snp.opcode == SnpOp::SHARED_FWD || snp.opcode == SnpOp::UNIQUE_FWD;
    if (snp.opcode == SnpOp::NONE)
      checker().error("SNP with opcode %u", unsigned(snp.opcode));
    if (!forward && (snp.fwd_agent || snp.fwd_txn_id)) checker().error("non-forward snoop with forward fields: %s", snp.str().c_str());
  }
  if (rsp_valid) {
    bool bad = false;
    switch (rsp.opcode) {
      case RspOp::COMP: bad = rsp.fwd_failed || rsp.shared_credit || rsp.count; break;
      case RspOp::DATA_PULL: bad = rsp.state != Moesi::I || rsp.fwd_failed || rsp.err || rsp.shared_credit || rsp.count; break;
      case RspOp::STASH_DONE:
        bad = rsp.state != Moesi::I || rsp.fwd_failed || rsp.err || rsp.shared_credit || rsp.count;
        break;
      case RspOp::CREDIT_GRANT:
        bad = rsp.htid || rsp.txn_id || rsp.state != Moesi::I || rsp.fwd_failed || rsp.err || rsp.count == 0;
        break;
      default: break;
    }
    if (bad) checker().error("RSP out with a field its message does not use, or a zero count: %s", rsp.str().c_str());
  }
  if (dat_valid && dat.opcode == DatOp::COMP_DATA && dat.poison && dat.state == Moesi::M)
    checker().error("DAT out: poisoned CompData granting M: %s", dat.str().c_str());
}

void Testbench::cycle() {
  checker().now = now_;
  drive();
  sample_and_step();
  if (context_->gotError()) checker().error("design assertion failed, see the message above");
  if (!in_reset_) {
    check_credits();
    if ((now_ & 1023) == 0) reference_->sweep(now_);

    // Watchdog
    long waiting = 0;
    for (Agent* agent : agents) waiting += long(agent->queued() + agent->outstanding());
    long io_done = 0;
    for (IoMaster* master : io) {
      waiting += long(master->busy());
      io_done += master->reads_done + master->writes_done;
    }
    if (io_done != io_done_) last_progress_ = now_;
    io_done_ = io_done;
    if (waiting == 0) {
      last_progress_ = now_;
    } else if (now_ - last_progress_ > watchdog) {
      std::string stuck;
      for (Agent* agent : agents)
        if (stuck.empty() && (agent->queued() || agent->outstanding())) stuck = agent->describe();
      for (IoMaster* master : io)
        if (stuck.empty() && master->busy())
          stuck = "I/O port " + std::to_string(master->port()) + ": " + std::to_string(master->busy()) +
                  " bursts waiting or open";
      checker().error("watchdog: no completion for %llu cycles while %ld requests wait or are outstanding (%s)",
                      (unsigned long long)watchdog, waiting, stuck.c_str());
      last_progress_ = now_;
    }
    if (now_ == reset_done + SWEEP_CYCLES + 1000) {
      int missing = 0;
      for (Agent* agent : agents) missing += agent->reserved_granted == 0;
      if (missing)
        checker().error("%d agents have no request credit %d cycles after reset", missing, SWEEP_CYCLES + 1000);
    }
  }
  now_++;
}

bool Testbench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !checker().failed(); i++) cycle();
  return !checker().failed();
}

bool Testbench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = now_;
  while (!done()) {
    if (checker().failed()) return false;
    if (now_ - start >= limit) {
      checker().error("%s did not happen within %llu cycles", what, (unsigned long long)limit);
      return false;
    }
    cycle();
  }
  return !checker().failed();
}

bool Testbench::quiet() const {
  for (Agent* agent : agents)
    if (agent->queued() || agent->outstanding() || agent->shared_credits() || agent->held_acks()) return false;
  for (IoMaster* master : io)
    if (master->busy()) return false;
  return req_.pending() == 0 && rsp_in_.pending() == 0 && dat_in_.pending() == 0 && snp_.pending() == 0 &&
         rsp_out_.pending() == 0 && dat_out_.pending() == 0 && direct_.pending() == 0 && memory.outstanding() == 0 &&
         reference_->outstanding() == 0 && (!foreign_home || foreign_home->quiet()) && reference_->open_stashes() == 0;
}

void Testbench::stop_traffic() {
  for (Agent* agent : agents) {
    agent->config.request_rate = 0;
    agent->backlog.clear();
  }
}

bool Testbench::drain(uint64_t limit) {
  stop_traffic();
  if (!run_until([this] { return quiet(); }, limit, "draining every request")) return false;
  if (!run(300)) return false;
  if (!quiet()) checker().error("traffic after the drain");
  for (Agent* agent : agents)
    if (agent->reserved_credits() != RESERVED_CREDITS)
      checker().error("agent %d holds %d reserved credits after the drain, expected %d (credit lost)", agent->id(),
                      agent->reserved_credits(), RESERVED_CREDITS);
  if (req_.credits() != LINK_CREDITS || rsp_in_.credits() != LINK_CREDITS || dat_in_.credits() != LINK_CREDITS)
    checker().error("link credits held by the mesh after the drain: REQ %d, RSP %d, DAT %d, expected %d each",
                    req_.credits(), rsp_in_.credits(), dat_in_.credits(), LINK_CREDITS);
  if (checker().failed()) return false;

  // An idle port may keep the one shared credit it holds, so the ports' credits are counted first
  int ports_held = 0;
  bool ports_used = false;
  for (IoMaster* master : io) ports_used |= master->ar_taken + master->aw_taken > 0;
  if (ports_used && !port_credits(ports_held)) return false;
  int expected = SHARED_POOL - ports_held;
  bool whole = AGENTS * SHARED_HELD_MAX >= expected ? collect_pool(expected) : fill_pool(expected);
  if (!whole) return false;
  reference_->sweep(now_);
  reference_->final_checks();
  return !checker().failed();
}

// POOL CHECK
// A new line in a set with free ways, so a read of it needs no victim
uint64_t Testbench::fresh_line(std::vector<int>& load, std::set<uint64_t>& taken) {
  uint64_t line = 0;
  for (long tries = 0;; tries++) {
    line = random_.next() & ((1ULL << LINE_W) - 1);
    if (load[set_of(line)] >= FILTER_WAYS / 2 && tries < 10000) continue;
    if (reference_->known(line) || taken.count(line)) continue;
    bool held = false;
    for (Agent* other : agents) held |= other->busy(line);
    if (!held) break;
  }
  load[set_of(line)]++;
  taken.insert(line);
  return line;
}

// No port shows how many shared credits it holds, so each is seen through a partition cap. Port p and agent p go
// alone into a partition with a cap of 1, every other agent into partition 0, and the probe agents ask for shared
// credits. A port's unused credit is charged to its partition, so an agent is granted one only if its port holds
// none. Raising each cap to 2 must then grant every probe agent exactly one more, which shows that its demand was
// seen. Maps and caps are restored afterwards.
bool Testbench::port_credits(int& held) {
  constexpr uint32_t REG_PART_CAP = 0x060;
  const int first_partition = PARTITIONS - IO_PORTS;
  const int map_words = (AGENTS + 7) / 8;
  static_assert(IO_PORTS <= 8 && AGENTS >= IO_PORTS, "the probe agents sit in the first map word");

  // Registers as the test left them
  std::vector<uint32_t> agent_map(map_words), cap(PARTITIONS);
  for (int word = 0; word < map_words; word++) agent_map[word] = apb_read(REG_AGENT_MAP + 4 * word);
  uint32_t io_map = apb_read(REG_IO_MAP);
  for (int partition = 0; partition < PARTITIONS; partition++) cap[partition] = apb_read(REG_PART_CAP + 4 * partition);

  // Probe partitions
  uint32_t probe_map = 0;
  for (int port = 0; port < IO_PORTS; port++) probe_map |= uint32_t(first_partition + port) << (4 * port);
  for (int word = 0; word < map_words; word++) apb_write(REG_AGENT_MAP + 4 * word, word ? 0 : probe_map);
  apb_write(REG_IO_MAP, probe_map);
  for (int port = 0; port < IO_PORTS; port++) apb_write(REG_PART_CAP + 4 * (first_partition + port), 1);
  if (!run(AGENTS + IO_PORTS + 4)) return false;

  // Settled once the probe agents are idle, no grant is on its way to them, and their credits stay the same
  auto settle_probe = [&](const char* what) {
    std::vector<int> last;
    uint64_t since = now_;
    return run_until(
        [&] {
          std::vector<int> current;
          bool busy = false;
          for (int port = 0; port < IO_PORTS; port++) {
            Agent* agent = agents[port];
            busy |= agent->queued() || agent->outstanding() || shared_grants_in_mesh_[port] ||
                    reserved_grants_in_mesh_[port];
            current.push_back(agent->shared_credits());
          }
          if (busy || current != last) {
            last = current;
            since = now_;
          }
          return now_ - since >= 300;
        },
        5000, what);
  };

  std::vector<int> load = reference_->filter_load();
  std::set<uint64_t> taken;
  for (int port = 0; port < IO_PORTS; port++) {
    agents[port]->hold_shared = true;
    agents[port]->enqueue(QueuedRequest{fresh_line(load, taken), false, ReqOp::READ_SHARED});
  }
  if (!settle_probe("probe agents asking for shared credits under a cap of 1")) return false;
  std::vector<int> granted(IO_PORTS);
  std::string each;
  held = 0;
  for (int port = 0; port < IO_PORTS; port++) {
    granted[port] = agents[port]->shared_credits();
    if (granted[port] > 1)
      checker().error("agent %d was granted %d shared credits in a partition with a cap of 1", port, granted[port]);
    held += 1 - granted[port];
    each += " " + std::to_string(1 - granted[port]);
  }
  for (int port = 0; port < IO_PORTS; port++) apb_write(REG_PART_CAP + 4 * (first_partition + port), 2);
  if (!settle_probe("probe agents asking for shared credits under a cap of 2")) return false;
  for (int port = 0; port < IO_PORTS; port++)
    if (agents[port]->shared_credits() != granted[port] + 1)
      checker().error("raising the cap of port %d's partition from 1 to 2 granted agent %d %d more shared credits, "
                      "expected 1", port, port, agents[port]->shared_credits() - granted[port]);
  if (checker().failed()) return false;
  printf("shared credits held by the I/O ports after the drain:%s\n", each.c_str());

  // Credits back, registers restored
  for (int port = 0; port < IO_PORTS; port++) agents[port]->hold_shared = false;
  if (!run_until([this] { return quiet(); }, 20000, "returning the probe agents' credits")) return false;
  for (int word = 0; word < map_words; word++) apb_write(REG_AGENT_MAP + 4 * word, agent_map[word]);
  apb_write(REG_IO_MAP, io_map);
  for (int partition = 0; partition < PARTITIONS; partition++) apb_write(REG_PART_CAP + 4 * partition, cap[partition]);
  return run(AGENTS + IO_PORTS + 4);
}

// After a drain every agent sends one read with demand set and keeps the shared credits it is granted. The home
// grants while the pool has room, so the agents must end up holding every credit the ports do not hold. Caps must
// be at least the pool.
bool Testbench::collect_pool(int expected) {
  std::vector<int> load = reference_->filter_load();
  std::set<uint64_t> taken;
  for (Agent* agent : agents) {
    agent->hold_shared = true;
    agent->enqueue(QueuedRequest{fresh_line(load, taken), false, ReqOp::READ_SHARED});
  }
  auto held = [this] {
    int total = 0;
    for (Agent* agent : agents) total += agent->shared_credits();
    return total;
  };
  if (!run_until([&] { return held() >= expected; }, 4 * SHARED_POOL + 2000, "collecting the shared pool")) {
    checker().error("agents with demand collected %d of the %d shared credits that the ports do not hold after the "
                    "drain (credit lost)", held(), expected);
    return false;
  }
  if (!run(100)) return false;
  if (held() != expected) {
    checker().error("agents with demand collected %d shared credits after the drain, expected %d, the pool of %d less "
                    "the %d the ports hold", held(), expected, SHARED_POOL, SHARED_POOL - expected);
    return false;
  }
  printf("shared pool whole after the drain: %d credits collected, %d held by the ports\n", held(),
         SHARED_POOL - expected);

  for (Agent* agent : agents) agent->hold_shared = false;
  if (!run_until([this] { return quiet(); }, 20000, "returning the shared pool")) return false;
  return run(100);
}

// Where the agents cannot hold the pool, at most 15 unused credits each, the rest must be seen as shared entries in
// use. CompAcks are held in the mesh, so completed reads keep their trackers, while the agents spend every credit
// on new reads that then wait in request-buffer entries. Once nothing moves and every agent still has reads
// queued, the pool has no free credit left. Unused shared credits plus waiting shared reads must then make up the
// pool less the ports' credits, and each agent's reserved credits plus its waiting reserved reads must make up four.
bool Testbench::fill_pool(int expected) {
  std::vector<int> load = reference_->filter_load();
  std::set<uint64_t> taken;
  const int per_agent = (TRACKERS + REQ_ENTRIES) / AGENTS + 16;
  for (Agent* agent : agents) {
    agent->hold_shared = true;
    for (int i = 0; i < per_agent; i++)
      agent->backlog.push_back(QueuedRequest{fresh_line(load, taken), false, ReqOp::READ_SHARED});
  }
  hold_rsp_in(true);

  // Settled once completions, issues and held credits stay the same for a while
  auto signature = [this] {
    std::vector<long> values = {reference_->completions(), long(req_.pending())};
    for (Agent* agent : agents) {
      values.push_back(agent->issued);
      values.push_back(agent->shared_credits());
      values.push_back(agent->reserved_credits());
    }
    return values;
  };
  const uint64_t still = 1000;
  std::vector<long> last = signature();
  uint64_t since = now_;
  if (!run_until(
          [&] {
            std::vector<long> current = signature();
            if (current != last) {
              last = current;
              since = now_;
            }
            return now_ - since >= still;
          },
          40000, "the request buffer filling up"))
    return false;

  long unused = 0, waiting_shared = 0;
  for (int a = 0; a < AGENTS; a++) {
    Agent* agent = agents[a];
    if (agent->queued() == 0)
      checker().error("agent %d ran out of reads before the request buffer filled, so the pool check is void", a);
    unused += agent->shared_credits() + shared_grants_in_mesh_[a] + shared_returns_in_mesh_[a] +
              shared_requests_in_mesh_[a];
    waiting_shared += reference_->waiting(a, true);
    long reserved = agent->reserved_credits() + reserved_grants_in_mesh_[a] + reserved_requests_in_mesh_[a] +
                    reference_->waiting(a, false);
    if (reserved != RESERVED_CREDITS)
      checker().error("agent %d: %ld reserved credits held, in flight or in waiting reads with the buffer full, "
                      "expected %d", a, reserved, RESERVED_CREDITS);
  }
  if (waiting_shared == 0) checker().error("no shared read waited for a tracker, so the pool check is void");
  if (unused + waiting_shared != expected)
    checker().error("with the request buffer full, %ld unused shared credits and %ld waiting shared reads make %ld, "
                    "not the pool of %d less the %d the ports hold", unused, waiting_shared, unused + waiting_shared,
                    SHARED_POOL, SHARED_POOL - expected);
  if (checker().failed()) return false;
  printf("shared pool whole with the request buffer full: %ld unused credits, %ld waiting reads and %d held by the "
         "ports\n", unused, waiting_shared, SHARED_POOL - expected);

  hold_rsp_in(false);
  stop_traffic();
  for (Agent* agent : agents) agent->hold_shared = false;
  if (!run_until([this] { return quiet(); }, 40000, "releasing the full request buffer")) return false;
  return run(100);
}

// REGISTERS
void Testbench::apb_write(uint32_t address, uint32_t data) {
  apb_ = ApbState{true, false, true, address, data, 0, false};
  run_until([this] { return !apb_.busy; }, 100, "APB write");
  if (apb_.error) {
    checker().error("APB write to %03x answered with PSLVERR", address);
    return;
  }

  // The reference's copy of the registers that stash decisions read
  if (address >= REG_AGENT_MAP && address < REG_AGENT_MAP + 4 * 8 && address % 4 == 0) {
    for (int k = 0; k < 8; k++) {
      int agent = int(address - REG_AGENT_MAP) / 4 * 8 + k;
      if (agent < AGENTS) reference_->agent_partition(agent, int((data >> (4 * k)) & 7));
    }
  } else if (address == REG_IO_MAP) {
    for (int port = 0; port < IO_PORTS; port++) reference_->io_partition(port, int((data >> (4 * port)) & 7));
  } else if (address == REG_STASH_CROSS) {
    reference_->stash_cross(data);
  }
}

bool Testbench::check_stash_counters() {
  const std::pair<StashCount, uint32_t> counters[] = {{StashCount::PLACED, REG_STASH_PLACED},
                                                      {StashCount::DECLINED, REG_STASH_DECLINED},
                                                      {StashCount::DROPPED, REG_STASH_DROPPED}};
  const char* names[] = {"STASH_PLACED", "STASH_DECLINED", "STASH_DROPPED"};
  for (auto& [kind, base] : counters) {
    for (int partition = 0; partition < PARTITIONS; partition++) {
      uint32_t read = apb_read(base + 4 * partition);
      uint32_t expected = uint32_t(reference_->stash_count(kind, partition));
      if (read != expected)
        checker().error("%s[%d] reads %u, expected %u", names[int(kind)], partition, read, expected);
    }
  }
  return !checker().failed();
}

uint32_t Testbench::apb_read(uint32_t address) {
  apb_ = ApbState{true, false, false, address, 0, 0, false};
  run_until([this] { return !apb_.busy; }, 100, "APB read");
  if (apb_.error) checker().error("APB read of %03x answered with PSLVERR", address);
  return apb_.read;
}

}  // namespace rb
