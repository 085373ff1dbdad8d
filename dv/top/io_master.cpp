#include "io_master.h"

namespace rb {

void IoMaster::reset() {
  waiting_.clear();
  ar_.clear();
  aw_.clear();
  w_.clear();
  reads_.clear();
  writes_.clear();
  drive_ = Drive();
  r_burst_id_ = -1;
}

uint64_t IoMaster::beat_address(const IoBurst& burst, int beat) {
  uint64_t bytes = 1ULL << burst.size;
  if (burst.burst == AXI_FIXED) return burst.addr;
  if (burst.burst == AXI_WRAP) {
    uint64_t wrap = bytes * (burst.len + 1);
    uint64_t base = burst.addr & ~(wrap - 1);
    return base + ((burst.addr - base + beat * bytes) % wrap);
  }
  return (burst.addr & ~(bytes - 1)) + beat * bytes;
}

std::set<uint64_t> IoMaster::lines_of(const IoBurst& burst) {
  std::set<uint64_t> lines;
  for (unsigned beat = 0; beat <= burst.len; beat++) lines.insert(beat_address(burst, beat) & ~uint64_t(LINE_BYTES - 1));
  return lines;
}

std::map<uint64_t, std::pair<uint64_t, LineData>> IoMaster::line_bytes(const IoBurst& burst) {
  std::map<uint64_t, std::pair<uint64_t, LineData>> lines;
  for (unsigned beat = 0; beat <= burst.len; beat++) {
    uint64_t pa = beat_address(burst, int(beat));
    auto& entry = lines[pa & ~uint64_t(LINE_BYTES - 1)];
    uint64_t strobe = burst.strobe[beat];
    entry.first |= strobe;
    for (int byte = 0; byte < LINE_BYTES; byte++) {
      if (!((strobe >> byte) & 1)) continue;
      int word = byte / 8, shift = 8 * (byte % 8);
      entry.second[word] = (entry.second[word] & ~(0xffULL << shift)) | (burst.data[beat][word] & (0xffULL << shift));
    }
  }
  return lines;
}

void IoMaster::submit(const IoBurst& burst) {
  waiting_.push_back(burst);
  IoBurst& added = waiting_.back();
  if (added.write && !added.stash && !added.refused && stash_rate > 0 && random_.chance(stash_rate)) {
    added.stash = true;
    added.target = stash_targets.empty() ? unsigned(random_.range(0, AGENTS - 1))
                                         : stash_targets[size_t(random_.range(0, long(stash_targets.size()) - 1))];
    if (random_.chance(stash_bad_target)) {
      added.target = unsigned(random_.range(AGENTS, (1 << STASH_TGT_W) - 1));
      bad_target_bursts++;
    }
  }
}

std::set<uint64_t> IoMaster::lines_in_use() const {
  std::set<uint64_t> lines;
  auto add = [&](const IoBurst& burst) {
    if (!burst.refused)
      for (uint64_t line : lines_of(burst)) lines.insert(line);
  };
  for (const IoBurst& burst : waiting_) add(burst);
  for (const IoBurst& burst : reads_) add(burst);
  for (const IoBurst& burst : writes_) add(burst);
  return lines;
}

size_t IoMaster::open() const {
  size_t count = 0;
  for (const IoBurst& burst : reads_) count += burst.address_done;
  for (const IoBurst& burst : writes_) count += burst.address_done;
  return count;
}

const IoMaster::Drive& IoMaster::drive() {
  // One new burst per cycle, kept in issue order
  if (!waiting_.empty()) {
    IoBurst burst = waiting_.front();
    waiting_.pop_front();
    if (burst.write) {
      writes_.push_back(burst);
      aw_.push_back(&writes_.back());
      w_.push_back(&writes_.back());
    } else {
      reads_.push_back(burst);
      ar_.push_back(&reads_.back());
    }
  }
  drive_.arvalid = !ar_.empty();
  if (drive_.arvalid) {
    const IoBurst& burst = *ar_.front();
    drive_.arid = burst.id;
    drive_.araddr = burst.addr;
    drive_.arlen = burst.len;
    drive_.arsize = burst.size;
    drive_.arburst = burst.burst;
    drive_.arlock = burst.lock;
  }
  drive_.awvalid = !aw_.empty();
  if (drive_.awvalid) {
    const IoBurst& burst = *aw_.front();
    drive_.awid = burst.id;
    drive_.awaddr = burst.addr;
    drive_.awlen = burst.len;
    drive_.awsize = burst.size;
    drive_.awburst = burst.burst;
    drive_.awlock = burst.lock;
    drive_.awuser = (burst.target << 1) | unsigned(burst.stash);
  }
  drive_.wvalid = !w_.empty();
  if (drive_.wvalid) {
    const IoBurst& burst = *w_.front();
    drive_.wdata = burst.data[burst.beats_done];
    drive_.wstrb = burst.strobe[burst.beats_done];
    drive_.wlast = unsigned(burst.beats_done) == burst.len;
  }
  drive_.rready = random_.chance(ready_chance);
  drive_.bready = random_.chance(ready_chance);
  return drive_;
}

void IoMaster::step(const Sample& in) {
  if (drive_.arvalid && in.arready) {
    ar_taken++;
    ar_.front()->address_done = true;
    ar_.pop_front();
  }
  if (drive_.awvalid && in.awready) {
    aw_taken++;
    if (on_write_issued && !aw_.front()->refused) on_write_issued(port_, *aw_.front(), line_bytes(*aw_.front()));
    aw_.front()->address_done = true;
    aw_.pop_front();
  }
  if (drive_.wvalid && in.wready) {
    w_taken++;
    IoBurst& burst = *w_.front();
    burst.beats_done++;
    if (unsigned(burst.beats_done) > burst.len) w_.pop_front();
  }

  // R: the beat belongs to the oldest open read of its ID, and a burst's beats are not interleaved with others
  if (in.rvalid && drive_.rready) {
    if (r_burst_id_ >= 0 && in.rid != unsigned(r_burst_id_))
      checker().error("I/O port %d: R beat with ID %u inside the beats of a read with ID %d", port_, in.rid,
                      r_burst_id_);
    r_burst_id_ = in.rlast ? -1 : int(in.rid);
    IoBurst* burst = nullptr;
    for (IoBurst& read : reads_)
      if (read.id == in.rid && read.address_done) {
        burst = &read;
        break;
      }
    if (!burst) {
      checker().error("I/O port %d: R beat with ID %u and no read open", port_, in.rid);
    } else {
      int beat = burst->beats_done++;
      bool last = unsigned(beat) == burst->len;
      if (in.rlast != last) checker().error("I/O port %d: RLAST %d on beat %d of %u", port_, in.rlast, beat, burst->len + 1);
      unsigned expected = burst->refused ? AXI_SLVERR : AXI_OKAY;
      if (in.rresp != expected)
        checker().error("I/O port %d: RRESP %u for a read of %012llx, expected %u", port_, in.rresp,
                        (unsigned long long)burst->addr, expected);
      uint64_t pa = beat_address(*burst, beat);
      int bytes = 1 << burst->size;
      if (burst->refused) {
        if (in.rdata != LineData{}) checker().error("I/O port %d: refused read returned data that is not zero", port_);
      } else if (on_read_beat) {
        bool first = burst->lines_seen.insert(pa & ~uint64_t(LINE_BYTES - 1)).second;
        on_read_beat(port_, pa, bytes, in.rdata, first);
      }
      if (last) {
        reads_done++;
        if (burst->refused) refused_done++;
        if (on_burst_done) on_burst_done(port_, *burst);
        for (auto it = reads_.begin(); it != reads_.end(); ++it)
          if (&*it == burst) {
            reads_.erase(it);
            break;
          }
      }
    }
  }

  // B: the response belongs to the oldest open write of its ID
  if (in.bvalid && drive_.bready) {
    auto found = writes_.end();
    for (auto it = writes_.begin(); it != writes_.end(); ++it)
      if (it->id == in.bid) {
        found = it;
        break;
      }
    if (found == writes_.end()) {
      checker().error("I/O port %d: B with ID %u and no write open", port_, in.bid);
    } else {
      if (!found->address_done || unsigned(found->beats_done) <= found->len)
        checker().error("I/O port %d: B for ID %u before its address and every data beat were taken", port_, in.bid);
      unsigned expected = found->refused ? AXI_SLVERR : AXI_OKAY;
      if (in.bresp != expected)
        checker().error("I/O port %d: BRESP %u for a write of %012llx, expected %u", port_, in.bresp,
                        (unsigned long long)found->addr, expected);
      if (!found->refused && on_write_done) on_write_done(port_, line_bytes(*found));
      writes_done++;
      if (found->refused) refused_done++;
      if (on_burst_done) on_burst_done(port_, *found);
      writes_.erase(found);
    }
  }
}

}  // namespace rb
