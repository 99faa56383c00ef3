#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "Vmxl_tb.h"
#include "mxl_ram_dpi.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kParts = 16;
constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kRegIrqEnable = 0x084;
constexpr uint32_t kIrqAll = 0x101FF;
constexpr int kPoisonEntries = 8;
constexpr uint8_t kOneWay = 12;   // partition with way 0 only, for certain victims

enum Counter { kHit = 0, kMiss = 1, kEvict = 2, kPrefetch = 3, kPfHit = 4 };
const char *const kCounterNames[kCntKinds] = {"HIT", "MISS", "EVICT", "PREFETCH", "PF_HIT"};

using Counts = std::array<std::array<uint64_t, kCntKinds>, kParts>;

uint32_t counter_addr(int part, int kind) { return kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind); }

uint64_t read_counter(Env &env, int part, int kind) {
  uint64_t low = env.apb_read(counter_addr(part, kind));
  uint32_t high = env.apb_read(counter_addr(part, kind) + 4);
  if (high >> 16) Log::error("CNT_HI[%d][%d] reads 0x%08x, bits 31:16 must read 0", part, kind, high);
  return low | uint64_t(high & 0xFFFF) << 32;
}

Counts read_counters(Env &env) {
  Counts counts{};
  for (int p = 0; p < kParts; p++)
    for (int c = 0; c < kCntKinds; c++) counts[p][c] = read_counter(env, p, c);
  return counts;
}

// Counters are exact once every response is back and nothing has been in
// flight at memory for 32 cycles
void settle(Env &env) {
  env.drain();
  env.run(48);
}

void clear_counters(Env &env) {
  env.apb_write(kRegCntCtrl, 1);
  env.run(4);
}

// Line pieces that reach a slice: every read piece, and every write piece
// with a strobe set
int demand_pieces(const Txn &txn) {
  auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  auto piece_of = burst_pieces(txn.addr, txn.len, txn.size, txn.burst);
  std::set<int> pieces;
  for (int n = 0; n <= txn.len; n++) {
    uint32_t lanes = 0;
    for (int lane = beats[n].lo; lane <= beats[n].hi; lane++) lanes |= 1u << lane;
    if (!txn.write || (txn.wstrb[n] & lanes)) pieces.insert(piece_of[n]);
  }
  return int(pieces.size());
}

struct Tally {
  std::array<uint64_t, kParts> pieces{};
  void push(Env &env, int port, const TxnPtr &txn) {
    pieces[txn->user] += uint64_t(demand_pieces(*txn));
    ::push(env, port, txn);
  }
};

TxnPtr line_read(uint64_t addr, uint8_t cache, uint8_t part, uint32_t id = 0) {
  auto read = make_read(addr & ~uint64_t(kLineBytes - 1), 1, 5, kIncr, id);
  read->cache = cache;
  read->user = part;
  return read;
}

TxnPtr line_write(Env &env, uint64_t addr, uint8_t cache, uint8_t part, uint32_t id = 0) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->cache = cache;
  write->user = part;
  return write;
}

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

// A full-line allocating write of partition kOneWay to another tag of the
// set of addr, which evicts the line there when both are of that partition
void evict_one_way(Env &env, uint64_t addr, uint32_t tag) {
  int slice = slice_of(addr, env.hash_plain);
  uint32_t set = uint32_t(addr >> 9) & 0x3FF;
  push(env, 1, line_write(env, line_addr(slice, set, tag), 0xF, kOneWay, 9));
  env.drain();
}

// irq_o must follow IRQ_STATUS and IRQ_ENABLE within two cycles
void expect_irq(Env &env, bool level, const char *what) {
  for (int cycle = 0; cycle < 3; cycle++) {
    if (bool(env.top->irq_o) == level) return;
    env.step();
  }
  Log::error("%s: irq_o %d two cycles after the register write, expected %d", what, !level, level);
}

