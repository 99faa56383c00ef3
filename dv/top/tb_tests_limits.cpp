#include <algorithm>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kMaxTxns = 64;      // bursts a port holds, reads and writes together
constexpr int kOffered = 80;
constexpr int kSlowMemory = 2500; // memory latency that keeps every miss outstanding

int accepted(const std::vector<TxnPtr> &txns) {
  return int(std::count_if(txns.begin(), txns.end(), [](const TxnPtr &txn) { return txn->t_addr != kNever; }));
}

int completed(const std::vector<TxnPtr> &txns) {
  return int(std::count_if(txns.begin(), txns.end(), [](const TxnPtr &txn) { return txn->t_done != kNever; }));
}

// Runs for cycles and returns the most bursts of txns outstanding at once
int peak_outstanding(Env &env, const std::vector<TxnPtr> &txns, uint64_t cycles) {
  int peak = 0;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    env.step();
    peak = std::max(peak, accepted(txns) - completed(txns));
  }
  return peak;
}

}  // namespace

// OUTSTANDING BURSTS
// A random port offers more bursts than it may hold, first with R and B held low and
// then with memory slow enough that no miss returns for a while. At most 64
// are ever outstanding, the rest follow once bursts complete, and the other
// ports go on meanwhile. How many are accepted below 64 while the port waits
// is printed only, because that wait has no fixed bound.
TOP_TEST(outstanding_limit) {
  const int port = int(env.rng.below(env.num_ports));
  const uint32_t first_set = 0x200 + 0x40 * uint32_t(env.rng.below(8));
  auto *agent = env.agents[size_t(port)];
  agent->cfg.max_outstanding = kOffered;

  // R AND B HELD
  agent->cfg.r_stall = agent->cfg.b_stall = 100;
  std::vector<TxnPtr> held;
  for (int n = 0; n < kOffered; n++) {
    uint64_t addr = line_addr(n % 8, first_set + uint32_t(n / 8), 0x611);
    auto txn = env.rng.pct(50) ? make_write(env.rng, addr, 0, 5, kIncr, uint32_t(env.rng.below(16)))
                               : make_read(addr, 0, 5, kIncr, uint32_t(env.rng.below(16)));
    held.push_back(txn);
    push(env, port, txn);
  }
  std::vector<TxnPtr> others;
  for (int n = 0; n < 24; n++) {
    auto read = make_read(line_addr(n % 8, first_set + 0x10, 0x612 + uint32_t(n / 8)), 1, 5, kIncr,
                          uint32_t(env.rng.below(16)));
    others.push_back(read);
    push(env, (port + 1 + n % 3) % env.num_ports, read);
  }
  wait_all(env, others, 20000, "other ports while one port holds R and B");
  int peak = peak_outstanding(env, held, 2000);
  Log::info("outstanding_limit: %d of %d bursts accepted while R and B are held", accepted(held), kOffered);
  if (peak > kMaxTxns) Log::error("outstanding_limit: %d bursts outstanding while R and B are held", peak);
  agent->cfg.r_stall = agent->cfg.b_stall = 0;
  wait_all(env, held, 40000, "bursts of the port after R and B are released");
  env.drain();

  // SLOW MEMORY
  env.mem->cfg.latency = kSlowMemory;
  std::vector<TxnPtr> misses;
  for (int n = 0; n < kOffered; n++) {
    auto read = make_read(line_addr(n % 8, first_set + 0x20 + uint32_t(n / 8), 0x613), 0, 5, kIncr,
                          uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    misses.push_back(read);
    push(env, port, read);
  }
  peak = peak_outstanding(env, misses, kSlowMemory / 2);
  env.mem->cfg.latency = 160;
  Log::info("outstanding_limit: %d of %d misses accepted and %d completed after %d cycles, memory latency %d",
            accepted(misses), kOffered, completed(misses), kSlowMemory / 2, kSlowMemory);
  peak = std::max(peak, peak_outstanding(env, misses, kSlowMemory + 2000));
  if (peak > kMaxTxns) Log::error("outstanding_limit: %d misses outstanding at once, at most %d", peak, kMaxTxns);
  wait_all(env, misses, 40000, "misses after memory answers");
  env.drain();
}
