#include <algorithm>
#include <map>
#include <set>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegMshrThreshold = 0x02C;
constexpr uint32_t kCounterPrefetch = 3;

uint64_t read_counter(Env &env, int part, int kind) {
  uint32_t addr = kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind);
  uint64_t low = env.apb_read(addr);
  return low | uint64_t(env.apb_read(addr + 4) & 0xFFFF) << 32;
}

// Counts and the error log are exact once nothing has been in flight for 32 cycles
void settle(Env &env) {
  env.drain();
  env.run(48);
}

int worse(int a, int b) {
  auto rank = [](int resp) { return resp == kDecerr ? 3 : resp == kSlverr ? 2 : resp == kExokay ? 1 : 0; };
  return rank(a) >= rank(b) ? a : b;
}

// Line mask of the strobes of one line of a write of 32-byte beats
uint64_t line_strobes(const Txn &txn, uint64_t line) {
  uint64_t mask = 0;
  auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  for (size_t n = 0; n < beats.size(); n++) {
    if (line_of(beats[n].addr) != line) continue;
    uint64_t base = beats[n].addr & ~uint64_t(kBusBytes - 1);
    for (int lane = beats[n].lo; lane <= beats[n].hi; lane++)
      if ((txn.wstrb[n] >> lane) & 1) mask |= 1ULL << ((base + uint64_t(lane)) % kLineBytes);
  }
  return mask;
}

TxnPtr line_read(uint64_t addr, uint8_t cache, uint8_t part, uint32_t id) {
  auto read = make_read(addr, 1, 5, kIncr, id);
  read->cache = cache;
  read->user = part;
  return read;
}

TxnPtr line_write(Env &env, uint64_t addr, uint8_t cache, uint8_t part, uint32_t id) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->cache = cache;
  write->user = part;
  return write;
}

}  // namespace

// WRITE RESPONSE OF A BURST
// A four-line write burst without the allocate hint, so that every piece that
// misses is a write-through. Each piece is drawn from: a write-through that
// memory answers with OKAY, SLVERR or DECERR, a piece with no strobe set
// over a line whose memory write would fail, or a hit on a resident line
// whose memory write would fail. The B must be the worst response of the
// pieces sent, a piece with no strobe and a hit reach no memory, every other
// piece leaves in one write-through of exactly its strobes, and kind 7 counts
// every failed write-through.
TOP_TEST(bresp_worst_piece) {
  enum Kind { kThrough, kThroughSlverr, kThroughDecerr, kNoStrobe, kHit, kKinds };
  const char *kind_names[kKinds] = {"write-through", "write-through SLVERR", "write-through DECERR", "no strobe",
                                    "hit"};
  const uint64_t base = 0x3A0000000ULL + 0x1000000ULL * env.rng.below(16);
  for (int round = 0; round < 24; round++) {
    const int port = int(env.rng.below(env.num_ports));
    const uint32_t id = uint32_t(env.rng.below(16));
    const uint64_t first = base + uint64_t(round) * 0x10000 + kLineBytes * env.rng.below(61);
    Kind kinds[4];
    for (auto &kind : kinds) kind = Kind(env.rng.below(kKinds));
    if (round < 3) {
      // The three orders of DECERR and SLVERR in one burst come first
      kinds[0] = round == 1 ? kThroughDecerr : kThroughSlverr;
      kinds[1] = round == 1 ? kThroughSlverr : kThroughDecerr;
      kinds[2] = round == 2 ? kNoStrobe : kThrough;
      kinds[3] = kHit;
    }

    // Resident lines for the hits
    for (int k = 0; k < 4; k++)
      if (kinds[k] == kHit) push(env, (port + 1) % env.num_ports, line_write(env, first + 64 * k, 0xF, 0, 3));
    env.drain();

    auto write = make_write(env.rng, first, 7, 5, kIncr, id, env.rng.pct(50) ? 100 : 70);
    write->cache = 0x2;
    int expected = kOkay, failing = 0;
    for (int k = 0; k < 4; k++) {
      uint64_t line_base = first + 64 * uint64_t(k);
      if (kinds[k] == kNoStrobe) write->wstrb[2 * k] = write->wstrb[2 * k + 1] = 0;
      else if (!line_strobes(*write, line_of(line_base))) write->wstrb[2 * k] = 0xFFFFFFFFu;
      Resp resp = kinds[k] == kThroughDecerr || kinds[k] == kNoStrobe ? kDecerr : kSlverr;
      if (kinds[k] != kThrough) env.mem->regions.push_back({line_base, line_base + kLineBytes, resp, false, true});
      if (kinds[k] == kThroughSlverr || kinds[k] == kThroughDecerr) {
        expected = worse(expected, resp);
        failing++;
      }
    }

    std::map<uint64_t, std::vector<uint64_t>> memory_writes;
    env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t) {
      uint64_t mask = 0;
      for (size_t n = 0; n < strb.size() && n < 2; n++) mask |= uint64_t(strb[n]) << (32 * n);
      memory_writes[line_of(addr)].push_back(mask);
    };
    settle(env);
    uint32_t thru_errors = env.apb_read(kRegErrCount + 4 * 7) & 0xFFFF;
    push(env, port, write);
    settle(env);
    env.mem->on_write = nullptr;
    env.mem->regions.clear();

    std::string what = "bresp_worst_piece round " + std::to_string(round) + " (";
    for (int k = 0; k < 4; k++) what += std::string(k ? ", " : "") + kind_names[kinds[k]];
    what += ")";
    check_resp(*write, expected, what.c_str());
    for (int k = 0; k < 4; k++) {
      uint64_t line = line_of(first) + uint64_t(k);
      auto &seen = memory_writes[line];
      bool silent = kinds[k] == kNoStrobe || kinds[k] == kHit;
      uint64_t strobes = line_strobes(*write, line);
      if (silent && !seen.empty())
        Log::error("%s: piece %d (%s) reached memory", what.c_str(), k, kind_names[kinds[k]]);
      if (!silent && (seen.size() != 1 || seen[0] != strobes))
        Log::error("%s: piece %d gave %zu memory writes, first with strobes 0x%016llx, expected one with 0x%016llx",
                   what.c_str(), k, seen.size(), (unsigned long long)(seen.empty() ? 0 : seen[0]),
                   (unsigned long long)strobes);
    }
    uint32_t counted = (env.apb_read(kRegErrCount + 4 * 7) & 0xFFFF) - thru_errors;
    if (counted != uint32_t(failing))
      Log::error("%s: ERR_COUNT[7] rose by %u, expected %d", what.c_str(), counted, failing);

    // Read back from another port
    push(env, (port + 2) % env.num_ports, make_read(first, 7, 5, kIncr, uint32_t(env.rng.below(16))));
    env.drain();
  }
}

