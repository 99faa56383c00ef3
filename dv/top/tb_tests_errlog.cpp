#include <functional>
#include <vector>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kIrqAll = 0x101FF;
constexpr uint64_t kLogBound = 32;   // cycles from the port transfer to the log
constexpr uint8_t kOneWay = 12;      // partition with way 0 only, for certain victims

enum class Shown { kIrqStatus, kCount, kRecord };
const char *const kShownNames[] = {"IRQ_STATUS", "ERR_COUNT", "ERR_STATUS record"};

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

TxnPtr half_read(uint64_t addr, int half, uint32_t id) {
  auto read = make_read(addr + 32 * uint64_t(half), 0, 5, kIncr, id);
  read->cache = 0x2;
  return read;
}

TxnPtr full_write(Env &env, uint64_t addr, uint8_t part, uint32_t id) {
  auto write = make_full_line_write(env.rng, line_of(addr), id);
  write->cache = 0xF;
  write->user = part;
  return write;
}

// Another line of the same slice and set
uint64_t same_set(Env &env, uint64_t addr) {
  int slice = slice_of(addr, env.hash_plain);
  return line_addr(slice, uint32_t(addr >> 9) & 0x3FF, (uint32_t(addr >> 19) & 0x1FFFFF) ^ 0x40);
}

// Steps one cycle at a time until the transfer that shows the error, and
// returns its cycle
uint64_t wait_event(Env &env, const std::function<uint64_t()> &time, const char *what) {
  for (int cycle = 0; cycle < 20000; cycle++) {
    if (time() != kNever) return time();
    env.step();
  }
  Log::error("errlog_latency: %s never happened", what);
  return kNever;
}

// One error of the kind on a line of its own; returns the cycle of the
// transfer that shows it at a port
using Raise = std::function<uint64_t(Env &, uint64_t addr)>;

constexpr int kLineRecord = -1;   // line address with bit 5 clear
constexpr int kNoAddress = -2;    // set only

struct LogCase {
  int kind;
  const char *name;
  int half;   // half named by the record, or one of the two above
  Raise raise;
};

// Address and location fields of the first-error record for its kind
void check_record(Env &env, const LogCase &item, uint64_t addr) {
  uint64_t logged = env.apb_read(kRegErrAddrLo) & ~0x1Fu;
  logged |= uint64_t(env.apb_read(kRegErrAddrLo + 4) & 0xFF) << 32;
  uint32_t where = env.apb_read(kRegErrLoc);
  uint32_t info = env.apb_read(kRegErrInfo);
  uint64_t expected = kNever;
  if (item.half >= 0) expected = (addr & ~uint64_t(kLineBytes - 1)) + 32 * uint64_t(item.half);
  if (item.half == kLineRecord) expected = addr & ~uint64_t(kLineBytes - 1);
  if (item.half == kNoAddress) expected = 0;
  if (logged != expected)
    Log::error("errlog_latency: %s logged address 0x%llx, expected 0x%llx", item.name, (unsigned long long)logged,
               (unsigned long long)expected);
  int slice = slice_of(addr, env.hash_plain);
  uint32_t set = uint32_t(addr >> 9) & 0x3FF;
  if ((where & 0x3FF) != set || int((where >> 24) & 7) != slice)
    Log::error("errlog_latency: %s logged set 0x%x slice %u, expected set 0x%x slice %d", item.name, where & 0x3FF,
               (where >> 24) & 7, set, slice);
  if (item.half >= 0 && int((where >> 28) & 1) != item.half)
    Log::error("errlog_latency: %s logged half %u, expected %d", item.name, (where >> 28) & 1, item.half);
  uint32_t resp = (info >> 16) & 3;
  bool memory_kind = item.kind >= 6;
  if (resp != (memory_kind ? uint32_t(kSlverr) : 0u))
    Log::error("errlog_latency: %s logged response %u", item.name, resp);
}

uint64_t read_event(Env &env, const TxnPtr &read, int port, const char *what) {
  push(env, port, read);
  return wait_event(env, [&] { return read->t_first_r; }, what);
}

