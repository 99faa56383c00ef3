#include <algorithm>
#include <set>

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
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 8; round++) {
    const int slice = (first_slice + round) % 8;
    const uint32_t base = 0x40 + 0x60 * uint32_t(round) + uint32_t(env.rng.below(0x20));
    const bool first_write = round & 1, second_write = round & 2, same_set = round & 4;

    for (uint32_t n = 0; n + 1 < kQuota; n++)
      fill_one(env, line_addr(slice, base + n, 0x4000 + n), int(env.rng.below(env.num_ports)));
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
    const int port = int(env.rng.below(env.num_ports));
    push(env, port, one);
    push(env, (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports, two);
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

namespace {

// TAG PARITY AND QUOTA COUNTS
constexpr int kParityPart = 5;
constexpr int kPassPart = 10;             // non-allocating reads that make the pass
constexpr uint32_t kParityQuota = 8;
constexpr uint32_t kRegScrubCtrl = 0x038;
constexpr uint32_t kRegScrubInterval = 0x03C;
constexpr uint32_t kErrCountTag = kRegErrCount + 4 * 5;

struct ParityRound {
  const char *field;
  int bit;          // bit of the 28-bit tag entry
  int slice;
  int other = -1;   // partition the damaged entry names, when it is not kParityPart
  std::set<uint32_t> sets;
  uint64_t damaged = 0;
};

// A fresh line of the slice in a set that the round has not used
uint64_t fresh_line(Env &env, ParityRound &round, uint32_t tag) {
  for (;;) {
    uint32_t set = uint32_t(env.rng.below(1024));
    if (round.sets.insert(set).second) return line_addr(round.slice, set, tag);
  }
}

// One allocating read at a time, so that no miss of the partition is
// decided beside another
void allocate(Env &env, uint64_t addr, int part) {
  auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  read->cache = 0xF;
  read->user = uint8_t(part);
  push(env, int(env.rng.below(env.num_ports)), read);
  wait_all(env, {read}, 5000, "allocating read of the tag parity test");
}

// Sends allocating misses of the partition to sets without its lines until
// two in a row stay uncached, and returns the lines it then holds
int saturate(Env &env, ParityRound &round, int part, uint32_t tag) {
  int refused = 0;
  for (int n = 0; n < int(kParityQuota) + 8 && refused < 2; n++) {
    uint64_t addr = fresh_line(env, round, tag + uint32_t(n));
    allocate(env, addr, part);
    refused = find_line(env, addr).way < 0 ? refused + 1 : 0;
  }
  return lines_held(env, round.slice, part);
}

void expect_held(int held, int expected, const ParityRound &round, int part, const char *when) {
  if (held != expected)
    Log::error("quota_tag_parity: %s, %s bit flipped in slice %d, partition %d holds %d lines at quota %u, expected %d",
               when, round.field, round.slice, part, held, kParityQuota, expected);
  if (held > int(kParityQuota))
    Log::error("quota_tag_parity: partition %d holds %d lines in slice %d, above its quota of %u", part, held,
               round.slice, kParityQuota);
}

}  // namespace

// One bit of a tag entry of partition 5 is flipped in each of five slices,
// after the partition filled its quota of 8 lines there: the valid, dirty,
// a partition, a tag and the parity bit. A non-allocating read of the set
// makes the pass that finds the entry, clears it and logs it once. No count
// is lowered for the lost line, so with the scrubber off the partition then
// fills only 7 lines of the slice, and the partition that a damaged
// partition field names, itself at quota, gains none. After the scrubber has
// run two passes, the counts are exact again and the partition fills all 8.
TOP_TEST(quota_tag_parity) {
  env.require_invariants = true;
  env.apb_write(kRegPfCtrl, 0);
  std::vector<ParityRound> rounds = {{"valid", 27, 0},
                                     {"dirty", 26, 0},
                                     {"partition", 22 + int(env.rng.below(4)), 0},
                                     {"tag", 1 + int(env.rng.below(21)), 0},
                                     {"parity", 0, 0}};
  std::vector<int> slices = {0, 1, 2, 3, 4, 5, 6, 7};
  for (size_t n = slices.size() - 1; n > 0; n--) std::swap(slices[n], slices[env.rng.below(n + 1)]);
  for (size_t n = 0; n < rounds.size(); n++) rounds[n].slice = slices[n];
  for (auto &round : rounds)
    if (round.bit >= 22 && round.bit <= 25) round.other = kParityPart ^ (1 << (round.bit - 22));

  // Each lowered quota starts a trim walk, which must end before the fills
  env.apb_write(kRegPartCfg + 8 * kParityPart, kParityQuota);
  for (auto &round : rounds)
    if (round.other >= 0) env.apb_write(kRegPartCfg + 8 * uint32_t(round.other), kParityQuota);
  if (!env.wait_not_busy(2 * env.maint_limit)) Log::error("quota_tag_parity: trim walks of the lowered quotas did not end");

  for (auto &round : rounds) {
    const uint32_t tag = 0x6100 + 0x40 * uint32_t(round.slice);

    // Both partitions at quota
    std::vector<uint64_t> lines;
    for (uint32_t n = 0; n < kParityQuota; n++) {
      lines.push_back(fresh_line(env, round, tag + n));
      allocate(env, lines.back(), kParityPart);
    }
    if (round.other >= 0)
      for (uint32_t n = 0; n < kParityQuota; n++) allocate(env, fresh_line(env, round, tag + 0x10 + n), round.other);
    env.drain();
    int held = lines_held(env, round.slice, kParityPart);
    if (held != int(kParityQuota)) {
      Log::error("quota_tag_parity: partition %d holds %d lines in slice %d after %u allocations, before any flip",
                 kParityPart, held, round.slice, kParityQuota);
      continue;
    }

    // Flip, then a pass over the set
    round.damaged = lines[env.rng.below(lines.size())];
    uint32_t count_before = env.apb_read(kErrCountTag) & 0xFFFF;
    if (!flip_tag(env, round.damaged, round.bit)) continue;
    uint64_t neighbour = line_addr(round.slice, uint32_t(round.damaged >> 9) & 1023, tag + 0x3F);
    auto pass = make_read(neighbour, 1, 5, kIncr, 1);
    pass->cache = 0x2;
    pass->user = kPassPart;
    push(env, int(env.rng.below(env.num_ports)), pass);
    env.drain();
    uint32_t logged = (env.apb_read(kErrCountTag) & 0xFFFF) - count_before;
    if (logged != 1)
      Log::error("quota_tag_parity: %s bit flipped, ERR_COUNT[5] rose by %u, expected 1", round.field, logged);
    if (find_line(env, round.damaged).way >= 0)
      Log::error("quota_tag_parity: line 0x%llx still valid after the pass that found its bad entry",
                 (unsigned long long)round.damaged);

    // Refill with the scrubber off
    expect_held(saturate(env, round, kParityPart, tag + 0x20), int(kParityQuota) - 1, round, kParityPart,
                "scrubber off");
    if (round.other >= 0)
      expect_held(saturate(env, round, round.other, tag + 0x30), int(kParityQuota), round, round.other,
                  "scrubber off");
  }

  // Two scrub passes, each at most one visit per set and two cycles per line
  uint64_t pass_cycles = 0;
  for (auto &round : rounds) {
    int valid = lines_held(env, round.slice, -1);
    pass_cycles = std::max(pass_cycles, uint64_t(1024 + 2 * std::max(valid, 0)));
  }
  env.apb_write(kRegScrubInterval, 1);
  env.apb_write(kRegScrubCtrl, 1);
  env.run(2 * pass_cycles + 200);
  for (auto &round : rounds) {
    const uint32_t tag = 0x6100 + 0x40 * uint32_t(round.slice);
    expect_held(saturate(env, round, kParityPart, tag + 0x28), int(kParityQuota), round, kParityPart,
                "after two scrub passes");
  }
  env.apb_write(kRegScrubCtrl, 0);
}
