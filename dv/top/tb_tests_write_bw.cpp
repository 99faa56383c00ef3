#include <algorithm>
#include <cstdio>
#include <set>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint64_t kBurstBytes = 2048;              // 64 beats of 32 bytes
constexpr uint64_t kRegionBytes = 512 * 1024;       // one line for every set of every slice
constexpr uint64_t kWriteBase = 0x3C0000000ULL;
constexpr uint8_t kStreamPart = 1;
constexpr uint32_t kStreamWays = 0x0001;
constexpr uint32_t kRegTrimStatus = 0x048;

// A figure with no target in the requirements, printed for comparison only
void figure(const char *name, double value, const char *unit) {
  Log::info("MEASURE %-36s %8.1f %-14s no target", name, value, unit);
}

struct WritePhase {
  const char *name;
  int region;          // region written, each line once
  int w_period;        // memory lowers w_ready for w_low cycles of every w_period
  int w_low;
  bool victims_dirty;  // every line evicts a dirty line of the region before
  bool hits;           // the region is resident and every line hits
  const char *w_pattern;
};

uint64_t region_base(int region) { return kWriteBase + uint64_t(region) * kRegionBytes; }

// One region written by all ports in 64-beat full-line allocating bursts.
// The rates are taken over a window that starts once the stream runs and
// ends when the first port runs out of bursts, so every port is busy in it.
void write_phase(Env &env, const WritePhase &phase) {
  env.mem->cfg.w_period = phase.w_period;
  env.mem->cfg.w_low = phase.w_low;
  const uint64_t start = env.now();
  const uint64_t lines = kRegionBytes / kLineBytes;
  const uint64_t victim_first = line_of(region_base(phase.region - 1));

  // MEMORY CHECKS
  // Every line written before the phase has its B, so a write-back must
  // carry exactly what the model settled for it.
  uint64_t memory_reads = 0, memory_writes = 0, bad_bytes = 0, foreign = 0;
  std::set<uint64_t> written_back;
  env.mem->on_read = [&](int, uint64_t, uint64_t) { memory_reads++; };
  env.mem->on_write_data = [&](int port, uint32_t id, uint64_t addr, const std::vector<BusData> &data,
                               const std::vector<uint32_t> &strb, uint64_t now) {
    memory_writes++;
    uint64_t line = line_of(addr);
    bool write_back = (id >> 6) & 1;
    bool victim = phase.victims_dirty && line >= victim_first && line < victim_first + lines;
    if (!write_back || !victim) {
      if (foreign++ < 4)
        Log::error("%s: memory port %d %s of line 0x%llx, expected only write-backs of the region before", phase.name,
                   port, write_back ? "write-back" : "write-through", (unsigned long long)line);
    } else if (!written_back.insert(line).second) {
      Log::error("%s: line 0x%llx written back twice", phase.name, (unsigned long long)line);
    }
    for (size_t n = 0; n < data.size() && n < strb.size(); n++) {
      for (int lane = 0; lane < kBusBytes; lane++) {
        if (!((strb[n] >> lane) & 1)) continue;
        uint64_t byte = line * kLineBytes + n * kBusBytes + uint64_t(lane);
        if (env.model.read_legal(byte, data[n][lane], start, now)) continue;
        if (bad_bytes++ < 4)
          Log::error("%s: memory write of byte 0x%llx holds %02x, legal {%s}", phase.name, (unsigned long long)byte,
                     data[n][lane], env.model.legal_values(byte, start, now).c_str());
      }
    }
  };

  // STREAM
  std::vector<TxnPtr> writes;
  for (uint64_t b = 0; b < kRegionBytes / kBurstBytes; b++) {
    auto write = make_write(env.rng, region_base(phase.region) + b * kBurstBytes, 63, 5, kIncr, uint32_t(b & 15));
    write->cache = 0xF;
    write->user = kStreamPart;
    push(env, int(b % uint64_t(env.num_ports)), write);
    writes.push_back(write);
  }

  // MEASUREMENT WINDOW
  auto ingress_beats = [&] {
    uint64_t beats = 0;
    for (auto *agent : env.agents) beats += agent->write_beats;
    return beats;
  };
  auto memory_beats = [&] {
    uint64_t beats = 0;
    for (int k = 0; k < env.num_mem_ports; k++) beats += env.mem->write_beats(k);
    return beats;
  };
  auto open_cycles = [&] {
    uint64_t cycles = 0;
    for (int k = 0; k < env.num_mem_ports; k++) cycles += env.mem->w_open_cycles(k);
    return cycles;
  };
  std::vector<uint64_t> port_beats, port_open;
  auto port_counts = [&] {
    for (int k = 0; k < env.num_mem_ports; k++) {
      port_beats.push_back(env.mem->write_beats(k));
      port_open.push_back(env.mem->w_open_cycles(k));
    }
  };
  auto any_idle = [&] {
    return std::any_of(env.agents.begin(), env.agents.end(), [](const Agent *agent) { return agent->idle(); });
  };
  env.run(1000);
  uint64_t window_start = env.now();
  uint64_t ingress_before = ingress_beats(), memory_before = memory_beats(), open_before = open_cycles();
  port_counts();
  env.run_until(any_idle, 2000000, phase.name);
  port_counts();
  uint64_t cycles = env.now() - window_start;
  uint64_t ingress = ingress_beats() - ingress_before;
  uint64_t memory = memory_beats() - memory_before;
  uint64_t open = open_cycles() - open_before;

  env.drain(2000000);
  env.mem->on_read = nullptr;
  env.mem->on_write_data = nullptr;
  env.mem->cfg.w_period = 0;
  env.mem->cfg.w_low = 0;

  // RESULTS
  for (auto &write : writes) check_resp(*write, kOkay, phase.name);
  if (memory_reads)
    Log::error("%s: %llu memory reads, expected none for full-line stashes and hits", phase.name,
               (unsigned long long)memory_reads);
  uint64_t expected_writes = phase.victims_dirty ? lines : 0;
  if (memory_writes != expected_writes || written_back.size() != expected_writes)
    Log::error("%s: %llu memory writes of %zu victims, expected %llu", phase.name, (unsigned long long)memory_writes,
               written_back.size(), (unsigned long long)expected_writes);
  Log::info("%s: window of %llu cycles, %llu ingress and %llu memory W beats, w_ready high in %llu port cycles, "
            "phase of %llu cycles",
            phase.name, (unsigned long long)cycles, (unsigned long long)ingress, (unsigned long long)memory,
            (unsigned long long)open, (unsigned long long)(env.now() - start));
  if (cycles < 500) {
    Log::error("%s: the first port finished %llu cycles into the window, too short to measure", phase.name,
               (unsigned long long)cycles);
    return;
  }

  std::string label = std::string(phase.name) + ", ";
  figure((label + "ingress").c_str(), double(ingress * kBusBytes) / double(cycles), "bytes/cycle");
  figure((label + "memory").c_str(), double(memory * kBusBytes) / double(cycles), "bytes/cycle");
  if (!phase.victims_dirty) return;

  // Each memory port on its own must meet the share, so the worst one is
  // measured
  double worst = 100.0;
  std::string shares;
  const size_t ports = size_t(env.num_mem_ports);
  for (size_t k = 0; k < ports; k++) {
    uint64_t beats = port_beats[ports + k] - port_beats[k];
    uint64_t open_port = port_open[ports + k] - port_open[k];
    double share = open_port ? 100.0 * double(beats) / double(open_port) : 0.0;
    worst = std::min(worst, share);
    char text[48];
    std::snprintf(text, sizeof text, " %zu: %.1f%%", k, share);
    shares += text;
  }
  Log::info("%s: W beats per W-ready cycle by memory port%s", phase.name, shares.c_str());
  measure((std::string("write-back W share, ") + phase.w_pattern).c_str(), worst, "percent", ">=", 85.0);
}

}  // namespace

