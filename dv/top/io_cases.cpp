#include "io_cases.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "directed.h"

namespace rb {

namespace {

// REGISTERS
constexpr uint32_t REG_IRQ_ENABLE = 0x004, REG_ERR_FIRST = 0x008, REG_ERR_INFO = 0x00C, REG_ERR_COUNT = 0x010,
                   REG_PART_CAP = 0x060, REG_AGENT_MAP = 0x080, REG_IO_MAP = 0x0C0;
constexpr uint32_t IRQ_ENABLE_RESET = 0x14;
constexpr uint32_t ERR_CLEAR = 1u << 31;
constexpr unsigned ERR_IO = 10;

// ERR_IO reasons
enum Refusal : unsigned { BAD_TYPE = 1, CROSSING = 2, BAD_SIZE = 3, BAD_WRAP = 4, OTHER_SLICE = 5 };
constexpr unsigned AXI_RESERVED = 3;

// LINES
// The lines of one 4 KiB granule are consecutive slice-local line addresses
constexpr int GRANULE_W = SLICE_LSB - OFFSET_W;
constexpr int GRANULE_LINES = 1 << GRANULE_W;

class Lines {
 public:
  explicit Lines(Testbench& bench) : bench_(bench) {}

  uint64_t next() { return run(1); }

  // The first of count consecutive lines in one granule
  uint64_t run(int count) {
    if (index_ + count > GRANULE_LINES) {
      granule_ = fresh_granule();
      index_ = 0;
    }
    uint64_t first = line(granule_, index_);
    index_ += count;
    return first;
  }

  // The same, starting on a multiple of count, for WRAP bursts over several lines
  uint64_t run_aligned(int count) {
    index_ = (index_ + count - 1) / count * count;
    return run(count);
  }

  // The last line of a granule of its own, for bursts that run past it
  uint64_t granule_end() { return line(fresh_granule(), GRANULE_LINES - 1); }

  uint64_t pa(uint64_t line) const { return pa_of(line, bench_.slice()); }

 private:
  static uint64_t line(uint64_t granule, int index) { return (granule << GRANULE_W) | uint64_t(index); }

  uint64_t fresh_granule() {
    for (;;) {
      uint64_t granule = bench_.random().next() & ((1ULL << (LINE_W - GRANULE_W)) - 1);
      if (!taken_.insert(granule).second) continue;
      bool used = false;
      for (int index = 0; index < GRANULE_LINES; index++) used |= bench_.reference().known(line(granule, index));
      if (!used) return granule;
    }
  }

  Testbench& bench_;
  std::set<uint64_t> taken_;
  uint64_t granule_ = 0;
  int index_ = GRANULE_LINES;
};

// BURSTS
IoBurst read_burst(unsigned id, uint64_t addr, unsigned len, unsigned size = 6, unsigned type = AXI_INCR) {
  IoBurst burst;
  burst.id = id;
  burst.addr = addr;
  burst.len = len;
  burst.size = size;
  burst.burst = type;
  return burst;
}

// Random data on the whole bus, strobed with the given chance on the lanes AXI gives each beat
IoBurst write_burst(Random& random, unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned type,
                    double strobe_chance) {
  IoBurst burst = read_burst(id, addr, len, size, type);
  burst.write = true;
  for (unsigned beat = 0; beat <= len; beat++) {
    LineData data;
    for (auto& word : data) word = random.next();
    uint64_t strobe = 0;
    if (size >= 6) {
      for (int byte = 0; byte < LINE_BYTES; byte++)
        if (random.chance(strobe_chance)) strobe |= 1ULL << byte;
    } else {
      int offset = int(IoMaster::beat_address(burst, int(beat)) & (LINE_BYTES - 1)) & ~((1 << size) - 1);
      for (int byte = 0; byte < (1 << size); byte++)
        if (random.chance(strobe_chance)) strobe |= 1ULL << (offset + byte);
    }
    burst.data.push_back(data);
    burst.strobe.push_back(strobe);
  }
  return burst;
}

// A write with no strobed byte makes no request, so every case strobes at least the first beat's lowest lane
void strobe_one(IoBurst& burst) {
  for (uint64_t strobe : burst.strobe)
    if (strobe) return;
  int offset = int(IoMaster::beat_address(burst, 0) & (LINE_BYTES - 1)) & ~((1 << std::min(burst.size, 6u)) - 1);
  burst.strobe[0] = 1ULL << offset;
}

// The bytes a write burst leaves in one line, and their mask
uint64_t written_bytes(const IoBurst& burst, uint64_t line_pa, LineData& bytes) {
  uint64_t mask = 0;
  for (unsigned beat = 0; beat <= burst.len; beat++) {
    if ((IoMaster::beat_address(burst, int(beat)) & ~uint64_t(LINE_BYTES - 1)) != line_pa) continue;
    for (int byte = 0; byte < LINE_BYTES; byte++) {
      if (!((burst.strobe[beat] >> byte) & 1)) continue;
      int word = byte / 8, shift = 8 * (byte % 8);
      bytes[word] = (bytes[word] & ~(0xffULL << shift)) | (burst.data[beat][word] & (0xffULL << shift));
      mask |= 1ULL << byte;
    }
  }
  return mask;
}

LineData overlay(LineData base, const LineData& bytes, uint64_t mask) {
  for (int byte = 0; byte < LINE_BYTES; byte++) {
    if (!((mask >> byte) & 1)) continue;
    int word = byte / 8, shift = 8 * (byte % 8);
    base[word] = (base[word] & ~(0xffULL << shift)) | (bytes[word] & (0xffULL << shift));
  }
  return base;
}

long handshakes(const IoMaster* port) { return port->ar_taken + port->aw_taken + port->w_taken; }

// SETTLING
bool ports_idle(Testbench& bench) {
  for (IoMaster* port : bench.io)
    if (port->busy()) return false;
  return true;
}

bool settle_ports(Testbench& bench, const char* what, uint64_t limit = 5000) {
  return bench.run_until([&] { return agents_idle(bench) && ports_idle(bench); }, limit, what);
}

// AGENTS
bool take_line(Testbench& bench, Agent* agent, uint64_t line, ReqOp op, const char* what) {
  agent->enqueue(QueuedRequest{line, false, op});
  return settle_ports(bench, what);
}

// ReadUnique of every line, then stores until each copy is M
bool make_dirty(Testbench& bench, const std::vector<std::pair<Agent*, uint64_t>>& held) {
  for (auto& [agent, line] : held) {
    agent->enqueue(QueuedRequest{line, false, ReqOp::READ_UNIQUE});
    agent->lines.push_back(line);
  }
  if (!settle_ports(bench, "ReadUnique of the lines to dirty")) return false;
  for (auto& [agent, line] : held) agent->config.store_rate = 1.0;
  bool done = bench.run_until(
      [&] {
        for (auto& [agent, line] : held)
          if (agent->state(line) != Moesi::M) return false;
        return true;
      },
      400, "stores to every held line");
  for (auto& [agent, line] : held) {
    agent->config.store_rate = 0;
    agent->lines.clear();
  }
  return done;
}

void private_traffic(Testbench& bench, Lines& lines, int lines_per_agent) {
  for (Agent* agent : bench.agents) {
    agent->lines.clear();
    for (int i = 0; i < lines_per_agent; i++) agent->lines.push_back(lines.next());
    agent->config = AgentConfig();
    agent->config.request_rate = 0.05;
    agent->config.store_rate = 0.05;
    agent->config.drop_rate = 0.01;
    agent->config.queue_limit = 6;
  }
}

// Read data as the ports return it, by beat address
class ReadLog {
 public:
  explicit ReadLog(Testbench& bench) {
    for (IoMaster* port : bench.io) {
      auto reference_beat = port->on_read_beat;
      port->on_read_beat = [this, reference_beat](int number, uint64_t pa, int bytes, const LineData& data,
                                                  bool first) {
        beats_[pa] = data;
        reference_beat(number, pa, bytes, data, first);
      };
    }
  }
  bool seen(uint64_t pa) const { return beats_.count(pa) > 0; }
  const LineData& at(uint64_t pa) const { return beats_.at(pa); }
  void clear() { beats_.clear(); }

