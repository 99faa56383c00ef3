#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegErrCountStride = 4;

uint32_t err_count(Env &env, int kind) {
  return env.apb_read(kRegErrCount + kRegErrCountStride * uint32_t(kind)) & 0xFFFF;
}

void expect_halves(Env &env, const TxnPtr &read, int half1, const char *what) {
  if (!env.drain(200000)) return;
  if (read->rresp.size() != 2 || read->rresp[0] != kOkay || read->rresp[1] != half1) {
    Log::error("%s: responses %s, %s, expected OKAY, %s", what,
               read->rresp.empty() ? "none" : resp_name(read->rresp[0]),
               read->rresp.size() < 2 ? "none" : resp_name(read->rresp[1]), resp_name(half1));
  }
}

}  // namespace

// The requirements' case: a double-bit error on a dirty victim. The victim is
// written back with that half's strobes clear, and every later read of the
// half gets SLVERR, served from memory or from the line fetched again, until
// a write covers the half. Good data follows.
TOP_TEST(ecc_dirty_victim) {
  const int part = 5;
  env.apb_write(kRegPartWays + 8 * part, 0x0010);
  env.run(8);
  const int slice = int(env.rng.below(8)), first_bit = int(env.rng.below(256));
  const uint32_t set = uint32_t(env.rng.below(1024));
  uint64_t victim = line_addr(slice, set, 0x11);
  uint64_t other = line_addr(slice, set, 0x12);
  auto write = make_full_line_write(env.rng, victim / kLineBytes, 1);
  write->user = part;
  push(env, int(env.rng.below(env.num_ports)), write);
  env.drain();
  if (!flip_data_bits(env, victim, 1, {first_bit, (first_bit + 1 + int(env.rng.below(255))) % 256})) return;
  env.ecc_lines.insert(victim / kLineBytes);
  env.allow_ecc_errors = true;

  auto evict = make_read(other, 1, 5, kIncr, 2);
  evict->user = part;
  push(env, 1, evict);
  env.drain();
  env.run(500);

  auto from_memory = make_read(victim, 1, 5, kIncr, 3);
  from_memory->cache = 0x2;
  push(env, 2, from_memory);
  expect_halves(env, from_memory, kSlverr, "non-allocating read after the write-back");
  auto refetch = make_read(victim, 1, 5, kIncr, 4);
  push(env, 3, refetch);
  expect_halves(env, refetch, kSlverr, "allocating read after the write-back");
  auto hit = make_read(victim, 1, 5, kIncr, 5);
  push(env, 0, hit);
  expect_halves(env, hit, kSlverr, "read of the line fetched again");

  auto repair = make_write(env.rng, victim + kBusBytes, 0, 5, kIncr, 6);
  push(env, 1, repair);
  env.drain();
  check_resp(*repair, kOkay, "write of the whole poisoned half");
  // The half no longer holds the flipped bits, so the end-of-test image must
  // not put them back.
  env.flips.erase({victim / kLineBytes, 1});
  auto after = make_read(victim, 1, 5, kIncr, 7);
  push(env, 2, after);
  expect_halves(env, after, kOkay, "read after the half was written");

  if (err_count(env, 2) != 1) Log::error("ERR_COUNT[2] is %u, expected 1 for the victim", err_count(env, 2));
  if (err_count(env, 3) != 3) Log::error("ERR_COUNT[3] is %u, expected 3 poisoned reads", err_count(env, 3));
}

namespace {

constexpr uint8_t kPoisonPart = 13;   // one way, so that every allocation in a set evicts
constexpr uint32_t kRegMaintPart = 0x068;
constexpr int kOpInvalidate = 2;
constexpr int kOpCleanInvalidate = 3;
constexpr int kScopeRange = 0;
constexpr int kScopePartition = 1;

TxnPtr one_way_write(Env &env, uint64_t addr, uint32_t id) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->user = kPoisonPart;
  return write;
}

