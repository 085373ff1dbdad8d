#pragma once

#include <functional>
#include <memory>
#include <set>
#include <vector>

#include "Vrb_home_slice.h"
#include "agent.h"
#include "axi_memory.h"
#include "io_master.h"
#include "mesh.h"
#include "reference.h"

namespace rb {

class ForeignHome;

struct MeshConfig {
  ChannelConfig req, rsp_in, dat_in, snp, rsp_out, dat_out, direct;
  int turnaround = 1;  // agent's reply delay t

  // Fixed latency L, no extra delay and no backpressure
  static MeshConfig plain(int latency);
  // Latency L with random extra delay, stalls and withheld credits on every channel
  static MeshConfig congested(int latency);
};

class Testbench : public AgentHost {
 public:
  Testbench(VerilatedContext* context, uint64_t seed, unsigned slice);
  ~Testbench() override;

  // Setup
  void configure(const MeshConfig& mesh);
  void extra_link_credits(int snp, int rsp, int dat);
  void reset(int cycles = 8);

  // Running
  void cycle();
  bool run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool quiet() const;
  bool drain(uint64_t limit = 200000);
  void stop_traffic();
  void hold_rsp_out(bool hold) { rsp_out_.held = hold; }
  void hold_rsp_in(bool hold) { rsp_in_.held = hold; }
  void hold_dat_in(bool hold) { dat_in_.held = hold; }
  // Snoops on their way to agents and forwarded CompData on their way to requesters
  long snoops_in_flight() const { return snp_.pending() + direct_.pending(); }
  // A CreditReturn that the agent's own count does not follow, for the home to reject
  void send_bad_credit_return(int agent, unsigned count);
  int rsp_out_home_credits() const { return rsp_out_.home_credits(); }
  int req_link_credits() const { return req_.credits(); }
  long req_pending() const { return req_.pending(); }
  long req_overruns() const { return req_.overruns(); }

  // Link credits of the inbound channels, for tests that count them
  enum class Inbound { REQ, RSP, DAT };
  // A raw flit the mesh offers with no link credit, from cycle at, in the first cycle it holds none
  void send_past_credit(int agent, const ReqFlit& flit, uint64_t at);
  void send_past_credit(int agent, const RspFlit& flit, uint64_t at);
  void send_past_credit(int agent, const DatFlit& flit, uint64_t at);
  long credits_returned(Inbound channel) const;  // lcrd pulses since reset
  long credited_flits(Inbound channel) const;    // flits the mesh sent against a credit since reset
  long past_credit_flits(Inbound channel) const;
  // The pulses are counted by the test, and a credit beyond LINK_CREDITS no longer stops the run at once
  void count_inbound_credits() { req_.strict = rsp_in_.strict = dat_in_.strict = false; }
  // req_lcrd_o as the last clock edge left it, which is what the next cycle shows
  bool req_credit_output() const { return dut_->req_lcrd_o; }

  // Registers
  static constexpr uint32_t REG_AGENT_MAP = 0x080, REG_IO_MAP = 0x0C0, REG_STASH_CROSS = 0x0C4,
                            REG_STASH_PLACED = 0x180, REG_STASH_DECLINED = 0x1A0, REG_STASH_DROPPED = 0x1C0;
  void apb_write(uint32_t address, uint32_t data);
  uint32_t apb_read(uint32_t address);
  // STASH_PLACED, STASH_DECLINED and STASH_DROPPED of every partition against the reference, once it is quiet
  bool check_stash_counters();

  // AgentHost
  uint64_t now() const override { return now_; }
  Random& random() override { return random_; }
  Reference& reference() override { return *reference_; }
  unsigned slice() const override { return slice_; }
  void send_req(int agent, const ReqFlit& flit, const Meta& meta) override;
  void send_rsp(int agent, const RspFlit& flit, const Meta& meta) override;
  void send_dat(int agent, const DatFlit& flit, const Meta& meta) override;
  void send_direct(int agent, int target, const DatFlit& flit, const Meta& meta) override;
  void progress() override { last_progress_ = now_; }

  std::vector<Agent*> agents;
  std::vector<IoMaster*> io;
  AxiMemory memory;
  uint64_t watchdog = 4000;   // cycles without a completion while requests wait
  uint64_t reset_done = 0;    // first cycle out of reset
  uint64_t reset_start = 0;
  bool irq = false;
  bool probe_reset = false;  // drive every input active while rst_ni is low
  std::function<void(const SnpFlit&)> on_snoop;  // every snoop as the home sends it
  std::function<void(const ReqFlit&, const Meta&)> on_request;  // every REQ flit as the home takes it
  std::function<void(const RspFlit&, const Meta&)> on_rsp_in;   // every RSP flit as the home takes it
  std::function<void(const DatFlit&, const Meta&)> on_dat_in;   // every DAT flit as the home takes it
  std::function<void(const DatFlit&)> on_dat_out;               // every DAT flit the home sends, as it arrives
  ForeignHome* foreign_home = nullptr;           // takes the RSP flits that answer its own offers

  // Counters for the measured targets
  long requests_accepted = 0;  // request flits taken by the home, credit returns excluded
  long comp_data = 0;          // CompData flits that reached agents

 private:
  void drive();
  void sample_and_step();
  void check_credits();
  bool port_credits(int& held);
  bool collect_pool(int expected);
  bool fill_pool(int expected);
  uint64_t fresh_line(std::vector<int>& load, std::set<uint64_t>& taken);
  void drive_reset_probe();
  void check_unused_fields(bool snp_valid, const SnpFlit& snp, bool rsp_valid, const RspFlit& rsp, bool dat_valid,
                           const DatFlit& dat);
  void deliver_rsp(const RspFlit& flit, const Meta& meta);

  VerilatedContext* context_;
  std::unique_ptr<Vrb_home_slice> dut_;
  Random random_;
  unsigned slice_;
  uint64_t now_ = 0;
  uint64_t last_progress_ = 0;
  long io_done_ = 0;
  bool in_reset_ = false;
  bool reset_edge_ = false;  // rst_ni fell from high at the last reset, never at power-up
  std::unique_ptr<Reference> reference_;
  MeshConfig mesh_;

  InboundChannel<ReqFlit> req_;
  InboundChannel<RspFlit> rsp_in_;
  InboundChannel<DatFlit> dat_in_;
  OutboundChannel<SnpFlit> snp_;
  OutboundChannel<RspFlit> rsp_out_;
  OutboundChannel<DatFlit> dat_out_;
  DirectChannel<DatFlit> direct_;

  const Packet<ReqFlit>* req_offer_ = nullptr;
  const Packet<RspFlit>* rsp_offer_ = nullptr;
  const Packet<DatFlit>* dat_offer_ = nullptr;

  // Credits in flight, for conservation
  std::vector<int> reserved_requests_in_mesh_;
  std::vector<int> reserved_grants_in_mesh_;
  std::vector<int> shared_requests_in_mesh_;
  std::vector<int> shared_returns_in_mesh_;
  std::vector<int> shared_grants_in_mesh_;

  // APB master
  struct ApbState {
    bool busy = false;
    bool enable = false;
    bool write = false;
    uint32_t address = 0, data = 0, read = 0;
    bool error = false;
  } apb_;
};

}  // namespace rb