 private:
  std::map<uint64_t, LineData> beats_;
};

}  // namespace

// PARTIAL WRITES TO HELD LINES
// A partial write from a port to a line held in M, in O with sharers, or in E clean. Every holder is invalidated,
// the owner's dirty bytes are kept under the I/O bytes, and memory ends with the whole merged line. An agent and
// another port then read the line and must see the merge.
bool io_partial_owned(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);
  ReadLog reads(bench);
  Random& random = bench.random();

  const Moesi holdings[] = {Moesi::M, Moesi::O, Moesi::E};
  int round = 0;
  for (Moesi holding : holdings) {
    for (int shape = 0; shape < 4; shape++, round++) {
      uint64_t line = shape == 3 ? lines.run_aligned(2) : lines.next();
      uint64_t pa = lines.pa(line);
      Agent* owner = bench.agents[(3 * round + 1) % AGENTS];
      std::vector<Agent*> sharers;
      LineData before;

      // The holders
      if (holding == Moesi::E) {
        if (!take_line(bench, owner, line, ReqOp::READ_SHARED, "ReadShared of an idle line")) return false;
        if (!expect_state(owner, line, Moesi::E, "after the ReadShared")) return false;
        before = bench.memory.read_line(pa);
      } else {
        if (!make_dirty(bench, {{owner, line}})) return false;
        before = bench.reference().coherent(line);
        if (before == bench.memory.read_line(pa))
          checker().error("the owner's stores left line %010llx equal to memory, so a lost merge would not show",
                          (unsigned long long)line);
        if (holding == Moesi::O) {
          for (int k = 1; k <= 2; k++) {
            Agent* sharer = bench.agents[(owner->id() + 5 * k) % AGENTS];
            if (!take_line(bench, sharer, line, ReqOp::READ_SHARED, "ReadShared of a dirty line")) return false;
            if (!expect_state(sharer, line, Moesi::S, "after the forward")) return false;
            sharers.push_back(sharer);
          }
          if (!expect_state(owner, line, Moesi::O, "after the forwards")) return false;
        }
      }

      // One full-width beat with five strobed bytes, four 4-byte INCR beats, four 8-byte WRAP beats in the line, or
      // four 32-byte WRAP beats that leave the line for the next one and come back to it
      IoMaster* port = bench.io[round % IO_PORTS];
      unsigned id = unsigned(random.range(0, 255));
      IoBurst burst;
      if (shape == 0) {
        burst = write_burst(random, id, pa, 0, 6, AXI_INCR, 0.0);
        while (__builtin_popcountll(burst.strobe[0]) < 5) burst.strobe[0] |= 1ULL << random.range(0, LINE_BYTES - 1);
      } else if (shape == 1) {
        burst = write_burst(random, id, pa + 16, 3, 2, AXI_INCR, 0.6);
      } else if (shape == 2) {
        burst = write_burst(random, id, pa + 40, 3, 3, AXI_WRAP, 0.5);
      } else {
        burst = write_burst(random, id, pa + 32, 3, 5, AXI_WRAP, 0.5);
        burst.strobe[3] |= 1;
      }
      strobe_one(burst);
      LineData bytes{};
      uint64_t mask = written_bytes(burst, pa, bytes);
      LineData expected = overlay(before, bytes, mask);
      uint64_t next_pa = pa + LINE_BYTES;
      LineData next_bytes{};
      uint64_t next_mask = written_bytes(burst, next_pa, next_bytes);
      LineData next_expected = overlay(bench.memory.read_line(next_pa), next_bytes, next_mask);
      port->submit(burst);
      if (!bench.run_until([&] { return port->busy() == 0; }, 4000, "the partial write")) return false;

      // Every holder lost its copy, and memory has the whole merged line
      char when[96];
      snprintf(when, sizeof(when), "after a partial write (mask %016llx) to a line in %s", (unsigned long long)mask,
               name(holding));
      if (!expect_state(owner, line, Moesi::I, when)) return false;
      for (Agent* sharer : sharers)
        if (!expect_state(sharer, line, Moesi::I, when)) return false;
      if (bench.reference().coherent(line) != expected)
        checker().error("%s: the reference model holds %s, the test expects %s", when,
                        hex(bench.reference().coherent(line)).c_str(), hex(expected).c_str());
      if (!memory_holds(bench, line, expected, when)) return false;
      if (next_mask && !memory_holds(bench, line + 1, next_expected, "the second line of the WRAP burst")) return false;

      // Reads by an agent, the old owner on odd rounds, and then by another port
      Agent* reader = round % 2 ? owner : bench.agents[(owner->id() + 11) % AGENTS];
      if (!take_line(bench, reader, line, ReqOp::READ_SHARED, "an agent's read after the partial write")) return false;
      reads.clear();
      IoMaster* other = bench.io[(round + 1) % IO_PORTS];
      other->submit(read_burst(id, pa, 0));
      if (!bench.run_until([&] { return other->busy() == 0; }, 4000, "an I/O read after the partial write"))
        return false;
      if (!reads.seen(pa) || reads.at(pa) != expected)
        checker().error("%s: port %d read %s, expected %s", when, other->port(),
                        reads.seen(pa) ? hex(reads.at(pa)).c_str() : "nothing", hex(expected).c_str());
      if (checker().failed()) return false;
    }
  }

  // Strobes that miss a held line make no request for it, and a burst with no strobe at all makes none
  uint64_t line = lines.run(2);
  uint64_t pa = lines.pa(line);
  Agent* owner = bench.agents[AGENTS - 1];
  if (!make_dirty(bench, {{owner, line}})) return false;
  LineData stored = bench.memory.read_line(pa);
  IoBurst burst = write_burst(random, 0x33, pa, 1, 6, AXI_INCR, 0.0);
  burst.strobe[1] = 0xff00ff00ff00ff00ULL;
  LineData bytes{};
  uint64_t mask = written_bytes(burst, pa + LINE_BYTES, bytes);
  LineData expected = overlay(bench.memory.read_line(pa + LINE_BYTES), bytes, mask);
  bench.io[0]->submit(burst);
  if (!settle_ports(bench, "a write that strobes only its second line")) return false;
  if (!memory_holds(bench, line + 1, expected, "after a write to the second line only")) return false;
  long memory_accesses = bench.memory.reads + bench.memory.writes;
  bench.io[1]->submit(write_burst(random, 0x34, pa, 3, 4, AXI_INCR, 0.0));
  if (!settle_ports(bench, "a write with no strobe")) return false;
  if (bench.memory.reads + bench.memory.writes != memory_accesses)
    checker().error("a write burst with no strobed byte accessed memory");
  if (!expect_state(owner, line, Moesi::M, "after writes that strobe none of its bytes")) return false;
  if (bench.memory.read_line(pa) != stored) checker().error("memory of a line with no strobed byte changed");
  if (checker().failed()) return false;
  return bench.drain();
}