// One interrupt cause: raised while disabled, masked, enabled, kept by a
// write of 0 and cleared by a write of 1
void irq_case(Env &env, int bit, int kind, const std::function<void()> &raise, bool first_record = true) {
  uint32_t mask = 1u << bit;
  char what[48];
  std::snprintf(what, sizeof what, "interrupt bit %d", bit);
  env.apb_write(kRegIrqEnable, 0);
  env.apb_write(kRegIrqStatus, kIrqAll);
  env.apb_write(kRegErrStatus, 1);
  if (env.apb_read(kRegIrqStatus) != 0) Log::error("%s: IRQ_STATUS 0x%x after clearing", what, env.apb_read(kRegIrqStatus));
  uint32_t count_before = kind >= 0 ? err_count(env, kind) : 0;

  env.run(2);
  raise();
  env.drain();
  env.run(40);
  bool raised_early = env.top->irq_o;
  uint32_t status = env.apb_read(kRegIrqStatus);
  if (!(status & mask)) {
    Log::error("%s: IRQ_STATUS 0x%05x after its event, bit not set", what, status);
    return;
  }
  if (raised_early) Log::error("%s: irq_o high with IRQ_ENABLE 0", what);
  if (kind >= 0) {
    uint32_t error = env.apb_read(kRegErrStatus);
    if (first_record && (!(error & 1) || int((error >> 8) & 15) != kind))
      Log::error("%s: ERR_STATUS 0x%x, expected a valid record of kind %d", what, error, kind);
    if (err_count(env, kind) <= count_before) Log::error("%s: ERR_COUNT[%d] did not rise", what, kind);
  }

  // Other causes of the same event are cleared so that only this bit acts
  env.apb_write(kRegIrqStatus, status & ~mask);
  env.apb_write(kRegIrqEnable, kIrqAll & ~mask);
  expect_irq(env, false, what);
  env.apb_write(kRegIrqEnable, mask);
  if (env.apb_read(kRegIrqEnable) != mask) Log::error("%s: IRQ_ENABLE reads 0x%x", what, env.apb_read(kRegIrqEnable));
  expect_irq(env, true, what);
  env.apb_write(kRegIrqStatus, 0);
  env.run(4);
  if (!env.top->irq_o || !(env.apb_read(kRegIrqStatus) & mask)) Log::error("%s: a write of 0 cleared the bit", what);
  env.apb_write(kRegIrqEnable, 0);
  expect_irq(env, false, what);
  env.apb_write(kRegIrqEnable, mask);
  expect_irq(env, true, what);
  env.apb_write(kRegIrqStatus, mask);
  expect_irq(env, false, what);
  if (env.apb_read(kRegIrqStatus) & mask) Log::error("%s: bit still set after a write of 1", what);
  env.apb_write(kRegIrqEnable, 0);
}

// Write-back strobes of a line, by half, as seen at memory
struct WriteBackWatch {
  std::vector<std::pair<uint32_t, uint32_t>> strobes;
  WriteBackWatch(Env &env, uint64_t line) {
    env.mem->on_write = [this, line](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t) {
      if (((id >> 6) & 1) && line_of(addr) == line && strb.size() == 2) strobes.push_back({strb[0], strb[1]});
    };
  }
};

// A dirty line whose half holds a double-bit error, evicted so that the half
// enters the poison table
uint64_t poison_line(Env &env, int slice, uint32_t set, uint32_t tag, int half) {
  uint64_t addr = line_addr(slice, set, tag);
  push(env, 0, line_write(env, addr, 0xF, kOneWay, 1));
  env.drain();
  flip_data_bits(env, addr, half, {7 + half, 190});
  env.ecc_lines.insert(line_of(addr));
  evict_one_way(env, addr, tag + 1);
  return addr;
}

}  // namespace

