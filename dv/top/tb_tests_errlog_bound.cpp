#include <algorithm>
#include <vector>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kRegErrAddrHi = 0x098;
constexpr uint32_t kRegTrimStatus = 0x048;
constexpr uint32_t kIrqAll = 0x101FF;
constexpr int kKinds = 9;
constexpr int kWriteBackResp = 8;
constexpr uint8_t kOneWay = 12;   // partition with way 0 only, for certain victims
constexpr int kReads = 64;        // line reads sent per round, more than a slice has MSHRs
constexpr size_t kMinQueued = 32;   // reads that must wait at memory for the case to count
constexpr int kRounds = 6;
constexpr uint32_t kMaintClean = 1;   // OP 1, SCOPE 0 (address range)

enum class Shown { kIrqStatus, kCount, kRecord };
const char *const kShownNames[] = {"IRQ_STATUS", "ERR_COUNT[8]", "ERR_STATUS record"};

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

TxnPtr line_write(Env &env, uint64_t addr, uint8_t part, uint32_t id) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->cache = 0xF;
  write->user = part;
  return write;
}

TxnPtr line_read(uint64_t addr, uint32_t id) {
  auto read = make_read(addr, 1, 5, kIncr, id);
  read->cache = 0xF;
  return read;
}

void check_record(Env &env, const char *test, uint64_t victim) {
  uint32_t status = env.apb_read(kRegErrStatus);
  uint64_t logged = env.apb_read(kRegErrAddrLo) & ~0x1Fu;
  logged |= uint64_t(env.apb_read(kRegErrAddrHi) & 0xFF) << 32;
  uint32_t where = env.apb_read(kRegErrLoc);
  uint32_t info = env.apb_read(kRegErrInfo);
  uint32_t set = uint32_t(victim >> 9) & 0x3FF;
  int slice = slice_of(victim, env.hash_plain);
  if (int((status >> 8) & 15) != kWriteBackResp || logged != victim || (where & 0x3FF) != set ||
      int((where >> 24) & 7) != slice || ((info >> 16) & 3) != kSlverr)
    Log::error("%s: record kind %u address 0x%llx set 0x%x slice %u response %u, expected kind 8 address 0x%llx set "
               "0x%x slice %d response 2",
               test, (status >> 8) & 15, (unsigned long long)logged, where & 0x3FF, (where >> 24) & 7,
               (info >> 16) & 3, (unsigned long long)victim, set, slice);
}

