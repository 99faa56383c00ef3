#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

// REGISTERS
constexpr uint32_t kRegWayDisable = 0x040;
constexpr uint32_t kRegPwrStatus = 0x044;
constexpr uint32_t kRegTrimStatus = 0x048;
constexpr uint32_t kRegMaintCtrl = 0x050;
constexpr uint32_t kRegMaintStatus = 0x054;
constexpr uint32_t kRegMaintFirstLo = 0x058;
constexpr uint32_t kRegMaintFirstHi = 0x05C;
constexpr uint32_t kRegMaintLastLo = 0x060;
constexpr uint32_t kRegMaintLastHi = 0x064;
constexpr uint32_t kRegMaintPart = 0x068;
constexpr uint32_t kRegMaintSetWay = 0x06C;
constexpr uint32_t kRegPwrWake = 0x074;
constexpr uint32_t kRegWrWatermark = 0x030;
constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kRegIrqEnable = 0x084;

constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusDone = 1u << 1;
constexpr uint32_t kStatusWbErr = 1u << 2;
constexpr uint32_t kRegErrCountWb = 0x0C0 + 4 * 8;
constexpr uint32_t kIrqMaintDone = 1u << 16;

enum Op { kClean = 1, kInvalidate = 2, kCleanInvalidate = 3 };
enum Scope { kRange = 0, kPartition = 1, kSetWay = 2, kAll = 3 };

bool start(Env &env, Op op, Scope scope) {
  ApbResult result = env.apb(true, kRegMaintCtrl, (1u << 31) | (uint32_t(scope) << 4) | uint32_t(op));
  return !result.slverr;
}

void set_range(Env &env, uint64_t first, uint64_t last) {
  env.apb_write(kRegMaintFirstLo, uint32_t(first) & ~63u);
  env.apb_write(kRegMaintFirstHi, uint32_t(first >> 32) & 0xFF);
  env.apb_write(kRegMaintLastLo, uint32_t(last) & ~63u);
  env.apb_write(kRegMaintLastHi, uint32_t(last >> 32) & 0xFF);
}

// Polls MAINT_STATUS until BUSY falls; false on time-out
bool wait_idle(Env &env, uint64_t limit, const char *what) {
  uint64_t until = env.now() + limit;
  while (env.now() < until) {
    if (!(env.apb_read(kRegMaintStatus) & kStatusBusy)) return true;
    env.run(20);
  }
  Log::error("%s: MAINT_STATUS.BUSY still set after %llu cycles", what, (unsigned long long)limit);
  return false;
}

void expect_done(Env &env, const char *what, bool wb_err = false) {
  uint32_t status = env.apb_read(kRegMaintStatus);
  if (!(status & kStatusDone)) Log::error("%s: MAINT_STATUS.DONE clear at completion (0x%x)", what, status);
  if (bool(status & kStatusWbErr) != wb_err)
    Log::error("%s: MAINT_STATUS.WB_ERR is %d, expected %d", what, int(bool(status & kStatusWbErr)), int(wb_err));
  env.apb_write(kRegMaintStatus, kStatusDone | kStatusWbErr);
}

// Full-line writes, each to a line of its own, issued in order over the ports
std::vector<TxnPtr> stream_writes(Env &env, uint64_t first_line, int count, int part, int ports) {
  std::vector<TxnPtr> writes;
  const int first_port = int(env.rng.below(uint64_t(ports)));
  const uint32_t first_id = uint32_t(env.rng.below(16));
  for (int i = 0; i < count; i++) {
    auto write = make_full_line_write(env.rng, first_line + uint64_t(i), (first_id + uint32_t(i)) & 15);
    write->user = uint8_t(part);
    push(env, (first_port + i) % ports, write);
    writes.push_back(write);
  }
  return writes;
}

// Memory must hold the data of every full-line write acknowledged before the
// cycle given, where no other write touches the same line
int check_in_memory(Env &env, const std::vector<TxnPtr> &writes, uint64_t before, const char *what) {
  int checked = 0, bad = 0;
  for (auto &write : writes) {
    if (write->t_done >= before || write->wdata.size() < 2) continue;
    checked++;
    for (int beat = 0; beat < 2; beat++) {
      for (int b = 0; b < kBusBytes; b++) {
        uint64_t addr = write->addr + uint64_t(beat * kBusBytes + b);
        uint8_t actual = env.image.read(addr);
        if (actual != write->wdata[beat][b]) {
          if (bad++ < 6)
            Log::error("%s: byte 0x%llx in memory is %02x, written %02x and acknowledged at %llu before %llu", what,
                       (unsigned long long)addr, actual, write->wdata[beat][b],
                       (unsigned long long)write->t_done, (unsigned long long)before);
          b = kBusBytes;
          beat = 2;
        }
      }
    }
  }
  Log::info("%s: %d writes acknowledged before cycle %llu checked in memory, %d wrong", what, checked,
            (unsigned long long)before, bad);
  return checked;
}

uint64_t start_cycle(Env &env) { return env.now(); }

// The case needs writes of the stream on both sides of the start
void expect_race(const std::vector<TxnPtr> &writes, uint64_t begin, uint64_t end, const char *what) {
  int before = 0, during = 0;
  for (auto &write : writes) {
    if (write->t_done < begin) before++;
    else if (write->t_done < end) during++;
  }
  Log::info("%s: %d stream writes done before the start, %d while it ran", what, before, during);
  if (before == 0 || during == 0) Log::error("%s: the stream did not overlap the operation", what);
}

}  // namespace

// The directed case of the requirements: a clean by partition, then a way
// disable, each started while that partition streams writes. Every write
// acknowledged before the start must be in memory when the operation is done.
TOP_TEST(maint_partition_stream) {
  const int part = pick_partition(env);
  const uint64_t first_base = pick_region(env, 1), second_base = pick_region(env, 2);
  env.apb_write(kRegIrqEnable, kIrqMaintDone);
  auto writes = stream_writes(env, first_base / kLineBytes, 6000, part, env.num_ports);
  env.run(1000 + env.rng.below(400));

  env.apb_write(kRegMaintPart, part);
  uint64_t clean_start = start_cycle(env);
  if (!start(env, kClean, kPartition)) Log::error("clean by partition refused while idle");
  if (!(env.apb_read(kRegMaintStatus) & kStatusBusy)) Log::error("BUSY clear right after START");
  if (!wait_idle(env, 200000, "clean by partition")) return;
  expect_race(writes, clean_start, env.now(), "clean by partition");
  expect_done(env, "clean by partition");
  if (!(env.apb_read(kRegIrqStatus) & kIrqMaintDone)) Log::error("IRQ_STATUS.MAINT_DONE clear after a clean");
  if (!env.top->irq_o) Log::error("irq_o low with MAINT_DONE enabled and set");
  env.apb_write(kRegIrqStatus, kIrqMaintDone);
  if (check_in_memory(env, writes, clean_start, "clean by partition") == 0)
    Log::error("clean by partition: no write completed before the start, the case was not reached");

  // Way disable of some power groups while the stream goes on
  env.drain();
  auto more = stream_writes(env, second_base / kLineBytes, 6000, part, env.num_ports);
  env.run(1000 + env.rng.below(400));
  const uint32_t groups = 1 + uint32_t(env.rng.below(254));
  uint32_t ways = 0;
  for (int group = 0; group < 8; group++)
    if ((groups >> group) & 1) ways |= 3u << (2 * group);
  uint64_t disable_start = start_cycle(env);
  env.apb_write(kRegWayDisable, ways);
  if (!wait_idle(env, 300000, "way disable")) return;
  expect_race(more, disable_start, env.now(), "way disable");
  expect_done(env, "way disable");
  uint32_t pwr = env.apb_read(kRegPwrStatus);
  if ((pwr & 0xFFFF) != ways) Log::error("way disable: PWR_STATUS.WAYS_OFF 0x%04x, expected 0x%04x", pwr & 0xFFFF, ways);
  uint32_t down = env.top->pwr_down_o;
  if (down != groups) Log::error("way disable: pwr_down_o 0x%02x, expected 0x%02x", down, groups);
  env.drain();

  // Power back up with a wake time, then run traffic over every way
  env.apb_write(kRegPwrWake, 16 + uint32_t(env.rng.below(100)));
  env.apb_write(kRegWayDisable, 0);
  env.run(8);
  if (env.top->pwr_down_o != 0) Log::error("pwr_down_o 0x%02x after the ways were enabled", env.top->pwr_down_o);
  random_traffic(env, 600, first_base, 0x100000);
}

