// Memory port between two modelled slices and a C++ memory with latency, backpressure and errors.
#include <algorithm>
#include <array>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_mem_port.h"
#include "tb_util.h"
#include "wide_bits.h"

namespace {

using bits::Words;

constexpr int kLineBits = 34;
constexpr int kDataBits = 256;
constexpr int kStrbBits = 32;
constexpr int kHalfBytes = 32;
constexpr int kMaxSlices = 4;
constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kBurstWrap = 2;
constexpr uint32_t kSizeHalf = 5;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kCacheNormal = 2;  // normal, non-cacheable, non-bufferable

using Half = std::array<uint8_t, kHalfBytes>;
using Line = std::array<Half, 2>;

Half initial_half(uint64_t line, int half) {
  Half out{};
  uint64_t x = line * 0x9e3779b97f4a7c15ULL + static_cast<uint64_t>(half) * 0x632be59bd9b4e019ULL + 1;
  for (auto& byte : out) {
    x ^= x >> 29;
    x *= 0xbf58476d1ce4e5b9ULL;
    byte = static_cast<uint8_t>(x >> 56);
  }
  return out;
}

Words half_to_words(const Half& half) {
  Words out(8, 0);
  for (int b = 0; b < kHalfBytes; ++b) out[b / 4] |= static_cast<uint32_t>(half[b]) << (8 * (b % 4));
  return out;
}

struct MemSettings {
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  int read_latency_min = 160;
  int read_latency_max = 160;
  int write_latency_min = 160;
  int write_latency_max = 160;
  size_t read_capacity = 16;  // reads the memory holds before it stalls AR
  int w_period = 0;           // with w_period, w_ready low for the first w_low cycles of every w_period
  int w_low = 0;
  double error = 0.0;         // chance that a transaction answers SLVERR or DECERR
};

struct SliceSettings {
  double read = 0.0;     // chance of offering a read in a cycle
  double write = 0.0;    // chance of offering a write
  double beat = 1.0;     // chance of presenting a pulled beat
  double partial = 0.5;  // chance a write has holes in its strobes
  bool write_backs_first = false;  // a write is a write-back while a write-pending index is free
};

// A slice transaction, keyed by source and index
struct Txn {
  bool write = false;
  uint64_t line = 0;
  int crit = 0;
  int src = 0;
  int idx = 0;
  std::array<Half, 2> data{};
  std::array<uint32_t, 2> strb{};
  uint64_t offer_cycle = 0;
  bool issued = false;
  int beats_seen = 0;
};

struct MemRead {
  uint32_t id = 0;
  uint64_t line = 0;
  int crit = 0;
  uint64_t ready = 0;
  int beats_sent = 0;
};

struct MemWrite {
  uint32_t id = 0;
  uint64_t line = 0;
  int beats = 0;
  std::array<Half, 2> data{};
  std::array<uint32_t, 2> strb{};
  uint64_t ready = 0;
};

struct Stop {};

struct WBeat {
  Words data;
  uint32_t strb = 0;
  bool last = false;
};

class Bench {
 public:
  Bench(int argc, char** argv) : h_(argc, argv, "mem_port", 300000), dut_(new Vtb_mem_port(h_.context())) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->drain_i = 0;
    dut_->eval();
    slices_ = dut_->slices_o;
    num_mshrs_ = dut_->num_mshrs_o;
    num_wpt_ = dut_->num_wpt_o;
    wr_depth_ = dut_->wr_depth_o;
    idx_w_ = dut_->idx_width_o;
    slice_w_ = 1;
    while ((1 << slice_w_) < slices_) ++slice_w_;
  }

  tb::Harness& harness() { return h_; }
  int slices() const { return slices_; }
  int num_mshrs() const { return num_mshrs_; }
  int wr_depth() const { return wr_depth_; }

  MemSettings mem;
  std::array<SliceSettings, kMaxSlices> slice{};

  void set_registers(uint32_t high, uint32_t low, uint32_t age) {
    dut_->wr_high_i = high;
    dut_->wr_low_i = low;
    dut_->wr_age_i = age;
  }

  void set_drain(bool drain) { dut_->drain_i = drain; }

