#include <algorithm>
#include <map>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

std::map<std::string, Test> &registry() {
  static std::map<std::string, Test> tests;
  return tests;
}

}  // namespace

TestRegistration::TestRegistration(const char *name, Test test) { registry()[name] = test; }

uint64_t line_addr(int slice, uint32_t set, uint32_t tag) {
  uint64_t addr = (uint64_t(tag) << 19) | (uint64_t(set) << 9);
  int fold = slice_of(addr, false);
  return addr | (uint64_t(fold ^ slice) << 6);
}

void push(Env &env, int port, const TxnPtr &txn) { env.agents[port]->push(txn); }

void random_traffic(Env &env, int count, uint64_t base, uint64_t span, int max_beats) {
  for (int i = 0; i < count; i++) {
    int port = int(env.rng.below(env.num_ports));
    auto txn = random_burst(env.rng, env.rng.pct(45), base, span, max_beats);
    txn->w_delay = env.rng.pct(20) ? int(env.rng.below(12)) : 0;
    txn->w_gap = env.rng.pct(20) ? 30 : 0;
    txn->delay = env.rng.pct(10) ? int(env.rng.below(20)) : 0;
    push(env, port, txn);
  }
}

std::vector<int> shuffled_ports(Env &env) {
  std::vector<int> ports;
  for (int port = 0; port < env.num_ports; port++) ports.push_back(port);
  std::shuffle(ports.begin(), ports.end(), env.rng.gen);
  return ports;
}

uint8_t pick_partition(Env &env, const std::vector<int> &taken) {
  while (true) {
    int part = 1 + int(env.rng.below(15));
    if (std::find(taken.begin(), taken.end(), part) == taken.end()) return uint8_t(part);
  }
}

uint64_t pick_region(Env &env, int window) {
  return (uint64_t(window) << 28) + env.rng.below(128) * 0x100000 + env.rng.below(0x4000) * kLineBytes;
}

uint32_t pick_shrunk_mask(Env &env) {
  while (true) {
    uint32_t mask = uint32_t(env.rng.below(0x10000));
    if (mask != 0 && mask != 0xFFFF) return mask;
  }
}

void check_resp(const Txn &txn, int expected, const char *what) {
  if (txn.write) {
    if (txn.bresp != expected)
      Log::error("%s: %s got B %s, expected %s", what, txn.str().c_str(), resp_name(txn.bresp), resp_name(expected));
    return;
  }
  if (txn.rresp.empty()) Log::error("%s: %s returned no R beat", what, txn.str().c_str());
  for (size_t n = 0; n < txn.rresp.size(); n++) {
    if (txn.rresp[n] != expected) {
      Log::error("%s: %s beat %zu got %s, expected %s", what, txn.str().c_str(), n + 1, resp_name(txn.rresp[n]),
                 resp_name(expected));
      return;
    }
  }
}

bool wait_all(Env &env, const std::vector<TxnPtr> &txns, uint64_t limit, const char *what) {
  return env.run_until(
      [&] { return std::all_of(txns.begin(), txns.end(), [](const TxnPtr &t) { return t->t_done != kNever; }); },
      limit, what);
}

void measure(const char *name, double value, const char *unit, const char *relation, double target) {
  bool met = std::string(relation) == "<=" ? value <= target : value >= target;
  Log::info("MEASURE %-28s %8.1f %-14s target %s %g  %s", name, value, unit, relation, target,
            met ? "met" : "MISSED");
}

const std::map<std::string, Test> &top_tests() { return registry(); }

// BASIC
TOP_TEST(smoke) {
  for (int p = 0; p < env.num_ports; p++) {
    uint64_t addr = 0x10000 + p * 0x1000 + kLineBytes * env.rng.below(60);
    int len = int(env.rng.below(4));
    auto write = make_write(env.rng, addr, len, 5, kIncr, uint32_t(env.rng.below(16)));
    auto read = make_read(addr, len, 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, p, write);
    read->after = write->seq;
    push(env, p, read);
  }
  env.drain();
}