// A clean and a clean-and-invalidate by address range, each started while
// other writes race to the lines of the range
TOP_TEST(maint_range_race) {
  const uint64_t base = pick_region(env, 3);
  const int lines = 512;
  auto first = stream_writes(env, base / kLineBytes, lines, 0, env.num_ports);
  env.drain();

  // Writes to one half race the clean, and the other half is written only before
  const bool race_low = env.rng.pct(50);
  const uint64_t racing_base = race_low ? base : base + uint64_t(lines / 2) * kLineBytes;
  std::vector<TxnPtr> racing;
  for (int i = 0; i < 800; i++) {
    uint64_t addr = racing_base + env.rng.below(lines / 2) * kLineBytes + env.rng.below(kLineBytes);
    auto write = make_write(env.rng, addr & ~uint64_t(3), 0, 2, kIncr, uint32_t(env.rng.below(16)));
    write->delay = int(env.rng.below(40));
    push(env, int(env.rng.below(env.num_ports)), write);
    racing.push_back(write);
  }
  env.run(100 + env.rng.below(200));
  set_range(env, base, base + uint64_t(lines - 1) * kLineBytes);
  uint64_t begin = start_cycle(env);
  if (!start(env, kClean, kRange)) Log::error("clean by range refused while idle");
  if (!wait_idle(env, 200000, "clean by range")) return;
  expect_done(env, "clean by range");
  std::vector<TxnPtr> quiet_half(race_low ? first.begin() + lines / 2 : first.begin(),
                                 race_low ? first.end() : first.begin() + lines / 2);
  check_in_memory(env, quiet_half, begin, "clean by range");
  env.drain();

  // Clean and invalidate, then reads of every line see the latest data
  begin = start_cycle(env);
  if (!start(env, kCleanInvalidate, kRange)) Log::error("clean and invalidate by range refused");
  random_traffic(env, 300, base, uint64_t(lines) * kLineBytes, 4);
  if (!wait_idle(env, 200000, "clean and invalidate by range")) return;
  expect_done(env, "clean and invalidate by range");
  env.drain();

  // An empty range completes at once
  set_range(env, base + kLineBytes, base);
  start(env, kClean, kRange);
  if (!wait_idle(env, 200, "empty range")) return;
  expect_done(env, "empty range");
  for (int i = int(env.rng.below(7)); i < lines; i += 7)
    push(env, int(env.rng.below(env.num_ports)), make_read(base + uint64_t(i) * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16))));
}

// Set-and-way operations on ways reserved by pending misses: every way of a
// set is cleaned and invalidated in turn while reads miss in that set, and
// every other way is cleaned alone first
TOP_TEST(maint_set_way_reserved) {
  env.mem->cfg.latency = 500 + int(env.rng.below(200));
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const int first_port = int(env.rng.below(uint64_t(env.num_ports)));
  std::vector<uint64_t> lines;
  for (uint32_t tag = 0; tag < 24; tag++) lines.push_back(line_addr(slice, set, first_tag + tag * 3));
  std::shuffle(lines.begin(), lines.end(), env.rng.gen);
  for (int i = 0; i < 16; i++)
    push(env, (first_port + i) % env.num_ports,
         make_full_line_write(env.rng, lines[size_t(i)] / kLineBytes, uint32_t(env.rng.below(16))));
  env.drain();

  // Ways in a drawn order, half of them cleaned alone first
  std::vector<int> ways(16);
  for (int way = 0; way < 16; way++) ways[size_t(way)] = way;
  std::shuffle(ways.begin(), ways.end(), env.rng.gen);
  for (int step = 0; step < 16; step++) {
    const int way = ways[size_t(step)];
    auto miss = make_read(lines[size_t(16 + step % 8)], 1, 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, (first_port + step) % env.num_ports, miss);
    env.run(20 + env.rng.below(60));
    env.apb_write(kRegMaintSetWay, set | uint32_t(way) << 16 | uint32_t(slice) << 24);
    if (step % 2 == 0) {
      if (!start(env, kClean, kSetWay)) Log::error("clean of set and way %d refused while idle", way);
      if (!wait_idle(env, 20000, "clean by set and way")) return;
      expect_done(env, "clean by set and way");
    }
    if (!start(env, kCleanInvalidate, kSetWay)) Log::error("set and way %d refused while idle", way);
    if (!wait_idle(env, 20000, "set and way")) return;
    expect_done(env, "set and way");
  }
  for (auto line : lines) push(env, first_port, make_read(line, 1, 5, kIncr, uint32_t(env.rng.below(16))));
  env.drain();
}

// A walk that meets a full write-back buffer: memory holds back AW and W, so
// victims of the clean wait for buffer entries
TOP_TEST(maint_wbb_full) {
  auto writes = stream_writes(env, pick_region(env, 4) / kLineBytes, 2500, pick_partition(env), env.num_ports);
  env.drain();
  env.mem->cfg.aw_stall = 80 + int(env.rng.below(9));
  env.mem->cfg.w_stall = 80 + int(env.rng.below(9));
  uint64_t begin = start_cycle(env);
  if (!start(env, kClean, kAll)) Log::error("clean of all refused while idle");
  if (!wait_idle(env, 400000, "clean of all with slow writes")) return;
  expect_done(env, "clean of all with slow writes");
  check_in_memory(env, writes, begin, "clean of all with slow writes");
  env.mem->cfg.aw_stall = 0;
  env.mem->cfg.w_stall = 0;
}

// Reset in the middle of a walk, then a full walk after initialisation
TOP_TEST(maint_reset_mid_walk) {
  const int part = pick_partition(env);
  stream_writes(env, pick_region(env, 5) / kLineBytes, 1500, part, env.num_ports);
  env.drain();
  start(env, kCleanInvalidate, kAll);
  env.run(600 + env.rng.below(400));
  env.reset(2 + int(env.rng.below(8)));
  env.wait_init();
  if (env.apb_read(kRegMaintStatus) & (kStatusBusy | kStatusDone))
    Log::error("MAINT_STATUS 0x%x after reset", env.apb_read(kRegMaintStatus));
  auto writes = stream_writes(env, pick_region(env, 6) / kLineBytes, 600, part, env.num_ports);
  env.drain();
  uint64_t begin = start_cycle(env);
  start(env, kClean, kAll);
  if (!wait_idle(env, 200000, "clean of all after reset")) return;
  expect_done(env, "clean of all after reset");
  check_in_memory(env, writes, begin, "clean of all after reset");
}

// A START or a WAY_DISABLE write while an operation runs is refused
TOP_TEST(maint_start_busy) {
  const int part = pick_partition(env);
  stream_writes(env, pick_region(env, 7) / kLineBytes, 1200, part, env.num_ports);
  env.drain();
  env.apb_write(kRegMaintPart, uint32_t(part));
  if (!start(env, kClean, kPartition)) Log::error("first START refused");
  if (start(env, Op(1 + env.rng.below(3)), Scope(env.rng.below(4)))) Log::error("START while busy completed without pslverr");
  if (!env.apb(true, kRegWayDisable, 1 + uint32_t(env.rng.below(0xFFFF))).slverr)
    Log::error("WAY_DISABLE write while busy completed without pslverr");
  if (env.apb_read(kRegWayDisable) != 0) Log::error("refused WAY_DISABLE write changed the register");
  if (!wait_idle(env, 200000, "clean by partition")) return;
  expect_done(env, "clean by partition");
  if (env.apb_read(kRegMaintStatus) & kStatusBusy) Log::error("refused START left an operation running");
}

// Review case: dirty lines of the partition are evicted by other traffic
// while the walk is elsewhere, and their write-backs wait at memory. They
// must be in memory when the clean is done.
TOP_TEST(maint_evict_after_pass) {
  const int part = pick_partition(env);
  const int other = pick_partition(env, {part});
  const uint32_t first_set = 960 + uint32_t(env.rng.below(56));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const std::vector<int> ports = shuffled_ports(env);
  std::vector<TxnPtr> writes;
  for (int slice = 0; slice < 8; slice++) {
    for (uint32_t tag = 0; tag < 16; tag++) {
      auto write = make_full_line_write(env.rng, line_addr(slice, first_set + uint32_t(slice), first_tag + tag) / kLineBytes,
                                        uint32_t(env.rng.below(16)));
      write->user = uint8_t(part);
      push(env, ports[size_t(slice % env.num_ports)], write);
      writes.push_back(write);
    }
  }
  env.drain();
  env.mem->cfg.aw_stall = 50 + int(env.rng.below(20));
  env.mem->cfg.w_stall = 50 + int(env.rng.below(20));
  env.apb_write(kRegMaintPart, uint32_t(part));
  uint64_t begin = start_cycle(env);
  start(env, kClean, kPartition);
  // Misses of another partition evict the dirty lines of the late sets
  for (int slice = 0; slice < 8; slice++) {
    for (uint32_t tag = 0; tag < 18; tag++) {
      auto read = make_read(line_addr(slice, first_set + uint32_t(slice), first_tag + 0x20 + tag), 1, 5, kIncr,
                            uint32_t(env.rng.below(16)));
      read->user = uint8_t(other);
      push(env, ports[size_t(slice % env.num_ports)], read);
    }
  }
  if (!wait_idle(env, 200000, "clean with evictions")) return;
  expect_done(env, "clean with evictions");
  check_in_memory(env, writes, begin, "clean with evictions");
  env.mem->cfg.aw_stall = 0;
  env.mem->cfg.w_stall = 0;
}