// ALLOCATE HINTS
// With the prefetcher off, every AxCACHE value on a read miss, a full-line
// write miss and a partial write miss of a fresh line. A request allocates
// exactly when cache[1] and cache[2] or cache[3] are set, and a partial
// write miss never does. An allocated read line is hit by a second read, a
// non-allocated one is fetched again, and a non-allocated write reaches
// memory at once as a write-through. Then a hit from other partitions keeps
// the line's partition, and partitions with a way mask of 0 or a quota of 0
// allocate nothing.
TOP_TEST(cache_hints) {
  env.apb_write(kRegPfCtrl, 0);
  const uint64_t base = 0x3B0000000ULL + 0x1000000ULL * env.rng.below(16);
  std::map<uint64_t, int> write_throughs;
  env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    if (!((id >> 6) & 1)) write_throughs[line_of(addr)]++;
  };
  auto memory_reads = [&] { return env.mem->read_bursts(); };

  // A fill installs its line a few cycles after its last R beat
  auto expect_line = [&](uint64_t addr, bool valid, bool dirty, int part, const char *what) {
    env.run(32);
    Placement place = find_line(env, addr);
    if ((place.way >= 0) != valid || (valid && (place.dirty != dirty || place.part != part)))
      Log::error("cache_hints: %s, line 0x%llx: way %d dirty %d partition %d, expected %s%s partition %d", what,
                 (unsigned long long)line_of(addr), place.way, place.dirty, place.part, valid ? "valid" : "not valid",
                 dirty ? " dirty" : "", part);
  };

  for (int cache = 0; cache < 16; cache++) {
    const bool allocate = (cache & 2) && (cache & 0xC);
    const uint64_t read_addr = base + uint64_t(cache) * 0x10000 + kLineBytes * env.rng.below(64);
    const uint64_t full_addr = read_addr + 0x4000;
    const uint64_t part_addr = read_addr + 0x8000;
    const uint8_t prot = uint8_t(env.rng.below(8));
    char what[64];

    // Read miss, then a non-allocating read of the same line
    auto read = line_read(read_addr, uint8_t(cache), 0, uint32_t(env.rng.below(16)));
    read->prot = prot;
    push(env, int(env.rng.below(env.num_ports)), read);
    env.drain();
    std::snprintf(what, sizeof what, "read miss with AxCACHE 0x%x", cache);
    expect_line(read_addr, allocate, false, 0, what);
    uint64_t before = memory_reads();
    push(env, int(env.rng.below(env.num_ports)), line_read(read_addr, 0x2, 0, 1));
    env.drain();
    if ((memory_reads() != before) == allocate)
      Log::error("cache_hints: %s, a second read %s memory", what, allocate ? "went to" : "did not go to");

    // Full-line write miss
    auto full = line_write(env, full_addr, uint8_t(cache), 0, uint32_t(env.rng.below(16)));
    full->prot = prot;
    push(env, int(env.rng.below(env.num_ports)), full);
    env.drain();
    std::snprintf(what, sizeof what, "full-line write miss with AxCACHE 0x%x", cache);
    expect_line(full_addr, allocate, true, 0, what);
    if (write_throughs[line_of(full_addr)] != (allocate ? 0 : 1))
      Log::error("cache_hints: %s, %d write-throughs, expected %d", what, write_throughs[line_of(full_addr)],
                 allocate ? 0 : 1);
    check_resp(*full, kOkay, what);

    // Partial write miss
    auto partial = make_write(env.rng, part_addr + 8 * env.rng.below(7), 0, 3, kIncr, uint32_t(env.rng.below(16)));
    partial->cache = uint8_t(cache);
    partial->prot = prot;
    push(env, int(env.rng.below(env.num_ports)), partial);
    env.drain();
    std::snprintf(what, sizeof what, "partial write miss with AxCACHE 0x%x", cache);
    expect_line(part_addr, false, false, 0, what);
    if (write_throughs[line_of(part_addr)] != 1)
      Log::error("cache_hints: %s, %d write-throughs, expected 1", what, write_throughs[line_of(part_addr)]);
  }

  // PARTITION OF A HIT
  const uint8_t owner = uint8_t(1 + env.rng.below(4));
  const uint64_t shared = base + 0x200000 + kLineBytes * env.rng.below(256);
  push(env, 0, line_read(shared, 0xF, owner, 2));
  env.drain();
  for (int n = 0; n < 4; n++) {
    uint8_t other = uint8_t(owner + 1 + n);
    push(env, n % env.num_ports, line_read(shared, 0xF, other, 3));
    env.drain();
    expect_line(shared, true, false, owner, "read hit from another partition");
  }
  push(env, 1, line_write(env, shared, 0xF, uint8_t(owner + 5), 4));
  env.drain();
  expect_line(shared, true, true, owner, "full-line write hit from another partition");

  // PARTITIONS THAT NEVER ALLOCATE
  const uint8_t no_ways = 12, no_quota = 13;
  env.apb_write(kRegPartWays + 8 * no_ways, 0);
  env.apb_write(kRegPartCfg + 8 * no_quota, 0);
  env.run(8);
  for (uint8_t part : {no_ways, no_quota}) {
    const char *what = part == no_ways ? "partition with way mask 0" : "partition with quota 0";
    for (int n = 0; n < 4; n++) {
      uint64_t addr = base + 0x300000 + uint64_t(part) * 0x10000 + uint64_t(n) * 0x1040;
      push(env, n % env.num_ports, line_read(addr, 0xF, part, uint32_t(n)));
      env.drain();
      expect_line(addr, false, false, part, what);
      uint64_t before = memory_reads();
      push(env, (n + 1) % env.num_ports, line_read(addr, 0xF, part, uint32_t(n)));
      env.drain();
      if (memory_reads() == before) Log::error("cache_hints: %s, a second allocating read hit", what);

      uint64_t write_addr = addr + 0x8000;
      push(env, (n + 2) % env.num_ports, line_write(env, write_addr, 0xF, part, uint32_t(n)));
      env.drain();
      expect_line(write_addr, false, false, part, what);
      if (write_throughs[line_of(write_addr)] != 1)
        Log::error("cache_hints: %s, full-line allocating write gave %d write-throughs, expected 1", what,
                   write_throughs[line_of(write_addr)]);
    }
  }
  env.mem->on_write = nullptr;
}