// One miss of each kind, alone: allocating and non-allocating read, full and
// partial write without allocation
TOP_TEST(single_miss) {
  struct Case {
    const char *name;
    bool write;
    int cache;
    int len, size;
  } cases[] = {{"allocating read", false, 0x6, 1, 5},
               {"non-allocating read", false, 0x2, 1, 5},
               {"write-through, full line", true, 0x2, 1, 5},
               {"write-through, partial", true, 0xA, 0, 2},
               {"stash", true, 0xA, 1, 5}};
  uint64_t addr = 0x1000000 + 0x100000 * env.rng.below(16) + kLineBytes * env.rng.below(64);
  for (auto &item : cases) {
    auto txn = item.write ? make_write(env.rng, addr, item.len, item.size, kIncr, uint32_t(env.rng.below(16)))
                          : make_read(addr, item.len, item.size, kIncr, uint32_t(env.rng.below(16)));
    txn->cache = uint8_t(item.cache);
    push(env, int(env.rng.below(env.num_ports)), txn);
    bool done = env.run_until([&] { return txn->t_done != kNever; }, 3000, item.name);
    Log::info("single_miss: %s %s", item.name, done ? "completed" : "did not complete");
    if (done) {
      env.drain();
      auto check = make_read(addr, 1, 5, kIncr, 2);
      check->cache = 0x2;
      push(env, int(env.rng.below(env.num_ports)), check);
      done = env.run_until([&] { return check->t_done != kNever; }, 3000, "read back");
    }

    // A hang is reported and the next case starts from reset
    if (!done) {
      env.reset(8);
      env.wait_init();
    }
    addr += 0x10000;
  }
}

// Every burst form, written then read back; also covers WRAP from mid-line
TOP_TEST(bursts) {
  uint64_t cursor = 0x200000;
  int port = 0;
  auto pair = [&](uint64_t addr, int len, int size, Burst burst) {
    std::string why;
    if (!burst_legal(addr, len, size, burst, &why)) return;
    auto write = make_write(env.rng, addr, len, size, burst, uint32_t(env.rng.below(16)),
                            env.rng.pct(60) ? 100 : 70);
    write->cache = uint8_t(env.rng.below(16));
    auto read = make_read(addr, len, size, burst, uint32_t(env.rng.below(16)));
    read->cache = uint8_t(env.rng.below(16));
    push(env, port, write);
    read->after = write->seq;
    push(env, port, read);
    port = (port + 1) % env.num_ports;
  };

  for (int size = 0; size <= 5; size++) {
    int bytes = 1 << size;
    for (int len : {0, 1, 2, 3, 4, 7, 8, 15, 16, 31, 63, 127, 255}) {
      if (uint64_t(len + 1) * bytes > 4096) continue;
      pair(cursor, len, size, kIncr);
      pair(cursor + 4096 + env.rng.below(64), len, size, kIncr);
      cursor += 8192;
    }
    for (int len : {1, 3, 7, 15}) {
      uint64_t window = uint64_t(len + 1) * bytes;
      for (uint64_t offset = 0; offset < window; offset += bytes) {
        pair(cursor + 64 * env.rng.below(4) + offset, len, size, kWrap);
        cursor += 256;
      }
      cursor += 4096;
    }
    for (int len = 0; len < 16; len += (len < 4 ? 1 : 5)) {
      pair(cursor + env.rng.below(64), len, size, kFixed);
      cursor += 256;
    }
  }
  env.drain();

  // The same forms at random, overlapping each other
  random_traffic(env, 600, 0x400000, 0x4000);
  env.drain();
}

TOP_TEST(wrap_midline) {
  // WRAP bursts that start inside a line and wrap back into it give two
  // pieces of that line
  for (int size = 0; size <= 5; size++) {
    for (int len : {1, 3, 7, 15}) {
      uint64_t window = uint64_t(len + 1) << size;
      for (uint64_t offset = 0; offset < window; offset += (1u << size)) {
        uint64_t addr = 0x800000 + (window > 64 ? 0 : 64 * env.rng.below(8)) + offset;
        int port = int(env.rng.below(env.num_ports));
        auto write = make_write(env.rng, addr, len, size, kWrap, 3);
        auto read = make_read(addr, len, size, kWrap, 5);
        push(env, port, write);
        read->after = write->seq;
        push(env, port, read);
      }
    }
    env.drain();
  }
}

// CONCURRENCY
TOP_TEST(collide) {
  // A handful of lines written and read by every port at once
  for (int round = 0; round < 6; round++) {
    uint64_t base = 0xC00000 + round * 0x40000 + kLineBytes * env.rng.below(0x800);
    for (int i = 0; i < 400; i++) {
      int port = int(env.rng.below(env.num_ports));
      auto txn = random_burst(env.rng, env.rng.pct(50), base, 4 * kLineBytes, 4);
      push(env, port, txn);
    }
    env.drain();
  }
}

TOP_TEST(rw_same_line) {
  uint64_t line = 0x1234500 / kLineBytes + env.rng.below(0x10000);
  const int port = int(env.rng.below(env.num_ports));
  for (int i = 0; i < 300; i++) {
    auto write = random_burst(env.rng, true, line * kLineBytes, kLineBytes, 2);
    auto read = random_burst(env.rng, false, line * kLineBytes, kLineBytes, 2);
    push(env, port, write);
    push(env, port, read);
    if (env.rng.pct(10)) env.run(env.rng.below(200));
  }
  env.drain();
}