// A trim of a partition whose way mask shrinks leaves none of its lines
// outside the new mask; the end-of-test invariant checks the arrays
TOP_TEST(maint_trim_mask) {
  const int part = pick_partition(env);
  const uint64_t base = pick_region(env, 8);
  stream_writes(env, base / kLineBytes, 2000, part, env.num_ports);
  env.drain();
  env.apb_write(kRegPartWays + 8 * uint32_t(part), pick_shrunk_mask(env));
  env.run(10);
  uint64_t until = env.now() + 200000;
  while (env.now() < until && (env.apb_read(kRegTrimStatus) & 1)) env.run(50);
  if (env.apb_read(kRegTrimStatus) & 1) Log::error("trim still running");
  if (env.apb_read(kRegMaintStatus) & kStatusDone) Log::error("a trim set MAINT_STATUS.DONE");
  env.require_invariants = true;
  random_traffic(env, 300, base, 0x40000);
}

// Write-backs of a clean that memory answers with SLVERR set WB_ERR and are
// logged as kind 8; the operation still completes
TOP_TEST(maint_wb_error) {
  const uint64_t base = pick_region(env, 9);
  const int lines = 32 + int(env.rng.below(64));
  stream_writes(env, base / kLineBytes, lines, 0, env.num_ports);
  env.drain();
  uint32_t logged = env.apb_read(kRegErrCountWb);
  env.mem->regions.push_back({base, base + uint64_t(lines) * kLineBytes, env.rng.pct(50) ? kSlverr : kDecerr, false, true});
  set_range(env, base, base + uint64_t(lines - 1) * kLineBytes);
  start(env, kClean, kRange);
  if (!wait_idle(env, 50000, "clean with failing write-backs")) return;
  expect_done(env, "clean with failing write-backs", true);
  uint32_t now_logged = env.apb_read(kRegErrCountWb);
  if (now_logged == logged) Log::error("clean with failing write-backs: ERR_COUNT[8] still %u", now_logged);
  env.mem->regions.clear();

  // The lines are clean now, so a second clean writes nothing back
  start(env, kClean, kRange);
  if (!wait_idle(env, 50000, "second clean")) return;
  expect_done(env, "second clean");
}

// Allocation stays off while every way is powered down and for PWR_WAKE
// cycles after the ways are enabled, and then resumes
TOP_TEST(maint_wake) {
  std::set<uint64_t> written;
  env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    written.insert(line_of(addr));
  };
  const uint64_t first_line = pick_region(env, 10) / kLineBytes;
  const int port = int(env.rng.below(uint64_t(env.num_ports)));
  const uint32_t wake = 2500 + uint32_t(env.rng.below(1500));
  auto write_line = [&](uint64_t line) {
    auto write = make_full_line_write(env.rng, line, uint32_t(env.rng.below(16)));
    push(env, port, write);
    env.run_until([&] { return write->t_done != kNever; }, 5000, "full-line write");
    env.run(400);
    return written.count(line) != 0;
  };

  if (write_line(first_line)) Log::error("allocating write not cached with every way enabled");
  env.apb_write(kRegWayDisable, 0xFFFF);
  if (!wait_idle(env, 100000, "disable of every way")) return;
  expect_done(env, "disable of every way");
  if ((env.apb_read(kRegPwrStatus) & 0xFFFF) != 0xFFFF) Log::error("WAYS_OFF not set for every way");
  if (env.top->pwr_down_o != 0xFF) Log::error("pwr_down_o 0x%02x with every way off", env.top->pwr_down_o);
  if (!write_line(first_line + 1)) Log::error("allocating write cached with every way disabled");

  env.apb_write(kRegPwrWake, wake);
  uint64_t enabled = env.now();
  env.apb_write(kRegWayDisable, 0);
  int fall = 0;
  while (env.top->pwr_down_o != 0 && fall < 20) {
    env.step();
    fall++;
  }
  Log::info("pwr_down_o fell %d cycles after the WAY_DISABLE access", fall);
  if (fall > 5) Log::error("pwr_down_o fell %d cycles after the access, later than the fifth", fall);
  if (!write_line(first_line + 2)) Log::error("allocating write cached during the wake time");
  if (env.now() - enabled > wake - 200)
    Log::error("wake case reached too late (%llu cycles)", (unsigned long long)(env.now() - enabled));

  env.run(wake + 200 - (env.now() - enabled));
  if (write_line(first_line + 3)) Log::error("allocating write not cached after the wake time");
  env.mem->on_write = nullptr;
}