// COUNTERS
// Directed traffic whose hits and misses follow from the specification alone,
// with the prefetcher off, in partitions 1 to 6; evictions in partitions 9 and
// 10 of two ways; then random traffic where hit plus miss must equal the
// demand pieces of every partition
TOP_TEST(counters) {
  const int rotation = int(env.rng.below(4));
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegPartWays + 8 * 9, 0x0003);
  env.apb_write(kRegPartWays + 8 * 10, 0x0003);
  clear_counters(env);
  for (int p = 0; p < kParts; p++) {
    for (int c = 0; c < kCntKinds; c++)
      if (read_counter(env, p, c)) Log::error("counter %s of partition %d not 0 after CNT_CTRL.CLEAR", kCounterNames[c], p);
    for (uint32_t offset = 0x28; offset < 0x40; offset += 4) {
      auto result = env.apb(false, kRegCnt + 0x40 * uint32_t(p) + offset);
      if (!result.slverr || result.data)
        Log::error("counter block of partition %d, offset 0x%02x: pslverr %d data 0x%x, expected unmapped", p, offset,
                   result.slverr, result.data);
    }
  }

  Counts expected{};
  Tally tally;
  for (int p = 1; p <= 6; p++) {
    uint8_t part = uint8_t(p);
    int lines = 3 + p;
    uint64_t base = 0x30000000ULL + uint64_t(p) * 0x1000000ULL + 0x10000 * env.rng.below(16);
    auto at = [&](int region, int n) { return base + uint64_t(region) * 0x100000 + uint64_t(n) * 0x1040; };

    // Allocating read misses, then read and partial write hits
    for (int n = 0; n < lines; n++) tally.push(env, (n + rotation) % 4, line_read(at(0, n), 0xF, part, uint32_t(n)));
    env.drain();
    for (int n = 0; n < lines; n++)
      tally.push(env, (n + 1 + rotation) % 4, line_read(at(0, n), 0x2, part, uint32_t(n)));
    env.drain();
    for (int n = 0; n < lines; n++) {
      auto write = make_write(env.rng, at(0, n) + 8, 0, 3, kIncr, uint32_t(n));
      write->user = part;
      write->cache = 0x2;
      tally.push(env, (n + 2 + rotation) % 4, write);
    }
    env.drain();
    expected[p][kMiss] += uint64_t(lines);
    expected[p][kHit] += 2 * uint64_t(lines);

    // Stashes, then non-allocating reads that miss twice
    for (int n = 0; n < lines; n++)
      tally.push(env, (n + rotation) % 4, line_write(env, at(1, n), 0xF, part, uint32_t(n)));
    for (int n = 0; n < lines; n++)
      tally.push(env, (n + 3 + rotation) % 4, line_read(at(2, n), 0x2, part, uint32_t(n)));
    env.drain();
    for (int n = 0; n < lines; n++)
      tally.push(env, (n + 1 + rotation) % 4, line_read(at(2, n), 0x2, part, uint32_t(n)));
    env.drain();
    expected[p][kMiss] += 3 * uint64_t(lines);

    // A burst of four pieces, and a write with no strobe, which is not counted
    auto wide = make_read(at(3, 0), 7, 5, kIncr, 1);
    wide->user = part;
    tally.push(env, rotation, wide);
    auto empty = make_write(env.rng, at(3, 8), 1, 5, kIncr, 2, 0);
    empty->user = part;
    tally.push(env, (1 + rotation) % 4, empty);
    env.drain();
    expected[p][kMiss] += 4;
  }

  // Partition 9 fills ways 0 and 1 of a set and its third line evicts one of
  // its own; partition 10 then evicts another partition-9 line. A read from
  // partition 11 hits the partition-9 line left, which keeps its partition,
  // so the next eviction by partition 10 counts for 9 or 10, never 11.
  uint64_t evict_lines[5];
  const int evict_slice = int(env.rng.below(8));
  const uint32_t evict_set = 0x3A1 - uint32_t(env.rng.below(0x100));
  for (uint32_t n = 0; n < 5; n++) evict_lines[n] = line_addr(evict_slice, evict_set, 0x500 + n);
  for (int n = 0; n < 3; n++) {
    tally.push(env, rotation, line_read(evict_lines[n], 0xF, 9, uint32_t(n)));
    env.drain();
  }
  tally.push(env, (1 + rotation) % 4, line_read(evict_lines[3], 0xF, 10, 4));
  env.drain();
  expected[9][kMiss] += 3;
  expected[10][kMiss] += 1;
  bool survivor = false;
  for (int n = 0; n < 3 && !survivor; n++) {
    uint64_t memory_reads = env.mem->read_bursts();
    tally.push(env, (2 + rotation) % 4, line_read(evict_lines[n], 0x2, 11, 5));
    env.drain();
    survivor = env.mem->read_bursts() == memory_reads;
    expected[11][survivor ? kHit : kMiss] += 1;
  }
  if (!survivor)
    Log::error("counters: no partition-9 line of slice %d set 0x%x left after one eviction by partition 10", evict_slice,
               evict_set);
  tally.push(env, (3 + rotation) % 4, line_read(evict_lines[4], 0xF, 10, 6));
  env.drain();
  expected[10][kMiss] += 1;

  settle(env);
  Counts seen = read_counters(env);
  for (int p = 0; p < kParts; p++)
    for (int c = 0; c < kCntKinds; c++)
      if (seen[p][c] != expected[p][c] && !(c == kEvict && (p == 9 || p == 10)))
        Log::error("counter %s of partition %d reads %llu, expected %llu", kCounterNames[c], p,
                   (unsigned long long)seen[p][c], (unsigned long long)expected[p][c]);
  if (seen[9][kEvict] < 2 || seen[9][kEvict] + seen[10][kEvict] != 3)
    Log::error("counters: EVICT reads %llu for partition 9 and %llu for partition 10, expected at least 2 and 3 in all",
               (unsigned long long)seen[9][kEvict], (unsigned long long)seen[10][kEvict]);

  // Random traffic on every partition with the prefetcher still off
  clear_counters(env);
  tally.pieces.fill(0);
  uint64_t memory_reads = env.mem->read_bursts();
  for (int i = 0; i < 800; i++) {
    auto txn = random_burst(env.rng, env.rng.pct(45), 0x38000000, 0x40000, 32);
    tally.push(env, int(env.rng.below(env.num_ports)), txn);
  }
  settle(env);
  memory_reads = env.mem->read_bursts() - memory_reads;
  seen = read_counters(env);
  uint64_t misses = 0;
  for (int p = 0; p < kParts; p++) {
    misses += seen[p][kMiss];
    if (seen[p][kHit] + seen[p][kMiss] != tally.pieces[p])
      Log::error("partition %d: HIT %llu plus MISS %llu, expected %llu demand pieces", p,
                 (unsigned long long)seen[p][kHit], (unsigned long long)seen[p][kMiss],
                 (unsigned long long)tally.pieces[p]);
    if (seen[p][kPrefetch] || seen[p][kPfHit])
      Log::error("partition %d: PREFETCH %llu and PF_HIT %llu with the prefetcher off", p,
                 (unsigned long long)seen[p][kPrefetch], (unsigned long long)seen[p][kPfHit]);
  }
  if (memory_reads > misses)
    Log::error("counters: %llu memory reads but only %llu misses with the prefetcher off",
               (unsigned long long)memory_reads, (unsigned long long)misses);

  // Clear after idle leaves every counter 0
  clear_counters(env);
  env.run(16);
  seen = read_counters(env);
  for (int p = 0; p < kParts; p++)
    for (int c = 0; c < kCntKinds; c++)
      if (seen[p][c]) Log::error("counter %s of partition %d reads %llu after a clear", kCounterNames[c], p,
                                 (unsigned long long)seen[p][c]);
}