TxnPtr half_read(uint64_t addr, int half, uint32_t id, uint8_t cache = 0x2) {
  auto read = make_read(addr + 32 * uint64_t(half), 0, 5, kIncr, id);
  read->cache = cache;
  read->user = kPoisonPart;
  return read;
}

// A dirty line of one half with a double-bit error, evicted so that the half
// enters the poison table of its slice
uint64_t poison_victim(Env &env, int slice, uint32_t set, uint32_t tag, int half) {
  uint64_t addr = line_addr(slice, set, tag);
  push(env, 0, one_way_write(env, addr, 1));
  env.drain();
  if (!flip_data_bits(env, addr, half, {9 + half, 222})) return addr;
  env.ecc_lines.insert(line_of(addr));
  push(env, 1, one_way_write(env, line_addr(slice, set, tag + 1), 2));
  env.drain();
  return addr;
}

// Once the entry is gone a read returns the half as memory holds it, which
// is older than the last write, so the model is given that value too
void expect_memory_half(Env &env, uint64_t addr, int half) {
  std::array<uint8_t, kLineBytes> data{};
  uint64_t mask = 0;
  uint64_t base = line_of(addr) * kLineBytes;
  for (int b = 0; b < kBusBytes; b++) {
    int offset = half * kBusBytes + b;
    data[size_t(offset)] = env.image.read(base + uint64_t(offset));
    mask |= 1ULL << offset;
  }
  env.model.add_maybe(line_of(addr), mask, data, env.now(), env.now());
  env.ecc_lines.erase(line_of(addr));
}

TxnPtr read_checked(Env &env, uint64_t addr, int half, int resp, const char *what, uint8_t cache = 0x2) {
  auto read = half_read(addr, half, 5, cache);
  push(env, 2, read);
  env.drain();
  check_resp(*read, resp, what);
  return read;
}

void expect_delta(Env &env, int kind, uint32_t before, uint32_t delta, const char *what) {
  env.run(40);
  uint32_t now = err_count(env, kind) - before;
  if (now != delta) Log::error("%s: ERR_COUNT[%d] rose by %u, expected %u", what, kind, now, delta);
}

void set_range(Env &env, uint64_t first, uint64_t last) {
  env.apb_write(kMaintFirstLo, uint32_t(first) & ~63u);
  env.apb_write(kMaintFirstHi, uint32_t(first >> 32) & 0xFF);
  env.apb_write(kMaintLastLo, uint32_t(last) & ~63u);
  env.apb_write(kMaintLastHi, uint32_t(last >> 32) & 0xFF);
}

void run_maint(Env &env, int op, int scope, const char *what) {
  if (env.maint(op, scope, env.maint_limit) != Env::MaintResult::kDone) Log::error("%s did not complete", what);
}

}  // namespace