// WRITE BANDWIDTH
// Partition 1 allocates in way 0 only, so a 512 KB region fills that way of
// every set of every slice. Each region after the first evicts the one
// before it line by line, and every victim is dirty. Memory takes W every
// cycle, then lowers w_ready every other cycle, then for 512 cycles of every
// 1,024. Last, the final region is written again and every write hits. Each
// dirty-victim phase measures the worst memory port's share of W-ready
// cycles that carry a beat against the write-back rate. The other figures
// have no target. The test also fails on a wrong response, a memory read, a
// memory write that is not one write-back of a victim with its model data,
// or a hang.
TOP_TEST(perf_write_bw) {
  // The mask write starts a trim walk, which must not meet the first stashes
  env.apb_write(kRegPartWays + 8 * kStreamPart, kStreamWays);
  env.run_until([&] { return (env.apb_read(kRegTrimStatus) & 1) == 0; }, 40000, "the trim walk of the mask write");

  const WritePhase phases[] = {
      {"stash warm-up", 0, 0, 0, false, false, ""},
      {"dirty victims, W every cycle", 1, 0, 0, true, false, "W every cycle"},
      {"dirty victims, W every other cycle", 2, 2, 1, true, false, "W every other"},
      {"dirty victims, W off 512 of 1024", 3, 1024, 512, true, false, "W off 512/1024"},
      {"full-line write hits", 3, 0, 0, false, true, ""},
  };
  for (auto &phase : phases) write_phase(env, phase);
}

// PORT-TO-SLICE RATE
// In plain hash mode a 512-byte stride keeps every line in one slice. One
// port reads 256 resident lines of slice s in single-line bursts over all
// IDs, so that only the credits of that port and slice limit it. The read
// rate must not pass the specification's limit for one pair.
TOP_TEST(perf_port_slice_rate) {
  env.apb_write(kRegCtrl, 1);
  env.hash_plain = true;
  env.apb_write(kRegPfCtrl, 0);
  const int port = 1 % env.num_ports;
  const int slice = 5;
  const uint64_t base = 0x3F9000000ULL + uint64_t(slice) * kLineBytes;
  const int lines = 256;

  for (int n = 0; n < lines; n++) {
    auto write = make_full_line_write(env.rng, line_of(base + uint64_t(n) * 512), uint32_t(n & 15));
    write->cache = 0xF;
    push(env, n % env.num_ports, write);
  }
  env.drain();

  uint64_t bytes_before = env.agents[size_t(port)]->read_bytes;
  uint64_t memory_reads = env.mem->read_bursts();
  std::vector<TxnPtr> reads;
  for (int round = 0; round < 4; round++) {
    for (int n = 0; n < lines; n++) {
      auto read = make_read(base + uint64_t(n) * 512, 1, 5, kIncr, uint32_t(n & 15));
      push(env, port, read);
      reads.push_back(read);
    }
  }
  wait_all(env, reads, 400000, "reads of one slice from one port");
  uint64_t first = reads.front()->t_addr, last = reads.back()->t_done;
  double rate = double(env.agents[size_t(port)]->read_bytes - bytes_before) / double(last - first + 1);
  if (env.mem->read_bursts() != memory_reads)
    Log::error("perf_port_slice_rate: %llu memory reads, the lines should be resident",
               (unsigned long long)(env.mem->read_bursts() - memory_reads));
  Log::info("perf_port_slice_rate: %zu reads of slice %d from port %d in %llu cycles", reads.size(), slice, port,
            (unsigned long long)(last - first + 1));
  measure("read rate of one port and one slice", rate, "bytes/cycle", "<=", 12.8);
}
