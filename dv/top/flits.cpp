#include "flits.h"

#include <cstdio>

namespace rb {

// REQ
Bits ReqFlit::pack() const {
  Bits bits;
  Packer(bits, WIDTH)
      .put(unsigned(opcode), 4)
      .put(src, AGENT_W)
      .put(txn_id, TXN_W)
      .put(addr, PA_W)
      .put(shared_credit, 1)
      .put(demand, 1);
  if (is_stash_once(opcode)) {
    bits.set(0, STASH_TGT_W, stash_tgt);
  } else {
    bits.set(COUNT_W + 2, 3, unsigned(atomic_op));
    bits.set(COUNT_W, 2, atomic_size);
    bits.set(0, COUNT_W, count);
  }
  return bits;
}

ReqFlit ReqFlit::unpack(const Bits& bits) {
  Unpacker in(bits, WIDTH);
  ReqFlit flit;
  flit.opcode = ReqOp(in.take(4));
  flit.src = unsigned(in.take(AGENT_W));
  flit.txn_id = unsigned(in.take(TXN_W));
  flit.addr = in.take(PA_W);
  flit.shared_credit = in.take(1);
  flit.demand = in.take(1);
  if (is_stash_once(flit.opcode)) {
    flit.stash_tgt = unsigned(in.take(STASH_TGT_W));
  } else {
    flit.atomic_op = AtomicOp(in.take(3));
    flit.atomic_size = unsigned(in.take(2));
    flit.count = unsigned(in.take(COUNT_W));
  }
  return flit;
}

bool ReqFlit::operator==(const ReqFlit& o) const {
  return opcode == o.opcode && src == o.src && txn_id == o.txn_id && addr == o.addr &&
         shared_credit == o.shared_credit && demand == o.demand && atomic_op == o.atomic_op &&
         atomic_size == o.atomic_size && count == o.count && stash_tgt == o.stash_tgt;
}

std::string ReqFlit::str() const {
  char text[200];
  snprintf(text, sizeof(text), "%s src=%u txn=%u addr=%012llx %s demand=%d count=%u", name(opcode), src, txn_id,
           (unsigned long long)addr, shared_credit ? "shared" : "reserved", demand, count);
  std::string result = text;
  if (is_stash_once(opcode)) result += " target=" + std::to_string(stash_tgt);
  return result;
}

// SNP
Bits SnpFlit::pack() const {
  Bits bits;
  Packer(bits, WIDTH)
      .put(unsigned(opcode), 3)
      .put(tgt, AGENT_W)
      .put(htid, HTID_W)
      .put(addr, PA_W - OFFSET_W)
      .put(fwd_agent, AGENT_W)
      .put(fwd_txn_id, TXN_W);
  return bits;
}

SnpFlit SnpFlit::unpack(const Bits& bits) {
  Unpacker in(bits, WIDTH);
  SnpFlit flit;
  flit.opcode = SnpOp(in.take(3));
  flit.tgt = unsigned(in.take(AGENT_W));
  flit.htid = unsigned(in.take(HTID_W));
  flit.addr = in.take(PA_W - OFFSET_W);
  flit.fwd_agent = unsigned(in.take(AGENT_W));
  flit.fwd_txn_id = unsigned(in.take(TXN_W));
  return flit;
}

bool SnpFlit::operator==(const SnpFlit& o) const {
  return opcode == o.opcode && tgt == o.tgt && htid == o.htid && addr == o.addr && fwd_agent == o.fwd_agent &&
         fwd_txn_id == o.fwd_txn_id;
}

std::string SnpFlit::str() const {
  char text[200];
  snprintf(text, sizeof(text), "%s tgt=%u htid=%u addr=%012llx fwd=%u/%u", name(opcode), tgt, htid,
           (unsigned long long)(addr << OFFSET_W), fwd_agent, fwd_txn_id);
  return text;
}

// RSP
Bits RspFlit::pack() const {
  Bits bits;
  Packer(bits, WIDTH)
      .put(unsigned(opcode), 3)
      .put(agent, AGENT_W)
      .put(htid, HTID_W)
      .put(txn_id, TXN_W)
      .put(unsigned(state), 3)
      .put(fwd_failed, 1)
      .put(err, 1)
      .put(opcode == RspOp::SNP_RESP ? stash_accept : shared_credit, 1)
      .put(count, COUNT_W);
  return bits;
}

RspFlit RspFlit::unpack(const Bits& bits) {
  Unpacker in(bits, WIDTH);
  RspFlit flit;
  flit.opcode = RspOp(in.take(3));
  flit.agent = unsigned(in.take(AGENT_W));
  flit.htid = unsigned(in.take(HTID_W));
  flit.txn_id = unsigned(in.take(TXN_W));
  flit.state = Moesi(in.take(3));
  flit.fwd_failed = in.take(1);
  flit.err = in.take(1);
  if (flit.opcode == RspOp::SNP_RESP) {
    flit.stash_accept = in.take(1);
  } else {
    flit.shared_credit = in.take(1);
  }
  flit.count = unsigned(in.take(COUNT_W));
  return flit;
}

bool RspFlit::operator==(const RspFlit& o) const {
  return opcode == o.opcode && agent == o.agent && htid == o.htid && txn_id == o.txn_id && state == o.state &&
         fwd_failed == o.fwd_failed && err == o.err && shared_credit == o.shared_credit &&
         stash_accept == o.stash_accept && count == o.count;
}

std::string RspFlit::str() const {
  char text[200];
  const char* credit = opcode == RspOp::SNP_RESP ? (stash_accept ? "accept" : "")
                                                 : (shared_credit ? "shared" : "reserved");
  snprintf(text, sizeof(text), "%s agent=%u htid=%u txn=%u state=%s fwd_failed=%d err=%d %s count=%u",
           name(opcode), agent, htid, txn_id, name(state), fwd_failed, err, credit, count);
  return text;
}

// DAT
Bits DatFlit::pack() const {
  Bits bits;
  Packer(bits, WIDTH)
      .put(unsigned(opcode), 2)
      .put(agent, AGENT_W)
      .put(htid, HTID_W)
      .put(txn_id, TXN_W)
      .put(unsigned(state), 3)
      .put(dirty, 1)
      .put(poison, 1);
  // data is the last field, so it occupies bits [LINE_BITS-1:0] with word 0 lowest
  bits.set_words(0, data.data(), LINE_WORDS);
  return bits;
}

DatFlit DatFlit::unpack(const Bits& bits) {
  Unpacker in(bits, WIDTH);
  DatFlit flit;
  flit.opcode = DatOp(in.take(2));
  flit.agent = unsigned(in.take(AGENT_W));
  flit.htid = unsigned(in.take(HTID_W));
  flit.txn_id = unsigned(in.take(TXN_W));
  flit.state = Moesi(in.take(3));
  flit.dirty = in.take(1);
  flit.poison = in.take(1);
  in.take_words(flit.data.data(), LINE_WORDS);
  return flit;
}

bool DatFlit::operator==(const DatFlit& o) const {
  return opcode == o.opcode && agent == o.agent && htid == o.htid && txn_id == o.txn_id && state == o.state &&
         dirty == o.dirty && poison == o.poison && data == o.data;
}

std::string DatFlit::str() const {
  char text[200];
  snprintf(text, sizeof(text), "%s agent=%u htid=%u txn=%u state=%s dirty=%d poison=%d data=%016llx..",
           name(opcode), agent, htid, txn_id, name(state), dirty, poison, (unsigned long long)data[0]);
  return text;
}

// NAMES
const char* name(Moesi state) {
  static const char* names[] = {"I", "S", "E", "O", "M"};
  return unsigned(state) < 5 ? names[unsigned(state)] : "?";
}

const char* name(ReqOp op) {
  static const char* names[] = {"ReadShared",      "ReadUnique",      "CleanUnique",        "WriteBack",
                                "Evict",           "Atomic",          "CreditReturn",       "ReqOp7",
                                "ReadOnce",        "WriteUniqueFull", "WriteUniquePtl",     "StashOnceShared",
                                "StashOnceUnique", "WriteUniqueFullStash", "WriteUniquePtlStash"};
  return unsigned(op) < 15 ? names[unsigned(op)] : "ReqOp?";
}

const char* name(SnpOp op) {
  static const char* names[] = {"SnpNone",   "SnpSharedFwd",  "SnpUniqueFwd",   "SnpOnce",
                                "SnpUnique", "SnpUniqueData", "SnpStashShared", "SnpStashUnique"};
  return unsigned(op) < 8 ? names[unsigned(op)] : "SnpOp?";
}

const char* name(RspOp op) {
  static const char* names[] = {"CompAck", "SnpResp", "Comp", "DataPull", "CreditGrant", "StashDone"};
  return unsigned(op) < 6 ? names[unsigned(op)] : "RspOp?";
}

const char* name(DatOp op) {
  static const char* names[] = {"CompData", "CopyBackData", "SnpRespData", "AtomicData"};
  return unsigned(op) < 4 ? names[unsigned(op)] : "DatOp?";
}

std::string hex(const LineData& data) {
  std::string text;
  char word[20];
  for (int i = LINE_WORDS - 1; i >= 0; i--) {
    snprintf(word, sizeof(word), "%016llx", (unsigned long long)data[i]);
    text += word;
  }
  return text;
}

static uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ULL;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

LineData initial_line(uint64_t pa) {
  LineData data;
  for (int i = 0; i < LINE_WORDS; i++) data[i] = mix((pa >> OFFSET_W) * LINE_WORDS + i);
  return data;
}

}  // namespace rb
