#include <algorithm>
#include <array>
#include <functional>
#include <string>
#include <vector>

#include "Vmxl_tb.h"
#include "mxl_ram_dpi.h"
#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kRegIrqEnable = 0x084;
constexpr uint32_t kRegErrAddrHi = 0x098;
constexpr uint32_t kRegTrimStatus = 0x048;
constexpr uint32_t kIrqAll = 0x101FF;
constexpr int kKinds = 9;
constexpr int kSlices = 8;
constexpr int kPoisonEntries = 8;
constexpr int kCheckBit = 256;        // check bit j is bit 256 + j of the stored word
constexpr uint8_t kOneWay = 12;       // partition with way 0 only, for certain victims
constexpr uint64_t kLogBound = 32;    // cycles from the port transfer to the log
constexpr uint64_t kSettle = 600;     // cycles after the last response before counts are read
constexpr uint32_t kLocMask = 0x3FF | 0xFu << 16 | 7u << 24 | 1u << 28;
constexpr uint32_t kInfoMask = 0x3FF | 3u << 16;

enum Kind {
  kCorrected = 0,
  kCleanUncorr = 1,
  kDirtyUncorr = 2,
  kPoisonRead = 3,
  kPoisonFull = 4,
  kTagParity = 5,
  kFillResp = 6,
  kWriteThruResp = 7,
  kWriteBackResp = 8
};

using Counts = std::array<uint32_t, kKinds>;

// RECORDS
// One error as the first-error registers show it, fields that its kind does
// not record being 0
struct Record {
  int kind = 0;
  uint64_t addr = 0;
  uint32_t loc = 0;
  uint32_t info = 0;

  bool operator==(const Record &other) const {
    return kind == other.kind && addr == other.addr && loc == other.loc && info == other.info;
  }
  std::string str() const {
    char text[128];
    std::snprintf(text, sizeof text,
                  "kind %d addr 0x%010llx slice %u set 0x%03x way %u half %u syndrome 0x%03x resp %u",
                  kind, (unsigned long long)addr, (loc >> 24) & 7, loc & 0x3FF, (loc >> 16) & 15, (loc >> 28) & 1,
                  info & 0x3FF, (info >> 16) & 3);
    return text;
  }
};

uint32_t set_of(uint64_t addr) { return uint32_t(addr >> 9) & 0x3FF; }

uint32_t location(uint64_t addr, int way, int half) {
  return set_of(addr) | uint32_t(way) << 16 | uint32_t(slice_of(addr, false)) << 24 | uint32_t(half) << 28;
}

uint64_t line_base(uint64_t addr) { return addr & ~uint64_t(kLineBytes - 1); }

Record data_record(int kind, uint64_t addr, int way, int half, uint32_t syndrome) {
  return {kind, line_base(addr) + 32 * uint64_t(half), location(addr, way, half), syndrome};
}

Record poison_record(int kind, uint64_t addr, int half) {
  return {kind, line_base(addr) + 32 * uint64_t(half), location(addr, 0, half), 0};
}

Record tag_record(uint64_t addr, int way) { return {kTagParity, 0, location(addr, way, 0), 0}; }

Record memory_record(int kind, uint64_t addr, Resp resp) {
  return {kind, line_base(addr), location(addr, 0, 0), uint32_t(resp) << 16};
}

bool record_valid(Env &env) { return env.apb_read(kRegErrStatus) & 1; }

Record read_record(Env &env) {
  Record record;
  record.kind = int((env.apb_read(kRegErrStatus) >> 8) & 15);
  record.addr = env.apb_read(kRegErrAddrLo) & ~0x1Fu;
  record.addr |= uint64_t(env.apb_read(kRegErrAddrHi) & 0xFF) << 32;
  record.loc = env.apb_read(kRegErrLoc) & kLocMask;
  record.info = env.apb_read(kRegErrInfo) & kInfoMask;
  return record;
}

Counts read_counts(Env &env) {
  Counts counts{};
  for (int kind = 0; kind < kKinds; kind++)
    counts[kind] = env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF;
  return counts;
}

void check_counts(const char *test, const Counts &seen, const Counts &expected) {
  for (int kind = 0; kind < kKinds; kind++)
    if (seen[kind] != expected[kind])
      Log::error("%s: ERR_COUNT[%d] is %u, expected %u", test, kind, seen[kind], expected[kind]);
}

uint32_t irq_mask(const Counts &counts) {
  uint32_t mask = 0;
  for (int kind = 0; kind < kKinds; kind++)
    if (counts[kind]) mask |= 1u << kind;
  return mask;
}

void clear_log(Env &env) {
  env.apb_write(kRegErrStatus, 1u << 31 | 1);
  env.apb_write(kRegIrqStatus, kIrqAll);
}

// Shrinking partition kOneWay to way 0 starts a trim walk, and its passes
// would find the spoiled tag entries before the test's own reads do, so the
// walk must end first
void one_way_partition(Env &env) {
  env.apb_write(kPartTable + 8 * kOneWay, 0x0001);
  if (!env.run_until([&] { return !(env.apb_read(kRegTrimStatus) & 1); }, env.maint_limit, "trim walk of partition 12"))
    Log::error("trim walk of partition %d did not end", kOneWay);
}