// Read streams with the prefetcher on: hit plus miss still equals the demand
// pieces, PF_HIT stays within the demand reads, prefetches are counted, and
// every memory read is a demand miss or a counted prefetch
TOP_TEST(counters_prefetch) {
  clear_counters(env);
  Tally tally;
  uint64_t memory_reads = env.mem->read_bursts();
  for (int p = 0; p < env.num_ports; p++) {
    uint64_t base = 0x3C000000ULL + uint64_t(p) * 0x800000ULL;
    for (int n = 0; n < 96; n++) {
      auto read = make_read(base + uint64_t(n) * 256, 7, 5, kIncr, uint32_t(n % 16));
      read->cache = 0xF;
      read->user = uint8_t(4 + p);
      tally.push(env, p, read);
    }
  }
  settle(env);
  memory_reads = env.mem->read_bursts() - memory_reads;
  Counts seen = read_counters(env);
  uint64_t misses = 0, prefetches = 0;
  for (int p = 0; p < kParts; p++) {
    misses += seen[p][kMiss];
    prefetches += seen[p][kPrefetch];
    if (seen[p][kHit] + seen[p][kMiss] != tally.pieces[p])
      Log::error("partition %d: HIT %llu plus MISS %llu, expected %llu demand pieces", p,
                 (unsigned long long)seen[p][kHit], (unsigned long long)seen[p][kMiss],
                 (unsigned long long)tally.pieces[p]);
    if (seen[p][kPfHit] > tally.pieces[p])
      Log::error("partition %d: PF_HIT %llu above its %llu demand read pieces", p, (unsigned long long)seen[p][kPfHit],
                 (unsigned long long)tally.pieces[p]);
  }
  if (prefetches == 0) Log::error("counters_prefetch: no prefetch counted for four streams of 384 lines");
  if (prefetches > memory_reads || memory_reads > misses + prefetches)
    Log::error("counters_prefetch: %llu memory reads against %llu misses and %llu prefetches",
               (unsigned long long)memory_reads, (unsigned long long)misses, (unsigned long long)prefetches);
  Log::info("counters_prefetch: %llu memory reads, %llu misses, %llu prefetches", (unsigned long long)memory_reads,
            (unsigned long long)misses, (unsigned long long)prefetches);
}

// INTERRUPTS
TOP_TEST(irq_ecc_corrected) {
  uint64_t addr = 0x2400000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 0, 0, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_write(env, addr, 0xF, 0));
    env.drain();
    flip_data_bits(env, addr, int(env.rng.below(2)), {int(env.rng.below(266))});
    push(env, int(env.rng.below(env.num_ports)), line_read(addr, 0x2, 0));
  });
}

TOP_TEST(irq_ecc_clean_uncorr) {
  uint64_t addr = 0x2410000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 1, 1, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_read(addr, 0xF, 0));
    env.drain();
    int bit = int(env.rng.below(255));
    flip_data_bits(env, addr, int(env.rng.below(2)), {bit, bit + 1});
    auto read = line_read(addr, 0x2, 0);
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    check_resp(*read, kOkay, "read of a clean line with a double-bit error");
  });
}

TOP_TEST(irq_ecc_dirty_uncorr) {
  uint64_t addr = 0x2420000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 2, 2, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_write(env, addr, 0xF, 0));
    env.drain();
    flip_data_bits(env, addr, 0, {int(env.rng.below(256)), 256 + int(env.rng.below(10))});
    env.ecc_lines.insert(line_of(addr));
    auto read = make_read(addr, 0, 5, kIncr, 2);
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    check_resp(*read, kSlverr, "read of a dirty half with a double-bit error");
  });
}

TOP_TEST(irq_poison_read) {
  env.apb_write(kRegPartWays + 8 * kOneWay, 0x0001);
  uint64_t addr = 0;
  irq_case(env, 3, 3, [&] {
    addr = poison_line(env, int(env.rng.below(8)), 0x1D0 + uint32_t(env.rng.below(16)), 0x600, 1);
    env.apb_write(kRegIrqStatus, kIrqAll);
    env.apb_write(kRegErrStatus, 1);
    auto read = make_read(addr + 32, 0, 5, kIncr, 3);
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    check_resp(*read, kSlverr, "read of a poisoned half");
  });
}

// The victim of the ninth line is logged as kind 2 before its kind 4, so
// only the count of kind 4 is checked
TOP_TEST(irq_poison_full) {
  env.apb_write(kRegPartWays + 8 * kOneWay, 0x0001);
  irq_case(
      env, 4, 4,
      [&] {
        int slice = int(env.rng.below(8));
        uint32_t first_set = 0x1E0 + uint32_t(env.rng.below(16));
        for (uint32_t n = 0; n <= uint32_t(kPoisonEntries); n++)
          poison_line(env, slice, first_set + n, 0x700 + 32 * n, int(env.rng.below(2)));
      },
      false);
}

TOP_TEST(irq_tag_parity) {
  uint64_t addr = 0x2430000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 5, 5, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_read(addr, 0xF, 0));
    env.drain();
    flip_tag(env, addr, int(env.rng.below(28)));
    auto read = line_read(addr, 0x2, 0);
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    check_resp(*read, kOkay, "read of a line whose tag entry fails parity");
  });
}

