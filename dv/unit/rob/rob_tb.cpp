#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_rob.h"
#include "axi_split_model.h"
#include "verilated.h"

// Coverage builds write their data file before the model is deleted
#if VM_COVERAGE
extern "C" void mxl_cov_write();
#endif

namespace {

constexpr unsigned kSlots = 32;
constexpr unsigned kTracks = 64;
constexpr unsigned kIds = 16;
constexpr uint64_t kMaxCycles = 400000;
constexpr uint64_t kStallLimit = 3000;

using Half = std::array<uint32_t, 8>;

struct ExpectBeat {
  Half data;
  unsigned resp;
  bool last;
  bool piece_end;
};

struct Slot {
  unsigned crit = 0;
  bool need[2] = {false, false};
  bool sent[2] = {false, false};
  Half data[2];
  unsigned resp[2] = {0, 0};
  uint64_t ready_cycle = 0;  // earliest cycle a response may arrive
};

// A read piece still to be reserved, with the beats it will return
struct PendingPiece {
  unsigned id;
  unsigned offset;
  unsigned size;
  unsigned beats;
  unsigned wrap;
  bool last;
  std::vector<unsigned> halves;  // half of each beat
  std::vector<bool> beat_last;
};

struct WritePiece {
  unsigned track;
  unsigned burst;
  bool sent;
  bool final;
};

struct Ack {
  unsigned track;
  unsigned burst;
  unsigned resp;
  uint64_t ready_cycle;
};

class RobBench {
 public:
  RobBench(VerilatedContext* context, uint32_t seed)
      : dut_(std::make_unique<Vtb_rob>(context)), rng_(seed) {}

  int run();

 private:
  void tick();
  void drive_defaults();
  void error(const std::string& what);
  Half random_half();
  void make_read_burst(unsigned id, const axi::Burst4& burst);
  void make_write_burst(unsigned id);
  void step(double read_rate, double write_rate, double r_ready_rate, double b_ready_rate,
            double rsp_rate);
  bool idle() const;
  void phase_random(uint64_t cycles, double r_ready_rate, double b_ready_rate);
  void phase_drain();
  void phase_throughput();
  void phase_latency();
  unsigned wrap_of(const axi::Burst4& b) const;

  std::unique_ptr<Vtb_rob> dut_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  unsigned errors_ = 0;

  std::deque<PendingPiece> to_issue_;
  std::array<Slot, kSlots> slots_;
  std::array<std::deque<ExpectBeat>, kIds> expect_r_;
  int interleave_id_ = -1;  // ID whose piece is part way through R

