#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegIrqStatus = 0x080;
constexpr uint32_t kRegErrAddrHi = 0x098;
constexpr uint32_t kRegErrCountFill = kRegErrCount + 4 * 6;
constexpr uint32_t kIrqFillResp = 1u << 6;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusDone = 1u << 1;
constexpr int kSlices = 8;

// Memory reads by line, with the cycle of their AR handshake
struct ReadWatch {
  explicit ReadWatch(Env &env) : env_(env) {
    env.mem->on_read = [this](int, uint64_t line, uint64_t now) { reads.push_back({line, now}); };
  }
  ~ReadWatch() { env_.mem->on_read = nullptr; }

  size_t since(uint64_t from) const {
    size_t count = 0;
    for (auto &[line, time] : reads) count += time >= from;
    return count;
  }

  size_t of_line(uint64_t wanted) const {
    size_t count = 0;
    for (auto &[line, time] : reads) count += line == wanted;
    return count;
  }

  std::vector<std::pair<uint64_t, uint64_t>> reads;

 private:
  Env &env_;
};

TxnPtr line_read(uint64_t line, uint32_t id) {
  auto read = make_read(line * kLineBytes, 1, 5, kIncr, id);
  read->cache = 0xF;
  read->user = 0;
  return read;
}

// Valid lines over every slice, -1 when the tag arrays cannot be read
int valid_lines(Env &env) {
  int total = 0;
  for (int slice = 0; slice < kSlices; slice++) {
    int held = lines_held(env, slice, -1);
    if (held < 0) return -1;
    total += held;
  }
  return total;
}

// Errors if any line is valid, naming up to four of the given lines that are
void expect_no_valid_line(Env &env, const char *what, uint64_t first, uint64_t count) {
  int valid = valid_lines(env);
  if (valid < 0) {
    Log::error("%s: the tag arrays could not be read", what);
    return;
  }
  if (valid == 0) return;
  Log::error("%s: %d lines valid", what, valid);
  int named = 0;
  for (uint64_t line = first; line < first + count && named < 4; line++) {
    Placement place = find_line(env, line * kLineBytes);
    if (place.way < 0) continue;
    Log::error("%s: line 0x%llx valid in slice %d set 0x%x way %d", what, (unsigned long long)line,
               slice_of(line * kLineBytes, env.hash_plain), place.set, place.way);
    named++;
  }
}

// Clean and invalidate of scope all, polled until BUSY is clear and DONE is
// set; the cycle of the read that showed DONE, or kNever
uint64_t clean_invalidate_all(Env &env, const char *what) {
  if (env.apb(true, kMaintCtrl, 1u << 31 | 3u << 4 | 3u).slverr) {
    Log::error("%s: clean and invalidate of scope all refused with pslverr", what);
    return kNever;
  }
  uint64_t until = env.now() + env.maint_limit;
  while (env.now() < until) {
    uint32_t status = env.apb_read(kMaintStatus);
    if ((status & (kStatusBusy | kStatusDone)) == kStatusDone) return env.now();
  }
  Log::error("%s: MAINT_STATUS did not show DONE with BUSY clear within %llu cycles", what,
             (unsigned long long)env.maint_limit);
  return kNever;
}

// Stops issuing, waits for every R and B, then runs the clean and
// invalidate. No line may be valid when DONE is seen, and no memory read may
// be issued from then until the CTRL write a drawn number of cycles later.
bool hash_procedure(Env &env, bool plain, const char *what) {
  ReadWatch watch(env);
  if (!env.run_until([&] { return env.quiet(); }, 400000, "every R and B before the clean")) return false;
  size_t before = watch.reads.size();
  uint64_t done = clean_invalidate_all(env, what);
  if (done == kNever) return false;
  expect_no_valid_line(env, what, 0, 0);
  Log::info("%s: %zu memory reads during the walk", what, watch.reads.size() - before);
  env.run(16 + env.rng.below(400));
  if (size_t late = watch.since(done))
    Log::error("%s: %zu memory reads issued after DONE with every port idle", what, late);
  env.apb_write(kMaintStatus, kStatusDone);
  env.apb_write(kRegCtrl, plain ? 1 : 0);
  // The new mode applies to address handshakes from the fourth cycle after the access
  env.run(3);
  env.hash_plain = plain;
  Log::info("%s: CTRL written in the cycle before %llu, traffic resumes", what, (unsigned long long)env.now());
  return true;
}