// R1: a read of a victim right after its eviction, served from the write-back buffer
TOP_TEST(victim_read) {
  const int first_slice = int(env.rng.below(8));
  const uint32_t first_set = 0x100 + 0x10 * uint32_t(env.rng.below(48));
  for (int gap = 0; gap < 12; gap++) {
    int slice = (first_slice + gap) % 8;
    uint32_t set = first_set + uint32_t(gap);
    const int writer = int(env.rng.below(env.num_ports)), evicter = int(env.rng.below(env.num_ports));
    std::vector<uint64_t> lines;
    for (uint32_t tag = 1; tag <= 17; tag++) lines.push_back(line_addr(slice, set, tag + gap * 32) / kLineBytes);

    // Sixteen dirty lines fill the set, the seventeenth evicts one of them
    TxnPtr last;
    for (int i = 0; i < 16; i++) {
      last = make_full_line_write(env.rng, lines[i], 1);
      push(env, writer, last);
    }
    env.drain();
    auto evict = make_full_line_write(env.rng, lines[16], 2);
    push(env, evicter, evict);
    for (int i = 0; i < 16; i++) {
      auto read = make_read(lines[i] * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16)));
      read->delay = gap;
      push(env, (evicter + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports, read);
    }
    env.drain();
  }
}

// R2: two ports stream buffers that meet in one set of one slice
TOP_TEST(same_set) {
  env.apb_write(kRegPartWays + 8 * 1, 0x00FF);
  env.apb_write(kRegPartWays + 8 * 2, 0xFF0F);
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 40; i++) {
      for (int port = 0; port < 2; port++) {
        uint64_t addr = line_addr(slice, set, uint32_t(port * 1000 + round * 100 + i));
        auto txn = env.rng.pct(50) ? make_full_line_write(env.rng, addr / kLineBytes, uint32_t(i & 15))
                                   : make_read(addr, 1, 5, kIncr, uint32_t(i & 15));
        txn->user = uint8_t(port + 1);
        txn->cache = 0xF;
        push(env, port, txn);
      }
    }
    env.drain();
  }
}

// Same-ID reads spread over slices while one slice has every MSHR busy
TOP_TEST(mshr_full_same_id) {
  const int full = int(env.rng.below(8)), port = int(env.rng.below(env.num_ports));
  const uint32_t id = uint32_t(env.rng.below(16)), first_set = uint32_t(env.rng.below(8)) * 128;
  for (int i = 0; i < 120; i++) {
    auto read = make_read(line_addr(full, first_set + uint32_t(i), 7), 1, 5, kIncr, (id + 1 + uint32_t(i % 15)) % 16);
    push(env, (port + 1 + i % 3) % env.num_ports, read);
  }
  env.run(30);
  for (int i = 0; i < 24; i++) {
    auto read = make_read(line_addr((full + i) % 8, 0x300 + uint32_t(i), 9), int(env.rng.below(2)), 5, kIncr, id);
    push(env, port, read);
  }
  push(env, port, make_read(0x7000000 + 0x800 * env.rng.below(64), 63, 5, kIncr, id));
  env.drain();
}

// ERRORS
// A partial write merged into a pending fill that returns SLVERR
TOP_TEST(fill_error_merge) {
  const uint64_t base = 0x9000000 + 0x10000 * env.rng.below(16);
  for (int gap = 0; gap < 10; gap++) {
    uint64_t addr = base + gap * 0x1000 + kLineBytes * env.rng.below(64);
    int reader = int(env.rng.below(env.num_ports));
    env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, true, false});
    auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x6;
    push(env, reader, read);
    auto write = make_write(env.rng, addr + 8 * gap, 0, 3, kIncr, uint32_t(env.rng.below(16)));
    write->delay = 2 + gap;
    write->cache = 0x2;
    push(env, (reader + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports, write);
    env.drain();
    check_resp(*read, kSlverr, "fill_error_merge read");
    check_resp(*write, kOkay, "fill_error_merge write");
    env.mem->regions.clear();

    push(env, int(env.rng.below(env.num_ports)), make_read(addr, 1, 5, kIncr, 3));
    env.drain();
  }
}