// TRAFFIC
TxnPtr line_read(uint64_t addr, uint8_t cache, uint32_t id) {
  auto read = make_read(line_base(addr), 1, 5, kIncr, id);
  read->cache = cache;
  return read;
}

TxnPtr line_write(Env &env, uint64_t addr, uint8_t part, uint32_t id) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->cache = 0xF;
  write->user = part;
  return write;
}

TxnPtr through_write(Env &env, uint64_t addr, uint32_t id) {
  auto write = make_write(env.rng, line_base(addr) + 8 * env.rng.below(8), 0, 3, kIncr, id);
  write->cache = 0x2;
  return write;
}

// Two distinct check bits of a word
std::pair<int, int> check_pair(Env &env) {
  int first = int(env.rng.below(10));
  int second = (first + 1 + int(env.rng.below(9))) % 10;
  return {first, second};
}

Resp memory_error(Env &env) { return env.rng.pct(50) ? kSlverr : kDecerr; }

// Hands out lines of distinct sets in each slice, so that no prepared line
// evicts another and every tag-parity error is alone in its set
class LinePool {
 public:
  LinePool(Env &env, uint32_t tag_base) : tag_base_(tag_base) {
    for (int slice = 0; slice < kSlices; slice++) next_set_[slice] = uint32_t(env.rng.below(1024));
  }
  uint64_t take(int slice) {
    uint32_t set = next_set_[slice]++ & 0x3FF;
    return line_addr(slice, set, tag_base_ + uint32_t(slice));
  }

 private:
  uint32_t tag_base_;
  std::array<uint32_t, kSlices> next_set_{};
};

// Another tag of the same slice and set
uint64_t same_set(uint64_t addr, uint32_t tag) { return line_addr(slice_of(addr, false), set_of(addr), tag); }

// Writes or fills the lines and waits until they are all in the cache
void make_resident(Env &env, const std::vector<uint64_t> &lines, const std::vector<bool> &dirty, uint8_t part) {
  for (size_t n = 0; n < lines.size(); n++) {
    int port = int(env.rng.below(uint64_t(env.num_ports)));
    if (dirty[n]) {
      push(env, port, line_write(env, lines[n], part, uint32_t(n & 15)));
    } else {
      auto read = line_read(lines[n], 0xF, uint32_t(n & 15));
      read->user = part;
      push(env, port, read);
    }
  }
  env.drain();
}

int way_of(Env &env, uint64_t addr) {
  int way = find_line(env, addr).way;
  if (way < 0) Log::error("line 0x%010llx is not in the cache after its fill", (unsigned long long)addr);
  return way;
}

// Dirty lines of partition kOneWay whose given half holds two flipped check
// bits, each evicted by a write of another tag, so that the half enters its
// slice's poison table. The evictions log kind 2 before the test begins.
void poison_halves(Env &env, const std::vector<uint64_t> &lines, const std::vector<int> &halves, uint32_t evict_tag) {
  make_resident(env, lines, std::vector<bool>(lines.size(), true), kOneWay);
  for (size_t n = 0; n < lines.size(); n++) {
    auto [first, second] = check_pair(env);
    flip_data_bits(env, lines[n], halves[n], {kCheckBit + first, kCheckBit + second});
    env.ecc_lines.insert(line_of(lines[n]));
  }
  for (size_t n = 0; n < lines.size(); n++)
    push(env, int(n % uint64_t(env.num_ports)),
         line_write(env, same_set(lines[n], evict_tag), kOneWay, uint32_t(n & 15)));
  env.drain();
}

// FLOOD PLAN
// Every error that the flood injects, as its record would show it, with the
// counts it must leave and the traffic of each wave
struct Flood {
  std::vector<Record> records;
  Counts counts{};
  std::vector<TxnPtr> waves[2];
  std::vector<ErrRegion> regions;
  std::vector<uint64_t> parity;   // lines whose tag entry was spoiled

  void expect(const Record &record, uint32_t times) {
    if (std::find(records.begin(), records.end(), record) == records.end()) records.push_back(record);
    counts[record.kind] += times;
  }
  bool known(const Record &record) const {
    return std::find(records.begin(), records.end(), record) != records.end();
  }
};

