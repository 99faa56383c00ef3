#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ingress.h"
#include "axi_split_model.h"
#include "verilated.h"

// Coverage builds write their data file before the model is deleted
#if VM_COVERAGE
extern "C" void mxl_cov_write();
#endif

namespace {

constexpr unsigned kPort = 2;
constexpr unsigned kSlices = 8;
constexpr unsigned kSliceBits = 3;
constexpr unsigned kLineBits = 34;
constexpr unsigned kIds = 16;
constexpr unsigned kReqDepth = 2;
constexpr unsigned kWdataDepth = 2;
constexpr unsigned kMaxTxns = 64;
constexpr unsigned kBursts = 6000;
constexpr uint64_t kMaxCycles = 600000;
constexpr uint64_t kStallLimit = 4000;
constexpr uint64_t kProbeGap = 32;  // prefetch spacing while the prefetcher is throttled

using Word8 = std::array<uint32_t, 8>;

struct Ax {
  axi::Burst4 burst;
  unsigned id = 0;
  bool lock = false;
  unsigned cache = 0;
  unsigned user = 0;
};

struct WBeat {
  Word8 data;
  uint32_t strb;
  bool last;
};

struct ExpectReq {
  bool write;
  uint64_t line;
  bool crit;
  uint64_t mask;
  unsigned part;
  bool alloc;
  bool excl;
  unsigned id;
  unsigned burst;  // write burst number, for the tracker check
  bool burst_last;  // last piece of its write burst that reaches a slice
  unsigned flits;  // write flits that must precede the request
  std::vector<unsigned> halves;  // read: half of every beat
  std::vector<bool> beat_last;
};

struct ExpectFlit {
  unsigned slice;
  unsigned half;
  bool last;
  uint32_t strb;
  Word8 data;
};

struct ExpectBeat {
  Word8 data;
  unsigned resp;
  bool last;
  bool piece_end;
};

struct WriteBurst {
  unsigned id;
  unsigned resp = axi::kOkay;
  unsigned pieces_left = 0;  // sent pieces not yet acknowledged
  bool all_sent = false;     // every piece has reached the request output
  bool done = false;         // B seen
  int track = -1;
  uint64_t b_cycle = 0;
  uint64_t ack_delay = 0;  // fixed acknowledgement delay, 0 for a random one
};

struct Rsp {
  bool write;
  unsigned tag;
  unsigned half;
  bool last;
  unsigned resp;
  Word8 data;
  uint64_t ready_cycle;
  unsigned order;  // for a read, 0 for the critical half and 1 for the other
  unsigned group;  // request number, to keep a line's halves in order
};

class IngressBench {
 public:
  IngressBench(VerilatedContext* context, uint32_t seed, bool hash_plain, bool prefetch)
      : dut_(std::make_unique<Vtb_ingress>(context)), rng_(seed), hash_plain_(hash_plain), prefetch_(prefetch) {}
  int run();

 private:
  double coin() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  void error(const std::string& what);
  Word8 random_word();
  Ax random_ax();
  void generate(unsigned count);
  void step();
  void tick();
  void on_request();
  void on_flit();
  void on_r();
  void on_b();
  void drive_rsp();
  bool idle() const;
  void phase_latency();
  void phase_stream();
  void phase_bresp();
  void phase_outstanding();
  void start_prefetch_phase();
  void phase_prefetch_wait();
  void phase_prefetch_last_credit();
  void phase_prefetch_throttled();
  unsigned slice_of(uint64_t line) const { return axi::slice_of(line, hash_plain_, kSliceBits, kLineBits); }
  void push_line_write(unsigned id, uint64_t addr, uint64_t ack_delay);
  void reset_mid_traffic();

  std::unique_ptr<Vtb_ingress> dut_;
  std::mt19937 rng_;
  bool hash_plain_;
  bool prefetch_;  // offer prefetches and check them and the training output
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  unsigned errors_ = 0;

  // Stimulus
  bool enable_ = false;
  bool open_ = false;  // enable_ of the last cycle, which the port acts on
  uint64_t enable_toggle_ = 60;
  std::deque<Ax> ar_q_;
  std::deque<Ax> aw_q_;
  std::deque<WBeat> w_q_;
  std::deque<std::vector<WBeat>> w_data_;  // per write burst, in AW order
  bool ar_shown_ = false;
  bool aw_shown_ = false;
  bool w_shown_ = false;
  double r_ready_rate_ = 0.8;
  double b_ready_rate_ = 0.8;
  double credit_rate_ = 0.5;
  bool hold_reads_ = false;  // slices keep every read response back
  int hold_slice_ = -1;      // a slice that takes no request from its input queue

  // Expected line requests, flits and responses
  std::deque<ExpectReq> exp_rd_;
  std::deque<ExpectReq> exp_wr_;
  std::deque<ExpectFlit> exp_flit_;
  std::array<std::deque<ExpectBeat>, kIds> exp_r_;
  std::array<std::deque<unsigned>, kIds> exp_b_;  // write burst numbers
  std::vector<WriteBurst> wbursts_;
  unsigned next_wburst_ = 0;
  std::deque<uint64_t> ack_delays_;  // per write burst in AW order, for directed cases
  unsigned flits_seen_ = 0;
  unsigned flits_needed_ = 0;
  int interleave_id_ = -1;

  // Slice side
  std::array<std::deque<unsigned>, kSlices> req_fifo_;
  std::array<unsigned, kSlices> wdata_fifo_{};
  std::array<unsigned, kSlices> req_credit_due_{};
  std::array<unsigned, kSlices> wdata_credit_due_{};
  std::array<unsigned, kSlices> req_credit_{};  // as the port counts them this cycle
  std::array<unsigned, kSlices> pf_out_{};  // prefetch credits out, as the port counts them this cycle
  std::array<unsigned, kSlices> pf_out_last_{};  // as the port counted them in the last cycle
  std::array<bool, kSlices> pf_credit_due_{};  // the credit due back is a prefetch's
  uint32_t pf_credit_given_ = 0;
  uint32_t req_credit_given_ = 0;
  std::vector<Rsp> rsps_;
  std::map<unsigned, unsigned> slot_pending_;  // read slot to undelivered beats
  unsigned groups_ = 0;