// A trim that lowers a quota leaves each slice with at most the new quota of
// the partition's lines: reading them all back misses at least on the rest
TOP_TEST(maint_trim_quota) {
  const int part = pick_partition(env);
  const int lines = 4000;
  const uint32_t quota = 50 + uint32_t(env.rng.below(100));
  const uint64_t base = pick_region(env, 11);
  auto writes = stream_writes(env, base / kLineBytes, lines, part, env.num_ports);
  env.drain();
  env.apb_write(kRegPartCfg + 8 * uint32_t(part), quota);
  env.run(10);
  uint64_t until = env.now() + 300000;
  while (env.now() < until && (env.apb_read(kRegTrimStatus) & 1)) env.run(50);
  if (env.apb_read(kRegTrimStatus) & 1) Log::error("trim still running");

  std::set<uint64_t> fetched;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
  for (int i = 0; i < lines; i++) {
    auto read = make_read(base + uint64_t(i) * kLineBytes, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->user = uint8_t(part);
    read->cache = 0x2;
    push(env, int(env.rng.below(uint64_t(env.num_ports))), read);
  }
  env.drain();
  env.mem->on_read = nullptr;
  int cached = lines - int(fetched.size());
  Log::info("trim to quota %u: %d of %d lines still cached", quota, cached, lines);
  if (cached > int(quota) * 8) Log::error("trim to quota %u: %d lines still cached in eight slices", quota, cached);
  if (cached == 0) Log::error("trim to quota %u: no line left cached", quota);
}

// Dirty victims of a partition with two ways wait for memory, which takes AW
// and W slowly, while reads from two ports keep the memory ports busy and
// read the victims back. A clean of scope all started then must wait for
// them: every write acknowledged before the start is in memory at DONE.
TOP_TEST(clean_with_wbb_pending) {
  const int part = pick_partition(env);
  const int first_way = int(env.rng.below(16));
  const int second_way = (first_way + 1 + int(env.rng.below(15))) % 16;
  const std::vector<int> ports = shuffled_ports(env);
  const uint64_t read_base = pick_region(env, 12);
  const uint32_t first_set = uint32_t(env.rng.below(1017));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  env.apb_write(kRegPartWays + 8 * uint32_t(part), 1u << first_way | 1u << second_way);
  env.apb_write(kRegWrWatermark, 200 | 100 << 8);
  env.apb_write(kRegWrAge, 4095);
  if (!wait_idle(env, env.maint_limit, "trim walk of the narrowed way mask")) return;

  // Read misses that do not allocate, spread over every slice
  std::vector<TxnPtr> reads;
  for (int i = 0; i < 1600; i++) {
    auto read = make_read(read_base + uint64_t(i) * 256, 7, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    push(env, ports[size_t(2 + (i & 1))], read);
    reads.push_back(read);
  }
  env.run(300);

  // Six lines per set in two ways, so that four of them leave as victims
  env.mem->cfg.aw_stall = 90;
  env.mem->cfg.w_stall = 90;
  std::vector<TxnPtr> writes;
  std::vector<uint64_t> lines;
  for (int slice = 0; slice < 8; slice++)
    for (uint32_t set = 0; set < 8; set++)
      for (uint32_t tag = 0; tag < 6; tag++) {
        uint64_t addr = line_addr(slice, first_set + set, first_tag + tag);
        auto write = make_full_line_write(env.rng, addr / kLineBytes, uint32_t(env.rng.below(16)));
        write->user = uint8_t(part);
        push(env, ports[size_t(slice & 1)], write);
        writes.push_back(write);
        lines.push_back(addr);
      }
  if (!wait_all(env, writes, 200000, "writes that make the victims")) return;

  std::set<uint64_t> scope_lines;
  for (uint64_t addr : lines) scope_lines.insert(line_of(addr));
  uint64_t begin = kNever;
  int late_write_backs = 0;
  env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &, uint64_t now) {
    if (((id >> 6) & 1) && scope_lines.count(line_of(addr)) && now > begin) late_write_backs++;
  };
  for (size_t n = env.rng.below(3); n < lines.size(); n += 3) {
    auto read = make_read(lines[n], 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    read->user = uint8_t(part);
    push(env, ports[1], read);
  }
  env.run(20);

  begin = start_cycle(env);
  int running_reads = 0;
  for (auto &read : reads) running_reads += read->t_done == kNever;
  if (!start(env, kClean, kAll)) Log::error("clean of all refused while idle");
  if (!wait_idle(env, 300000, "clean of all with victims waiting")) return;
  uint64_t end = env.now();
  expect_done(env, "clean of all with victims waiting");
  Log::info("clean of all: %llu cycles, %d write-backs of the partition after the start, %d of %zu reads running at "
            "the start",
            (unsigned long long)(end - begin), late_write_backs, running_reads, reads.size());
  if (late_write_backs == 0) Log::error("clean of all: no victim was waiting at the start, the case was not reached");
  if (running_reads == 0) Log::error("clean of all: the reads ended before the start, so the clean ran without them");
  check_in_memory(env, writes, begin, "clean of all with victims waiting");
  env.mem->on_write = nullptr;
  env.mem->cfg.aw_stall = 0;
  env.mem->cfg.w_stall = 0;
}

// Invalidate without clean by range, partition, set and way, and all, each
// started while two ports read and write beside the scope without
// making lines dirty. Dirty lines of the scope that no request touches are
// invalid at DONE and none is written back, so a read returns what memory
// held at the start. Dirty lines outside the scope stay valid and dirty.
TOP_TEST(maint_invalidate) {
  const uint8_t quiet_part = pick_partition(env);
  const uint8_t kept_part = pick_partition(env, {quiet_part});
  const uint8_t busy_part = pick_partition(env, {quiet_part, kept_part});
  const uint32_t quiet_ways = env.rng.pct(50) ? 0x00FF : 0xFF00;
  const std::vector<int> ports = shuffled_ports(env);
  // Prefetches would cache lines that the write-throughs then make dirty
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegPartWays + 8 * quiet_part, quiet_ways);
  env.apb_write(kRegPartWays + 8 * kept_part, quiet_ways);
  env.apb_write(kRegPartWays + 8 * busy_part, ~quiet_ways & 0xFFFF);
  if (!wait_idle(env, env.maint_limit, "trim walks of the narrowed way masks")) return;

  // Scopes in a drawn order, each round on 16 sets and a tag of its own
  std::vector<Scope> scopes = {kRange, kPartition, kSetWay, kAll};
  std::shuffle(scopes.begin(), scopes.end(), env.rng.gen);
  std::vector<uint32_t> set_groups(64);
  for (uint32_t group = 0; group < 64; group++) set_groups[group] = group;
  std::shuffle(set_groups.begin(), set_groups.end(), env.rng.gen);
  const uint32_t first_tag = 0x2000 + 4 * uint32_t(env.rng.below(0x8000));
  for (int round = 0; round < 4; round++) {
    const Scope scope = scopes[size_t(round)];
    const uint32_t tag = first_tag + 4 * uint32_t(round), first_set = 16 * set_groups[size_t(round)];

    // Dirty lines: quiet ones of tag T and kept ones of tag T + 1 in the same sets
    std::vector<uint64_t> quiet, kept;
    for (uint32_t set = 0; set < 16; set++)
      for (int slice = 0; slice < 8; slice++) {
        quiet.push_back(line_addr(slice, first_set + set, tag));
        kept.push_back(line_addr(slice, first_set + set, tag + 1));
      }
    for (size_t n = 0; n < quiet.size(); n++) {
      auto write = make_full_line_write(env.rng, line_of(quiet[n]), uint32_t(env.rng.below(16)));
      write->user = quiet_part;
      push(env, ports[n % 2], write);
      auto other = make_full_line_write(env.rng, line_of(kept[n]), uint32_t(env.rng.below(16)));
      other->user = scope == kPartition ? kept_part : quiet_part;
      push(env, ports[n % 2], other);
    }
    env.drain();

    // The scope
    std::set<uint64_t> in_scope;
    if (scope == kSetWay) {
      const uint64_t target = quiet[env.rng.below(quiet.size())];
      Placement place = find_line(env, target);
      env.apb_write(kRegMaintSetWay, place.set | uint32_t(place.way) << 16 | uint32_t(slice_of(target, false)) << 24);
      in_scope.insert(line_of(target));
    } else {
      for (uint64_t addr : quiet) in_scope.insert(line_of(addr));
    }
    // Dirty lines left by earlier rounds fall in the partition and all scopes
    if (scope == kPartition || scope == kAll)
      for (uint64_t line : env.model.touched_lines()) {
        Placement place = find_line(env, line * kLineBytes);
        if (place.dirty && (scope == kAll || place.part == quiet_part)) in_scope.insert(line);
      }
    set_range(env, line_addr(0, first_set, tag) & ~uint64_t(0x1FF), line_addr(0, first_set + 15, tag) | 0x1C0);
    env.apb_write(kRegMaintPart, quiet_part);
    for (uint64_t line : in_scope)
      if (!find_line(env, line * kLineBytes).dirty)
        Log::error("maint_invalidate: line 0x%llx not dirty before", (unsigned long long)line);

    // Traffic beside the scope: write-throughs and non-allocating reads of
    // lines never cached, and allocating reads of lines never written
    std::vector<TxnPtr> throughs;
    for (int n = 0; n < 300; n++) {
      int slice = int(env.rng.below(8));
      uint32_t set = first_set + uint32_t(env.rng.below(16));
      TxnPtr txn;
      if (n % 3 == 0) {
        txn = make_write(env.rng, line_addr(slice, set, tag + 2) + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(n & 15));
      } else if (n % 3 == 1) {
        txn = make_read(line_addr(slice, set, tag + 2), 1, 5, kIncr, uint32_t(n & 15));
      } else {
        txn = make_read(line_addr(slice, set, tag + 3), 1, 5, kIncr, uint32_t(n & 15));
      }
      txn->cache = n % 3 == 2 ? 0xF : 0x2;
      txn->user = busy_part;
      txn->delay = int(env.rng.below(8));
      push(env, ports[size_t(2 + n % 2)], txn);
      if (txn->write) throughs.push_back(txn);
    }
    env.run(200);

    std::map<uint64_t, std::vector<uint8_t>> before;
    for (uint64_t line : in_scope)
      for (int b = 0; b < kLineBytes; b++) before[line].push_back(env.image.read(line * kLineBytes + uint64_t(b)));
    int written_back = 0;
    env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
      written_back += int(in_scope.count(line_of(addr)));
    };
    if (!start(env, kInvalidate, scope)) Log::error("maint_invalidate: invalidate of scope %d refused", int(scope));
    if (!wait_idle(env, 200000, "invalidate")) return;
    expect_done(env, "invalidate");
    env.drain();
    env.mem->on_write = nullptr;
    if (written_back)
      Log::error("maint_invalidate scope %d: %d lines of the scope written to memory", int(scope), written_back);

    // Write-throughs beside the scope reach memory. Writes of one byte that
    // overlap in time may land in either order.
    std::map<uint64_t, std::vector<const Txn *>> writers;
    for (auto &write : throughs)
      for (int b = 0; b < 4; b++) writers[write->addr + uint64_t(b)].push_back(write.get());
    int missing = 0;
    for (auto &[addr, list] : writers) {
      bool legal = false;
      for (const Txn *write : list) {
        bool followed = false;
        for (const Txn *other : list) followed |= other->t_addr > write->t_done;
        legal |= !followed && env.image.read(addr) == write->wdata[0][addr % kBusBytes];
      }
      if (legal || missing++ >= 4) continue;
      const Txn *write = list.back();
      Log::error("maint_invalidate scope %d: byte 0x%llx is %02x in memory, no write-through of it left that value "
                 "(%zu writes, last %s, AW %llu, B %llu %s)",
                 int(scope), (unsigned long long)addr, env.image.read(addr), list.size(), write->str().c_str(),
                 (unsigned long long)write->t_addr, (unsigned long long)write->t_done, resp_name(write->bresp));
    }
    Log::info("maint_invalidate scope %d: %zu write-through bytes checked in memory, %d missing", int(scope),
              writers.size(), missing);

    // Lines of the scope are gone, the others kept their data
    int valid = 0;
    for (uint64_t line : in_scope) valid += find_line(env, line * kLineBytes).way >= 0;
    if (valid)
      Log::error("maint_invalidate scope %d: %d of %zu lines of the scope still valid", int(scope), valid,
                 in_scope.size());
    int lost = 0;
    for (uint64_t addr : quiet)
      if (!in_scope.count(line_of(addr)) && !find_line(env, addr).dirty) lost++;
    for (uint64_t addr : kept)
      if (!in_scope.count(line_of(addr)) && !find_line(env, addr).dirty) lost++;
    if (lost)
      Log::error("maint_invalidate scope %d: %d dirty lines outside the scope not valid and dirty", int(scope), lost);

    // The discarded data reads back as memory held it
    for (uint64_t line : in_scope) {
      std::array<uint8_t, kLineBytes> data{};
      std::copy(before[line].begin(), before[line].end(), data.begin());
      env.model.add_maybe(line, ~0ULL, data, env.now(), env.now());
    }
    std::vector<TxnPtr> reads;
    for (uint64_t addr : quiet) {
      auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
      read->cache = 0x2;
      push(env, int(env.rng.below(uint64_t(env.num_ports))), read);
      reads.push_back(read);
    }
    env.drain();
    int stale = 0;
    for (auto &read : reads) {
      if (!in_scope.count(line_of(read->addr)) || read->rdata.size() != 2) continue;
      for (int b = 0; b < kLineBytes; b++) {
        uint8_t seen = read->rdata[size_t(b / kBusBytes)][size_t(b % kBusBytes)];
        uint8_t held = before[line_of(read->addr)][size_t(b)];
        if (seen == held) continue;
        if (stale++ < 4)
          Log::error("maint_invalidate scope %d: line 0x%llx byte %d reads %02x after the invalidate, memory held %02x",
                     int(scope), (unsigned long long)read->addr, b, seen, held);
        break;
      }
    }
  }
}

