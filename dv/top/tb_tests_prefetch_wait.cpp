#include <algorithm>
#include <map>
#include <numeric>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint64_t kHitBound = 16;        // idle read hit, AR handshake to first R beat
constexpr uint64_t kPrefetchWait = 2;     // cycles a demand piece may wait for prefetches
constexpr uint64_t kCaseBase = 0x1C4000;
constexpr uint64_t kCaseStride = 0x400;
constexpr uint64_t kHitLine = 40;         // line of the final hit above the case base
constexpr uint64_t kIdleBase = 0x1A0000;  // idle reference lines, below every case and its prefetches
constexpr int kCases = 24;
constexpr int kIdleReads = 2;

constexpr uint64_t kReadGap = 3;          // most idle cycles drawn before each read, unless +read_gap=N

// The test's most idle cycles before each read, from +read_gap
uint64_t read_gap = kReadGap;

// Line request sends of every port, by cycle
struct Sends {
  std::vector<std::vector<uint64_t>> demand, prefetch;
};

// One read hit, timed at the agent and at its port's request output
struct Timed {
  uint64_t latency = 0;    // AR handshake to first R beat
  uint64_t wait = 0;       // AR handshake to the send of its line piece
  size_t prefetches = 0;   // prefetches sent by the port in between
  std::string cycles;      // their cycles after the AR handshake
  bool sent = false;
};

TxnPtr line_read(Env &env, uint64_t line) {
  auto read = make_read(line * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  read->cache = 0xF;
  return read;
}

// Runs one read alone on its port, after a gap of zero to read_gap cycles
TxnPtr read_alone(Env &env, int port, uint64_t line, const char *what) {
  env.run(env.rng.below(read_gap + 1));
  auto read = line_read(env, line);
  push(env, port, read);
  wait_all(env, {read}, 20000, what);
  return read;
}

Timed time_read(const Sends &sends, int port, const Txn &read) {
  Timed timed;
  timed.latency = read.t_first_r - read.t_addr;
  const auto &demand = sends.demand[size_t(port)];
  auto first = std::lower_bound(demand.begin(), demand.end(), read.t_addr);
  if (first == demand.end()) return timed;
  timed.sent = true;
  timed.wait = *first - read.t_addr;
  const auto &prefetch = sends.prefetch[size_t(port)];
  for (auto it = std::lower_bound(prefetch.begin(), prefetch.end(), read.t_addr); it != prefetch.end() && *it < *first;
       ++it) {
    timed.prefetches++;
    timed.cycles += (timed.cycles.empty() ? "+" : ", +") + std::to_string(*it - read.t_addr);
  }
  return timed;
}

// Runs until no port has sent a prefetch for 64 cycles
void settle_prefetches(Env &env, const Sends &sends) {
  auto count = [&] {
    size_t total = 0;
    for (const auto &port : sends.prefetch) total += port.size();
    return total;
  };
  for (int window = 0; window < 200; window++) {
    size_t before = count();
    env.run(64);
    if (count() == before) break;
  }
  env.drain();
}

}  // namespace