// Poisoned halves from dirty victims, one slice per case. A read gets SLVERR
// and logs kind 3 until an address-range invalidate, an address-range clean
// and invalidate of the line refetched and written, or a write of the whole
// half clears the entry. A partial write leaves it, and so does a walk by
// partition. Nine victims in one slice overflow its table of eight: the
// ninth logs kind 4 and reads as memory, and a freed entry takes the next.
TOP_TEST(poison) {
  const int rotation = int(env.rng.below(8));
  env.apb_write(kRegPartWays + 8 * kPoisonPart, 0x0001);
  if (!env.wait_not_busy(env.maint_limit)) Log::error("poison: trim walk of the narrowed way mask did not end");

  // ADDRESS-RANGE INVALIDATE OF A LINE NOT CACHED
  uint32_t reads = err_count(env, 3);
  uint64_t a = poison_victim(env, (1 + rotation) % 8, 0x310, 0xA00, 1);
  read_checked(env, a, 1, kSlverr, "read of a poisoned half");
  set_range(env, a, a);
  run_maint(env, kOpInvalidate, kScopeRange, "invalidate of a poisoned line by range");
  expect_memory_half(env, a, 1);
  auto after = read_checked(env, a, 1, kOkay, "read after an invalidate by range");
  for (int b = 0; b < kBusBytes && after->rdata.size() == 1; b++)
    if (after->rdata[0][size_t(b)] != env.image.read(a + 32 + uint64_t(b))) {
      Log::error("read after an invalidate by range: byte %d is %02x, memory holds %02x", b, after->rdata[0][size_t(b)],
                 env.image.read(a + 32 + uint64_t(b)));
      break;
    }
  expect_delta(env, 3, reads, 1, "invalidate by range");

  // ADDRESS-RANGE CLEAN AND INVALIDATE OF THE LINE FETCHED AGAIN AND WRITTEN
  reads = err_count(env, 3);
  uint64_t b = poison_victim(env, (2 + rotation) % 8, 0x311, 0xB00, 0);
  auto refetch = make_read(b, 1, 5, kIncr, 6);
  refetch->user = kPoisonPart;
  push(env, 3, refetch);
  env.drain();
  if (refetch->rresp.size() != 2 || refetch->rresp[0] != kSlverr || refetch->rresp[1] != kOkay)
    Log::error("allocating read of a poisoned line: responses %s, %s, expected SLVERR, OKAY",
               refetch->rresp.empty() ? "none" : resp_name(refetch->rresp[0]),
               refetch->rresp.size() < 2 ? "none" : resp_name(refetch->rresp[1]));
  if (find_line(env, b).way < 0) Log::error("allocating read of a poisoned line did not install it");
  read_checked(env, b, 0, kSlverr, "hit on the poisoned half of the line fetched again");
  auto other = make_write(env.rng, b + 32 + 8, 0, 3, kIncr, 7);
  other->user = kPoisonPart;
  push(env, 1, other);
  env.drain();
  check_resp(*other, kOkay, "partial write of the other half");
  set_range(env, b - 2 * kLineBytes, b + 2 * kLineBytes);
  run_maint(env, kOpCleanInvalidate, kScopeRange, "clean and invalidate of a poisoned line by range");
  if (find_line(env, b).way >= 0) Log::error("clean and invalidate by range left the line valid");
  expect_memory_half(env, b, 0);
  read_checked(env, b, 0, kOkay, "read after a clean and invalidate by range");
  expect_delta(env, 3, reads, 2, "clean and invalidate by range");

  // PARTIAL AND WHOLE-HALF WRITES
  reads = err_count(env, 3);
  uint64_t c = poison_victim(env, (3 + rotation) % 8, 0x312, 0xC00, 1);
  auto partial = make_write(env.rng, c + 32 + 12, 0, 2, kIncr, 8);
  partial->cache = 0x2;
  push(env, 1, partial);
  env.drain();
  check_resp(*partial, kOkay, "partial write of a poisoned half");
  read_checked(env, c, 1, kSlverr, "read after a partial write of the poisoned half");
  auto whole = make_write(env.rng, c + 32, 0, 5, kIncr, 9);
  whole->cache = 0x2;
  push(env, 1, whole);
  env.drain();
  check_resp(*whole, kOkay, "write of the whole poisoned half");
  env.ecc_lines.erase(line_of(c));
  env.flips.erase({line_of(c), 1});
  read_checked(env, c, 1, kOkay, "read after a write of the whole half");
  expect_delta(env, 3, reads, 1, "partial and whole-half writes");

  // A PARTITION WALK LEAVES THE ENTRY
  reads = err_count(env, 3);
  uint64_t d = poison_victim(env, (4 + rotation) % 8, 0x313, 0xD00, 0);
  env.apb_write(kRegMaintPart, kPoisonPart);
  run_maint(env, kOpCleanInvalidate, kScopePartition, "clean and invalidate by partition");
  read_checked(env, d, 0, kSlverr, "read of a poisoned half after a partition walk");
  expect_delta(env, 3, reads, 1, "partition walk");

  // TABLE OVERFLOW
  reads = err_count(env, 3);
  uint32_t full = err_count(env, 4);
  std::vector<uint64_t> victims;
  for (uint32_t n = 0; n < 8; n++)
    victims.push_back(poison_victim(env, (6 + rotation) % 8, 0x320 + n, 0xE00 + 4 * n, int(n & 1)));
  expect_delta(env, 4, full, 0, "eight poisoned halves in one slice");
  uint64_t ninth = poison_victim(env, (6 + rotation) % 8, 0x328, 0xE40, 1);
  expect_delta(env, 4, full, 1, "ninth poisoned half in one slice");
  expect_memory_half(env, ninth, 1);
  read_checked(env, ninth, 1, kOkay, "read of a half the full table did not take");
  read_checked(env, victims[0], 0, kSlverr, "read of the first entry of a full table");

  auto repair = make_write(env.rng, victims[0], 0, 5, kIncr, 10);
  repair->cache = 0x2;
  push(env, 1, repair);
  env.drain();
  check_resp(*repair, kOkay, "write of the whole half of the first entry");
  env.ecc_lines.erase(line_of(victims[0]));
  env.flips.erase({line_of(victims[0]), 0});
  uint64_t tenth = poison_victim(env, (6 + rotation) % 8, 0x329, 0xE80, 0);
  expect_delta(env, 4, full, 1, "poisoned half after an entry was freed");
  read_checked(env, tenth, 0, kSlverr, "read of a poisoned half after an entry was freed");
  read_checked(env, victims[0], 0, kOkay, "read of the freed half");
  expect_delta(env, 3, reads, 2, "table overflow");
}

