#include <algorithm>
#include <set>
#include <vector>

#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegScrubCtrl = 0x038;
constexpr uint32_t kRegScrubInterval = 0x03C;
constexpr int kSlices = 8;
constexpr int kSets = 8;
constexpr uint32_t kFirstSet = 0x300;
constexpr int kIdleTags = 4;
constexpr int kChurnTags = 24;
constexpr uint8_t kIdlePart = 1;
constexpr uint8_t kChurnPart = 2;

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

uint64_t idle_line(int slice, int set, int tag) {
  return line_addr(slice, kFirstSet + uint32_t(set), 0x6000 + uint32_t(tag));
}

uint64_t churn_line(Env &env) {
  return line_addr(int(env.rng.below(kSlices)), kFirstSet + uint32_t(env.rng.below(kSets)),
                   0x6100 + uint32_t(env.rng.below(kChurnTags)));
}

// One request of the churn partition: an allocating read, a partial write
// or a full-line write of a line that shares a set with the idle lines
TxnPtr churn_request(Env &env) {
  uint64_t addr = churn_line(env);
  TxnPtr txn;
  int kind = int(env.rng.below(10));
  if (kind < 5) {
    txn = make_read(addr + 32 * env.rng.below(2), 0, 5, kIncr, uint32_t(env.rng.below(16)));
  } else if (kind < 8) {
    txn = make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
  } else {
    txn = make_full_line_write(env.rng, line_of(addr), uint32_t(env.rng.below(16)));
  }
  txn->cache = 0xF;
  txn->user = kChurnPart;
  txn->delay = int(env.rng.below(6));
  return txn;
}

struct Flip {
  uint64_t addr;
  int half;
  std::vector<uint32_t> good;
};

}  // namespace