// WRITE-BACK ERROR BEHIND READ DATA
// A dirty victim of slice k is evicted into a write-back that memory answers
// with SLVERR. Memory holds R and B on the slice's port until 32 or more line
// reads of read_slice wait there, then sends them back to back and the B
// with the first beat, or in odd rounds some beats later. The log register
// of the round is polled from the B handshake and must show the error by
// the bound with its allowance of one cycle per R beat of slice k since the
// handshake. A clean of the victim's line by address range can take the
// eviction's place.
void write_back_behind_reads(Env &env, const char *test, bool same_slice, bool by_clean = false) {
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kPartTable + 8 * kOneWay, 0x0001);
  if (!env.run_until([&] { return !(env.apb_read(kRegTrimStatus) & 1); }, env.maint_limit, "trim walk"))
    return;
  env.apb_write(kRegIrqStatus, kIrqAll);
  env.apb_write(kRegErrStatus, 1u << 31 | 1);

  const uint32_t tag_base = 0x5100 + uint32_t(env.rng.below(0x400)) * 16;
  uint64_t worst = 0, most_beats = 0;
  for (int round = 0; round < kRounds; round++) {
    Shown shown = Shown(round % 3);
    const int slice = int(env.rng.below(8));
    const int read_slice = same_slice ? slice : slice ^ 1;
    const int port = slice / 2;
    const uint32_t victim_set = uint32_t(env.rng.below(1024));
    const uint32_t tag = tag_base + uint32_t(round);
    uint64_t victim = line_addr(slice, victim_set, tag);

    // Dirty victim
    push(env, int(env.rng.below(uint64_t(env.num_ports))), line_write(env, victim, kOneWay, 1));
    env.drain();
    env.apb_write(kRegIrqStatus, kIrqAll);
    env.apb_write(kRegErrStatus, 1);
    uint32_t count_before = err_count(env, kWriteBackResp);

    // Reads and the eviction held at memory
    env.mem->regions.push_back({victim, victim + kLineBytes, kSlverr, false, true});
    env.mem->cfg.r_hold |= 1u << port;
    env.mem->cfg.b_hold |= 1u << port;
    size_t errors_before = env.write_back_errors.size();
    if (by_clean) {
      env.apb_write(kMaintFirstLo, uint32_t(victim));
      env.apb_write(kMaintFirstHi, uint32_t(victim >> 32));
      env.apb_write(kMaintLastLo, uint32_t(victim));
      env.apb_write(kMaintLastHi, uint32_t(victim >> 32));
      env.apb_write(kMaintCtrl, 0x80000000u | kMaintClean);
    } else {
      uint64_t evicting = line_addr(slice, victim_set, tag ^ 0x80000);
      push(env, int(env.rng.below(uint64_t(env.num_ports))), line_write(env, evicting, kOneWay, 2));
    }
    const uint32_t first_set = uint32_t(env.rng.below(1024));
    for (int n = 0; n < kReads; n++) {
      uint32_t set = (first_set + uint32_t(n)) & 0x3FF;
      if (set == victim_set) set = (set + kReads) & 0x3FF;
      push(env, n % env.num_ports, line_read(line_addr(read_slice, set, tag), uint32_t(n & 15)));
    }
    if (!env.run_until([&] { return env.mem->responses_waiting(port) > 0; }, 20000, "the failing write-back's data"))
      return;
    size_t queued = 0;
    for (int wait = 0; wait < 100; wait++) {
      queued = env.mem->reads_waiting(port);
      env.run(64);
      if (env.mem->reads_waiting(port) == queued) break;
    }
    env.run(uint64_t(env.mem->cfg.latency + env.mem->cfg.latency_jitter) + 8);
    queued = env.mem->reads_waiting(port);
    if (queued < kMinQueued) {
      Log::error("%s: round %d, only %zu reads of slice %d wait at memory port %d, %zu needed", test, round, queued,
                 read_slice, port, kMinQueued);
      return;
    }

    // Release, with the B a few beats into the stream in odd rounds
    uint64_t b_delay = round % 2 ? env.rng.below(2 * queued - 8) : 0;
    uint64_t beats_at_release = env.slice_read_beats(read_slice);
    env.mem->cfg.r_hold &= ~(1u << port);
    env.run(b_delay);
    env.mem->cfg.b_hold &= ~(1u << port);
    Env::WriteBackError error{};
    bool found = env.run_until(
        [&] {
          for (size_t n = errors_before; n < env.write_back_errors.size(); n++)
            if (env.write_back_errors[n].line == line_of(victim)) {
              error = env.write_back_errors[n];
              return true;
            }
          return false;
        },
        2000, "the memory B of the failing write-back");
    if (!found) return;
    env.mem->regions.clear();

    // Poll from the B handshake
    uint64_t latency = kNever, allowance = 0;
    for (;;) {
      uint32_t value = 0;
      bool hit = false;
      switch (shown) {
        case Shown::kIrqStatus:
          value = env.apb_read(kRegIrqStatus);
          hit = (value >> kWriteBackResp) & 1;
          break;
        case Shown::kCount:
          value = err_count(env, kWriteBackResp);
          hit = value > count_before;
          break;
        case Shown::kRecord:
          value = env.apb_read(kRegErrStatus);
          hit = (value & 1) && int((value >> 8) & 15) == kWriteBackResp;
          break;
      }
      uint64_t sampled = env.now() - 1;
      uint64_t deadline = env.log_deadline(error);
      allowance = deadline - error.time - Env::kLogCycles;
      if (hit) {
        latency = sampled > error.time ? sampled - error.time : 0;
        break;
      }
      if (sampled >= deadline) {
        Log::error("%s: round %d, %s reads 0x%x %llu cycles after the memory B of slice %d, bound %llu with %llu R "
                   "beats of the slice since the B",
                   test, round, kShownNames[int(shown)], value, (unsigned long long)(sampled - error.time), slice,
                   (unsigned long long)(deadline - error.time), (unsigned long long)allowance);
        break;
      }
    }
    if (latency != kNever && shown == Shown::kRecord) check_record(env, test, victim);

    // The case needs the stream to have run beside the B
    uint64_t stream_end = error.time + 2 * queued - b_delay;
    if (env.now() < stream_end) env.run(stream_end - env.now());
    uint64_t streamed = env.slice_read_beats(read_slice) - beats_at_release;
    if (streamed < 2 * queued)
      Log::error("%s: round %d, %llu R beats of slice %d followed the release back to back, %zu were waiting", test,
                 round, (unsigned long long)streamed, read_slice, 2 * queued);
    if (latency != kNever) {
      worst = std::max(worst, latency);
      most_beats = std::max(most_beats, allowance);
      Log::info("%s: round %d, slice %d, B %llu beats into %zu, kind 8 in %s %llu cycles after the memory B, "
                "%llu R beats of slice %d meanwhile",
                test, round, slice, (unsigned long long)b_delay, 2 * queued, kShownNames[int(shown)],
                (unsigned long long)latency, (unsigned long long)allowance, slice);
    }

    env.drain();
    env.run(64);
    if (by_clean) {
      if (!env.run_until([&] { return !(env.apb_read(kMaintStatus) & 1); }, env.maint_limit, "the clean")) return;
      uint32_t status = env.apb_read(kMaintStatus);
      if ((status & 6) != 6) Log::error("%s: round %d, MAINT_STATUS 0x%x after a failed clean", test, round, status);
      env.apb_write(kMaintStatus, 6);
    }
    uint32_t added = err_count(env, kWriteBackResp) - count_before;
    if (added != 1) Log::error("%s: round %d, ERR_COUNT[8] rose by %u, expected 1", test, round, added);
  }

  for (int kind = 0; kind < kKinds; kind++)
    if (kind != kWriteBackResp && err_count(env, kind))
      Log::error("%s: ERR_COUNT[%d] is %u, expected 0", test, kind, err_count(env, kind));
  Log::info("%s: longest %llu cycles from the memory B, at most %llu R beats of the slice behind it", test,
            (unsigned long long)worst, (unsigned long long)most_beats);
}

}  // namespace

