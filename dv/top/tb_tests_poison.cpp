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
  uint64_t victim = line_addr(2, 0x40, 0x11);
  uint64_t other = line_addr(2, 0x40, 0x12);
  auto write = make_full_line_write(env.rng, victim / kLineBytes, 1);
  write->user = part;
  push(env, 0, write);
  env.drain();
  if (!flip_data_bits(env, victim, 1, {3, 200})) return;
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