// Reads hit while their port sends the prefetches of another stream. For
// each case k a port installs line B + 40, reads B to B + n - 1 a line at a
// time, which confirms an ascending stream, and reads B + 40 again while the
// stream's prefetches leave the port. Each final hit must show its first R
// beat within 16 cycles of its AR handshake, and its line piece must leave
// the port at most two cycles later than an idle hit on that port does.
// Each read follows the previous R after zero to three idle cycles, or zero
// to N with +read_gap=N.
TOP_TEST(prefetch_demand_wait) {
  read_gap = env.top_plusarg("read_gap", kReadGap);
  env.mem->cfg.latency = 20;
  env.mem->cfg.latency_jitter = 40;
  Sends sends;
  sends.demand.resize(size_t(env.num_ports));
  sends.prefetch.resize(size_t(env.num_ports));
  on_ingress_send = [&](int port, bool prefetch) {
    if (port >= env.num_ports) return;
    (prefetch ? sends.prefetch : sends.demand)[size_t(port)].push_back(Log::now);
  };
  std::map<uint64_t, uint64_t> last_fetch;
  env.mem->on_read = [&](int, uint64_t line, uint64_t now) { last_fetch[line] = now; };
  auto fetched_during = [&](const Txn &read) {
    auto it = last_fetch.find(line_of(read.addr));
    return it != last_fetch.end() && it->second >= read.t_addr;
  };

  // IDLE HITS
  // The repeated line only matches its own unconfirmed stream, so nothing
  // is prefetched
  std::vector<Timed> idle(size_t(env.num_ports));
  for (int port = 0; port < env.num_ports; port++) {
    const uint64_t line = kIdleBase / kLineBytes + 0x40 * uint64_t(port) + env.rng.below(0x40);
    read_alone(env, port, line, "an idle reference install");
    env.drain();
    for (int n = 0; n < kIdleReads; n++) {
      env.run(16);
      auto read = read_alone(env, port, line, "an idle reference hit");
      Timed timed = time_read(sends, port, *read);
      if (fetched_during(*read)) Log::error("prefetch_demand_wait: idle reference read on port %d missed", port);
      if (!timed.sent || timed.prefetches)
        Log::error("prefetch_demand_wait: idle hit on port %d at cycle %llu %s", port,
                   (unsigned long long)read->t_addr, timed.sent ? "met prefetches" : "was not seen leaving the port");
      if (n == 0 || timed.wait < idle[size_t(port)].wait) idle[size_t(port)] = timed;
      if (n > 0 && timed.latency != idle[size_t(port)].latency)
        Log::info("prefetch_demand_wait: idle hits on port %d took %llu and %llu cycles", port,
                  (unsigned long long)idle[size_t(port)].latency, (unsigned long long)timed.latency);
    }
    Log::info("prefetch_demand_wait: idle hit on port %d, %llu cycles to R, sent %llu cycles after AR", port,
              (unsigned long long)idle[size_t(port)].latency, (unsigned long long)idle[size_t(port)].wait);
  }
  settle_prefetches(env, sends);

  // CASES
  std::vector<int> order(kCases);
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), env.rng.gen);
  uint64_t worst_latency = 0, worst_excess = 0;
  int worst_latency_case = -1, worst_wait_case = -1, met = 0, over = 0, late = 0;
  Timed worst_wait;
  for (int k : order) {
    const int port = k % env.num_ports;
    const uint64_t base = (kCaseBase + kCaseStride * uint64_t(k)) / kLineBytes;
    const int lines = 2 + k % 7;

    read_alone(env, port, base + kHitLine, "the install read");
    for (int n = 0; n < lines; n++) read_alone(env, port, base + uint64_t(n), "a stream read");
    auto hit = read_alone(env, port, base + kHitLine, "the final hit");

    Timed timed = time_read(sends, port, *hit);
    if (!timed.sent) {
      Log::error("prefetch_demand_wait: case %d, the final hit on port %d was not seen leaving the port", k, port);
      continue;
    }
    if (fetched_during(*hit))
      Log::error("prefetch_demand_wait: case %d, line 0x%llx was fetched again, so the final read was no hit", k,
                 (unsigned long long)(base + kHitLine));
    Log::info("prefetch_demand_wait: case %d on port %d, %d stream lines, %llu cycles to R, sent %llu cycles after AR "
              "behind %zu prefetches",
              k, port, lines, (unsigned long long)timed.latency, (unsigned long long)timed.wait, timed.prefetches);
    if (timed.prefetches) met++;
    if (timed.latency > kHitBound) {
      over++;
      Log::error("prefetch_demand_wait: case %d, hit of line 0x%llx on port %d took %llu cycles from AR to R, "
                 "bound %llu (%zu prefetches before it left the port)",
                 k, (unsigned long long)(base + kHitLine), port, (unsigned long long)timed.latency,
                 (unsigned long long)kHitBound, timed.prefetches);
    }
    const uint64_t excess = timed.wait > idle[size_t(port)].wait ? timed.wait - idle[size_t(port)].wait : 0;
    if (excess > kPrefetchWait) {
      late++;
      Log::error("prefetch_demand_wait: case %d, hit of line 0x%llx left port %d %llu cycles after its AR "
                 "handshake at cycle %llu, %llu more than idle, behind prefetches sent in cycles %s",
                 k, (unsigned long long)(base + kHitLine), port, (unsigned long long)timed.wait,
                 (unsigned long long)hit->t_addr, (unsigned long long)excess, timed.cycles.c_str());
    }
    if (timed.latency > worst_latency) {
      worst_latency = timed.latency;
      worst_latency_case = k;
    }
    if (worst_wait_case < 0 || excess > worst_excess) {
      worst_excess = excess;
      worst_wait = timed;
      worst_wait_case = k;
    }
    settle_prefetches(env, sends);
  }
  on_ingress_send = nullptr;
  env.mem->on_read = nullptr;

  Log::info("prefetch_demand_wait: %d of %d final hits met prefetches, worst AR to R %llu cycles (case %d), "
            "worst port wait %llu cycles over idle with %zu prefetches (case %d), %d over %llu cycles, "
            "%d late at the port",
            met, kCases, (unsigned long long)worst_latency, worst_latency_case, (unsigned long long)worst_excess,
            worst_wait.prefetches, worst_wait_case, over, (unsigned long long)kHitBound, late);
  if (!met) Log::error("prefetch_demand_wait: no final hit met a prefetch, the case did not arise");
}