TOP_TEST(errlog_write_back_behind_reads) { write_back_behind_reads(env, "errlog_write_back_behind_reads", true); }

// The reads belong to the other slice of the same memory port, so the
// write-back error has no allowance.
TOP_TEST(errlog_write_back_beside_reads) { write_back_behind_reads(env, "errlog_write_back_beside_reads", false); }

TOP_TEST(errlog_clean_write_back_behind_reads) {
  write_back_behind_reads(env, "errlog_clean_write_back_behind_reads", true, true);
}

// BOUND FOR A QUIET SLICE UNDER A FLOOD
// The other seven slices keep reading halves with one flipped check bit from
// every port, so that corrected errors reach the log from several slices in
// most cycles. Probes of kinds 1, 6 and 7, one at a time, come from the
// eighth slice, which has no other error waiting, and ERR_COUNT or
// IRQ_STATUS must show each within 32 cycles of the R beat or B that shows
// it at a port.
TOP_TEST(errlog_quiet_slice_bound) {
  constexpr int kCleanUncorr = 1, kFillResp = 6, kWriteThruResp = 7;
  constexpr int kCheckBit = 256;   // check bit j is bit 256 + j of the stored word
  constexpr int kProbeRounds = 12;
  const char *const test = "errlog_quiet_slice_bound";
  env.apb_write(kRegPfCtrl, 0);
  const int quiet = int(env.rng.below(8));
  const uint32_t tag = 0x6200 + uint32_t(env.rng.below(0x400)) * 8;
  uint32_t next_set[8];
  for (auto &set : next_set) set = uint32_t(env.rng.below(1024));
  auto take = [&](int slice) { return line_addr(slice, next_set[slice]++ & 0x3FF, tag); };
  auto port = [&] { return int(env.rng.below(uint64_t(env.num_ports))); };

  // Background lines with one flipped check bit
  std::vector<uint64_t> background;
  for (int slice = 0; slice < 8; slice++)
    for (int n = 0; slice != quiet && n < 4; n++) background.push_back(take(slice));
  for (size_t n = 0; n < background.size(); n++) push(env, port(), line_read(background[n], uint32_t(n & 15)));

  // Probe lines of the quiet slice, clean ones with two flipped bits in half 0
  std::vector<int> kinds;
  std::vector<uint64_t> probes;
  for (int round = 0; round < kProbeRounds; round++) {
    static const int kProbeKinds[] = {kCleanUncorr, kFillResp, kWriteThruResp};
    kinds.push_back(kProbeKinds[round % 3]);
    probes.push_back(take(quiet));
    if (kinds.back() == kCleanUncorr) push(env, port(), line_read(probes.back(), uint32_t(round & 15)));
  }
  env.drain();
  for (uint64_t addr : background)
    if (!flip_data_bits(env, addr, int(env.rng.below(2)), {kCheckBit + int(env.rng.below(10))})) return;
  for (int round = 0; round < kProbeRounds; round++)
    if (kinds[round] == kCleanUncorr) {
      int first = int(env.rng.below(10));
      if (!flip_data_bits(env, probes[round], 0, {kCheckBit + first, kCheckBit + (first + 1) % 10})) return;
    }
  env.apb_write(kRegIrqStatus, kIrqAll);
  env.apb_write(kRegErrStatus, 1u << 31 | 1);

  uint32_t id = 0;
  uint64_t worst = 0, corrected = 0;
  for (int round = 0; round < kProbeRounds; round++) {
    int kind = kinds[round];
    bool by_count = (round / 3) % 2 == 0;

    // Flood running before the probe
    for (int n = 0; n < 96; n++) {
      push(env, port(), line_read(background[env.rng.below(background.size())], id++ & 15));
      corrected++;
    }
    env.run(8 + env.rng.below(24));
    env.apb_write(kRegIrqStatus, 1u << kind);
    uint32_t count_before = err_count(env, kind);

    TxnPtr probe;
    uint64_t addr = probes[round];
    if (kind == kWriteThruResp) {
      env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, false, true});
      probe = make_write(env.rng, addr + 8 * env.rng.below(8), 0, 3, kIncr, id++ & 15);
      probe->cache = 0x2;
    } else {
      if (kind == kFillResp) env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, true, false});
      probe = make_read(addr, 0, 5, kIncr, id++ & 15);
      probe->cache = kind == kFillResp ? 0xF : 0x2;
    }
    push(env, port(), probe);
    auto transfer = [&] { return kind == kWriteThruResp ? probe->t_done : probe->t_first_r; };
    if (!env.run_until([&] { return transfer() != kNever; }, 20000, "the probe's transfer")) return;

    uint64_t event = transfer();
    for (;;) {
      uint32_t value = by_count ? err_count(env, kind) : env.apb_read(kRegIrqStatus);
      bool hit = by_count ? value > count_before : ((value >> kind) & 1);
      uint64_t sampled = env.now() - 1;
      if (hit) {
        worst = std::max(worst, sampled > event ? sampled - event : 0);
        break;
      }
      if (sampled >= event + Env::kLogCycles) {
        Log::error("%s: round %d, kind %d from slice %d, %s reads 0x%x %llu cycles after the port transfer", test,
                   round, kind, quiet, by_count ? "ERR_COUNT" : "IRQ_STATUS", value,
                   (unsigned long long)(sampled - event));
        break;
      }
    }
    env.drain();
    env.mem->regions.clear();
  }

  // Exact counts
  env.run(600);
  // A failing fill counts once for each of its two beats
  uint32_t expected[kKinds] = {uint32_t(corrected), kProbeRounds / 3, 0, 0, 0, 0, 2 * kProbeRounds / 3,
                               kProbeRounds / 3, 0};
  for (int kind = 0; kind < kKinds; kind++)
    if (err_count(env, kind) != expected[kind])
      Log::error("%s: ERR_COUNT[%d] is %u, expected %u", test, kind, err_count(env, kind), expected[kind]);
  Log::info("%s: quiet slice %d, longest %llu cycles from the port transfer under %llu corrected errors", test, quiet,
            (unsigned long long)worst, (unsigned long long)corrected);
}