// Errors of every kind in every slice. Kinds 0, 2 and 3 are read in both
// waves, because reading them changes nothing. Kinds 1 and 5 are read once,
// because the first read replaces the line, and kinds 6 and 7 use fresh lines
// in each wave, because a second miss to a line may merge with the first.
// One slice holds eight poisoned halves, so a ninth dirty victim with a bad
// half logs kinds 2 and 4.
Flood plan_flood(Env &env, LinePool &pool, int full_slice) {
  Flood flood;
  std::vector<uint64_t> corrected, clean_bad, dirty_bad, parity, poisoned, write_back;
  std::vector<bool> corrected_dirty;
  std::vector<int> poisoned_half;
  for (int slice = 0; slice < kSlices; slice++) {
    for (int n = 0; n < 3; n++) corrected.push_back(pool.take(slice)), corrected_dirty.push_back(env.rng.pct(50));
    for (int n = 0; n < 2; n++) clean_bad.push_back(pool.take(slice));
    for (int n = 0; n < 2; n++) dirty_bad.push_back(pool.take(slice));
    for (int n = 0; n < 2; n++) parity.push_back(pool.take(slice));
    int poison_count = slice == full_slice ? kPoisonEntries : 1 + int(env.rng.below(2));
    for (int n = 0; n < poison_count; n++) {
      poisoned.push_back(pool.take(slice));
      poisoned_half.push_back(int(env.rng.below(2)));
    }
    write_back.push_back(pool.take(slice));
  }
  uint64_t ninth = pool.take(full_slice);

  // Resident lines
  std::vector<uint64_t> lines = corrected;
  std::vector<bool> dirty = corrected_dirty;
  for (uint64_t addr : clean_bad) lines.push_back(addr), dirty.push_back(false);
  for (uint64_t addr : dirty_bad) lines.push_back(addr), dirty.push_back(true);
  for (uint64_t addr : parity) lines.push_back(addr), dirty.push_back(false);
  make_resident(env, lines, dirty, 0);
  make_resident(env, write_back, std::vector<bool>(write_back.size(), true), kOneWay);
  make_resident(env, {ninth}, {true}, kOneWay);
  poison_halves(env, poisoned, poisoned_half, 0x1F000);

  // Bit flips
  for (uint64_t addr : corrected) {
    int way = way_of(env, addr);
    int halves = 1 + int(env.rng.below(3));
    for (int half = 0; half < 2; half++) {
      if (!((halves >> half) & 1)) continue;
      int bit = int(env.rng.below(10));
      flip_data_bits(env, addr, half, {kCheckBit + bit});
      flood.expect(data_record(kCorrected, addr, way, half, 1u << bit), 2);
    }
  }
  for (uint64_t addr : clean_bad) {
    int way = way_of(env, addr), half = int(env.rng.below(2));
    auto [first, second] = check_pair(env);
    flip_data_bits(env, addr, half, {kCheckBit + first, kCheckBit + second});
    flood.expect(data_record(kCleanUncorr, addr, way, half, 1u << first | 1u << second), 1);
  }
  for (uint64_t addr : dirty_bad) {
    int way = way_of(env, addr), half = int(env.rng.below(2));
    auto [first, second] = check_pair(env);
    flip_data_bits(env, addr, half, {kCheckBit + first, kCheckBit + second});
    env.ecc_lines.insert(line_of(addr));
    flood.expect(data_record(kDirtyUncorr, addr, way, half, 1u << first | 1u << second), 2);
  }
  for (uint64_t addr : parity) {
    int way = way_of(env, addr);
    flip_tag(env, addr, int(env.rng.below(27)));
    flood.expect(tag_record(addr, way), 1);
    flood.parity.push_back(addr);
  }
  for (size_t n = 0; n < poisoned.size(); n++)
    flood.expect(poison_record(kPoisonRead, poisoned[n], poisoned_half[n]), 2);
  {
    int half = int(env.rng.below(2));
    auto [first, second] = check_pair(env);
    flip_data_bits(env, ninth, half, {kCheckBit + first, kCheckBit + second});
    env.ecc_lines.insert(line_of(ninth));
    flood.expect(data_record(kDirtyUncorr, ninth, 0, half, 1u << first | 1u << second), 1);
    flood.expect(poison_record(kPoisonFull, ninth, half), 1);
  }

  // Memory errors
  for (uint64_t addr : write_back) {
    Resp resp = memory_error(env);
    flood.regions.push_back({line_base(addr), line_base(addr) + kLineBytes, resp, false, true});
    flood.expect(memory_record(kWriteBackResp, addr, resp), 1);
  }
  std::vector<uint64_t> fills[2], throughs[2];
  for (int wave = 0; wave < 2; wave++)
    for (int slice = 0; slice < kSlices; slice++) {
      for (int n = 0; n < 2; n++) {
        uint64_t addr = pool.take(slice);
        Resp resp = memory_error(env);
        flood.regions.push_back({addr, addr + kLineBytes, resp, true, false});
        flood.expect(memory_record(kFillResp, addr, resp), 2);
        fills[wave].push_back(addr);
      }
      for (int n = 0; n < 2; n++) {
        uint64_t addr = pool.take(slice);
        Resp resp = memory_error(env);
        flood.regions.push_back({addr, addr + kLineBytes, resp, false, true});
        flood.expect(memory_record(kWriteThruResp, addr, resp), 1);
        throughs[wave].push_back(addr);
      }
    }

  // Waves
  uint32_t id = 0;
  auto read = [&](int wave, uint64_t addr, uint8_t cache) {
    flood.waves[wave].push_back(line_read(addr, cache, id++ & 15));
  };
  for (int wave = 0; wave < 2; wave++) {
    for (uint64_t addr : corrected) read(wave, addr, 0x2);
    for (uint64_t addr : dirty_bad) read(wave, addr, 0x2);
    for (uint64_t addr : poisoned) read(wave, addr, 0x2);
    for (uint64_t addr : fills[wave]) read(wave, addr, env.rng.pct(50) ? 0xF : 0x2);
    for (uint64_t addr : throughs[wave]) flood.waves[wave].push_back(through_write(env, addr, id++ & 15));
  }
  for (uint64_t addr : clean_bad) read(0, addr, 0x2);
  for (uint64_t addr : parity) read(0, addr, 0x2);
  for (uint64_t addr : write_back)
    flood.waves[0].push_back(line_write(env, same_set(addr, 0x1F100), kOneWay, id++ & 15));
  flood.waves[0].push_back(line_write(env, same_set(ninth, 0x1F100), kOneWay, id++ & 15));
  for (auto &wave : flood.waves) std::shuffle(wave.begin(), wave.end(), env.rng.gen);
  return flood;
}

