#include <algorithm>
#include <set>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kMaxTxns = 64;        // bursts a port must hold, reads and writes together
constexpr int kExtra = 8;           // bursts offered beyond the limit
constexpr int kSlowMemory = 1500;   // memory latency that keeps every miss outstanding
constexpr uint64_t kAcceptLimit = 1000;

int accepted(const std::vector<TxnPtr> &txns) {
  return int(std::count_if(txns.begin(), txns.end(), [](const TxnPtr &txn) { return txn->t_addr != kNever; }));
}

int completed(const std::vector<TxnPtr> &txns) {
  return int(std::count_if(txns.begin(), txns.end(), [](const TxnPtr &txn) { return txn->t_done != kNever; }));
}

int written(const std::vector<TxnPtr> &txns) {
  return int(std::count_if(txns.begin(), txns.end(), [](const TxnPtr &txn) { return txn->t_last_w != kNever; }));
}

// Lines at a random slice of the mask, set and tag, none picked twice
class LinePicker {
 public:
  LinePicker(Env &env, uint32_t tag_base) : env_(env), tag_base_(tag_base) {}

  uint64_t next(uint32_t slices = 0xFF) {
    for (;;) {
      int slice = int(env_.rng.below(8));
      if (!((slices >> slice) & 1)) continue;
      uint32_t set = uint32_t(env_.rng.below(1024));
      uint32_t tag = tag_base_ + uint32_t(env_.rng.below(0x400));
      uint64_t addr = line_addr(slice, set, tag);
      if (used_.insert(line_of(addr)).second) return addr;
    }
  }

 private:
  Env &env_;
  uint32_t tag_base_;
  std::set<uint64_t> used_;
};

// READY RULE
// ar_ready and aw_ready of the port follow only the bursts outstanding at
// the start of the cycle: both high below 63, one of them at 63, taking
// turns cycle by cycle, and neither at 64. They are sampled after the clock
// edge, before the agents drive the next cycle.
class ReadyWatch {
 public:
  ReadyWatch(Env &env, int port, const char *what) : env_(env), port_(port), what_(what) {}

  void step(const std::vector<TxnPtr> &txns) {
    int held = accepted(txns) - completed(txns);
    bool ar = env_.top->s_ar_ready[size_t(port_)], aw = env_.top->s_aw_ready[size_t(port_)];
    const char *wrong = nullptr;
    if (held < kMaxTxns - 1 && !(ar && aw)) wrong = "both must be high";
    else if (held == kMaxTxns - 1 && ar == aw) wrong = "exactly one must be high";
    else if (held == kMaxTxns - 1 && last_held_ == held && ar == last_ar_) wrong = "AR and AW must take turns";
    else if (held >= kMaxTxns && (ar || aw)) wrong = "both must be low";
    if (wrong && errors_++ < 4)
      Log::error("%s: cycle %llu, %d bursts outstanding, ar_ready %d aw_ready %d, %s", what_,
                 (unsigned long long)env_.now(), held, ar, aw, wrong);
    last_held_ = held;
    last_ar_ = ar;
    env_.step();
  }

  bool wait(const std::vector<TxnPtr> &txns, uint64_t limit) {
    for (uint64_t cycle = 0; cycle < limit; cycle++) {
      if (completed(txns) == int(txns.size())) return true;
      step(txns);
    }
    Log::error("%s: %d of %zu bursts still outstanding after %llu cycles", what_,
               int(txns.size()) - completed(txns), txns.size(), (unsigned long long)limit);
    env_.describe_outstanding();
    return false;
  }

  // Steps until every burst is accepted or one completes, and returns the
  // most outstanding at once
  int fill(const std::vector<TxnPtr> &txns, uint64_t limit, uint64_t *at) {
    int peak = 0;
    uint64_t start = env_.now();
    *at = kNever;
    while (env_.now() - start < limit) {
      step(txns);
      int held = accepted(txns) - completed(txns);
      if (held > peak) {
        peak = held;
        *at = env_.now() - start;
      }
      if (completed(txns) > 0 || accepted(txns) == int(txns.size())) break;
    }
    return peak;
  }

 private:
  Env &env_;
  int port_;
  const char *what_;
  int errors_ = 0;
  int last_held_ = -1;
  bool last_ar_ = false;
};