// FULL WRITES AND READS OF HELD LINES
// A full-line write from a port to a line held in S by two sharers, in O with a dirty owner and sharers, and in M.
// Every holder is invalidated, snoop data is dropped, and memory ends with the written line. Then a ReadOnce of a
// line whose E holder has dropped it silently: the SnpOnce finds no copy, and the port reads the line from memory.
bool io_full_held(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);
  ReadLog reads(bench);
  Random& random = bench.random();

  const Moesi holdings[] = {Moesi::S, Moesi::O, Moesi::M};
  int round = 0;
  for (Moesi holding : holdings) {
    for (int repeat = 0; repeat < 2; repeat++, round++) {
      uint64_t line = lines.next();
      uint64_t pa = lines.pa(line);
      Agent* first = bench.agents[(7 * round + 3) % AGENTS];
      std::vector<Agent*> holders = {first};

      // S: the first reader's forwards leave it owner of O, and its Evict leaves the other two in S
      if (holding == Moesi::S) {
        if (!take_line(bench, first, line, ReqOp::READ_SHARED, "ReadShared of an idle line")) return false;
        holders.clear();
        for (int k = 1; k <= 2; k++) {
          Agent* sharer = bench.agents[(first->id() + 5 * k) % AGENTS];
          if (!take_line(bench, sharer, line, ReqOp::READ_SHARED, "ReadShared of a held line")) return false;
          holders.push_back(sharer);
        }
        if (!take_line(bench, first, line, ReqOp::EVICT, "Evict of the first reader")) return false;
        for (Agent* sharer : holders)
          if (!expect_state(sharer, line, Moesi::S, "before the full write")) return false;
      } else {
        if (!make_dirty(bench, {{first, line}})) return false;
        if (holding == Moesi::O) {
          for (int k = 1; k <= 2; k++) {
            Agent* sharer = bench.agents[(first->id() + 5 * k) % AGENTS];
            if (!take_line(bench, sharer, line, ReqOp::READ_SHARED, "ReadShared of a dirty line")) return false;
            holders.push_back(sharer);
          }
        }
        if (!expect_state(first, line, holding, "before the full write")) return false;
      }

      IoMaster* port = bench.io[round % IO_PORTS];
      IoBurst burst = write_burst(random, unsigned(random.range(0, 255)), pa, 0, 6, AXI_INCR, 1.0);
      LineData bytes{};
      uint64_t mask = written_bytes(burst, pa, bytes);
      if (mask != ~0ULL) checker().error("the full-line write strobes %016llx", (unsigned long long)mask);
      port->submit(burst);
      if (!bench.run_until([&] { return port->busy() == 0; }, 4000, "the full write")) return false;

      char when[96];
      snprintf(when, sizeof(when), "after a full write to a line held in %s", name(holding));
      for (Agent* holder : holders)
        if (!expect_state(holder, line, Moesi::I, when)) return false;
      if (!memory_holds(bench, line, bytes, when)) return false;

      // Another agent reads what the port wrote
      Agent* reader = bench.agents[(first->id() + 17) % AGENTS];
      if (!take_line(bench, reader, line, ReqOp::READ_SHARED, "an agent's read after the full write")) return false;
      if (checker().failed()) return false;
    }
  }

  // ReadOnce of lines whose E holders dropped them
  for (int k = 0; k < 4; k++) {
    uint64_t line = lines.next();
    uint64_t pa = lines.pa(line);
    Agent* holder = bench.agents[(9 * k + 2) % AGENTS];
    if (!take_line(bench, holder, line, ReqOp::READ_SHARED, "ReadShared of an idle line")) return false;
    if (!expect_state(holder, line, Moesi::E, "after the ReadShared")) return false;
    holder->drop_clean_lines();
    LineData stored = bench.memory.read_line(pa);
    reads.clear();
    IoMaster* port = bench.io[k % IO_PORTS];
    port->submit(read_burst(unsigned(random.range(0, 255)), pa, 0));
    if (!bench.run_until([&] { return port->busy() == 0; }, 4000, "a ReadOnce of a dropped line")) return false;
    if (!reads.seen(pa) || reads.at(pa) != stored)
      checker().error("ReadOnce of a line its E holder dropped: port %d read %s, expected %s", port->port(),
                      reads.seen(pa) ? hex(reads.at(pa)).c_str() : "nothing", hex(stored).c_str());
    if (checker().failed()) return false;
  }
  return bench.drain();
}

// PER-ID ORDER
// Each port runs three IDs at once, with reads and writes of every shape. The first read and the first write of
// each ID start on a line an agent holds dirty, so they are slower than the bursts behind them. R data is checked
// beat by beat against the line each beat addresses, so an R beat out of its ID's order shows as wrong data. Every
// line a write strobes is held by an agent, which must have lost its copy when the B arrives, and is read by an
// agent as soon as the B arrives, which must see the write.
namespace {

struct Program {
  std::vector<IoBurst> bursts;
  std::vector<std::pair<Agent*, uint64_t>> dirty;
  std::vector<std::pair<Agent*, uint64_t>> clean;
  long written = 0;  // lines with a strobed byte
};

Program order_program(Testbench& bench, Lines& lines, long& holder) {
  Random& random = bench.random();
  const unsigned ids[] = {0x01, 0x02, 0x80};
  Program program;
  auto hold = [&](uint64_t line) { program.dirty.push_back({bench.agents[holder++ % AGENTS], line}); };
  for (int kind = 0; kind < 12; kind++) {
    for (unsigned id : ids) {
      IoBurst burst;
      uint64_t first;
      switch (kind) {
        case 0:  // four lines, the first held dirty
          first = lines.run(4);
          hold(first);
          burst = read_burst(id, lines.pa(first), 3);
          break;
        case 1:  // one line
          burst = read_burst(id, lines.pa(lines.next()), 0);
          break;
        case 2:  // two lines, partial, the first held dirty
          first = lines.run(2);
          hold(first);
          burst = write_burst(random, id, lines.pa(first), 1, 6, AXI_INCR, 0.7);
          break;
        case 3:  // four 4-byte beats
          burst = write_burst(random, id, lines.pa(lines.next()) + 8, 3, 2, AXI_INCR, 1.0);
          break;
        case 4:  // 16-byte beats wrapping in one line
          burst = read_burst(id, lines.pa(lines.next()) + 48, 3, 4, AXI_WRAP);
          break;
        case 5:  // three full lines
          first = lines.run(3);
          burst = write_burst(random, id, lines.pa(first), 2, 6, AXI_INCR, 1.0);
          break;
        case 6:  // 32-byte beats that leave the first line and wrap back into it
          burst = read_burst(id, lines.pa(lines.run_aligned(2)) + 32, 3, 5, AXI_WRAP);
          break;
        case 7:
          burst = write_burst(random, id, lines.pa(lines.run_aligned(2)) + 32, 3, 5, AXI_WRAP, 0.8);
          break;
        case 8:  // four lines from the third
          burst = read_burst(id, lines.pa(lines.run_aligned(4)) + 2 * LINE_BYTES, 3, 6, AXI_WRAP);
          break;
        case 9:  // 256 single bytes over four lines
          burst = read_burst(id, lines.pa(lines.run(4)), 255, 0);
          break;
        case 10:  // 128 halfwords over four lines
          burst = write_burst(random, id, lines.pa(lines.run(4)), 127, 1, AXI_INCR, 0.9);
          break;
        default:  // an unaligned start, so the first beat has only the lanes from byte 20 up
          burst = write_burst(random, id, lines.pa(lines.run(2)) + 20, 1, 6, AXI_INCR, 0.9);
          burst.strobe[0] &= ~((1ULL << 20) - 1);
          break;
      }
      if (burst.write) {
        strobe_one(burst);
        for (uint64_t line_pa : IoMaster::lines_of(burst)) {
          LineData bytes{};
          if (!written_bytes(burst, line_pa, bytes)) continue;
          program.written++;
          bool dirty = false;
          for (auto& [agent, line] : program.dirty) dirty |= line == line_of(line_pa);
          if (!dirty) program.clean.push_back({bench.agents[holder++ % AGENTS], line_of(line_pa)});
        }
      }
      program.bursts.push_back(burst);
    }
  }
  return program;
}

}  // namespace