void push_waves(Env &env, Flood &flood) {
  for (auto &region : flood.regions) env.mem->regions.push_back(region);
  for (auto &wave : flood.waves)
    for (auto &txn : wave) push(env, int(env.rng.below(uint64_t(env.num_ports))), txn);
}

// A record read while errors arrive must be one that the test injected, with
// every field from that one error, and must not change while VALID is 1
bool take_record(Env &env, const Flood &flood, const char *test, Record *taken) {
  uint32_t status = env.apb_read(kRegErrStatus);
  if (!(status & 1)) return false;
  Record record = read_record(env);
  uint32_t again = env.apb_read(kRegErrStatus);
  if ((again & 0xF01) != (status & 0xF01))
    Log::error("%s: ERR_STATUS changed from 0x%x to 0x%x while VALID was 1", test, status, again);
  if (!flood.known(record)) Log::error("%s: record %s matches no injected error", test, record.str().c_str());
  *taken = record;
  return true;
}

}  // namespace

// FIELDS OF EACH KIND
// Every kind is raised alone, in a random slice and at an address with bit 39
// set, and every field of the first-error record is compared, 0 where the
// kind does not record it. Check-bit flips make the syndrome known: 1 << j
// for one, and the two bits for two. The tag-parity case spoils two entries
// of one set and expects the lower way and one count.
TOP_TEST(errlog_record_fields) {
  one_way_partition(env);
  LinePool pool(env, 0x100000 | uint32_t(env.rng.below(0x800)) << 8);
  Counts expected = read_counts(env);

  auto check = [&](const char *name, const std::vector<Record> &allowed, const Counts &added) {
    env.drain();
    env.run(kSettle);
    if (!record_valid(env)) {
      Log::error("errlog_record_fields: %s left no record", name);
    } else {
      Record record = read_record(env);
      if (std::find(allowed.begin(), allowed.end(), record) == allowed.end())
        Log::error("errlog_record_fields: %s recorded %s, expected %s", name, record.str().c_str(),
                   allowed.front().str().c_str());
    }
    for (int kind = 0; kind < kKinds; kind++) expected[kind] += added[kind];
    Counts seen = read_counts(env);
    check_counts(name, seen, expected);
    uint32_t status = env.apb_read(kRegIrqStatus);
    if (status != irq_mask(added))
      Log::error("errlog_record_fields: %s left IRQ_STATUS 0x%05x, expected 0x%05x", name, status, irq_mask(added));
    expected = seen;
    env.apb_write(kRegIrqStatus, kIrqAll);
    env.apb_write(kRegErrStatus, 1);
  };
  auto one = [](int kind, uint32_t times) {
    Counts counts{};
    counts[kind] = times;
    return counts;
  };
  auto slice = [&] { return int(env.rng.below(kSlices)); };
  auto port = [&] { return int(env.rng.below(uint64_t(env.num_ports))); };
  clear_log(env);
  expected = Counts{};

  // Kinds 0, 1 and 2
  for (int kind = kCorrected; kind <= kDirtyUncorr; kind++) {
    uint64_t addr = pool.take(slice());
    make_resident(env, {addr}, {kind == kDirtyUncorr || (kind == kCorrected && env.rng.pct(50))}, 0);
    int way = way_of(env, addr), half = int(env.rng.below(2));
    uint32_t syndrome;
    if (kind == kCorrected) {
      int bit = int(env.rng.below(10));
      flip_data_bits(env, addr, half, {kCheckBit + bit});
      syndrome = 1u << bit;
    } else {
      auto [first, second] = check_pair(env);
      flip_data_bits(env, addr, half, {kCheckBit + first, kCheckBit + second});
      syndrome = 1u << first | 1u << second;
    }
    if (kind == kDirtyUncorr) env.ecc_lines.insert(line_of(addr));
    auto read = line_read(addr, 0x2, uint32_t(env.rng.below(16)));
    push(env, port(), read);
    check(kind == kCorrected ? "corrected error" : kind == kCleanUncorr ? "clean uncorrectable" : "dirty uncorrectable",
          {data_record(kind, addr, way, half, syndrome)}, one(kind, 1));
  }

  // Kind 5, two bad entries in one set
  {
    uint64_t first = pool.take(slice());
    uint64_t second = same_set(first, 0x1E000);
    make_resident(env, {first, second}, {false, false}, 0);
    int lowest = std::min(way_of(env, first), way_of(env, second));
    flip_tag(env, first, int(env.rng.below(27)));
    flip_tag(env, second, int(env.rng.below(27)));
    push(env, port(), line_read(env.rng.pct(50) ? first : second, 0x2, 3));
    check("two bad tag entries", {tag_record(first, lowest)}, one(kTagParity, 1));
  }

  // Kinds 6, 7 and 8 with each response
  for (Resp resp : {kSlverr, kDecerr}) {
    uint64_t addr = pool.take(slice());
    env.mem->regions.push_back({addr, addr + kLineBytes, resp, true, false});
    push(env, port(), line_read(addr, env.rng.pct(50) ? 0xF : 0x2, 4));
    check(resp == kSlverr ? "fill SLVERR" : "fill DECERR", {memory_record(kFillResp, addr, resp)}, one(kFillResp, 2));
    env.mem->regions.clear();

    addr = pool.take(slice());
    env.mem->regions.push_back({addr, addr + kLineBytes, resp, false, true});
    push(env, port(), through_write(env, addr, 5));
    check(resp == kSlverr ? "write-through SLVERR" : "write-through DECERR",
          {memory_record(kWriteThruResp, addr, resp)}, one(kWriteThruResp, 1));
    env.mem->regions.clear();

    addr = pool.take(slice());
    make_resident(env, {addr}, {true}, kOneWay);
    env.mem->regions.push_back({addr, addr + kLineBytes, resp, false, true});
    push(env, port(), line_write(env, same_set(addr, 0x1E100), kOneWay, 6));
    check(resp == kSlverr ? "write-back SLVERR" : "write-back DECERR", {memory_record(kWriteBackResp, addr, resp)},
          one(kWriteBackResp, 1));
    env.mem->regions.clear();
  }

  // Kinds 3 and 4 in one slice: eight poisoned halves fill its table, a ninth
  // dirty victim with a bad half is logged as kinds 2 and 4, and a read of a
  // poisoned half as kind 3
  int full_slice = slice();
  std::vector<uint64_t> poisoned;
  std::vector<int> halves;
  for (int n = 0; n < kPoisonEntries; n++) {
    poisoned.push_back(pool.take(full_slice));
    halves.push_back(int(env.rng.below(2)));
  }
  poison_halves(env, poisoned, halves, 0x1E200);
  env.drain();
  env.run(kSettle);
  expected = read_counts(env);
  env.apb_write(kRegIrqStatus, kIrqAll);
  env.apb_write(kRegErrStatus, 1);

  uint64_t ninth = pool.take(full_slice);
  make_resident(env, {ninth}, {true}, kOneWay);
  int half = int(env.rng.below(2));
  auto [first, second] = check_pair(env);
  flip_data_bits(env, ninth, half, {kCheckBit + first, kCheckBit + second});
  env.ecc_lines.insert(line_of(ninth));
  push(env, port(), line_write(env, same_set(ninth, 0x1E300), kOneWay, 7));
  Counts both{};
  both[kDirtyUncorr] = 1;
  both[kPoisonFull] = 1;
  check("ninth poisoned half",
        {data_record(kDirtyUncorr, ninth, 0, half, 1u << first | 1u << second),
         poison_record(kPoisonFull, ninth, half)},
        both);

  size_t pick = env.rng.below(poisoned.size());
  push(env, port(), line_read(poisoned[pick], 0x2, 8));
  check("read of a poisoned half", {poison_record(kPoisonRead, poisoned[pick], halves[pick])}, one(kPoisonRead, 1));
}