// PREFETCH CONTROLS
// One port reads fresh lines one at a time in ascending order. With
// PF_CTRL.ENABLE 0, with DISTANCE 0 and with MSHR_THRESHOLD 0, memory reads
// exactly the demand lines and PREFETCH stays 0. With a small DISTANCE d the
// stream fetches exactly d lines beyond its last demand line, each counted
// by PREFETCH. Write streams and a stream split over two ports, each port
// stepping two lines, fetch nothing beyond their demand.
TOP_TEST(prefetch_controls) {
  const uint32_t pf_default = env.apb_read(kRegPfCtrl);
  const uint32_t threshold_default = env.apb_read(kRegMshrThreshold);
  const uint64_t base = (0x3D0000000ULL + 0x1000000ULL * env.rng.below(16)) / kLineBytes;
  const int lines = 24;
  int round = 0;

  struct Stream {
    const char *name;
    uint32_t pf_ctrl;
    uint32_t threshold;
    int distance;       // lines expected beyond the last demand line
    bool writes;        // partial write misses, then full-line stashes
    bool split;         // even lines from one port, odd lines from another
  };
  const int distance = 3 + int(env.rng.below(6));
  const Stream streams[] = {
      {"ENABLE 0", pf_default & ~1u, threshold_default, 0, false, false},
      {"DISTANCE 0", 1, threshold_default, 0, false, false},
      {"MSHR_THRESHOLD 0", pf_default, 0, 0, false, false},
      {"small DISTANCE", 1 | uint32_t(distance) << 8, threshold_default, distance, false, false},
      {"write stream", pf_default, threshold_default, 0, true, false},
      {"stream split over two ports", pf_default, threshold_default, 0, false, true},
  };

  for (auto &stream : streams) {
    // ENABLE 0 drops every stream, so no stream of an earlier round runs on
    // under the new distance
    env.apb_write(kRegPfCtrl, 0);
    env.run(8);
    env.apb_write(kRegPfCtrl, stream.pf_ctrl);
    env.apb_write(kRegMshrThreshold, stream.threshold);
    env.apb_write(kRegCntCtrl, 1);
    env.run(8);
    const uint64_t first = base + uint64_t(round++) * 0x1000;
    const int port = int(env.rng.below(env.num_ports));
    const int partner = (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;
    std::set<uint64_t> fetched;
    env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };

    for (int n = 0; n < lines; n++) {
      uint64_t addr = (first + uint64_t(n)) * kLineBytes;
      TxnPtr txn;
      if (stream.writes && n < lines / 2) {
        txn = make_write(env.rng, addr + 8 * env.rng.below(7), 0, 3, kIncr, uint32_t(n & 15));
      } else if (stream.writes) {
        txn = make_full_line_write(env.rng, line_of(addr), uint32_t(n & 15));
      } else {
        txn = make_read(addr, 1, 5, kIncr, uint32_t(n & 15));
      }
      txn->cache = 0xF;
      push(env, stream.split && (n & 1) ? partner : port, txn);
      env.run(60);
    }
    env.drain();
    env.run(3000);
    settle(env);
    env.mem->on_read = nullptr;

    uint64_t last = first + uint64_t(lines) - 1;
    uint64_t demand = 0, beyond = 0, other = 0;
    for (uint64_t line : fetched) {
      if (line >= first && line <= last) demand++;
      else if (line > last && line <= last + uint64_t(stream.distance)) beyond++;
      else other++;
    }
    uint64_t prefetches = read_counter(env, 0, kCounterPrefetch);
    Log::info("prefetch_controls, %s: %llu demand lines fetched, %llu beyond the last, %llu elsewhere, PREFETCH %llu",
              stream.name, (unsigned long long)demand, (unsigned long long)beyond, (unsigned long long)other,
              (unsigned long long)prefetches);
    if (other || beyond != uint64_t(stream.distance))
      Log::error("prefetch_controls, %s: %llu lines fetched beyond the last demand line and %llu elsewhere, expected "
                 "%d beyond and none elsewhere",
                 stream.name, (unsigned long long)beyond, (unsigned long long)other, stream.distance);
    if (stream.writes && demand)
      Log::error("prefetch_controls, %s: %llu lines of the written stream read from memory", stream.name,
                 (unsigned long long)demand);
    // Only the first two lines of a stream must be demand misses
    uint64_t most = stream.distance && fetched.size() > 2 ? fetched.size() - 2 : 0;
    if (prefetches < beyond || prefetches > most)
      Log::error("prefetch_controls, %s: PREFETCH reads %llu, expected %llu to %llu", stream.name,
                 (unsigned long long)prefetches, (unsigned long long)beyond, (unsigned long long)most);
  }
  env.apb_write(kRegPfCtrl, pf_default);
  env.apb_write(kRegMshrThreshold, threshold_default);
}

