#include <algorithm>
#include <map>
#include <vector>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegCfgTables = 0x010;
constexpr uint32_t kRegWrWatermark = 0x030;

// AR handshakes of one memory port, and the first memory read and write of
// each line
struct PortWatch {
  Env &env;
  int port;
  std::vector<uint64_t> accepted;
  std::map<uint64_t, uint64_t> first_read, first_write;

  PortWatch(Env &test_env, int memory_port) : env(test_env), port(memory_port) {
    env.mem->on_read = [this](int at, uint64_t line, uint64_t now) {
      if (at == port) accepted.push_back(now);
      first_read.emplace(line, now);
    };
    env.mem->on_write = [this](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t now) {
      first_write.emplace(line_of(addr), now);
    };
  }

  ~PortWatch() {
    env.mem->on_read = nullptr;
    env.mem->on_write = nullptr;
  }

  // Longest gap between AR handshakes that touches the window
  uint64_t longest_gap(uint64_t from, uint64_t to) const {
    uint64_t gap = 0;
    for (size_t n = 1; n < accepted.size(); n++)
      if (accepted[n] > from && accepted[n - 1] < to) gap = std::max(gap, accepted[n] - accepted[n - 1]);
    return gap;
  }

  uint64_t read_of(uint64_t addr) const {
    auto found = first_read.find(line_of(addr));
    return found == first_read.end() ? kNever : found->second;
  }

  uint64_t write_of(uint64_t addr) const {
    auto found = first_write.find(line_of(addr));
    return found == first_write.end() ? kNever : found->second;
  }
};

// Non-allocating read misses of one slice from two ports, with memory taking
// AR in about one cycle in ten, so that a read of the slice waits at its
// memory port in nearly every cycle
void read_load(Env &env, int slice, int first_port, int second_port) {
  env.mem->cfg.ar_stall = 90;
  int count = 0;
  for (uint64_t line = pick_region(env, 1) / kLineBytes; count < 1200; line++) {
    if (slice_of(line * kLineBytes, false) != slice) continue;
    auto read = make_read(line * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    push(env, count++ % 2 ? second_port : first_port, read);
  }
  env.run(800 + env.rng.below(200));
}

void finish(Env &env) {
  env.mem->cfg.ar_stall = 0;
  env.drain();
}

}  // namespace