// FLOOD FROM EVERY SLICE
// A lone corrected error is recorded first. Then errors of every kind in
// every slice are sent in two waves back to back from all four ports. While
// the first-error record is held it must keep the lone error. Once it is
// cleared at each capture, every record taken must be one injected error
// with all its fields. Counts must be exact, IRQ_STATUS must name exactly
// the kinds raised, and nothing may arrive once the slices are idle.
TOP_TEST(errlog_slices_flood) {
  env.apb_write(kRegPfCtrl, 0);
  one_way_partition(env);
  LinePool pool(env, 0x2400 + uint32_t(env.rng.below(0x100)) * 32);
  const int full_slice = int(env.rng.below(kSlices));
  Flood flood = plan_flood(env, pool, full_slice);

  uint64_t lone = pool.take(int(env.rng.below(kSlices)));
  make_resident(env, {lone}, {true}, 0);
  int lone_half = int(env.rng.below(2)), lone_bit = int(env.rng.below(10));
  flip_data_bits(env, lone, lone_half, {kCheckBit + lone_bit});
  Record first = data_record(kCorrected, lone, way_of(env, lone), lone_half, 1u << lone_bit);
  flood.expect(first, 1);
  env.drain();
  env.run(kSettle);
  clear_log(env);

  // Lone error
  auto lone_read = line_read(lone, 0x2, 0);
  push(env, int(env.rng.below(uint64_t(env.num_ports))), lone_read);
  env.drain();
  env.run(kLogBound);
  Record held = read_record(env);
  if (!record_valid(env) || !(held == first))
    Log::error("errlog_slices_flood: lone error recorded as %s, expected %s", held.str().c_str(), first.str().c_str());

  // Record held through the first quarter of the flood
  push_waves(env, flood);
  size_t total = flood.waves[0].size() + flood.waves[1].size();
  auto finished = [&] {
    size_t count = 0;
    for (auto &wave : flood.waves)
      for (auto &txn : wave) count += txn->t_done != kNever;
    return count;
  };
  while (4 * finished() < total && env.now() < env.deadline) {
    Record seen = read_record(env);
    if (!record_valid(env) || !(seen == first)) {
      Log::error("errlog_slices_flood: record became %s under the flood, expected %s held", seen.str().c_str(),
                 first.str().c_str());
      break;
    }
  }

  // Capture and clear while errors arrive
  Counts taken{};
  uint64_t quiet_since = kNever;
  for (;;) {
    Record record;
    if (take_record(env, flood, "errlog_slices_flood", &record)) {
      taken[record.kind]++;
      env.apb_write(kRegErrStatus, 1);
    }
    if (!env.quiet() || !env.mem->idle()) {
      quiet_since = kNever;
    } else if (quiet_since == kNever) {
      quiet_since = env.now();
    } else if (env.now() > quiet_since + kSettle) {
      break;
    }
    if (env.now() > env.deadline) break;
  }
  std::string spread;
  for (int kind = 0; kind < kKinds; kind++) spread += " " + std::to_string(taken[kind]);
  Log::info("errlog_slices_flood: records taken per kind:%s", spread.c_str());

  Counts seen = read_counts(env);
  check_counts("errlog_slices_flood", seen, flood.counts);
  for (uint64_t addr : flood.parity) {
    Placement place = find_line(env, addr);
    if (!place.ram) continue;
    auto row = mxl::ram_read(*place.ram, place.set);
    for (int way = 0; way < 16; way++)
      if (__builtin_popcount(tag_entry(row, way).raw) & 1)
        Log::error("errlog_slices_flood: slice %d set 0x%03x way %d still fails parity after a read of the set",
                   slice_of(addr, false), place.set, way);
  }
  uint32_t status = env.apb_read(kRegIrqStatus);
  if (status != irq_mask(flood.counts))
    Log::error("errlog_slices_flood: IRQ_STATUS 0x%05x, expected 0x%05x", status, irq_mask(flood.counts));

  // Nothing arrives late
  Record record;
  if (take_record(env, flood, "errlog_slices_flood", &record)) env.apb_write(kRegErrStatus, 1);
  env.run(2 * kSettle);
  if (record_valid(env))
    Log::error("errlog_slices_flood: record %s arrived with every slice idle", read_record(env).str().c_str());
  check_counts("errlog_slices_flood late", read_counts(env), flood.counts);
  env.mem->regions.clear();
}