TOP_TEST(irq_fill_resp) {
  uint64_t addr = 0x2440000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 6, 6, [&] {
    env.mem->regions.push_back({addr, addr + kLineBytes, kDecerr, true, false});
    auto read = line_read(addr, 0xF, 0);
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    env.mem->regions.clear();
    check_resp(*read, kDecerr, "fill that returns DECERR");
  });
}

TOP_TEST(irq_write_thru_resp) {
  uint64_t addr = 0x2450000 + kLineBytes * env.rng.below(0x100);
  irq_case(env, 7, 7, [&] {
    env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, false, true});
    auto write = make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
    write->cache = 0x2;
    push(env, int(env.rng.below(env.num_ports)), write);
    env.drain();
    env.mem->regions.clear();
    check_resp(*write, kSlverr, "write-through that returns SLVERR");
  });
}

TOP_TEST(irq_write_back_resp) {
  env.apb_write(kRegPartWays + 8 * kOneWay, 0x0001);
  uint64_t addr = line_addr(int(env.rng.below(8)), 0x2E0 + uint32_t(env.rng.below(16)), 0x800);
  irq_case(env, 8, 8, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_write(env, addr, 0xF, kOneWay));
    env.drain();
    env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, false, true});
    WriteBackWatch watch(env, line_of(addr));
    evict_one_way(env, addr, 0x801);
    env.mem->regions.clear();
    env.mem->on_write = nullptr;
    if (watch.strobes.empty()) Log::error("irq_write_back_resp: line 0x%llx was not written back", (unsigned long long)addr);
  });
}

TOP_TEST(irq_maint_done) {
  irq_case(env, 16, -1, [&] {
    push(env, int(env.rng.below(env.num_ports)), line_write(env, 0x2460000 + kLineBytes * env.rng.below(0x100), 0xF, 0));
    env.drain();
    auto result = env.maint(1, 3, env.maint_limit);
    if (result != Env::MaintResult::kDone) Log::error("irq_maint_done: clean of scope all did not complete");
  });
}

// CORNER CASES
// Partial writes from three ports and four IDs, to separate bytes, merge into
// an allocating fill that returns SLVERR. Writes that arrived well before the
// fill must leave in one write-through with exactly their strobes, and each
// B carries its response. Kind 6 is logged every round, kind 7 on rounds
// where memory refuses the write-through.
TOP_TEST(merge_fill_slverr_many) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 8; round++) {
    uint64_t base = line_addr((first_slice + round) % 8, 0x2D0 + uint32_t(round), 0x91 + uint32_t(env.rng.below(64)));
    uint64_t line = line_of(base);
    Resp write_resp = round & 1 ? kSlverr : kOkay;
    env.mem->regions.push_back({base, base + kLineBytes, kSlverr, true, (round & 1) != 0});
    uint32_t fills_before = err_count(env, 6), throughs_before = err_count(env, 7);

    std::vector<uint64_t> through;
    env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t) {
      if (line_of(addr) == line && !((id >> 6) & 1) && strb.size() == 2)
        through.push_back(uint64_t(strb[0]) | uint64_t(strb[1]) << 32);
    };
    uint64_t fill_ar = kNever;
    env.mem->on_read = [&](int, uint64_t read_line, uint64_t now) {
      if (read_line == line && fill_ar == kNever) fill_ar = now;
    };

    auto reader = line_read(base, 0x6, 0, 2);
    push(env, 0, reader);
    env.run_until([&] { return fill_ar != kNever; }, 2000, "memory read of the allocating fill");
    std::vector<TxnPtr> writes;
    std::vector<uint64_t> masks;
    for (int n = 0; n < 4; n++) {
      uint64_t offset = uint64_t(8 * ((n * 2 + round) % 8));
      auto write = make_write(env.rng, base + offset, 0, 2, kIncr, uint32_t(3 + n));
      write->cache = uint8_t(n & 1 ? 0x2 : 0xF);
      write->delay = n;
      push(env, 1 + n % 3, write);
      writes.push_back(write);
      masks.push_back(0xFULL << offset);
    }
    env.drain();
    env.mem->on_write = nullptr;
    env.mem->on_read = nullptr;
    env.mem->regions.clear();

    check_resp(*reader, kSlverr, "merge_fill_slverr_many reader");
    uint64_t wanted = 0, seen = 0;
    bool all_early = true;
    for (size_t n = 0; n < writes.size(); n++) {
      check_resp(*writes[n], write_resp, "merge_fill_slverr_many write");
      wanted |= masks[n];
      all_early &= writes[n]->t_last_w != kNever && writes[n]->t_last_w + 60 < fill_ar + uint64_t(env.mem->cfg.latency);
    }
    for (uint64_t mask : through) {
      seen |= mask;
      uint64_t rebuilt = 0;
      for (uint64_t write_mask : masks)
        if (write_mask & mask) rebuilt |= write_mask;
      if (rebuilt != mask)
        Log::error("merge_fill_slverr_many round %d: write-through strobes 0x%016llx are not a union of whole writes",
                   round, (unsigned long long)mask);
    }
    if (seen != wanted)
      Log::error("merge_fill_slverr_many round %d: write-throughs carry 0x%016llx, the writes set 0x%016llx", round,
                 (unsigned long long)seen, (unsigned long long)wanted);
    if (all_early && through.size() != 1) {
      std::string list;
      for (uint64_t mask : through) list += " " + std::to_string(__builtin_popcountll(mask));
      Log::error("merge_fill_slverr_many round %d: %zu write-throughs (bytes each:%s) for four writes that arrived "
                 "before the fill, last W at most %llu cycles after its memory AR",
                 round, through.size(), list.c_str(),
                 (unsigned long long)((*std::max_element(writes.begin(), writes.end(),
                                                         [](auto &a, auto &b) { return a->t_last_w < b->t_last_w; }))
                                          ->t_last_w -
                                      fill_ar));
    }
    env.run(40);
    if (err_count(env, 6) <= fills_before) Log::error("merge_fill_slverr_many round %d: kind 6 not counted", round);
    if ((round & 1) && err_count(env, 7) <= throughs_before)
      Log::error("merge_fill_slverr_many round %d: kind 7 not counted", round);

    push(env, 2, line_read(base, 0xF, 0, 7));
    env.drain();
  }
}