void fill_error_case(Env &env, bool merge) {
  const char *name = merge ? "prefetch_fill_error_merged" : "prefetch_fill_error_silent";
  const uint64_t first = 0x3A8000;
  const uint64_t failing = first + 12;
  const int port = int(env.rng.below(env.num_ports));
  env.require_invariants = true;
  // A fill of a thousand cycles leaves the demand read ample time to reach
  // its slice after the prefetch and ahead of the first fill beat
  if (merge) env.mem->cfg.latency = 1000;
  env.mem->regions.push_back({failing * kLineBytes, (first + 64) * kLineBytes, kSlverr, true, false});
  env.apb_write(kRegPfCtrl, 0x1001);
  ReadWatch watch(env);

  // DEMAND READ BEHIND THE PREFETCH
  TxnPtr demand;
  const int demand_port = int(env.rng.below(env.num_ports));
  const int demand_delay = int(env.rng.below(16));
  if (merge)
    env.mem->on_read = [&](int, uint64_t line, uint64_t now) {
      watch.reads.push_back({line, now});
      if (line != failing || demand) return;
      demand = line_read(failing, uint32_t(env.rng.below(16)));
      demand->delay = demand_delay;
      push(env, demand_port, demand);
    };

  // STREAM
  for (uint64_t n = 0; n < 8; n++) {
    auto read = line_read(first + n, uint32_t(env.rng.below(16)));
    read->delay = int(env.rng.below(8));
    push(env, port, read);
    if (!wait_all(env, {read}, 20000, "a stream read")) return;
  }
  env.run(600);
  env.apb_write(kRegPfCtrl, 0x1000);
  env.drain();
  env.run(2 * Env::kLogCycles);
  env.mem->regions.clear();

  size_t prefetched = 0;
  for (uint64_t line = failing; line < first + 64; line++) prefetched += watch.of_line(line) > 0;
  Log::info("%s: %zu of the failing lines read from memory", name, prefetched);
  if (prefetched == 0) Log::error("%s: no failing line was prefetched, the case was not reached", name);

  // ERROR LOG
  uint32_t count = env.apb_read(kRegErrCountFill) & 0xFFFF;
  uint32_t status = env.apb_read(kRegErrStatus);
  uint32_t irq = env.apb_read(kRegIrqStatus);
  if (!merge) {
    if (count != 0 || (status & 1) || (irq & kIrqFillResp))
      Log::error("%s: failed prefetch fills logged, ERR_COUNT[6] %u, ERR_STATUS 0x%x, IRQ_STATUS 0x%x, expected 0, "
                 "VALID 0, bit 6 clear",
                 name, count, status, irq);
    return;
  }

  // The read merges if it reaches its slice before the first fill beat.
  // Otherwise it waits for the failed fill and fetches the line again, and
  // that demand fill fails on both beats. Memory shows which happened, and
  // the response and the log are the same either way.
  if (!demand) {
    Log::error("%s: line 0x%llx was never prefetched, so no demand read was sent", name, (unsigned long long)failing);
    return;
  }
  size_t fetches = watch.of_line(failing);
  Log::info("%s: demand read of line 0x%llx %s (%zu memory reads of the line)", name, (unsigned long long)failing,
            fetches == 1 ? "merged into the prefetch" : "fetched the line again", fetches);
  if (fetches > 2) Log::error("%s: line 0x%llx read from memory %zu times", name, (unsigned long long)failing, fetches);
  check_resp(*demand, kSlverr, name);
  uint64_t logged = uint64_t(env.apb_read(kRegErrAddrHi) & 0xFF) << 32 | (env.apb_read(kRegErrAddrLo) & ~31u);
  if (count != 2)
    Log::error("%s: ERR_COUNT[6] %u, expected 2 for the two failed beats of line 0x%llx", name, count,
               (unsigned long long)failing);
  if (!(status & 1) || ((status >> 8) & 15) != 6 || line_of(logged) != failing)
    Log::error("%s: ERR_STATUS 0x%x with address 0x%llx, expected VALID, kind 6 and line 0x%llx", name, status,
               (unsigned long long)logged, (unsigned long long)failing);
  if (!(irq & kIrqFillResp)) Log::error("%s: IRQ_STATUS 0x%x, expected bit 6 set", name, irq);
}

}  // namespace