// Two more ways to write a whole poisoned half. One merges into the pending
// allocating fill of its line and clears the entry. A failed exclusive write
// clears nothing, and one that passes after an exclusive read of the other
// half clears it.
TOP_TEST(poison_merge_excl) {
  const int rotation = int(env.rng.below(8));
  env.apb_write(kRegPartWays + 8 * kPoisonPart, 0x0001);
  if (!env.wait_not_busy(env.maint_limit)) Log::error("poison_merge_excl: trim walk of the narrowed way mask did not end");

  // MERGE INTO A PENDING FILL
  uint32_t reads = err_count(env, 3);
  uint64_t a = poison_victim(env, (5 + rotation) % 8, 0x314, 0xF00, 0);
  env.mem->cfg.latency = 800;
  bool fetching = false;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetching |= line == line_of(a); };
  auto fill = make_read(a, 1, 5, kIncr, 1);
  fill->user = kPoisonPart;
  push(env, 0, fill);
  env.run_until([&] { return fetching; }, 2000, "memory read of the allocating fill");
  auto merged = make_write(env.rng, a, 0, 5, kIncr, 2);
  merged->user = kPoisonPart;
  push(env, 1, merged);
  env.drain();
  env.mem->on_read = nullptr;
  env.mem->cfg.latency = 160;
  check_resp(*merged, kOkay, "whole-half write merged into a pending fill");
  if (fill->rresp.size() == 2 && fill->rresp[1] != kOkay)
    Log::error("poison_merge_excl: the fill's other half got %s", resp_name(fill->rresp[1]));
  if (merged->t_done < fill->t_done)
    Log::info("poison_merge_excl: the whole-half write completed before the fill, so it did not merge");
  env.ecc_lines.erase(line_of(a));
  env.flips.erase({line_of(a), 0});
  read_checked(env, a, 0, kOkay, "read after a whole-half write merged into the fill", 0x2);
  Log::info("poison_merge_excl: fill half 0 %s", fill->rresp.empty() ? "none" : resp_name(fill->rresp[0]));
  expect_delta(env, 3, reads, fill->rresp.empty() || fill->rresp[0] == kOkay ? 0 : 1, "merged write");

  // EXCLUSIVE WRITES
  reads = err_count(env, 3);
  uint64_t b = poison_victim(env, (7 + rotation) % 8, 0x315, 0xF10, 0);
  auto failing = make_write(env.rng, b, 0, 5, kIncr, 3);
  failing->lock = true;
  failing->cache = 0x2;
  push(env, 2, failing);
  env.drain();
  check_resp(*failing, kOkay, "exclusive write without a reservation");
  read_checked(env, b, 0, kSlverr, "read after a failed exclusive write of the poisoned half");
  auto reserve = make_read(b + 32, 0, 5, kIncr, 4);
  reserve->lock = true;
  reserve->cache = 0x2;
  push(env, 3, reserve);
  env.drain();
  check_resp(*reserve, kExokay, "exclusive read of the good half");
  auto passing = make_write(env.rng, b, 0, 5, kIncr, 4);
  passing->lock = true;
  passing->cache = 0x2;
  push(env, 3, passing);
  env.drain();
  check_resp(*passing, kExokay, "exclusive write of the poisoned half after a reservation");
  if (passing->bresp == kExokay) {
    env.ecc_lines.erase(line_of(b));
    env.flips.erase({line_of(b), 0});
    read_checked(env, b, 0, kOkay, "read after a passing exclusive write of the whole half");
  }
  expect_delta(env, 3, reads, 1, "exclusive writes");
}