bool io_id_order(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.memory.config.read_latency_max = 300;
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);

  long readbacks = 0;
  std::vector<uint64_t> written;
  for (IoMaster* port : bench.io) {
    auto reference_write = port->on_write_done;
    port->on_write_done = [&bench, &readbacks, &written, reference_write](
                              int number, const std::map<uint64_t, std::pair<uint64_t, LineData>>& done) {
      reference_write(number, done);
      for (auto& [pa, bytes] : done) {
        if (!bytes.first) continue;
        for (Agent* agent : bench.agents)
          if (agent->state(line_of(pa)) != Moesi::I)
            checker().error("port %d: B for a write of line %010llx while agent %d still holds it in %s", number,
                            (unsigned long long)line_of(pa), agent->id(), name(agent->state(line_of(pa))));
        Agent* reader = bench.agents[(readbacks++ * 7 + number) % AGENTS];
        reader->enqueue(QueuedRequest{line_of(pa), false, ReqOp::READ_SHARED});
        written.push_back(line_of(pa));
      }
    };
  }

  // One port alone, then all four, then all four with R and B ready one cycle in five
  long holder = 0;
  for (int phase = 0; phase < 3; phase++) {
    const int ports = phase ? IO_PORTS : 1;
    for (IoMaster* port : bench.io) port->ready_chance = phase == 2 ? 0.2 : 0.7;
    std::vector<Program> programs;
    std::vector<std::pair<Agent*, uint64_t>> dirty;
    long expected_readbacks = readbacks;
    for (int port = 0; port < ports; port++) {
      programs.push_back(order_program(bench, lines, holder));
      dirty.insert(dirty.end(), programs.back().dirty.begin(), programs.back().dirty.end());
      for (auto& [agent, line] : programs.back().clean) agent->enqueue(QueuedRequest{line, false, ReqOp::READ_SHARED});
      expected_readbacks += programs.back().written;
    }
    if (!settle_ports(bench, "ReadShared of the lines to write") || !make_dirty(bench, dirty)) return false;

    std::vector<size_t> peak(ports, 0);
    for (int port = 0; port < ports; port++)
      for (const IoBurst& burst : programs[port].bursts) bench.io[port]->submit(burst);
    bool done = bench.run_until(
        [&] {
          for (int port = 0; port < ports; port++) peak[port] = std::max(peak[port], bench.io[port]->open());
          return ports_idle(bench);
        },
        20000, "bursts of several IDs");
    if (!done || !settle_ports(bench, "agents' reads after each B")) return false;
    for (int port = 0; port < ports; port++) {
      printf("port %d: %zu bursts of three IDs, at most %zu open at once\n", port, programs[port].bursts.size(),
             peak[port]);
      if (peak[port] < 6) checker().error("port %d had at most %zu bursts open, the test needs six", port, peak[port]);
    }
    if (readbacks != expected_readbacks)
      checker().error("%ld lines written with a strobed byte, expected %ld", readbacks, expected_readbacks);
    if (checker().failed()) return false;
  }

  // Every written line read back through a port, now that agents hold them
  for (size_t i = 0; i < written.size(); i++) {
    IoMaster* port = bench.io[i % IO_PORTS];
    port->submit(read_burst(unsigned(i % 3), lines.pa(written[i]), 0));
  }
  if (!settle_ports(bench, "reading back every written line", 20000)) return false;
  return bench.drain();
}

// ORDER ACROSS IDS
// On one port at a time, a read and a partial write start on lines that agents hold in M, and the answers to their
// snoops are held back in the mesh. A read with the slow read's ID, a write with the slow write's ID, and reads and
// writes of other IDs to idle lines follow. Every burst of another ID must be answered while the snoop answers are
// still held, and no burst behind a slow one of its own ID may be. Read data is checked beat by beat against the
// reference, and every written line is read back once the answers are let through.
namespace {

struct Overtake {
  IoBurst burst;
  bool waits = false;  // a slow burst, or one behind a slow burst of its ID
  uint64_t done = 0;   // cycle of its last R beat or of its B
};

std::string describe(const IoBurst& burst) {
  char text[64];
  snprintf(text, sizeof(text), " %s ID %02x at %012llx", burst.write ? "write" : "read", burst.id,
           (unsigned long long)burst.addr);
  return text;
}

}  // namespace

bool io_id_overtake(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);
  Random& random = bench.random();
  const unsigned slow_read_id = 0x10, slow_write_id = 0x20;
  const unsigned read_ids[] = {0x41, 0x42}, write_ids[] = {0x51, 0x52};
  const uint64_t hold_limit = 3000;

  std::vector<Overtake> program;
  for (IoMaster* master : bench.io)
    master->on_burst_done = [&](int, const IoBurst& burst) {
      for (Overtake& entry : program)
        if (!entry.done && entry.burst.write == burst.write && entry.burst.id == burst.id &&
            entry.burst.addr == burst.addr) {
          entry.done = bench.now();
          break;
        }
    };

  for (int round = 0; round < IO_PORTS; round++) {
    IoMaster* port = bench.io[round];
    Agent* read_owner = bench.agents[(7 * round + 3) % AGENTS];
    Agent* write_owner = bench.agents[(7 * round + 9) % AGENTS];
    uint64_t read_line = lines.next(), write_line = lines.next();
    if (!make_dirty(bench, {{read_owner, read_line}, {write_owner, write_line}})) return false;

    // Slow bursts and the bursts of their IDs behind them
    program.clear();
    auto add = [&](IoBurst burst, bool waits) {
      if (burst.write) strobe_one(burst);
      program.push_back(Overtake{burst, waits, 0});
    };
    add(read_burst(slow_read_id, lines.pa(read_line), 0), true);
    add(write_burst(random, slow_write_id, lines.pa(write_line), 0, 6, AXI_INCR, 0.5), true);
    add(read_burst(slow_read_id, lines.pa(lines.run(2)), 1), true);
    add(write_burst(random, slow_write_id, lines.pa(lines.next()), 0, 6, AXI_INCR, 1.0), true);

    // Other IDs to idle lines
    for (int length = 1; length <= 2; length++) {
      for (unsigned id : read_ids) add(read_burst(id, lines.pa(lines.run(length)), unsigned(length - 1)), false);
      for (unsigned id : write_ids)
        add(write_burst(random, id, lines.pa(lines.run(length)), unsigned(length - 1), 6, AXI_INCR,
                        length == 1 ? 1.0 : 0.7),
            false);
    }
    add(read_burst(0x43, lines.pa(lines.next()), 3, 4), false);
    add(write_burst(random, 0x53, lines.pa(lines.next()) + 8, 3, 3, AXI_INCR, 0.8), false);

    // Snoop answers held while the port works through the bursts
    bench.hold_rsp_in(true);
    bench.hold_dat_in(true);
    uint64_t start = bench.now();
    for (const Overtake& entry : program) port->submit(entry.burst);
    auto others_done = [&] {
      for (const Overtake& entry : program)
        if (!entry.waits && !entry.done) return false;
      return true;
    };
    while (!others_done() && bench.now() - start < hold_limit && !checker().failed()) bench.cycle();
    if (checker().failed()) return false;
    uint64_t last_other = 0;
    std::string waiting, early;
    for (const Overtake& entry : program) {
      if (!entry.waits && !entry.done) waiting += describe(entry.burst);
      if (entry.waits && entry.done) early += describe(entry.burst);
      if (!entry.waits) last_other = std::max(last_other, entry.done);
    }
    if (!early.empty())
      checker().error("port %d: answered while the snoop answers for lines %010llx and %010llx were held:%s", round,
                      (unsigned long long)read_line, (unsigned long long)write_line, early.c_str());
    if (!waiting.empty())
      checker().error("port %d: not answered within %llu cycles while a read and a write to lines held in M waited "
                      "for their snoop answers:%s", round, (unsigned long long)hold_limit, waiting.c_str());
    if (checker().failed()) return false;
    printf("port %d: %zu bursts of other IDs answered within %llu cycles while the snoop answers were held\n", round,
           program.size() - 4, (unsigned long long)(last_other - start));

    // Answers let through, then the held bursts finish
    uint64_t release = bench.now();
    bench.hold_rsp_in(false);
    bench.hold_dat_in(false);
    if (!bench.run_until([&] { return port->busy() == 0; }, 5000, "the held bursts after the snoop answers"))
      return false;
    uint64_t last_held = 0;
    for (const Overtake& entry : program) last_held = std::max(last_held, entry.done);
    printf("port %d: the held bursts finished %llu cycles after the snoop answers were let through\n", round,
           (unsigned long long)(last_held - release));
    if (!expect_state(read_owner, read_line, Moesi::M, "after a ReadOnce from a port") ||
        !expect_state(write_owner, write_line, Moesi::I, "after a partial write from a port"))
      return false;

    // Written lines read back
    std::set<uint64_t> written;
    for (const Overtake& entry : program)
      if (entry.burst.write)
        for (uint64_t line_pa : IoMaster::lines_of(entry.burst)) written.insert(line_pa);
    program.clear();
    unsigned id = 0;
    for (uint64_t line_pa : written) port->submit(read_burst(0x60 + id++ % 4, line_pa, 0));
    if (!settle_ports(bench, "reading back the written lines")) return false;
  }
  for (IoMaster* master : bench.io) master->on_burst_done = nullptr;
  return bench.drain();
}