// INTERRUPTS UNDER A FLOOD
// Corrected errors and failing fills keep arriving from every slice with
// their causes disabled. Between them, probes of kinds 1, 5 and 7, one at a
// time, raise irq_o within 34 cycles of the transfer that shows them, and a
// write of 1 to the probe's bit must take irq_o low within two cycles,
// whatever the other bits hold. Enabling a background cause raises irq_o.
TOP_TEST(errlog_irq_flood) {
  env.apb_write(kRegPfCtrl, 0);
  LinePool pool(env, 0x3100 + uint32_t(env.rng.below(0x100)) * 32);
  Counts expected{};

  // Background lines
  std::vector<uint64_t> corrected;
  for (int slice = 0; slice < kSlices; slice++)
    for (int n = 0; n < 4; n++) corrected.push_back(pool.take(slice));
  std::vector<bool> dirty;
  for (size_t n = 0; n < corrected.size(); n++) dirty.push_back(env.rng.pct(50));
  make_resident(env, corrected, dirty, 0);
  for (uint64_t addr : corrected)
    flip_data_bits(env, addr, int(env.rng.below(2)), {kCheckBit + int(env.rng.below(10))});

  // Probe lines, each with its error in half 0 so that the first beat shows it
  const int rounds = 12;
  std::vector<int> probe_kind;
  std::vector<uint64_t> probe_line;
  std::vector<uint64_t> resident;
  for (int round = 0; round < rounds; round++) {
    static const int kProbes[] = {kCleanUncorr, kTagParity, kWriteThruResp};
    probe_kind.push_back(kProbes[round % 3]);
    probe_line.push_back(pool.take(int(env.rng.below(kSlices))));
    if (probe_kind.back() != kWriteThruResp) resident.push_back(probe_line.back());
  }
  make_resident(env, resident, std::vector<bool>(resident.size(), false), 0);
  for (int round = 0; round < rounds; round++) {
    uint64_t addr = probe_line[round];
    if (probe_kind[round] == kCleanUncorr) {
      auto [first, second] = check_pair(env);
      flip_data_bits(env, addr, 0, {kCheckBit + first, kCheckBit + second});
    } else if (probe_kind[round] == kTagParity) {
      flip_tag(env, addr, int(env.rng.below(27)));
    }
  }
  env.apb_write(kRegIrqEnable, 0);
  clear_log(env);

  uint32_t id = 0;
  auto background = [&] {
    for (int n = 0; n < 24; n++) {
      uint64_t addr = corrected[env.rng.below(corrected.size())];
      push(env, int(env.rng.below(uint64_t(env.num_ports))), line_read(addr, 0x2, id++ & 15));
      expected[kCorrected]++;
    }
    for (int n = 0; n < 4; n++) {
      uint64_t addr = pool.take(int(env.rng.below(kSlices)));
      env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, true, false});
      push(env, int(env.rng.below(uint64_t(env.num_ports))), line_read(addr, 0x2, id++ & 15));
      expected[kFillResp] += 2;
    }
  };
  auto irq_within = [&](bool level, int cycles, const char *what, int round) {
    for (int cycle = 0; cycle <= cycles; cycle++) {
      if (bool(env.top->irq_o) == level) return;
      env.step();
    }
    Log::error("errlog_irq_flood: round %d, irq_o %d %d cycles after %s", round, !level, cycles, what);
  };

  for (int round = 0; round < rounds; round++) {
    int kind = probe_kind[round];
    uint32_t bit = 1u << kind;
    env.apb_write(kRegIrqEnable, bit);
    background();
    env.run(20 + env.rng.below(40));
    if (env.top->irq_o) Log::error("errlog_irq_flood: round %d, irq_o high before the probe", round);

    TxnPtr probe = kind == kWriteThruResp ? through_write(env, probe_line[round], id++ & 15)
                                          : line_read(probe_line[round], 0x2, id++ & 15);
    if (kind == kWriteThruResp)
      env.mem->regions.push_back({probe_line[round], probe_line[round] + kLineBytes, kSlverr, false, true});
    push(env, int(env.rng.below(uint64_t(env.num_ports))), probe);
    expected[kind]++;
    bool raised = false;
    uint64_t transfer = kNever;
    for (uint64_t cycle = 0; cycle < 40000 && !raised; cycle++) {
      transfer = kind == kWriteThruResp ? probe->t_done : probe->t_first_r;
      raised = env.top->irq_o;
      if (!raised && transfer != kNever && env.now() > transfer + kLogBound + 2) break;
      if (!raised) env.step();
    }
    if (!raised) {
      Log::error("errlog_irq_flood: round %d, kind %d probe did not raise irq_o within %llu cycles of its transfer",
                 round, kind, (unsigned long long)(kLogBound + 2));
      continue;
    }
    uint32_t status = env.apb_read(kRegIrqStatus);
    if (!(status & bit)) Log::error("errlog_irq_flood: round %d, irq_o high but IRQ_STATUS 0x%05x", round, status);

    // Probe bit cleared, background bits left set
    env.apb_write(kRegIrqStatus, bit);
    irq_within(false, 2, "the probe bit was cleared", round);
    if (env.apb_read(kRegIrqStatus) & 1u << kCorrected) {
      env.apb_write(kRegIrqEnable, bit | 1u << kCorrected);
      irq_within(true, 2, "a set background bit was enabled", round);
      env.apb_write(kRegIrqEnable, bit);
      irq_within(false, 2, "the background bit was disabled", round);
    }
    for (int cycle = 0; cycle < 64; cycle++) {
      if (env.top->irq_o) {
        Log::error("errlog_irq_flood: round %d, irq_o rose again with no probe event", round);
        break;
      }
      env.step();
    }
    env.drain();
    env.mem->regions.clear();
  }

  env.drain();
  env.run(kSettle);
  check_counts("errlog_irq_flood", read_counts(env), expected);
  env.apb_write(kRegIrqEnable, kIrqAll);
  env.apb_write(kRegIrqStatus, kIrqAll);
  irq_within(false, 2, "every bit was cleared", rounds);
  env.run(200);
  if (env.top->irq_o || env.apb_read(kRegIrqStatus))
    Log::error("errlog_irq_flood: irq_o %d IRQ_STATUS 0x%05x with every slice idle", int(env.top->irq_o),
               env.apb_read(kRegIrqStatus));
  env.apb_write(kRegIrqEnable, 0);
}

