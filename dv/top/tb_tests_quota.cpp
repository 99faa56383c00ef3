#include <algorithm>

#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kPart = 9;
constexpr uint32_t kQuota = 12;

TxnPtr allocating(Env &env, uint64_t addr, bool write, uint32_t id) {
  auto txn = write ? make_full_line_write(env.rng, line_of(addr), id) : make_read(addr, 1, 5, kIncr, id);
  txn->cache = 0xF;
  txn->user = kPart;
  return txn;
}

// Allocates one line of the partition in a set of its own and waits for it
void fill_one(Env &env, uint64_t addr, int port) {
  push(env, port, allocating(env, addr, false, 1));
  env.drain();
}

}  // namespace

// Partition 9 has a quota of 12 lines per slice. Each round uses a slice of
// its own, fills 11 lines there and then sends two allocating misses in the
// same cycle or one apart, as reads or stashes, to two sets or to one. At
// most one of them may allocate. With the partition then at its quota, a
// miss in a set that holds none of its lines must not allocate, and one in a
// set that holds its line may only replace it.
TOP_TEST(quota_edge) {
  env.require_invariants = true;
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegPartCfg + 8 * kPart, kQuota);
  env.run(8);

  int allocated[3] = {0, 0, 0};
  for (int round = 0; round < 8; round++) {
    const int slice = round;
    const uint32_t base = 0x40 + 0x60 * uint32_t(round);
    const bool first_write = round & 1, second_write = round & 2, same_set = round & 4;

    for (uint32_t n = 0; n + 1 < kQuota; n++) fill_one(env, line_addr(slice, base + n, 0x4000 + n), int(n % 4));
    int held = lines_held(env, slice, kPart);
    if (held != int(kQuota) - 1) {
      Log::error("quota_edge round %d: %d lines held in slice %d after %u allocations below the quota", round, held,
                 slice, kQuota - 1);
      continue;
    }

    // Two misses at once, one line below the quota
    uint64_t first = line_addr(slice, base + 0x20, 0x4100);
    uint64_t second = line_addr(slice, same_set ? base + 0x20 : base + 0x21, 0x4101);
    auto one = allocating(env, first, first_write, 2);
    auto two = allocating(env, second, second_write, 3);
    two->delay = round % 3 == 1 ? 1 : 0;
    push(env, 0, one);
    push(env, 1, two);
    env.drain();
    held = lines_held(env, slice, kPart);
    int installed = (find_line(env, first).way >= 0) + (find_line(env, second).way >= 0);
    if (held > int(kQuota))
      Log::error("quota_edge round %d: %d lines held in slice %d with a quota of %u", round, held, slice, kQuota);
    if (held != int(kQuota) - 1 + installed)
      Log::error("quota_edge round %d: %d lines held, %d of the two new lines installed", round, held, installed);
    if (installed > 1) Log::error("quota_edge round %d: both misses allocated one line below the quota", round);
    allocated[std::min(installed, 2)]++;

    // At the quota
    if (held < int(kQuota)) fill_one(env, line_addr(slice, base + 0x22, 0x4102), 2);
    held = lines_held(env, slice, kPart);
    if (held != int(kQuota)) {
      Log::error("quota_edge round %d: %d lines held after an allocation one line below the quota", round, held);
      continue;
    }
    uint64_t empty_set = line_addr(slice, base + 0x30, 0x4200);
    push(env, 3, allocating(env, empty_set, round & 1, 4));
    env.drain();
    if (find_line(env, empty_set).way >= 0)
      Log::error("quota_edge round %d: a miss at the quota allocated in a set without a line of the partition", round);
    uint64_t own = line_addr(slice, base, 0x4000);
    uint64_t replacing = line_addr(slice, base, 0x4300);
    push(env, 2, allocating(env, replacing, round & 2, 5));
    env.drain();
    held = lines_held(env, slice, kPart);
    bool in = find_line(env, replacing).way >= 0, out = find_line(env, own).way < 0;
    if (held != int(kQuota))
      Log::error("quota_edge round %d: %d lines held after a miss at the quota in a set with its line", round, held);
    if (in && !out) Log::error("quota_edge round %d: a miss at the quota allocated without replacing its own line", round);
  }
  Log::info("quota_edge: pairs one line below the quota allocated none in %d rounds, one in %d, two in %d",
            allocated[0], allocated[1], allocated[2]);
}

namespace {

// Memory reads of a stream of 64 lines read in 8-beat bursts from port 0,
// with the lines read that lie beyond the stream
struct StreamReads {
  size_t inside = 0, beyond = 0;
  int cached = 0;
};

StreamReads stream(Env &env, uint64_t first_line, uint8_t part) {
  StreamReads result;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) {
    if (line >= first_line && line < first_line + 64) result.inside++;
    else if (line >= first_line + 64 && line < first_line + 256) result.beyond++;
  };
  for (int n = 0; n < 16; n++) {
    auto read = make_read((first_line + 4 * uint64_t(n)) * kLineBytes, 7, 5, kIncr, uint32_t(n));
    read->user = part;
    push(env, 0, read);
    env.run(40);
  }
  env.drain();
  env.run(600);
  env.drain();
  env.mem->on_read = nullptr;
  for (uint64_t line = first_line; line < first_line + 64; line++)
    result.cached += find_line(env, line * kLineBytes).way >= 0;
  return result;
}

}  // namespace

// Prefetches of a partition that may not allocate are dropped without a
// memory read. A stream of 64 lines in partition 6 shows that the
// prefetcher runs ahead of demand. The same stream in partition 14, with a
// quota of 0, and in partition 15, with a way mask of 0, reads each of its
// lines from memory once, reads nothing beyond it and caches nothing.
TOP_TEST(quota_zero_prefetch) {
  env.apb_write(kRegPfCtrl, 1 | 16 << 8);
  env.apb_write(kRegPartCfg + 8 * 14, 0);
  env.apb_write(kRegPartWays + 8 * 15, 0);
  if (!env.wait_not_busy(env.maint_limit)) Log::error("quota_zero_prefetch: trim walks did not end");

  StreamReads normal = stream(env, 0x7C000000ULL / kLineBytes, 6);
  Log::info("quota_zero_prefetch: partition 6 read %zu lines of the stream and %zu beyond it, %d cached", normal.inside,
            normal.beyond, normal.cached);
  if (normal.beyond == 0) Log::error("quota_zero_prefetch: the prefetcher read nothing beyond a stream of 64 lines");

  const uint8_t parts[] = {14, 15};
  for (int n = 0; n < 2; n++) {
    StreamReads refused = stream(env, 0x7D000000ULL / kLineBytes + 0x10000 * uint64_t(n), parts[n]);
    Log::info("quota_zero_prefetch: partition %d read %zu lines of the stream and %zu beyond it, %d cached", parts[n],
              refused.inside, refused.beyond, refused.cached);
    if (refused.inside != 64 || refused.beyond != 0 || refused.cached != 0)
      Log::error("quota_zero_prefetch: partition %d, which may not allocate, read %zu lines of a 64-line stream and %zu "
                 "beyond it, and %d stay cached",
                 parts[n], refused.inside, refused.beyond, refused.cached);
  }
}
