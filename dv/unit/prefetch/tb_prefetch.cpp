// Stream prefetcher against the specification model: directed cases, then random streams.
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_prefetch.h"
#include "prefetch_model.h"
#include "tb_util.h"

namespace {

constexpr uint32_t kDefaultDistance = 96;
// Cycles a raced prefetch stays acceptable. While throttled, the line picked
// before the race and the one in the output register can each wait a probe
// gap and a credit.
constexpr uint64_t kLateWindow = 160;
constexpr int kSettle = 400;          // quiet cycles for every stream to reach its distance
constexpr uint64_t kNever = ~uint64_t{0};
constexpr uint64_t kProbeGap = 32;    // request spacing while throttled
constexpr uint32_t kBalanceMax = 63;

struct Train {
  uint64_t line;
  uint32_t part;
  uint32_t id;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : h_(argc, argv, "prefetch", 3000000), dut_(new Vtb_prefetch(h_.context())), model_(1, 1) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->pf_enable_i = 1;
    dut_->pf_distance_i = kDefaultDistance;
    dut_->pf_ready_i = 1;
    dut_->pf_sent_i = 0;
    dut_->eval();
    streams_ = dut_->num_streams_o;
    line_bits_ = dut_->line_width_o;
    partitions_ = dut_->num_partitions_o;
    model_ = pf::Model(streams_, line_bits_);
  }

  tb::Harness& harness() { return h_; }
  pf::Model& model() { return model_; }
  int streams() const { return streams_; }
  uint32_t partitions() const { return partitions_; }
  uint64_t line_max() const { return model_.line_max(); }
  uint32_t distance() const { return distance_; }
  const std::vector<uint64_t>& seen() const { return seen_; }
  void clear_seen() { seen_.clear(); }