// The scrubber at its shortest interval while misses of another partition
// churn the ways beside a set of idle lines. Single bits of idle halves and
// of churning lines are flipped as the traffic runs. No read may see an
// error, no uncorrectable error may be logged, every idle half must be
// rewritten with its good word within a pass once the traffic ends, and a
// later pass must log nothing new.
TOP_TEST(scrub_under_miss) {
  env.apb_write(kRegPartWays + 8 * kIdlePart, 0x00FF);
  env.apb_write(kRegPartWays + 8 * kChurnPart, 0xFF00);
  env.run(8);

  // IDLE LINES
  std::vector<std::pair<uint64_t, int>> halves;
  for (int slice = 0; slice < kSlices; slice++)
    for (int set = 0; set < kSets; set++)
      for (int tag = 0; tag < kIdleTags; tag++) {
        uint64_t addr = idle_line(slice, set, tag);
        TxnPtr txn = tag & 1 ? make_full_line_write(env.rng, line_of(addr), uint32_t(tag))
                             : make_read(addr, 1, 5, kIncr, uint32_t(tag));
        txn->cache = 0xF;
        txn->user = kIdlePart;
        push(env, (slice + tag) % env.num_ports, txn);
        halves.push_back({addr, 0});
        halves.push_back({addr, 1});
      }
  env.drain();
  std::shuffle(halves.begin(), halves.end(), env.rng.gen);
  halves.resize(200);

  env.apb_write(kRegScrubInterval, 0);
  env.apb_write(kRegScrubCtrl, 1);

  // TRAFFIC
  for (int i = 0; i < 2400; i++) push(env, i % env.num_ports, churn_request(env));
  for (int i = 0; i < 400; i++) {
    auto read = make_read(0x60000000ULL + uint64_t(i) * 256, 7, 5, kIncr, uint32_t(i & 15));
    read->cache = 0x2;
    push(env, i % env.num_ports, read);
  }

  // FLIPS UNDER TRAFFIC
  std::vector<Flip> idle_flips;
  std::set<std::pair<uint64_t, int>> churn_flipped;
  size_t next = 0;
  int churn_flips = 0;
  uint64_t traffic_end = env.now() + 400000;
  while (!env.quiet() && env.now() < traffic_end) {
    env.run(20);
    if (next < halves.size()) {
      auto [addr, half] = halves[next++];
      Flip flip{addr, half, data_word(env, addr, half)};
      if (flip.good.empty()) {
        Log::error("scrub_under_miss: idle line 0x%llx no longer valid", (unsigned long long)addr);
        continue;
      }
      if (flip_data_bits(env, addr, half, {int(env.rng.below(266))})) idle_flips.push_back(flip);
    }
    if (next % 2) {
      uint64_t addr = churn_line(env);
      int half = int(env.rng.below(2));
      if (find_line(env, addr).way >= 0 && churn_flipped.insert({line_of(addr), half}).second &&
          flip_data_bits(env, addr, half, {int(env.rng.below(266))}))
        churn_flips++;
    }
  }
  if (!env.drain()) return;
  Log::info("scrub_under_miss: %zu idle halves and %d churning halves flipped under traffic, traffic ended at %llu",
            idle_flips.size(), churn_flips, (unsigned long long)env.now());
  if (next < halves.size()) Log::error("scrub_under_miss: traffic ended before every idle flip was made");

  // REPAIR WITHIN A PASS
  int valid = 0;
  for (int slice = 0; slice < kSlices; slice++) valid = std::max(valid, lines_held(env, slice, -1));
  uint64_t pass = 1024 + uint64_t(valid);
  uint64_t begin = env.now(), last_repair = begin;
  std::vector<bool> done(idle_flips.size(), false);
  size_t left = idle_flips.size();
  while (left && env.now() < begin + 2 * pass + 1000) {
    env.run(16);
    for (size_t n = 0; n < idle_flips.size(); n++) {
      if (done[n] || data_word(env, idle_flips[n].addr, idle_flips[n].half) != idle_flips[n].good) continue;
      done[n] = true;
      left--;
      last_repair = env.now();
    }
  }
  int bad = 0;
  for (size_t n = 0; n < idle_flips.size(); n++) {
    if (done[n] || bad++ >= 6) continue;
    Log::error("scrub_under_miss: idle line 0x%llx half %d not rewritten %llu cycles after the traffic",
               (unsigned long long)idle_flips[n].addr, idle_flips[n].half, (unsigned long long)(env.now() - begin));
  }
  Log::info("scrub_under_miss: last idle half rewritten %llu cycles after the traffic, a pass is at most %llu visits",
            (unsigned long long)(last_repair - begin), (unsigned long long)pass);
  if (!left && last_repair - begin > pass + 64)
    Log::error("scrub_under_miss: the last idle half was rewritten %llu cycles after the traffic, more than a pass of "
               "%llu visits at one visit per cycle",
               (unsigned long long)(last_repair - begin), (unsigned long long)pass);

  // NOTHING LEFT TO LOG
  uint32_t corrected = err_count(env, 0);
  env.run(pass + 500);
  if (err_count(env, 0) != corrected)
    Log::error("scrub_under_miss: ERR_COUNT[0] rose from %u to %u during an idle pass after the repairs", corrected,
               err_count(env, 0));
  if (corrected < idle_flips.size())
    Log::error("scrub_under_miss: ERR_COUNT[0] is %u for %zu flipped idle halves", corrected, idle_flips.size());
  for (int kind = 1; kind <= 5; kind++)
    if (err_count(env, kind))
      Log::error("scrub_under_miss: ERR_COUNT[%d] is %u after single-bit flips only", kind, err_count(env, kind));

  // Every flipped word has been rewritten by now, so the end-of-test image
  // must not put the flipped bits back
  env.flips.clear();
}