// A stream read twice, first with the prefetcher off and then on, so that
// the second pass hits and the stream prefetches far beyond its end. With
// the port idle, a clean and invalidate of scope all must leave no line
// valid at DONE and no memory read issued from then on.
TOP_TEST(hash_procedure_prefetch) {
  env.require_invariants = true;
  env.mem->cfg.latency = 300;
  env.mem->cfg.latency_jitter = 200;
  const uint64_t first = 0x01000000 / kLineBytes;
  const int port = int(env.rng.below(env.num_ports));
  ReadWatch watch(env);

  // TWO PASSES
  for (uint32_t control : {0x7000u, 0x7001u}) {
    env.apb_write(kRegPfCtrl, control);
    std::vector<TxnPtr> reads;
    for (uint64_t n = 0; n < 24; n++) {
      reads.push_back(line_read(first + n, uint32_t(env.rng.below(16))));
      reads.back()->delay = int(env.rng.below(4));
      push(env, port, reads.back());
    }
    if (!wait_all(env, reads, 40000, "the stream's reads")) return;
  }

  // CLEAN AND INVALIDATE
  env.run(10);
  size_t before = watch.reads.size();
  uint64_t done = clean_invalidate_all(env, "hash_procedure_prefetch");
  if (done == kNever) return;
  expect_no_valid_line(env, "hash_procedure_prefetch at DONE", first, 256);
  Log::info("hash_procedure_prefetch: %zu memory reads before the start, %zu during the walk", before,
            watch.reads.size() - before);

  env.run(4000);
  if (size_t late = watch.since(done)) {
    uint64_t line = 0;
    for (auto &read : watch.reads)
      if (read.second >= done) {
        line = read.first;
        break;
      }
    Log::error("hash_procedure_prefetch: %zu memory reads issued after DONE with the port idle, the first of line "
               "0x%llx",
               late, (unsigned long long)line);
  }
  expect_no_valid_line(env, "hash_procedure_prefetch 4,000 cycles after DONE", first, 256);
}

// Random traffic on every port with the prefetcher at its reset settings,
// ending with a stream of hits per port. The hash-mode procedure then
// switches to plain mode, traffic resumes over the same lines, and the
// procedure switches back. Every read is checked against the model, and
// memory must equal the model after the final clean.
TOP_TEST(hash_procedure_traffic) {
  env.require_invariants = true;
  env.mem->cfg.latency = 200;
  env.mem->cfg.latency_jitter = 200;
  const uint64_t base = pick_region(env, 1 + int(env.rng.below(15))) & ~uint64_t(0xFFFFF);
  const uint64_t span = 0x40000;
  std::vector<int> ports = shuffled_ports(env);

  for (int round = 0; round < 3; round++) {
    random_traffic(env, 150, base, span);

    // Stashed lines read back as hits, so that the stream prefetches
    // beyond them while the port goes idle
    for (int n = 0; n < env.num_ports; n++) {
      uint64_t stream = base + span + uint64_t(ports[size_t(n)]) * 0x10000 + uint64_t(round) * 0x4000;
      auto write = make_write(env.rng, stream, 63, 5, kIncr, uint32_t(env.rng.below(16)));
      write->cache = 0xF;
      push(env, ports[size_t(n)], write);
      auto read = make_read(stream, 63, 5, kIncr, uint32_t(env.rng.below(16)));
      read->cache = 0xF;
      read->after = write->seq;
      read->delay = int(env.rng.below(64));
      push(env, ports[size_t(n)], read);
    }
    if (round == 2) break;
    const bool plain = round == 0;
    const char *what = plain ? "hash_procedure_traffic, fold to plain" : "hash_procedure_traffic, plain to fold";
    if (!hash_procedure(env, plain, what)) return;
  }
}

// Failed prefetch fills with no demand read merged are silent
TOP_TEST(prefetch_fill_error_silent) { fill_error_case(env, false); }

// A demand read merged into a failing prefetch fill gets SLVERR, and that
// fill alone is logged
TOP_TEST(prefetch_fill_error_merged) { fill_error_case(env, true); }
