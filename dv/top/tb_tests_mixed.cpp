#include <algorithm>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint64_t kBurstBytes = 2048;   // 64 beats of 32 bytes
constexpr uint64_t kMixedReadBase = 0x300000000ULL;
constexpr uint64_t kMixedWriteBase = 0x340000000ULL;
constexpr uint8_t kReadPart = 0;
constexpr uint8_t kWritePart = 1;

uint64_t counter(Env &env, int part, int kind) {
  uint32_t addr = kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind);
  uint64_t low = env.apb_read(addr);
  return low | uint64_t(env.apb_read(addr + 4) & 0xFFFF) << 32;
}

// A figure with no target in the requirements, printed for comparison only
void figure(const char *name, double value, const char *unit) {
  Log::info("MEASURE %-28s %8.1f %-14s no target", name, value, unit);
}

}  // namespace

// MIXED READ AND WRITE BANDWIDTH
// Ports 0 and 1 sweep a resident fitting set with 64-beat reads while ports
// 2 and 3 stream 64-beat full-line allocating writes to fresh lines. The
// window closes when the first port runs out of work, so all four streams
// are active over it.
TOP_TEST(perf_mixed_rw) {
  if (env.num_ports < 4) {
    Log::error("perf_mixed_rw needs four subordinate ports, the build has %d", env.num_ports);
    return;
  }
  uint64_t fitting = env.top_plusarg("mixed_read_kb", 128) << 10;
  uint64_t sweeps = env.top_plusarg("mixed_sweeps", 3);
  uint64_t streamed = env.top_plusarg("mixed_write_kb", 384) << 10;
  const int read_ports[2] = {0, 1};
  const int write_ports[2] = {2, 3};

  // WARM THE FITTING SET
  for (int r = 0; r < 2; r++) {
    for (uint64_t b = 0; b < fitting / kBurstBytes; b++) {
      auto write = make_write(env.rng, kMixedReadBase + uint64_t(r) * fitting + b * kBurstBytes, 63, 5, kIncr,
                              uint32_t(b & 15));
      write->cache = 0xF;
      write->user = kReadPart;
      push(env, read_ports[r], write);
    }
  }
  env.drain(4000000);
  env.run(100);

  // STREAMS
  for (int r = 0; r < 2; r++) {
    for (uint64_t sweep = 0; sweep < sweeps; sweep++) {
      for (uint64_t b = 0; b < fitting / kBurstBytes; b++) {
        auto read = make_read(kMixedReadBase + uint64_t(r) * fitting + b * kBurstBytes, 63, 5, kIncr,
                              uint32_t(b & 15));
        read->cache = 0xF;
        read->user = kReadPart;
        push(env, read_ports[r], read);
      }
    }
  }
  for (int w = 0; w < 2; w++) {
    for (uint64_t b = 0; b < streamed / kBurstBytes; b++) {
      auto write = make_write(env.rng, kMixedWriteBase + uint64_t(w) * streamed + b * kBurstBytes, 63, 5, kIncr,
                              uint32_t(b & 15));
      write->cache = 0xF;
      write->user = kWritePart;
      push(env, write_ports[w], write);
    }
  }
  uint64_t hits_before = counter(env, kReadPart, 0);
  uint64_t misses_before = counter(env, kReadPart, 1);

  // MEASUREMENT WINDOW
  auto totals = [&](uint64_t *read_bytes, uint64_t *write_bytes) {
    *read_bytes = *write_bytes = 0;
    for (auto *agent : env.agents) {
      *read_bytes += agent->read_bytes;
      *write_bytes += agent->write_beats * kBusBytes;
    }
  };
  auto any_idle = [&] {
    return std::any_of(env.agents.begin(), env.agents.end(), [](const Agent *agent) { return agent->idle(); });
  };
  env.run(500);
  uint64_t read_start, write_start;
  totals(&read_start, &write_start);
  uint64_t start = env.now();
  uint64_t memory_reads = env.mem->read_bursts();
  env.run_until(any_idle, 4000000, "the first stream of perf_mixed_rw to finish");
  uint64_t cycles = env.now() - start;
  uint64_t read_end, write_end;
  totals(&read_end, &write_end);
  memory_reads = env.mem->read_bursts() - memory_reads;

  // READ BACK
  // Part of the streamed lines is read back from the write ports, so that
  // stashed data is checked at the ports as well as by the final clean.
  env.drain(4000000);
  for (int w = 0; w < 2; w++) {
    for (uint64_t b = 0; b < 16; b++) {
      auto read = make_read(kMixedWriteBase + uint64_t(w) * streamed + b * 5 * kBurstBytes, 63, 5, kIncr,
                            uint32_t(b & 15));
      read->user = kWritePart;
      push(env, write_ports[w], read);
    }
  }
  env.drain(4000000);
  env.run(48);
  uint64_t hits = counter(env, kReadPart, 0) - hits_before;
  uint64_t misses = counter(env, kReadPart, 1) - misses_before;

  Log::info("perf_mixed_rw: %llu cycles with four streams active, %llu memory reads in them, fitting set hits %llu "
            "and misses %llu by the counters",
            (unsigned long long)cycles, (unsigned long long)memory_reads, (unsigned long long)hits,
            (unsigned long long)misses);
  if (cycles < 1000) {
    Log::error("perf_mixed_rw: a stream finished %llu cycles into the window, too short to measure",
               (unsigned long long)cycles);
    return;
  }
  double read_rate = double(read_end - read_start) / double(cycles);
  double write_rate = double(write_end - write_start) / double(cycles);
  figure("mixed read bandwidth", read_rate, "bytes/cycle");
  figure("mixed write bandwidth", write_rate, "bytes/cycle");
  figure("mixed total bandwidth", read_rate + write_rate, "bytes/cycle");
}
