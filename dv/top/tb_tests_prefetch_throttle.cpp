#include <algorithm>
#include <vector>

#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kCounterPrefetch = 3;
constexpr uint64_t kThrottleWindow = 32;   // cycles that carry one prefetch at balance 0

// Sends and prefetch handshakes of every ingress port, by cycle
struct IngressEvents {
  std::vector<uint64_t> prefetch_sends;
  std::vector<uint64_t> takes;
  uint64_t demand_sends = 0;
};

std::vector<IngressEvents> &ingress_events() {
  static std::vector<IngressEvents> events(16);
  return events;
}

uint64_t read_counter(Env &env, int part, int kind) {
  uint32_t addr = kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind);
  uint64_t low = env.apb_read(addr);
  return low | uint64_t(env.apb_read(addr + 4) & 0xFFFF) << 32;
}

}  // namespace

std::function<void(int port, bool prefetch)> on_ingress_send;

// Called by the probe bound into every ingress, in the cycles it sends a
// line request or takes a prefetch
extern "C" void mxl_tb_ingress_event(int port, unsigned char send, unsigned char prefetch, unsigned char take) {
  auto &events = ingress_events()[size_t(port) & 15];
  if (send && prefetch) events.prefetch_sends.push_back(Log::now);
  if (send && !prefetch) events.demand_sends++;
  if (take) events.takes.push_back(Log::now);
  if (send && on_ingress_send) on_ingress_send(port, prefetch);
}

