// Smoke test of one full-size slice: a memory model behind the memory interface,
// random and directed line traffic, and an expected-memory check of every read.
#include "Vmxl_slice.h"
#include "verilated.h"
#include "mxl_ram_dpi.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <type_traits>
#include <array>
#include <memory>
#include <vector>

namespace {

constexpr int kLineBytes = 64;
constexpr int kHalfBytes = 32;
constexpr int kPorts = 4;
constexpr int kCredits = 8;
constexpr int kWdataPortLines = 8;  // at most the build's XbarWdataDepth
constexpr int kSliceBits = 3;
constexpr int kSetBits = 10;

using Line = std::array<uint8_t, kLineBytes>;

// BIT FIELDS OF PACKED PORTS
template <typename W>
void clear(W& w) {
  if constexpr (std::is_integral_v<W>) {
    w = 0;
  } else {
    for (size_t i = 0; i < sizeof(w) / sizeof(w[0]); i++) w[i] = 0;
  }
}

template <typename W>
void put(W& w, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<W>) {
    for (int i = 0; i < width; i++) {
      W mask = static_cast<W>(1) << (lsb + i);
      w = ((value >> i) & 1) ? (w | mask) : (w & ~mask);
    }
  } else {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) {
        w[bit / 32] |= mask;
      } else {
        w[bit / 32] &= ~mask;
      }
    }
  }
}

template <typename W>
uint64_t get(const W& w, int lsb, int width) {
  uint64_t value = 0;
  if constexpr (std::is_integral_v<W>) {
    for (int i = 0; i < width; i++) value |= static_cast<uint64_t>((w >> (lsb + i)) & 1) << i;
  } else {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1) << i;
    }
  }
  return value;
}

template <typename W>
void put_bytes(W& w, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) put(w, lsb + 8 * i, 8, bytes[i]);
}

template <typename W>
void get_bytes(const W& w, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(get(w, lsb + 8 * i, 8));
}

// Field positions, least significant bit first, of the package structs.
namespace req_f { constexpr int axi_id = 0, excl = 4, alloc = 5, part = 6, mask = 10, crit = 74,
  rsp_tag = 75, port = 81, line = 83, op = 117; }
namespace wd_f { constexpr int data = 0, strb = 256, last = 288, half = 289, port = 290; }
namespace rsp_f { constexpr int data = 0, resp = 256, last = 258, half = 259, rsp_tag = 260,
  kind = 266, port = 267; }
namespace mreq_f { constexpr int idx = 0, src = 6, crit = 7, line = 8, write = 42; }
namespace wb_f { constexpr int last = 0, strb = 1, data = 33; }
namespace mrsp_f { constexpr int data = 0, last = 256, resp = 257, idx = 259, src = 265, write = 266; }
namespace cfg_f { constexpr int part = 84, part_width = 33, mshr_threshold = 69, way_disable = 612,
  hash_plain = 628; }

enum Op { kRead = 0, kWrite = 1, kPrefetch = 2 };

struct Request {
  Op op;
  uint64_t line;
  int port;
  int tag;
  int crit;
  uint64_t mask;
  int part;
  bool alloc;
  Line data;  // write data, or expected read data
  std::array<bool, kLineBytes> strb;
};

struct Flit {
  int port;
  int half;
  bool last;
  uint32_t strb;
  uint8_t data[kHalfBytes];
};

struct Pending {
  Request req;
  int beats_seen = 0;
  int beats_needed = 0;
  uint64_t sent_cycle = 0;
};

struct MemEvent {
  uint64_t when;
  bool write;
  int src;
  int idx;
  int resp;
  bool last;
  Line data;
  int half;
};

struct MemWrite {
  uint64_t line;
  int src;
  int idx;
  int beats = 0;
  bool pulled = false;
  uint64_t pull_at = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_.reset(new VerilatedContext);
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed));
    dut_.reset(new Vmxl_slice(ctx_.get()));
  }

#if VM_TRACE
  std::unique_ptr<VerilatedFstC> trace_;
  void open_trace(const char* path) {
    ctx_->traceEverOn(true);
    trace_.reset(new VerilatedFstC);
    dut_->trace(trace_.get(), 99);
    trace_->open(path);
  }