// A dirty victim with a double-bit error in one half is written back with
// that half's strobes clear. Every later read of the half gets SLVERR and is
// logged as kind 3, the other half reads good data, and a write of the whole
// half brings back good data with OKAY.
TOP_TEST(dirty_victim_poison) {
  env.apb_write(kRegPartWays + 8 * kOneWay, 0x0001);
  const int rotation = int(env.rng.below(8));
  for (int round = 0; round < 4; round++) {
    int half = round & 1;
    int slice = (2 * round + 1 + rotation) % 8;
    int first_bit = int(env.rng.below(255));
    uint64_t addr = line_addr(slice, 0x2F0 + uint32_t(round) + 4 * uint32_t(env.rng.below(64)), 0x900);
    push(env, int(env.rng.below(env.num_ports)), line_write(env, addr, 0xF, kOneWay, 1));
    env.drain();
    flip_data_bits(env, addr, half, {first_bit, first_bit + 1});
    env.ecc_lines.insert(line_of(addr));
    uint32_t poison_before = err_count(env, 3);
    {
      WriteBackWatch watch(env, line_of(addr));
      evict_one_way(env, addr, 0x901);
      env.mem->on_write = nullptr;
      if (watch.strobes.size() != 1) {
        Log::error("dirty_victim_poison round %d: %zu write-backs of line 0x%llx", round, watch.strobes.size(),
                   (unsigned long long)addr);
      } else {
        uint32_t bad = half ? watch.strobes[0].second : watch.strobes[0].first;
        uint32_t good = half ? watch.strobes[0].first : watch.strobes[0].second;
        if (bad != 0 || good != 0xFFFFFFFFu)
          Log::error("dirty_victim_poison round %d: write-back strobes 0x%08x 0x%08x, half %d must be clear", round,
                     watch.strobes[0].first, watch.strobes[0].second, half);
      }
    }

    for (int n = 0; n < 3; n++) {
      auto read = make_read(addr + 32 * uint64_t(half), 0, 5, kIncr, uint32_t(n));
      read->cache = uint8_t(n == 1 ? 0xF : 0x2);
      push(env, n, read);
      env.drain();
      check_resp(*read, kSlverr, "read of the poisoned half");
    }
    auto other = make_read(addr + 32 * uint64_t(1 - half), 0, 5, kIncr, 4);
    push(env, 3, other);
    env.drain();
    check_resp(*other, kOkay, "read of the other half");
    env.run(40);
    uint32_t poison_reads = err_count(env, 3) - poison_before;
    if (poison_reads != 3) Log::error("dirty_victim_poison round %d: ERR_COUNT[3] rose by %u, expected 3", round, poison_reads);

    auto rewrite = make_write(env.rng, addr + 32 * uint64_t(half), 0, 5, kIncr, 5);
    rewrite->cache = uint8_t(round & 2 ? 0xF : 0x2);
    push(env, 1, rewrite);
    env.drain();
    check_resp(*rewrite, kOkay, "write of the whole poisoned half");
    env.ecc_lines.erase(line_of(addr));
    auto after = line_read(addr, 0x2, 0, 6);
    push(env, 2, after);
    env.drain();
    check_resp(*after, kOkay, "read after the half was rewritten");
  }
}

