#include "axi_memory.h"

#include <algorithm>

namespace rb {

void AxiMemory::reset() {
  reads_.clear();
  aw_.clear();
  w_.clear();
  writes_.clear();
  reads_open_.clear();
  writes_open_.clear();
  offered_read_ = offered_write_ = -1;
  ar_waiting_ = aw_waiting_ = w_waiting_ = false;
  drive_ = MemoryDrive();
}

LineData AxiMemory::read_line(uint64_t pa) const {
  auto found = store_.find(pa);
  return found == store_.end() ? initial_line(pa) : found->second;
}

bool AxiMemory::read_open(uint64_t pa) const {
  for (const Read& read : reads_)
    if (read.pa == pa) return true;
  return false;
}

bool AxiMemory::write_open(uint64_t pa) const {
  for (const Write& write : writes_)
    if (write.pa == pa) return true;
  return false;
}

// A response must keep its payload while VALID waits, so the choice made here holds until taken
int AxiMemory::pick_read(uint64_t now) const {
  int best = -1;
  for (size_t i = 0; i < reads_.size(); i++) {
    const Read& read = reads_[i];
    if (read.due > now) continue;
    bool older_same_id = false;
    for (const Read& other : reads_)
      if (other.id == read.id && other.order < read.order) older_same_id = true;
    if (older_same_id) continue;
    if (best < 0 || read.due < reads_[best].due) best = int(i);
  }
  return best;
}

int AxiMemory::pick_write(uint64_t now) const {
  int best = -1;
  for (size_t i = 0; i < writes_.size(); i++) {
    const Write& write = writes_[i];
    if (write.due > now) continue;
    bool older_same_id = false;
    for (const Write& other : writes_)
      if (other.id == write.id && other.order < write.order) older_same_id = true;
    if (older_same_id) continue;
    if (best < 0 || write.due < writes_[best].due) best = int(i);
  }
  return best;
}

const MemoryDrive& AxiMemory::drive(uint64_t now) {
  // READY
  if (config.fixed) {
    drive_.arready = true;
  } else {
    drive_.arready = random_.chance(config.ar_ready);
  }
  drive_.awready = now >= hold_aw_until && random_.chance(config.aw_ready);
  drive_.wready = now >= hold_w_until && random_.chance(config.w_ready);

  // R
  if (offered_read_ < 0 && now >= hold_r_until) {
    int pick = pick_read(now);
    if (pick >= 0 && (config.fixed || random_.chance(config.r_valid))) offered_read_ = pick;
  }
  drive_.rvalid = offered_read_ >= 0;
  if (drive_.rvalid) {
    const Read& read = reads_[offered_read_];
    drive_.rid = read.id;
    drive_.rdata = read.data;
    drive_.rresp = read.resp;
    drive_.rlast = true;
  }

  // B
  if (offered_write_ < 0 && now >= hold_b_until) {
    int pick = pick_write(now);
    if (pick >= 0 && random_.chance(config.b_valid)) offered_write_ = pick;
  }
  drive_.bvalid = offered_write_ >= 0;
  if (drive_.bvalid) {
    drive_.bid = writes_[offered_write_].id;
    drive_.bresp = writes_[offered_write_].resp;
  }
  return drive_;
}

void AxiMemory::check_address(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
  if (len != 0) checker().error("memory %s: len %u, expected 0 (one beat per line)", channel, len);
  if (size != 6) checker().error("memory %s: size %u, expected 6 (64 bytes)", channel, size);
  if (burst != 1) checker().error("memory %s: burst %u, expected INCR", channel, burst);
  if (addr & (LINE_BYTES - 1)) checker().error("memory %s: address %012llx not line aligned", channel,
                                               (unsigned long long)addr);
  if (slice_of(addr) != slice)
    checker().error("memory %s: address %012llx belongs to slice %u, not %u", channel, (unsigned long long)addr,
                    slice_of(addr), slice);
}

void AxiMemory::step(const MemorySample& in, uint64_t now) {
  // VALID must hold with a stable payload until READY
  if (ar_waiting_) {
    if (!in.arvalid)
      checker().error("memory AR: ARVALID dropped before ARREADY");
    else if (in.arid != last_.arid || in.araddr != last_.araddr)
      checker().error("memory AR: payload changed while waiting for ARREADY");
  }
  if (aw_waiting_) {
    if (!in.awvalid)
      checker().error("memory AW: AWVALID dropped before AWREADY");
    else if (in.awid != last_.awid || in.awaddr != last_.awaddr)
      checker().error("memory AW: payload changed while waiting for AWREADY");
  }
  if (w_waiting_) {
    if (!in.wvalid)
      checker().error("memory W: WVALID dropped before WREADY");
    else if (in.wdata != last_.wdata || in.wstrb != last_.wstrb)
      checker().error("memory W: payload changed while waiting for WREADY");
  }
  read_occupancy += long(reads_.size());
  most_reads = std::max(most_reads, long(reads_.size()));
  ar_waiting_ = in.arvalid && !drive_.arready;
  aw_waiting_ = in.awvalid && !drive_.awready;
  w_waiting_ = in.wvalid && !drive_.wready;
  last_ = in;

  // AR
  if (in.arvalid && drive_.arready) {
    check_address("AR", in.araddr, in.arlen, in.arsize, in.arburst);
    uint64_t pa = in.araddr & ~uint64_t(LINE_BYTES - 1);
    if (writes_open_[pa] > 0)
      checker().error("memory AR: read of %012llx while a write to it is outstanding", (unsigned long long)pa);
    for (const Read& read : reads_)
      if (read.id == in.arid) checker().error("memory AR: ARID %u is already outstanding", in.arid);
    if (long(reads_.size()) >= MEM_READS)
      checker().error("memory AR: more than %d reads outstanding", MEM_READS);
    if (on_read_accept) on_read_accept(pa);
    if (watch_read) watch_read(pa);
    Read read{in.arid, pa, 0, order_++, read_line(pa), AXI_OKAY};
    read.due = now + (config.fixed ? config.fixed_latency
                                   : random_.range(config.read_latency_min, config.read_latency_max));
    auto error = read_errors_.find(pa);
    if (error != read_errors_.end() && !error->second.empty()) {
      read.resp = error->second.front();
      error->second.pop_front();
      for (auto& word : read.data) word = random_.next();
    }
    reads_.push_back(read);
    reads_open_[pa]++;
    reads++;
  }

  // R
  if (drive_.rvalid && in.rready) {
    Read read = reads_[offered_read_];
    reads_.erase(reads_.begin() + offered_read_);
    offered_read_ = -1;
    reads_open_[read.pa]--;
    bool error = read.resp != AXI_OKAY;
    if (error) read_errors++;
    if (on_read_data) on_read_data(read.pa, error);
    if (watch_read_data) watch_read_data(read.pa, read.id, read.resp);
  }

  // AW and W
  if (in.awvalid && drive_.awready) {
    check_address("AW", in.awaddr, in.awlen, in.awsize, in.awburst);
    uint64_t pa = in.awaddr & ~uint64_t(LINE_BYTES - 1);
    if (reads_open_[pa] > 0)
      checker().error("memory AW: write of %012llx meets an older read of the line", (unsigned long long)pa);
    unsigned fold = 0;
    uint64_t line = line_of(pa);
    for (int b = 0; b < LINE_W; b++) fold ^= unsigned((line >> b) & 1) << (b % MEM_ID_W);
    if (in.awid != fold)
      checker().error("memory AW: AWID %u for line %010llx, expected the folded line address %u", in.awid,
                      (unsigned long long)line, fold);
    if (watch_write) watch_write(pa);
    aw_.push_back(Address{in.awid, pa});
    writes_open_[pa]++;
  }
  if (in.wvalid && drive_.wready) {
    if (!in.wlast) checker().error("memory W: WLAST low on a single-beat write");
    w_.push_back(Data{in.wdata, in.wstrb});
  }
  while (!aw_.empty() && !w_.empty()) {
    Address address = aw_.front();
    Data data = w_.front();
    aw_.pop_front();
    w_.pop_front();
    Write write{address.id, address.pa, now + random_.range(config.write_latency_min, config.write_latency_max),
                order_++, AXI_OKAY};
    auto error = write_errors_.find(address.pa);
    if (error != write_errors_.end() && !error->second.empty()) {
      write.resp = error->second.front();
      error->second.pop_front();
    } else {
      LineData line = read_line(address.pa);
      for (int byte = 0; byte < LINE_BYTES; byte++) {
        if (!((data.strb >> byte) & 1)) continue;
        int word = byte / 8, shift = 8 * (byte % 8);
        line[word] = (line[word] & ~(0xffULL << shift)) | (data.data[word] & (0xffULL << shift));
      }
      store_[address.pa] = line;
    }
    writes_.push_back(write);
    writes++;
  }

  // B
  if (drive_.bvalid && in.bready) {
    Write write = writes_[offered_write_];
    writes_.erase(writes_.begin() + offered_write_);
    offered_write_ = -1;
    writes_open_[write.pa]--;
    bool error = write.resp != AXI_OKAY;
    if (error) write_errors++;
    if (on_write_response) on_write_response(write.pa, error);
    if (watch_write_response) watch_write_response(write.pa, write.id, write.resp);
  }
}

}  // namespace rb