// Double-bit errors found by the scrubber alone. A clean line is invalidated
// and logged once as kind 1. A dirty line stays valid and dirty, is logged as
// kind 2 on every pass and its half reads SLVERR, until a write of the whole
// half, after which passes log nothing and the half reads the written data.
TOP_TEST(scrub_double_bit) {
  const int clean_slice = int(env.rng.below(8)), dirty_slice = (clean_slice + 1 + int(env.rng.below(7))) % 8;
  const uint32_t set = 0x2E0 + uint32_t(env.rng.below(16));
  const int clean_bit = int(env.rng.below(255)), dirty_bit = int(env.rng.below(255));
  uint64_t clean = line_addr(clean_slice, set, 0x6200), dirty = line_addr(dirty_slice, set + 1, 0x6201);
  push(env, int(env.rng.below(env.num_ports)), make_read(clean, 1, 5, kIncr, 1));
  push(env, int(env.rng.below(env.num_ports)), make_full_line_write(env.rng, line_of(dirty), 2));
  env.drain();
  if (!flip_data_bits(env, clean, 1, {clean_bit, clean_bit + 1}) ||
      !flip_data_bits(env, dirty, 0, {dirty_bit, dirty_bit + 1}))
    return;
  env.ecc_lines.insert(line_of(dirty));
  uint32_t clean_errors = err_count(env, 1), dirty_errors = err_count(env, 2);

  // Several passes, allowing for the slow visit rate
  env.apb_write(kRegScrubInterval, 0);
  env.apb_write(kRegScrubCtrl, 1);
  uint64_t pass = 1024 + uint64_t(std::max(lines_held(env, clean_slice, -1), lines_held(env, dirty_slice, -1)));
  env.run(3 * 3 * pass);
  uint32_t logged_clean = err_count(env, 1) - clean_errors, logged_dirty = err_count(env, 2) - dirty_errors;
  Log::info("scrub_double_bit: kind 1 logged %u times, kind 2 %u times in %llu cycles", logged_clean, logged_dirty,
            (unsigned long long)(9 * pass));
  if (logged_clean != 1) Log::error("scrub_double_bit: kind 1 logged %u times for one clean line", logged_clean);
  if (logged_dirty < 2) Log::error("scrub_double_bit: kind 2 logged %u times over several passes", logged_dirty);
  if (find_line(env, clean).way >= 0) Log::error("scrub_double_bit: the clean line with a bad half is still valid");
  Placement place = find_line(env, dirty);
  if (place.way < 0 || !place.dirty) Log::error("scrub_double_bit: the dirty line with a bad half is not valid and dirty");
  env.flips.erase({line_of(clean), 1});

  auto bad = make_read(dirty, 0, 5, kIncr, 3);
  push(env, 2, bad);
  env.drain();
  check_resp(*bad, kSlverr, "read of the dirty half the scrubber found bad");
  auto repair = make_write(env.rng, dirty, 0, 5, kIncr, 4);
  push(env, 3, repair);
  env.drain();
  check_resp(*repair, kOkay, "write of the whole bad half");
  env.ecc_lines.erase(line_of(dirty));
  env.flips.erase({line_of(dirty), 0});
  env.run(pass);
  uint32_t after = err_count(env, 2);
  env.run(2 * 3 * pass);
  if (err_count(env, 2) != after) Log::error("scrub_double_bit: kind 2 still logged after the half was written");
  auto good = make_read(dirty, 1, 5, kIncr, 5);
  push(env, 0, good);
  env.drain();
  check_resp(*good, kOkay, "read after the half was written");
  env.apb_write(kRegScrubCtrl, 0);
}

// The record of a corrected error that the scrubber finds in a flipped check
// bit: kind 0, the address of the half, its slice, set, way and half, and a
// syndrome of 1 << j for check bit j, and a count of one.
TOP_TEST(scrub_error_record) {
  const uint32_t kRegErrAddrHi = 0x098;
  const int rotation = int(env.rng.below(8));
  for (int round = 0; round < 4; round++) {
    const int slice = (2 * round + rotation) % 8, half = int(env.rng.below(2)), check_bit = int(env.rng.below(10));
    const uint32_t set = 0x2F5 + uint32_t(round) + 4 * uint32_t(env.rng.below(64));
    uint64_t addr = line_addr(slice, set, 0x6300 + uint32_t(round) * 0x40001);
    push(env, int(env.rng.below(env.num_ports)), make_read(addr, 1, 5, kIncr, 1));
    env.drain();
    Placement place = find_line(env, addr);
    env.apb_write(kRegErrStatus, 1);
    uint32_t corrected = err_count(env, 0);
    if (!flip_data_bits(env, addr, half, {256 + check_bit})) return;

    env.apb_write(kRegScrubInterval, 0);
    env.apb_write(kRegScrubCtrl, 1);
    if (!env.run_until([&] { return (env.apb_read(kRegErrStatus) & 1) != 0; }, 20000, "scrub record")) return;
    env.apb_write(kRegScrubCtrl, 0);
    uint64_t half_addr = addr + 32 * uint64_t(half);
    struct Field {
      const char *name;
      uint32_t seen, expected;
    } fields[] = {
        {"ERR_STATUS", env.apb_read(kRegErrStatus) & 0xF01, 0x001},
        {"ERR_ADDR_LO", env.apb_read(kRegErrAddrLo), uint32_t(half_addr) & ~31u},
        {"ERR_ADDR_HI", env.apb_read(kRegErrAddrHi), uint32_t(half_addr >> 32) & 0xFF},
        {"ERR_LOC", env.apb_read(kRegErrLoc),
         set | uint32_t(place.way) << 16 | uint32_t(slice) << 24 | uint32_t(half) << 28},
        {"ERR_INFO", env.apb_read(kRegErrInfo), 1u << check_bit},
    };
    for (auto &field : fields)
      if (field.seen != field.expected)
        Log::error("scrub_error_record round %d: %s 0x%08x, expected 0x%08x", round, field.name, field.seen,
                   field.expected);
    env.run(3000);
    if (err_count(env, 0) != corrected + 1)
      Log::error("scrub_error_record round %d: ERR_COUNT[0] rose by %u for one flipped check bit", round,
                 err_count(env, 0) - corrected);
    env.flips.erase({line_of(addr), half});
  }
}
