#include <array>
#include <deque>
#include <memory>

#include "Vtb_skid.h"
#include "tb_util.h"

namespace {

constexpr unsigned kEntries = 2;

struct Phase {
  double in_probability;
  double out_probability;
};

constexpr std::array<Phase, 5> kPhases = {{
    {1.0, 1.0},
    {0.9, 0.9},
    {0.9, 0.2},
    {0.2, 0.9},
    {0.5, 0.5},
}};
constexpr uint64_t kPhaseCycles = 5000;

}  // namespace

int main(int argc, char** argv) {
  tb::Harness h(argc, argv, "skid", 100000);
  auto dut = std::make_unique<Vtb_skid>(h.context());
  std::deque<uint32_t> model;
  uint64_t streaming_transfers = 0;

  auto clock = [&] {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  };

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->in_valid_i = 0;
  dut->out_ready_i = 0;
  dut->eval();
  for (int i = 0; i < 3; ++i) clock();
  dut->rst_ni = 1;
  dut->eval();

  const uint64_t reset_cycle = kPhaseCycles * 2 + 777;
  bool running = true;
  for (uint64_t cycle = 0; running && cycle < kPhaseCycles * kPhases.size(); ++cycle) {
    running = h.tick();
    const Phase& phase = kPhases[cycle / kPhaseCycles];

    // Reset in mid-traffic, then traffic again from the first cycle after it
    if (cycle == reset_cycle) {
      dut->rst_ni = 0;
      dut->eval();
      model.clear();
      clock();
      dut->rst_ni = 1;
      dut->eval();
    }

    // DRIVE
    dut->in_valid_i = h.chance(phase.in_probability);
    dut->out_ready_i = h.chance(phase.out_probability);
    dut->in_data_i = static_cast<uint32_t>(h.below(1ull << 32));
    dut->eval();

    // in_ready_o must not follow out_ready_i in the same cycle
    const bool in_ready = dut->in_ready_o;
    dut->out_ready_i = !dut->out_ready_i;
    dut->eval();
    h.check(dut->in_ready_o == in_ready, "in_ready_o changed with out_ready_i");
    dut->out_ready_i = !dut->out_ready_i;
    dut->eval();

    // CHECK AND UPDATE
    h.check(in_ready == (model.size() < kEntries), "in_ready_o wrong");
    h.check(dut->out_valid_o == !model.empty(), "out_valid_o wrong");
    if (dut->out_valid_o && !model.empty()) {
      h.check(dut->out_data_o == model.front(), "out_data_o out of order");
    }
    if (dut->out_valid_o && dut->out_ready_i && !model.empty()) {
      model.pop_front();
      if (cycle < kPhaseCycles) ++streaming_transfers;
    }
    if (dut->in_valid_i && in_ready) {
      model.push_back(dut->in_data_i);
    }
    clock();
  }

  // With both sides always ready, only the first cycle after reset is lost.
  h.check(streaming_transfers == kPhaseCycles - 1,
          "full throughput lost: " + std::to_string(streaming_transfers) + " transfers in " +
              std::to_string(kPhaseCycles) + " cycles");
  dut->final();
  return h.finish();
}