  std::deque<unsigned> track_ids_;  // trackers waiting for pieces, in allocation order
  std::deque<WritePiece> to_piece_;
  std::vector<Ack> acks_;
  // Expected B state per write burst, numbered in AW order. A tracker may be
  // reused as soon as its B is loaded, before the handshake.
  std::vector<unsigned> burst_resp_;
  std::vector<unsigned> burst_unacked_;
  int ack_burst_ = -1;  // burst of the acknowledgement driven this cycle
  std::array<std::deque<unsigned>, kIds> expect_b_;  // resp per burst, by ID, filled at final
  std::array<std::deque<unsigned>, kIds> b_tracks_;
  unsigned tracks_busy_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t b_count_ = 0;
  std::set<unsigned> open_bursts_;
  uint64_t b_overtakes_ = 0;  // B sent while an older burst of another ID waits
};

void RobBench::error(const std::string& what) {
  if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  errors_++;
}

Half RobBench::random_half() {
  Half h;
  for (auto& word : h) word = rng_();
  return h;
}

unsigned RobBench::wrap_of(const axi::Burst4& b) const {
  const unsigned container = (b.len + 1) << b.size;
  return (b.burst == axi::kWrap && container <= axi::kLineBytes) ? container - 1 : 63;
}

void RobBench::make_read_burst(unsigned id, const axi::Burst4& b) {
  const std::vector<axi::Beat> beats = axi::beats_of(b);
  for (const axi::Piece& p : axi::pieces_of(b)) {
    PendingPiece piece{id, p.offset, b.size, static_cast<unsigned>(p.beats.size()), wrap_of(b),
                       p.last, {}, {}};
    for (unsigned k = 0; k < p.beats.size(); k++) {
      piece.halves.push_back((beats[p.beats[k]].addr / 32) & 1);
      piece.beat_last.push_back(p.last && k + 1 == p.beats.size());
    }
    to_issue_.push_back(piece);
  }
}

void RobBench::make_write_burst(unsigned id) {
  track_ids_.push_back(id);
}

void RobBench::drive_defaults() {
  dut_->slot_alloc_i = 0;
  dut_->track_alloc_i = 0;
  dut_->piece_valid_i = 0;
  dut_->rsp_valid_i = 0;
  ack_burst_ = -1;
  dut_->r_ready_i = 0;
  dut_->b_ready_i = 0;
}

void RobBench::tick() {
  dut_->clk_i = 1;
  dut_->eval();
  dut_->clk_i = 0;
  dut_->eval();
  cycle_++;
}

// One clock cycle: inputs are chosen from the outputs of the last edge.
void RobBench::step(double read_rate, double write_rate, double r_ready_rate,
                    double b_ready_rate, double rsp_rate) {
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  drive_defaults();

  // Read reservation in issue order
  if (!to_issue_.empty() && dut_->slot_free_o && coin(rng_) < read_rate) {
    const PendingPiece& p = to_issue_.front();
    const unsigned slot = dut_->slot_o;
    Slot& s = slots_[slot];
    if ((s.need[0] && !s.sent[0]) || (s.need[1] && !s.sent[1])) {
      error("slot " + std::to_string(slot) + " reserved again before its responses arrived");
    }
    s = Slot{};
    s.crit = p.halves[0];
    for (unsigned k = 0; k < p.halves.size(); k++) s.need[p.halves[k]] = true;
    const unsigned resp_draw = rng_() % 16;
    const unsigned line_resp = resp_draw == 0 ? axi::kSlverr : resp_draw == 1 ? axi::kDecerr
                               : resp_draw == 2 ? axi::kExokay : axi::kOkay;
    for (unsigned h = 0; h < 2; h++) {
      s.data[h] = random_half();
      s.resp[h] = line_resp;
    }
    s.ready_cycle = cycle_ + 1 + rng_() % 4;
    for (unsigned k = 0; k < p.halves.size(); k++) {
      expect_r_[p.id].push_back({s.data[p.halves[k]], line_resp, static_cast<bool>(p.beat_last[k]),
                                 k + 1 == p.halves.size()});
    }
    dut_->slot_alloc_i = 1;
    dut_->slot_id_i = p.id;
    dut_->slot_offset_i = p.offset;
    dut_->slot_size_i = p.size;
    dut_->slot_beats_i = p.beats - 1;
    dut_->slot_wrap_i = p.wrap;
    dut_->slot_last_i = p.last;
    to_issue_.pop_front();
  }

  // Write tracker allocation, then its pieces in allocation order
  if (!track_ids_.empty() && tracks_busy_ < kTracks && coin(rng_) < write_rate) {
    const unsigned id = track_ids_.front();
    track_ids_.pop_front();
    const unsigned track = dut_->track_o;
    const unsigned burst = burst_resp_.size();
    dut_->track_alloc_i = 1;
    dut_->track_id_i = id;
    tracks_busy_++;
    burst_resp_.push_back(axi::kOkay);
    burst_unacked_.push_back(0);
    b_tracks_[id].push_back(burst);
    open_bursts_.insert(burst);
    const unsigned pieces = 1 + rng_() % 4;
    for (unsigned n = 0; n < pieces; n++) {
      to_piece_.push_back({track, burst, rng_() % 8 != 0, n + 1 == pieces});
    }
  } else if (!to_piece_.empty() && coin(rng_) < 0.5) {
    // A piece event never shares its cycle with its own tracker's allocation.
    const WritePiece wp = to_piece_.front();
    to_piece_.pop_front();
    dut_->piece_valid_i = 1;
    dut_->piece_track_i = wp.track;
    dut_->piece_sent_i = wp.sent;
    dut_->piece_final_i = wp.final;
    if (wp.sent) {
      const unsigned draw = rng_() % 16;
      const unsigned resp = draw == 0 ? axi::kSlverr : draw == 1 ? axi::kDecerr : axi::kOkay;
      acks_.push_back({wp.track, wp.burst, resp, cycle_ + 1 + rng_() % 30});
      burst_resp_[wp.burst] = axi::worse(burst_resp_[wp.burst], resp);
      burst_unacked_[wp.burst]++;
    }
  }

  // One response per cycle, a read beat or a write acknowledgement
  if (coin(rng_) < rsp_rate) {
    std::vector<std::pair<unsigned, unsigned>> beats;
    for (unsigned slot = 0; slot < kSlots; slot++) {
      const Slot& s = slots_[slot];
      if (s.ready_cycle > cycle_) continue;
      for (unsigned h = 0; h < 2; h++) {
        // Critical half first, as a slice returns it
        const bool crit_first = h == s.crit || !s.need[s.crit] || s.sent[s.crit];
        if (s.need[h] && !s.sent[h] && crit_first) beats.push_back({slot, h});
      }
    }
    std::vector<unsigned> ready_acks;
    for (unsigned n = 0; n < acks_.size(); n++) {
      if (acks_[n].ready_cycle <= cycle_) ready_acks.push_back(n);
    }
    const bool pick_ack = !ready_acks.empty() && (beats.empty() || rng_() % 3 == 0);
    if (pick_ack) {
      const unsigned n = ready_acks[rng_() % ready_acks.size()];
      dut_->rsp_valid_i = 1;
      dut_->rsp_write_i = 1;
      dut_->rsp_tag_i = acks_[n].track;
      dut_->rsp_half_i = 0;
      dut_->rsp_last_i = 1;
      dut_->rsp_resp_i = acks_[n].resp;
      ack_burst_ = acks_[n].burst;
      acks_.erase(acks_.begin() + n);
    } else if (!beats.empty()) {
      const auto [slot, h] = beats[rng_() % beats.size()];
      Slot& s = slots_[slot];
      s.sent[h] = true;
      const bool last = !s.need[h ^ 1] || s.sent[h ^ 1];
      dut_->rsp_valid_i = 1;
      dut_->rsp_write_i = 0;
      dut_->rsp_tag_i = slot;
      dut_->rsp_half_i = h;
      dut_->rsp_last_i = last;
      dut_->rsp_resp_i = s.resp[h];
      for (unsigned w = 0; w < 8; w++) dut_->rsp_data_i[w] = s.data[h][w];
    }
  }

  dut_->r_ready_i = coin(rng_) < r_ready_rate;
  dut_->b_ready_i = coin(rng_) < b_ready_rate;
  dut_->eval();

  // R handshake
  if (dut_->r_valid_o && dut_->r_ready_i) {
    const unsigned id = dut_->r_id_o;
    last_progress_ = cycle_;
    r_beats_++;
    if (interleave_id_ >= 0 && static_cast<unsigned>(interleave_id_) != id) {
      error("R for ID " + std::to_string(id) + " inside a piece of ID " +
            std::to_string(interleave_id_));
    }
    if (expect_r_[id].empty()) {
      error("unexpected R beat for ID " + std::to_string(id));
    } else {
      const ExpectBeat e = expect_r_[id].front();
      expect_r_[id].pop_front();
      bool data_ok = true;
      for (unsigned w = 0; w < 8; w++) data_ok &= dut_->r_data_o[w] == e.data[w];
      if (!data_ok) error("R data mismatch on ID " + std::to_string(id));
      if (dut_->r_resp_o != e.resp) error("RRESP mismatch on ID " + std::to_string(id));
      if (dut_->r_last_o != e.last) error("RLAST mismatch on ID " + std::to_string(id));
      interleave_id_ = e.piece_end ? -1 : static_cast<int>(id);
    }
  }

  // B handshake
  if (dut_->b_valid_o && dut_->b_ready_i) {
    const unsigned id = dut_->b_id_o;
    last_progress_ = cycle_;
    b_count_++;
    if (b_tracks_[id].empty()) {
      error("unexpected B for ID " + std::to_string(id));
    } else {
      const unsigned burst = b_tracks_[id].front();
      b_tracks_[id].pop_front();
      if (*open_bursts_.begin() != burst) b_overtakes_++;
      open_bursts_.erase(burst);
      if (burst_unacked_[burst] != 0) error("B before all pieces were acknowledged");
      if (dut_->b_resp_o != burst_resp_[burst]) {
        error("BRESP " + std::to_string(dut_->b_resp_o) + " want " +
              std::to_string(burst_resp_[burst]) + " on ID " + std::to_string(id));
      }
      tracks_busy_--;
    }
  }

  // Acknowledgements that reach the DUT this cycle
  if (ack_burst_ >= 0) burst_unacked_[ack_burst_]--;

  tick();

  if (cycle_ - last_progress_ > kStallLimit && !idle()) {
    error("no R or B progress for " + std::to_string(kStallLimit) + " cycles");
    last_progress_ = cycle_;
  }
}

bool RobBench::idle() const {
  if (!to_issue_.empty() || !track_ids_.empty() || !to_piece_.empty() || !acks_.empty()) {
    return false;
  }
  for (const auto& q : expect_r_) {
    if (!q.empty()) return false;
  }
  for (const auto& q : b_tracks_) {
    if (!q.empty()) return false;
  }
  return true;
}

void RobBench::phase_random(uint64_t cycles, double r_ready_rate, double b_ready_rate) {
  const uint64_t end = cycle_ + cycles;
  while (cycle_ < end && cycle_ < kMaxCycles && errors_ == 0) {
    if (to_issue_.size() < 8) {
      axi::Burst4 b;
      do {
        b.burst = rng_() % 3;
        b.size = rng_() % 6;
        b.len = b.burst == axi::kWrap ? (2u << (rng_() % 4)) - 1 : rng_() % (rng_() % 4 ? 8 : 64);
        b.addr = (uint64_t{rng_()} << 8 | (rng_() & 0xff)) & 0xffffffffffull;
        b.addr &= ~uint64_t{(b.burst == axi::kWrap) ? (1u << b.size) - 1 : 0};
      } while (!axi::legal(b));
      make_read_burst(rng_() % 4 == 0 ? rng_() % kIds : rng_() % 3, b);
    }
    if (track_ids_.size() < 4) make_write_burst(rng_() % 4 ? rng_() % 3 : rng_() % kIds);
    step(0.7, 0.3, r_ready_rate, b_ready_rate, 0.8);
  }
}

void RobBench::phase_drain() {
  const uint64_t limit = cycle_ + 20000;
  while (!idle() && cycle_ < limit && errors_ == 0) step(1.0, 1.0, 0.9, 0.9, 1.0);
  if (!idle()) error("traffic did not drain");
}

// 32 full-width pieces held back by R, then drained with R always ready:
// one beat must leave in every cycle.
void RobBench::phase_throughput() {
  for (unsigned n = 0; n < kSlots; n++) {
    axi::Burst4 b{0x1000ull + 64 * n, 1, 5, axi::kIncr};
    make_read_burst(n % 4, b);
  }
  while (!to_issue_.empty() && cycle_ < kMaxCycles) step(1.0, 0.0, 0.0, 1.0, 1.0);
  for (unsigned n = 0; n < 100; n++) step(0.0, 0.0, 0.0, 1.0, 1.0);
  uint64_t first = 0;
  uint64_t last = 0;
  const uint64_t beats_before = r_beats_;
  while (r_beats_ - beats_before < 2 * kSlots && cycle_ < kMaxCycles) {
    const uint64_t before = r_beats_;
    step(0.0, 0.0, 1.0, 1.0, 1.0);
    if (r_beats_ != before) {
      if (first == 0) first = cycle_;
      last = cycle_;
    }
  }
  std::printf("throughput: %u beats in %llu cycles\n", 2 * kSlots,
              (unsigned long long)(last - first + 1));
  if (last - first + 1 != 2 * kSlots) error("R did not sustain one beat per cycle");
}

// An idle ROB turns a response into a valid R beat two cycles later.
void RobBench::phase_latency() {
  axi::Burst4 b{0x2000, 0, 5, axi::kIncr};
  make_read_burst(5, b);
  step(1.0, 0.0, 1.0, 1.0, 0.0);
  for (unsigned n = 0; n < 4; n++) step(0.0, 0.0, 1.0, 1.0, 0.0);
  if (dut_->r_valid_o) error("R valid before its response");
  // The response is registered on entry, so R is valid in the second cycle.
  step(0.0, 0.0, 0.0, 1.0, 1.0);  // the response goes in with R held back
  const bool valid_early = dut_->r_valid_o;
  step(0.0, 0.0, 0.0, 1.0, 0.0);
  const bool valid_next = dut_->r_valid_o;
  std::printf("latency: response to R valid %s two cycles\n", valid_next && !valid_early ? "in" : "NOT in");
  if (valid_early || !valid_next) error("first R beat not valid two cycles after its response");
  phase_drain();
}

int RobBench::run() {
  drive_defaults();
  dut_->clk_i = 0;
  dut_->rst_ni = 0;
  dut_->eval();
  for (unsigned n = 0; n < 4; n++) tick();
  dut_->rst_ni = 1;
  dut_->eval();

  phase_latency();
  phase_random(60000, 0.8, 0.8);
  phase_random(40000, 0.2, 0.3);
  phase_random(40000, 1.0, 1.0);
  phase_drain();
  phase_throughput();
  phase_drain();

  std::printf("rob: %llu cycles, %llu R beats, %llu B, %u errors\n", (unsigned long long)cycle_,
              (unsigned long long)r_beats_, (unsigned long long)b_count_, errors_);
  std::printf("B ahead of an older burst of another ID: %llu\n", (unsigned long long)b_overtakes_);
  if (cycle_ >= kMaxCycles) error("cycle watchdog expired");
  if (b_overtakes_ == 0) error("no B passed an older burst of another ID");
  if (errors_ != 0 || r_beats_ == 0 || b_count_ == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  RobBench bench(context.get(), static_cast<uint32_t>(context->randSeed()));
  const int status = bench.run();
#if VM_COVERAGE
  mxl_cov_write();
#endif
  return status;
}