// STREAMS
namespace {

constexpr unsigned STREAM_BURST_LINES = 16;
constexpr size_t STREAM_BURSTS_OPEN = 16;

// Port 0 alone, against a fixed 120-cycle memory, with its responses always taken
IoMaster* start_stream(Testbench& bench) {
  bench.configure(MeshConfig::plain(4));
  bench.memory.config = MemoryConfig();
  bench.memory.config.fixed = true;
  bench.memory.config.fixed_latency = 120;
  bench.reset();
  if (!open_ports(bench)) return nullptr;
  IoMaster* port = bench.io[0];
  port->ready_chance = 1.0;
  return port;
}

// Feeds the port, opens the window 1,000 cycles after started() first holds, prints the lines per cycle that done
// counted in the window, and waits for the port to drain.
bool measure_stream(Testbench& bench, IoMaster* port, const Options& options, const char* kind,
                    const std::function<void()>& feed, const std::function<bool()>& started, const long& done) {
  const uint64_t window = options.cycles ? options.cycles : 10000;
  auto run_fed = [&](uint64_t cycles) {
    for (uint64_t cycle = 0; cycle < cycles && !checker().failed(); cycle++) {
      feed();
      bench.cycle();
    }
    return !checker().failed();
  };

  feed();
  const std::string first = std::string("the first address of the ") + kind + " stream";
  if (!bench.run_until(started, 2000, first.c_str()) || !run_fed(1000)) return false;
  const long start = done;
  if (!run_fed(window)) return false;
  printf("I/O %s stream on one port: %.3f lines per cycle over a window of %llu cycles (%ld lines)\n", kind,
         double(done - start) / double(window), (unsigned long long)window, done - start);
  if (done == start) checker().error("no line of the %s stream was done in the window", kind);

  const std::string draining = std::string("the ") + kind + " stream draining";
  return bench.run_until([&] { return port->busy() == 0; }, 20000, draining.c_str());
}

}  // namespace

// READ STREAM
// One port streams 16-line reads of idle lines under four IDs, against a 120-cycle memory with no backpressure and
// with RREADY always high. The rate has no target. Every beat is checked against the reference, every line must
// come back, and the watchdog catches a hang. The master keeps 16 bursts open, twice the port's slots, because a
// burst stays open from its address to its last beat, and with 8 the master's own window set the rate.
bool io_stream(Testbench& bench, const Options& options) {
  IoMaster* port = start_stream(bench);
  if (!port) return false;
  Lines lines(bench);

  long beats = 0, requested = 0;
  auto reference_beat = port->on_read_beat;
  port->on_read_beat = [&](int number, uint64_t pa, int bytes, const LineData& data, bool first) {
    beats++;
    reference_beat(number, pa, bytes, data, first);
  };
  unsigned next_id = 0;
  auto feed = [&] {
    while (port->busy() < STREAM_BURSTS_OPEN) {
      port->submit(
          read_burst(next_id++ % 4, lines.pa(lines.run(STREAM_BURST_LINES)), STREAM_BURST_LINES - 1));
      requested += STREAM_BURST_LINES;
    }
  };

  if (!measure_stream(bench, port, options, "read", feed, [&] { return port->ar_taken > 0; }, beats))
    return false;
  if (beats != requested) checker().error("%ld of the %ld lines read came back", beats, requested);
  port->on_read_beat = reference_beat;
  if (checker().failed()) return false;
  return bench.drain();
}

// WRITE STREAM
// One port streams 16-line writes of whole idle lines under four IDs, against a 120-cycle memory with no
// backpressure and with BREADY always high. The rate has no target. Every written line is read back and checked
// against the reference, every B must come back, and the watchdog catches a hang. The master keeps 16 bursts
// open, as in the read stream.
bool io_write_stream(Testbench& bench, const Options& options) {
  IoMaster* port = start_stream(bench);
  if (!port) return false;
  Lines lines(bench);
  Random& random = bench.random();

  long written = 0, requested = 0;
  std::vector<uint64_t> firsts;
  auto reference_done = port->on_write_done;
  port->on_write_done = [&](int number, const std::map<uint64_t, std::pair<uint64_t, LineData>>& done) {
    written += long(done.size());
    reference_done(number, done);
  };
  unsigned next_id = 0;
  auto feed = [&] {
    while (port->busy() < STREAM_BURSTS_OPEN) {
      uint64_t first = lines.run(STREAM_BURST_LINES);
      firsts.push_back(first);
      port->submit(
          write_burst(random, next_id++ % 4, lines.pa(first), STREAM_BURST_LINES - 1, 6, AXI_INCR, 1.0));
      requested += STREAM_BURST_LINES;
    }
  };

  if (!measure_stream(bench, port, options, "write", feed, [&] { return port->aw_taken > 0; }, written))
    return false;
  if (written != requested) checker().error("%ld of the %ld lines written were answered", written, requested);
  port->on_write_done = reference_done;
  if (checker().failed()) return false;

  // Every written line read back through the reference
  for (size_t burst = 0; burst < firsts.size(); burst++)
    port->submit(read_burst(unsigned(burst % 4), lines.pa(firsts[burst]), STREAM_BURST_LINES - 1));
  if (!settle_ports(bench, "reading back the written lines", 40 * firsts.size() * STREAM_BURST_LINES)) return false;
  printf("read back %ld written lines\n", requested);
  return bench.drain();
}

// REFUSALS
namespace {

struct RefusalCase {
  const char* what;
  bool write;
  unsigned type, size, len;
  uint64_t offset;    // from the line held in M
  bool at_end;        // the held line is the last of its granule
  bool other_slice;
  unsigned reason;
};

// ERR_INFO and ERR_FIRST must both hold exactly this refusal, the only error since the clear
void expect_refusal(Testbench& bench, int port, const RefusalCase& refusal, unsigned id) {
  uint32_t info = (uint32_t(refusal.write) << 16) | (id << 8) | (refusal.reason << 2) | uint32_t(port);
  uint32_t expected = (ERR_IO << 28) | info;
  uint32_t latest = bench.apb_read(REG_ERR_INFO);
  uint32_t first = bench.apb_read(REG_ERR_FIRST);
  uint32_t count = bench.apb_read(REG_ERR_COUNT);
  if (latest != expected)
    checker().error("%s on port %d, ID %02x: ERR_INFO reads %08x, expected %08x", refusal.what, port, id, latest,
                    expected);
  if (first != expected)
    checker().error("%s on port %d, ID %02x: ERR_FIRST reads %08x, expected %08x", refusal.what, port, id, first,
                    expected);
  if (((count >> 16) & 0xfff) != 1 || !((count >> ERR_IO) & 1))
    checker().error("%s: ERR_COUNT reads %08x, expected one error with code %u pending", refusal.what, count, ERR_IO);
}

}  // namespace