// SATURATION
// 64-beat reads over 32 dirty lines whose halves all hold two flipped check
// bits, from every port at once, each read adding 64 to ERR_COUNT[2]. The
// count must be exact at 32,768 and stop at 0xFFFF past 65,535, and
// CLEAR_COUNTS must restart it from 0.
TOP_TEST(errlog_count_saturate) {
  env.apb_write(kRegPfCtrl, 0);
  const uint64_t base = 0x5000000ULL + 0x800 * env.rng.below(0x400);
  std::vector<uint64_t> lines;
  for (int n = 0; n < 32; n++) lines.push_back(base + uint64_t(n) * kLineBytes);
  make_resident(env, lines, std::vector<bool>(lines.size(), true), 0);
  for (uint64_t addr : lines) {
    for (int half = 0; half < 2; half++) {
      auto [first, second] = check_pair(env);
      flip_data_bits(env, addr, half, {kCheckBit + first, kCheckBit + second});
    }
    env.ecc_lines.insert(line_of(addr));
  }
  clear_log(env);

  auto sweep = [&](int bursts) {
    for (int n = 0; n < bursts; n++) {
      auto read = make_read(base, 63, 5, kIncr, uint32_t(n & 15));
      read->cache = 0x2;
      push(env, n % env.num_ports, read);
    }
    env.drain();
    env.run(kSettle);
  };
  Counts expected{};
  sweep(512);
  expected[kDirtyUncorr] = 32768;
  check_counts("errlog_count_saturate at 32768", read_counts(env), expected);
  sweep(520);
  expected[kDirtyUncorr] = 0xFFFF;
  check_counts("errlog_count_saturate past 65535", read_counts(env), expected);
  if (env.apb_read(kRegIrqStatus) != 1u << kDirtyUncorr)
    Log::error("errlog_count_saturate: IRQ_STATUS 0x%05x", env.apb_read(kRegIrqStatus));

  env.apb_write(kRegErrStatus, 1u << 31);
  check_counts("errlog_count_saturate after CLEAR_COUNTS", read_counts(env), Counts{});
  sweep(3);
  expected[kDirtyUncorr] = 192;
  check_counts("errlog_count_saturate after the restart", read_counts(env), expected);
}