void expect_limit(const char *what, int held, uint64_t at) {
  Log::info("%s: %d bursts outstanding, the last accepted %llu cycles after the first offer", what, held,
            (unsigned long long)at);
  if (held < kMaxTxns) Log::error("%s: the port took %d bursts, below the %d it must hold", what, held, kMaxTxns);
  if (held > kMaxTxns) Log::error("%s: the port took %d bursts, above its %d", what, held, kMaxTxns);
}

TxnPtr line_read(Env &env, uint64_t addr) {
  auto read = make_read(addr, env.rng.pct(50) ? 1 : 0, 5, kIncr, uint32_t(env.rng.below(16)));
  read->cache = env.rng.pct(50) ? 0xF : 0x2;
  return read;
}

// Full-line write hits, stashes, partial hits, FIXED bursts of 16 narrow
// beats that give a piece per beat, bursts over four lines and
// write-throughs, some of them into a region where memory answers SLVERR, so
// that a B given to the wrong burst of an ID shows in its response
struct WriteMix {
  std::vector<uint64_t> resident;
  uint64_t error_base;
  int error_lines = 0;
};

TxnPtr mixed_write(Env &env, LinePicker &lines, WriteMix &mix, uint32_t id, int *expected) {
  TxnPtr write;
  *expected = kOkay;
  switch (env.rng.below(7)) {
    case 0:
      write = make_full_line_write(env.rng, line_of(lines.next()), id);
      write->cache = 0xF;
      break;
    case 1:
      write = make_full_line_write(env.rng, line_of(mix.resident[env.rng.below(mix.resident.size())]), id);
      break;
    case 2:
      write = make_write(env.rng, mix.resident[env.rng.below(mix.resident.size())] + 4 * env.rng.below(16), 0, 2,
                         kIncr, id);
      break;
    case 3:
      write = make_write(env.rng, lines.next() + 8 * env.rng.below(8), 0, 3, kIncr, id);
      write->cache = 0x2;
      break;
    case 4:
      write = make_write(env.rng, mix.resident[env.rng.below(mix.resident.size())] + 4 * env.rng.below(16), 15, 2,
                         kFixed, id);
      break;
    case 5:
      write = make_write(env.rng, 0x7D000000ULL + 0x100 * env.rng.below(0x10000), 7, 5, kIncr, id);
      write->cache = 0xF;
      break;
    default:
      write = make_write(env.rng, mix.error_base + uint64_t(mix.error_lines++) * kLineBytes + 4, 0, 2, kIncr, id);
      write->cache = 0x2;
      *expected = kSlverr;
      break;
  }
  return write;
}

void install(Env &env, const std::vector<uint64_t> &lines) {
  std::vector<TxnPtr> fills;
  for (size_t n = 0; n < lines.size(); n++) {
    fills.push_back(make_full_line_write(env.rng, line_of(lines[n]), uint32_t(n % 16)));
    push(env, int(n % 4), fills.back());
  }
  wait_all(env, fills, 20000, "installing lines");
  env.drain();
}

}  // namespace

// READS AGAINST SLOW MEMORY
// One port offers 72 single-line read misses on random IDs while memory
// answers after 3,000 cycles, first spread over every slice and then all in
// one slice, whose 48 MSHRs cannot take them all. The port must hold exactly
// 64 before the first read completes. Every line holds data of its own, so a
// same-ID read returned out of AR order reads wrong data.
TOP_TEST(outstanding_reads) {
  const int port = int(env.rng.below(env.num_ports));
  auto *agent = env.agents[size_t(port)];
  agent->cfg.max_outstanding = kMaxTxns + kExtra;
  LinePicker lines(env, 0x5100);
  env.mem->cfg.latency = kSlowMemory;

  for (int phase = 0; phase < 2; phase++) {
    uint32_t slices = phase == 0 ? 0xFF : 1u << env.rng.below(8);
    std::vector<TxnPtr> reads;
    for (int n = 0; n < kMaxTxns + kExtra; n++) {
      reads.push_back(line_read(env, lines.next(slices)));
      push(env, port, reads.back());
    }
    char what[80];
    std::snprintf(what, sizeof what, "outstanding_reads port %d, slices 0x%02x", port, slices);
    ReadyWatch watch(env, port, what);
    uint64_t at;
    int held = watch.fill(reads, kAcceptLimit, &at);
    expect_limit(what, held, at);
    if (!watch.wait(reads, 4 * kSlowMemory + 20000)) return;
    env.drain();
  }
  env.mem->cfg.latency = 160;
}