// MEMORY HOLDING W OR AW
// Memory port k keeps w_ready, or aw_ready, low while one port streams
// full-line writes into a one-way partition of k's two slices, each evicting
// a dirty line, so that their write-back buffers fill and the port's W
// channel stops. Reads, full-line and partial writes of the other three
// ports, and reads of the stopped port, all to slices of other memory ports,
// must complete while the channel is still held. Once memory takes it again
// every write completes.
static void held_memory_channel(Env &env, bool hold_aw, const char *name) {
  if (env.num_mem_ports < 2) {
    Log::error("%s needs two memory ports, the build has %d", name, env.num_mem_ports);
    return;
  }
  const char *channel = hold_aw ? "AW" : "W";
  const int held = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const int writer = int(env.rng.below(uint64_t(env.num_ports)));
  const uint8_t part = 2;

  // Enough writes to fill both write-back buffers and stop the port's W. With
  // W held, few enough that the port keeps room for its reads below 64
  // bursts. With AW held the block may send W ahead of AW, so more writes
  // are sent and the writing port sends no reads.
  const int kEvicting = hold_aw ? 120 : 80;
  const uint32_t first_set = uint32_t(env.rng.below(8)) * 128;
  const uint32_t tag = 0x1000 + uint32_t(env.rng.below(0x1000));
  env.apb_write(kRegPartWays + 8 * part, 1u << env.rng.below(16));
  env.run(8);

  // Dirty lines in 40 or 60 sets of both slices of the held port
  auto held_line = [&](int n, uint32_t tag_offset) {
    return line_addr(2 * held + (n & 1), first_set + uint32_t(n / 2), tag + tag_offset);
  };
  for (int n = 0; n < kEvicting; n++)
    push(env, n % env.num_ports, line_write(env, held_line(n, 0), 0xF, part, uint32_t(n & 15)));
  env.drain();

  // Evicting stream with the channel held
  if (hold_aw) env.mem->cfg.aw_hold = 1u << held;
  else env.mem->cfg.w_hold = 1u << held;
  std::vector<TxnPtr> stream;
  for (int n = 0; n < kEvicting; n++) {
    stream.push_back(line_write(env, held_line(n, 1), 0xF, part, uint32_t(n & 15)));
    push(env, writer, stream.back());
  }
  env.run(1500);

  // Traffic of the other memory ports
  const uint64_t base = 0x3E0000000ULL + 0x1000000ULL * env.rng.below(16);
  std::vector<TxnPtr> others;
  while (others.size() < 240) {
    uint64_t addr = base + kLineBytes * env.rng.below(0x2000);
    if (slice_of(addr, env.hash_plain) / 2 == held) continue;
    int port = int(env.rng.below(uint64_t(env.num_ports)));
    if (hold_aw && port == writer) continue;
    TxnPtr txn;
    if (port == writer || env.rng.pct(40)) txn = line_read(addr, env.rng.pct(50) ? 0xF : 0x2, 0, 0);
    else if (env.rng.pct(50)) txn = line_write(env, addr, env.rng.pct(50) ? 0xF : 0x2, 0, 0);
    else txn = make_write(env.rng, addr + 4 * env.rng.below(15), 0, 2, kIncr, 0);
    txn->id = uint32_t(env.rng.below(16));
    push(env, port, txn);
    others.push_back(txn);
  }
  uint64_t start = env.now();
  uint64_t held_beats = env.mem->write_beats(held);
  std::string waiting = std::string("requests of other memory ports while memory port ") + channel + " is held";
  bool done = wait_all(env, others, 20000, waiting.c_str());
  size_t stream_left = size_t(std::count_if(stream.begin(), stream.end(), [](auto &t) { return t->t_done == kNever; }));
  Log::info("%s: memory port %d holds %s, %zu other requests %s in %llu cycles, %zu of %zu evicting writes of port %d "
            "still open",
            name, held, channel, others.size(), done ? "completed" : "did not complete",
            (unsigned long long)(env.now() - start), stream_left, stream.size(), writer);
  for (auto &txn : others)
    if (txn->t_done == kNever) Log::info("  open: %s", txn->str().c_str());
  if (!hold_aw && env.mem->write_beats(held) != held_beats)
    Log::error("testbench: memory port %d took W beats while holding w_ready low", held);
  if (stream_left == 0)
    Log::error("testbench: every evicting write completed with %s held, so nothing was blocked", channel);

  env.mem->cfg.w_hold = 0;
  env.mem->cfg.aw_hold = 0;
  env.drain();
}

