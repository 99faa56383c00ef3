#include <deque>
#include <memory>

#include "Vtb_rst_sync.h"
#include "tb_util.h"

namespace {
constexpr unsigned kRounds = 2000;
constexpr unsigned kDataStages = 3;
}  // namespace

int main(int argc, char** argv) {
  tb::Harness h(argc, argv, "rst_sync", 200000);
  auto dut = std::make_unique<Vtb_rst_sync>(h.context());

  // The data synchronizer model is a shift register that reset fills with ones.
  std::deque<bool> data_model(kDataStages, true);

  auto rising = [&] {
    dut->clk_i = 1;
    dut->eval();
    if (dut->rst_ni) {
      data_model.push_back(dut->d_i);
      data_model.pop_front();
    }
  };
  auto falling = [&] {
    dut->clk_i = 0;
    dut->eval();
  };
  auto assert_reset = [&] {
    dut->rst_ni = 0;
    dut->eval();
    data_model.assign(kDataStages, true);
    h.check(!dut->rst_no, "rst_no not asserted at once by rst_ni");
    h.check(dut->q_o, "sync cell output not at its reset value");
  };

  dut->clk_i = 0;
  dut->d_i = 0;
  dut->rst_ni = 1;
  dut->eval();
  assert_reset();

  bool running = true;
  for (unsigned round = 0; running && round < kRounds; ++round) {
    // Held in reset for a few edges, asserted in either clock phase
    const unsigned held = 1 + static_cast<unsigned>(h.below(4));
    for (unsigned i = 0; i < held; ++i) {
      running = h.tick();
      rising();
      h.check(!dut->rst_no, "rst_no released while rst_ni is low");
      falling();
    }

    // Release in the low or the high phase of the clock
    const bool release_high = h.chance(0.5);
    if (release_high) {
      dut->clk_i = 1;
      dut->eval();
    }
    dut->rst_ni = 1;
    dut->eval();
    h.check(!dut->rst_no, "rst_no released without a clock edge");
    if (release_high) falling();

    // Two rising edges to release, then run with data until the next reset
    const unsigned run = 2 + static_cast<unsigned>(h.below(12));
    for (unsigned edge = 1; running && edge <= run; ++edge) {
      running = h.tick();
      dut->d_i = h.chance(0.5);
      dut->eval();
      rising();
      h.check(dut->rst_no == (edge >= 2), "rst_no wrong " + std::to_string(edge) + " edges after release");
      h.check(dut->q_o == data_model.front(), "sync cell latency is not three edges");
      falling();
    }

    // Next reset in the low or the high phase
    if (h.chance(0.5)) {
      dut->clk_i = 1;
      dut->eval();
      assert_reset();
      falling();
    } else {
      assert_reset();
    }
  }

  dut->final();
  return h.finish();
}
