#include <cstdio>

#include "Vrb_layout_probe.h"
#include "../check.h"
#include "../flits.h"

using namespace rb;

namespace rb {
Checker& checker() {
  static Checker instance;
  return instance;
}
}  // namespace rb

namespace {

uint64_t field(Random& random, int width) { return width >= 64 ? random.next() : random.next() & ((1ULL << width) - 1); }

template <class F>
void compare(const char* label, const F& ours, const Bits& theirs, int width, long round) {
  Bits packed = ours.pack();
  for (int bit = 0; bit < width; bit++) {
    if (packed.get(bit, 1) != theirs.get(bit, 1)) {
      checker().error("%s flit %ld: bit %d is %llu in the testbench and %llu in the package (%s)", label, round, bit,
                      (unsigned long long)packed.get(bit, 1), (unsigned long long)theirs.get(bit, 1),
                      ours.str().c_str());
      return;
    }
  }
  if (!(F::unpack(theirs) == ours)) checker().error("%s flit %ld: unpacking does not give the fields back", label, round);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Vrb_layout_probe probe(context.get());
  Random random(1);

  // Port widths follow the package for this build
  static_assert(8 * sizeof(probe.req_o) >= ReqFlit::WIDTH && 8 * sizeof(probe.req_o) < ReqFlit::WIDTH + 32, "REQ");
  static_assert(8 * sizeof(probe.dat_o) >= DatFlit::WIDTH && 8 * sizeof(probe.dat_o) < DatFlit::WIDTH + 32, "DAT");

  const long rounds = 2000;
  for (long round = 0; round < rounds && !checker().failed(); round++) {
    ReqFlit req;
    req.opcode = ReqOp(field(random, 4));
    req.src = unsigned(field(random, AGENT_W));
    req.txn_id = unsigned(field(random, TXN_W));
    req.addr = field(random, PA_W);
    req.shared_credit = field(random, 1);
    req.demand = field(random, 1);
    req.atomic_op = AtomicOp(field(random, 3));
    req.atomic_size = unsigned(field(random, 2));
    req.count = unsigned(field(random, COUNT_W));
    // A StashOnce carries its target over the atomic and count bits, so the probe gets them from the target
    if (is_stash_once(req.opcode) || random.chance(0.1)) {
      req.opcode = random.chance(0.5) ? ReqOp::STASH_ONCE_SHARED : ReqOp::STASH_ONCE_UNIQUE;
      req.stash_tgt = unsigned(field(random, STASH_TGT_W));
      req.atomic_op = AtomicOp::ADD;
      req.atomic_size = req.count = 0;
    }
    const unsigned low_bits = is_stash_once(req.opcode) ? req.stash_tgt
                                                        : (unsigned(req.atomic_op) << 6) | (req.atomic_size << 4) | req.count;
    probe.req_opcode_i = unsigned(req.opcode);
    probe.req_src_i = req.src;
    probe.req_txn_id_i = req.txn_id;
    probe.req_addr_i = req.addr;
    probe.req_shared_credit_i = req.shared_credit;
    probe.req_demand_i = req.demand;
    probe.req_atomic_op_i = (low_bits >> 6) & 7;
    probe.req_atomic_size_i = (low_bits >> 4) & 3;
    probe.req_count_i = low_bits & 15;

    SnpFlit snp;
    snp.opcode = SnpOp(field(random, 3));
    snp.tgt = unsigned(field(random, AGENT_W));
    snp.htid = unsigned(field(random, HTID_W));
    snp.addr = field(random, PA_W - OFFSET_W);
    snp.fwd_agent = unsigned(field(random, AGENT_W));
    snp.fwd_txn_id = unsigned(field(random, TXN_W));
    probe.snp_opcode_i = unsigned(snp.opcode);
    probe.snp_tgt_i = snp.tgt;
    probe.snp_htid_i = snp.htid;
    probe.snp_addr_i = snp.addr;
    probe.snp_fwd_agent_i = snp.fwd_agent;
    probe.snp_fwd_txn_id_i = snp.fwd_txn_id;

    RspFlit rsp;
    rsp.opcode = RspOp(field(random, 3));
    rsp.agent = unsigned(field(random, AGENT_W));
    rsp.htid = unsigned(field(random, HTID_W));
    rsp.txn_id = unsigned(field(random, TXN_W));
    rsp.state = Moesi(field(random, 3));
    rsp.fwd_failed = field(random, 1);
    rsp.err = field(random, 1);
    if (rsp.opcode == RspOp::SNP_RESP)
      rsp.stash_accept = field(random, 1);
    else
      rsp.shared_credit = field(random, 1);
    rsp.count = unsigned(field(random, COUNT_W));
    probe.rsp_opcode_i = unsigned(rsp.opcode);
    probe.rsp_agent_i = rsp.agent;
    probe.rsp_htid_i = rsp.htid;
    probe.rsp_txn_id_i = rsp.txn_id;
    probe.rsp_state_i = unsigned(rsp.state);
    probe.rsp_fwd_failed_i = rsp.fwd_failed;
    probe.rsp_err_i = rsp.err;
    probe.rsp_shared_credit_i = rsp.shared_credit || rsp.stash_accept;
    probe.rsp_count_i = rsp.count;

    DatFlit dat;
    dat.opcode = DatOp(field(random, 2));
    dat.agent = unsigned(field(random, AGENT_W));
    dat.htid = unsigned(field(random, HTID_W));
    dat.txn_id = unsigned(field(random, TXN_W));
    dat.state = Moesi(field(random, 3));
    dat.dirty = field(random, 1);
    dat.poison = field(random, 1);
    for (auto& word : dat.data) word = random.next();
    probe.dat_opcode_i = unsigned(dat.opcode);
    probe.dat_agent_i = dat.agent;
    probe.dat_htid_i = dat.htid;
    probe.dat_txn_id_i = dat.txn_id;
    probe.dat_state_i = unsigned(dat.state);
    probe.dat_dirty_i = dat.dirty;
    probe.dat_poison_i = dat.poison;
    Bits data;
    data.set_words(0, dat.data.data(), LINE_WORDS);
    to_port(probe.dat_data_i, data, LINE_BITS);

    probe.eval();
    compare("REQ", req, from_port(probe.req_o), ReqFlit::WIDTH, round);
    compare("SNP", snp, from_port(probe.snp_o), SnpFlit::WIDTH, round);
    compare("RSP", rsp, from_port(probe.rsp_o), RspFlit::WIDTH, round);
    compare("DAT", dat, from_port(probe.dat_o), DatFlit::WIDTH, round);
    if (is_stash_once(req.opcode) && probe.req_stash_tgt_o != req.stash_tgt)
      checker().error("REQ flit %ld: req_stash_tgt gives %u, the testbench packed target %u", round,
                      unsigned(probe.req_stash_tgt_o), req.stash_tgt);
    if (rsp.opcode == RspOp::SNP_RESP && bool(probe.rsp_stash_accept_o) != rsp.stash_accept)
      checker().error("RSP flit %ld: rsp_stash_accept gives %u, the testbench packed %d", round,
                      unsigned(probe.rsp_stash_accept_o), rsp.stash_accept);
  }
  probe.final();
  bool pass = !checker().failed();
  printf("%s layout agents=%d htid_w=%d widths REQ %d SNP %d RSP %d DAT %d%s%s\n", pass ? "PASS" : "FAIL", AGENTS,
         HTID_W, ReqFlit::WIDTH, SnpFlit::WIDTH, RspFlit::WIDTH, DatFlit::WIDTH, pass ? "" : ": ",
         pass ? "" : checker().first().c_str());
  return pass ? 0 : 1;
}