TOP_TEST(memory_errors) {
  // Write-through errors by address
  for (int i = 0; i < 8; i++) {
    uint64_t addr = 0xA000000 + i * 0x1000 + kLineBytes * env.rng.below(64);
    env.mem->regions.push_back({addr, addr + kLineBytes, i & 1 ? kDecerr : kSlverr, false, true});
    auto write = make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
    write->cache = 0x2;
    push(env, int(env.rng.below(env.num_ports)), write);
    env.drain();
    check_resp(*write, i & 1 ? kDecerr : kSlverr, "write-through error");
  }
  env.mem->regions.clear();

  // Fill errors by address
  for (int i = 0; i < 8; i++) {
    uint64_t addr = 0xA100000 + i * 0x1000 + kLineBytes * env.rng.below(64);
    env.mem->regions.push_back({addr, addr + kLineBytes, i & 1 ? kDecerr : kSlverr, true, false});
    auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    check_resp(*read, i & 1 ? kDecerr : kSlverr, "fill error");
  }
  env.mem->regions.clear();

  // Random errors on fills, write-throughs and write-backs
  env.mem->cfg.read_err_per_10k = 200;
  env.mem->cfg.write_err_per_10k = 200;
  random_traffic(env, 1500, 0xB000000, 0x100000);
  env.drain();
  env.mem->cfg.rate_err = kDecerr;
  random_traffic(env, 500, 0xB000000, 0x100000);
  env.drain();
  env.mem->cfg.read_err_per_10k = 0;
  env.mem->cfg.write_err_per_10k = 0;
}

// R4: a 4-byte write miss under read misses that keep its memory port busy.
// Its B is due within WR_AGE.CYCLES at the memory port, one read latency for
// an MSHR to free, one write latency and 200 cycles of ingress, crossbar and
// pipeline. The run is repeated with a short age to show that the register acts.
TOP_TEST(write_starvation) {
  uint64_t latency = uint64_t(env.mem->cfg.latency + env.mem->cfg.latency_jitter);
  const int memory_port = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const std::vector<int> ports = shuffled_ports(env);
  uint64_t next_line = pick_region(env, 1) / kLineBytes;
  for (uint32_t age : {env.apb_read(kRegWrAge) & 0xFFF, 64u}) {
    env.apb_write(kRegWrAge, age);
    std::vector<TxnPtr> reads;
    while (reads.size() < 1500) {
      uint64_t line = next_line++;
      if (slice_of(line * kLineBytes, false) / 2 != memory_port) continue;
      auto read = make_read(line * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16)));
      read->cache = 0x2;
      push(env, ports[reads.size() % 3], read);
      reads.push_back(read);
    }
    env.run(500 + env.rng.below(200));

    const int slice = 2 * memory_port + int(env.rng.below(2));
    uint64_t target = line_addr(slice, uint32_t(env.rng.below(1024)), 0x2000 + uint32_t(env.rng.below(0x10000)));
    uint64_t memory_write = kNever;
    env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t now) {
      if (line_of(addr) == line_of(target) && memory_write == kNever) memory_write = now;
    };
    auto write = make_write(env.rng, target + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
    write->cache = 0x2;
    push(env, ports[3], write);
    env.run_until([&] { return write->t_addr != kNever; }, 2000, "AW of the write under read load");
    size_t pending = size_t(std::count_if(reads.begin(), reads.end(), [](auto &read) { return read->t_done == kNever; }));
    env.run_until([&] { return write->t_done != kNever; }, 40000, "B of the write under read load");
    size_t after = size_t(std::count_if(reads.begin(), reads.end(), [](auto &read) { return read->t_done == kNever; }));
    env.drain();
    env.mem->on_write = nullptr;

    uint64_t bound = age + 2 * latency + 200;
    uint64_t waited = write->t_done - write->t_addr;
    Log::info("write_starvation: WR_AGE %u, AW at %llu with %zu reads pending, memory write at %llu, B at %llu "
              "with %zu reads pending, %llu cycles, bound %llu",
              age, (unsigned long long)write->t_addr, pending, (unsigned long long)memory_write,
              (unsigned long long)write->t_done, after, (unsigned long long)waited, (unsigned long long)bound);
    if (pending < reads.size() / 2) Log::error("testbench: only %zu reads pending at the write's AW", pending);
    if (waited > bound)
      Log::error("write at 0x%llx with WR_AGE %u waited %llu cycles for its B, bound %llu (memory write %llu cycles "
                 "after AW)",
                 (unsigned long long)target, age, (unsigned long long)waited, (unsigned long long)bound,
                 (unsigned long long)(memory_write == kNever ? 0 : memory_write - write->t_addr));
  }
}

