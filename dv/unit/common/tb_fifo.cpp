#include <array>
#include <deque>
#include <memory>

#include "Vtb_fifo.h"
#include "tb_util.h"

namespace {

constexpr unsigned kNumFifos = 6;
constexpr std::array<unsigned, kNumFifos> kDepth = {1, 2, 3, 4, 7, 2};

struct Phase {
  double in_probability;
  double out_probability;
  double flush_probability;
};

constexpr std::array<Phase, 6> kPhases = {{
    {0.9, 0.9, 0.0},
    {0.9, 0.2, 0.0},
    {0.2, 0.9, 0.0},
    {1.0, 1.0, 0.0},
    {0.6, 0.6, 0.02},
    {0.5, 0.5, 0.002},
}};
constexpr uint64_t kPhaseCycles = 4000;

}  // namespace

int main(int argc, char** argv) {
  tb::Harness h(argc, argv, "fifo", 100000);
  auto dut = std::make_unique<Vtb_fifo>(h.context());
  std::array<std::deque<uint16_t>, kNumFifos> model;
  std::array<uint64_t, kNumFifos> pops{};

  auto clock = [&] {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  };
  auto set_bit = [](auto& vector, unsigned index, bool value) {
    vector = value ? (vector | (1u << index)) : (vector & ~(1u << index));
  };

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->flush_i = 0;
  dut->in_valid_i = 0;
  dut->out_ready_i = 0;
  dut->eval();
  for (int i = 0; i < 3; ++i) clock();
  dut->rst_ni = 1;
  dut->eval();

  const uint64_t reset_cycle = kPhaseCycles * 2 + 1234;
  bool running = true;
  for (uint64_t cycle = 0; running && cycle < kPhaseCycles * kPhases.size(); ++cycle) {
    running = h.tick();
    const Phase& phase = kPhases[cycle / kPhaseCycles];

    // Reset in mid-traffic, then traffic again from the first cycle after it
    if (cycle == reset_cycle) {
      dut->rst_ni = 0;
      dut->eval();
      for (auto& queue : model) queue.clear();
      clock();
      clock();
      dut->rst_ni = 1;
      dut->eval();
    }

    // DRIVE
    for (unsigned i = 0; i < kNumFifos; ++i) {
      set_bit(dut->in_valid_i, i, h.chance(phase.in_probability));
      set_bit(dut->out_ready_i, i, h.chance(phase.out_probability));
      set_bit(dut->flush_i, i, h.chance(phase.flush_probability));
      dut->in_data_i[i / 2] = static_cast<uint32_t>(h.below(1ull << 32));
    }
    dut->eval();

    // in_ready_o must not follow out_ready_i in the same cycle
    const auto ready = dut->in_ready_o;
    const auto out_ready = dut->out_ready_i;
    dut->out_ready_i = ~out_ready & ((1u << kNumFifos) - 1);
    dut->eval();
    h.check(dut->in_ready_o == ready, "in_ready_o changed with out_ready_i");
    dut->out_ready_i = out_ready;
    dut->eval();

    // CHECK AND UPDATE
    for (unsigned i = 0; i < kNumFifos; ++i) {
      auto& queue = model[i];
      const std::string tag = "fifo " + std::to_string(i) + ": ";
      const bool in_valid = (dut->in_valid_i >> i) & 1;
      const bool in_ready = (dut->in_ready_o >> i) & 1;
      const bool out_valid = (dut->out_valid_o >> i) & 1;
      const bool out_ready_bit = (dut->out_ready_i >> i) & 1;
      const bool flush = (dut->flush_i >> i) & 1;
      const uint16_t in_data = static_cast<uint16_t>(dut->in_data_i[i / 2] >> (16 * (i % 2)));
      const uint16_t out_data = static_cast<uint16_t>(dut->out_data_o[i / 2] >> (16 * (i % 2)));
      const unsigned count = static_cast<unsigned>((dut->count_o >> (8 * i)) & 0xff);

      h.check(in_ready == (queue.size() < kDepth[i]), tag + "in_ready_o wrong");
      h.check(out_valid == !queue.empty(), tag + "out_valid_o wrong");
      h.check(count == queue.size(), tag + "count_o " + std::to_string(count) + ", expected " +
                                         std::to_string(queue.size()));
      if (out_valid && !queue.empty()) {
        h.check(out_data == queue.front(), tag + "out_data_o out of order");
      }

      if (flush) {
        queue.clear();
        continue;
      }
      if (out_valid && out_ready_bit && !queue.empty()) {
        queue.pop_front();
        ++pops[i];
      }
      if (in_valid && in_ready) {
        queue.push_back(in_data);
      }
    }
    clock();
  }

  for (unsigned i = 0; i < kNumFifos; ++i) {
    h.check(pops[i] > 1000, "fifo " + std::to_string(i) + " moved too little data");
  }
  dut->final();
  return h.finish();
}