// WRITES WITH B HELD
// One port holds B low and offers 72 writes on random IDs: full-line and
// partial hits, stashes, write-throughs and write-throughs that memory fails
// with SLVERR. The port must hold exactly 64 and take every W beat of them.
// Once B is released every write gets its own response, which a B out of AW
// order within an ID would mix up.
TOP_TEST(outstanding_writes) {
  const int port = int(env.rng.below(env.num_ports));
  auto *agent = env.agents[size_t(port)];
  agent->cfg.max_outstanding = kMaxTxns + kExtra;
  LinePicker lines(env, 0x5600);
  WriteMix mix;
  for (int n = 0; n < 32; n++) mix.resident.push_back(lines.next());
  mix.error_base = 0x7F000000ULL + uint64_t(env.rng.below(64)) * 0x10000;
  env.mem->regions.push_back({mix.error_base, mix.error_base + 0x10000, kSlverr, false, true});
  install(env, mix.resident);

  agent->cfg.b_stall = 100;
  std::vector<TxnPtr> writes;
  std::vector<int> expected;
  for (int n = 0; n < kMaxTxns + kExtra; n++) {
    int resp;
    writes.push_back(mixed_write(env, lines, mix, uint32_t(env.rng.below(16)), &resp));
    expected.push_back(resp);
    push(env, port, writes.back());
  }
  ReadyWatch watch(env, port, "outstanding_writes");
  uint64_t at;
  int held = watch.fill(writes, kAcceptLimit, &at);
  for (int cycle = 0; cycle < 500; cycle++) watch.step(writes);
  expect_limit("outstanding_writes", held, at);
  int data_taken = written(writes);
  Log::info("outstanding_writes: port %d, %d writes accepted, %d with every W beat taken", port, accepted(writes),
            data_taken);
  if (data_taken < accepted(writes))
    Log::error("outstanding_writes: W beats of %d accepted writes still waiting with B held",
               accepted(writes) - data_taken);

  agent->cfg.b_stall = 0;
  if (!watch.wait(writes, 40000)) return;
  for (size_t n = 0; n < writes.size(); n++) check_resp(*writes[n], expected[n], "outstanding_writes");
  env.mem->regions.clear();
}

// READS AND WRITES TOGETHER
// Reads and writes interleaved on one port, with memory slow and B held. The
// seed chooses whether the reads are misses or hits held by R. Either way
// the port must hold 64 bursts, whatever their mix.
TOP_TEST(outstanding_mixed) {
  const int port = int(env.rng.below(env.num_ports));
  auto *agent = env.agents[size_t(port)];
  agent->cfg.max_outstanding = kMaxTxns + kExtra;
  const bool hits_held = env.rng.pct(50);
  LinePicker lines(env, 0x5A00);
  WriteMix mix;
  for (int n = 0; n < 32; n++) mix.resident.push_back(lines.next());
  mix.error_base = 0x7E000000ULL + uint64_t(env.rng.below(64)) * 0x10000;
  env.mem->regions.push_back({mix.error_base, mix.error_base + 0x10000, kSlverr, false, true});
  install(env, mix.resident);

  env.mem->cfg.latency = kSlowMemory;
  agent->cfg.b_stall = 100;
  if (hits_held) agent->cfg.r_stall = 100;
  std::vector<TxnPtr> all, reads, writes;
  std::vector<int> expected;
  int read_share = 25 + int(env.rng.below(51));
  for (int n = 0; n < kMaxTxns + kExtra; n++) {
    if (env.rng.pct(read_share)) {
      uint64_t addr = hits_held ? mix.resident[env.rng.below(mix.resident.size())] : lines.next();
      reads.push_back(line_read(env, addr));
      all.push_back(reads.back());
    } else {
      int resp;
      writes.push_back(mixed_write(env, lines, mix, uint32_t(env.rng.below(16)), &resp));
      expected.push_back(resp);
      all.push_back(writes.back());
    }
    push(env, port, all.back());
  }
  char what[80];
  std::snprintf(what, sizeof what, "outstanding_mixed port %d, %s, %d%% reads", port,
                hits_held ? "hits with R held" : "misses to slow memory", read_share);
  ReadyWatch watch(env, port, what);
  uint64_t at;
  int held = watch.fill(all, kAcceptLimit, &at);
  expect_limit(what, held, at);

  agent->cfg.b_stall = agent->cfg.r_stall = 0;
  if (!watch.wait(all, 4 * kSlowMemory + 40000)) return;
  env.mem->cfg.latency = 160;
  for (size_t n = 0; n < writes.size(); n++) check_resp(*writes[n], expected[n], "outstanding_mixed");
  env.mem->regions.clear();
}