std::vector<LogCase> log_cases() {
  return {
      {0, "corrected data error", 0,
       [](Env &env, uint64_t addr) {
         push(env, 0, full_write(env, addr, 0, 1));
         env.drain();
         flip_data_bits(env, addr, 0, {41});
         return read_event(env, half_read(addr, 0, 2), 1, "read of a half with one flipped bit");
       }},
      {1, "uncorrectable error on a clean line", 1,
       [](Env &env, uint64_t addr) {
         auto fill = make_read(addr, 1, 5, kIncr, 1);
         push(env, 0, fill);
         env.drain();
         flip_data_bits(env, addr, 1, {12, 13});
         return read_event(env, half_read(addr, 1, 2), 2, "read of a clean half with two flipped bits");
       }},
      {2, "uncorrectable error on a dirty line", 0,
       [](Env &env, uint64_t addr) {
         push(env, 0, full_write(env, addr, 0, 1));
         env.drain();
         flip_data_bits(env, addr, 0, {100, 260});
         env.ecc_lines.insert(line_of(addr));
         return read_event(env, half_read(addr, 0, 2), 3, "read of a dirty half with two flipped bits");
       }},
      {3, "read of a poisoned half", 1,
       [](Env &env, uint64_t addr) {
         push(env, 0, full_write(env, addr, kOneWay, 1));
         env.drain();
         flip_data_bits(env, addr, 1, {8, 190});
         env.ecc_lines.insert(line_of(addr));
         push(env, 1, full_write(env, same_set(env, addr), kOneWay, 2));
         env.drain();
         env.run(100);
         env.apb_write(kRegIrqStatus, kIrqAll);
         env.apb_write(kRegErrStatus, 1);
         return read_event(env, half_read(addr, 1, 3), 2, "read of a poisoned half");
       }},
      {5, "tag parity error", kNoAddress,
       [](Env &env, uint64_t addr) {
         auto fill = make_read(addr, 1, 5, kIncr, 1);
         push(env, 0, fill);
         env.drain();
         flip_tag(env, addr, 3);
         return read_event(env, half_read(addr, 0, 2), 3, "read of a set with a bad tag entry");
       }},
      {6, "fill that returns SLVERR", kLineRecord,
       [](Env &env, uint64_t addr) {
         env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, true, false});
         auto read = half_read(addr, 0, 1);
         read->cache = 0xF;
         return read_event(env, read, 0, "read whose fill fails");
       }},
      {7, "write-through that returns SLVERR", kLineRecord,
       [](Env &env, uint64_t addr) {
         env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, false, true});
         auto write = make_write(env.rng, addr + 8, 0, 3, kIncr, 1);
         write->cache = 0x2;
         push(env, 1, write);
         return wait_event(env, [&] { return write->t_done; }, "B of a failing write-through");
       }},
      {8, "write-back that returns SLVERR", kLineRecord,
       [](Env &env, uint64_t addr) {
         push(env, 0, full_write(env, addr, kOneWay, 1));
         env.drain();
         env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, false, true});
         // The memory model records a failed write once when its data is in
         // and once per beat at its B handshake, so the third record is the B
         size_t before = env.mem->errors.size();
         uint64_t line = line_of(addr);
         push(env, 1, full_write(env, same_set(env, addr), kOneWay, 2));
         return wait_event(
             env,
             [&]() -> uint64_t {
               int seen = 0;
               for (size_t n = before; n < env.mem->errors.size(); n++)
                 if (env.mem->errors[n].line == line && env.mem->errors[n].write && ++seen == 3)
                   return env.mem->errors[n].time;
               return kNever;
             },
             "memory B of a failing write-back");
       }},
  };
}

}  // namespace