// CLEAR_COUNTS UNDER A FLOOD
// Corrected and dirty uncorrectable halves in every slice are read again and
// again from all four ports, in batches, while CLEAR_COUNTS is written between
// batches at random moments.
// A read whose AR handshake follows the last clear is detected after it, so
// the final count of each kind must be at least the number of such reads.
// The 32-cycle bound does not hold while errors wait in a slice, so the only
// upper bound is the number of reads of the kind.
TOP_TEST(errlog_clear_under_flood) {
  env.apb_write(kRegPfCtrl, 0);
  LinePool pool(env, 0x4200 + uint32_t(env.rng.below(0x100)) * 32);
  std::vector<uint64_t> corrected, dirty_bad;
  for (int slice = 0; slice < kSlices; slice++) {
    for (int n = 0; n < 3; n++) corrected.push_back(pool.take(slice));
    for (int n = 0; n < 2; n++) dirty_bad.push_back(pool.take(slice));
  }
  std::vector<bool> dirty;
  for (size_t n = 0; n < corrected.size(); n++) dirty.push_back(env.rng.pct(50));
  make_resident(env, corrected, dirty, 0);
  make_resident(env, dirty_bad, std::vector<bool>(dirty_bad.size(), true), 0);
  for (uint64_t addr : corrected) flip_data_bits(env, addr, 0, {kCheckBit + int(env.rng.below(10))});
  for (uint64_t addr : dirty_bad) {
    auto [first, second] = check_pair(env);
    flip_data_bits(env, addr, 0, {kCheckBit + first, kCheckBit + second});
    env.ecc_lines.insert(line_of(addr));
  }
  clear_log(env);

  struct Sent {
    TxnPtr read;
    int kind;
  };
  std::vector<Sent> sent;
  uint64_t clear_end = 0;
  int clears = 0;
  for (int batch = 0; batch < 20; batch++) {
    for (int n = 0; n < 24; n++) {
      bool bad = env.rng.pct(30);
      uint64_t addr = bad ? dirty_bad[env.rng.below(dirty_bad.size())] : corrected[env.rng.below(corrected.size())];
      auto read = line_read(addr, 0x2, uint32_t(n & 15));
      sent.push_back({read, bad ? kDirtyUncorr : kCorrected});
      push(env, int(env.rng.below(uint64_t(env.num_ports))), read);
    }
    env.run(10 + env.rng.below(70));
    if (batch == 10 || (batch < 16 && env.rng.pct(40))) {
      env.apb_write(kRegErrStatus, 1u << 31);
      clear_end = env.now();
      clears++;
    }
  }
  env.drain();
  env.run(kSettle);

  Counts lower{}, upper{};
  for (auto &item : sent) {
    if (item.read->t_addr > clear_end) lower[item.kind]++;
    upper[item.kind]++;
  }
  Counts seen = read_counts(env);
  for (int kind : {kCorrected, kDirtyUncorr})
    if (seen[kind] < lower[kind] || seen[kind] > upper[kind])
      Log::error("errlog_clear_under_flood: ERR_COUNT[%d] is %u after %d clears, expected %u to %u", kind, seen[kind],
                 clears, lower[kind], upper[kind]);
  for (int kind = 0; kind < kKinds; kind++)
    if (kind != kCorrected && kind != kDirtyUncorr && seen[kind])
      Log::error("errlog_clear_under_flood: ERR_COUNT[%d] is %u, expected 0", kind, seen[kind]);
  Log::info("errlog_clear_under_flood: %d clears, kind 0 %u in [%u, %u], kind 2 %u in [%u, %u]", clears,
            seen[kCorrected], lower[kCorrected], upper[kCorrected], seen[kDirtyUncorr], lower[kDirtyUncorr],
            upper[kDirtyUncorr]);
}
