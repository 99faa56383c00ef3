// Crossbar traffic against per-pair order queues: random, streaming, contention and idle latency.
#include <algorithm>
#include <array>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_xbar.h"
#include "tb_util.h"
#include "wide_bits.h"

namespace {

using bits::Words;

constexpr int kMaxPorts = 8;
constexpr int kMaxSlices = 16;
constexpr int kOpWrite = 1;

// Cycles from the ingress output register to the slice input, and from the
// slice response to the port output, as the latency budget places them. A
// request or response that finds its queue empty bypasses it, and the slice
// registers the request on arrival.
constexpr uint64_t kReqLatency = 1;
constexpr uint64_t kRspLatency = 1;

// A pair with two credits and a five-cycle credit round trip carries two
// flits every five cycles.
constexpr double kPairRate = 0.4;

struct Traffic {
  double req;      // chance a port sends a request in a cycle
  double wdata;    // chance a port sends a write-data flit
  double rsp;      // chance a slice sends a response
  double ready;    // chance a slice takes a request or flit
};

struct ExpectedTap {
  bool valid = false;
  bool write = false;
  bool excl = false;
  uint32_t port = 0;
  uint32_t axi_id = 0;
  uint64_t line = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv) : h_(argc, argv, "xbar", 400000), dut_(new Vtb_xbar(h_.context())) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->age_limit_i = 0;
    dut_->eval();
    ports_ = dut_->num_ports_o;
    slices_ = dut_->num_slices_o;
    req_w_ = dut_->req_width_o;
    wdata_w_ = dut_->wdata_width_o;
    rsp_w_ = dut_->rsp_width_o;
    req_depth_ = dut_->req_depth_o;
    wdata_depth_ = dut_->wdata_depth_o;
    rsp_depth_ = dut_->rsp_depth_o;
    slice_w_ = 0;
    while ((1 << slice_w_) < slices_) ++slice_w_;
    port_w_ = 0;
    while ((1 << port_w_) < ports_) ++port_w_;
    if (port_w_ == 0) port_w_ = 1;
    if (slice_w_ == 0) slice_w_ = 1;
  }

  tb::Harness& harness() { return h_; }

  // Reset, with every queue and credit back at its start
  void reset(uint32_t age_limit) {
    dut_->age_limit_i = age_limit;
    dut_->rst_ni = 0;
    dut_->req_valid_i = 0;
    dut_->wdata_valid_i = 0;
    dut_->slice_rsp_valid_i = 0;
    dut_->slice_req_ready_i = 0;
    dut_->slice_wdata_ready_i = 0;
    dut_->eval();
    clock();
    clock();
    dut_->rst_ni = 1;
    dut_->eval();
    for (int p = 0; p < kMaxPorts; ++p) {
      for (int s = 0; s < kMaxSlices; ++s) {
        req_q_[p][s].clear();
        wdata_q_[p][s].clear();
        rsp_q_[s][p].clear();
        req_credit_[p][s] = req_depth_;
        wdata_credit_[p][s] = wdata_depth_;
        rsp_credit_[s][p] = rsp_depth_;
      }
    }
    for (auto& tap : tap_expected_) tap = ExpectedTap{};
  }

  // One cycle of traffic. A negative target lets every source pick at random.
  struct Plan {
    Traffic traffic;
    int req_port = -1;    // only this port sends, when not negative
    int req_slice = -1;   // every request goes to this slice, when not negative
    int rsp_slice = -1;
    int rsp_port = -1;
  };

  struct Counts {
    uint64_t req_out = 0;
    uint64_t wdata_out = 0;
    uint64_t rsp_out = 0;
    uint64_t req_starved = 0;  // cycles a sender wanted to send and had no credit
    std::array<uint64_t, kMaxPorts> req_from{};
  };

  bool step(const Plan& plan, Counts& counts) {
    if (!h_.tick()) return false;

    // DRIVE INGRESS SIDE
    uint32_t req_valid = 0;
    uint32_t wdata_valid = 0;
    for (int p = 0; p < ports_; ++p) {
      if (plan.req_port >= 0 && p != plan.req_port) continue;
      if (h_.chance(plan.traffic.req)) {
        const int s = plan.req_slice >= 0 ? plan.req_slice : static_cast<int>(h_.below(slices_));
        if (req_credit_[p][s] > 0) {
          --req_credit_[p][s];
          Words raw = bits::random(h_.rng(), req_w_);
          bits::put(dut_->req_raw_i, p * req_w_, req_w_, raw);
          bits::put_u32(dut_->req_slice_i, p * slice_w_, slice_w_, s);
          req_q_[p][s].push_back(raw);
          req_valid |= 1u << p;
        } else {
          ++counts.req_starved;
        }
      }
      if (h_.chance(plan.traffic.wdata)) {
        const int s = plan.req_slice >= 0 ? plan.req_slice : static_cast<int>(h_.below(slices_));
        if (wdata_credit_[p][s] > 0) {
          --wdata_credit_[p][s];
          Words raw = bits::random(h_.rng(), wdata_w_);
          bits::put(dut_->wdata_raw_i, p * wdata_w_, wdata_w_, raw);
          bits::put_u32(dut_->wdata_slice_i, p * slice_w_, slice_w_, s);
          wdata_q_[p][s].push_back(raw);
          wdata_valid |= 1u << p;
        } else {
          ++counts.req_starved;
        }
      }
    }
    dut_->req_valid_i = req_valid;
    dut_->wdata_valid_i = wdata_valid;

    // DRIVE SLICE SIDE
    uint32_t rsp_valid = 0;
    uint32_t req_ready = 0;
    uint32_t wdata_ready = 0;
    for (int s = 0; s < slices_; ++s) {
      if (h_.chance(plan.traffic.ready)) req_ready |= 1u << s;
      if (h_.chance(plan.traffic.ready)) wdata_ready |= 1u << s;
      if (plan.rsp_slice >= 0 && s != plan.rsp_slice) continue;
      if (!h_.chance(plan.traffic.rsp)) continue;
      const int p = plan.rsp_port >= 0 ? plan.rsp_port : static_cast<int>(h_.below(ports_));
      if (rsp_credit_[s][p] == 0) {
        ++counts.req_starved;
        continue;
      }
      --rsp_credit_[s][p];
      Words raw = bits::random(h_.rng(), rsp_w_);
      bits::put(dut_->slice_rsp_raw_i, s * rsp_w_, rsp_w_, raw);
      bits::put_u32(dut_->slice_rsp_port_i, s * port_w_, port_w_, p);
      rsp_q_[s][p].push_back(raw);
      rsp_valid |= 1u << s;
    }
    dut_->slice_rsp_valid_i = rsp_valid;
    dut_->slice_req_ready_i = req_ready;
    dut_->slice_wdata_ready_i = wdata_ready;
    dut_->eval();

    // CHECK OUTPUTS
    // Taps of the requests admitted in the previous cycle are checked before
    // this cycle's admissions set the next ones.
    check_taps();
    for (int s = 0; s < slices_; ++s) {
      if (bits::get_u32(dut_->slice_req_valid_o, s, 1) && (req_ready >> s & 1)) {
        const Words raw = bits::get(dut_->slice_req_raw_o, s * req_w_, req_w_);
        const int p = match_head(raw, s, true);
        if (p >= 0) {
          ++counts.req_out;
          ++counts.req_from[p];
        }
        expect_tap(s);
      }
      if (bits::get_u32(dut_->slice_wdata_valid_o, s, 1) && (wdata_ready >> s & 1)) {
        const Words raw = bits::get(dut_->slice_wdata_raw_o, s * wdata_w_, wdata_w_);
        if (match_head(raw, s, false) >= 0) ++counts.wdata_out;
      }
    }
    for (int p = 0; p < ports_; ++p) {
      if (!bits::get_u32(dut_->rsp_valid_o, p, 1)) continue;
      const Words raw = bits::get(dut_->rsp_raw_o, p * rsp_w_, rsp_w_);
      bool found = false;
      for (int s = 0; s < slices_ && !found; ++s) {
        if (!rsp_q_[s][p].empty() && rsp_q_[s][p].front() == raw) {
          rsp_q_[s][p].pop_front();
          found = true;
        }
      }
      h_.check(found, "port " + std::to_string(p) + " got a response that heads no slice queue");
      if (found) ++counts.rsp_out;
    }

    // CREDITS BACK
    for (int p = 0; p < ports_; ++p) {
      for (int s = 0; s < slices_; ++s) {
        if (bits::get_u32(dut_->req_credit_o, p * slices_ + s, 1)) ++req_credit_[p][s];
        if (bits::get_u32(dut_->wdata_credit_o, p * slices_ + s, 1)) ++wdata_credit_[p][s];
        if (bits::get_u32(dut_->slice_rsp_credit_o, s * ports_ + p, 1)) ++rsp_credit_[s][p];
        h_.check(req_credit_[p][s] <= req_depth_ && wdata_credit_[p][s] <= wdata_depth_ &&
                     rsp_credit_[s][p] <= rsp_depth_,
                 "credit returned beyond the queue depth");
      }
    }

    clock();
    dut_->req_valid_i = 0;
    dut_->wdata_valid_i = 0;
    dut_->slice_rsp_valid_i = 0;
    return true;
  }

  bool all_empty() const {
    for (int p = 0; p < ports_; ++p) {
      for (int s = 0; s < slices_; ++s) {
        if (!req_q_[p][s].empty() || !wdata_q_[p][s].empty() || !rsp_q_[s][p].empty()) return false;
      }
    }
    return true;
  }

  bool all_credits_home() const {
    for (int p = 0; p < ports_; ++p) {
      for (int s = 0; s < slices_; ++s) {
        if (req_credit_[p][s] != req_depth_ || wdata_credit_[p][s] != wdata_depth_ ||
            rsp_credit_[s][p] != rsp_depth_) {
          return false;
        }
      }
    }
    return true;
  }

  // Idle latency of one request, one flit and one response
  void check_latency() {
    const int p = ports_ - 1;
    const int s = slices_ / 2;
    Plan quiet{{0.0, 0.0, 0.0, 1.0}};
    Counts counts;
    for (int i = 0; i < 20; ++i) step(quiet, counts);

    Plan one{{1.0, 1.0, 1.0, 1.0}, p, s, s, p};
    step(one, counts);
    uint64_t req_at = 0;
    uint64_t rsp_at = 0;
    for (uint64_t cycle = 1; cycle <= 10; ++cycle) {
      const bool req_seen = bits::get_u32(dut_->slice_req_valid_o, s, 1);
      const bool rsp_seen = bits::get_u32(dut_->rsp_valid_o, p, 1);
      if (req_seen && req_at == 0) req_at = cycle;
      if (rsp_seen && rsp_at == 0) rsp_at = cycle;
      step(quiet, counts);
    }
    h_.check(req_at == kReqLatency, "idle request took " + std::to_string(req_at) + " cycles, budget " +
                                        std::to_string(kReqLatency));
    h_.check(rsp_at == kRspLatency, "idle response took " + std::to_string(rsp_at) + " cycles, budget " +
                                        std::to_string(kRspLatency));
    h_.check(counts.req_out == 1 && counts.wdata_out == 1 && counts.rsp_out == 1,
             "idle latency traffic was not delivered exactly once");
  }

  // Runs until every queue is empty and every credit is back
  void drain() {
    Plan quiet{{0.0, 0.0, 0.0, 1.0}};
    Counts counts;
    for (int i = 0; i < 200 && !(all_empty() && all_credits_home()); ++i) {
      if (!step(quiet, counts)) return;
    }
    // Credits come back a few cycles after the last pop
    for (int i = 0; i < 8; ++i) step(quiet, counts);
    h_.check(all_empty(), "traffic left in the crossbar after draining");
    h_.check(all_credits_home(), "credits missing after draining");
  }

  int ports() const { return ports_; }
  int slices() const { return slices_; }

 private:
  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  // The flit must be the oldest one outstanding from exactly one port.
  int match_head(const Words& raw, int s, bool request) {
    for (int p = 0; p < ports_; ++p) {
      auto& queue = request ? req_q_[p][s] : wdata_q_[p][s];
      if (!queue.empty() && queue.front() == raw) {
        queue.pop_front();
        return p;
      }
    }
    h_.error(std::string("slice ") + std::to_string(s) + " got a " + (request ? "request" : "write-data flit") +
             " that heads no port queue");
    return -1;
  }

  void expect_tap(int s) {
    const uint32_t op = bits::get_u32(dut_->slice_req_op_o, s * 2, 2);
    const bool excl = bits::get_u32(dut_->slice_req_excl_o, s, 1);
    ExpectedTap& tap = tap_expected_[s];
    tap.valid = (op == kOpWrite) || excl;
    tap.write = (op == kOpWrite);
    tap.excl = excl;
    tap.port = bits::get_u32(dut_->slice_req_port_o, s * port_w_, port_w_);
    tap.axi_id = bits::get_u32(dut_->slice_req_axi_id_o, s * 4, 4);
    tap.line = bits::get_u64(dut_->slice_req_line_o, s * kLineBits, kLineBits);
  }

  void check_taps() {
    for (int s = 0; s < slices_; ++s) {
      const ExpectedTap& want = tap_expected_[s];
      const bool valid = bits::get_u32(dut_->tap_valid_o, s, 1);
      h_.check(valid == want.valid, "slice " + std::to_string(s) + " exclusive tap valid mismatch");
      if (valid && want.valid) {
        const bool same = bits::get_u32(dut_->tap_write_o, s, 1) == want.write &&
                          bits::get_u32(dut_->tap_excl_o, s, 1) == want.excl &&
                          bits::get_u32(dut_->tap_port_o, s * port_w_, port_w_) == want.port &&
                          bits::get_u32(dut_->tap_axi_id_o, s * 4, 4) == want.axi_id &&
                          bits::get_u64(dut_->tap_line_o, s * kLineBits, kLineBits) == want.line;
        h_.check(same, "slice " + std::to_string(s) + " exclusive tap fields differ from the admitted request");
      }
      tap_expected_[s] = ExpectedTap{};
    }
  }

  static constexpr int kLineBits = 34;

  tb::Harness h_;
  std::unique_ptr<Vtb_xbar> dut_;
  int ports_ = 0;
  int slices_ = 0;
  int req_w_ = 0;
  int wdata_w_ = 0;
  int rsp_w_ = 0;
  int slice_w_ = 0;
  int port_w_ = 0;
  uint32_t req_depth_ = 0;
  uint32_t wdata_depth_ = 0;
  uint32_t rsp_depth_ = 0;
  std::deque<Words> req_q_[kMaxPorts][kMaxSlices];
  std::deque<Words> wdata_q_[kMaxPorts][kMaxSlices];
  std::deque<Words> rsp_q_[kMaxSlices][kMaxPorts];
  uint32_t req_credit_[kMaxPorts][kMaxSlices] = {};
  uint32_t wdata_credit_[kMaxPorts][kMaxSlices] = {};
  uint32_t rsp_credit_[kMaxSlices][kMaxPorts] = {};
  std::array<ExpectedTap, kMaxSlices> tap_expected_{};
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  tb::Harness& h = bench.harness();
  const uint32_t age_limit = static_cast<uint32_t>(h.below(16));
  std::printf("xbar: age limit %u, %d ports, %d slices\n", age_limit, bench.ports(), bench.slices());

  // IDLE LATENCY
  bench.reset(age_limit);
  bench.check_latency();

  // RANDOM TRAFFIC WITH BACKPRESSURE
  // A reset lands in the middle of the second phase, and traffic resumes in
  // the first cycle after it.
  const std::array<Traffic, 4> phases = {{
      {0.9, 0.9, 0.9, 0.3},
      {0.5, 0.7, 0.6, 0.8},
      {1.0, 1.0, 1.0, 1.0},
      {0.2, 0.2, 0.9, 0.5},
  }};
  constexpr uint64_t kPhaseCycles = 8000;
  for (size_t i = 0; i < phases.size(); ++i) {
    Bench::Counts counts;
    for (uint64_t cycle = 0; cycle < kPhaseCycles; ++cycle) {
      if (i == 1 && cycle == kPhaseCycles / 2) bench.reset(age_limit);
      if (!bench.step({phases[i]}, counts)) break;
    }
    h.check(counts.req_out > 0 && counts.wdata_out > 0 && counts.rsp_out > 0, "a random phase moved nothing");
  }
  bench.drain();

  // ONE PORT STREAMING TO ONE SLICE
  // After a warm-up the pair runs at its credit-limited rate in each network.
  {
    const int p = 1 % bench.ports();
    const int s = bench.slices() - 1;
    Bench::Plan stream{{1.0, 1.0, 1.0, 1.0}, p, s, s, p};
    Bench::Counts warm;
    for (int i = 0; i < 50; ++i) bench.step(stream, warm);
    Bench::Counts counts;
    constexpr uint64_t kStreamCycles = 2000;
    for (uint64_t i = 0; i < kStreamCycles; ++i) bench.step(stream, counts);
    const uint64_t floor = static_cast<uint64_t>(kPairRate * kStreamCycles) - 2;
    std::printf("xbar: one pair moved %llu requests, %llu flits and %llu responses in %llu cycles\n",
                static_cast<unsigned long long>(counts.req_out), static_cast<unsigned long long>(counts.wdata_out),
                static_cast<unsigned long long>(counts.rsp_out), static_cast<unsigned long long>(kStreamCycles));
    h.check(counts.req_out >= floor, "stream moved " + std::to_string(counts.req_out) + " requests in " +
                                         std::to_string(kStreamCycles) + " cycles");
    h.check(counts.wdata_out >= floor, "stream moved " + std::to_string(counts.wdata_out) + " flits");
    h.check(counts.rsp_out >= floor, "stream moved " + std::to_string(counts.rsp_out) + " responses");
    bench.drain();
  }

  // EVERY PORT INTO ONE SLICE
  // Round robin, with or without aging, shares the slice input evenly.
  {
    Bench::Plan contend{{1.0, 0.0, 0.0, 1.0}, -1, 0, -1, -1};
    Bench::Counts counts;
    constexpr uint64_t kContendCycles = 4000;
    for (uint64_t i = 0; i < kContendCycles; ++i) bench.step(contend, counts);
    const double share = 1.0 / bench.ports();
    for (int p = 0; p < bench.ports(); ++p) {
      const double got = static_cast<double>(counts.req_from[p]) / static_cast<double>(counts.req_out);
      h.check(got > share * 0.9 && got < share * 1.1,
              "port " + std::to_string(p) + " got " + std::to_string(got) + " of a shared slice input");
    }
    // Fewer ports than the credit round trip over two cannot fill the input.
    const double input_rate = std::min(1.0, kPairRate * bench.ports());
    h.check(static_cast<double>(counts.req_out) >= input_rate * kContendCycles - 10,
            "a contended slice input was left idle");
    bench.drain();
  }

  return h.finish();
}