bool io_refusals(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);
  ReadLog reads(bench);
  Random& random = bench.random();

  const RefusalCase cases[] = {
      {"FIXED read", false, AXI_FIXED, 6, 3, 0, false, false, BAD_TYPE},
      {"FIXED narrow write", true, AXI_FIXED, 2, 7, 0, false, false, BAD_TYPE},
      {"FIXED read of 256 beats", false, AXI_FIXED, 0, 255, 0, false, false, BAD_TYPE},
      {"reserved-type read", false, AXI_RESERVED, 6, 0, 0, false, false, BAD_TYPE},
      {"reserved-type write", true, AXI_RESERVED, 6, 1, 0, false, false, BAD_TYPE},
      {"size 7 read", false, AXI_INCR, 7, 1, 0, false, false, BAD_SIZE},
      {"size 7 write", true, AXI_INCR, 7, 0, 0, false, false, BAD_SIZE},
      {"WRAP read of 3 beats", false, AXI_WRAP, 6, 2, 0, false, false, BAD_WRAP},
      {"WRAP write of 1 beat", true, AXI_WRAP, 6, 0, 0, false, false, BAD_WRAP},
      {"WRAP read of 6 beats", false, AXI_WRAP, 4, 5, 0, false, false, BAD_WRAP},
      {"WRAP write of 32 beats", true, AXI_WRAP, 3, 31, 0, false, false, BAD_WRAP},
      {"unaligned WRAP read", false, AXI_WRAP, 3, 3, 4, false, false, BAD_WRAP},
      {"unaligned WRAP write", true, AXI_WRAP, 6, 1, 32, false, false, BAD_WRAP},
      {"read across 4 KiB", false, AXI_INCR, 6, 1, 0, true, false, CROSSING},
      {"narrow write across 4 KiB", true, AXI_INCR, 2, 3, 56, true, false, CROSSING},
      {"read of another slice", false, AXI_INCR, 6, 1, 0, false, true, OTHER_SLICE},
      {"narrow write of another slice", true, AXI_INCR, 4, 3, 0, false, true, OTHER_SLICE},
      // Several reasons: the first in the order type, size, WRAP, 4 KiB, slice is logged
      {"FIXED read of another slice", false, AXI_FIXED, 6, 1, 0, false, true, BAD_TYPE},
      {"reserved-type read of size 7", false, AXI_RESERVED, 7, 0, 0, false, false, BAD_TYPE},
      {"size 7 write across 4 KiB", true, AXI_INCR, 7, 1, 0, true, false, BAD_SIZE},
      {"WRAP read of 3 beats of another slice", false, AXI_WRAP, 6, 2, 0, false, true, BAD_WRAP},
      {"write across 4 KiB from another slice", true, AXI_INCR, 6, 1, 0, true, true, CROSSING},
  };
  const unsigned ids[] = {0x00, 0x5a, 0xff, 0x81, 0x3c};

  int index = 0;
  for (const RefusalCase& refusal : cases) {
    int port_index = index % IO_PORTS;
    IoMaster* port = bench.io[port_index];
    unsigned id = ids[index % 5];
    Agent* holder = bench.agents[(5 * index + 2) % AGENTS];
    index++;

    // The line the burst starts on is held dirty, so any snoop or memory access would show
    uint64_t line = refusal.at_end ? lines.granule_end() : lines.next();
    uint64_t line_pa = lines.pa(line);
    if (!make_dirty(bench, {{holder, line}})) return false;
    LineData owned = bench.reference().coherent(line);
    LineData stored = bench.memory.read_line(line_pa);
    uint64_t addr = line_pa + refusal.offset;
    if (refusal.other_slice) addr ^= uint64_t(random.range(1, 15)) << SLICE_LSB;
    IoBurst burst = refusal.write ? write_burst(random, id, addr, refusal.len, refusal.size, refusal.type, 1.0)
                                  : read_burst(id, addr, refusal.len, refusal.size, refusal.type);
    burst.refused = true;

    bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (1u << ERR_IO));
    long memory_accesses = bench.memory.reads + bench.memory.writes;
    port->submit(burst);
    if (!bench.run_until([&] { return port->busy() == 0; }, 3000, refusal.what) || !bench.run(4)) return false;
    expect_refusal(bench, port_index, refusal, id);
    if (holder->state(line) != Moesi::M)
      checker().error("%s: the holder of the line went to %s, so the refused burst made a request", refusal.what,
                      name(holder->state(line)));
    if (bench.memory.reads + bench.memory.writes != memory_accesses || bench.memory.read_line(line_pa) != stored)
      checker().error("%s: memory was accessed for a refused burst", refusal.what);
    if (checker().failed()) return false;

    // The same port and ID carry on: a partial write over the dirty copy, then a read of it, one of them exclusive
    IoBurst write = write_burst(random, id, line_pa, 0, 6, AXI_INCR, 0.5);
    write.lock = index % 2;
    strobe_one(write);
    LineData bytes{};
    uint64_t mask = written_bytes(write, line_pa, bytes);
    LineData expected = overlay(owned, bytes, mask);
    port->submit(write);
    if (!bench.run_until([&] { return port->busy() == 0; }, 4000, "a write after the refusal")) return false;
    IoBurst read = read_burst(id, line_pa, 0);
    read.lock = !write.lock;
    reads.clear();
    port->submit(read);
    if (!bench.run_until([&] { return port->busy() == 0; }, 4000, "a read after the refusal")) return false;
    if (!reads.seen(line_pa) || reads.at(line_pa) != expected)
      checker().error("%s: the read that followed on port %d returned %s, expected %s", refusal.what, port_index,
                      reads.seen(line_pa) ? hex(reads.at(line_pa)).c_str() : "nothing", hex(expected).c_str());
    if (checker().failed()) return false;
  }
  printf("%d refused bursts, each logged and followed by normal traffic\n", index);

  // On every port a refused read and a refused write sit between two good bursts of their ID, and must be
  // answered in that place. The first good burst of each starts on a line held dirty, so it is the slowest.
  std::vector<std::pair<Agent*, uint64_t>> held;
  std::vector<std::vector<IoBurst>> sequences(IO_PORTS);
  for (int port = 0; port < IO_PORTS; port++) {
    unsigned id = 0x40 + unsigned(port);
    uint64_t slow_read = lines.run(2), slow_write = lines.next();
    held.push_back({bench.agents[(7 * port + 3) % AGENTS], slow_read});
    held.push_back({bench.agents[(7 * port + 4) % AGENTS], slow_write});
    IoBurst refused_read = read_burst(id, lines.pa(lines.next()), 2, 6, AXI_FIXED);
    refused_read.refused = true;
    IoBurst refused_write = write_burst(random, id, lines.pa(lines.next()), 1, 7, AXI_INCR, 1.0);
    refused_write.refused = true;
    IoBurst write = write_burst(random, id, lines.pa(slow_write), 0, 6, AXI_INCR, 0.5);
    strobe_one(write);
    IoBurst last_write = write_burst(random, id, lines.pa(lines.next()), 0, 6, AXI_INCR, 1.0);
    sequences[port] = {read_burst(id, lines.pa(slow_read), 1), refused_read, read_burst(id, lines.pa(lines.next()), 0),
                       write, refused_write, last_write};
  }
  if (!make_dirty(bench, held)) return false;
  bench.apb_write(REG_ERR_COUNT, ERR_CLEAR | (1u << ERR_IO));
  for (int port = 0; port < IO_PORTS; port++)
    for (const IoBurst& burst : sequences[port]) bench.io[port]->submit(burst);
  if (!settle_ports(bench, "refused bursts between good ones")) return false;
  uint32_t count = bench.apb_read(REG_ERR_COUNT);
  if (((count >> 16) & 0xfff) != 2 * IO_PORTS)
    checker().error("ERR_COUNT counts %u errors for %d refused bursts", (count >> 16) & 0xfff, 2 * IO_PORTS);
  if (checker().failed()) return false;
  return bench.drain();
}