// RECORD AFTER RESET
// Every error-log and interrupt-status register reads 0 on leaving reset,
// first from random initial state, then after a reset that follows a fill
// error whose record has every field set (DECERR, slice and set above 0,
// address bit 39 set).
TOP_TEST(errlog_reset_record) {
  const char *const test = "errlog_reset_record";
  const uint32_t registers[] = {kRegErrStatus, kRegErrAddrLo, kRegErrAddrHi, kRegErrLoc, kRegErrInfo, kRegIrqStatus};
  auto check = [&](const char *when) {
    for (uint32_t reg : registers)
      if (uint32_t value = env.apb_read(reg)) Log::error("%s: register 0x%03x reads 0x%x %s", test, reg, value, when);
    for (int kind = 0; kind < kKinds; kind++)
      if (uint32_t count = err_count(env, kind)) Log::error("%s: ERR_COUNT[%d] is %u %s", test, kind, count, when);
  };
  check("after power-up");

  uint64_t addr = line_addr(1 + int(env.rng.below(7)), 1 + uint32_t(env.rng.below(1023)),
                            0x100000 | uint32_t(env.rng.below(0x1000)));
  env.mem->regions.push_back({addr, addr + kLineBytes, kDecerr, true, false});
  push(env, int(env.rng.below(uint64_t(env.num_ports))), line_read(addr, 3));
  env.drain();
  env.run(100);
  env.mem->regions.clear();
  uint32_t status = env.apb_read(kRegErrStatus);
  if (status != (6u << 8 | 1) || err_count(env, 6) != 2 || !env.apb_read(kRegErrAddrHi) || !env.apb_read(kRegErrLoc))
    Log::error("%s: fill DECERR left ERR_STATUS 0x%x, ERR_COUNT[6] %u", test, status, err_count(env, 6));

  env.reset(6);
  env.wait_init();
  check("after a reset that followed a fill error");
}
