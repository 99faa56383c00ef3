#include <array>
#include <set>
#include <tuple>

#include "mxl_ram_dpi.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kEccSets[] = {0x0C0, 0x0C1};
constexpr uint32_t kEccTagBase = 0x500;
constexpr int kEccTags = 20;          // more than the ways, so that lines are evicted
constexpr int kWordBits = 266;        // 256 data and 10 check bits per half

// Data arrays and tag arrays of every slice, found once
struct EccArrays {
  std::vector<const mxl::RamInstance *> tags;
  std::vector<std::array<const mxl::RamInstance *, 2>> data;

  bool find() {
    tags.assign(8, nullptr);
    data.assign(8, {nullptr, nullptr});
    for (auto &ram : mxl::ram_list()) {
      for (int slice = 0; slice < 8; slice++) {
        std::string base = "u_dut.g_slice[" + std::to_string(slice) + "].u_slice.";
        if (ram.name.find(base + "u_pipe.u_intake.u_tags.u_ram") != std::string::npos && ram.depth == 1024)
          tags[slice] = &ram;
        // The data side may sit one level further down, so only its own
        // instance names are matched below the slice
        for (int half = 0; half < 2; half++)
          if (ram.name.find(base) != std::string::npos &&
              ram.name.find("u_data.g_half[" + std::to_string(half) + "].u_ram") != std::string::npos &&
              ram.width == unsigned(kWordBits))
            data[slice][half] = &ram;
      }
    }
    for (int slice = 0; slice < 8; slice++)
      if (!tags[slice] || !data[slice][0] || !data[slice][1]) return false;
    return true;
  }

  // Way of a valid line, or -1
  int way_of(int slice, uint32_t set, uint32_t tag) const {
    auto row = mxl::ram_read(*tags[slice], set);
    for (int way = 0; way < 16; way++) {
      TagEntry entry = tag_entry(row, way);
      if (entry.valid && entry.tag == tag) return way;
    }
    return -1;
  }
};

// One burst of random kind on one line: whole or half reads, narrow reads,
// partial writes inside a half or across both, and writes of a whole half or
// line
TxnPtr ecc_burst(Rng &rng, uint64_t base) {
  int pick = int(rng.below(100));
  int half = int(rng.below(2));
  TxnPtr txn;
  if (pick < 25) {
    txn = make_read(base, 1, 5, kIncr);
  } else if (pick < 40) {
    txn = make_read(base + 32 * uint64_t(half), 0, 5, kIncr);
  } else if (pick < 50) {
    int size = int(rng.below(5));
    txn = make_read(base + (rng.below(64) & ~((1ULL << size) - 1)), 0, size, kIncr);
  } else if (pick < 65) {
    txn = make_write(rng, base + 32 * uint64_t(half), 0, 5, kIncr, 0, 40);
  } else if (pick < 72) {
    int size = int(rng.below(5));
    txn = make_write(rng, base + (rng.below(64) & ~((1ULL << size) - 1)), 0, size, kIncr, 0, 100);
  } else if (pick < 80) {
    txn = make_write(rng, base, 1, 5, kIncr, 0, 60);
  } else if (pick < 90) {
    txn = make_write(rng, base + 32 * uint64_t(half), 0, 5, kIncr, 0, 100);
  } else {
    txn = make_write(rng, base, 1, 5, kIncr, 0, 100);
  }
  txn->id = uint32_t(rng.below(16));
  int cache = int(rng.below(10));
  txn->cache = uint8_t(cache < 5 ? 0xF : (cache < 8 ? 0x2 : 0x6));
  return txn;
}

}  // namespace

// SINGLE-BIT ERRORS UNDER MIXED TRAFFIC
// Every port sends reads, partial and full writes of halves and lines to two
// sets of every slice, with more lines than ways so that fills and evictions
// run among them. Single bits of stored words, data or check, are flipped at
// random under the traffic. A word is flipped at most once in the test,
// because it need not be rewritten before it is read again and a second flip
// would make it uncorrectable.
TOP_TEST(ecc_halves_random) {
  EccArrays arrays;
  if (!arrays.find()) {
    Log::error("ecc_halves_random: tag or data arrays not found at the specified instances");
    return;
  }
  env.mem->cfg.latency_jitter = 20;
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 10;

  std::vector<uint64_t> lines;
  for (int slice = 0; slice < 8; slice++)
    for (uint32_t set : kEccSets)
      for (int tag = 0; tag < kEccTags; tag++) lines.push_back(line_addr(slice, set, kEccTagBase + uint32_t(tag)));

  uint64_t count = env.top_plusarg("ecc_bursts", 2400);
  std::set<std::tuple<int, int, uint32_t>> flipped;   // slice, half, word
  uint64_t flips = 0;
  uint32_t corrected_before = env.apb_read(kRegErrCount) & 0xFFFF;
  for (uint64_t n = 0; n < count; n++) {
    uint64_t base = lines[env.rng.below(lines.size())];
    push(env, int(env.rng.below(uint64_t(env.num_ports))), ecc_burst(env.rng, base));
    if (n % 8 != 7) continue;

    // Let the bursts issue, then flip one bit of a resident line
    env.run(20 + env.rng.below(20));
    uint64_t target = lines[env.rng.below(lines.size())];
    int slice = slice_of(target, env.hash_plain);
    uint32_t set = uint32_t(target >> 9) & 0x3FF;
    int way = arrays.way_of(slice, set, uint32_t(target >> 19) & 0x1FFFFF);
    int half = int(env.rng.below(2));
    uint32_t word = uint32_t(way) * 1024 + set;
    if (way < 0 || !flipped.insert({slice, half, word}).second) continue;
    mxl::ram_flip(*arrays.data[slice][half], word, unsigned(env.rng.below(kWordBits)));
    flips++;
  }
  env.drain();
  env.run(48);

  uint32_t corrected = (env.apb_read(kRegErrCount) & 0xFFFF) - corrected_before;
  Log::info("ecc_halves_random: %llu bursts, %llu single-bit flips, %u corrected errors logged",
            (unsigned long long)count, (unsigned long long)flips, corrected);
  for (int kind = 1; kind <= 3; kind++) {
    uint32_t value = env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF;
    if (value)
      Log::error("ecc_halves_random: ERR_COUNT[%d] is %u, single-bit flips must all be corrected", kind, value);
  }
  if (flips && !corrected)
    Log::error("ecc_halves_random: %llu flips and no corrected error logged", (unsigned long long)flips);
}