// CREDIT WAITS
namespace {

// A long full-line write, a narrow partial write and four reads, more than the port can take without a credit
std::vector<IoBurst> waiting_bursts(Testbench& bench, Lines& lines, std::vector<uint64_t>& touched) {
  Random& random = bench.random();
  std::vector<IoBurst> bursts;
  uint64_t first = lines.run(32);
  bursts.push_back(write_burst(random, 0x11, lines.pa(first), 31, 6, AXI_INCR, 1.0));
  uint64_t partial = lines.next();
  bursts.push_back(write_burst(random, 0x12, lines.pa(partial), 3, 4, AXI_INCR, 0.6));
  strobe_one(bursts.back());
  for (int k = 0; k < 4; k++) bursts.push_back(read_burst(0x20 + k % 2, lines.pa(lines.run(4)), 3));
  for (const IoBurst& burst : bursts)
    for (uint64_t pa : IoMaster::lines_of(burst)) touched.push_back(line_of(pa));
  return bursts;
}

// While the port has no credit it must make no request, answer nothing, and hold READY low once its queues are
// full. It must take the rest once credits return.
bool wait_for_credits(Testbench& bench, IoMaster* port, Lines& lines, const std::function<void()>& release,
                      const char* what) {
  std::vector<uint64_t> touched;
  std::vector<IoBurst> bursts = waiting_bursts(bench, lines, touched);
  long offered = 0;
  for (const IoBurst& burst : bursts) offered += 1 + (burst.write ? long(burst.len) + 1 : 0);
  long start = handshakes(port);
  long memory_accesses = bench.memory.reads + bench.memory.writes;
  long answers = port->reads_done + port->writes_done;
  for (const IoBurst& burst : bursts) port->submit(burst);

  const uint64_t window = 1500;
  long taken = start;
  uint64_t last_taken = bench.now();
  for (uint64_t cycle = 0; cycle < window; cycle++) {
    if (!bench.run(1)) return false;
    if (handshakes(port) != taken) {
      taken = handshakes(port);
      last_taken = bench.now();
    }
  }
  printf("%s: port %d took %ld of %ld addresses and beats, then held READY low for %llu cycles\n", what,
         port->port(), taken - start, offered, (unsigned long long)(bench.now() - last_taken));
  if (taken - start >= offered)
    checker().error("%s: port %d took every address and beat with no credit, READY was never held low", what,
                    port->port());
  if (bench.now() - last_taken < window / 2)
    checker().error("%s: port %d still took a transfer %llu cycles into the wait", what, port->port(),
                    (unsigned long long)(last_taken - (bench.now() - window)));
  if (bench.memory.reads + bench.memory.writes != memory_accesses)
    checker().error("%s: %ld memory accesses while port %d had no credit", what,
                    bench.memory.reads + bench.memory.writes - memory_accesses, port->port());
  if (port->reads_done + port->writes_done != answers)
    checker().error("%s: port %d answered a burst before it had a credit", what, port->port());
  if (checker().failed()) return false;

  release();
  if (!bench.run_until([&] { return port->busy() == 0; }, 10000, "the waiting bursts after credits returned"))
    return false;

  // The written lines read back through the same port
  for (size_t i = 0; i < touched.size(); i++) port->submit(read_burst(0x30, lines.pa(touched[i]), 0));
  return settle_ports(bench, "reading back the waiting bursts' lines", 10000);
}

}  // namespace

bool io_credit_wait(Testbench& bench, const Options& options) {
  (void)options;
  bench.configure(MeshConfig::plain(4));
  random_memory(bench);
  bench.reset();
  if (!open_ports(bench)) return false;
  Lines lines(bench);
  if (AGENTS * SHARED_HELD_MAX < SHARED_POOL) {
    checker().error("the agents of this build cannot hold the whole shared pool");
    return false;
  }

  // Agents hold the whole shared pool. Port 2 has never had a credit.
  auto held = [&](int from, int to) {
    int total = 0;
    for (int agent = from; agent < to; agent++) total += bench.agents[agent]->shared_credits();
    return total;
  };
  for (Agent* agent : bench.agents) {
    agent->hold_shared = true;
    agent->enqueue(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return held(0, AGENTS) == SHARED_POOL; }, 4 * SHARED_POOL + 2000,
                       "agents holding the whole shared pool"))
    return false;
  auto release_all = [&] {
    for (Agent* agent : bench.agents) agent->hold_shared = false;
  };
  if (!wait_for_credits(bench, bench.io[2], lines, release_all, "shared pool held by agents")) return false;
  if (!bench.run_until([&] { return bench.quiet(); }, 5000, "agents returning their credits")) return false;

  // Agents 0 to 3 and port 3 share partition 5, whose cap of 4 the agents reach first
  const unsigned shared_partition = 5, cap = 4;
  bench.apb_write(REG_PART_CAP + 4 * shared_partition, cap);
  bench.apb_write(REG_AGENT_MAP, 0x5555);
  bench.apb_write(REG_IO_MAP, shared_partition << 12);
  if (!bench.run(AGENTS + IO_PORTS + 4)) return false;
  for (int agent = 0; agent < 4; agent++) {
    bench.agents[agent]->hold_shared = true;
    bench.agents[agent]->enqueue(QueuedRequest{lines.next(), false, ReqOp::READ_SHARED});
  }
  if (!bench.run_until([&] { return held(0, 4) == int(cap) && agents_idle(bench); }, 3000,
                       "agents reaching their partition's cap") ||
      !bench.run(200))
    return false;
  if (held(0, 4) != int(cap))
    checker().error("agents of partition %u hold %d shared credits, expected its cap of %u", shared_partition,
                    held(0, 4), cap);
  auto release_four = [&] {
    for (int agent = 0; agent < 4; agent++) bench.agents[agent]->hold_shared = false;
  };
  if (!wait_for_credits(bench, bench.io[3], lines, release_four, "partition cap reached by agents")) return false;
  bench.apb_write(REG_AGENT_MAP, 0);
  bench.apb_write(REG_IO_MAP, 0);
  bench.apb_write(REG_PART_CAP + 4 * shared_partition, SHARED_POOL);
  if (!bench.run_until([&] { return bench.quiet(); }, 5000, "agents returning their credits")) return false;

  // Port 1 alone in partition 7 with a cap of 0, raised to 1
  const unsigned empty_partition = 7;
  bench.apb_write(REG_PART_CAP + 4 * empty_partition, 0);
  bench.apb_write(REG_IO_MAP, empty_partition << 4);
  if (!bench.run(AGENTS + IO_PORTS + 4)) return false;
  auto raise_cap = [&] { bench.apb_write(REG_PART_CAP + 4 * empty_partition, 1); };
  if (!wait_for_credits(bench, bench.io[1], lines, raise_cap, "partition cap of 0")) return false;
  bench.apb_write(REG_IO_MAP, 0);
  bench.apb_write(REG_PART_CAP + 4 * empty_partition, SHARED_POOL);
  return bench.drain();
}