  // Prefetch side
  bool pf_on_ = false;  // off in the latency and streaming phases, which time demand alone
  bool pf_shown_ = false;
  uint64_t pf_line_ = 0;
  unsigned pf_part_ = 0;
  std::deque<std::pair<uint64_t, unsigned>> exp_pf_;
  uint64_t pf_taken_cycle_ = 0;  // of the last prefetch taken
  bool pf_enable_ = true;
  uint64_t pf_toggle_ = 3000;
  bool pf_may_ = false;  // a prefetch is held, with a credit and no prefetch out at its slice
  bool pf_due_ = false;  // the same with no demand piece pending, so it issues this cycle
  uint64_t pf_count_ = 0;
  uint64_t pf_dropped_ = 0;
  uint64_t trains_ = 0;
  unsigned pf_run_ = 0;  // prefetch requests in the cycles up to this one
  std::deque<uint64_t> pf_script_;  // directed prefetch lines, offered ahead of random ones
  std::vector<int> req_log_;  // request opcode of every cycle, -1 for none
  bool log_reqs_ = false;
  bool pf_throttled_ = false;  // offer prefetches as a throttled prefetcher does
  unsigned pf_waiting_ = 0;     // taken by the port and not yet reported sent
  uint64_t pf_sent_at_ = 0;     // last cycle with pf_sent_o
  uint64_t pf_req_at_ = 0;      // last cycle with a prefetch request, 0 for none