// ERROR-LOG LATENCY
// Every error kind that the ports can show is raised alone, once for each of
// IRQ_STATUS, ERR_COUNT and the first-error record, and that register is
// polled from the transfer that shows the error. A read sampled 32 or more
// cycles after the transfer must show it.
TOP_TEST(errlog_latency) {
  env.apb_write(kRegPartWays + 8 * kOneWay, 0x0001);
  uint64_t worst = 0;
  uint32_t round = 0;
  const uint32_t rotation = uint32_t(env.rng.below(8)), first_set = 0x100 + uint32_t(env.rng.below(0x200));
  for (auto &item : log_cases()) {
    for (int shown = 0; shown < 3; shown++, round++) {
      uint64_t addr = line_addr(int((round + rotation) % 8), first_set + round, 0x3A0 + round);
      env.apb_write(kRegIrqStatus, kIrqAll);
      env.apb_write(kRegErrStatus, 1);
      uint32_t count_before = err_count(env, item.kind);
      uint64_t event = item.raise(env, addr);
      env.mem->regions.clear();
      if (event == kNever) continue;

      uint64_t latency = kNever;
      for (;;) {
        uint32_t value = 0;
        bool hit = false;
        switch (Shown(shown)) {
          case Shown::kIrqStatus:
            value = env.apb_read(kRegIrqStatus);
            hit = (value >> item.kind) & 1;
            break;
          case Shown::kCount:
            value = err_count(env, item.kind);
            hit = value > count_before;
            break;
          case Shown::kRecord:
            value = env.apb_read(kRegErrStatus);
            hit = (value & 1) && int((value >> 8) & 15) == item.kind;
            break;
        }
        uint64_t sampled = env.now() - 1;
        if (hit) {
          latency = sampled > event ? sampled - event : 0;
          break;
        }
        if (sampled >= event + kLogBound) {
          Log::error("errlog_latency: %s, %s reads 0x%x %llu cycles after the port transfer", item.name,
                     kShownNames[shown], value, (unsigned long long)(sampled - event));
          break;
        }
      }
      if (latency != kNever && Shown(shown) == Shown::kRecord) check_record(env, item, addr);
      if (latency != kNever) {
        worst = std::max(worst, latency);
        Log::info("errlog_latency: kind %d %s in %s within %llu cycles", item.kind, item.name, kShownNames[shown],
                  (unsigned long long)latency);
      }
      env.drain();
      env.run(40);
    }
  }
  Log::info("errlog_latency: longest observed %llu cycles, bound %llu", (unsigned long long)worst,
            (unsigned long long)kLogBound);

  // COUNT CLEAR
  // CLEAR_COUNTS empties every count and leaves the first-error record alone
  uint32_t status = env.apb_read(kRegErrStatus);
  env.apb_write(kRegErrStatus, 1u << 31);
  for (int kind = 0; kind < 9; kind++)
    if (uint32_t count = err_count(env, kind))
      Log::error("errlog_latency: ERR_COUNT[%d] is %u after CLEAR_COUNTS", kind, count);
  uint32_t after = env.apb_read(kRegErrStatus);
  if (after >> 31) Log::error("errlog_latency: ERR_STATUS.CLEAR_COUNTS reads 1");
  if ((after & 0xF01) != (status & 0xF01))
    Log::error("errlog_latency: ERR_STATUS went from 0x%x to 0x%x on CLEAR_COUNTS", status, after);
}

// More errors at once than a slice can hold records for: 128 corrected
// halves and 32 fills failing on both beats, all in one slice and sent
// together from every port. The counts must stay exact, 128 of kind 0 and
// 64 of kind 6, and no other kind is counted.
TOP_TEST(errlog_flood) {
  std::vector<uint64_t> flipped, failing;
  const int slice = int(env.rng.below(8));
  const uint32_t first_set = 0x80 * uint32_t(env.rng.below(7));
  for (uint32_t n = 0; n < 64; n++) flipped.push_back(line_addr(slice, first_set + n, 0x6400));
  for (uint32_t n = 0; n < 32; n++) failing.push_back(line_addr(slice, first_set + 0x80 + n, 0x6401));
  for (size_t n = 0; n < flipped.size(); n++)
    push(env, int(n % 4), make_read(flipped[n], 1, 5, kIncr, uint32_t(n & 15)));
  env.drain();
  for (uint64_t addr : flipped)
    for (int half = 0; half < 2; half++)
      if (!flip_data_bits(env, addr, half, {int(env.rng.below(266))})) return;
  for (uint64_t addr : failing) env.mem->regions.push_back({addr, addr + kLineBytes, kSlverr, true, false});
  env.apb_write(kRegErrStatus, 1u << 31 | 1);
  env.apb_write(kRegIrqStatus, kIrqAll);

  for (size_t n = 0; n < flipped.size(); n++) {
    auto read = make_read(flipped[n], 1, 5, kIncr, uint32_t(n & 15));
    read->cache = 0x2;
    push(env, int(n % 4), read);
    if (n < failing.size()) push(env, int((n + 2) % 4), make_read(failing[n], 1, 5, kIncr, uint32_t(n & 15)));
  }
  env.drain();
  env.run(200);
  env.mem->regions.clear();

  uint32_t expected[9] = {128, 0, 0, 0, 0, 0, 64, 0, 0};
  for (int kind = 0; kind < 9; kind++)
    if (err_count(env, kind) != expected[kind])
      Log::error("errlog_flood: ERR_COUNT[%d] is %u, expected %u", kind, err_count(env, kind), expected[kind]);
  uint32_t status = env.apb_read(kRegIrqStatus);
  if ((status & kIrqAll) != 0x41) Log::error("errlog_flood: IRQ_STATUS 0x%05x, expected kinds 0 and 6", status);
  uint32_t record = env.apb_read(kRegErrStatus);
  int kind = int((record >> 8) & 15);
  if (!(record & 1) || (kind != 0 && kind != 6)) Log::error("errlog_flood: ERR_STATUS 0x%x after the flood", record);
  env.flips.clear();
}