TOP_TEST(mem_w_held_other_ports) { held_memory_channel(env, false, "mem_w_held_other_ports"); }

TOP_TEST(mem_aw_held_other_ports) { held_memory_channel(env, true, "mem_aw_held_other_ports"); }

// CRITICAL HALF
// With the prefetcher off, read misses whose first beat lies in either half
// of a line: single full and narrow beats, two-beat WRAP bursts, and an INCR
// burst that starts in half 1 and runs into the next line. Each line's memory
// read must start at the half of its piece's first beat.
TOP_TEST(miss_critical_half) {
  env.apb_write(kRegPfCtrl, 0);
  const uint64_t base = 0x3F0000000ULL + 0x1000000ULL * env.rng.below(16);
  std::map<uint64_t, std::vector<uint64_t>> reads;
  env.mem->on_read_addr = [&](int, uint64_t addr, uint64_t) { reads[line_of(addr)].push_back(addr); };

  struct Form {
    const char *name;
    int len, size;
    Burst burst;
  };
  const Form forms[] = {{"one full beat", 0, 5, kIncr},
                        {"one narrow beat", 0, 2, kIncr},
                        {"two-beat WRAP", 1, 5, kWrap},
                        {"four-beat INCR over two lines", 3, 5, kIncr}};
  int round = 0;
  for (auto &form : forms) {
    for (int half = 0; half < 2; half++) {
      for (int n = 0; n < 4; n++) {
        uint64_t line_base = base + uint64_t(round++) * 0x1040 + kLineBytes * env.rng.below(16);
        uint64_t offset = uint64_t(half) * 32;
        if (form.size < 5) offset += 4 * env.rng.below(8);
        auto read = make_read(line_base + offset, form.len, form.size, form.burst, uint32_t(env.rng.below(16)));
        read->cache = env.rng.pct(50) ? 0xF : 0x2;
        push(env, int(env.rng.below(env.num_ports)), read);
        env.drain();

        // Expected start of each line's memory read
        std::map<uint64_t, uint64_t> expected;
        for (auto &beat : burst_beats(read->addr, read->len, read->size, read->burst))
          expected.emplace(line_of(beat.addr), beat.addr & ~uint64_t(kBusBytes - 1));
        for (auto &[line, addr] : expected) {
          auto &seen = reads[line];
          if (seen.size() != 1 || seen[0] != addr)
            Log::error("miss_critical_half: %s from half %d, line 0x%llx read %zu times from memory, first at "
                       "0x%llx, expected once at 0x%llx",
                       form.name, half, (unsigned long long)line, seen.size(),
                       (unsigned long long)(seen.empty() ? 0 : seen[0]), (unsigned long long)addr);
        }
      }
    }
  }
  env.mem->on_read_addr = nullptr;
}