// THROTTLED PREFETCH UNDER HELD CREDITS
// In plain hash mode three ports read lines of slice s without a break, most
// of them non-allocating misses, and the fourth writes resident lines of s,
// so that the request credits of every port to s are mostly in use.
// The fourth port streams ascending over resident lines, with DISTANCE d and
// d + 16 resident lines beyond its end, so that every prefetch hits and is
// dropped and the usefulness balance stays 0 (PREFETCH stays 0). Prefetches
// of lines in slice s wait in the ingress for a credit and then leave. At
// every ingress output no three consecutive cycles carry prefetches and no
// 32 consecutive cycles carry two.
TOP_TEST(prefetch_throttle_credits) {
  env.apb_write(kRegCtrl, 1);
  env.hash_plain = true;
  env.apb_write(kRegPfCtrl, 0);
  const int distance = env.rng.range(4, 16);
  const int stream_port = int(env.rng.below(uint64_t(env.num_ports)));
  const int slice = int(env.rng.below(8));
  const uint64_t stream_first = (0x3E0000000ULL + 0x100000ULL * env.rng.below(64)) / kLineBytes + env.rng.below(8);
  const uint64_t stream_lines = 2048;
  const uint64_t resident_lines = stream_lines + uint64_t(distance) + 16;
  const uint64_t hammer_base = 0x3E8000000ULL + 0x100000ULL * env.rng.below(64) + uint64_t(slice) * kLineBytes;
  const int hammer_lines = 64;
  const uint64_t write_base = hammer_base + 0x40000;

  // RESIDENT DATA
  for (uint64_t n = 0; n < resident_lines; n++) {
    auto write = make_full_line_write(env.rng, stream_first + n, uint32_t(env.rng.below(16)));
    write->cache = 0xF;
    push(env, int(n % uint64_t(env.num_ports)), write);
  }
  for (int n = 0; n < 2 * hammer_lines; n++) {
    uint64_t addr = (n < hammer_lines ? hammer_base : write_base) + uint64_t(n % hammer_lines) * 512;
    auto write = make_full_line_write(env.rng, line_of(addr), uint32_t(env.rng.below(16)));
    write->cache = 0xF;
    push(env, n % env.num_ports, write);
  }
  env.drain();
  for (auto &events : ingress_events()) events = IngressEvents();
  env.apb_write(kRegPfCtrl, 1 | uint32_t(distance) << 8);
  env.run(8);

  // TRAFFIC ON SLICE S
  // Non-allocating misses keep the MSHRs of slice s busy, so that requests
  // wait in the slice, and they install nothing that could evict a stream
  // line
  std::vector<TxnPtr> hammer;
  uint64_t miss_line = 0;
  for (int p = 0; p < env.num_ports; p++) {
    if (p == stream_port) continue;
    for (int n = 0; n < 900; n++) {
      bool miss = env.rng.pct(60);
      uint64_t addr = miss ? hammer_base + 0x80000 + 512 * miss_line++
                           : hammer_base + 512 * env.rng.below(uint64_t(hammer_lines));
      auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
      if (miss) read->cache = 0x0;
      push(env, p, read);
      hammer.push_back(read);
    }
  }
  env.run(100 + env.rng.below(100));

  // WRITES OF THE STREAM PORT TO SLICE S
  // Writes do not train, and they hold the stream port's own credits to s
  for (int n = 0; n < 700; n++) {
    uint64_t addr = write_base + 512 * env.rng.below(uint64_t(hammer_lines));
    push(env, stream_port, make_write(env.rng, addr, 1, 5, kIncr, uint32_t(env.rng.below(16)), 80));
  }

  // STREAM
  std::vector<TxnPtr> stream;
  for (uint64_t line = stream_first; line < stream_first + stream_lines;) {
    uint64_t lines = std::min<uint64_t>(uint64_t(env.rng.range(1, 8)), stream_first + stream_lines - line);
    auto read = make_read(line * kLineBytes, int(2 * lines - 1), 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, stream_port, read);
    stream.push_back(read);
    line += lines;
  }
  wait_all(env, stream, 200000, "the stream");
  const bool hammer_ran = std::any_of(hammer.begin(), hammer.end(), [](const TxnPtr &r) { return r->t_done == kNever; });
  env.drain();
  env.apb_write(kRegPfCtrl, 0);
  env.run(64);

  // PRECONDITION
  uint64_t allocated = 0;
  for (int part = 0; part < 16; part++) allocated += read_counter(env, part, kCounterPrefetch);
  if (allocated)
    Log::error("prefetch_throttle_credits: PREFETCH counts %llu, the balance left 0 and the case does not hold",
               (unsigned long long)allocated);
  if (!hammer_ran) Log::error("prefetch_throttle_credits: slice %d traffic ended before the stream", slice);

  // SPACING AT EVERY INGRESS
  for (int p = 0; p < env.num_ports; p++) {
    const auto &events = ingress_events()[size_t(p)];
    const auto &sends = events.prefetch_sends;
    int reported = 0, close = 0;
    for (size_t n = 1; n < sends.size(); n++) {
      if (n >= 2 && sends[n] == sends[n - 2] + 2 && reported++ < 4)
        Log::error("prefetch_throttle_credits: port %d sends prefetches in cycles %llu to %llu", p,
                   (unsigned long long)sends[n - 2], (unsigned long long)sends[n]);
      if (sends[n] - sends[n - 1] >= kThrottleWindow) continue;
      close++;
      if (reported++ < 4)
        Log::error("prefetch_throttle_credits: port %d sends prefetches in cycles %llu and %llu at balance 0", p,
                   (unsigned long long)sends[n - 1], (unsigned long long)sends[n]);
    }
    if (close)
      Log::info("prefetch_throttle_credits: port %d, %d of %zu prefetches follow the one before within 32 cycles", p,
                close, sends.size());
  }

  // PREFETCHES HELD FOR A CREDIT
  const auto &events = ingress_events()[size_t(stream_port)];
  uint64_t held = 0, longest = 0, shortest = kNever;
  if (events.takes.size() == events.prefetch_sends.size()) {
    for (size_t n = 0; n < events.takes.size(); n++) {
      uint64_t wait = events.prefetch_sends[n] - events.takes[n];
      longest = std::max(longest, wait);
      shortest = std::min(shortest, wait);
    }
    for (size_t n = 0; n < events.takes.size(); n++)
      if (events.prefetch_sends[n] - events.takes[n] > shortest) held++;
  } else {
    Log::error("prefetch_throttle_credits: port %d took %zu prefetches and sent %zu", stream_port, events.takes.size(),
               events.prefetch_sends.size());
  }
  Log::info("prefetch_throttle_credits: port %d streams %llu lines with DISTANCE %d beside slice %d traffic, "
            "%zu prefetches sent, %llu held longer than the shortest wait of %llu cycles, longest %llu, "
            "%llu demand sends",
            stream_port, (unsigned long long)stream_lines, distance, slice, events.prefetch_sends.size(),
            (unsigned long long)held, (unsigned long long)shortest, (unsigned long long)longest,
            (unsigned long long)events.demand_sends);
  if (events.prefetch_sends.size() < 16)
    Log::error("prefetch_throttle_credits: %zu prefetches sent, the case needs 16", events.prefetch_sends.size());
  if (!held) Log::error("prefetch_throttle_credits: no prefetch waited for a credit, the case did not arise");
}