// Maintenance, scrub and trim work is not counted. After traffic in three
// partitions and a clear of the counters, the scrubber rewrites flipped
// words, a clean of all, a clean and invalidate by range, a trim of one of
// the three and a way-disable walk run with no request at the ports.
// Every counter of every partition must then read 0.
TOP_TEST(counters_silent_maint) {
  const uint32_t kRegScrubCtrl = 0x038, kRegScrubInterval = 0x03C;
  env.apb_write(kRegPfCtrl, 0);
  std::vector<uint8_t> parts = {pick_partition(env)};
  parts.push_back(pick_partition(env, {parts[0]}));
  parts.push_back(pick_partition(env, {parts[0], parts[1]}));
  const uint8_t trimmed = parts[env.rng.below(3)];
  const uint32_t first_set = uint32_t(env.rng.below(1009));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  std::vector<uint64_t> lines;
  for (int n = 0; n < 240; n++) {
    uint64_t addr = line_addr(n % 8, first_set + uint32_t(n / 8) % 16, first_tag + uint32_t(n / 128));
    auto write = make_full_line_write(env.rng, line_of(addr), uint32_t(env.rng.below(16)));
    write->user = parts[n % 3];
    push(env, int(env.rng.below(uint64_t(env.num_ports))), write);
    lines.push_back(addr);
  }
  env.drain();
  env.run(48);
  env.apb_write(kRegCntCtrl, 1);
  env.run(16);

  // Scrub rewrites
  for (size_t n = 0; n < lines.size(); n += 5) flip_data_bits(env, lines[n], int(n & 1), {int(n % 266)});
  env.apb_write(kRegScrubInterval, 0);
  env.apb_write(kRegScrubCtrl, 1);
  env.run(4000);
  env.apb_write(kRegScrubCtrl, 0);
  env.flips.clear();
  if ((env.apb_read(kRegErrCount) & 0xFFFF) == 0)
    Log::error("counters_silent_maint: no corrected error logged, the scrubber rewrote nothing");

  // Clean of all, clean and invalidate by range, trim, way disable
  if (!start(env, kClean, kAll)) Log::error("counters_silent_maint: clean of all refused");
  if (!wait_idle(env, 100000, "clean of all")) return;
  expect_done(env, "clean of all");
  set_range(env, lines[0], lines[0] + 0x3FFF);
  if (!start(env, kCleanInvalidate, kRange)) Log::error("counters_silent_maint: clean and invalidate refused");
  if (!wait_idle(env, 100000, "clean and invalidate by range")) return;
  expect_done(env, "clean and invalidate by range");
  env.apb_write(kRegPartCfg + 8 * uint32_t(trimmed), 4);
  if (!wait_idle(env, 100000, "trim of one partition")) return;
  env.apb_write(kRegWayDisable, 3u << (2 * env.rng.below(8)));
  if (!wait_idle(env, 100000, "way disable")) return;
  expect_done(env, "way disable");
  env.apb_write(kRegWayDisable, 0);
  env.run(100);

  int counted = 0;
  for (int part = 0; part < 16; part++)
    for (int kind = 0; kind < kCntKinds; kind++) {
      uint32_t addr = kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind);
      uint64_t value = env.apb_read(addr) | uint64_t(env.apb_read(addr + 4) & 0xFFFF) << 32;
      if (value && counted++ < 8)
        Log::error("counters_silent_maint: counter %d of partition %d reads %llu after maintenance only", kind, part,
                   (unsigned long long)value);
    }
  const int slice = int(env.rng.below(8));
  if (lines_held(env, slice, trimmed) > 4)
    Log::error("counters_silent_maint: partition %d above its quota of 4 in slice %d after its trim", trimmed, slice);
}

// Ways enabled while an earlier wake is counting restart the count for every
// waking way. Some power groups are enabled first with a wake time of about
// 3,000 cycles, every way a little over half a wake time later. An
// allocating write past the first count but inside the second goes to
// memory, and one after the second is cached.
TOP_TEST(maint_wake_restart) {
  std::set<uint64_t> written;
  env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    written.insert(line_of(addr));
  };
  const uint64_t first_line = pick_region(env, 10) / kLineBytes;
  const int port = int(env.rng.below(uint64_t(env.num_ports)));
  const uint32_t wake = 2800 + uint32_t(env.rng.below(800));
  const uint32_t groups = 1 + uint32_t(env.rng.below(254));
  uint32_t early_ways = 0;
  for (int group = 0; group < 8; group++)
    if ((groups >> group) & 1) early_ways |= 3u << (2 * group);
  auto goes_to_memory = [&](uint64_t line) {
    auto write = make_full_line_write(env.rng, line, uint32_t(env.rng.below(16)));
    push(env, port, write);
    env.run_until([&] { return write->t_done != kNever; }, 5000, "full-line write");
    env.run(400);
    return written.count(line) != 0;
  };

  env.apb_write(kRegWayDisable, 0xFFFF);
  if (!wait_idle(env, 100000, "disable of every way")) return;
  expect_done(env, "disable of every way");
  env.apb_write(kRegPwrWake, wake);

  uint64_t first = env.now();
  env.apb_write(kRegWayDisable, ~early_ways & 0xFFFF);
  env.run(wake / 2 + env.rng.below(200));
  if (!goes_to_memory(first_line)) Log::error("maint_wake_restart: allocating write cached during the first wake");
  uint64_t second = env.now();
  env.apb_write(kRegWayDisable, 0);
  Log::info("maint_wake_restart: wake %u, every way enabled %llu cycles after ways 0x%04x", wake,
            (unsigned long long)(second - first), early_ways);
  if (second - first > wake - 400) Log::error("maint_wake_restart: second enable too late for the case");

  env.run(first + wake + 200 - env.now());
  if (!goes_to_memory(first_line + 1))
    Log::error("maint_wake_restart: allocating write cached after the first wake time, before the restarted one");
  env.run(second + wake + 300 - env.now());
  if (goes_to_memory(first_line + 2)) Log::error("maint_wake_restart: allocating write not cached after the restarted wake");
  env.mem->on_write = nullptr;
}

// Shrinking partition-table writes while a clean of all runs are accepted
// and leave their trims pending. The higher partition is written first, but
// the trims start lowest partition first once the clean is done.
// TRIM_STATUS.PART follows them, neither trim sets DONE, and a START while
// they are pending is refused.
TOP_TEST(trim_pending_order) {
  env.require_invariants = true;
  const int stream_part = pick_partition(env);
  const int first_part = pick_partition(env, {stream_part});
  const int second_part = pick_partition(env, {stream_part, first_part});
  const int low_part = std::min(first_part, second_part), high_part = std::max(first_part, second_part);
  const int low_slice = int(env.rng.below(8));
  const int high_slice = (low_slice + 1 + int(env.rng.below(7))) % 8;
  const uint32_t first_set = uint32_t(env.rng.below(1021));
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const int first_port = int(env.rng.below(uint64_t(env.num_ports)));
  for (uint32_t set = 0; set < 4; set++)
    for (uint32_t tag = 0; tag < 16; tag++) {
      auto low = make_full_line_write(env.rng, line_of(line_addr(low_slice, first_set + set, first_tag + tag)), tag);
      low->user = uint8_t(low_part);
      push(env, (first_port + int(tag)) % env.num_ports, low);
      auto high = make_full_line_write(env.rng, line_of(line_addr(high_slice, first_set + set, first_tag + tag)), tag);
      high->user = uint8_t(high_part);
      push(env, (first_port + int(tag)) % env.num_ports, high);
    }
  stream_writes(env, pick_region(env, 13) / kLineBytes, 2000, stream_part, env.num_ports);
  env.drain();
  env.mem->cfg.aw_stall = 60 + int(env.rng.below(20));

  if (!start(env, kClean, kAll)) Log::error("trim_pending_order: clean of all refused while idle");
  if (env.apb(true, kRegPartWays + 8 * uint32_t(high_part), pick_shrunk_mask(env)).slverr)
    Log::error("trim_pending_order: partition %d write refused", high_part);
  if (env.apb(true, kRegPartWays + 8 * uint32_t(low_part), pick_shrunk_mask(env)).slverr)
    Log::error("trim_pending_order: partition %d write refused", low_part);
  if (!(env.apb_read(kRegTrimStatus) & 1)) Log::error("trim_pending_order: TRIM_STATUS.BUSY clear with two trims pending");
  if (start(env, kInvalidate, kAll)) Log::error("trim_pending_order: START accepted with an operation running");

  std::vector<int> order;
  bool clean_done = false;
  uint64_t until = env.now() + 400000;
  while (env.now() < until) {
    uint32_t maint = env.apb_read(kRegMaintStatus);
    uint32_t trim = env.apb_read(kRegTrimStatus);
    if (maint & kStatusDone) {
      if (clean_done) Log::error("trim_pending_order: MAINT_STATUS.DONE set again while the trims ran");
      clean_done = true;
      env.apb_write(kRegMaintStatus, kStatusDone);
      env.mem->cfg.aw_stall = 0;
    } else if (clean_done && (trim & 1)) {
      int part = int((trim >> 4) & 15);
      if (order.empty() || order.back() != part) order.push_back(part);
    }
    if (!(maint & kStatusBusy)) break;
    env.run(20);
  }
  std::string seen;
  for (int part : order) seen += " " + std::to_string(part);
  Log::info("trim_pending_order: TRIM_STATUS.PART after the clean:%s", seen.c_str());
  if (!clean_done) Log::error("trim_pending_order: the clean of all never set DONE");
  if (env.apb_read(kRegMaintStatus) & kStatusBusy) Log::error("trim_pending_order: still busy at the limit");
  if (order != std::vector<int>{low_part, high_part})
    Log::error("trim_pending_order: trims ran in the order%s, expected %d %d", seen.c_str(), low_part, high_part);
  env.mem->cfg.aw_stall = 0;
}