// STREAMS DROPPED
// A stream confirmed by two demand lines prefetches four more. After
// PF_CTRL.ENABLE falls and rises again, or after a reset, the next line of
// the stream starts a new stream and fetches nothing beyond itself.
TOP_TEST(prefetch_streams_dropped) {
  const uint32_t pf_short = 1 | 4u << 8;
  const uint64_t base = (0x3F8000000ULL + 0x100000ULL * env.rng.below(64)) / kLineBytes;
  for (int round = 0; round < 2; round++) {
    const bool by_reset = round == 1;
    const char *how = by_reset ? "reset" : "PF_CTRL.ENABLE cleared and set";
    const uint64_t first = base + uint64_t(round) * 0x400;
    const int port = int(env.rng.below(env.num_ports));
    env.apb_write(kRegPfCtrl, pf_short);
    env.run(8);

    // Confirm the stream and let it prefetch
    std::set<uint64_t> fetched;
    env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
    for (uint64_t n = 0; n < 2; n++) {
      push(env, port, make_read((first + n) * kLineBytes, 1, 5, kIncr, uint32_t(n)));
      env.drain();
    }
    env.run(2000);
    env.drain();
    if (!fetched.count(first + 2))
      Log::error("prefetch_streams_dropped: a stream of lines 0x%llx and 0x%llx did not prefetch the next line",
                 (unsigned long long)first, (unsigned long long)(first + 1));

    // Drop the streams
    env.mem->on_read = nullptr;
    if (by_reset) {
      env.reset(8);
      env.wait_init();
    } else {
      env.apb_write(kRegPfCtrl, 0);
      env.run(8);
    }
    env.apb_write(kRegPfCtrl, pf_short);
    env.run(8);

    // The next line alone
    fetched.clear();
    env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
    push(env, port, make_read((first + 2) * kLineBytes, 1, 5, kIncr, 5));
    env.drain();
    env.run(2000);
    env.drain();
    env.mem->on_read = nullptr;
    for (uint64_t line : fetched)
      if (line != first + 2)
        Log::error("prefetch_streams_dropped: after %s, line 0x%llx fetched after a read of line 0x%llx alone", how,
                   (unsigned long long)line, (unsigned long long)(first + 2));
  }
}

// MAINTENANCE OPERANDS
// A clean by range over 64 dirty lines, with the range registers and
// MAINT_PART rewritten to a second set of 64 dirty lines right after START.
// The first range is written back and left clean, and the second is left
// dirty and not written back.
TOP_TEST(maint_operands_copied) {
  const uint64_t first_a = (0x3FC000000ULL + 0x100000ULL * env.rng.below(32)) / kLineBytes;
  const uint64_t first_b = first_a + 0x800;
  const int count = 64;
  for (int n = 0; n < count; n++) {
    push(env, n % env.num_ports, line_write(env, (first_a + uint64_t(n)) * kLineBytes, 0xF, 0, uint32_t(n & 15)));
    push(env, (n + 1) % env.num_ports, line_write(env, (first_b + uint64_t(n)) * kLineBytes, 0xF, 0, uint32_t(n & 15)));
  }
  env.drain();

  auto set_range = [&](uint64_t first, uint64_t last) {
    env.apb_write(kMaintFirstLo, uint32_t(first << 6));
    env.apb_write(kMaintFirstHi, uint32_t(first >> 26) & 0xFF);
    env.apb_write(kMaintLastLo, uint32_t(last << 6));
    env.apb_write(kMaintLastHi, uint32_t(last >> 26) & 0xFF);
  };
  std::set<uint64_t> written_back;
  env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    if ((id >> 6) & 1) written_back.insert(line_of(addr));
  };
  set_range(first_a, first_a + count - 1);
  env.apb_write(kMaintCtrl, 0x80000000u | 0u << 4 | 1u);
  set_range(first_b, first_b + count - 1);
  env.apb_write(0x068, 5);
  bool done = env.run_until([&] { return (env.apb_read(kMaintStatus) & 2) != 0; }, env.maint_limit,
                            "MAINT_STATUS.DONE of the clean by range");
  env.apb_write(kMaintStatus, 2);
  env.run(32);
  env.mem->on_write = nullptr;
  if (!done) return;

  for (int n = 0; n < count; n++) {
    uint64_t line_a = first_a + uint64_t(n), line_b = first_b + uint64_t(n);
    Placement a = find_line(env, line_a * kLineBytes), b = find_line(env, line_b * kLineBytes);
    if (a.way < 0 || a.dirty || !written_back.count(line_a))
      Log::error("maint_operands_copied: line 0x%llx of the started range: way %d, dirty %d, written back %d",
                 (unsigned long long)line_a, a.way, a.dirty, int(written_back.count(line_a)));
    if (b.way < 0 || !b.dirty || written_back.count(line_b))
      Log::error("maint_operands_copied: line 0x%llx of the rewritten range: way %d, dirty %d, written back %d",
                 (unsigned long long)line_b, b.way, b.dirty, int(written_back.count(line_b)));
  }
}