// RESET IN MID-BURST
// Every port is inside a long burst and agents run their own traffic when the slice is reset, with every input
// active during reset. A burst is waiting on each port as the reset ends, so it goes in the first cycle the port
// takes it. Normal traffic follows.
bool io_reset(Testbench& bench, const Options& options) {
  (void)options;
  bench.probe_reset = true;
  random_memory(bench);
  bench.configure(MeshConfig::congested(4));
  bench.reset();
  Lines lines(bench);
  ReadLog reads(bench);
  Random& random = bench.random();
  const unsigned ids[IO_PORTS] = {0x07, 0x3e, 0x80, 0xf1};

  for (int round = 0; round < 3; round++) {
    private_traffic(bench, lines, 4);

    // A refusal logged before the reset, which the reset must clear
    IoBurst refused = read_burst(ids[round], lines.pa(lines.next()), 1, 6, AXI_FIXED);
    refused.refused = true;
    IoMaster* refusing = bench.io[round];
    long refused_before = refusing->refused_done;
    refusing->submit(refused);

    // Long bursts on every port
    std::vector<uint64_t> first_written(IO_PORTS);
    std::vector<long> before(IO_PORTS);
    for (int port = 0; port < IO_PORTS; port++) {
      IoMaster* master = bench.io[port];
      first_written[port] = lines.run(GRANULE_LINES);
      master->submit(write_burst(random, ids[port], lines.pa(first_written[port]), GRANULE_LINES - 1, 6, AXI_INCR,
                                 0.9));
      master->submit(read_burst(ids[port], lines.pa(lines.run(32)), 31));
      master->submit(read_burst(ids[port] ^ 1, lines.pa(lines.run(8)), 15, 5));
      before[port] = handshakes(master);
    }
    auto inside = [&] {
      long agent_requests = 0;
      for (Agent* agent : bench.agents) agent_requests += long(agent->outstanding());
      for (int port = 0; port < IO_PORTS; port++)
        if (handshakes(bench.io[port]) < before[port] + 3 || !bench.io[port]->open()) return false;
      return agent_requests >= 4 && refusing->refused_done > refused_before;
    };
    if (!bench.run_until(inside, SWEEP_CYCLES + 3000, "every port inside a burst")) return false;
    if (!bench.run(uint64_t(random.range(0, 30)))) return false;
    if (!((bench.apb_read(REG_ERR_COUNT) >> ERR_IO) & 1))
      checker().error("the refusal before the reset was not logged");
    size_t open = 0;
    long agent_requests = 0;
    for (IoMaster* master : bench.io) {
      if (!master->open()) checker().error("port %d had no burst open at the reset", master->port());
      open += master->open();
    }
    for (Agent* agent : bench.agents) agent_requests += long(agent->outstanding());
    printf("reset at cycle %llu with %zu bursts and %ld agent requests open\n", (unsigned long long)bench.now(), open,
           agent_requests);
    if (agent_requests == 0) checker().error("no agent request was open at the reset");

    // Reset, with a burst on each port ready for the first cycle it can go in
    bench.stop_traffic();
    for (Agent* agent : bench.agents) {
      agent->config = AgentConfig();
      agent->lines.clear();
    }
    bench.reset(int(random.range(1, 12)));
    std::vector<uint64_t> first_line(IO_PORTS);
    std::vector<bool> first_write(IO_PORTS);
    std::vector<LineData> first_expected(IO_PORTS);
    reads.clear();
    for (int port = 0; port < IO_PORTS; port++) {
      IoMaster* master = bench.io[port];
      first_write[port] = (port + round) % 2 == 0;
      first_line[port] = first_write[port] ? lines.next() : first_written[port];
      IoBurst burst = first_write[port]
                          ? write_burst(random, ids[port], lines.pa(first_line[port]), 0, 6, AXI_INCR, 0.8)
                          : read_burst(ids[port], lines.pa(first_line[port]), 0);
      first_expected[port] = bench.memory.read_line(lines.pa(first_line[port]));
      if (burst.write) {
        strobe_one(burst);
        LineData bytes{};
        uint64_t mask = written_bytes(burst, lines.pa(first_line[port]), bytes);
        first_expected[port] = overlay(first_expected[port], bytes, mask);
      }
      master->submit(burst);
      before[port] = handshakes(master);
    }
    uint32_t enable = bench.apb_read(REG_IRQ_ENABLE);
    if (enable != IRQ_ENABLE_RESET)
      checker().error("IRQ_ENABLE reads %08x after a reset with writes offered, expected %08x", enable,
                      IRQ_ENABLE_RESET);
    uint32_t first = bench.apb_read(REG_ERR_FIRST), latest = bench.apb_read(REG_ERR_INFO);
    uint32_t count = bench.apb_read(REG_ERR_COUNT);
    if (first || latest || count)
      checker().error("error log after reset: ERR_FIRST %08x, ERR_INFO %08x, ERR_COUNT %08x, expected all zero", first,
                      latest, count);
    std::vector<uint64_t> accepted(IO_PORTS, 0);
    auto all_accepted = [&] {
      bool all = true;
      for (int port = 0; port < IO_PORTS; port++) {
        if (!accepted[port] && handshakes(bench.io[port]) > before[port]) accepted[port] = bench.now();
        all &= accepted[port] != 0;
      }
      return all;
    };
    if (!bench.run_until(all_accepted, SWEEP_CYCLES + 1000, "first bursts after reset")) return false;
    for (int port = 0; port < IO_PORTS; port++)
      printf("port %d took its first %s %llu cycles after reset\n", port, first_write[port] ? "write" : "read",
             (unsigned long long)(accepted[port] - bench.reset_done));
    if (!settle_ports(bench, "first bursts after reset")) return false;

    // The first writes read back
    for (int port = 0; port < IO_PORTS; port++)
      if (first_write[port]) bench.io[port]->submit(read_burst(ids[port], lines.pa(first_line[port]), 0));
    if (!settle_ports(bench, "reading back the first writes")) return false;
    for (int port = 0; port < IO_PORTS; port++) {
      uint64_t pa = lines.pa(first_line[port]);
      if (!reads.seen(pa) || reads.at(pa) != first_expected[port])
        checker().error("port %d: the first %s after reset left %s in line %010llx, expected %s", port,
                        first_write[port] ? "write" : "read", reads.seen(pa) ? hex(reads.at(pa)).c_str() : "nothing",
                        (unsigned long long)first_line[port], hex(first_expected[port]).c_str());
    }
    if (checker().failed()) return false;
    bench.configure(round == 2 ? MeshConfig::plain(4) : MeshConfig::congested(4));
  }

  // Normal traffic from agents and every port
  private_traffic(bench, lines, 8);
  std::vector<uint64_t> granule(IO_PORTS);
  for (int port = 0; port < IO_PORTS; port++) granule[port] = lines.run(GRANULE_LINES);
  long bursts = 0;
  for (int cycle = 0; cycle < 3000 && !checker().failed(); cycle++) {
    for (int port = 0; port < IO_PORTS; port++) {
      IoMaster* master = bench.io[port];
      if (master->busy() >= 4 || !random.chance(0.05)) continue;
      unsigned len = unsigned(random.range(0, 7));
      uint64_t start = granule[port] + uint64_t(random.range(0, GRANULE_LINES - 1 - long(len)));
      IoBurst burst = random.chance(0.5) ? write_burst(random, unsigned(random.range(0, 3)), lines.pa(start), len, 6,
                                                       AXI_INCR, 0.8)
                                         : read_burst(unsigned(random.range(0, 3)), lines.pa(start), len);
      bool clash = false;
      std::set<uint64_t> busy = master->lines_in_use();
      for (uint64_t pa : IoMaster::lines_of(burst)) clash |= busy.count(pa) > 0;
      if (clash) continue;
      if (burst.write) strobe_one(burst);
      master->submit(burst);
      bursts++;
    }
    bench.cycle();
  }
  if (!bench.run_until([&] { return ports_idle(bench); }, 20000, "bursts after the resets")) return false;
  printf("%ld bursts after the last reset\n", bursts);
  return bench.drain();
}

}  // namespace rb