// BACKPRESSURE AND RESET
TOP_TEST(backpressure) {
  for (auto *agent : env.agents) {
    agent->cfg.r_stall = 70;
    agent->cfg.b_stall = 70;
  }
  env.mem->cfg.ar_stall = env.mem->cfg.aw_stall = env.mem->cfg.w_stall = 50;
  env.mem->cfg.r_gap = env.mem->cfg.b_gap = 50;
  env.mem->cfg.interleave = true;
  env.mem->cfg.latency_jitter = 100;
  random_traffic(env, 1200, 0xD000000, 0x40000);
  env.drain();

  // One port stalls R completely while the others go on
  const int stalled = int(env.rng.below(env.num_ports));
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 0;
  env.agents[size_t(stalled)]->cfg.r_stall = 100;
  for (int i = 0; i < 8; i++)
    push(env, stalled, make_read(0xD100000 + i * 0x1000 + 0x200 * env.rng.below(8), 15, 5, kIncr,
                                 uint32_t(env.rng.below(16))));
  env.run(400);
  std::vector<TxnPtr> others;
  for (int i = 0; i < 40; i++) {
    auto read = make_read(0xD200000 + i * 0x800 + kLineBytes * env.rng.below(28), int(env.rng.below(4)), 5, kIncr,
                          uint32_t(env.rng.below(16)));
    others.push_back(read);
    push(env, (stalled + 1 + i % (env.num_ports - 1)) % env.num_ports, read);
  }
  env.run_until([&] { return std::all_of(others.begin(), others.end(), [](auto &t) { return t->t_done != kNever; }); },
                20000, "other ports while one port stalls R");
  env.agents[size_t(stalled)]->cfg.r_stall = 0;
  env.drain();
}

TOP_TEST(reset_mid_traffic) {
  for (int round = 0; round < 3; round++) {
    random_traffic(env, 400, 0xE000000, 0x20000);
    env.run(300 + env.rng.below(1500));
    env.reset(3 + int(env.rng.below(10)));
    env.wait_init();
  }
  random_traffic(env, 400, 0xE000000, 0x20000);
  env.drain();
}