// READ MISS BEHIND A WRITE OF ITS LINE
// One slice of a memory port streams read misses, so reads wait at the port
// and writes wait for their age, here 2,000 cycles. A partial write that does
// not allocate misses in the other slice of the port, and a read of the same
// line follows it from another port. That slice has no other read waiting,
// so the read must be presented on ar_valid within 32 + 4N cycles of its AR
// handshake, where N is the longest gap between AR handshakes of the memory
// port meanwhile. The read cannot be presented while the write of its line
// is outstanding at memory, so the cycle in which memory takes the write's
// last W beat is a lower bound of its presentation. The write cannot reach
// its age before its own AW handshake plus that age, which lies beyond the
// bound.
TOP_TEST(review_read_behind_write) {
  const int memory_port = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const int write_slice = 2 * memory_port + int(env.rng.below(2));
  const std::vector<int> ports = shuffled_ports(env);
  const uint32_t age = 2000;
  env.apb_write(kRegWrAge, age);
  PortWatch watch(env, memory_port);
  read_load(env, write_slice ^ 1, ports[0], ports[1]);

  const uint64_t target = line_addr(write_slice, uint32_t(env.rng.below(1024)), 0x2000 + uint32_t(env.rng.below(0x10000)));
  auto write = make_write(env.rng, target + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
  write->cache = 0x2;
  push(env, ports[2], write);
  if (!env.run_until([&] { return write->t_addr != kNever; }, 2000, "AW of the write")) return;
  env.run(40 + env.rng.below(40));
  auto read = make_read(target, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  read->cache = env.rng.pct(50) ? 0xF : 0x2;
  push(env, ports[3], read);
  if (!env.run_until([&] { return read->t_addr != kNever; }, 2000, "AR of the read")) return;
  const uint64_t open_before = env.mem->w_open_cycles(memory_port), beats_before = env.mem->write_beats(memory_port);
  if (!env.run_until([&] { return watch.write_of(target) != kNever; }, 20000, "memory write of the line")) return;
  const uint64_t open_cycles = env.mem->w_open_cycles(memory_port) - open_before;
  const uint64_t beats = env.mem->write_beats(memory_port) - beats_before;
  if (!env.run_until([&] { return watch.read_of(target) != kNever; }, 20000, "memory read of the line")) return;

  // W beats sent while the write waited, for the W channel rule
  Log::info("review_read_behind_write: %llu W beats in %llu cycles with w_ready high from the read's AR to the write's "
            "last W beat",
            (unsigned long long)beats, (unsigned long long)open_cycles);
  const uint64_t written = watch.write_of(target);
  const uint64_t gap = watch.longest_gap(read->t_addr, watch.read_of(target));
  const uint64_t bound = 32 + 4 * gap;
  Log::info("review_read_behind_write: memory port %d, write AW %llu, read AR %llu, write's W done %llu, line AR %llu, "
            "N %llu, bound %llu",
            memory_port, (unsigned long long)write->t_addr, (unsigned long long)read->t_addr,
            (unsigned long long)written, (unsigned long long)watch.read_of(target), (unsigned long long)gap,
            (unsigned long long)bound);
  if (written == kNever || written < read->t_addr)
    Log::error("review_read_behind_write: the write left before the read arrived, the case was not reached");
  else if (read->t_addr + bound >= write->t_addr + age)
    Log::error("review_read_behind_write: the write could reach its age within the bound, the case was not reached");
  else if (written - read->t_addr > bound)
    Log::error("review_read_behind_write: the read of line 0x%llx was presented %llu or more cycles after its AR, "
               "bound %llu with N %llu",
               (unsigned long long)line_of(target), (unsigned long long)(written - read->t_addr),
               (unsigned long long)bound, (unsigned long long)gap);
  finish(env);
}

// READ MISS BEHIND A FULL WRITE-BACK BUFFER
// The same read load runs with WR_WATERMARK.HIGH at 255 and WR_AGE at 4,095
// cycles. Sixteen full-line writes evict the sixteen dirty lines of one set
// of the other slice, which fill its write-back buffer, and their
// write-backs wait behind the reads. A read miss of that set, whose victim is
// dirty too, has no other read of its slice waiting, so it must be
// presented within 32 + 4N cycles. It needs a buffer entry first, and none
// frees before a write-back leaves.
TOP_TEST(review_read_behind_full_wbb) {
  const int memory_port = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const int write_slice = 2 * memory_port + int(env.rng.below(2));
  const std::vector<int> ports = shuffled_ports(env);
  const int entries = int((env.apb_read(kRegCfgTables) >> 8) & 0xFF);
  const uint32_t age = 4095;
  const uint32_t set = uint32_t(env.rng.below(1024));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegWrWatermark, 255 | 254 << 8);
  env.apb_write(kRegWrAge, age);

  // Sixteen dirty lines in the set
  for (uint32_t way = 0; way < 16; way++)
    push(env, ports[2], make_full_line_write(env.rng, line_of(line_addr(write_slice, set, first_tag + way)), way));
  env.drain();

  PortWatch watch(env, memory_port);
  read_load(env, write_slice ^ 1, ports[0], ports[1]);

  // Each evicting write takes a buffer entry
  std::vector<TxnPtr> evicting;
  for (int n = 0; n < entries; n++) {
    evicting.push_back(make_full_line_write(env.rng, line_of(line_addr(write_slice, set, first_tag + 16 + uint32_t(n))),
                                            uint32_t(env.rng.below(16))));
    push(env, ports[2], evicting.back());
  }
  if (!wait_all(env, evicting, 4000, "writes that evict the dirty lines")) return;
  uint64_t first_evict = kNever;
  for (auto &write : evicting) first_evict = std::min(first_evict, write->t_addr);

  const uint64_t target = line_addr(write_slice, set, first_tag + 64);
  auto read = make_read(target, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  push(env, ports[3], read);
  if (!env.run_until([&] { return read->t_addr != kNever; }, 2000, "AR of the read")) return;
  if (!env.run_until([&] { return watch.read_of(target) != kNever; }, 20000, "memory read of the line")) return;

  int left = 0;
  uint64_t first_back = kNever;
  for (uint32_t way = 0; way < 16; way++) {
    uint64_t when = watch.write_of(line_addr(write_slice, set, first_tag + way));
    if (when == kNever) continue;
    first_back = std::min(first_back, when);
    left += when < read->t_addr;
  }
  const uint64_t presented = watch.read_of(target);
  const uint64_t gap = watch.longest_gap(read->t_addr, presented);
  const uint64_t bound = 32 + 4 * gap;
  Log::info("review_read_behind_full_wbb: memory port %d, %d entries, first eviction AW %llu, read AR %llu, first "
            "write-back %llu, line AR %llu, N %llu, bound %llu",
            memory_port, entries, (unsigned long long)first_evict, (unsigned long long)read->t_addr,
            (unsigned long long)first_back, (unsigned long long)presented, (unsigned long long)gap,
            (unsigned long long)bound);
  if (left)
    Log::error("review_read_behind_full_wbb: %d write-backs left before the read arrived, the case was not reached", left);
  else if (read->t_addr + bound >= first_evict + age)
    Log::error("review_read_behind_full_wbb: a write-back could reach its age within the bound, the case was not reached");
  else if (presented - read->t_addr > bound)
    Log::error("review_read_behind_full_wbb: the read miss was presented %llu cycles after its AR, bound %llu with N %llu",
               (unsigned long long)(presented - read->t_addr), (unsigned long long)bound, (unsigned long long)gap);
  finish(env);
}

// READ MISS WITH EVERY MSHR OF ITS SLICE ON MEMORY
// A slice sends NUM_MSHRS read misses, and memory takes every one of them
// at once and holds the data for 800 cycles. Memory keeps ar_ready high, so
// N is 1, and no read of the slice waits at the port. A further read miss of
// the slice must then be presented on ar_valid within 36 cycles of its AR.
TOP_TEST(review_read_mshrs_busy) {
  const int slice = int(env.rng.below(8));
  const int mshrs = int(env.apb_read(kRegCfgTables) & 0xFF);
  env.apb_write(kRegPfCtrl, 0);
  env.mem->cfg.latency = 800;
  PortWatch watch(env, slice / 2);

  std::vector<uint64_t> lines;
  for (int n = 0; n <= mshrs; n++)
    lines.push_back(line_addr(slice, uint32_t(env.rng.below(1024)), 0x2000 + uint32_t(n) * 0x40 + uint32_t(env.rng.below(0x40))));
  for (int n = 0; n < mshrs; n++) {
    auto read = make_read(lines[size_t(n)], 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    push(env, int(env.rng.below(uint64_t(env.num_ports))), read);
  }
  if (!env.run_until([&] { return int(watch.first_read.size()) >= mshrs; }, 2000, "memory reads of every MSHR")) return;
  env.run(10 + env.rng.below(20));

  const uint64_t target = lines.back();
  auto read = make_read(target, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  read->cache = 0x2;
  push(env, int(env.rng.below(uint64_t(env.num_ports))), read);
  if (!env.run_until([&] { return read->t_addr != kNever; }, 2000, "AR of the read")) return;
  if (!env.run_until([&] { return watch.read_of(target) != kNever; }, 5000, "memory read of the last line")) return;
  const uint64_t waited = watch.read_of(target) - read->t_addr;
  Log::info("review_read_mshrs_busy: slice %d, %d MSHRs on memory, read AR %llu, its memory AR %llu cycles later", slice,
            mshrs, (unsigned long long)read->t_addr, (unsigned long long)waited);
  if (waited > 36)
    Log::error("review_read_mshrs_busy: read miss of slice %d presented %llu cycles after its AR, bound 36 with N 1",
               slice, (unsigned long long)waited);
  finish(env);
  env.mem->cfg.latency = 160;
}