// A clean, and a clean and invalidate, of a dirty line whose half holds a
// double-bit error write it back like a dirty victim, with that half's
// strobes clear. A later read of the half must get SLVERR, never memory's
// older data with OKAY, until a write of the whole half.
TOP_TEST(ecc_dirty_clean) {
  const int rotation = int(env.rng.below(8));
  for (int round = 0; round < 2; round++) {
    const int op = round ? kOpCleanInvalidate : 1;
    uint64_t addr = line_addr((3 + round + rotation) % 8, 0x316, 0xF20 + uint32_t(env.rng.below(64)));
    push(env, int(env.rng.below(env.num_ports)), make_full_line_write(env.rng, line_of(addr), 1));
    env.drain();
    if (!flip_data_bits(env, addr, 1, {5, 140})) return;
    env.ecc_lines.insert(line_of(addr));
    uint32_t dirty_errors = err_count(env, 2);

    std::vector<std::pair<uint32_t, uint32_t>> strobes;
    env.mem->on_write = [&](int, uint32_t id, uint64_t at, const std::vector<uint32_t> &strb, uint64_t) {
      if (((id >> 6) & 1) && line_of(at) == line_of(addr) && strb.size() == 2) strobes.push_back({strb[0], strb[1]});
    };
    set_range(env, addr, addr);
    run_maint(env, op, kScopeRange, round ? "clean and invalidate of a bad half" : "clean of a bad half");
    env.drain();
    env.mem->on_write = nullptr;
    if (strobes.size() != 1 || strobes[0].first != 0xFFFFFFFFu || strobes[0].second != 0)
      Log::error("ecc_dirty_clean round %d: %zu write-backs, first strobes 0x%08x 0x%08x, expected one with half 1 clear",
                 round, strobes.size(), strobes.empty() ? 0 : strobes[0].first, strobes.empty() ? 0 : strobes[0].second);
    expect_delta(env, 2, dirty_errors, 1, "write-back of a bad half by a clean");
    if (round && find_line(env, addr).way >= 0) Log::error("ecc_dirty_clean: clean and invalidate left the line valid");

    read_checked(env, addr, 1, kSlverr, "read of the bad half after the clean");
    read_checked(env, addr, 0, kOkay, "read of the good half after the clean");
    read_checked(env, addr, 1, kSlverr, "second read of the bad half after the clean", 0xF);

    auto repair = make_write(env.rng, addr + 32, 0, 5, kIncr, 3);
    push(env, 1, repair);
    env.drain();
    check_resp(*repair, kOkay, "write of the whole bad half");
    env.ecc_lines.erase(line_of(addr));
    env.flips.erase({line_of(addr), 1});
    read_checked(env, addr, 1, kOkay, "read after the half was written");
  }
}