// RESET
// AR, AW and W offered and an APB read started while rst_ni is low. Nothing
// is accepted in reset, the APB read completes within 6 cycles after rst_ni
// rises, and the AXI requests are served once the tags are initialised.
TOP_TEST(reset_access_in_reset) {
  for (int round = 0; round < 2; round++) {
    random_traffic(env, 200, 0xE600000, 0x8000);
    env.run(200 + env.rng.below(400));
    env.begin_reset();
    env.offer_in_reset = true;
    uint64_t addr = 0xE680000 + uint64_t(round) * 0x1000;
    auto read = make_read(addr, 1, 5, kIncr, 1);
    auto write = make_write(env.rng, addr + 0x40, 1, 5, kIncr, 2);
    push(env, 0, read);
    push(env, 1, write);
    env.run(3);
    env.top->apb_psel = 1;
    env.top->apb_pwrite = 0;
    env.top->apb_paddr = kRegId;
    env.top->apb_penable = 0;
    env.step();
    env.top->apb_penable = 1;
    env.run(5 + uint64_t(round) * 4);
    env.end_reset();
    env.offer_in_reset = false;

    bool done = false;
    for (int cycle = 0; cycle < 12 && !done; cycle++) {
      env.top->clk_i = 0;
      env.top->eval();
      done = env.top->apb_pready;
      uint32_t data = env.top->apb_prdata;
      bool slverr = env.top->apb_pslverr;
      env.step();
      if (done && (data != 0x4D584C43u || slverr))
        Log::error("reset_access_in_reset: ID read across reset returned 0x%08x, pslverr %d", data, slverr);
    }
    env.top->apb_psel = 0;
    env.top->apb_penable = 0;
    if (!done || env.now() > env.reset_release() + 7)
      Log::error("reset_access_in_reset: APB read started in reset completed %llu cycles after rst_ni rose",
                 (unsigned long long)(env.now() - env.reset_release()));
    wait_all(env, {read, write}, env.init_limit + 2000, "AXI requests offered during reset");
    if (read->t_addr < env.reset_release() || write->t_addr < env.reset_release())
      Log::error("reset_access_in_reset: address accepted before rst_ni rose");
    env.drain();
  }
}

// Every register, table and counter returns to its reset value after a reset
// in mid-traffic, reservations are gone and dirty data is lost
TOP_TEST(reset_clears_state) {
  uint64_t dirty = 0xE700000, reserved = 0xE710000;
  env.apb_write(kRegPartWays + 8 * 3, 0x0F0F);
  env.apb_write(kRegPartCfg + 8 * 3, 100);
  env.apb_write(0x024, 9);
  env.apb_write(kRegWrAge, 77);
  env.apb_write(kRegIrqEnable, kIrqAll);
  env.mem->regions.push_back({0xE720000, 0xE720040, kSlverr, true, false});
  push(env, 0, make_read(0xE720000, 1, 5, kIncr, 1));
  push(env, 1, line_write(env, dirty, 0xF, 3));
  auto excl = make_read(reserved, 0, 3, kIncr, 5);
  excl->lock = true;
  push(env, 2, excl);
  env.drain();
  env.mem->regions.clear();
  random_traffic(env, 300, 0xE740000, 0x8000);
  env.run(300);
  env.reset(6);
  env.wait_init();

  struct Expect {
    uint32_t addr, value;
  } values[] = {{0x020, 0}, {0x024, 4}, {0x028, 1 | 112 << 8}, {0x030, 16 | 8 << 8}, {0x034, 512}, {0x040, 0},
                {0x054, 0}, {kRegIrqStatus, 0}, {kRegIrqEnable, 0}, {kRegErrStatus, 0},
                {kRegPartWays + 8 * 3, 0xFFFF}, {kRegPartCfg + 8 * 3, 16384}};
  for (auto &expect : values) {
    uint32_t value = env.apb_read(expect.addr);
    if (value != expect.value)
      Log::error("reset_clears_state: register 0x%03x reads 0x%x after reset, expected 0x%x", expect.addr, value,
                 expect.value);
  }
  for (int kind = 0; kind < 9; kind++)
    if (err_count(env, kind)) Log::error("reset_clears_state: ERR_COUNT[%d] not 0 after reset", kind);
  Counts seen = read_counters(env);
  for (int p = 0; p < kParts; p++)
    for (int c = 0; c < kCntKinds; c++)
      if (seen[p][c]) Log::error("reset_clears_state: counter %s of partition %d not 0 after reset", kCounterNames[c], p);
  if (env.top->irq_o) Log::error("reset_clears_state: irq_o high after reset");

  // The reservation made before the reset is gone, and the dirty line reads
  // as memory holds it, which the model expects after a reset
  auto write = make_write(env.rng, reserved, 0, 3, kIncr, 5);
  write->lock = true;
  push(env, 2, write);
  push(env, 3, line_read(dirty, 0x2, 0, 3));
  env.drain();
  check_resp(*write, kOkay, "exclusive write whose reservation predates the reset");
}