  // Reset of the port and of the memory behind it. Memory contents are kept,
  // because only completed writes were applied to them.
  void reset() {
    dut_->rst_ni = 0;
    dut_->rd_req_valid_i = 0;
    dut_->wr_req_valid_i = 0;
    dut_->wbeat_valid_i = 0;
    dut_->r_valid_i = 0;
    dut_->b_valid_i = 0;
    dut_->eval();
    for (int i = 0; i < 3; ++i) {
      clock();
      h_.check(!dut_->ar_valid_o && !dut_->aw_valid_o && !dut_->w_valid_o,
               "a request was presented during reset");
      h_.check(!dut_->r_ready_o && !dut_->b_ready_o, "R or B accepted during reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    for (int s = 0; s < kMaxSlices; ++s) {
      SliceState& state = state_[s];
      state = SliceState{};
      for (int i = 0; i < num_mshrs_; ++i) state.free_mshr.push_back(i);
      for (int i = 0; i < num_wpt_; ++i) state.free_wpt.push_back(i);
    }
    busy_lines_.clear();
    busy_ids_.clear();
    reads_.clear();
    aw_wait_.clear();
    w_beats_.clear();
    writes_.clear();
    cycles_since_reset_ = 0;
    clear_stats();
  }

  void clear_stats() {
    w_open_ = 0;
    w_taken_ = 0;
    max_read_wait_ = 0;
    for (auto& count : reads_issued_) count = 0;
  }

  uint64_t w_open() const { return w_open_; }
  uint64_t w_taken() const { return w_taken_; }
  uint64_t max_read_wait() const { return max_read_wait_; }
  uint64_t reads_issued(int s) const { return reads_issued_[s]; }

  // Offers one write from a slice at once, outside the random generator
  void offer_write(int s, int src, bool partial) {
    SliceState& state = state_[s];
    h_.check(!state.wr_offer_valid, "directed write while a write offer is pending");
    auto& pool = src ? state.free_wpt : state.free_mshr;
    if (pool.empty()) {
      h_.error("no free index for a directed write");
      return;
    }
    make_txn(s, true, src, partial);
  }

  uint64_t last_write_offer(int s) const { return state_[s].last_write_offer; }
  uint64_t last_write_b(int s) const { return state_[s].last_write_b; }
  uint64_t aw_count() const { return aw_count_; }
  uint64_t cycle() const { return h_.cycle(); }
  bool write_offer_pending(int s) const { return state_[s].wr_offer_valid; }
  bool has_free(int s, int src) const { return !(src ? state_[s].free_wpt : state_[s].free_mshr).empty(); }

  bool idle() const {
    for (int s = 0; s < slices_; ++s) {
      if (!state_[s].txns.empty() || state_[s].rd_offer_valid || state_[s].wr_offer_valid) return false;
    }
    return reads_.empty() && writes_.empty() && aw_wait_.empty() && w_beats_.empty();
  }

  // Throws Stop once the harness has seen enough errors or its watchdog
  void step() {
    if (!h_.tick()) throw Stop{};
    ++cycles_since_reset_;

    // DRIVE SLICES
    for (int s = 0; s < slices_; ++s) {
      SliceState& state = state_[s];
      if (!state.rd_offer_valid && !state.free_mshr.empty() && h_.chance(slice[s].read)) {
        make_txn(s, false, 0, false);
      }
      if (!state.wr_offer_valid && h_.chance(slice[s].write)) {
        int src = h_.chance(0.5) ? 1 : 0;
        if (slice[s].write_backs_first) src = state.free_wpt.empty() ? 0 : 1;
        auto& pool = src ? state.free_wpt : state.free_mshr;
        if (!pool.empty()) make_txn(s, true, src, h_.chance(slice[s].partial));
      }
      drive_offer(s);
      drive_beat(s);
    }

    // DRIVE MEMORY
    dut_->ar_ready_i = reads_.size() < mem.read_capacity && h_.chance(mem.ar_ready);
    dut_->aw_ready_i = h_.chance(mem.aw_ready);
    if (mem.w_period > 0) {
      dut_->w_ready_i = h_.cycle() % static_cast<uint64_t>(mem.w_period) >= static_cast<uint64_t>(mem.w_low);
    } else {
      dut_->w_ready_i = h_.chance(mem.w_ready);
    }
    const int read_pick = pick_read();
    const int write_pick = pick_write();
    drive_r(read_pick);
    drive_b(write_pick);
    dut_->eval();

    // SAMPLE
    if (cycles_since_reset_ > 2) {
      h_.check(dut_->r_ready_o && dut_->b_ready_o, "R or B not accepted after reset");
    }
    // A pull arrives in the cycle its AW is first presented, so it is taken
    // before the AW handshake is checked.
    for (int s = 0; s < slices_; ++s) {
      sample_offer(s);
      sample_beat(s);
      if (bits::get_u32(dut_->wpull_o, s, 1)) {
        SliceState& state = state_[s];
        if (state.unpulled.empty()) {
          h_.error("slice " + std::to_string(s) + " pulled with no write waiting");
        } else {
          state.pulled.push_back(state.unpulled.front());
          state.awaiting_aw.push_back(state.unpulled.front());
          state.unpulled.pop_front();
        }
      }
    }
    sample_ar();
    sample_aw();
    sample_w();
    if (read_pick >= 0 && dut_->r_ready_o) retire_r(read_pick);
    if (write_pick >= 0 && dut_->b_ready_o) retire_b(write_pick);
    for (int s = 0; s < slices_; ++s) {
      sample_rsp(s);
    }

    clock();
  }

 private:
  struct SliceState {
    std::deque<int> free_mshr;
    std::deque<int> free_wpt;  // write-backs are named by their write-pending entry
    std::map<int, Txn> txns;   // by key src * 256 + idx
    bool rd_offer_valid = false;
    int rd_offer_key = 0;
    bool wr_offer_valid = false;
    int wr_offer_key = 0;
    std::deque<int> unpulled;     // accepted writes, oldest first
    std::deque<int> pulled;       // pulled writes whose beats are being presented
    std::deque<int> awaiting_aw;  // pulled writes not yet seen on AW
    int beat = 0;
    bool beat_valid = false;
    uint64_t last_write_offer = 0;
    uint64_t last_write_b = 0;
  };

  static int key_of(int src, int idx) { return src * 256 + idx; }

  uint32_t id_of(int s, int src, int idx) const {
    return (static_cast<uint32_t>(s) << (1 + idx_w_)) | (static_cast<uint32_t>(src) << idx_w_) |
           static_cast<uint32_t>(idx);
  }

  void split_id(uint32_t id, int& s, int& src, int& idx) const {
    idx = static_cast<int>(id & ((1u << idx_w_) - 1));
    src = static_cast<int>((id >> idx_w_) & 1);
    s = static_cast<int>(id >> (1 + idx_w_));
  }

  Line& memory_line(uint64_t line) {
    auto it = memory_.find(line);
    if (it == memory_.end()) {
      it = memory_.emplace(line, Line{initial_half(line, 0), initial_half(line, 1)}).first;
    }
    return it->second;
  }

  uint64_t free_line() {
    for (;;) {
      const uint64_t line = h_.below(1ull << 14) | (h_.below(4) << 30);
      if (!busy_lines_.count(line)) return line;
    }
  }

  void make_txn(int s, bool write, int src, bool partial) {
    SliceState& state = state_[s];
    auto& pool = (write && src) ? state.free_wpt : state.free_mshr;
    Txn txn;
    txn.write = write;
    txn.src = write ? src : 0;
    txn.idx = pool.front();
    pool.pop_front();
    txn.line = free_line();
    txn.crit = static_cast<int>(h_.below(2));
    txn.offer_cycle = h_.cycle();
    if (write) {
      for (int half = 0; half < 2; ++half) {
        for (auto& byte : txn.data[half]) byte = static_cast<uint8_t>(h_.below(256));
        txn.strb[half] = partial ? static_cast<uint32_t>(h_.below(1ull << 32)) : 0xffffffffu;
      }
      state.last_write_offer = h_.cycle();
    }
    busy_lines_.insert(txn.line);
    const int key = key_of(txn.src, txn.idx);
    state.txns[key] = txn;
    if (write) {
      state.wr_offer_valid = true;
      state.wr_offer_key = key;
    } else {
      state.rd_offer_valid = true;
      state.rd_offer_key = key;
    }
  }

  // Reads and writes are offered on channels of their own
  void drive_offer(int s) {
    SliceState& state = state_[s];
    bits::put_u32(dut_->rd_req_valid_i, s, 1, state.rd_offer_valid);
    if (state.rd_offer_valid) {
      const Txn& txn = state.txns[state.rd_offer_key];
      bits::put_u64(dut_->rd_req_line_i, s * kLineBits, kLineBits, txn.line);
      bits::put_u32(dut_->rd_req_crit_i, s, 1, txn.crit);
      bits::put_u32(dut_->rd_req_idx_i, s * idx_w_, idx_w_, txn.idx);
    }
    bits::put_u32(dut_->wr_req_valid_i, s, 1, state.wr_offer_valid);
    if (state.wr_offer_valid) {
      const Txn& txn = state.txns[state.wr_offer_key];
      bits::put_u64(dut_->wr_req_line_i, s * kLineBits, kLineBits, txn.line);
      bits::put_u32(dut_->wr_req_src_i, s, 1, txn.src);
      bits::put_u32(dut_->wr_req_idx_i, s * idx_w_, idx_w_, txn.idx);
    }
  }

  void sample_offer(int s) {
    SliceState& state = state_[s];
    if (state.rd_offer_valid && bits::get_u32(dut_->rd_req_ready_o, s, 1)) state.rd_offer_valid = false;
    if (state.wr_offer_valid && bits::get_u32(dut_->wr_req_ready_o, s, 1)) {
      state.wr_offer_valid = false;
      state.unpulled.push_back(state.wr_offer_key);
    }
  }

  void drive_beat(int s) {
    SliceState& state = state_[s];
    state.beat_valid = !state.pulled.empty() && h_.chance(slice[s].beat);
    bits::put_u32(dut_->wbeat_valid_i, s, 1, state.beat_valid);
    if (!state.beat_valid) return;
    const Txn& txn = state.txns[state.pulled.front()];
    bits::put(dut_->wbeat_data_i, s * kDataBits, kDataBits, half_to_words(txn.data[state.beat]));
    bits::put_u32(dut_->wbeat_strb_i, s * kStrbBits, kStrbBits, txn.strb[state.beat]);
    bits::put_u32(dut_->wbeat_last_i, s, 1, state.beat == 1);
  }

  void sample_beat(int s) {
    SliceState& state = state_[s];
    if (!state.beat_valid || !bits::get_u32(dut_->wbeat_ready_o, s, 1)) return;
    if (++state.beat == 2) {
      state.beat = 0;
      state.pulled.pop_front();
    }
  }

  // AR: the ID names an accepted read of its slice, the burst wraps from
  // the critical half, and no outstanding transaction holds the same ID.
  void sample_ar() {
    if (!(dut_->ar_valid_o && dut_->ar_ready_i)) return;
    const uint32_t id = dut_->ar_id_o;
    const uint64_t addr = dut_->ar_addr_o;
    h_.check(!busy_ids_.count(id), "AR reuses an outstanding ID " + std::to_string(id));
    h_.check(dut_->ar_len_o == 1 && dut_->ar_size_o == kSizeHalf && dut_->ar_burst_o == kBurstWrap,
             "AR is not a two-beat WRAP burst of 32 bytes");
    h_.check(dut_->ar_cache_o == kCacheNormal && !dut_->ar_other_o, "AR attributes are not the fixed ones");
    int s = 0, src = 0, idx = 0;
    split_id(id, s, src, idx);
    auto it = s < slices_ ? state_[s].txns.find(key_of(src, idx)) : state_[0].txns.end();
    if (s >= slices_ || it == state_[s].txns.end() || it->second.write || it->second.issued) {
      h_.error("AR ID " + std::to_string(id) + " names no read waiting at its slice");
      return;
    }
    Txn& txn = it->second;
    h_.check((addr >> 6) == txn.line && static_cast<int>((addr >> 5) & 1) == txn.crit && (addr & 31) == 0,
             "AR address is not the critical half of the line");
    txn.issued = true;
    busy_ids_.insert(id);
    max_read_wait_ = std::max(max_read_wait_, h_.cycle() - txn.offer_cycle);
    ++reads_issued_[s];
    MemRead read;
    read.id = id;
    read.line = txn.line;
    read.crit = txn.crit;
    read.ready = h_.cycle() + latency(mem.read_latency_min, mem.read_latency_max);
    resp_of_id_[id] = error_resp();
    reads_.push_back(read);
  }

  void sample_aw() {
    if (!(dut_->aw_valid_o && dut_->aw_ready_i)) return;
    ++aw_count_;
    const uint32_t id = dut_->aw_id_o;
    const uint64_t addr = dut_->aw_addr_o;
    h_.check(!busy_ids_.count(id), "AW reuses an outstanding ID " + std::to_string(id));
    h_.check(dut_->aw_len_o == 1 && dut_->aw_size_o == kSizeHalf && dut_->aw_burst_o == kBurstIncr,
             "AW is not a two-beat INCR burst of 32 bytes");
    h_.check(dut_->aw_cache_o == kCacheNormal && !dut_->aw_other_o, "AW attributes are not the fixed ones");
    int s = 0, src = 0, idx = 0;
    split_id(id, s, src, idx);
    if (s >= slices_ || state_[s].awaiting_aw.empty() || state_[s].awaiting_aw.front() != key_of(src, idx)) {
      h_.error("AW ID " + std::to_string(id) + " is not the oldest pulled write of its slice");
      return;
    }
    state_[s].awaiting_aw.pop_front();
    Txn& txn = state_[s].txns[key_of(src, idx)];
    h_.check((addr >> 6) == txn.line && (addr & 63) == 0, "AW address is not the line base");
    txn.issued = true;
    busy_ids_.insert(id);
    resp_of_id_[id] = error_resp();
    MemWrite write;
    write.id = id;
    write.line = txn.line;
    aw_wait_.push_back(write);
    match_w();
  }

  void sample_w() {
    if (dut_->w_ready_i) ++w_open_;
    if (!(dut_->w_valid_o && dut_->w_ready_i)) return;
    ++w_taken_;
    WBeat beat;
    beat.data = bits::get(dut_->w_data_o, 0, kDataBits);
    beat.strb = dut_->w_strb_o;
    beat.last = dut_->w_last_o;
    w_beats_.push_back(beat);
    match_w();
  }

  // W beats belong to the AW bursts in order. The data and strobes must be
  // the ones the slice presented for that ID.
  void match_w() {
    while (!aw_wait_.empty() && w_beats_.size() >= 2) {
      MemWrite write = aw_wait_.front();
      aw_wait_.pop_front();
      int s = 0, src = 0, idx = 0;
      split_id(write.id, s, src, idx);
      const Txn& txn = state_[s].txns[key_of(src, idx)];
      for (int half = 0; half < 2; ++half) {
        const WBeat& beat = w_beats_.front();
        h_.check(beat.last == (half == 1), "WLAST is not on the second beat");
        h_.check(beat.strb == txn.strb[half], "W strobes differ from the slice's write");
        const Words want = half_to_words(txn.data[half]);
        bool same = true;
        for (int byte = 0; byte < kHalfBytes; ++byte) {
          if ((txn.strb[half] >> byte & 1) &&
              ((beat.data[byte / 4] >> (8 * (byte % 4))) & 0xff) != ((want[byte / 4] >> (8 * (byte % 4))) & 0xff)) {
            same = false;
          }
        }
        h_.check(same, "W data differs from the slice's write");
        w_beats_.pop_front();
      }
      write.data = txn.data;
      write.strb = txn.strb;
      write.ready = h_.cycle() + latency(mem.write_latency_min, mem.write_latency_max);
      writes_.push_back(write);
    }
  }

  int pick_read() {
    std::vector<int> ready;
    for (size_t i = 0; i < reads_.size(); ++i) {
      if (reads_[i].ready <= h_.cycle()) ready.push_back(static_cast<int>(i));
    }
    if (ready.empty()) return -1;
    return ready[h_.below(ready.size())];
  }

  int pick_write() {
    std::vector<int> ready;
    for (size_t i = 0; i < writes_.size(); ++i) {
      if (writes_[i].ready <= h_.cycle()) ready.push_back(static_cast<int>(i));
    }
    if (ready.empty()) return -1;
    return ready[h_.below(ready.size())];
  }

  void drive_r(int pick) {
    dut_->r_valid_i = pick >= 0;
    if (pick < 0) return;
    const MemRead& read = reads_[pick];
    const int half = read.beats_sent == 0 ? read.crit : 1 - read.crit;
    dut_->r_id_i = read.id;
    bits::put(dut_->r_data_i, 0, kDataBits, half_to_words(memory_line(read.line)[half]));
    dut_->r_resp_i = resp_of_id_[read.id];
    dut_->r_last_i = read.beats_sent == 1;
  }

  void retire_r(int pick) {
    MemRead& read = reads_[pick];
    if (++read.beats_sent == 2) {
      busy_ids_.erase(read.id);
      reads_.erase(reads_.begin() + pick);
    }
  }

  void drive_b(int pick) {
    dut_->b_valid_i = pick >= 0;
    if (pick < 0) return;
    dut_->b_id_i = writes_[pick].id;
    dut_->b_resp_i = resp_of_id_[writes_[pick].id];
  }

  // A write that answers OKAY is applied to memory with its strobes.
  void retire_b(int pick) {
    const MemWrite& write = writes_[pick];
    if (resp_of_id_[write.id] == kRespOkay) {
      Line& line = memory_line(write.line);
      for (int half = 0; half < 2; ++half) {
        for (int byte = 0; byte < kHalfBytes; ++byte) {
          if (write.strb[half] >> byte & 1) line[half][byte] = write.data[half][byte];
        }
      }
    }
    busy_ids_.erase(write.id);
    writes_.erase(writes_.begin() + pick);
  }

  // Slice side: every return is routed by ID to the slice that owns it
  void sample_rsp(int s) {
    if (!bits::get_u32(dut_->rsp_valid_o, s, 1)) return;
    SliceState& state = state_[s];
    const bool write = bits::get_u32(dut_->rsp_write_o, s, 1);
    const int src = static_cast<int>(bits::get_u32(dut_->rsp_src_o, s, 1));
    const int idx = static_cast<int>(bits::get_u32(dut_->rsp_idx_o, s * idx_w_, idx_w_));
    const uint32_t resp = bits::get_u32(dut_->rsp_resp_o, s * 2, 2);
    const bool last = bits::get_u32(dut_->rsp_last_o, s, 1);
    const int key = key_of(src, idx);
    auto it = state.txns.find(key);
    if (it == state.txns.end() || !it->second.issued || it->second.write != write) {
      h_.error("slice " + std::to_string(s) + " got a return for no transaction of its own (src " +
               std::to_string(src) + ", idx " + std::to_string(idx) + ")");
      return;
    }
    Txn& txn = it->second;
    const uint32_t id = id_of(s, src, idx);
    h_.check(resp == resp_of_id_[id], "response code not passed back");
    if (write) {
      h_.check(last, "B return without last");
      state.last_write_b = h_.cycle();
      finish(s, key);
      return;
    }
    const int half = txn.beats_seen == 0 ? txn.crit : 1 - txn.crit;
    h_.check(last == (txn.beats_seen == 1), "R last flag on the wrong beat");
    if (resp == kRespOkay) {
      const Words data = bits::get(dut_->rsp_data_o, s * kDataBits, kDataBits);
      h_.check(data == half_to_words(memory_line(txn.line)[half]), "read data differs from memory");
    }
    if (++txn.beats_seen == 2) finish(s, key);
  }

  void finish(int s, int key) {
    SliceState& state = state_[s];
    const Txn& txn = state.txns[key];
    busy_lines_.erase(txn.line);
    ((txn.write && txn.src) ? state.free_wpt : state.free_mshr).push_back(txn.idx);
    state.txns.erase(key);
  }

  uint64_t latency(int low, int high) { return static_cast<uint64_t>(low) + h_.below(high - low + 1); }

  uint32_t error_resp() {
    if (!h_.chance(mem.error)) return kRespOkay;
    return h_.chance(0.5) ? 2u : 3u;
  }

  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  tb::Harness h_;
  std::unique_ptr<Vtb_mem_port> dut_;
  int slices_ = 0;
  int num_mshrs_ = 0;
  int num_wpt_ = 0;
  int wr_depth_ = 0;
  int idx_w_ = 0;
  int slice_w_ = 0;
  uint64_t cycles_since_reset_ = 0;
  uint64_t aw_count_ = 0;
  uint64_t w_open_ = 0;
  uint64_t w_taken_ = 0;
  uint64_t max_read_wait_ = 0;
  std::array<uint64_t, kMaxSlices> reads_issued_{};
  std::array<SliceState, kMaxSlices> state_{};
  std::set<uint64_t> busy_lines_;
  std::set<uint32_t> busy_ids_;
  std::unordered_map<uint32_t, uint32_t> resp_of_id_;
  std::unordered_map<uint64_t, Line> memory_;
  std::vector<MemRead> reads_;
  std::deque<MemWrite> aw_wait_;
  std::deque<WBeat> w_beats_;
  std::vector<MemWrite> writes_;
};

void run(Bench& bench, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) bench.step();
}

