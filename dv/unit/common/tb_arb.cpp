#include <algorithm>
#include <array>
#include <memory>
#include <vector>

#include "Vtb_arb.h"
#include "tb_util.h"

namespace {

constexpr unsigned kNumArbs = 5;
constexpr std::array<unsigned, kNumArbs> kSize = {1, 3, 4, 8, 5};
constexpr std::array<unsigned, kNumArbs> kAgeWidth = {4, 4, 4, 4, 2};

// Round robin from the requester after the last one served, over the aged
// requesters when there are any.
class ArbModel {
 public:
  ArbModel(unsigned size, unsigned age_width)
      : size_(size), wait_max_((1u << age_width) - 1), wait_(size), aged_(size) {
    reset();
  }

  void reset() {
    std::fill(wait_.begin(), wait_.end(), 0);
    std::fill(aged_.begin(), aged_.end(), false);
    last_ = size_ - 1;
  }

  bool aged(unsigned i) const { return aged_[i]; }

  // The pick of plain round robin, to count the grants that aging changed
  int plain_grant(unsigned req) const {
    for (unsigned step = 1; step <= size_; ++step) {
      const unsigned i = (last_ + step) % size_;
      if ((req >> i) & 1) return static_cast<int>(i);
    }
    return -1;
  }

  int grant(unsigned req) const {
    unsigned aged_req = 0;
    for (unsigned i = 0; i < size_; ++i) {
      if (aged_[i]) aged_req |= req & (1u << i);
    }
    const unsigned candidates = aged_req != 0 ? aged_req : req;
    for (unsigned step = 1; step <= size_; ++step) {
      const unsigned i = (last_ + step) % size_;
      if ((candidates >> i) & 1) return static_cast<int>(i);
    }
    return -1;
  }

  void update(unsigned req, bool ack, unsigned limit) {
    const int served = ack ? grant(req) : -1;
    for (unsigned i = 0; i < size_; ++i) {
      if (!((req >> i) & 1) || static_cast<int>(i) == served) {
        wait_[i] = 0;
      } else if (wait_[i] < wait_max_) {
        ++wait_[i];
      }
      aged_[i] = wait_[i] >= limit;
    }
    if (served >= 0) last_ = static_cast<unsigned>(served);
  }

 private:
  unsigned size_;
  unsigned wait_max_;
  std::vector<unsigned> wait_;
  std::vector<bool> aged_;
  unsigned last_ = 0;
};

enum class Mode { kHeld, kRandom, kSaturated };

struct Phase {
  Mode mode;
  double new_probability;  // a requester raises its request
  double ack_probability;
  int age_limit;           // -1 picks one at random per arbiter
};

constexpr std::array<Phase, 9> kPhases = {{
    {Mode::kSaturated, 1.0, 1.0, 15},
    {Mode::kHeld, 0.3, 0.3, 2},
    {Mode::kHeld, 0.5, 0.1, 0},
    {Mode::kHeld, 0.1, 0.6, 1},
    {Mode::kHeld, 0.7, 0.05, 3},
    {Mode::kRandom, 0.5, 0.5, 2},
    {Mode::kRandom, 0.8, 0.2, -1},
    {Mode::kHeld, 0.4, 0.25, -1},
    {Mode::kHeld, 0.9, 0.15, 5},
}};
constexpr uint64_t kPhaseCycles = 6000;

}  // namespace

