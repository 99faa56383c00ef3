#include <vector>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

// Partial write that misses and goes to memory without allocating
TxnPtr write_through(Env &env, uint64_t addr, uint32_t id) {
  auto write = make_write(env.rng, addr, 0, 2, kIncr, id);
  write->cache = 0x2;
  return write;
}

// Full-line writes that allocate, so that later writes to the lines hit
void install(Env &env, const std::vector<uint64_t> &lines) {
  std::vector<TxnPtr> fills;
  for (size_t n = 0; n < lines.size(); n++) {
    fills.push_back(make_full_line_write(env.rng, lines[n] / kLineBytes, uint32_t(n)));
    push(env, 1, fills.back());
  }
  wait_all(env, fills, 5000, "bresp: installing lines");
  env.drain();
}

}  // namespace

// A write-through miss waits about 160 cycles for memory. Write hits on other
// IDs behind it on the same port must get their B first.
TOP_TEST(bresp_other_ids) {
  for (int round = 0; round < 4; round++) {
    const uint64_t base = 0x2000000 + uint64_t(round) * 0x10000;
    std::vector<uint64_t> hit_lines;
    for (int n = 0; n < 6; n++) hit_lines.push_back(base + 0x1000 + uint64_t(n) * kLineBytes);
    install(env, hit_lines);

    const int port = round % env.num_ports;
    auto slow = write_through(env, base + 0x8000 + 4 * uint64_t(round), 1);
    push(env, port, slow);
    std::vector<TxnPtr> hits;
    for (int n = 0; n < 6; n++) {
      auto hit = make_write(env.rng, hit_lines[size_t(n)] + 32 * uint64_t(n & 1), 0, 5, kIncr, uint32_t(2 + n));
      hits.push_back(hit);
      push(env, port, hit);
    }
    std::vector<TxnPtr> all = hits;
    all.push_back(slow);
    if (!wait_all(env, all, 5000, "bresp_other_ids")) return;
    for (const TxnPtr &hit : hits) {
      check_resp(*hit, kOkay, "bresp_other_ids");
      if (hit->t_done >= slow->t_done)
        Log::error("bresp_other_ids: %s completed at %llu, not before the slow write at %llu", hit->str().c_str(),
                   (unsigned long long)hit->t_done, (unsigned long long)slow->t_done);
    }
    check_resp(*slow, kOkay, "bresp_other_ids");
    Log::info("bresp_other_ids: port %d, slow write B at %llu, last hit B at %llu", port,
              (unsigned long long)slow->t_done, (unsigned long long)hits.back()->t_done);
    env.drain();
  }
}

// The same case on one ID: the write hit must wait for the older write's B.
TOP_TEST(bresp_same_id) {
  for (int round = 0; round < 4; round++) {
    const uint64_t base = 0x3000000 + uint64_t(round) * 0x10000;
    const std::vector<uint64_t> hit_lines = {base + 0x1000, base + 0x1040};
    install(env, hit_lines);

    const int port = round % env.num_ports;
    auto slow = write_through(env, base + 0x8000, 5);
    push(env, port, slow);
    auto hit = make_write(env.rng, hit_lines[0], 1, 5, kIncr, 5);
    auto other = make_write(env.rng, hit_lines[1], 1, 5, kIncr, 6);
    push(env, port, hit);
    push(env, port, other);
    if (!wait_all(env, {slow, hit, other}, 5000, "bresp_same_id")) return;
    if (hit->t_done <= slow->t_done)
      Log::error("bresp_same_id: %s completed at %llu, before the older write of its ID at %llu",
                 hit->str().c_str(), (unsigned long long)hit->t_done, (unsigned long long)slow->t_done);
    if (other->t_done >= slow->t_done)
      Log::error("bresp_same_id: %s on another ID completed at %llu, not before %llu", other->str().c_str(),
                 (unsigned long long)other->t_done, (unsigned long long)slow->t_done);
    env.drain();
  }
}