TOP_TEST(first_cycle) {
  for (int round = 0; round < 2; round++) {
    env.reset(5);
    uint64_t offset = round * 64 + 128 * env.rng.below(16);
    int reader = int(env.rng.below(env.num_ports));
    auto read = make_read(0xF000000 + offset, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    auto write = make_write(env.rng, 0xF001000 + offset, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, reader, read);
    push(env, (reader + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports, write);
    env.run_until([&] { return env.first_accept != kNever; }, env.init_limit + 100, "first address handshake");
    uint64_t after = env.first_accept - env.reset_release();
    Log::info("first_cycle: first address accepted %llu cycles after reset release, limit %llu",
              (unsigned long long)after, (unsigned long long)env.init_limit);
    if (after > env.init_limit) Log::error("first access accepted after the initialisation limit");
    uint32_t status = env.apb_read(kRegStatus);
    if (!(status & 1)) Log::error("STATUS.INIT_DONE clear after the first accepted access");
    env.drain();
    push(env, int(env.rng.below(env.num_ports)), make_read(0xF001000 + offset, 1, 5, kIncr, 3));
    env.drain();
  }
}

// Exclusive pairs with plain writes racing from other ports
TOP_TEST(exclusive) {
  const uint64_t base = 0x3000000 + 0x1000 * env.rng.below(256);
  const uint32_t first_id = uint32_t(env.rng.below(16));
  for (int i = 0; i < 60; i++) {
    uint64_t addr = base + (i % 6) * kLineBytes + 8 * (i % 4);
    int port = int(env.rng.below(env.num_ports));
    uint32_t id = (first_id + uint32_t(i % 4)) % 16;
    auto read = make_read(addr, 0, 3, kIncr, id);
    read->lock = true;
    auto write = make_write(env.rng, addr, 0, 3, kIncr, id);
    write->lock = true;
    write->after = read->seq = env.next_seq();
    push(env, port, read);
    push(env, port, write);
    if (env.rng.pct(50)) push(env, (port + 1) % env.num_ports, make_write(env.rng, addr, 0, 3, kIncr, 7));
    if (i % 10 == 9) env.drain();
  }
  env.drain();
}

// MIXED WORKLOADS
TOP_TEST(workloads) {
  Workload kinds[] = {Workload::kFriendly, Workload::kFitting, Workload::kThrashing, Workload::kStreaming};
  std::vector<Traffic> sources;
  for (int p = 0; p < env.num_ports; p++) {
    TrafficCfg cfg;
    cfg.kind = kinds[p % 4];
    cfg.base = 0x40000000ULL + uint64_t(p) * 0x10000000ULL;
    cfg.span = cfg.kind == Workload::kFriendly ? 0x10000 : (cfg.kind == Workload::kFitting ? 0x80000 : 0x2000000);
    cfg.part = uint8_t(p * 3);
    cfg.read_alloc = cfg.kind != Workload::kStreaming;
    cfg.write_alloc = p != 2;
    cfg.beats = cfg.kind == Workload::kFriendly ? 4 : 16;
    sources.emplace_back(cfg, mix64(env.rng.u64()));
  }
  env.apb_write(kRegPartWays + 8 * 9, 0x000F);
  for (int i = 0; i < 300; i++)
    for (int p = 0; p < env.num_ports; p++) push(env, p, sources[p].next());
  env.drain();
}

TOP_TEST(random) {
  env.mem->cfg.interleave = true;
  env.mem->cfg.latency_jitter = 40;
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 20;
  random_traffic(env, 1500, 0x5000000, 0x8000);
  random_traffic(env, 1000, 0x6000000, 0x400000, 256);
  env.drain();
}

// REGISTERS
TOP_TEST(registers) {
  struct Expect {
    uint32_t addr, value;
  } reset_values[] = {
      {kRegId, 0x4D584C43}, {0x004, 0x0100},     {0x008, 0x10080404}, {0x00C, 0x40100400}, {0x010, 0x08301030},
      {0x014, 0x10204010},  {0x018, 0x00280210}, {0x020, 0},          {0x024, 4},          {0x028, 1 | 112 << 8},
      {0x02C, 47},          {0x030, 16 | 8 << 8}, {0x034, 512},       {0x038, 0},          {0x03C, 4096},
      {0x040, 0},           {0x084, 0},          {0x100, 0xFFFF},     {0x104, 16384},      {0x074, 16},
  };
  for (auto &expect : reset_values) {
    uint32_t value = env.apb_read(expect.addr);
    if (value != expect.value)
      Log::error("register 0x%03x reads 0x%08x, expected 0x%08x", expect.addr, value, expect.value);
  }
  if (!(env.apb_read(kRegStatus) & 1)) Log::error("STATUS.INIT_DONE clear after initialisation");

  // RW fields read back
  struct Rw {
    uint32_t addr, mask;
  } rw[] = {{0x024, 0xF}, {0x028, 0xFF01}, {0x02C, 0x3F}, {0x030, 0xFFFF}, {0x034, 0xFFF}, {0x038, 1}, {0x03C, 0xFFFFF},
            {0x138, 0xFFFF}, {0x13C, 0x37FFF}, {0x074, 0xFFFF}};
  for (auto &reg : rw) {
    uint32_t old = env.apb_read(reg.addr);
    uint32_t pattern = uint32_t(env.rng.u64());
    env.apb_write(reg.addr, pattern);
    uint32_t value = env.apb_read(reg.addr);
    if (value != (pattern & reg.mask))
      Log::error("register 0x%03x reads 0x%08x after writing 0x%08x, expected 0x%08x", reg.addr, value, pattern,
                 pattern & reg.mask);
    env.apb_write(reg.addr, old);
  }

  // Unmapped addresses
  for (uint32_t addr : {0x04Cu, 0x070u, 0x0A4u, 0x0E4u, 0x200u, 0xFFCu}) {
    auto result = env.apb(false, addr);
    if (!result.slverr || result.data) Log::error("unmapped read 0x%03x: pslverr %d data 0x%x", addr, result.slverr,
                                                  result.data);
    if (!env.apb(true, addr, 0xFFFFFFFF).slverr) Log::error("unmapped write 0x%03x without pslverr", addr);
  }
  if (env.top->irq_o) Log::error("irq_o high with every enable clear");
}

// ECC
TOP_TEST(ecc_single) {
  const uint64_t addr = 0x2000000 + kLineBytes * env.rng.below(0x4000);
  auto write = make_full_line_write(env.rng, addr / kLineBytes, 1);
  push(env, int(env.rng.below(env.num_ports)), write);
  env.drain();
  if (!flip_data_bits(env, addr, int(env.rng.below(2)), {int(env.rng.below(266))})) return;
  push(env, int(env.rng.below(env.num_ports)), make_read(addr, 1, 5, kIncr, 2));
  env.drain();
  if ((env.apb_read(kRegErrCount) & 0xFFFF) == 0) Log::error("ERR_COUNT[0] did not count the corrected error");
}

TOP_TEST(ecc_double_dirty) {
  const uint64_t addr = 0x2100000 + kLineBytes * env.rng.below(0x4000);
  const int first_bit = int(env.rng.below(256));
  push(env, int(env.rng.below(env.num_ports)), make_full_line_write(env.rng, addr / kLineBytes, 1));
  env.drain();
  if (!flip_data_bits(env, addr, 1, {first_bit, (first_bit + 1 + int(env.rng.below(255))) % 256})) return;
  env.ecc_lines.insert(addr / kLineBytes);
  auto read = make_read(addr, 1, 5, kIncr, 2);
  push(env, int(env.rng.below(env.num_ports)), read);
  env.drain();
  if (read->rresp.size() == 2 && (read->rresp[0] != kOkay || read->rresp[1] != kSlverr))
    Log::error("double error in half 1 of a dirty line: responses %s, %s, expected OKAY, SLVERR",
               resp_name(read->rresp[0]), resp_name(read->rresp[1]));
  if ((env.apb_read(kRegErrCount + 8) & 0xFFFF) == 0) Log::error("ERR_COUNT[2] did not count the error");
}

TOP_TEST(ecc_double_clean) {
  const uint64_t addr = 0x2200000 + kLineBytes * env.rng.below(0x4000);
  const int half = int(env.rng.below(2)), first_bit = int(env.rng.below(256));
  auto read = make_read(addr, 1, 5, kIncr, 1);
  push(env, int(env.rng.below(env.num_ports)), read);
  env.drain();
  if (!flip_data_bits(env, addr, half, {first_bit, (first_bit + 1 + int(env.rng.below(255))) % 256})) return;
  auto again = make_read(addr, 1, 5, kIncr, 2);
  push(env, int(env.rng.below(env.num_ports)), again);
  env.drain();
  check_resp(*again, kOkay, "double error on a clean line");
  if ((env.apb_read(kRegErrCount + 4) & 0xFFFF) == 0) Log::error("ERR_COUNT[1] did not count the error");
}

// MEASUREMENTS
TOP_TEST(perf_latency) {
  std::vector<uint64_t> addrs;
  for (int slice = 0; slice < 8; slice++) addrs.push_back(line_addr(slice, 0x20, 3));
  for (auto addr : addrs) push(env, 0, make_full_line_write(env.rng, addr / kLineBytes, 1));
  env.drain();
  uint64_t worst = 0, best = kNever;
  for (auto addr : addrs) {
    for (int port = 0; port < env.num_ports; port++) {
      env.run(50);
      auto read = make_read(addr + 32 * (port & 1), 0, 5, kIncr, 3);
      push(env, port, read);
      env.drain();
      uint64_t latency = read->t_first_r - read->t_addr;
      Log::info("perf_latency: slice %d port %d half %d, %llu cycles", slice_of(addr, false), port, port & 1,
                (unsigned long long)latency);
      worst = std::max(worst, latency);
      best = std::min(best, latency);
    }
  }
  measure("idle read hit latency, worst", double(worst), "cycles", "<=", 16);
  measure("idle read hit latency, best", double(best), "cycles", "<=", 16);
}

static void hit_bandwidth(Env &env, int ports, uint64_t bytes_per_port, const char *name, double target) {
  // Warm the set with allocating full-line writes, then read it back
  uint64_t bursts = bytes_per_port / 2048;
  for (int p = 0; p < ports; p++) {
    for (uint64_t b = 0; b < bursts; b++) {
      auto write = make_write(env.rng, 0x100000000ULL + p * bytes_per_port + b * 2048, 63, 5, kIncr,
                              uint32_t(b & 15));
      write->cache = 0xF;
      push(env, p, write);
    }
  }
  env.drain(4000000);
  env.run(100);

  uint64_t start = env.now();
  uint64_t bytes_before = 0;
  for (auto *agent : env.agents) bytes_before += agent->read_bytes;
  for (int p = 0; p < ports; p++) {
    for (uint64_t b = 0; b < bursts; b++) {
      auto read = make_read(0x100000000ULL + p * bytes_per_port + b * 2048, 63, 5, kIncr, uint32_t(b & 15));
      read->cache = 0xF;
      push(env, p, read);
    }
  }
  env.run_until([&] { return env.quiet(); }, 4000000, "hit bandwidth reads");
  uint64_t bytes = 0;
  for (auto *agent : env.agents) bytes += agent->read_bytes;
  bytes -= bytes_before;
  double rate = double(bytes) / double(env.now() - start);
  uint64_t memory_reads = env.mem->read_bursts();
  Log::info("%s: %llu bytes in %llu cycles, %llu memory reads in the whole test", name, (unsigned long long)bytes,
            (unsigned long long)(env.now() - start), (unsigned long long)memory_reads);
  measure(name, rate, "bytes/cycle", ">=", target);
}

TOP_TEST(perf_hit_bw) {
  uint64_t megabytes = env.top_plusarg("hit_mb", 4);
  hit_bandwidth(env, env.num_ports, (megabytes << 20) / env.num_ports, "hit bandwidth, four ports", 115);
}

TOP_TEST(perf_hit_bw_one) {
  uint64_t kilobytes = env.top_plusarg("hit_kb_one", 512);
  hit_bandwidth(env, 1, kilobytes << 10, "hit bandwidth, one port", 30);
}

// Partition counter c of partition p, low word first so that the high word
// is the one captured with it
static uint64_t read_counter(Env &env, int part, int counter) {
  uint32_t addr = 0x400 + 64 * uint32_t(part) + 8 * uint32_t(counter);
  uint64_t low = env.apb_read(addr);
  return low | uint64_t(env.apb_read(addr + 4)) << 32;
}

TOP_TEST(perf_miss_bw) {
  constexpr int kLinesPerBurst = 32;
  constexpr uint64_t kMemoryLatency = 160;
  uint64_t lines_per_port = env.top_plusarg("miss_lines", 4096);
  uint64_t distance = env.top_plusarg("pf_distance", 0);
  uint64_t threshold = env.top_plusarg("mshr_threshold", 0);
  if (distance) env.apb_write(0x028, 1 | uint32_t(distance) << 8);
  if (threshold) env.apb_write(0x02C, uint32_t(threshold));
  std::map<uint64_t, uint64_t> first_memory_read;
  env.mem->on_read = [&](int, uint64_t line, uint64_t now) { first_memory_read.emplace(line, now); };
  std::vector<std::vector<TxnPtr>> reads(env.num_ports);
  for (int p = 0; p < env.num_ports; p++) {
    uint64_t base = 0x200000000ULL + uint64_t(p) * 0x10000000ULL;
    for (uint64_t b = 0; b < lines_per_port / kLinesPerBurst; b++) {
      auto read = make_read(base + b * 2048, 63, 5, kIncr, uint32_t(b & 15));
      read->cache = 0x6;
      reads[p].push_back(read);
      push(env, p, read);
    }
  }
  uint64_t hits_before = read_counter(env, 0, 0);
  uint64_t misses_before = read_counter(env, 0, 1);
  uint64_t pf_hits_before = read_counter(env, 0, 4);

  // Busy fraction over the middle half of the run
  env.run(2000);
  env.mem->clear_stats();
  uint64_t window = lines_per_port;
  env.run(window);
  std::vector<double> busy;
  for (int k = 0; k < env.num_mem_ports; k++) busy.push_back(double(env.mem->busy_cycles(k)) / double(window));
  env.drain(4000000);
  env.mem->on_read = nullptr;
  uint64_t hits = read_counter(env, 0, 0) - hits_before;
  uint64_t misses = read_counter(env, 0, 1) - misses_before;
  uint64_t pf_hits = read_counter(env, 0, 4) - pf_hits_before;

  // A piece cannot be sent before its burst's AR handshake, nor before the
  // port has freed a reorder-buffer line for it, that is before the R beats
  // of all but RobLines - 1 older pieces have gone. The harness sees only a
  // burst's first and last R beat, so each piece's last beat is placed
  // evenly between them. A piece counts as a hit when its line came back
  // from memory before that earliest send.
  uint64_t demand = 0, covered = 0;
  uint64_t rob_lines = env.apb_read(0x014) >> 16 & 0xFF;
  for (int p = 0; p < env.num_ports; p++) {
    std::vector<uint64_t> freed;
    for (auto &read : reads[p]) {
      uint64_t span = read->t_done - read->t_first_r;
      for (int piece = 0; piece < kLinesPerBurst; piece++)
        freed.push_back(read->t_first_r + span * uint64_t(2 * piece + 2) / uint64_t(2 * kLinesPerBurst));
    }
    std::sort(freed.begin(), freed.end());
    for (size_t b = 0; b < reads[p].size(); b++) {
      for (int piece = 0; piece < kLinesPerBurst; piece++) {
        uint64_t index = b * kLinesPerBurst + uint64_t(piece);
        uint64_t earliest = reads[p][b]->t_addr;
        if (index >= rob_lines) earliest = std::max(earliest, freed[index - rob_lines] + 1);
        uint64_t line = line_of(reads[p][b]->addr) + uint64_t(piece);
        demand++;
        auto it = first_memory_read.find(line);
        if (it != first_memory_read.end() && it->second + kMemoryLatency < earliest) covered++;
      }
    }
  }

  for (int k = 0; k < env.num_mem_ports; k++) {
    char name[48];
    std::snprintf(name, sizeof name, "memory port %d busy", k);
    measure(name, 100.0 * busy[k], "percent", ">=", 85);
  }
  measure("prefetch coverage, harness", demand ? 100.0 * double(covered) / double(demand) : 0, "percent", ">=", 75);
  // Every line is fresh, so a demand hit can only be on a prefetched line.
  // PF_HIT also counts the pieces that merged into a pending prefetch.
  if (hits + misses == 0) {
    Log::error("prefetch coverage from the HIT and MISS counters: both read 0 after %llu demand lines",
               (unsigned long long)demand);
  } else {
    Log::info("counters of partition 0: HIT %llu, MISS %llu, PF_HIT %llu", (unsigned long long)hits,
              (unsigned long long)misses, (unsigned long long)pf_hits);
    measure("prefetch coverage, counters", 100.0 * double(hits) / double(hits + misses), "percent", ">=", 75);
  }
}

// End-of-test array checks, required to run
TOP_TEST(invariants) {
  random_traffic(env, 400, 0x6000000, 0x40000);
  env.drain();
}