// EXCLUSIVE READ WITH AN ERROR
// An exclusive read of one piece whose fill memory fails gets the error on
// its beats and still sets its reservation. The matching exclusive write
// passes with EXOKAY, unless a plain write of another port to the line
// completes in between, when it fails with OKAY and writes nothing.
TOP_TEST(excl_read_error) {
  const uint64_t base = 0x3F4000000ULL + 0x100000ULL * env.rng.below(32);
  for (int round = 0; round < 8; round++) {
    const int port = int(env.rng.below(env.num_ports));
    const int other = (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;
    const uint32_t id = uint32_t(env.rng.below(16));
    const Resp resp = round & 1 ? kDecerr : kSlverr;
    const bool cleared = round & 2;
    const uint64_t line_base = base + uint64_t(round) * 0x1040 + kLineBytes * env.rng.below(16);
    const uint64_t addr = line_base + 8 * env.rng.below(8);
    char what[96];
    std::snprintf(what, sizeof what, "excl_read_error round %d, %s fill%s", round, resp_name(resp),
                  cleared ? ", plain write between" : "");

    env.mem->regions.push_back({line_base, line_base + kLineBytes, resp, true, false});
    auto read = make_read(addr, 0, 3, kIncr, id);
    read->lock = true;
    push(env, port, read);
    env.drain();
    env.mem->regions.clear();
    check_resp(*read, resp, what);

    if (cleared) {
      push(env, other, make_write(env.rng, line_base + (addr - line_base + 32) % kLineBytes, 0, 3, kIncr, id));
      env.drain();
    }
    auto write = make_write(env.rng, addr, 0, 3, kIncr, id);
    write->lock = true;
    push(env, port, write);
    env.drain();
    check_resp(*write, cleared ? kOkay : kExokay, what);

    push(env, other, make_read(line_base, 1, 5, kIncr, uint32_t(env.rng.below(16))));
    env.drain();
  }
}

// TRIM STATUS
// A partition-table write that only grows the way mask or the quota, or
// changes only INSERT, starts no trim. A shrinking write sets TRIM_STATUS
// and MAINT_STATUS.BUSY at once, with the partition in TRIM_STATUS.PART.
// While the trim runs a WAY_DISABLE write and a START are refused with
// pslverr, and the trim ends without setting DONE or MAINT_DONE.
TOP_TEST(trim_status_rules) {
  constexpr uint32_t kRegTrimStatus = 0x048;
  constexpr uint32_t kRegWayDisable = 0x040;
  constexpr uint32_t kRegIrqStatus = 0x080;
  const uint8_t part = uint8_t(1 + env.rng.below(15));
  const uint32_t ways = kRegPartWays + 8 * uint32_t(part);
  const uint32_t cfg = kRegPartCfg + 8 * uint32_t(part);
  auto wait_idle = [&](const char *what) {
    return env.run_until([&] { return (env.apb_read(kRegTrimStatus) & 1) == 0; }, 40000, what);
  };

  // Lines of the partition in every way
  const uint64_t base = 0x3F6000000ULL + 0x100000ULL * env.rng.below(16);
  for (int n = 0; n < 256; n++)
    push(env, n % env.num_ports, line_write(env, base + uint64_t(n) * 0x1000, 0xF, part, uint32_t(n & 15)));
  env.drain();

  // Growing writes
  env.apb_write(ways, 0x00FF);
  env.apb_write(cfg, 100);
  wait_idle("the first trims");
  struct Grow {
    uint32_t addr, value;
    const char *name;
  } grows[] = {{ways, 0x0FFF, "way mask grown"}, {cfg, 200, "quota raised"}, {cfg, 200 | 2u << 16, "INSERT changed"}};
  for (auto &grow : grows) {
    env.apb_write(grow.addr, grow.value);
    uint32_t trim = env.apb_read(kRegTrimStatus), maint = env.apb_read(kMaintStatus);
    if ((trim & 1) || (maint & 1))
      Log::error("trim_status_rules: %s, TRIM_STATUS 0x%x and MAINT_STATUS 0x%x, expected no trim", grow.name, trim,
                 maint);
  }

  // Shrinking write
  env.apb_write(kMaintStatus, 2);
  env.apb_write(kRegIrqStatus, 1u << 16);
  env.apb_write(ways, 0x000F);
  uint32_t trim = env.apb_read(kRegTrimStatus), maint = env.apb_read(kMaintStatus);
  if ((trim & 1) == 0 || ((trim >> 4) & 15) != part || (maint & 1) == 0)
    Log::error("trim_status_rules: after a shrinking write of partition %d, TRIM_STATUS 0x%x and MAINT_STATUS 0x%x",
               part, trim, maint);
  if (!env.apb(true, kRegWayDisable, 0x8000).slverr)
    Log::error("trim_status_rules: WAY_DISABLE write during a trim completed without pslverr");
  if (env.apb_read(kRegWayDisable) != 0) Log::error("trim_status_rules: a refused WAY_DISABLE write changed it");
  if (!env.apb(true, kMaintCtrl, 0x80000000u | 3u << 4 | 1u).slverr)
    Log::error("trim_status_rules: START during a trim completed without pslverr");
  if (!wait_idle("the trim of the shrinking write")) return;
  if (env.apb_read(kMaintStatus) & 3) Log::error("trim_status_rules: MAINT_STATUS busy or done after the trim");
  if (env.apb_read(kRegIrqStatus) & (1u << 16)) Log::error("trim_status_rules: MAINT_DONE raised by a trim");
}

// COUNTER READ TIMING
// Every CNT_LO and CNT_HI read of every partition takes exactly two wait
// states, with traffic running and with the block idle.
TOP_TEST(counter_wait_states) {
  random_traffic(env, 200, 0x3FA000000ULL, 0x40000, 16);
  for (int pass = 0; pass < 2; pass++) {
    for (uint32_t part = 0; part < 16; part++) {
      for (uint32_t kind = 0; kind < uint32_t(kCntKinds); kind++) {
        for (uint32_t high = 0; high < 2; high++) {
          uint32_t addr = kRegCnt + 0x40 * part + 8 * kind + 4 * high;
          auto result = env.apb(false, addr);
          if (result.slverr || result.wait_states != 2)
            Log::error("counter_wait_states: %s read of 0x%03x took %d wait states, pslverr %d", pass ? "idle" : "busy",
                       addr, result.wait_states, result.slverr);
        }
      }
    }
    env.drain();
  }
}

// STREAM STEPS
// A stream confirmed by lines L and L+1 with DISTANCE 4 fetches L+2 to L+5.
// Reading L+1 again and then L changes nothing and fetches nothing. Reading
// L+2 then moves the stream on by one line, which fetches L+6 alone. The
// same runs descending from a line M.
TOP_TEST(prefetch_stream_steps) {
  const uint64_t base = (0x3FB000000ULL + 0x100000ULL * env.rng.below(32)) / kLineBytes;
  env.apb_write(kRegPfCtrl, 1 | 4u << 8);
  env.run(8);
  for (int round = 0; round < 2; round++) {
    const bool up = round == 0;
    const int64_t step = up ? 1 : -1;
    const uint64_t first = base + uint64_t(round) * 0x400 + (up ? 0 : 0x100);
    const int port = int(env.rng.below(env.num_ports));
    auto at = [&](int64_t n) { return uint64_t(int64_t(first) + step * n); };
    std::set<uint64_t> fetched;
    env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
    auto read = [&](int64_t n) {
      push(env, port, make_read(at(n) * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16))));
      env.drain();
      env.run(1500);
      env.drain();
    };
    auto expect = [&](std::set<uint64_t> lines, const char *what) {
      if (fetched != lines) {
        std::string seen;
        for (uint64_t line : fetched) seen += " " + std::to_string(int64_t(line) - int64_t(first));
        Log::error("prefetch_stream_steps, %s, %s: fetched line offsets{%s}, expected %zu lines", up ? "ascending" :
                   "descending", what, seen.c_str(), lines.size());
      }
      fetched.clear();
    };

    read(0);
    read(1);
    expect({at(0), at(1), at(2), at(3), at(4), at(5)}, "confirmed by two lines");
    read(1);
    expect({}, "last line again");
    read(0);
    expect({}, "one line back");
    read(2);
    expect({at(6)}, "next line");
    env.mem->on_read = nullptr;
  }
}