// EXCLUSIVE ACCESSES AMONG 64
// Sixteen exclusive reads, one per ID, sit among plain read misses that fill
// the port while memory is slow, so the monitor holds exactly its 16
// reservations. Another port then writes a random few of their lines. The
// exclusive writes follow among plain writes with B held: each passes with
// EXOKAY unless its line was written, when it fails with OKAY and writes
// nothing.
TOP_TEST(outstanding_exclusive) {
  const int port = int(env.rng.below(env.num_ports));
  const int other = (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;
  auto *agent = env.agents[size_t(port)];
  agent->cfg.max_outstanding = kMaxTxns + kExtra;
  LinePicker lines(env, 0x5E00);

  // Exclusive reads among plain reads
  std::vector<uint64_t> reserved;
  for (int n = 0; n < 16; n++) reserved.push_back(lines.next());
  env.mem->cfg.latency = kSlowMemory;
  std::vector<TxnPtr> reads, exclusive_reads;
  size_t next_exclusive = 0;
  for (int n = 0; n < kMaxTxns + kExtra; n++) {
    bool exclusive = next_exclusive < reserved.size() && env.rng.pct(30 + n);
    TxnPtr read;
    if (exclusive) {
      read = make_read(reserved[next_exclusive], 1, 5, kIncr, uint32_t(next_exclusive));
      read->lock = true;
      exclusive_reads.push_back(read);
      next_exclusive++;
    } else {
      read = line_read(env, lines.next());
    }
    reads.push_back(read);
    push(env, port, read);
  }
  ReadyWatch read_watch(env, port, "outstanding_exclusive reads");
  uint64_t at;
  int held = read_watch.fill(reads, kAcceptLimit, &at);
  expect_limit("outstanding_exclusive reads", held, at);
  if (!read_watch.wait(reads, 4 * kSlowMemory + 20000)) return;
  env.mem->cfg.latency = 160;
  for (auto &read : exclusive_reads) check_resp(*read, kExokay, "outstanding_exclusive read");
  env.drain();

  // Plain writes of another port to some reserved lines
  std::set<size_t> broken;
  for (size_t n = 0; n < exclusive_reads.size(); n++)
    if (env.rng.pct(30)) broken.insert(n);
  std::vector<TxnPtr> breakers;
  for (size_t n : broken) {
    breakers.push_back(make_write(env.rng, reserved[n] + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(n)));
    push(env, other, breakers.back());
  }
  wait_all(env, breakers, 5000, "outstanding_exclusive writes of another port");
  env.drain();

  // Exclusive writes among plain writes with B held
  agent->cfg.b_stall = 100;
  std::vector<TxnPtr> writes;
  std::vector<int> expected;
  size_t next_write = 0;
  for (int n = 0; n < kMaxTxns + kExtra; n++) {
    TxnPtr write;
    int resp = kOkay;
    if (next_write < exclusive_reads.size() && env.rng.pct(30 + n)) {
      write = env.rng.pct(50) ? make_full_line_write(env.rng, line_of(reserved[next_write]), uint32_t(next_write))
                              : make_write(env.rng, reserved[next_write] + 8 * env.rng.below(8), 0, 3, kIncr,
                                           uint32_t(next_write));
      write->lock = true;
      resp = broken.count(next_write) ? kOkay : kExokay;
      next_write++;
    } else {
      write = env.rng.pct(50) ? make_full_line_write(env.rng, line_of(lines.next()), uint32_t(env.rng.below(16)))
                              : make_write(env.rng, lines.next(), 0, 5, kIncr, uint32_t(env.rng.below(16)));
      write->cache = env.rng.pct(50) ? 0xF : 0x2;
    }
    writes.push_back(write);
    expected.push_back(resp);
    push(env, port, write);
  }
  ReadyWatch write_watch(env, port, "outstanding_exclusive writes");
  held = write_watch.fill(writes, kAcceptLimit, &at);
  expect_limit("outstanding_exclusive writes", held, at);
  agent->cfg.b_stall = 0;
  if (!write_watch.wait(writes, 40000)) return;
  for (size_t n = 0; n < writes.size(); n++) check_resp(*writes[n], expected[n], "outstanding_exclusive write");
  Log::info("outstanding_exclusive: port %d, %zu exclusive pairs, %zu lines written by port %d in between", port,
            exclusive_reads.size(), broken.size(), other);
}
