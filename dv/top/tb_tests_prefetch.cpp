#include <set>
#include <vector>

#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

enum Counter { kHit = 0, kMiss = 1, kPfHit = 4 };

uint64_t read_counter(Env &env, int part, int kind) {
  uint32_t addr = kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind);
  uint64_t low = env.apb_read(addr);
  return low | uint64_t(env.apb_read(addr + 4) & 0xFFFF) << 32;
}

// Counters are exact once nothing has been in flight for 32 cycles
void settle(Env &env) {
  env.drain();
  env.run(48);
}

TxnPtr line_read(uint64_t line, uint8_t part, uint8_t cache, uint32_t id) {
  auto read = make_read(line * kLineBytes, 1, 5, kIncr, id);
  read->user = part;
  read->cache = cache;
  return read;
}

void expect_counts(Env &env, int part, uint64_t hit, uint64_t miss, uint64_t pf_hit, const char *what) {
  settle(env);
  uint64_t seen[3] = {read_counter(env, part, kHit), read_counter(env, part, kMiss), read_counter(env, part, kPfHit)};
  if (seen[0] != hit || seen[1] != miss || seen[2] != pf_hit)
    Log::error("%s: HIT %llu, MISS %llu, PF_HIT %llu, expected %llu, %llu, %llu", what, (unsigned long long)seen[0],
               (unsigned long long)seen[1], (unsigned long long)seen[2], (unsigned long long)hit,
               (unsigned long long)miss, (unsigned long long)pf_hit);
}

}  // namespace

// Partition 6 inserts at low priority in two ways. A stream of four demand
// lines prefetches the next 16. The first demand read of each prefetched
// line is a hit and a prefetch hit, and a second read is a hit only. A line
// hit once after its prefetch keeps its reference bit clear, so a miss in its
// set replaces it ahead of a demand line hit twice.
TOP_TEST(lowpri_prefetch_hit) {
  const uint8_t part = 6;
  const uint64_t first = 0x70000000ULL / kLineBytes + 0x400 * env.rng.below(256);
  const int port = int(env.rng.below(env.num_ports));
  env.apb_write(kRegPartWays + 8 * part, 0x0003);
  env.apb_write(kRegPartCfg + 8 * part, 2u << 16 | 16384);
  env.apb_write(kRegPfCtrl, 1 | 16 << 8);
  env.run(8);

  // TRAINING
  std::set<uint64_t> fetched;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
  auto train = make_read(first * kLineBytes, 7, 5, kIncr, 1);
  train->user = part;
  push(env, port, train);
  env.run_until([&] { return fetched.size() >= 20; }, 8000, "16 prefetches after a stream of four lines");
  env.apb_write(kRegPfCtrl, 0);
  settle(env);
  std::vector<uint64_t> prefetched;
  for (uint64_t line : fetched)
    if (line >= first + 4 && line < first + 20) prefetched.push_back(line);
  Log::info("lowpri_prefetch_hit: %zu lines prefetched, %zu memory reads in all", prefetched.size(), fetched.size());
  if (prefetched.size() < 8) {
    Log::error("lowpri_prefetch_hit: %zu lines prefetched, the case needs 8", prefetched.size());
    return;
  }
  for (uint64_t line : prefetched) {
    Placement place = find_line(env, line * kLineBytes);
    if (place.way < 0 || place.part != part)
      Log::error("lowpri_prefetch_hit: prefetched line 0x%llx not held for partition %d (way %d, partition %d)",
                 (unsigned long long)line, part, place.way, place.part);
  }

  // FIRST AND SECOND DEMAND HITS
  env.apb_write(kRegCntCtrl, 1);
  env.run(4);
  size_t reads_before = fetched.size();
  uint64_t count = prefetched.size();
  for (size_t n = 0; n < prefetched.size(); n++)
    push(env, int(n + size_t(port)) % 4, line_read(prefetched[n], part, 0x2, uint32_t(n)));
  expect_counts(env, part, count, 0, count, "first demand reads of prefetched lines");
  size_t again = count / 2;
  for (size_t n = 0; n < again; n++)
    push(env, int(n + size_t(port)) % 4, line_read(prefetched[n], part, 0x2, uint32_t(n)));
  expect_counts(env, part, count + again, 0, count, "second demand reads of prefetched lines");
  if (fetched.size() != reads_before) Log::error("lowpri_prefetch_hit: a demand read of a prefetched line reached memory");
  env.mem->on_read = nullptr;

  // REPLACEMENT AFTER ONE HIT
  uint64_t once = prefetched.back() * kLineBytes;
  Placement place = find_line(env, once);
  int slice = slice_of(once, env.hash_plain);
  uint32_t tag = uint32_t(once >> 19);
  uint64_t twice = line_addr(slice, place.set, tag + 0x100);
  uint64_t incoming = line_addr(slice, place.set, tag + 0x200);
  for (int n = 0; n < 3; n++) {
    push(env, 1, line_read(line_of(twice), part, n ? 0x2 : 0xF, 3));
    env.drain();
  }
  if (find_line(env, twice).way < 0)
    Log::error("lowpri_prefetch_hit: demand line 0x%llx not allocated", (unsigned long long)twice);
  push(env, 2, line_read(line_of(incoming), part, 0xF, 4));
  env.drain();
  if (find_line(env, once).way >= 0 || find_line(env, twice).way < 0)
    Log::error("lowpri_prefetch_hit: a miss replaced the demand line hit twice, not the prefetched line hit once "
               "(prefetched line in way %d, demand line in way %d)",
               find_line(env, once).way, find_line(env, twice).way);
}

// Streams at both ends of the 40-bit address space. An ascending stream
// over the last 16 lines and a descending one over the first 16, each read
// a line at a time, must fetch no line outside their own 16, because a
// line beyond either end is never prefetched. Some of their lines are
// prefetched, which the PREFETCH counter shows.
TOP_TEST(prefetch_address_ends) {
  const uint64_t last_line = (1ULL << 34) - 1;
  env.apb_write(kRegCntCtrl, 1);
  for (int round = 0; round < 2; round++) {
    const bool ascending = round == 0;
    const uint64_t low = ascending ? last_line - 15 : 0;
    int outside = 0;
    env.mem->on_read = [&](int, uint64_t line, uint64_t) {
      if (line >= low && line <= low + 15) return;
      if (outside++ < 4)
        Log::error("prefetch_address_ends: line 0x%llx fetched for a %s stream over lines 0x%llx to 0x%llx",
                   (unsigned long long)line, ascending ? "ascending" : "descending", (unsigned long long)low,
                   (unsigned long long)(low + 15));
    };
    const int port = int(env.rng.below(env.num_ports));
    const uint32_t first_id = uint32_t(env.rng.below(16));
    for (int n = 0; n < 16; n++) {
      uint64_t line = ascending ? low + uint64_t(n) : low + 15 - uint64_t(n);
      push(env, port, line_read(line, 0, 0xF, (first_id + uint32_t(n)) % 16));
      env.run(24);
    }
    env.drain();
    env.run(3000);
    env.drain();
    env.mem->on_read = nullptr;
  }
  settle(env);
  uint64_t prefetches = read_counter(env, 0, 3);
  Log::info("prefetch_address_ends: %llu prefetches counted", (unsigned long long)prefetches);
  if (prefetches == 0) Log::error("prefetch_address_ends: no prefetch allocated, the streams were not followed");
}