#endif

  int errors = 0;
  uint64_t cycle = 0;
  int mem_latency_min = 4;
  int mem_latency_max = 40;
  int ready_percent = 80;

  // Flips one bit of a data-store word; the slice addresses a half by {way, set}.
  void flip(int half, int way, int set, unsigned bit) {
    char name[64];
    std::snprintf(name, sizeof name, "u_data.g_half[%d].u_ram.g_array.u_array", half);
    const mxl::RamInstance& ram = mxl::ram_find(name);
    mxl::ram_flip(ram, static_cast<unsigned>((way << kSetBits) | set), bit);
  }

  uint64_t err_kind_count[16] = {};

  void fail(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  Line mem_line(uint64_t line) {
    auto it = memory_.find(line);
    if (it != memory_.end()) return it->second;
    Line l;
    for (int i = 0; i < kLineBytes; i++) l[i] = static_cast<uint8_t>((line * 131 + i * 7) ^ (line >> 5));
    return l;
  }

  Line golden_line(uint64_t line) {
    auto it = golden_.find(line);
    if (it != golden_.end()) return it->second;
    return mem_line(line);
  }

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    set_cfg();
    dut_->req_valid_i = 0;
    dut_->wdata_valid_i = 0;
    dut_->rsp_credit_i = 0;
    dut_->excl_verdict_valid_i = 0;
    dut_->mem_rd_req_ready_i = 0;
    dut_->mem_wr_req_ready_i = 0;
    dut_->mem_wpull_i = 0;
    dut_->mem_wbeat_ready_i = 0;
    dut_->mem_rsp_valid_i = 0;
    dut_->maint_valid_i = 0;
    for (int i = 0; i < 4; i++) {
      dut_->clk_i = !dut_->clk_i;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
    int wait = 0;
    while (!dut_->init_done_o) {
      if (dut_->req_ready_o || dut_->wdata_ready_o) fail("ready during initialization");
      step();
      if (++wait > 5000) {
        fail("init_done never rose");
        return;
      }
    }
  }

  void set_cfg(int threshold = 44, uint32_t way_mask = 0xffff, int insert = 1) {
    auto& c = dut_->cfg_i;
    clear(c);
    put(c, cfg_f::hash_plain, 1, 1);
    put(c, cfg_f::mshr_threshold, 6, threshold);
    for (int p = 0; p < 16; p++) {
      int lsb = cfg_f::part + cfg_f::part_width * p;
      put(c, lsb + 0, 2, insert);
      put(c, lsb + 2, 15, 16384);
      put(c, lsb + 17, 16, way_mask);
    }
  }

  static uint64_t make_line(uint64_t tag, uint64_t set) {
    return (tag << (kSetBits + kSliceBits)) | (set << kSliceBits);
  }

  // TRAFFIC
  void queue_read(uint64_t line, int port, uint64_t mask, int crit, bool alloc = true,
                  Op op = kRead) {
    Request r{};
    r.op = op;
    r.line = line;
    r.port = port;
    r.crit = crit;
    r.mask = mask;
    r.alloc = alloc;
    r.part = port;
    req_queue_.push_back(r);
  }

  void queue_write(uint64_t line, int port, const std::array<bool, kLineBytes>& strb,
                   const Line& data, bool alloc = true) {
    Request r{};
    r.op = kWrite;
    r.line = line;
    r.port = port;
    r.alloc = alloc;
    r.part = port;
    r.strb = strb;
    r.data = data;
    r.mask = 0;
    for (int i = 0; i < kLineBytes; i++)
      if (strb[i]) r.mask |= 1ull << i;
    r.crit = (r.mask & 0xffffffffull) ? 0 : 1;
    bool any[2] = {(r.mask & 0xffffffffull) != 0, (r.mask >> 32) != 0};
    int last_half = any[1] ? 1 : 0;
    for (int h = 0; h < 2; h++) {
      if (!any[h]) continue;
      Flit f{};
      f.port = port;
      f.half = h;
      f.last = (h == last_half);
      for (int b = 0; b < kHalfBytes; b++) {
        f.strb |= (strb[h * kHalfBytes + b] ? 1u : 0u) << b;
        f.data[b] = data[h * kHalfBytes + b];
      }
      flit_queue_.push_back(f);
    }
    r.tag = static_cast<int>(flit_queue_.size());  // flits queued so far, reused below
    req_queue_.push_back(r);
    req_flits_needed_.push_back(flits_pushed_ + (any[0] ? 1 : 0) + (any[1] ? 1 : 0));
    flits_pushed_ += (any[0] ? 1 : 0) + (any[1] ? 1 : 0);
  }

  bool idle() const {
    return req_queue_.empty() && flit_queue_.empty() && reads_.empty() && writes_.empty() &&
           mem_events_.empty() && mem_writes_.empty();
  }

  void run_until_idle(int limit) {
    int n = 0;
    while (!idle()) {
      step();
      if (++n > limit) {
        std::printf("timeout: %zu requests, %zu flits, %zu reads, %zu writes, %zu mem events, %zu mem writes\n",
                    req_queue_.size(), flit_queue_.size(), reads_.size(), writes_.size(),
                    mem_events_.size(), mem_writes_.size());
        fail("traffic did not drain");
        return;
      }
    }
    for (int i = 0; i < 20; i++) step();
  }

  // One clock cycle: drive, settle, sample handshakes, clock edge.
  void step() {
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    sample();
    dut_->clk_i = 1;
    dut_->eval();
#if VM_TRACE
    if (trace_) trace_->dump(ctx_->time());
#endif
    ctx_->timeInc(1);
    cycle++;
    dut_->clk_i = 0;
    dut_->eval();
  }

  uint64_t first_beat_latency = 0;
  bool measure_next_read = false;
  uint64_t read_hits_seen = 0;
  uint64_t evictions = 0;
  uint64_t misses = 0;
  uint64_t hits = 0;
  uint64_t err_records = 0;
  int inject_fill_error_every = 0;
  bool verbose = false;
  uint64_t fills = 0;

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmxl_slice> dut_;
  std::mt19937 rng_;
  std::map<uint64_t, Line> memory_;
  std::map<uint64_t, Line> golden_;
  std::deque<Request> req_queue_;
  std::deque<uint64_t> req_flits_needed_;
  std::deque<Flit> flit_queue_;
  uint64_t flits_pushed_ = 0;
  uint64_t flits_sent_ = 0;
  std::map<int, Pending> reads_;   // by port * 64 + tag
  std::map<int, Pending> writes_;  // by port * 64 + tag
  int next_tag_[kPorts] = {0, 0, 0, 0};
  std::deque<MemEvent> mem_events_;
  std::deque<MemWrite> mem_writes_;
  std::deque<std::pair<uint64_t, int>> credit_returns_;
  bool req_driven_ = false;
  bool flit_driven_ = false;
  bool rsp_driven_ = false;
  int credits_[kPorts] = {kCredits, kCredits, kCredits, kCredits};
  int lines_waiting_[kPorts] = {0, 0, 0, 0};
  bool line_open_[kPorts] = {false, false, false, false};
  std::map<int, std::pair<uint64_t, int>> read_lines_;  // mem read idx -> (line, crit)
  std::map<int, Line> fill_poison_;

  bool pick(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  int free_tag(int port, bool write) {
    auto& table = write ? writes_ : reads_;
    for (int n = 0; n < 64; n++) {
      int t = (next_tag_[port] + n) % 64;
      if (!table.count(port * 64 + t)) {
        next_tag_[port] = (t + 1) % 64;
        return t;
      }
    }
    return -1;
  }

  void drive() {
    // Request
    req_driven_ = false;
    dut_->req_valid_i = 0;
    if (!req_queue_.empty() && !holding_req_) {
      Request& r = req_queue_.front();
      bool data_ok = r.op != kWrite || flits_sent_ + 2 >= req_flits_needed_.front() ||
                     flit_queue_.empty();
      int tag = -1;
      if (r.op == kPrefetch) tag = 0;
      else tag = free_tag(r.port, r.op == kWrite);
      if (data_ok && tag >= 0 && pick(85)) {
        if (r.op != kPrefetch) r.tag = tag;
        held_ = r;
        holding_req_ = true;
      }
    }
    if (holding_req_) {
      auto& w = dut_->req_i;
      clear(w);
      put(w, req_f::op, 2, held_.op);
      put(w, req_f::line, 34, held_.line);
      put(w, req_f::port, 2, held_.port);
      put(w, req_f::rsp_tag, 6, held_.tag);
      put(w, req_f::crit, 1, held_.crit);
      put(w, req_f::mask, 32, held_.mask & 0xffffffffull);
      put(w, req_f::mask + 32, 32, held_.mask >> 32);
      put(w, req_f::part, 4, held_.part);
      put(w, req_f::alloc, 1, held_.alloc);
      dut_->req_valid_i = 1;
      req_driven_ = true;
    }

    // Write data
    dut_->wdata_valid_i = 0;
    flit_driven_ = false;
    // Like the crossbar, start no new line of a port that already has
    // kWdataPortLines lines waiting for their requests.
    bool flit_ok = !flit_queue_.empty() &&
                   (line_open_[flit_queue_.front().port] ||
                    lines_waiting_[flit_queue_.front().port] < kWdataPortLines);
    if (flit_ok && pick(75)) {
      const Flit& f = flit_queue_.front();
      auto& w = dut_->wdata_i;
      clear(w);
      put(w, wd_f::port, 2, f.port);
      put(w, wd_f::half, 1, f.half);
      put(w, wd_f::last, 1, f.last);
      put(w, wd_f::strb, 32, f.strb);
      put_bytes(w, wd_f::data, f.data, kHalfBytes);
      dut_->wdata_valid_i = 1;
      flit_driven_ = true;
    }

    // Credits
    dut_->rsp_credit_i = 0;
    while (!credit_returns_.empty() && credit_returns_.front().first <= cycle) {
      int port = credit_returns_.front().second;
      if (dut_->rsp_credit_i & (1u << port)) break;
      dut_->rsp_credit_i |= 1u << port;
      credits_[port]++;
      credit_returns_.pop_front();
    }

    // Memory
    dut_->mem_rd_req_ready_i = pick(ready_percent);
    dut_->mem_wr_req_ready_i = pick(ready_percent);
    dut_->mem_wbeat_ready_i = pick(ready_percent);
    dut_->mem_wpull_i = 0;
    for (auto& mw : mem_writes_) {
      if (!mw.pulled) {
        if (mw.pull_at <= cycle) {
          mw.pulled = true;
          dut_->mem_wpull_i = 1;
        }
        break;
      }
    }
    dut_->mem_rsp_valid_i = 0;
    rsp_driven_ = false;
    for (size_t i = 0; i < mem_events_.size(); i++) {
      MemEvent& e = mem_events_[i];
      if (e.when > cycle) continue;
      // R beats of one burst stay in order; they were queued in order.
      auto& w = dut_->mem_rsp_i;
      clear(w);
      put(w, mrsp_f::write, 1, e.write);
      put(w, mrsp_f::src, 1, e.src);
      put(w, mrsp_f::idx, 6, e.idx);
      put(w, mrsp_f::resp, 2, e.resp);
      put(w, mrsp_f::last, 1, e.last);
      if (!e.write) put_bytes(w, mrsp_f::data, e.data.data() + e.half * kHalfBytes, kHalfBytes);
      dut_->mem_rsp_valid_i = 1;
      mem_events_.erase(mem_events_.begin() + static_cast<long>(i));
      break;
    }
  }

  bool holding_req_ = false;
  Request held_{};

  void sample() {
    // Request handshake
    if (req_driven_ && dut_->req_ready_o) {
      Request r = held_;
      if (verbose) std::printf("%llu req op %d line %llx port %d tag %d mask %016llx\n", (unsigned long long)cycle, r.op, (unsigned long long)r.line, r.port, r.tag, (unsigned long long)r.mask);
      holding_req_ = false;
      req_queue_.pop_front();
      if (r.op == kWrite) {
        req_flits_needed_.pop_front();
        lines_waiting_[r.port]--;
      }
      if (r.op == kWrite) {
        Line g = golden_line(r.line);
        for (int i = 0; i < kLineBytes; i++)
          if (r.strb[i]) g[i] = r.data[i];
        golden_[r.line] = g;
        Pending p;
        p.req = r;
        p.sent_cycle = cycle;
        writes_[r.port * 64 + r.tag] = p;
      } else if (r.op == kRead) {
        r.data = golden_line(r.line);
        Pending p;
        p.req = r;
        p.sent_cycle = cycle;
        p.beats_needed = ((r.mask & 0xffffffffull) ? 1 : 0) + ((r.mask >> 32) ? 1 : 0);
        reads_[r.port * 64 + r.tag] = p;
      }
    }

    // Flit handshake
    if (flit_driven_ && dut_->wdata_ready_o) {
      const Flit& f = flit_queue_.front();
      line_open_[f.port] = !f.last;
      if (f.last) lines_waiting_[f.port]++;
      flit_queue_.pop_front();
      flits_sent_++;
    }

    // Responses
    if (dut_->rsp_valid_o) {
      const auto& w = dut_->rsp_o;
      int port = static_cast<int>(get(w, rsp_f::port, 2));
      int tag = static_cast<int>(get(w, rsp_f::rsp_tag, 6));
      int kind = static_cast<int>(get(w, rsp_f::kind, 1));
      int half = static_cast<int>(get(w, rsp_f::half, 1));
      int last = static_cast<int>(get(w, rsp_f::last, 1));
      int resp = static_cast<int>(get(w, rsp_f::resp, 2));
      if (verbose) std::printf("%llu rsp port %d tag %d kind %d half %d last %d resp %d\n", (unsigned long long)cycle, port, tag, kind, half, last, resp);
      if (--credits_[port] < 0) fail("response without a credit");
      credit_returns_.push_back({cycle + 1 + rng_() % 3, port});
      if (kind == 1) {
        auto it = writes_.find(port * 64 + tag);
        if (it == writes_.end()) {
          fail("write acknowledgement for no write");
        } else {
          if (!last) fail("write acknowledgement without last");
          if (resp != 0) fail("write acknowledgement not OKAY");
          writes_.erase(it);
        }
      } else {
        auto it = reads_.find(port * 64 + tag);
        if (it == reads_.end()) {
          fail("read beat for no read");
        } else {
          Pending& p = it->second;
          uint8_t bytes[kHalfBytes];
          get_bytes(w, rsp_f::data, bytes, kHalfBytes);
          bool expect_first = p.beats_seen == 0;
          int want_half = expect_first ? (p.beats_needed == 2 ? p.req.crit : ((p.req.mask & 0xffffffffull) ? 0 : 1))
                                       : !p.req.crit;
          if (half != want_half) fail("read beat out of half order");
          if (resp != 0 && resp != 2) fail("read beat with unexpected response");
          if (resp == 0) {
            for (int b = 0; b < kHalfBytes; b++) {
              int byte = half * kHalfBytes + b;
              if ((p.req.mask >> byte) & 1) {
                if (bytes[b] != p.req.data[byte]) {
                  char msg[160];
                  std::snprintf(msg, sizeof msg, "read data mismatch line %llx byte %d got %02x want %02x",
                                (unsigned long long)p.req.line, byte, bytes[b], p.req.data[byte]);
                  fail(msg);
                  break;
                }
              }
            }
          }
          if (measure_next_read && p.beats_seen == 0) {
            first_beat_latency = cycle - p.sent_cycle + 1;
            measure_next_read = false;
          }
          p.beats_seen++;
          bool should_last = p.beats_seen == p.beats_needed;
          if (last != should_last) fail("read beat last flag wrong");
          if (should_last) reads_.erase(it);
        }
      }
    }

    // Memory requests, reads and writes on channels of their own
    for (int channel = 0; channel < 2; channel++) {
      const bool taken = channel ? dut_->mem_wr_req_valid_o && dut_->mem_wr_req_ready_i
                                 : dut_->mem_rd_req_valid_o && dut_->mem_rd_req_ready_i;
      if (!taken) continue;
      const auto& w = channel ? dut_->mem_wr_req_o : dut_->mem_rd_req_o;
      bool write = get(w, mreq_f::write, 1);
      if (write != (channel == 1)) fail("memory request on the other kind's channel");
      uint64_t line = get(w, mreq_f::line, 34);
      int crit = static_cast<int>(get(w, mreq_f::crit, 1));
      int src = static_cast<int>(get(w, mreq_f::src, 1));
      int idx = static_cast<int>(get(w, mreq_f::idx, 6));
      if (verbose) std::printf("%llu mem %s line %llx src %d idx %d\n", (unsigned long long)cycle, write ? "write" : "read", (unsigned long long)line, src, idx);
      for (auto& mw : mem_writes_)
        if (mw.line == line) fail("second memory transaction on a line");
      for (auto& e : read_lines_)
        if (e.second.first == line) fail("memory request while a read of the line is open");
      if (write) {
        MemWrite mw;
        mw.line = line;
        mw.src = src;
        mw.idx = idx;
        mw.pull_at = cycle + 1 + rng_() % 6;
        mem_writes_.push_back(mw);
      } else {
        fills++;
        uint64_t when = cycle + mem_latency_min + rng_() % (mem_latency_max - mem_latency_min + 1);
        Line data = mem_line(line);
        int resp = (inject_fill_error_every && fills % inject_fill_error_every == 0) ? 2 : 0;
        for (int beat = 0; beat < 2; beat++) {
          MemEvent e{};
          e.when = when + beat;
          e.write = false;
          e.src = src;
          e.idx = idx;
          e.resp = resp;
          e.last = beat == 1;
          e.data = data;
          e.half = beat == 0 ? crit : !crit;
          mem_events_.push_back(e);
        }
        read_lines_[idx] = {line, crit};
      }
    }
    // R beats retire their open-read record when the last goes out.
    if (dut_->mem_rsp_valid_i) {
      int write = static_cast<int>(get(dut_->mem_rsp_i, mrsp_f::write, 1));
      int last = static_cast<int>(get(dut_->mem_rsp_i, mrsp_f::last, 1));
      int idx = static_cast<int>(get(dut_->mem_rsp_i, mrsp_f::idx, 6));
      if (!write && last) read_lines_.erase(idx);
    }

    // Write beats
    if (dut_->mem_wbeat_valid_o && dut_->mem_wbeat_ready_i) {
      MemWrite* target = nullptr;
      for (auto& mw : mem_writes_)
        if (mw.pulled && mw.beats < 2) {
          target = &mw;
          break;
        }
      if (!target) {
        fail("write beat before its pull");
      } else {
        const auto& w = dut_->mem_wbeat_o;
        int last = static_cast<int>(get(w, wb_f::last, 1));
        uint32_t strb = static_cast<uint32_t>(get(w, wb_f::strb, 32));
        uint8_t bytes[kHalfBytes];
        get_bytes(w, wb_f::data, bytes, kHalfBytes);
        int half = target->beats;
        if (last != (half == 1)) fail("write beat last flag wrong");
        Line l = mem_line(target->line);
        for (int b = 0; b < kHalfBytes; b++)
          if ((strb >> b) & 1) l[half * kHalfBytes + b] = bytes[b];
        memory_[target->line] = l;
        target->beats++;
        if (target->beats == 2) {
          MemEvent e{};
          e.when = cycle + mem_latency_min + rng_() % (mem_latency_max - mem_latency_min + 1);
          e.write = true;
          e.src = target->src;
          e.idx = target->idx;
          e.resp = 0;
          e.last = true;
          mem_events_.push_back(e);
        }
      }
    }
    // B retires its write record.
    if (dut_->mem_rsp_valid_i && get(dut_->mem_rsp_i, mrsp_f::write, 1)) {
      int src = static_cast<int>(get(dut_->mem_rsp_i, mrsp_f::src, 1));
      int idx = static_cast<int>(get(dut_->mem_rsp_i, mrsp_f::idx, 6));
      for (auto it = mem_writes_.begin(); it != mem_writes_.end(); ++it) {
        if (it->src == src && it->idx == idx && it->beats == 2) {
          mem_writes_.erase(it);
          break;
        }
      }
    }

    // Events and errors
    uint32_t ev = dut_->event_o;
    if (ev & (1u << 12)) hits++;
    if (ev & (1u << 11)) misses++;
    if (ev & (1u << 5)) evictions++;
    if (dut_->err_valid_o) {
      err_records++;
      err_kind_count[get(dut_->err_o, 61, 4) & 15]++;
    }
    if (dut_->maint_done_o || dut_->maint_drain_o) fail("maintenance port active");
  }

 public:
  std::mt19937& rng() { return rng_; }
  void flush_golden_reads(const std::vector<uint64_t>& lines) {
    for (uint64_t line : lines) queue_read(line, static_cast<int>(line % kPorts), ~0ull, 0);
  }
};

std::array<bool, kLineBytes> strobes(uint64_t mask) {
  std::array<bool, kLineBytes> s{};
  for (int i = 0; i < kLineBytes; i++) s[i] = (mask >> i) & 1;
  return s;
}

Line random_line(std::mt19937& rng) {
  Line l;
  for (auto& b : l) b = static_cast<uint8_t>(rng());
  return l;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  bool verbose = false;
  int fill_errors = 0;
  int random_ops = 4000;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = static_cast<uint32_t>(std::atoi(argv[i] + 6));
    if (!std::strncmp(argv[i], "+ops=", 5)) random_ops = std::atoi(argv[i] + 5);
    if (!std::strcmp(argv[i], "+verbose")) verbose = true;
    if (!std::strncmp(argv[i], "+fill_errors=", 13)) fill_errors = std::atoi(argv[i] + 13);
  }
  Bench tb(seed);
  auto& rng = tb.rng();
#if VM_TRACE
  tb.open_trace("slice_smoke.fst");
#endif
  tb.reset();
  tb.verbose = verbose;

  // IDLE READ HIT LATENCY
  uint64_t hot = Bench::make_line(5, 17);
  tb.queue_write(hot, 0, strobes(~0ull), random_line(rng));
  tb.run_until_idle(2000);
  tb.measure_next_read = true;
  tb.queue_read(hot, 1, ~0ull, 1);
  tb.run_until_idle(2000);
  std::printf("idle read hit: first beat %llu cycles after the request cycle, counted inclusive\n",
              (unsigned long long)tb.first_beat_latency);
  // The input queue's arrival register counts here, the crossbar's output
  // register that it replaced does not
  if (tb.first_beat_latency != 10) tb.fail("idle read hit latency is not 10 cycles");

  // DIRECTED CASES
  // Read miss then hit; partial write hit; partial and full write misses;
  // write merged into a pending fill; read of a dirty victim in the WBB.
  uint64_t a = Bench::make_line(1, 3);
  tb.queue_read(a, 0, ~0ull, 1);
  tb.queue_read(a, 1, 0xffffffff00000000ull, 1);
  tb.queue_write(a, 2, strobes(0x0000000f000000f0ull), random_line(rng));
  tb.queue_read(a, 3, ~0ull, 0);
  uint64_t b = Bench::make_line(2, 3);
  tb.queue_write(b, 0, strobes(0x00ff00ff00ff00ffull), random_line(rng));
  tb.queue_write(b, 1, strobes(~0ull), random_line(rng));
  tb.queue_read(b, 2, ~0ull, 0);
  uint64_t c = Bench::make_line(3, 3);
  tb.queue_read(c, 0, ~0ull, 0);
  tb.queue_write(c, 1, strobes(0xff00000000000000ull), random_line(rng));
  tb.queue_read(c, 2, ~0ull, 1);
  uint64_t d = Bench::make_line(4, 3);
  tb.queue_write(d, 3, strobes(0x1ull), random_line(rng), false);
  tb.queue_read(d, 3, ~0ull, 0);
  tb.run_until_idle(20000);

  // Fill one set past its ways with dirty lines, then read the early ones back.
  std::vector<uint64_t> set_lines;
  for (int t = 10; t < 40; t++) {
    uint64_t line = Bench::make_line(t, 9);
    set_lines.push_back(line);
    tb.queue_write(line, t % 4, strobes(~0ull), random_line(rng));
  }
  for (uint64_t line : set_lines) tb.queue_read(line, static_cast<int>(line % 4), ~0ull, 0);
  tb.run_until_idle(40000);

  // ECC
  // A dirty line with one flipped bit reads back corrected. A clean line with
  // two flipped bits in its critical half is refetched, so the read still
  // returns the memory's data with OKAY.
  uint64_t dirty = Bench::make_line(50, 700);
  tb.queue_write(dirty, 0, strobes(~0ull), random_line(rng));
  tb.run_until_idle(4000);
  tb.flip(1, 0, 700, 17);
  tb.queue_read(dirty, 1, ~0ull, 1);
  tb.run_until_idle(4000);
  uint64_t clean = Bench::make_line(51, 701);
  tb.queue_read(clean, 2, ~0ull, 0);
  tb.run_until_idle(4000);
  tb.flip(0, 0, 701, 3);
  tb.flip(0, 0, 701, 200);
  tb.queue_read(clean, 3, ~0ull, 0);
  tb.run_until_idle(4000);
  std::printf("ecc records: corrected %llu, clean uncorrectable %llu\n",
              (unsigned long long)tb.err_kind_count[0], (unsigned long long)tb.err_kind_count[1]);
  if (tb.err_kind_count[0] != 1 || tb.err_kind_count[1] != 1) tb.fail("ECC errors not logged");
  uint64_t ecc_records = tb.err_records;
  tb.inject_fill_error_every = fill_errors;

  // RANDOM TRAFFIC
  // Lines crowd into a few sets so that victims, the WBB and the
  // write-pending table are busy.
  std::vector<uint64_t> pool;
  for (int s = 0; s < 6; s++)
    for (int t = 0; t < 24; t++) pool.push_back(Bench::make_line(100 + t, 200 + s * 37));
  for (int n = 0; n < random_ops; n++) {
    uint64_t line = pool[rng() % pool.size()];
    int port = static_cast<int>(rng() % 4);
    int kind = static_cast<int>(rng() % 10);
    if (kind < 5) {
      uint64_t mask = (rng() % 3 == 0) ? (rng() % 2 ? 0xffffffffull : 0xffffffff00000000ull) : ~0ull;
      tb.queue_read(line, port, mask, static_cast<int>(rng() % 2), rng() % 8 != 0);
    } else if (kind < 6) {
      tb.queue_read(line, port, ~0ull, 0, true, kPrefetch);
    } else {
      uint64_t mask = 0;
      switch (rng() % 4) {
        case 0: mask = ~0ull; break;
        case 1: mask = 0xffffffffull << (32 * (rng() % 2)); break;
        default: mask = (static_cast<uint64_t>(rng()) << 32) | rng(); break;
      }
      if (mask == 0) mask = 1;
      tb.queue_write(line, port, strobes(mask), random_line(rng), rng() % 6 != 0);
    }
  }
  tb.run_until_idle(400000);

  // Read everything back.
  tb.flush_golden_reads(pool);
  tb.run_until_idle(100000);

  std::printf("cycles %llu hits %llu misses %llu evictions %llu fills %llu error records %llu\n",
              (unsigned long long)tb.cycle, (unsigned long long)tb.hits,
              (unsigned long long)tb.misses, (unsigned long long)tb.evictions,
              (unsigned long long)tb.fills, (unsigned long long)tb.err_records);
  if (tb.evictions == 0) tb.fail("no eviction was exercised");
  if (!fill_errors && tb.err_records != ecc_records) tb.fail("error records without injected errors");
  if (fill_errors && tb.err_kind_count[6] == 0) tb.fail("fill errors not logged");
  if (tb.errors) {
    std::printf("FAIL: %d errors\n", tb.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
