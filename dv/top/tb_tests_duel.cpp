#include <set>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint64_t kFittingSpan = 0x40000;  // 256 KB, a quarter of the partition's two ways
constexpr int kFittingSweeps = 3;
constexpr double kDuelMargin = 15.0;  // percentage points, from the specification

uint32_t part_cfg(int insert) { return 16384u | (uint32_t(insert) << 16); }

// Hit rate of a cache-fitting class in partition part, which holds two ways
// of every set, after one warming sweep. With stream set, a streaming class
// of the same partition reads as many lines as the fitting class in the
// measured sweeps, from two other ports.
double fitting_hit_rate(Env &env, int part, int insert, bool stream, uint64_t base) {
  env.apb_write(kRegPartWays + 8 * uint32_t(part), 0x3u << (2 * part));
  env.apb_write(kRegPartWays + 8 * uint32_t(part) + 4, part_cfg(insert));
  env.run(8);

  TrafficCfg fitting;
  fitting.kind = Workload::kFitting;
  fitting.base = base;
  fitting.span = kFittingSpan;
  fitting.part = uint8_t(part);
  fitting.write_pct = 0;
  TrafficCfg streaming = fitting;
  streaming.kind = Workload::kStreaming;
  streaming.base = base + 0x10000000ULL;
  Traffic fitting_source(fitting, mix64(env.rng.u64()));
  Traffic stream_source(streaming, mix64(env.rng.u64()));

  int sweep_bursts = int(kFittingSpan / (uint64_t(fitting.beats) * kBusBytes));
  for (int i = 0; i < sweep_bursts; i++) push(env, i & 1, fitting_source.next());
  env.drain(2000000);

  uint64_t misses = 0;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) {
    uint64_t addr = line * kLineBytes;
    if (addr >= base && addr < base + kFittingSpan) misses++;
  };
  // Each round is drained, so the stream keeps pace with the fitting class,
  // which hits and would otherwise finish first.
  for (int i = 0; i < sweep_bursts * kFittingSweeps; i += 2) {
    for (int port = 0; port < 2; port++) {
      push(env, port, fitting_source.next());
      if (stream) push(env, 2 + port, stream_source.next());
    }
    env.drain(400000);
  }
  env.mem->on_read = nullptr;
  double lines = double(kFittingSpan / kLineBytes) * kFittingSweeps;
  return 100.0 * (1.0 - double(misses) / lines);
}

// The fitting class alone is a reference figure with no check of its own,
// so it runs only with +full_sweep.
void duel(Env &env, const char *name) {
  if (env.top_plusarg("full_sweep", 0) != 0)
    Log::info("%s: fitting class hit rate alone %.1f%%", name, fitting_hit_rate(env, 1, 0, false, 0x100000000ULL));
  double duel = fitting_hit_rate(env, 2, 0, true, 0x140000000ULL);
  double normal = fitting_hit_rate(env, 3, 1, true, 0x180000000ULL);
  Log::info("%s: fitting class hit rate with a stream under dueling %.1f%%, with a stream under normal insertion "
            "%.1f%%",
            name, duel, normal);
  if (duel < normal + kDuelMargin) {
    Log::error("%s: dueling keeps the fitting class at %.1f%%, less than %.0f points above normal insertion (%.1f%%)",
               name, duel, kDuelMargin, normal);
  }
}

}  // namespace

// A cache-fitting class and a stream share one partition. Set dueling must
// keep the fitting class's lines where insertion forced to normal lets the
// stream flush them.
TOP_TEST(duel_fitting_stream) { duel(env, "duel_fitting_stream"); }

// The same with the prefetcher off, so that every fill of the stream is a
// demand fill and follows the selector
TOP_TEST(duel_fitting_stream_pf_off) {
  env.apb_write(kRegPfCtrl, 0);
  duel(env, "duel_fitting_stream_pf_off");
}