namespace {

constexpr int kOpClean = 1;
constexpr uint64_t kWalkSpan = 0x1000000;  // 16 MB, twice the cache

// Dirty lines of partition 0 spread over the slices, at distance steps of
// 4 KB from base
std::vector<uint64_t> dirty_lines(Env &env, uint64_t base, int count, int64_t step) {
  std::vector<uint64_t> lines;
  for (int n = 0; n < count; n++) {
    uint64_t addr = uint64_t(int64_t(base) + step * n);
    push(env, n % env.num_ports, make_full_line_write(env.rng, line_of(addr), uint32_t(n & 15)));
    lines.push_back(addr);
  }
  env.drain();
  return lines;
}

void expect_cached(Env &env, const std::vector<uint64_t> &lines, bool valid, bool dirty, const char *what) {
  int bad = 0;
  for (uint64_t addr : lines) {
    Placement place = find_line(env, addr);
    if ((place.way >= 0) == valid && (!valid || place.dirty == dirty)) continue;
    if (bad++ < 4)
      Log::error("%s: line 0x%llx is %s, expected %s", what, (unsigned long long)line_of(addr),
                 place.way < 0 ? "not cached" : place.dirty ? "dirty" : "clean",
                 !valid ? "not cached" : dirty ? "dirty" : "clean");
  }
}

}  // namespace

// A range of more lines than the cache holds runs as a walk of every set. A
// clean leaves the poison entry of a line in the range, and a clean and
// invalidate clears it as a range run line by line does. Lines just outside
// the range are left dirty, and each walk takes far fewer cycles than the
// range has lines.
TOP_TEST(poison_range_walk) {
  env.apb_write(kRegPartWays + 8 * kPoisonPart, 0x0001);
  if (!env.wait_not_busy(env.maint_limit)) Log::error("poison_range_walk: trim walk of the narrowed way mask did not end");

  uint32_t reads = err_count(env, 3);
  uint64_t poisoned = poison_victim(env, 1, 0x310, 0xA00, 1);
  uint64_t first = line_of(poisoned - kWalkSpan / 2) * kLineBytes, last = first + kWalkSpan - kLineBytes;
  auto inside = dirty_lines(env, first, 24, 0x1000);
  auto near_end = dirty_lines(env, last, 24, -0x1000);
  inside.insert(inside.end(), near_end.begin(), near_end.end());
  auto below = dirty_lines(env, first - kLineBytes, 24, -0x1000);
  auto above = dirty_lines(env, last + kLineBytes, 24, 0x1000);
  below.insert(below.end(), above.begin(), above.end());
  set_range(env, first, last);

  // CLEAN
  uint64_t begin = env.now();
  run_maint(env, kOpClean, kScopeRange, "clean of a range larger than the cache");
  Log::info("poison_range_walk: clean of %llu lines took %llu cycles", (unsigned long long)(kWalkSpan / kLineBytes),
            (unsigned long long)(env.now() - begin));
  if (env.now() - begin > kWalkSpan / kLineBytes / 8)
    Log::error("poison_range_walk: the clean took %llu cycles, not a walk", (unsigned long long)(env.now() - begin));
  expect_cached(env, inside, true, false, "clean by a large range, line inside");
  expect_cached(env, below, true, true, "clean by a large range, line outside");
  read_checked(env, poisoned, 1, kSlverr, "read of a poisoned half after a clean by a large range");

  // CLEAN AND INVALIDATE
  for (uint64_t addr : inside) push(env, 0, make_full_line_write(env.rng, line_of(addr), 3));
  env.drain();
  begin = env.now();
  run_maint(env, kOpCleanInvalidate, kScopeRange, "clean and invalidate of a range larger than the cache");
  Log::info("poison_range_walk: clean and invalidate took %llu cycles", (unsigned long long)(env.now() - begin));
  expect_cached(env, inside, false, false, "clean and invalidate by a large range, line inside");
  expect_cached(env, below, true, true, "clean and invalidate by a large range, line outside");
  expect_memory_half(env, poisoned, 1);
  read_checked(env, poisoned, 1, kOkay, "read after a clean and invalidate by a large range");
  expect_delta(env, 3, reads, 1, "poisoned reads around a large range");
}