// A partition holds 512 dirty lines in its one way when that way is
// disabled, and partial writes and reads of those lines from every port race
// the walk. Writes before the walk reaches a set hit and are cleaned by it,
// and later ones go to memory, so every write acknowledged before DONE is in
// memory then and no line is left valid.
TOP_TEST(way_disable_writes) {
  const uint8_t part = pick_partition(env);
  const int way = int(env.rng.below(16));
  const uint32_t first_set = uint32_t(env.rng.below(961));
  const uint32_t tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const int first_port = int(env.rng.below(uint64_t(env.num_ports)));
  env.apb_write(kRegPartWays + 8 * part, 1u << way);
  if (!wait_idle(env, env.maint_limit, "trim walk of the narrowed way mask")) return;

  std::vector<uint64_t> lines;
  std::vector<TxnPtr> writes;
  for (uint32_t set = 0; set < 64; set++)
    for (int slice = 0; slice < 8; slice++) {
      lines.push_back(line_addr(slice, first_set + set, tag));
      auto write = make_full_line_write(env.rng, line_of(lines.back()), uint32_t(env.rng.below(16)));
      write->user = part;
      push(env, (first_port + slice) % env.num_ports, write);
      writes.push_back(write);
    }
  env.drain();

  env.apb_write(kRegWayDisable, 1u << way);
  for (int n = 0; n < 800; n++) {
    uint64_t addr = lines[env.rng.below(lines.size())];
    const uint32_t id = uint32_t(env.rng.below(16));
    TxnPtr txn = n % 4 == 3 ? make_read(addr, 1, 5, kIncr, id)
                            : make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, id);
    txn->user = part;
    txn->delay = int(env.rng.below(4));
    push(env, int(env.rng.below(uint64_t(env.num_ports))), txn);
    if (txn->write) writes.push_back(txn);
  }
  if (!wait_idle(env, 200000, "disable of one way")) return;
  uint64_t done = env.now();
  expect_done(env, "disable of one way");

  // Memory at DONE holds, for every byte, a write that no write completed
  // before DONE follows, or one still in flight then
  std::map<uint64_t, std::vector<const Txn *>> writers;
  for (auto &write : writes) {
    if (write->t_addr >= done) continue;
    for (int n = 0; n <= write->len; n++)
      for (int lane = 0; lane < kBusBytes; lane++)
        if ((write->wstrb[size_t(n)] >> lane) & 1)
          writers[(write->addr & ~uint64_t(kBusBytes - 1)) + uint64_t(n * kBusBytes + lane)].push_back(write.get());
  }
  int stale = 0;
  for (auto &[addr, list] : writers) {
    uint8_t actual = env.image.read(addr);
    bool legal = false;
    for (const Txn *write : list) {
      bool followed = false;
      for (const Txn *other : list) followed |= other->t_done < done && other->t_addr > write->t_done;
      int beat = int((addr - (write->addr & ~uint64_t(kBusBytes - 1))) / kBusBytes);
      legal |= !followed && write->wdata[size_t(beat)][addr % kBusBytes] == actual;
    }
    if (!legal && stale++ < 4)
      Log::error("way_disable_writes: byte 0x%llx is %02x in memory at DONE, not the last acknowledged write",
                 (unsigned long long)addr, actual);
  }
  int racing = 0;
  for (size_t n = lines.size(); n < writes.size(); n++) racing += writes[n]->t_done < done;
  Log::info("way_disable_writes: %zu bytes checked in memory at DONE, %d stale, %d of %zu partial writes done before "
            "DONE",
            writers.size(), stale, racing, writes.size() - lines.size());
  if (racing == 0) Log::error("way_disable_writes: no partial write completed during the walk");

  int valid = 0;
  for (uint64_t addr : lines) valid += find_line(env, addr).way >= 0;
  if (valid) Log::error("way_disable_writes: %d lines of the partition valid after way %d was walked", valid, way);
  if ((env.apb_read(kRegPwrStatus) & 0xFFFF) != 1u << way)
    Log::error("way_disable_writes: WAYS_OFF is not way %d alone", way);
  env.drain();
  env.apb_write(kRegWayDisable, 0);
}

// Maintenance and interrupt registers: read-back of every RW field, START
// with OP 0 or SCOPE above 3 ignored whole without an error, W1S and W1C
// bits, writes to RO registers ignored, and paddr[1:0] ignored
TOP_TEST(registers_maint) {
  struct Rw {
    uint32_t addr, mask;
  } rw[] = {{kRegMaintCtrl, 0x73},      {kRegMaintFirstLo, 0xFFFFFFC0}, {kRegMaintFirstHi, 0xFF},
            {kRegMaintLastLo, 0xFFFFFFC0}, {kRegMaintLastHi, 0xFF},      {kRegMaintPart, 0xF},
            {kRegMaintSetWay, 0x070F03FF}, {kRegIrqEnable, 0x101FF}};
  const uint32_t no_start = ~(1u << 31);
  for (auto &reg : rw) {
    for (uint32_t pattern : {0xFFFFFFFFu & no_start, 0x5A5A5A5Au & no_start, uint32_t(env.rng.u64()) & no_start}) {
      auto write = env.apb(true, reg.addr, pattern);
      uint32_t value = env.apb_read(reg.addr);
      if (write.slverr || value != (pattern & reg.mask))
        Log::error("register 0x%03x reads 0x%08x after writing 0x%08x (pslverr %d), expected 0x%08x", reg.addr, value,
                   pattern, write.slverr, pattern & reg.mask);
    }
  }
  env.apb_write(kRegIrqEnable, 0);

  // START ignored whole
  env.apb_write(kRegMaintCtrl, 0x31);
  for (uint32_t command : {1u << 31 | 0x10u, 1u << 31 | 0x51u, 1u << 31 | 0x73u}) {
    auto write = env.apb(true, kRegMaintCtrl, command);
    env.run(4);
    uint32_t ctrl = env.apb_read(kRegMaintCtrl), status = env.apb_read(kRegMaintStatus);
    if (write.slverr || ctrl != 0x31 || status != 0)
      Log::error("MAINT_CTRL write 0x%08x: pslverr %d, MAINT_CTRL 0x%x, MAINT_STATUS 0x%x, expected ignored whole",
                 command, write.slverr, ctrl, status);
  }

  // W1S reads 0, W1C of a clear bit, RO writes
  struct Quiet {
    uint32_t addr, write, expect;
  } quiet[] = {{kRegErrStatus, 1u << 31, 0}, {kRegCntCtrl, 1, 0}, {kRegMaintStatus, 0x7, 0},
               {kRegIrqStatus, 0x101FF, 0}, {kRegId, 0, 0x4D584C43}, {0x004, 0, 0x0100}, {kRegStatus, 0, 1},
               {kRegPwrStatus, 0xFFFFFFFF, 0}, {kRegTrimStatus, 0xFFFFFFFF, 0}};
  for (auto &reg : quiet) {
    auto write = env.apb(true, reg.addr, reg.write);
    uint32_t value = env.apb_read(reg.addr);
    if (write.slverr || value != reg.expect)
      Log::error("register 0x%03x reads 0x%08x after writing 0x%08x (pslverr %d), expected 0x%08x", reg.addr, value,
                 reg.write, write.slverr, reg.expect);
  }

  // paddr[1:0]
  env.apb_write(kRegMaintPart + 3, 0x9);
  if (env.apb_read(kRegMaintPart + 1) != 0x9)
    Log::error("MAINT_PART written at offset 3 reads 0x%x at offset 1", env.apb_read(kRegMaintPart + 1));
  env.apb_write(kRegMaintCtrl, 0);
}