  void reset() {
    dut_->rst_ni = 0;
    dut_->train_valid_i = 0;
    dut_->pf_sent_i = 0;
    for (int i = 0; i < 3; ++i) {
      clock();
      h_.check(dut_->pf_valid_o == 0, "prefetch during reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    seen_.clear();
    balance_ = 0;
    last_sent_ = kNever;
    held_ = false;
    granted_ = false;
    granted_before_ = false;
    credit_back_ = 0;
  }

  void set_distance(uint32_t distance) {
    distance_ = distance;
    dut_->pf_distance_i = distance;
  }

  void set_enable(bool enable) {
    disabled_now_ = enabled_ && !enable;
    enabled_ = enable;
    dut_->pf_enable_i = enable;
    if (!enable) model_.disable();
  }

  // Chance that the held prefetch finds its slice's credit in a cycle
  void set_credit_chance(double chance) { credit_chance_ = chance; }

  // Withholds the slice's credit for the next cycles
  void hold_credit(uint64_t cycles) { credit_back_ = h_.cycle() + cycles; }

  bool held() const { return held_; }

  // Allocations reported by the slices each cycle, or a random count up to
  // the limit when random is set
  void set_alloc(uint32_t count, bool random = false, double chance = 1.0) {
    alloc_ = count;
    alloc_random_ = random;
    alloc_chance_ = chance;
  }

  // One cycle with an optional training line. The bench stands in for the
  // ingress port: it holds one prefetch until its slice has a credit, sends
  // at most two in a row, and reports each send a cycle after its grant,
  // which is the cycle the prefetch leaves for the crossbar.
  void step(const Train* train) {
    const bool credit = h_.cycle() >= credit_back_ && h_.chance(credit_chance_);
    const bool pause = granted_ && granted_before_;
    const bool grant = held_ && enabled_ && credit && !pause;
    const bool sent = granted_;
    dut_->pf_ready_i = !held_ || (credit && !pause);
    dut_->pf_sent_i = sent;
    uint32_t alloc = alloc_random_ ? static_cast<uint32_t>(h_.below(alloc_ + 1)) : alloc_;
    if (alloc_chance_ < 1.0 && !h_.chance(alloc_chance_)) alloc = 0;
    dut_->alloc_i = alloc;
    dut_->train_valid_i = train != nullptr;
    dut_->train_line_i = train ? train->line : h_.rng()() & line_max();
    dut_->train_part_i = train ? train->part : static_cast<uint32_t>(h_.below(partitions_));
    dut_->train_id_i = train ? train->id : static_cast<uint32_t>(h_.below(16));
    dut_->eval();

    // Spacing of the sends, against the balance before this cycle's send
    if (sent) {
      const uint64_t gap = h_.cycle() - last_sent_;
      if (balance_ == 0) {
        h_.check(last_sent_ == kNever || gap >= kProbeGap, "throttled prefetches sent " + std::to_string(gap) +
                                                                " cycles apart");
      }
      last_sent_ = h_.cycle();
      ++sent_;
    }

    // A request taken in the cycle that the enable falls is dropped by the port
    const bool taken = dut_->pf_valid_o && dut_->pf_ready_i;
    if (taken && !disabled_now_) {
      const uint64_t line = dut_->pf_line_o;
      if (!enabled_) {
        h_.error("prefetch of " + std::to_string(line) + " while disabled");
      } else {
        const std::string fault = model_.issue(line, dut_->pf_part_o, h_.cycle(), distance_, kLateWindow);
        h_.check(fault.empty(), fault);
      }
    }
    if (train && enabled_) model_.train(train->line, train->part, h_.cycle());

    // Port state
    if (grant) {
      seen_.push_back(held_line_);
      held_ = false;
    }
    if (taken && enabled_) {
      held_ = true;
      held_line_ = dut_->pf_line_o;
    }
    if (!enabled_) held_ = false;
    granted_before_ = granted_;
    granted_ = grant;

    // Usefulness balance, saturating at 0 and kBalanceMax
    const uint32_t sum = balance_ + 2 * alloc;
    balance_ = sum > kBalanceMax ? kBalanceMax - sent : sum != 0 ? sum - sent : 0;
    disabled_now_ = false;
    clock();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(nullptr);
  }

  void feed(const std::vector<Train>& trains, int gap = 0) {
    for (const auto& train : trains) {
      step(&train);
      idle(gap);
    }
  }

  // Waits for the streams to reach their distance, then checks that they did.
  void settle(const std::string& what) {
    idle(std::max<int>(kSettle, 2 * streams_ * static_cast<int>(distance_) + 64));
    const std::string fault = model_.settled(distance_);
    h_.check(fault.empty(), what + ": " + fault);
  }

  void expect_seen(const std::string& what, const std::vector<uint64_t>& lines) {
    if (seen_ != lines) {
      std::string text = what + ": saw";
      for (size_t i = 0; i < std::min<size_t>(seen_.size(), 8); ++i) text += " " + std::to_string(seen_[i]);
      text += seen_.size() > 8 ? " ..." : "";
      h_.error(text + " (" + std::to_string(seen_.size()) + " prefetches, " + std::to_string(lines.size()) +
               " expected)");
    }
    seen_.clear();
  }

 private:
  void clock() {
    dut_->eval();
    h_.context()->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    h_.context()->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
    h_.tick();
  }

  tb::Harness h_;
  std::unique_ptr<Vtb_prefetch> dut_;
  pf::Model model_;
  int streams_ = 0;
  int line_bits_ = 0;
  uint32_t partitions_ = 0;
  uint32_t distance_ = kDefaultDistance;
  bool enabled_ = true;
  bool disabled_now_ = false;  // the enable fell in this cycle
  double credit_chance_ = 1.0;
  uint64_t credit_back_ = 0;  // first cycle with the credit returned
  bool held_ = false;
  uint64_t held_line_ = 0;
  bool granted_ = false;  // the port's grants of the last two cycles
  bool granted_before_ = false;
  std::vector<uint64_t> seen_;  // lines in the order the port granted them
  uint64_t last_sent_ = kNever;
  uint64_t sent_ = 0;
  uint32_t balance_ = 0;
  uint32_t alloc_ = 2;
  bool alloc_random_ = false;
  double alloc_chance_ = 1.0;

 public:
  uint64_t sent() const { return sent_; }
};

std::vector<uint64_t> run_of(uint64_t first, uint32_t count, bool down) {
  std::vector<uint64_t> lines;
  for (uint32_t i = 0; i < count; ++i) lines.push_back(down ? first - i : first + i);
  return lines;
}

std::vector<Train> trains_of(uint64_t first, uint32_t count, bool down, uint32_t part = 0, uint32_t id = 0) {
  std::vector<Train> trains;
  for (uint64_t line : run_of(first, count, down)) trains.push_back({line, part, id});
  return trains;
}

void expect_count(Bench& bench, const std::string& what, size_t count) {
  bench.harness().check(bench.seen().size() == count, what + ": " + std::to_string(bench.seen().size()) +
                                                          " prefetches, " + std::to_string(count) + " expected");
  bench.clear_seen();
}

// DIRECTED CASES
void directed(Bench& bench) {
  const uint32_t d = kDefaultDistance;

  // Two adjacent lines confirm an ascending stream
  bench.reset();
  bench.feed(trains_of(0x1000, 2, false, 3));
  bench.settle("ascending");
  bench.expect_seen("ascending", run_of(0x1002, d, false));

  // Demand behind the front issues only the new lines at the far end
  bench.feed(trains_of(0x1002, 10, false, 3));
  bench.settle("advance");
  bench.expect_seen("advance", run_of(0x1002 + d, 10, false));

  // A repeated line and a step back leave the stream where it is
  bench.feed({{0x100b, 3, 1}, {0x100a, 3, 1}, {0x100b, 3, 1}});
  bench.settle("repeat");
  bench.expect_seen("repeat", {});

  // Descending
  bench.reset();
  bench.feed(trains_of(0x2000, 2, true, 5));
  bench.settle("descending");
  bench.expect_seen("descending", run_of(0x1ffe, d, true));

  // Lines that are not adjacent confirm nothing
  bench.reset();
  bench.feed({{0x3000, 0, 0}, {0x3002, 0, 0}, {0x3004, 0, 0}, {0x3010, 0, 0}, {0x3008, 0, 0}});
  bench.settle("no stream");
  bench.expect_seen("no stream", {});

  // Distance, including zero and a change in mid-stream
  bench.reset();
  bench.set_distance(5);
  bench.feed(trains_of(0x4000, 2, false));
  bench.settle("distance 5");
  bench.expect_seen("distance 5", run_of(0x4002, 5, false));
  bench.set_distance(0);
  bench.feed(trains_of(0x4002, 8, false));
  bench.settle("distance 0");
  bench.expect_seen("distance 0", {});
  bench.set_distance(12);
  bench.settle("distance 12");
  bench.expect_seen("distance 12", run_of(0x400a, 12, false));
  bench.set_distance(d);

  // 4 KB boundaries are crossed, and a stream stops at either end of the
  // address space
  bench.reset();
  bench.feed(trains_of(0x5000 * 64 - 2, 2, false));
  bench.settle("page crossing");
  bench.expect_seen("page crossing", run_of(0x5000 * 64, d, false));
  bench.reset();
  const uint64_t top = bench.line_max();
  bench.feed(trains_of(top - 4, 2, false));
  bench.settle("top of the address space");
  bench.expect_seen("top of the address space", run_of(top - 2, 3, false));
  bench.reset();
  bench.feed(trains_of(3, 2, true));
  bench.settle("bottom of the address space");
  bench.expect_seen("bottom of the address space", run_of(1, 2, true));

  // Interleaved IDs keep their own streams and partitions. Each stream runs
  // two lines past its confirmation, so it prefetches two lines more.
  bench.reset();
  std::vector<Train> mixed;
  for (uint32_t i = 0; i < 4; ++i) {
    mixed.push_back({0x6000 + i, 1, 2});
    mixed.push_back({0x9000 - i, 7, 9});
    mixed.push_back({0xc000 + 4 * i, 4, 2});
  }
  bench.feed(mixed);
  bench.settle("interleaved IDs");
  expect_count(bench, "interleaved IDs", 2 * (d + 2));

  // Streams with room are served in turn, so when the first of three
  // streams confirmed together reaches its distance the others are close
  bench.reset();
  bench.feed({{0x20000, 0, 0}, {0x30000, 0, 0}, {0x40000, 0, 0}});
  bench.feed({{0x20001, 0, 0}, {0x30001, 0, 0}, {0x40001, 0, 0}});
  bench.settle("three streams");
  {
    std::vector<uint32_t> count(3, 0);
    for (uint64_t line : bench.seen()) {
      const uint64_t s = (line >> 16) - 2;
      if (s > 2) continue;
      if (++count[s] == d) {
        const uint32_t least = std::min({count[0], count[1], count[2]});
        bench.harness().check(least + 4 >= d, "three streams: one stream at " + std::to_string(least) +
                                                  " prefetches when another reached " + std::to_string(d));
        break;
      }
    }
    expect_count(bench, "three streams", 3 * d);
  }

  // Replacement of the least recently used stream
  bench.reset();
  const int n = bench.streams();
  for (int s = 0; s < n; ++s) bench.feed({{0x10000 + 0x100 * uint64_t(s), 0, 0}});
  bench.feed({{0x10000, 0, 0}});  // stream 0 becomes the most recent
  bench.feed({{0x20000, 0, 0}});  // replaces stream 1
  bench.feed({{0x10101, 0, 0}});  // no longer a neighbour of a stream
  bench.settle("replacement");
  bench.expect_seen("replacement", {});
  bench.feed({{0x10001, 0, 0}});  // stream 0 survived
  bench.settle("replacement survivor");
  bench.expect_seen("replacement survivor", run_of(0x10002, d, false));

  // Disable drops every stream and stops issue at once
  bench.reset();
  bench.set_credit_chance(0.0);
  bench.feed(trains_of(0x7000, 2, false));
  bench.idle(10);
  bench.set_enable(false);
  bench.set_credit_chance(1.0);
  bench.idle(20);
  bench.set_enable(true);
  bench.feed(trains_of(0x7002, 1, false));
  bench.settle("disabled");
  bench.expect_seen("disabled", {});
  bench.feed(trains_of(0x7003, 1, false));
  bench.settle("re-enabled");
  bench.expect_seen("re-enabled", run_of(0x7004, d, false));

  // A stalled request port holds the prefetches back and loses none
  bench.reset();
  bench.set_credit_chance(0.2);
  bench.feed(trains_of(0x8000, 2, true, 2));
  bench.idle(4 * kSettle);
  bench.settle("backpressure");
  bench.expect_seen("backpressure", run_of(0x7ffe, d, true));
  bench.set_credit_chance(1.0);

  // Without allocations the balance stays at zero after reset and requests
  // leave one per probe gap, then at full rate once allocations come back
  bench.reset();
  bench.set_alloc(0);
  bench.feed(trains_of(0x9000, 2, false));
  bench.idle(20 * static_cast<int>(kProbeGap));
  const size_t probes = bench.seen().size();
  bench.harness().check(probes >= 18 && probes <= 21, "throttled: " + std::to_string(probes) +
                                                          " prefetches in 20 probe gaps");
  bench.set_alloc(1);
  bench.settle("throttle released");
  bench.expect_seen("throttle released", run_of(0x9002, d, false));

  // A throttled stream whose slice credit is withheld for a chosen number of
  // cycles from the one in which the port takes a prefetch. The step checks
  // that the next send still waits a whole probe gap after the held one
  // leaves, at a zero balance and at a balance of two.
  for (const uint32_t alloc : {0u, 1u}) {
    bench.reset();
    bench.set_alloc(0);
    bench.feed(trains_of(0xa000, 2, false));
    for (const uint64_t hold : {40, 33, 32, 31, 30, 29, 3, 2, 1, 64}) {
      for (uint64_t wait = 0; !bench.held() && wait < 4 * kProbeGap; ++wait) bench.idle(1);
      if (!bench.harness().check(bench.held(), "credit held " + std::to_string(hold) + " cycles: no prefetch taken")) {
        break;
      }
      const uint64_t before = bench.sent();
      bench.hold_credit(hold);
      bench.set_alloc(alloc);
      bench.idle(1);
      bench.set_alloc(0);
      bench.idle(static_cast<int>(hold + 3 * kProbeGap));
      bench.harness().check(bench.sent() >= before + 2, "credit held " + std::to_string(hold) + " cycles: " +
                                                            std::to_string(bench.sent() - before) + " sent after it");
    }
    bench.clear_seen();
  }
  bench.set_alloc(2);
}

// RANDOM STREAMS
// Up to twice as many demand streams as the table holds, each moving up or
// down one line at a time with repeats, jumps and new starts, interleaved at
// random, with random request-port stalls.
void random_streams(Bench& bench, int rounds) {
  tb::Harness& h = bench.harness();
  for (int round = 0; round < rounds; ++round) {
    bench.reset();
    const int active = 1 + static_cast<int>(h.below(2 * bench.streams()));
    bench.set_distance(static_cast<uint32_t>(1 + h.below(round % 2 ? 32 : 128)));
    bench.set_credit_chance(0.3 + 0.7 * double(h.below(8)) / 7.0);
    struct Walker {
      uint64_t line;
      bool down;
      uint32_t part;
    };
    std::vector<Walker> walkers;
    for (int w = 0; w < active; ++w) {
      walkers.push_back({(h.rng()() & (bench.line_max() >> 2)) + 0x10000, h.chance(0.5),
                         static_cast<uint32_t>(h.below(bench.partitions()))});
    }
    const double busy = 0.2 + 0.7 * double(h.below(8)) / 7.0;
    if (round % 4 == 3) {
      bench.set_alloc(1, false, 0.01);  // balance mostly at zero
    } else {
      bench.set_alloc(round % 3 == 2 ? 1 : 2, round % 3 == 2);
    }
    for (int cycle = 0; cycle < 6000; ++cycle) {
      if (!h.chance(busy)) {
        bench.step(nullptr);
        continue;
      }
      Walker& w = walkers[h.below(walkers.size())];
      const double kind = std::uniform_real_distribution<double>(0.0, 1.0)(h.rng());
      if (kind < 0.85) {
        w.line = w.down ? w.line - 1 : w.line + 1;
      } else if (kind < 0.92) {
        // repeat of the same line
      } else if (kind < 0.97) {
        // Far enough that the new stream's prefetches never overlap the
        // old one's, so that every prefetch names one stream
        w.line += w.down ? -uint64_t(300 + h.below(300)) : uint64_t(300 + h.below(300));
      } else {
        w.line = (h.rng()() & (bench.line_max() >> 2)) + 0x10000;
        w.down = h.chance(0.5);
      }
      const Train train{w.line, w.part, static_cast<uint32_t>(h.below(16))};
      bench.step(&train);
    }
    bench.set_credit_chance(1.0);
    bench.set_alloc(2);
    bench.settle("random round " + std::to_string(round));
    bench.clear_seen();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  tb::Harness& h = bench.harness();
  std::printf("prefetch: %d streams, %u partitions\n", bench.streams(), bench.partitions());
  directed(bench);
  random_streams(bench, 24);
  std::printf("prefetch: %llu prefetches checked, %llu raced with demand or replacement, %llu streams, %llu confirmed\n",
              static_cast<unsigned long long>(bench.model().issued()),
              static_cast<unsigned long long>(bench.model().late()),
              static_cast<unsigned long long>(bench.model().allocated()),
              static_cast<unsigned long long>(bench.model().confirmed()));
  h.check(bench.model().late() > 0, "no prefetch ever raced with demand or replacement");
  return h.finish();
}