// Stops new traffic and waits for everything in flight to finish
void drain(Bench& bench, uint64_t limit) {
  for (int s = 0; s < bench.slices(); ++s) bench.slice[s] = SliceSettings{};
  uint64_t waited = 0;
  while (!bench.idle() && waited++ < limit) bench.step();
  bench.harness().check(bench.idle(), "transactions still in flight after draining");
}

// Both slices keep every read they can outstanding and the memory holds only
// four reads, so that either slice alone keeps a read waiting at the port.
void saturate_reads(Bench& bench) {
  bench.mem = MemSettings{};
  bench.mem.read_capacity = 4;
  for (int s = 0; s < bench.slices(); ++s) {
    bench.slice[s] = SliceSettings{};
    bench.slice[s].read = 1.0;
  }
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  tb::Harness& h = bench.harness();
  try {

  // RANDOM TRAFFIC
  // Reads and writes from both slices, backpressure on every channel,
  // latency spread, error responses, and a reset in mid-traffic.
  bench.set_registers(16, 8, 512);
  bench.reset();
  bench.mem.ar_ready = 0.7;
  bench.mem.aw_ready = 0.6;
  bench.mem.w_ready = 0.7;
  bench.mem.read_latency_min = 5;
  bench.mem.read_latency_max = 200;
  bench.mem.write_latency_min = 5;
  bench.mem.write_latency_max = 200;
  bench.mem.error = 0.05;
  for (int s = 0; s < bench.slices(); ++s) {
    bench.slice[s].read = 0.3;
    bench.slice[s].write = 0.3;
    bench.slice[s].beat = 0.7;
  }
  run(bench, 10000);
  bench.reset();
  run(bench, 10000);
  drain(bench, 5000);

  // WRITE STARVATION
  // One partial write under saturating reads. Reads always wait, so the write
  // goes exactly when it has waited the programmed age. It then needs one
  // cycle for the registered age flag, one for the AW register, the memory's
  // write latency, and a few cycles for the B to reach its slice. The bound
  // allows 40 cycles for these and for R beats of the same slice, which take
  // the slice's return channel ahead of a B.
  {
    constexpr uint32_t kAge = 300;
    constexpr uint64_t kWriteLatency = 160;
    constexpr uint64_t kSlack = 40;
    bench.set_registers(255, 254, kAge);
    bench.reset();
    saturate_reads(bench);
    run(bench, 1000);
    bench.slice[0].read = 0.0;
    run(bench, 1);
    while (bench.write_offer_pending(0) || !bench.has_free(0, 0)) run(bench, 1);
    bench.offer_write(0, 0, true);
    const uint64_t offered = bench.last_write_offer(0);
    bench.slice[0].read = 1.0;
    const uint64_t aw_before = bench.aw_count();
    while (bench.last_write_b(0) < offered && bench.cycle() < offered + kAge + kWriteLatency + 4 * kSlack) {
      run(bench, 1);
    }
    const uint64_t waited = bench.last_write_b(0) - offered;
    std::printf("mem_port: starved write answered after %llu cycles (age %u, memory %llu)\n",
                static_cast<unsigned long long>(waited), kAge, static_cast<unsigned long long>(kWriteLatency));
    h.check(bench.last_write_b(0) > offered, "the starved write never got its B");
    h.check(waited >= kAge + kWriteLatency, "the write went ahead of waiting reads before its age");
    h.check(waited <= kAge + kWriteLatency + kSlack, "the write exceeded its bound of age + latency + slack");
    h.check(bench.aw_count() == aw_before + 1, "unexpected writes during the starvation test");
    drain(bench, 5000);
  }

  // WATERMARKS AND DRAIN
  // Ten writes arrive under saturating reads with the age out of reach. The
  // drain starts at the high watermark of 8 and stops with exactly the low
  // watermark of 4 still waiting. drain_i then sends the rest.
  {
    constexpr uint32_t kHigh = 8;
    constexpr uint32_t kLow = 4;
    constexpr uint32_t kWrites = 10;
    bench.set_registers(kHigh, kLow, 4095);
    bench.reset();
    saturate_reads(bench);
    run(bench, 500);
    const uint64_t aw_start = bench.aw_count();
    bench.slice[0].read = 0.0;
    for (uint32_t i = 0; i < kWrites; ++i) {
      const int src = bench.has_free(0, 1) ? 1 : 0;
      while (bench.write_offer_pending(0) || !bench.has_free(0, src)) run(bench, 1);
      bench.offer_write(0, src, false);
      run(bench, 1);
      if (i + 1 < kHigh) {
        h.check(bench.aw_count() == aw_start, "a write went below the high watermark");
      }
    }
    run(bench, 400);
    h.check(bench.aw_count() - aw_start == kWrites - kLow,
            "the watermark drain sent " + std::to_string(bench.aw_count() - aw_start) + " writes, expected " +
                std::to_string(kWrites - kLow));
    bench.set_drain(true);
    run(bench, 20);
    h.check(bench.aw_count() - aw_start == kWrites, "drain_i did not send every waiting write");
    bench.set_drain(false);
    drain(bench, 5000);
  }

  // READS BESIDE A FULL WRITE QUEUE
  // Memory holds AW low, so slice 0 fills its write queue at the port and
  // keeps one more write on offer. The writes are write-backs while indices
  // last, which leaves MSHRs for reads. The reads must still be taken at once
  // and presented on AR two cycles after their offer, and four is allowed.
  {
    constexpr uint64_t kReadWait = 4;
    bench.set_registers(255, 254, 4095);
    bench.reset();
    bench.mem = MemSettings{};
    bench.mem.aw_ready = 0.0;
    bench.mem.read_capacity = 64;
    bench.mem.read_latency_min = bench.mem.read_latency_max = 20;
    bench.slice[0] = SliceSettings{};
    bench.slice[0].write = 1.0;
    bench.slice[0].partial = 0.0;
    bench.slice[0].write_backs_first = true;
    run(bench, 300);
    h.check(bench.write_offer_pending(0), "slice 0 has no write held at the port");
    bench.slice[0].write = 0.0;
    bench.slice[0].read = 1.0;
    bench.clear_stats();
    run(bench, 600);
    std::printf("mem_port: %llu reads issued beside a full write queue, longest wait %llu cycles\n",
                static_cast<unsigned long long>(bench.reads_issued(0)),
                static_cast<unsigned long long>(bench.max_read_wait()));
    h.check(bench.write_offer_pending(0), "the held write was taken while AW was refused");
    h.check(bench.reads_issued(0) >= 16, "reads of a slice with a full write queue were held back");
    h.check(bench.max_read_wait() <= kReadWait, "a read waited behind a full write queue");
    bench.mem.aw_ready = 1.0;
    drain(bench, 5000);
  }

  // WRITE RATE
  // Both slices keep writes on offer against a 160-cycle memory, so the port
  // must have enough writes outstanding to cover the memory's round trip. It
  // must send a W beat in at least 85% of the cycles in which w_ready is high,
  // with W ready every cycle, at random half the time, and in bursts of 512.
  // The layout build holds 8 writes per slice, which cover a round trip of
  // about 30 cycles, so its memory answers writes after 16.
  {
    const int write_latency = bench.wr_depth() >= 48 ? 160 : 16;
    struct WPattern {
      const char* name;
      double ready;
      int period;
      int low;
    };
    const WPattern patterns[] = {
        {"W every cycle", 1.0, 0, 0},
        {"W at random half the cycles", 0.5, 0, 0},
        {"W off 512 of 1024", 1.0, 1024, 512},
    };
    for (const WPattern& pattern : patterns) {
      bench.set_registers(16, 8, 512);
      bench.reset();
      bench.mem = MemSettings{};
      bench.mem.w_ready = pattern.ready;
      bench.mem.w_period = pattern.period;
      bench.mem.w_low = pattern.low;
      bench.mem.write_latency_min = bench.mem.write_latency_max = write_latency;
      for (int s = 0; s < bench.slices(); ++s) {
        bench.slice[s] = SliceSettings{};
        bench.slice[s].write = 1.0;
      }
      run(bench, 2048);
      bench.clear_stats();
      run(bench, 8192);
      const double share = bench.w_open() ? static_cast<double>(bench.w_taken()) / bench.w_open() : 0.0;
      std::printf("mem_port: %s, W beats in %.1f%% of %llu ready cycles\n", pattern.name, 100.0 * share,
                  static_cast<unsigned long long>(bench.w_open()));
      h.check(share >= 0.85, std::string("W busy below 85% of ready cycles with ") + pattern.name);
      drain(bench, 5000);
    }
  }

  // TRAFFIC IN THE FIRST CYCLE AFTER RESET
  {
    bench.set_registers(16, 8, 512);
    bench.reset();
    bench.mem = MemSettings{};
    bench.mem.read_latency_min = 10;
    bench.mem.read_latency_max = 40;
    bench.mem.write_latency_min = 10;
    bench.mem.write_latency_max = 40;
    for (int s = 0; s < bench.slices(); ++s) {
      bench.slice[s] = SliceSettings{};
      bench.slice[s].read = 0.5;
      bench.slice[s].write = 0.5;
    }
    run(bench, 3000);
    drain(bench, 5000);
  }
  } catch (const Stop&) {
    h.error("run stopped early");
  }
  return h.finish();
}