// One way is disabled while 64 allocating misses of a partition that owns
// only that way wait about 1,500 cycles for memory, with partial writes
// merged into their fills. The walk acts on each line after its fill, so at
// DONE every merged write is in memory and no line is valid.
TOP_TEST(way_disable_pending_fill) {
  const uint8_t part = pick_partition(env);
  const int way = int(env.rng.below(16));
  const uint32_t first_set = uint32_t(env.rng.below(1017));
  const uint32_t tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const std::vector<int> ports = shuffled_ports(env);
  env.apb_write(kRegPartWays + 8 * part, 1u << way);
  if (!wait_idle(env, env.maint_limit, "trim walk of the narrowed way mask")) return;
  env.mem->cfg.latency = 1300 + int(env.rng.below(400));

  std::vector<uint64_t> lines;
  std::set<uint64_t> fetched;
  env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
  for (uint32_t set = 0; set < 8; set++)
    for (int slice = 0; slice < 8; slice++) {
      lines.push_back(line_addr(slice, first_set + set, tag));
      auto read = make_read(lines.back(), 1, 5, kIncr, uint32_t(env.rng.below(16)));
      read->user = part;
      push(env, ports[size_t(slice % 2)], read);
    }
  if (!env.run_until([&] { return fetched.size() >= lines.size(); }, 4000, "memory reads of the fills")) return;
  std::vector<TxnPtr> writes;
  for (size_t n = 0; n < lines.size(); n++) {
    auto write = make_write(env.rng, lines[n] + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
    write->user = part;
    push(env, ports[size_t(2 + n % 2)], write);
    writes.push_back(write);
  }
  env.run(40 + env.rng.below(40));
  env.apb_write(kRegWayDisable, 1u << way);
  if (!wait_idle(env, 200000, "disable of one way with fills pending")) return;
  uint64_t done = env.now();
  expect_done(env, "disable of one way with fills pending");
  env.mem->on_read = nullptr;

  int before = 0, stale = 0;
  for (auto &write : writes) {
    if (write->t_done >= done) continue;
    before++;
    for (int lane = 0; lane < kBusBytes; lane++) {
      if (!((write->wstrb[0] >> lane) & 1)) continue;
      uint64_t addr = (write->addr & ~uint64_t(kBusBytes - 1)) + uint64_t(lane);
      if (env.image.read(addr) != write->wdata[0][size_t(lane)] && stale++ < 4)
        Log::error("way_disable_pending_fill: byte 0x%llx is %02x in memory at DONE, written %02x and acknowledged at "
                   "%llu",
                   (unsigned long long)addr, env.image.read(addr), write->wdata[0][size_t(lane)],
                   (unsigned long long)write->t_done);
    }
  }
  Log::info("way_disable_pending_fill: %d of %zu merged writes acknowledged before DONE, %d stale bytes", before,
            writes.size(), stale);
  if (before == 0) Log::error("way_disable_pending_fill: no write completed before DONE, the case was not reached");
  for (int slice = 0; slice < 8; slice++)
    if (int held = lines_held(env, slice, -1))
      Log::error("way_disable_pending_fill: slice %d holds %d lines after the walk", slice, held);
  if ((env.apb_read(kRegPwrStatus) & 0xFFFF) != 1u << way)
    Log::error("way_disable_pending_fill: WAYS_OFF is not way %d", way);
  env.drain();
  env.mem->cfg.latency = 160;
  env.apb_write(kRegWayDisable, 0);
}

// A clean and invalidate by range, then by partition, started while 64
// allocating misses wait 1,500 cycles for memory with partial writes merged
// into their fills. Each line is acted on after its fill, so at DONE every
// merged write acknowledged before it is in memory and no line is valid.
TOP_TEST(maint_pending_fill) {
  const uint8_t part = pick_partition(env);
  const std::vector<int> ports = shuffled_ports(env);
  const uint32_t first_tag = 0x2000 + uint32_t(env.rng.below(0x10000));
  const bool range_first = env.rng.pct(50);
  env.mem->cfg.latency = 1300 + int(env.rng.below(400));
  for (int round = 0; round < 2; round++) {
    const Scope scope = (round == 0) == range_first ? kRange : kPartition;
    const uint32_t tag = first_tag + uint32_t(round);
    const uint32_t first_set = uint32_t(env.rng.below(1017));
    std::vector<uint64_t> lines;
    std::set<uint64_t> fetched;
    env.mem->on_read = [&](int, uint64_t line, uint64_t) { fetched.insert(line); };
    for (uint32_t set = 0; set < 8; set++)
      for (int slice = 0; slice < 8; slice++) {
        lines.push_back(line_addr(slice, first_set + set, tag));
        auto read = make_read(lines.back(), 1, 5, kIncr, uint32_t(env.rng.below(16)));
        read->user = part;
        push(env, ports[size_t(slice % 2)], read);
      }
    if (!env.run_until([&] { return fetched.size() >= lines.size(); }, 4000, "memory reads of the fills")) return;
    std::vector<TxnPtr> writes;
    for (size_t n = 0; n < lines.size(); n++) {
      auto write = make_write(env.rng, lines[n] + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
      write->user = part;
      push(env, ports[size_t(2 + n % 2)], write);
      writes.push_back(write);
    }
    env.run(40 + env.rng.below(40));
    set_range(env, line_addr(0, first_set, tag) & ~uint64_t(0x1FF), line_addr(0, first_set + 7, tag) | 0x1C0);
    env.apb_write(kRegMaintPart, part);
    if (!start(env, kCleanInvalidate, scope)) Log::error("maint_pending_fill: clean and invalidate refused");
    if (!wait_idle(env, 200000, "clean and invalidate with fills pending")) return;
    uint64_t done = env.now();
    expect_done(env, "clean and invalidate with fills pending");
    env.mem->on_read = nullptr;

    int before = 0, stale = 0, valid = 0;
    for (auto &write : writes) {
      if (write->t_done >= done) continue;
      before++;
      for (int lane = 0; lane < kBusBytes; lane++) {
        uint64_t addr = (write->addr & ~uint64_t(kBusBytes - 1)) + uint64_t(lane);
        if (((write->wstrb[0] >> lane) & 1) && env.image.read(addr) != write->wdata[0][size_t(lane)] && stale++ < 4)
          Log::error("maint_pending_fill scope %d: byte 0x%llx is %02x in memory at DONE, written %02x", int(scope),
                     (unsigned long long)addr, env.image.read(addr), write->wdata[0][size_t(lane)]);
      }
    }
    for (uint64_t addr : lines) valid += find_line(env, addr).way >= 0;
    Log::info("maint_pending_fill scope %d: %d of %zu merged writes acknowledged before DONE, %d stale bytes, %d lines "
              "valid",
              int(scope), before, writes.size(), stale, valid);
    if (before == 0) Log::error("maint_pending_fill scope %d: no write completed before DONE", int(scope));
    if (valid)
      Log::error("maint_pending_fill scope %d: %d lines valid after the clean and invalidate", int(scope), valid);
    env.drain();
  }
  env.mem->cfg.latency = 160;
}

// Reset during a trim walk under traffic. Afterwards the partition table,
// TRIM_STATUS and MAINT_STATUS hold their reset values, and a shrinking
// write then runs a trim to its end.
TOP_TEST(reset_mid_trim) {
  const uint8_t part = pick_partition(env);
  const uint64_t base = pick_region(env, 14);
  stream_writes(env, base / kLineBytes, 1500, part, env.num_ports);
  env.drain();
  random_traffic(env, 300, base, 0x20000);
  env.run(50 + env.rng.below(100));
  env.apb_write(kRegPartWays + 8 * part, pick_shrunk_mask(env));
  env.run(8);
  if (!(env.apb_read(kRegTrimStatus) & 1)) Log::error("reset_mid_trim: TRIM_STATUS.BUSY clear after a shrinking write");
  env.run(300 + env.rng.below(300));
  if (!(env.apb_read(kRegTrimStatus) & 1)) Log::error("reset_mid_trim: the trim ended before the reset");
  env.reset(2 + int(env.rng.below(8)));
  env.wait_init();

  struct Expect {
    uint32_t addr, value;
  } values[] = {{kRegPartWays + 8 * part, 0xFFFF}, {kRegPartCfg + 8 * part, 16384}, {kRegTrimStatus, 0},
                {kRegMaintStatus, 0}};
  for (auto &expect : values)
    if (env.apb_read(expect.addr) != expect.value)
      Log::error("reset_mid_trim: register 0x%03x reads 0x%x after reset, expected 0x%x", expect.addr,
                 env.apb_read(expect.addr), expect.value);

  env.require_invariants = true;
  stream_writes(env, pick_region(env, 15) / kLineBytes, 600, part, env.num_ports);
  env.drain();
  env.apb_write(kRegPartWays + 8 * part, pick_shrunk_mask(env));
  if (!wait_idle(env, 200000, "trim after the reset")) return;
  if (env.apb_read(kRegMaintStatus) & kStatusDone) Log::error("reset_mid_trim: a trim set MAINT_STATUS.DONE");
}

namespace {

// LARGE RANGES
constexpr uint64_t kCacheLines = 131072;
constexpr uint64_t kRangeWalkLimit = 40000;   // a walk of every set under this traffic takes about 6,300 cycles

struct RangeLines {
  uint64_t first, last;              // addresses of the first and last line of the range
  std::vector<uint64_t> inside, outside;
};

RangeLines pick_range(Env &env) {
  RangeLines range;
  range.first = 0x40000000ULL + env.rng.below(0x40000) * kLineBytes;
  range.last = range.first + (4 * kCacheLines - 1) * kLineBytes;
  std::set<uint64_t> used;
  auto take = [&](std::vector<uint64_t> &list, uint64_t addr) {
    if (used.insert(addr).second) list.push_back(addr);
  };
  take(range.inside, range.first);
  take(range.inside, range.last);
  take(range.outside, range.first - kLineBytes);
  take(range.outside, range.last + kLineBytes);
  while (range.inside.size() < 256) take(range.inside, range.first + env.rng.below(4 * kCacheLines) * kLineBytes);
  while (range.outside.size() < 64) {
    uint64_t offset = (1 + env.rng.below(kCacheLines)) * kLineBytes;
    take(range.outside, env.rng.pct(50) ? range.first - offset : range.last + offset);
  }
  return range;
}

// Full-line writes of every line, which leave them all dirty
std::map<uint64_t, TxnPtr> dirty_all(Env &env, const RangeLines &range, const char *what) {
  std::map<uint64_t, TxnPtr> writes;
  for (auto *list : {&range.inside, &range.outside})
    for (uint64_t addr : *list) {
      auto write = make_full_line_write(env.rng, line_of(addr), uint32_t(env.rng.below(16)));
      push(env, int(env.rng.below(env.num_ports)), write);
      writes[addr] = write;
    }
  env.drain();
  int clean = 0;
  for (auto &[addr, write] : writes) clean += !find_line(env, addr).dirty;
  if (clean) Log::error("%s: %d of %zu lines not dirty after their writes", what, clean, writes.size());
  return writes;
}

}  // namespace

// An address range four times the cache size, placed at a random line, runs
// as a walk. A clean and a clean and invalidate, in random order, start
// while partial writes and reads race to lines inside and outside the range.
// At DONE every line of the range that no racing write touched is in memory,
// and it is valid and clean after the clean and invalid after the clean and
// invalidate. Lines outside the range stay valid and dirty. An invalidate
// follows with traffic only outside the range. It writes nothing back, the
// lines of the range read what memory held, and those outside stay dirty.
TOP_TEST(maint_range_large) {
  RangeLines range = pick_range(env);
  set_range(env, range.first, range.last);
  Log::info("maint_range_large: lines 0x%llx to 0x%llx", (unsigned long long)line_of(range.first),
            (unsigned long long)line_of(range.last));
  const bool clean_first = env.rng.pct(50);

  for (int round = 0; round < 2; round++) {
    const Op op = (round == 0) == clean_first ? kClean : kCleanInvalidate;
    const char *what = op == kClean ? "clean of a large range" : "clean and invalidate of a large range";
    auto writes = dirty_all(env, range, what);

    // Racing writes and reads on both sides of the range edges. A read after
    // the walk has passed may install a line again, so read lines are left
    // out of the state checks like written ones.
    std::set<uint64_t> raced;
    for (int n = 0; n < 400; n++) {
      bool in = env.rng.pct(50);
      const auto &list = in ? range.inside : range.outside;
      uint64_t addr = list[env.rng.below(list.size())];
      TxnPtr txn;
      raced.insert(addr);
      if (env.rng.pct(50)) {
        txn = make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(env.rng.below(16)));
      } else {
        txn = make_read(addr, int(env.rng.below(2)), 5, kIncr, uint32_t(env.rng.below(16)));
        txn->cache = env.rng.pct(50) ? 0xF : 0x2;
      }
      txn->delay = int(env.rng.below(30));
      push(env, int(env.rng.below(env.num_ports)), txn);
    }
    env.run(100);
    uint64_t begin = start_cycle(env);
    if (!start(env, op, kRange)) Log::error("%s: refused while idle", what);
    if (!wait_idle(env, kRangeWalkLimit, what)) return;
    Log::info("%s: DONE %llu cycles after the start", what, (unsigned long long)(env.now() - begin));
    expect_done(env, what);

    std::vector<TxnPtr> quiet;
    int wrong_inside = 0, wrong_outside = 0;
    for (uint64_t addr : range.inside) {
      if (raced.count(addr)) continue;
      quiet.push_back(writes[addr]);
      Placement place = find_line(env, addr);
      bool right = op == kClean ? place.way >= 0 && !place.dirty : place.way < 0;
      if (!right && wrong_inside++ < 4)
        Log::error("%s: line 0x%llx of the range is %s at DONE", what, (unsigned long long)line_of(addr),
                   place.way < 0 ? "invalid" : place.dirty ? "valid and dirty" : "valid and clean");
    }
    for (uint64_t addr : range.outside) {
      if (raced.count(addr)) continue;
      Placement place = find_line(env, addr);
      if ((place.way < 0 || !place.dirty) && wrong_outside++ < 4)
        Log::error("%s: line 0x%llx outside the range is %s at DONE", what, (unsigned long long)line_of(addr),
                   place.way < 0 ? "invalid" : "clean");
    }
    if (wrong_inside || wrong_outside)
      Log::error("%s: %d lines of the range and %d outside it in the wrong state", what, wrong_inside, wrong_outside);
    if (check_in_memory(env, quiet, begin, what) == 0) Log::error("%s: no line of the range was left quiet", what);
    env.drain();
  }

  // Invalidate with traffic only outside the range
  dirty_all(env, range, "invalidate of a large range");
  std::set<uint64_t> inside_lines;
  std::map<uint64_t, std::array<uint8_t, kLineBytes>> before;
  for (uint64_t addr : range.inside) {
    inside_lines.insert(line_of(addr));
    for (int b = 0; b < kLineBytes; b++) before[line_of(addr)][size_t(b)] = env.image.read(addr + uint64_t(b));
  }
  int written_back = 0;
  env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    written_back += int(inside_lines.count(line_of(addr)));
  };
  for (int n = 0; n < 300; n++) {
    uint64_t addr = range.outside[env.rng.below(range.outside.size())];
    auto txn = env.rng.pct(50) ? make_write(env.rng, addr + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(n & 15))
                               : make_read(addr, 1, 5, kIncr, uint32_t(n & 15));
    txn->delay = int(env.rng.below(30));
    push(env, int(env.rng.below(env.num_ports)), txn);
  }
  env.run(100);
  if (!start(env, kInvalidate, kRange)) Log::error("invalidate of a large range: refused while idle");
  if (!wait_idle(env, kRangeWalkLimit, "invalidate of a large range")) return;
  expect_done(env, "invalidate of a large range");
  env.drain();
  env.mem->on_write = nullptr;
  if (written_back) Log::error("invalidate of a large range: %d lines of the range written to memory", written_back);

  int valid = 0, lost = 0;
  for (uint64_t addr : range.inside) valid += find_line(env, addr).way >= 0;
  for (uint64_t addr : range.outside) lost += !find_line(env, addr).dirty;
  if (valid) Log::error("invalidate of a large range: %d of %zu lines of the range still valid", valid, range.inside.size());
  if (lost) Log::error("invalidate of a large range: %d lines outside the range not valid and dirty", lost);

  // The discarded data reads back as memory held it
  for (auto &[line, data] : before) env.model.add_maybe(line, ~0ULL, data, env.now(), env.now());
  std::vector<TxnPtr> reads;
  for (uint64_t addr : range.inside) {
    auto read = make_read(addr, 1, 5, kIncr, uint32_t(reads.size() & 15));
    read->cache = 0x2;
    push(env, int(reads.size() % 4), read);
    reads.push_back(read);
  }
  env.drain();
  int stale = 0;
  for (auto &read : reads) {
    if (read->rdata.size() != 2) continue;
    for (int b = 0; b < kLineBytes; b++) {
      uint8_t seen = read->rdata[size_t(b / kBusBytes)][size_t(b % kBusBytes)];
      uint8_t held = before[line_of(read->addr)][size_t(b)];
      if (seen == held) continue;
      if (stale++ < 4)
        Log::error("invalidate of a large range: line 0x%llx byte %d reads %02x, memory held %02x",
                   (unsigned long long)line_of(read->addr), b, seen, held);
      break;
    }
  }
}