int main(int argc, char** argv) {
  tb::Harness h(argc, argv, "arb", 100000);
  auto dut = std::make_unique<Vtb_arb>(h.context());

  std::vector<ArbModel> models;
  for (unsigned a = 0; a < kNumArbs; ++a) models.emplace_back(kSize[a], kAgeWidth[a]);
  std::array<unsigned, kNumArbs> req{};
  std::array<unsigned, kNumArbs> limit{};
  std::array<std::vector<unsigned>, kNumArbs> overtaken;
  std::array<std::vector<uint64_t>, kNumArbs> served_count;
  std::array<unsigned, kNumArbs> max_overtaken{};
  std::array<uint64_t, kNumArbs> aging_decided{};
  for (unsigned a = 0; a < kNumArbs; ++a) {
    overtaken[a].assign(kSize[a], 0);
    served_count[a].assign(kSize[a], 0);
  }

  auto clock = [&] {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  };
  auto reset_all = [&] {
    for (unsigned a = 0; a < kNumArbs; ++a) {
      models[a].reset();
      req[a] = 0;
      std::fill(overtaken[a].begin(), overtaken[a].end(), 0);
    }
  };

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->req_i = 0;
  dut->ack_i = 0;
  dut->age_limit_i = 0;
  dut->eval();
  for (int i = 0; i < 3; ++i) clock();
  dut->rst_ni = 1;
  dut->eval();

  bool running = true;
  for (uint64_t cycle = 0; running && cycle < kPhaseCycles * kPhases.size(); ++cycle) {
    running = h.tick();
    const unsigned phase_index = static_cast<unsigned>(cycle / kPhaseCycles);
    const Phase& phase = kPhases[phase_index];
    const bool phase_start = cycle % kPhaseCycles == 0;

    // Reset in mid-traffic
    if (cycle == kPhaseCycles * 4 + 321) {
      dut->rst_ni = 0;
      dut->eval();
      reset_all();
      clock();
      dut->rst_ni = 1;
      dut->eval();
    }

    // DRIVE
    if (phase_start) {
      for (unsigned a = 0; a < kNumArbs; ++a) {
        const unsigned limit_max = (1u << kAgeWidth[a]) - 1;
        limit[a] = phase.age_limit < 0 ? static_cast<unsigned>(h.below(limit_max + 1))
                                       : std::min<unsigned>(phase.age_limit, limit_max);
        std::fill(served_count[a].begin(), served_count[a].end(), 0);
      }
    }
    uint64_t req_vector = 0;
    uint32_t limit_vector = 0;
    uint32_t ack_vector = 0;
    for (unsigned a = 0; a < kNumArbs; ++a) {
      const unsigned all = (1u << kSize[a]) - 1;
      switch (phase.mode) {
        case Mode::kSaturated:
          req[a] = all;
          break;
        case Mode::kHeld:
          for (unsigned i = 0; i < kSize[a]; ++i) {
            if (h.chance(phase.new_probability)) req[a] |= 1u << i;
          }
          break;
        case Mode::kRandom:
          req[a] = 0;
          for (unsigned i = 0; i < kSize[a]; ++i) {
            if (h.chance(phase.new_probability)) req[a] |= 1u << i;
          }
          break;
      }
      req_vector |= static_cast<uint64_t>(req[a]) << (8 * a);
      limit_vector |= limit[a] << (4 * a);
      if (req[a] != 0 && h.chance(phase.ack_probability)) ack_vector |= 1u << a;
    }
    dut->req_i = req_vector;
    dut->age_limit_i = limit_vector;
    dut->ack_i = ack_vector;
    dut->eval();

    // CHECK AND UPDATE
    for (unsigned a = 0; a < kNumArbs; ++a) {
      const std::string tag = "arbiter " + std::to_string(a) + ": ";
      const int expected = models[a].grant(req[a]);
      const unsigned grant = static_cast<unsigned>((dut->grant_o >> (8 * a)) & 0xff);
      const unsigned grant_idx = (dut->grant_idx_o >> (4 * a)) & 0xf;
      const bool grant_valid = (dut->grant_valid_o >> a) & 1;
      const bool ack = (ack_vector >> a) & 1;

      h.check(grant_valid == (expected >= 0), tag + "grant_valid_o wrong");
      if (expected >= 0) {
        h.check(grant == (1u << expected),
                tag + "grant_o " + std::to_string(grant) + ", expected requester " + std::to_string(expected));
        h.check(grant_idx == static_cast<unsigned>(expected), tag + "grant_idx_o wrong");
      } else {
        h.check(grant == 0, tag + "grant_o without a request");
      }

      // Aging bound, from the model's view of who is aged
      if (ack && expected >= 0) {
        const unsigned winner = static_cast<unsigned>(expected);
        if (models[a].plain_grant(req[a]) != expected) ++aging_decided[a];
        ++served_count[a][winner];
        for (unsigned i = 0; i < kSize[a]; ++i) {
          const bool waiting_aged = ((req[a] >> i) & 1) && models[a].aged(i);
          if (!waiting_aged || i == winner) continue;
          h.check(models[a].aged(winner), tag + "non-aged requester served ahead of an aged one");
          ++overtaken[a][i];
          max_overtaken[a] = std::max(max_overtaken[a], overtaken[a][i]);
          h.check(overtaken[a][i] <= kSize[a] - 1, tag + "aging bound of N-1 grants exceeded");
        }
      }
      for (unsigned i = 0; i < kSize[a]; ++i) {
        const bool served = ack && expected == static_cast<int>(i);
        if (served || !((req[a] >> i) & 1) || !models[a].aged(i)) overtaken[a][i] = 0;
      }

      models[a].update(req[a], ack, limit[a]);
      if (ack && expected >= 0 && phase.mode != Mode::kRandom) req[a] &= ~(1u << expected);
    }

    // Fairness with every requester up and every grant taken
    if (phase.mode == Mode::kSaturated && (cycle + 1) % kPhaseCycles == 0) {
      for (unsigned a = 0; a < kNumArbs; ++a) {
        const auto [low, high] = std::minmax_element(served_count[a].begin(), served_count[a].end());
        h.check(*high - *low <= 1, "arbiter " + std::to_string(a) + ": unfair under saturation");
      }
    }
    clock();
  }

  // The bound must have been reached, or the runs did not test it.
  for (unsigned a = 0; a < kNumArbs; ++a) {
    std::printf("arb: arbiter %u (N=%u) most grants to others while aged %u, grants decided by age %llu\n",
                a, kSize[a], max_overtaken[a], static_cast<unsigned long long>(aging_decided[a]));
    if (kSize[a] > 2) {
      h.check(aging_decided[a] > 0, "arbiter " + std::to_string(a) + " never let age decide a grant");
    }
    h.check(max_overtaken[a] == kSize[a] - 1,
            "arbiter " + std::to_string(a) + " never reached its aging bound");
  }
  dut->final();
  return h.finish();
}