// PARTITIONS
// Partition 5 with a quota of 20 lines reads 60 lines of one slice in turn, in
// 60 sets, with the allocate hint. The first 20 allocate and the rest behave
// as non-allocating, so reading all 60 again goes to memory exactly 40 times.
// Raising the quota to 22 and sending four allocating misses at once must
// leave 20 to 22 lines, because misses decided back to back may be refused
// up to two lines below the quota. Another slice is not limited by that count.
// The prefetcher is off so that memory reads are demand reads.
TOP_TEST(quota_limit) {
  env.require_invariants = true;
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegPartCfg + 8 * 5, 20);
  const int limited = int(env.rng.below(8)), other = (limited + 1 + int(env.rng.below(7))) % 8;
  const uint32_t first_set = 0x100 + 0x80 * uint32_t(env.rng.below(6));
  std::vector<uint64_t> lines;
  for (uint32_t n = 0; n < 60; n++) lines.push_back(line_addr(limited, first_set + n, 0x3300 + n));
  for (auto line : lines) {
    push(env, int(line >> 9) % 4, line_read(line, 0xF, 5, 1));
    env.drain();
  }
  for (uint32_t n = 0; n < 15; n++) push(env, 1, line_read(line_addr(other, first_set + n, 0x3300), 0xF, 5, 2));
  env.drain();

  auto held = [&] {
    int count = 0;
    for (uint32_t n = 0; n < 80; n++) count += find_line(env, line_addr(limited, first_set + n, 0x3300 + n)).part == 5;
    return count;
  };
  uint64_t memory_reads = env.mem->read_bursts();
  for (auto line : lines) push(env, 0, line_read(line, 0x2, 5, 3));
  for (uint32_t n = 0; n < 15; n++) push(env, 2, line_read(line_addr(other, first_set + n, 0x3300), 0x2, 5, 4));
  env.drain();
  memory_reads = env.mem->read_bursts() - memory_reads;
  if (memory_reads != 40)
    Log::error("quota_limit: reading 60 lines of slice %d and 15 of slice %d again made %llu memory reads, expected 40",
               limited, other, (unsigned long long)memory_reads);
  if (held() != 20)
    Log::error("quota_limit: partition 5 holds %d lines of slice %d with a quota of 20", held(), limited);

  env.apb_write(kRegPartCfg + 8 * 5, 22);
  env.run(8);
  for (uint32_t n = 60; n < 64; n++) push(env, int(n % 4), line_read(line_addr(limited, first_set + n, 0x3300 + n), 0xF, 5, n % 16));
  env.drain();
  int count = held();
  if (count < 20 || count > 22)
    Log::error("quota_limit: four misses two lines below a quota of 22 left %d lines", count);
}

// Partition 7 fills every way of three sets of one slice with dirty lines,
// then shrinks to ways 0 to 3 under its own traffic. New allocations must
// follow the new mask four cycles after the write, and after the trim walk
// the end-of-test check finds no line of 7 outside its mask and no dirty
// data lost.
TOP_TEST(trim_shrink) {
  env.require_invariants = true;
  const int slice = int(env.rng.below(8));
  for (uint32_t set = 0; set < 3; set++)
    for (uint32_t tag = 0; tag < 16; tag++)
      push(env, int(tag % 4), line_write(env, line_addr(slice, 0x40 + set, 0x2100 + tag), 0xF, 7, tag));
  env.drain();
  for (int i = 0; i < 200; i++) {
    auto txn = random_burst(env.rng, env.rng.pct(50), 0xE800000, 0x20000, 8);
    txn->user = 7;
    push(env, int(env.rng.below(env.num_ports)), txn);
  }
  env.run(150);
  env.apb_write(kRegPartWays + 8 * 7, 0x000F);
  env.run(8);

  std::vector<uint64_t> fresh;
  for (uint32_t n = 0; n < 12; n++) fresh.push_back(line_addr(4, 0x200 + n, 0x2200 + n));
  for (auto line : fresh) push(env, 3, line_read(line, 0xF, 7, 5));
  env.drain();
  for (auto line : fresh) {
    Placement place = find_line(env, line);
    if (place.way >= 4)
      Log::error("trim_shrink: line 0x%llx of partition 7 allocated in way %d after its mask became 0x000f",
                 (unsigned long long)line, place.way);
  }
}

// A partition holds 48 dirty lines in three sets of one slice and more under
// random traffic when its quota drops below 48. After the trim walk no slice
// holds more of its lines than the new quota and no dirty data is lost.
TOP_TEST(trim_quota) {
  env.require_invariants = true;
  const uint8_t part = pick_partition(env);
  const int slice = int(env.rng.below(8));
  const uint32_t first_set = uint32_t(env.rng.below(1022));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const int first_port = int(env.rng.below(uint64_t(env.num_ports)));
  const uint64_t base = pick_region(env, 1);
  for (uint32_t set = 0; set < 3; set++)
    for (uint32_t tag = 0; tag < 16; tag++)
      push(env, (first_port + int(tag)) % env.num_ports,
           line_write(env, line_addr(slice, first_set + set, first_tag + tag), 0xF, part, uint32_t(env.rng.below(16))));
  env.drain();
  for (int i = 0; i < 200; i++) {
    auto txn = random_burst(env.rng, env.rng.pct(50), base, 0x20000, 8);
    txn->user = part;
    push(env, int(env.rng.below(env.num_ports)), txn);
  }
  env.run(100 + env.rng.below(100));
  env.apb_write(kRegPartCfg + 8 * part, 16 + uint32_t(env.rng.below(24)));
  env.drain();
}

// END-OF-TEST CLEAN
// Random traffic, then the clean of scope all at the end must run and leave
// memory equal to the model
TOP_TEST(invariants_clean) {
  env.require_clean = true;
  env.require_invariants = true;
  random_traffic(env, 400, 0x6100000, 0x40000);
  env.drain();
}