  // Counts
  uint64_t ar_count_ = 0;
  uint64_t aw_count_ = 0;
  uint64_t reqs_ = 0;
  uint64_t flits_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t b_count_ = 0;
  uint64_t null_pieces_ = 0;
  unsigned resets_ = 0;
  unsigned outstanding_ = 0;
  unsigned generated_ = 0;
};

void IngressBench::error(const std::string& what) {
  if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  errors_++;
}

Word8 IngressBench::random_word() {
  Word8 w;
  for (auto& x : w) x = rng_();
  return w;
}

Ax IngressBench::random_ax() {
  Ax ax;
  axi::Burst4& b = ax.burst;
  do {
    const unsigned kind = rng_() % 8;
    b.burst = kind < 5 ? axi::kIncr : kind < 7 ? axi::kWrap : axi::kFixed;
    b.size = rng_() % 4 ? 5 - rng_() % 2 : rng_() % 6;
    if (b.burst == axi::kWrap) {
      b.len = (2u << (rng_() % 4)) - 1;
    } else {
      const unsigned draw = rng_() % 16;
      b.len = draw == 0 ? 255 : draw < 4 ? rng_() % 64 : rng_() % 8;
    }
    // A few hot pages so that lines and slices repeat
    const uint64_t page = rng_() % 3 ? (rng_() % 64) : (uint64_t{rng_()} << 6 | (rng_() & 63));
    b.addr = ((page << 12) | (rng_() & 0xfff)) & 0xffffffffffull;
    if (b.burst == axi::kWrap) b.addr &= ~uint64_t{(1u << b.size) - 1};
  } while (!axi::legal(b));
  ax.id = rng_() % 4 ? rng_() % 4 : rng_() % kIds;
  ax.lock = rng_() % 12 == 0;
  ax.cache = rng_() % 16;
  ax.user = rng_() % 16;
  return ax;
}

// Builds bursts with their W beats. Some write pieces carry no strobe at all.
void IngressBench::generate(unsigned count) {
  for (unsigned n = 0; n < count; n++) {
    generated_++;
    if (rng_() % 2) {
      ar_q_.push_back(random_ax());
      continue;
    }
    Ax ax = random_ax();
    const std::vector<axi::Beat> beats = axi::beats_of(ax.burst);
    const unsigned strobe_mode = rng_() % 10;
    std::vector<WBeat> data;
    for (unsigned k = 0; k < beats.size(); k++) {
      const uint32_t lanes = axi::lanes_of(beats[k]);
      uint32_t strb = lanes;
      if (strobe_mode == 0) strb = 0;
      if (strobe_mode == 1) strb = lanes & rng_();
      if (strobe_mode == 2 && rng_() % 3 == 0) strb = 0;
      // Strobes outside the beat's lanes break the AXI rules and must be ignored
      if (strobe_mode == 3) strb = rng_();
      data.push_back({random_word(), strb, k + 1 == beats.size()});
    }
    for (const WBeat& beat : data) w_q_.push_back(beat);
    aw_q_.push_back(ax);
    w_data_.push_back(data);
  }
}

void IngressBench::tick() {
  dut_->clk_i = 1;
  dut_->eval();
  dut_->clk_i = 0;
  dut_->eval();
  cycle_++;
}

void IngressBench::drive_rsp() {
  dut_->rsp_valid_i = 0;
  if (rsps_.empty() || coin() > 0.85) return;
  std::vector<unsigned> ready;
  for (unsigned n = 0; n < rsps_.size(); n++) {
    const Rsp& r = rsps_[n];
    if (r.ready_cycle > cycle_ || (hold_reads_ && !r.write)) continue;
    bool blocked = false;
    if (!r.write && r.order == 1) {
      for (const Rsp& other : rsps_) blocked |= other.group == r.group && other.order == 0;
    }
    if (!blocked) ready.push_back(n);
  }
  if (ready.empty()) return;
  const unsigned n = ready[rng_() % ready.size()];
  const Rsp r = rsps_[n];
  rsps_.erase(rsps_.begin() + n);
  dut_->rsp_valid_i = 1;
  dut_->rsp_write_i = r.write;
  dut_->rsp_tag_i = r.tag;
  dut_->rsp_half_i = r.half;
  dut_->rsp_last_i = r.last;
  dut_->rsp_resp_i = r.resp;
  for (unsigned w = 0; w < 8; w++) dut_->rsp_data_i[w] = r.data[w];
  if (r.write) {
    WriteBurst& wb = wbursts_[r.group];
    wb.pieces_left--;
  } else {
    slot_pending_[r.tag]--;
  }
}

void IngressBench::on_request() {
  reqs_++;
  last_progress_ = cycle_;
  const unsigned slice = dut_->req_slice_o;
  if (req_fifo_[slice].size() >= kReqDepth) error("request beyond the credits of a slice");
  req_fifo_[slice].push_back(dut_->req_op_o);
  req_credit_[slice]--;
  if (dut_->req_port_o != kPort) error("request port field");

  // A read trains the prefetcher as it leaves, and nothing else does
  const bool train = dut_->pf_train_valid_o;
  if (train != (dut_->req_op_o == 0)) error("training output does not follow the read requests");
  if (train && (dut_->pf_train_line_o != dut_->req_line_o || dut_->pf_train_part_o != dut_->req_part_o ||
                dut_->pf_train_id_o != dut_->req_axi_id_o)) {
    error("training fields differ from the read request");
  }
  trains_ += train;
  if (dut_->req_op_o == 2) {
    if (pf_run_ >= 2) error("prefetch requests in three consecutive cycles");
    if (pf_out_last_[slice] != 0) error("prefetch sent while another prefetch held a credit of its slice");
    pf_out_[slice]++;
    if (exp_pf_.empty() || !pf_may_) {
      error("unexpected prefetch request");
      return;
    }
    const auto [line, part] = exp_pf_.front();
    exp_pf_.pop_front();
    pf_count_++;
    if (dut_->req_line_o != line || dut_->req_part_o != part) error("prefetch line or partition");
    if (slice != axi::slice_of(line, hash_plain_, kSliceBits, kLineBits)) error("prefetch slice hash");
    if (dut_->req_mask_o != ~uint64_t{0} || !dut_->req_alloc_o || dut_->req_excl_o) error("prefetch fields");
    return;
  }
  if (pf_due_) error("prefetch held with a credit but not sent");
  const bool write = dut_->req_op_o == 1;
  if (dut_->req_op_o > 1) error("request opcode");
  std::deque<ExpectReq>& q = write ? exp_wr_ : exp_rd_;
  if (q.empty()) {
    error(std::string("unexpected ") + (write ? "write" : "read") + " request");
    return;
  }
  const ExpectReq e = q.front();
  q.pop_front();
  const std::string kind = write ? "write " : "read ";
  if (dut_->req_line_o != e.line) error(kind + "line");
  if (slice != axi::slice_of(e.line, hash_plain_, kSliceBits, kLineBits)) error(kind + "slice hash");
  if (dut_->req_crit_o != e.crit) error(kind + "critical half");
  if (dut_->req_mask_o != e.mask) error(kind + "byte mask");
  if (dut_->req_part_o != e.part) error(kind + "partition");
  if (dut_->req_alloc_o != e.alloc) error(kind + "allocate hint");
  if (dut_->req_excl_o != e.excl) error(kind + "exclusive flag");
  if (dut_->req_axi_id_o != e.id) error(kind + "AXI ID");
  const unsigned tag = dut_->req_tag_o;
  const unsigned draw = rng_() % 20;

  if (write) {
    if (flits_seen_ < e.flits) error("write request ahead of its data");
    WriteBurst& wb = wbursts_[e.burst];
    if (wb.track < 0) {
      // A tracker is free again once its B is loaded, which can be before the
      // B handshake, so only a burst still waiting on pieces may not share it.
      for (const WriteBurst& other : wbursts_) {
        const bool complete = other.all_sent && other.pieces_left == 0;
        if (&other != &wb && other.track == static_cast<int>(tag) && !other.done && !complete) {
          error("tracker shared by two write bursts");
        }
      }
      wb.track = tag;
    } else if (wb.track != static_cast<int>(tag)) {
      error("pieces of one write burst carry different trackers");
    }
    unsigned resp = draw == 0 ? axi::kSlverr : draw == 1 ? axi::kDecerr : axi::kOkay;
    if (e.excl && draw > 10) resp = axi::kExokay;
    wb.resp = axi::worse(wb.resp, resp);
    wb.pieces_left++;
    if (e.burst_last) wb.all_sent = true;
    const uint64_t delay = wb.ack_delay != 0 ? wb.ack_delay : 4 + rng_() % 40;
    rsps_.push_back({true, tag, 0, true, resp, {}, cycle_ + delay, 0, e.burst});
    return;
  }

  if (slot_pending_[tag] != 0) error("read slot reused while its responses are pending");
  unsigned resp = draw == 0 ? axi::kSlverr : draw == 1 ? axi::kDecerr : axi::kOkay;
  if (e.excl) resp = draw < 2 ? resp : axi::kExokay;
  Word8 data[2] = {random_word(), random_word()};
  bool need[2] = {false, false};
  for (unsigned h : e.halves) need[h] = true;
  const unsigned crit = e.halves[0];
  if (((e.mask >> (32 * crit)) & 0xffffffffull) == 0 || !need[crit]) error("read mask misses its critical half");
  const unsigned group = groups_++;
  const uint64_t ready = cycle_ + 4 + (rng_() % 4 ? rng_() % 8 : rng_() % 60);
  slot_pending_[tag] = need[0] + need[1];
  rsps_.push_back({false, tag, crit, !need[crit ^ 1], resp, data[crit], ready, 0, group});
  if (need[crit ^ 1]) {
    rsps_.push_back({false, tag, crit ^ 1, true, resp, data[crit ^ 1], ready + rng_() % 3, 1, group});
  }
  for (unsigned k = 0; k < e.halves.size(); k++) {
    exp_r_[e.id].push_back({data[e.halves[k]], resp, static_cast<bool>(e.beat_last[k]),
                            k + 1 == e.halves.size()});
  }
}

void IngressBench::on_flit() {
  flits_++;
  last_progress_ = cycle_;
  const unsigned slice = dut_->wdata_slice_o;
  if (wdata_fifo_[slice] >= kWdataDepth) error("write flit beyond the credits of a slice");
  wdata_fifo_[slice]++;
  if (dut_->wdata_port_o != kPort) error("flit port field");
  if (exp_flit_.empty()) {
    error("unexpected write flit");
    return;
  }
  const ExpectFlit e = exp_flit_.front();
  exp_flit_.pop_front();
  flits_seen_++;
  if (slice != e.slice) error("flit slice");
  if (dut_->wdata_half_o != e.half) error("flit half");
  if (dut_->wdata_last_o != e.last) error("flit last");
  if (dut_->wdata_strb_o != e.strb) error("flit strobes");
  for (unsigned byte = 0; byte < 32; byte++) {
    if (!((e.strb >> byte) & 1)) continue;
    const unsigned got = (dut_->wdata_data_o[byte / 4] >> (8 * (byte % 4))) & 0xff;
    const unsigned want = (e.data[byte / 4] >> (8 * (byte % 4))) & 0xff;
    if (got != want) {
      error("flit data byte " + std::to_string(byte));
      break;
    }
  }
}

void IngressBench::on_r() {
  r_beats_++;
  last_progress_ = cycle_;
  const unsigned id = dut_->r_id_o;
  if (interleave_id_ >= 0 && static_cast<unsigned>(interleave_id_) != id) {
    error("R of ID " + std::to_string(id) + " inside a line piece of ID " +
          std::to_string(interleave_id_));
  }
  if (exp_r_[id].empty()) {
    error("unexpected R beat on ID " + std::to_string(id));
    return;
  }
  const ExpectBeat e = exp_r_[id].front();
  exp_r_[id].pop_front();
  for (unsigned w = 0; w < 8; w++) {
    if (dut_->r_data_o[w] != e.data[w]) {
      error("R data on ID " + std::to_string(id));
      break;
    }
  }
  if (dut_->r_resp_o != e.resp) error("RRESP on ID " + std::to_string(id));
  if (dut_->r_last_o != e.last) error("RLAST on ID " + std::to_string(id));
  interleave_id_ = e.piece_end ? -1 : static_cast<int>(id);
  if (e.last) outstanding_--;
}

void IngressBench::on_b() {
  b_count_++;
  last_progress_ = cycle_;
  const unsigned id = dut_->b_id_o;
  if (exp_b_[id].empty()) {
    error("unexpected B on ID " + std::to_string(id));
    return;
  }
  WriteBurst& wb = wbursts_[exp_b_[id].front()];
  wb.done = true;
  wb.b_cycle = cycle_;
  exp_b_[id].pop_front();
  if (!wb.all_sent || wb.pieces_left != 0) error("B ahead of its pieces' acknowledgements");
  if (dut_->b_resp_o != wb.resp) {
    error("BRESP " + std::to_string(dut_->b_resp_o) + " want " + std::to_string(wb.resp));
  }
  outstanding_--;
}

// Inputs for one cycle are chosen from the state after the last edge, then the
// handshakes of the cycle are recorded and the clock ticks.
void IngressBench::step() {
  // Enable drops now and then; no handshake may happen while it is low.
  if (cycle_ >= enable_toggle_) {
    enable_ = !enable_;
    enable_toggle_ = cycle_ + (enable_ ? 2000 + rng_() % 6000 : 10 + rng_() % 80);
  }
  dut_->enable_i = enable_;

  // The prefetcher is disabled now and then, and the port drops its prefetch
  if (cycle_ >= pf_toggle_) {
    pf_enable_ = !pf_enable_;
    pf_toggle_ = cycle_ + (pf_enable_ ? 500 + rng_() % 2000 : 1 + rng_() % 20);
  }
  dut_->pf_enable_i = pf_enable_;

  if (!ar_shown_ && !ar_q_.empty() && coin() < 0.6) ar_shown_ = true;
  if (!aw_shown_ && !aw_q_.empty() && coin() < 0.6) aw_shown_ = true;
  if (!w_shown_ && !w_q_.empty() && coin() < 0.8) w_shown_ = true;
  dut_->ar_valid_i = ar_shown_;
  if (ar_shown_) {
    const Ax& a = ar_q_.front();
    dut_->ar_id_i = a.id;
    dut_->ar_addr_i = a.burst.addr;
    dut_->ar_len_i = a.burst.len;
    dut_->ar_size_i = a.burst.size;
    dut_->ar_burst_i = a.burst.burst;
    dut_->ar_lock_i = a.lock;
    dut_->ar_cache_i = a.cache;
    dut_->ar_user_i = a.user;
  }
  dut_->aw_valid_i = aw_shown_;
  if (aw_shown_) {
    const Ax& a = aw_q_.front();
    dut_->aw_id_i = a.id;
    dut_->aw_addr_i = a.burst.addr;
    dut_->aw_len_i = a.burst.len;
    dut_->aw_size_i = a.burst.size;
    dut_->aw_burst_i = a.burst.burst;
    dut_->aw_lock_i = a.lock;
    dut_->aw_cache_i = a.cache;
    dut_->aw_user_i = a.user;
  }
  dut_->w_valid_i = w_shown_;
  if (w_shown_) {
    const WBeat& w = w_q_.front();
    for (unsigned k = 0; k < 8; k++) dut_->w_data_i[k] = w.data[k];
    dut_->w_strb_i = w.strb;
    dut_->w_last_i = w.last;
  }
  dut_->r_ready_i = coin() < r_ready_rate_;
  dut_->b_ready_i = coin() < b_ready_rate_;

  // Slices drain their input queues and return credits a cycle later
  uint32_t req_credit = 0;
  uint32_t wdata_credit = 0;
  pf_credit_given_ = 0;
  for (unsigned s = 0; s < kSlices; s++) {
    if (req_credit_due_[s]) {
      req_credit |= 1u << s;
      req_credit_due_[s] = 0;
      if (pf_credit_due_[s]) pf_credit_given_ |= 1u << s;
    }
    if (wdata_credit_due_[s]) {
      wdata_credit |= 1u << s;
      wdata_credit_due_[s] = 0;
    }
    if (!req_fifo_[s].empty() && static_cast<int>(s) != hold_slice_ && coin() < credit_rate_) {
      pf_credit_due_[s] = req_fifo_[s].front() == 2;
      req_fifo_[s].pop_front();
      req_credit_due_[s] = 1;
    }
    if (wdata_fifo_[s] != 0 && coin() < credit_rate_) {
      wdata_fifo_[s]--;
      wdata_credit_due_[s] = 1;
    }
  }
  dut_->req_credit_i = req_credit;
  req_credit_given_ = req_credit;
  dut_->wdata_credit_i = wdata_credit;
  drive_rsp();

  // An offered prefetch stays until the port takes it. A throttled
  // prefetcher offers one only when none waits in the port and the last send
  // was kProbeGap - 2 cycles ago, because the port needs two more cycles.
  const bool pf_spaced = !pf_throttled_ || (pf_waiting_ == 0 && cycle_ >= pf_sent_at_ + kProbeGap - 2);
  if (!pf_shown_ && !pf_script_.empty() && pf_spaced) {
    pf_shown_ = true;
    pf_line_ = pf_script_.front();
    pf_part_ = 3;
    pf_script_.pop_front();
  }
  if (pf_on_ && !pf_shown_ && coin() < 0.5) {
    pf_shown_ = true;
    pf_line_ = (uint64_t{rng_()} << 32 | rng_()) & ((uint64_t{1} << kLineBits) - 1);
    pf_part_ = rng_() % 16;
  }
  dut_->pf_valid_i = pf_shown_;
  dut_->pf_line_i = pf_line_;
  dut_->pf_part_i = pf_part_;
  dut_->eval();

  // Handshakes of this cycle
  if (!open_ && (dut_->ar_ready_o || dut_->aw_ready_o || dut_->w_ready_o)) {
    error("ready while enable_i was low in the last cycle");
  }
  if (dut_->ar_valid_i && dut_->ar_ready_o) {
    const Ax a = ar_q_.front();
    ar_q_.pop_front();
    ar_shown_ = false;
    ar_count_++;
    outstanding_++;
    const std::vector<axi::Beat> beats = axi::beats_of(a.burst);
    const std::vector<axi::Piece> pieces = axi::pieces_of(a.burst);
    for (const axi::Piece& p : pieces) {
      ExpectReq e{false, p.line, p.crit_half, p.mask, a.user, axi::alloc_of(a.cache),
                  a.lock && pieces.size() == 1, a.id, 0, false, 0, {}, {}};
      for (unsigned k = 0; k < p.beats.size(); k++) {
        e.halves.push_back((beats[p.beats[k]].addr / 32) & 1);
        e.beat_last.push_back(p.last && k + 1 == p.beats.size());
      }
      exp_rd_.push_back(e);
    }
  }
  if (dut_->aw_valid_i && dut_->aw_ready_o) {
    const Ax a = aw_q_.front();
    aw_q_.pop_front();
    aw_shown_ = false;
    aw_count_++;
    outstanding_++;
    const unsigned number = next_wburst_++;
    WriteBurst wb;
    wb.id = a.id;
    if (!ack_delays_.empty()) {
      wb.ack_delay = ack_delays_.front();
      ack_delays_.pop_front();
    }
    wbursts_.push_back(wb);
    exp_b_[a.id].push_back(number);
    const std::vector<axi::Beat> beats = axi::beats_of(a.burst);
    const std::vector<axi::Piece> pieces = axi::pieces_of(a.burst);
    const std::vector<WBeat> data = w_data_.front();
    w_data_.pop_front();
    unsigned sent = 0;
    for (const axi::Piece& p : pieces) {
      uint64_t strb = 0;
      Word8 half_data[2] = {};
      for (unsigned k : p.beats) {
        const unsigned h = (beats[k].addr / 32) & 1;
        const uint32_t beat_strb = data[k].strb & axi::lanes_of(beats[k]);
        strb |= uint64_t{beat_strb} << (32 * h);
        for (unsigned byte = 0; byte < 32; byte++) {
          if (!((beat_strb >> byte) & 1)) continue;
          const uint32_t mask = 0xffu << (8 * (byte % 4));
          half_data[h][byte / 4] = (half_data[h][byte / 4] & ~mask) | (data[k].data[byte / 4] & mask);
        }
      }
      if (strb == 0) {
        null_pieces_++;
        continue;
      }
      const unsigned slice = axi::slice_of(p.line, hash_plain_, kSliceBits, kLineBits);
      const uint32_t low = strb & 0xffffffffu;
      const uint32_t high = strb >> 32;
      if (low) exp_flit_.push_back({slice, 0, high == 0, low, half_data[0]});
      if (high) exp_flit_.push_back({slice, 1, true, high, half_data[1]});
      flits_needed_ += (low != 0) + (high != 0);
      exp_wr_.push_back({true, p.line, p.crit_half, strb, a.user, axi::alloc_of(a.cache),
                         a.lock && pieces.size() == 1, a.id, number, false, flits_needed_, {}, {}});
      sent++;
    }
    wbursts_[number].pieces_left = 0;
    wbursts_[number].all_sent = sent == 0;
    if (sent != 0) exp_wr_.back().burst_last = true;
  }
  if (dut_->w_valid_i && dut_->w_ready_o) {
    w_q_.pop_front();
    w_shown_ = false;
  }
  if (!dut_->req_valid_o && pf_due_) error("prefetch held with a credit but not sent");
  if (!dut_->req_valid_o && dut_->pf_train_valid_o) error("training without a read request");
  if (dut_->req_valid_o) on_request();
  const bool pf_request = dut_->req_valid_o && dut_->req_op_o == 2;
  pf_run_ = pf_request ? pf_run_ + 1 : 0;
  if (dut_->pf_sent_o != pf_request) error("pf_sent_o does not mark the prefetch requests");
  if (dut_->pf_sent_o) {
    if (pf_waiting_ != 0) pf_waiting_--;
    pf_sent_at_ = cycle_;
  }
  if (pf_request && pf_throttled_ && pf_req_at_ != 0 && cycle_ - pf_req_at_ < kProbeGap) {
    error("throttled prefetches sent " + std::to_string(cycle_ - pf_req_at_) + " cycles apart");
  }
  if (pf_request) pf_req_at_ = cycle_;
  if (log_reqs_) req_log_.push_back(dut_->req_valid_o ? static_cast<int>(dut_->req_op_o) : -1);

  // A prefetch waits a cycle in the port, then may go ahead of demand once its
  // slice has a credit and no earlier prefetch of the port holds one there,
  // and the port has not sent prefetches in the last two cycles. It must go then if no demand piece is pending, since
  // only a demand piece that lost cycles to prefetches holds it back.
  pf_may_ = false;
  pf_due_ = false;
  if (!pf_enable_ && !exp_pf_.empty() && pf_taken_cycle_ < cycle_) {
    exp_pf_.pop_back();
    pf_dropped_++;
  }
  if (!exp_pf_.empty() && pf_taken_cycle_ < cycle_ && open_ && pf_enable_) {
    const unsigned slice = axi::slice_of(exp_pf_.back().first, hash_plain_, kSliceBits, kLineBits);
    pf_may_ = req_credit_[slice] != 0 && pf_out_[slice] == 0 && pf_run_ < 2;
    pf_due_ = pf_may_ && exp_rd_.empty() && exp_wr_.empty();
  }
  if (pf_shown_ && dut_->pf_ready_o) {
    if (!open_) error("prefetch taken while enable_i was low in the last cycle");
    if (pf_enable_) {
      exp_pf_.push_back({pf_line_, pf_part_});
      pf_taken_cycle_ = cycle_;
      pf_waiting_++;
    } else {
      pf_dropped_++;
    }
    pf_shown_ = false;
  }
  if (dut_->wdata_valid_o) on_flit();
  if (dut_->r_valid_o && dut_->r_ready_i) on_r();
  if (dut_->b_valid_o && dut_->b_ready_i) on_b();

  if (outstanding_ > kMaxTxns) error("more than 64 bursts accepted");
  pf_out_last_ = pf_out_;
  for (unsigned s = 0; s < kSlices; s++) {
    req_credit_[s] += (req_credit_given_ >> s) & 1;
    pf_out_[s] -= (pf_credit_given_ >> s) & 1;
  }
  open_ = enable_;
  tick();
  if (cycle_ - last_progress_ > kStallLimit && !idle()) {
    error("no progress for " + std::to_string(kStallLimit) + " cycles");
    last_progress_ = cycle_;
  }
}

bool IngressBench::idle() const {
  if (!ar_q_.empty() || !aw_q_.empty() || !w_q_.empty() || !exp_rd_.empty() ||
      !exp_wr_.empty() || !exp_flit_.empty() || !rsps_.empty()) {
    return false;
  }
  for (const auto& q : exp_r_) {
    if (!q.empty()) return false;
  }
  for (const auto& q : exp_b_) {
    if (!q.empty()) return false;
  }
  return true;
}

// One read on an idle port: it bypasses the empty AR queue, so its line
// request must be valid in the cycle after the AR handshake.
void IngressBench::phase_latency() {
  enable_ = true;
  enable_toggle_ = ~uint64_t{0};
  Ax a;
  a.burst = {0x12340, 1, 5, axi::kIncr};
  a.id = 3;
  ar_q_.push_back(a);
  uint64_t handshake = 0;
  uint64_t request = 0;
  const uint64_t limit = cycle_ + 200;
  while (request == 0 && cycle_ < limit) {
    const uint64_t ar_before = ar_count_;
    const uint64_t req_before = reqs_;
    step();
    if (ar_count_ != ar_before) handshake = cycle_ - 1;
    if (reqs_ != req_before) request = cycle_ - 1;
  }
  std::printf("latency: AR handshake in cycle %llu, line request valid in cycle %llu\n",
              (unsigned long long)handshake, (unsigned long long)request);
  if (request != handshake + 1) error("idle read request not valid in the cycle after AR");
  while (!idle() && cycle_ < limit + 2000) step();
  enable_toggle_ = cycle_ + 3000;
}

// A 64-beat full-width read burst leaves as one line request per cycle. A
// second burst of the same ID, offered back to back, waits behind it whole
// (the request order is checked on every request) until ROB lines free up.
void IngressBench::phase_stream() {
  r_ready_rate_ = b_ready_rate_ = credit_rate_ = 1.0;
  Ax a;
  a.burst = {0x40000, 63, 5, axi::kIncr};
  a.id = 7;
  ar_q_.push_back(a);
  a.burst.addr = 0x48000;
  ar_q_.push_back(a);
  ar_shown_ = true;
  const uint64_t start = reqs_;
  uint64_t first = 0;
  uint64_t last = 0;
  const uint64_t limit = cycle_ + 800;
  while (reqs_ == start || !exp_rd_.empty() || !ar_q_.empty()) {
    if (cycle_ >= limit) break;
    const uint64_t before = reqs_;
    step();
    if (reqs_ != before) {
      if (first == 0) first = cycle_;
      if (reqs_ - start <= 32) last = cycle_;
    }
  }
  std::printf("stream: 32 line requests in %llu cycles\n", (unsigned long long)(last - first + 1));
  if (last - first + 1 != 32) error("line requests of one burst not issued one per cycle");
  if (reqs_ - start != 64) error("second burst of the stream not issued");
  while (!idle() && cycle_ < limit + 2000) step();
}

// One full-line write of 32-byte beats, to be acknowledged after a fixed delay
void IngressBench::push_line_write(unsigned id, uint64_t addr, uint64_t ack_delay) {
  Ax ax;
  ax.burst = {addr, 1, 5, axi::kIncr};
  ax.id = id;
  ax.cache = 0xf;
  std::vector<WBeat> data;
  for (unsigned k = 0; k < 2; k++) {
    data.push_back({random_word(), 0xffffffffu, k == 1});
    w_q_.push_back(data.back());
  }
  aw_q_.push_back(ax);
  w_data_.push_back(data);
  ack_delays_.push_back(ack_delay);
}

// A write waiting 200 cycles on memory (a write-through miss) must not hold
// back the B of later writes on other IDs, while a later write on its own ID
// waits for it.
void IngressBench::phase_bresp() {
  r_ready_rate_ = b_ready_rate_ = credit_rate_ = 1.0;
  enable_ = true;
  enable_toggle_ = ~uint64_t{0};
  const unsigned first = next_wburst_;
  push_line_write(1, 0x80000, 200);
  push_line_write(2, 0x80040, 6);
  push_line_write(3, 0x80080, 6);
  push_line_write(1, 0x800c0, 6);
  const uint64_t limit = cycle_ + 2000;
  while ((next_wburst_ < first + 4 || !idle()) && cycle_ < limit && errors_ == 0) step();
  if (next_wburst_ < first + 4 || !idle()) {
    error("directed write bursts did not complete");
    return;
  }
  const WriteBurst& slow = wbursts_[first];
  const WriteBurst& other_a = wbursts_[first + 1];
  const WriteBurst& other_b = wbursts_[first + 2];
  const WriteBurst& same_id = wbursts_[first + 3];
  std::printf("bresp: slow ID 1 B in cycle %llu, IDs 2 and 3 in %llu and %llu, "
              "later ID 1 in %llu\n",
              (unsigned long long)slow.b_cycle, (unsigned long long)other_a.b_cycle,
              (unsigned long long)other_b.b_cycle, (unsigned long long)same_id.b_cycle);
  if (other_a.b_cycle >= slow.b_cycle || other_b.b_cycle >= slow.b_cycle) {
    error("B of another ID held behind a slow write");
  }
  if (same_id.b_cycle <= slow.b_cycle) error("B of one ID out of AW order");
  enable_toggle_ = cycle_ + 3000;
}

// With read responses, R and B all held, the port takes 64 single-line
// bursts, reads beyond the ROB lines included, and every write's data, but
// not a 65th burst. Everything completes in order once released. The rounds
// are all reads, all writes, and half of each.
void IngressBench::phase_outstanding() {
  enable_ = true;
  enable_toggle_ = ~uint64_t{0};
  credit_rate_ = 1.0;
  for (unsigned round = 0; round < 3; round++) {
    const unsigned reads = round == 0 ? kMaxTxns : round == 1 ? 0 : kMaxTxns / 2;
    const unsigned writes = kMaxTxns - reads;
    const uint64_t first = ar_count_ + aw_count_;
    r_ready_rate_ = b_ready_rate_ = 0.0;
    hold_reads_ = true;
    for (unsigned n = 0; n <= kMaxTxns; n++) {
      const uint64_t addr = 0x200000 + (uint64_t{round} << 16) + 64 * uint64_t{n};
      if (n < reads || (n == kMaxTxns && reads != 0)) {
        Ax a;
        a.burst = {addr, 1, 5, axi::kIncr};
        a.id = n % kIds;
        ar_q_.push_back(a);
      } else {
        push_line_write(n % kIds, addr, 0);
      }
    }
    const uint64_t limit = cycle_ + 800;
    while (cycle_ < limit) step();
    const uint64_t taken = ar_count_ + aw_count_ - first;
    std::printf("outstanding: round %u, %llu of %u bursts taken with R, B and read data held\n", round,
                (unsigned long long)taken, kMaxTxns + 1);
    if (taken != kMaxTxns) error("port did not hold exactly 64 bursts");
    if (!exp_wr_.empty() || !exp_flit_.empty()) error("write of an accepted burst not sent with B held");
    if (w_q_.size() != 2 * aw_q_.size()) error("W beats of accepted bursts not taken with B held");
    r_ready_rate_ = b_ready_rate_ = 1.0;
    hold_reads_ = false;
    const uint64_t drain = cycle_ + 20000;
    while (!idle() && cycle_ < drain && errors_ == 0) step();
    if (!idle()) error("held bursts did not complete");
  }
  enable_toggle_ = cycle_ + 3000;
}

// Directed prefetch phases run with every ready and credit at once, and with
// the port and the prefetcher left enabled.
void IngressBench::start_prefetch_phase() {
  r_ready_rate_ = b_ready_rate_ = credit_rate_ = 1.0;
  enable_ = true;
  enable_toggle_ = ~uint64_t{0};
  pf_enable_ = true;
  pf_toggle_ = ~uint64_t{0};
}

// A read that lacks the credit of its slice while a prefetch holds the other
// one loses those cycles to prefetches, so after two of them no prefetch may
// go ahead of it. Slice s is held with prefetch P0 and a one-line read R0,
// one credit each. A second read R1 in slice s then waits for the credit,
// while prefetches of other slices are offered in every cycle. Slice s is
// released after ten cycles. At most two prefetches may leave between the AR
// handshake of R1 and its request.
void IngressBench::phase_prefetch_wait() {
  start_prefetch_phase();
  const unsigned held = slice_of(0x5000);
  std::vector<uint64_t> same;
  std::vector<uint64_t> other;
  for (uint64_t line = 0x90000; same.size() < 3 || other.size() < 24; line++) {
    if (slice_of(line) == held && same.size() < 3) same.push_back(line);
    if (slice_of(line) != held && other.size() < 24) other.push_back(line);
  }
  hold_slice_ = static_cast<int>(held);
  pf_script_ = {same[0]};
  for (unsigned n = 0; n < 6; n++) step();
  Ax a;
  a.burst = {same[1] << 6, 1, 5, axi::kIncr};
  a.id = 5;
  ar_q_.push_back(a);
  ar_shown_ = true;
  for (unsigned n = 0; n < 6; n++) step();
  if (!exp_rd_.empty() || req_credit_[held] != 0) error("prefetch wait: P0 and R0 do not hold slice s");

  // R1 waits while prefetches of other slices are offered
  pf_script_.assign(other.begin(), other.end());
  a.burst.addr = same[2] << 6;
  a.id = 6;
  ar_q_.push_back(a);
  ar_shown_ = true;
  const uint64_t ar_before = ar_count_;
  for (unsigned n = 0; n < 20 && ar_count_ == ar_before; n++) step();
  req_log_.clear();
  log_reqs_ = true;
  for (unsigned n = 0; n < 10; n++) step();
  hold_slice_ = -1;
  for (unsigned n = 0; n < 20 && !exp_rd_.empty(); n++) step();
  for (unsigned n = 0; n < 2; n++) step();
  log_reqs_ = false;
  unsigned prefetches = 0;
  unsigned read_at = 0;
  while (read_at < req_log_.size() && req_log_[read_at] != 0) prefetches += req_log_[read_at++] == 2;
  std::string order;
  for (int op : req_log_) order += op < 0 ? '.' : op == 0 ? 'R' : op == 1 ? 'W' : 'P';
  std::printf("prefetch wait: requests after the AR of R1 %s, %u prefetches ahead of it\n", order.c_str(),
              prefetches);
  if (read_at == req_log_.size()) {
    error("prefetch wait: R1 not sent");
  } else if (prefetches > 2) {
    error("prefetch wait: read waited behind more than two prefetches");
  }
  pf_script_.clear();
  while (!idle() && cycle_ < kMaxCycles && errors_ == 0) step();
  pf_toggle_ = cycle_ + 500;
  enable_toggle_ = cycle_ + 3000;
}

// Prefetches alone never take the last credit of a slice. Slice s is held,
// and two prefetches of slice s are offered, so the second must wait in the
// port with one credit of slice s left. A one-line read of slice s then finds that
// credit and every other slice's, so its request is valid in the cycle after
// its AR handshake.
void IngressBench::phase_prefetch_last_credit() {
  start_prefetch_phase();
  const unsigned held = slice_of(0x6000);
  std::vector<uint64_t> same;
  for (uint64_t line = 0xb0000; same.size() < 3; line++) {
    if (slice_of(line) == held) same.push_back(line);
  }
  hold_slice_ = static_cast<int>(held);
  pf_script_ = {same[0], same[1]};
  for (unsigned n = 0; n < 12; n++) step();
  std::printf("prefetch last credit: %u credit(s) of the held slice left, %u prefetch(es) waiting\n",
              req_credit_[held], pf_waiting_);
  if (req_credit_[held] != 1 || pf_waiting_ != 1) error("prefetch last credit: second prefetch not held");
  Ax a;
  a.burst = {same[2] << 6, 1, 5, axi::kIncr};
  a.id = 9;
  ar_q_.push_back(a);
  ar_shown_ = true;
  uint64_t handshake = 0;
  uint64_t request = 0;
  for (unsigned n = 0; n < 20 && request == 0; n++) {
    const uint64_t ar_before = ar_count_;
    const uint64_t req_before = reqs_;
    step();
    if (ar_count_ != ar_before) handshake = cycle_ - 1;
    if (reqs_ != req_before && handshake != 0) request = cycle_ - 1;
  }
  if (request != handshake + 1) error("prefetch last credit: read did not find the last credit");
  hold_slice_ = -1;
  while (!idle() && cycle_ < kMaxCycles && errors_ == 0) step();
  pf_toggle_ = cycle_ + 500;
  enable_toggle_ = cycle_ + 3000;
}

// The port reports each prefetch as it leaves, so a throttled prefetcher can
// count its probe gap from the send. The slice of every prefetch here is held,
// so that a prefetch waits in the port for the credit of the one before it,
// and released after a chosen number of cycles. Prefetch requests must stay
// kProbeGap apart whatever the hold.
void IngressBench::phase_prefetch_throttled() {
  start_prefetch_phase();
  const unsigned held = slice_of(0xa0000);
  for (uint64_t line = 0xa0000; pf_script_.size() < 64; line++) {
    if (slice_of(line) == held) pf_script_.push_back(line);
  }
  pf_throttled_ = true;
  pf_req_at_ = 0;
  const uint64_t first = pf_count_;
  for (const uint64_t hold : {40, 33, 32, 31, 30, 29, 3, 2, 1, 64}) {
    hold_slice_ = static_cast<int>(held);
    const uint64_t limit = cycle_ + 20 * kProbeGap;
    while ((pf_waiting_ == 0 || req_credit_[held] == kReqDepth) && cycle_ < limit) step();
    if (cycle_ >= limit) error("prefetch throttled: no prefetch held for its credit");
    const uint64_t sent = pf_count_;
    for (uint64_t n = 0; n < hold; n++) step();
    if (pf_count_ != sent) error("prefetch throttled: a prefetch left without its credit");
    hold_slice_ = -1;
    for (uint64_t n = 0; n < 3 * kProbeGap; n++) step();
    if (pf_count_ < sent + 2) error("prefetch throttled: held prefetch and the next not sent after " +
                                    std::to_string(hold) + " cycles");
  }
  std::printf("prefetch throttled: %llu prefetches sent, %zu left unoffered\n",
              static_cast<unsigned long long>(pf_count_ - first), pf_script_.size());
  pf_script_.clear();
  while (!idle() && cycle_ < kMaxCycles && errors_ == 0) step();
  pf_throttled_ = false;
  pf_toggle_ = cycle_ + 500;
  enable_toggle_ = cycle_ + 3000;
}

// Reset in the middle of traffic: every transfer in flight is dropped on both
// sides, and a new burst waits at the port from the first cycle after reset.
void IngressBench::reset_mid_traffic() {
  dut_->rst_ni = 0;
  dut_->eval();
  for (unsigned n = 0; n < 3; n++) {
    if (dut_->ar_ready_o || dut_->aw_ready_o || dut_->w_ready_o) error("ready during reset");
    tick();
  }
  ar_q_.clear();
  aw_q_.clear();
  w_q_.clear();
  w_data_.clear();
  ar_shown_ = aw_shown_ = w_shown_ = false;
  exp_rd_.clear();
  exp_wr_.clear();
  exp_flit_.clear();
  exp_pf_.clear();
  pf_shown_ = false;
  pf_waiting_ = 0;
  for (auto& q : exp_r_) q.clear();
  for (auto& q : exp_b_) q.clear();
  for (auto& q : req_fifo_) q.clear();
  wdata_fifo_.fill(0);
  req_credit_due_.fill(0);
  wdata_credit_due_.fill(0);
  req_credit_.fill(kReqDepth);
  pf_out_.fill(0);
  pf_out_last_.fill(0);
  pf_credit_due_.fill(false);
  pf_may_ = false;
  pf_due_ = false;
  pf_run_ = 0;
  pf_script_.clear();
  hold_slice_ = -1;
  open_ = false;
  rsps_.clear();
  slot_pending_.clear();
  for (WriteBurst& wb : wbursts_) wb.done = true;
  flits_seen_ = flits_needed_ = 0;
  interleave_id_ = -1;
  outstanding_ = 0;
  enable_ = true;
  enable_toggle_ = cycle_ + 3000;
  dut_->rst_ni = 1;
  dut_->eval();
  resets_++;
  generate(8);
  ar_shown_ = !ar_q_.empty();
  aw_shown_ = !aw_q_.empty();
  w_shown_ = !w_q_.empty();
}

int IngressBench::run() {
  // The reset falls after the first evaluation, so the flops see it as
  // asserted asynchronously.
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->enable_i = 0;
  dut_->hash_plain_i = hash_plain_;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  req_credit_.fill(kReqDepth);
  // Requests are shown during reset; none may be taken.
  ar_q_.push_back(random_ax());
  for (unsigned n = 0; n < 5; n++) {
    dut_->ar_valid_i = 1;
    dut_->eval();
    if (dut_->ar_ready_o || dut_->aw_ready_o || dut_->w_ready_o) error("ready during reset");
    tick();
  }
  ar_q_.clear();
  dut_->ar_valid_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();

  // Enable low first with traffic waiting
  generate(20);
  enable_ = false;
  enable_toggle_ = 50;
  for (unsigned n = 0; n < 40; n++) step();
  if (ar_count_ + aw_count_ != 0) error("burst taken while enable_i was low");
  while (!idle() && cycle_ < 20000) step();
  phase_latency();
  phase_stream();
  phase_bresp();
  phase_outstanding();
  phase_prefetch_wait();
  phase_prefetch_last_credit();
  phase_prefetch_throttled();

  struct Mode {
    double r_ready, b_ready, credit;
  };
  const Mode modes[] = {{0.9, 0.9, 0.7}, {0.3, 0.4, 0.5}, {1.0, 1.0, 1.0}, {0.8, 0.8, 0.1}};
  const unsigned per_mode = kBursts / 4;
  pf_on_ = prefetch_;
  for (const Mode& m : modes) {
    r_ready_rate_ = m.r_ready;
    b_ready_rate_ = m.b_ready;
    credit_rate_ = m.credit;
    unsigned made = 0;
    bool mode_reset = false;
    while (made < per_mode && cycle_ < kMaxCycles && errors_ == 0) {
      if (ar_q_.size() + aw_q_.size() < 8) {
        generate(4);
        made += 4;
      }
      step();
      if (!mode_reset && made >= per_mode / 2 && rsps_.size() > 4) {
        reset_mid_traffic();
        mode_reset = true;
      }
    }
  }
  r_ready_rate_ = b_ready_rate_ = credit_rate_ = 1.0;
  const uint64_t limit = cycle_ + 100000;
  while (!idle() && cycle_ < limit && errors_ == 0) step();
  if (!idle()) error("traffic did not drain");

  std::printf("ingress (%s hash): %llu cycles, %llu AR, %llu AW, %llu requests, %llu flits, "
              "%llu null pieces, %llu R, %llu B, %u resets, %u errors\n",
              hash_plain_ ? "plain" : "folded", (unsigned long long)cycle_,
              (unsigned long long)ar_count_, (unsigned long long)aw_count_,
              (unsigned long long)reqs_, (unsigned long long)flits_,
              (unsigned long long)null_pieces_, (unsigned long long)r_beats_,
              (unsigned long long)b_count_, resets_, errors_);
  if (cycle_ >= kMaxCycles) error("cycle watchdog expired");
  if (prefetch_) {
    std::printf("ingress: %llu prefetches sent, %llu dropped while disabled, %llu reads trained\n",
                (unsigned long long)pf_count_, (unsigned long long)pf_dropped_, (unsigned long long)trains_);
    if (pf_count_ == 0 || trains_ == 0) error("no prefetch sent or no read trained");
    if (pf_dropped_ == 0) error("no prefetch dropped while the prefetcher was disabled");
  }
  if (errors_ != 0 || ar_count_ == 0 || aw_count_ == 0 || null_pieces_ == 0 || resets_ == 0) {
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
  const char* plain = context->commandArgsPlusMatch("hash_plain");
  const char* prefetch = context->commandArgsPlusMatch("prefetch");
  IngressBench bench(context.get(), static_cast<uint32_t>(context->randSeed()),
                     plain != nullptr && *plain != '\0', prefetch != nullptr && *prefetch != '\0');
  const int status = bench.run();
#if VM_COVERAGE
  mxl_cov_write();
#endif
  return status;
}
