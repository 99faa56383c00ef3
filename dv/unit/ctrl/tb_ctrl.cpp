#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vtb_ctrl.h"
#include "Vtb_ctrl___024root.h"
#include "ctrl_model.h"
#include "tb_util.h"

namespace {

using ctrl::Broadcast;
using ctrl::CounterModel;
using ctrl::ErrorReport;
using ctrl::MaintRequest;
using ctrl::RegModel;
using Reports = std::vector<std::pair<unsigned, ErrorReport>>;

constexpr unsigned kCfgDelay = 4;   // cycles from the completing edge until the broadcast must follow
constexpr unsigned kIrqDelay = 2;   // cycles from a register change until irq_o must follow
constexpr uint64_t kSettle = 8;     // quiet cycles after a report or init_done_i change before a read
constexpr unsigned kMaxWaits = 2;   // APB wait states
constexpr unsigned kStuckAccess = 64;
constexpr uint64_t kMaintSettle = 4;  // quiet cycles after an engine or request change before a sensitive access

// Event fields, from the least significant bit
constexpr unsigned kEvPfHit = 0;
constexpr unsigned kEvEvictPart = 1;
constexpr unsigned kEvEvict = 5;
constexpr unsigned kEvPart = 6;
constexpr unsigned kEvPrefetch = 10;
constexpr unsigned kEvMiss = 11;
constexpr unsigned kEvHit = 12;
constexpr unsigned kEventWidth = 13;

enum class Events { kOff, kRandom, kFlood };

// WIDE PORT ACCESS
uint64_t mask64(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
uint64_t get_bits(const T& value, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(value) >> lsb) & mask64(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, unsigned lsb, unsigned width) {
  uint64_t result = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    result |= static_cast<uint64_t>((value[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return result;
}

template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
void set_bits(T& value, unsigned lsb, unsigned width, uint64_t field) {
  const uint64_t mask = mask64(width) << lsb;
  value = static_cast<T>((static_cast<uint64_t>(value) & ~mask) | ((field << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& value, unsigned lsb, unsigned width, uint64_t field) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    const uint32_t one = 1u << (bit % 32);
    if ((field >> i) & 1u) {
      value[bit / 32] |= one;
    } else {
      value[bit / 32] &= ~one;
    }
  }
}

struct ApbResult {
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  unsigned waits = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : h_(argc, argv, "ctrl", 1500000), dut_(new Vtb_ctrl(h_.context())), model_(read_build()) {
    event_width_ = dut_->event_width_o;
  }

  tb::Harness& harness() { return h_; }
  RegModel& model() { return model_; }
  const ctrl::Build& build() const { return model_.build(); }

  // CLOCK
  // One rising edge. Inputs for the cycle are set before the call.
  void cycle() {
    if (stopped_) return;

    if (reset_cycles_ > 0) {
      dut_->rst_ni = 0;
      --reset_cycles_;
    } else {
      dut_->rst_ni = 1;
    }
    const bool in_reset = !dut_->rst_ni;

    Reports reports;
    if (in_reset) {
      error_queue_.clear();
    } else if (!error_queue_.empty() && h_.cycle() >= hold_errors_until_) {
      reports = std::move(error_queue_.front());
      error_queue_.pop_front();
    }
    drive_errors(reports);
    const CounterModel::Incs incs = drive_events();
    const bool engine_finish = drive_engine(in_reset);
    const bool handshake = dut_->maint_req_valid_o && dut_->maint_req_ready_i;
    const bool engine_wb_error = dut_->maint_wb_error_i;
    dut_->clk_i = 0;
    dut_->eval();

    // APB, seen before the edge
    const bool access = dut_->psel_i && dut_->penable_i;
    bool completes = false;
    if (in_reset) {
      h_.check(!dut_->pready_o, "pready high during reset");
    } else if (access && !dut_->pready_o) {
      ++waits_;
    } else if (access) {
      completes = true;
      complete_access();
    }

    dut_->clk_i = 1;
    dut_->eval();
    if (!h_.tick()) {
      stopped_ = true;
      return;
    }

    // Model state after the edge
    if (in_reset) {
      model_.reset();
      engine_ = {};
      if (dut_->init_done_i) h_.error("bench fault: init_done_i high during reset");
    } else {
      model_.counters().events(incs);
      if (handshake) {
        model_.taken();
        engine_.busy = true;
        engine_.trim = model_.expected_request().scope == ctrl::kScopeTrim;
        engine_.ways = model_.expected_request().ways;
        engine_.left = 1 + static_cast<unsigned>(h_.below(h_.chance(0.2) ? 60 : 12));
        maint_changed();
      }
      if (engine_finish) {
        model_.engine_done(!engine_.trim);
        engine_.busy = false;
        engine_.trim = false;
        engine_.walked |= engine_.ways;
        maint_changed();
      }
      if (engine_wb_error) {
        model_.engine_wb_error();
        maint_changed();
      }

      // A trim is decided before the write of the same edge, any other request after it
      const bool issued = dut_->maint_req_valid_o && !valid_was_high_;
      const MaintRequest request = seen_request();
      if (issued && request.scope == ctrl::kScopeTrim) check_issue(request);
      if (completes && dut_->pwrite_i) {
        if (RegModel::maint_register(dut_->paddr_i) || RegModel::refusable(dut_->paddr_i, dut_->pwdata_i)) {
          maint_changed();
        }
        model_.write(dut_->paddr_i, dut_->pwdata_i);
      }
      if (issued && request.scope != ctrl::kScopeTrim) check_issue(request);
      if (issued) maint_changed();

      // Ways whose disable bit is cleared leave the walked set
      const uint32_t disabled = model_.read(MXL_WAY_DISABLE).data;
      if ((engine_.walked & ~disabled) != 0) {
        engine_.walked &= disabled;
        maint_changed();
      }
      model_.engine().ways_walked = engine_.walked;
      model_.engine().pwr_down = power_groups(engine_.walked);

      if (!reports.empty()) {
        model_.errors(reports);
        settle_until_ = h_.cycle() + kSettle;
      }
      model_.set_init_done(dut_->init_done_i);
    }
    valid_was_high_ = dut_->maint_req_valid_o;

    // Nothing is defined for the broadcast during reset, so it is not checked there. After reset only the
    // reset values are accepted.
    if (in_reset) broadcasts_.clear();
    broadcasts_.push_front(model_.broadcast());
    if (broadcasts_.size() > kCfgDelay + 1) broadcasts_.pop_back();
    irq_levels_.push_front(model_.irq());
    if (irq_levels_.size() > kIrqDelay + 1) irq_levels_.pop_back();

    if (!in_reset) check_broadcast();
    if (dut_->irq_o && !irq_was_high_) ++irq_rises_;
    irq_was_high_ = dut_->irq_o;
    if (in_reset) {
      h_.check(!dut_->irq_o, "irq_o high during reset");
    } else if (h_.cycle() >= settle_until_) {
      check_irq();
    }
  }

  void idle(uint64_t cycles) {
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    for (uint64_t i = 0; i < cycles && !stopped_; ++i) {
      scramble_idle_request();
      cycle();
    }
  }

  void reset(unsigned cycles) {
    reset_cycles_ = cycles;
    dut_->init_done_i = 0;
    idle(cycles);
  }

  // Reset that starts with the next cycle, in the middle of whatever runs
  void schedule_reset(unsigned cycles) {
    reset_cycles_ = cycles;
    dut_->init_done_i = 0;
  }
  bool in_reset() const { return reset_cycles_ > 0; }

  // Initialisation cannot finish inside a reset
  void set_init_done(bool done) {
    if (done && in_reset()) return;
    if (dut_->init_done_i != done) status_settle_until_ = h_.cycle() + kSettle;
    dut_->init_done_i = done;
  }

  // APB
  // One access, from its setup phase to the edge that completes it
  ApbResult access(bool write, uint32_t addr, uint32_t data, unsigned gap) {
    const uint32_t offset = addr & 0xFFCu;
    const bool log = RegModel::log_register(addr);
    if (log) {
      while (!stopped_ && (!error_queue_.empty() || h_.cycle() < settle_until_)) idle(1);
    }
    if (offset == MXL_STATUS) {
      while (!stopped_ && h_.cycle() < status_settle_until_) idle(1);
    }
    idle(gap);
    const bool sensitive = RegModel::maint_register(addr) || (write && RegModel::refusable(addr, data));
    if (sensitive) {
      while (!stopped_ && !maint_settled()) idle(1);
      frozen_ = true;
    }

    dut_->psel_i = 1;
    dut_->penable_i = 0;
    dut_->pwrite_i = write;
    dut_->paddr_i = addr & 0xFFFu;
    dut_->pwdata_i = data;
    dut_->pstrb_i = h_.below(16);
    dut_->pprot_i = h_.below(8);
    cycle();

    dut_->penable_i = 1;
    waits_ = 0;
    last_ = {};
    for (unsigned i = 0; !last_.done && !stopped_; ++i) {
      if (i > kStuckAccess && !in_reset()) {
        h_.error("APB access to " + hex(addr) + " never completed");
        stopped_ = true;
        break;
      }
      cycle();
    }
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    frozen_ = false;

    // Errors stay off the log for two cycles after a write that clears it
    if (write && log) hold_errors_until_ = h_.cycle() + 2;
    return last_;
  }

  ApbResult read(uint32_t addr) { return access(false, addr, 0, pick_gap()); }
  ApbResult write(uint32_t addr, uint32_t data) { return access(true, addr, data, pick_gap()); }

  // Start a setup phase and leave it for the caller to carry on
  void begin_access(bool write, uint32_t addr, uint32_t data) {
    dut_->psel_i = 1;
    dut_->penable_i = 0;
    dut_->pwrite_i = write;
    dut_->paddr_i = addr & 0xFFFu;
    dut_->pwdata_i = data;
    dut_->pstrb_i = 0xF;
    dut_->pprot_i = 0;
    waits_ = 0;
    last_ = {};
    frozen_ = true;
  }
  void enter_access_phase() { dut_->penable_i = 1; }
  const ApbResult& last() const { return last_; }
  void end_access() {
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    frozen_ = false;
  }

  unsigned pick_gap() {
    const uint64_t roll = h_.below(8);
    return roll < 4 ? 0 : static_cast<unsigned>(roll - 3);
  }

  // Identification has a test of its own, so that one wrong constant does not hide the rest
  std::vector<uint32_t> offsets() const {
    std::vector<uint32_t> all = model_.offsets();
    all.erase(std::remove_if(all.begin(), all.end(), [](uint32_t offset) { return offset <= MXL_CFG_MISC; }),
              all.end());
    return all;
  }

  void check_all_registers(const std::string& when) {
    for (uint32_t offset : offsets()) {
      const ApbResult result = read(offset);
      if (!result.done) return;
    }
    if (h_.errors() == 0) std::printf("ctrl: every register matches %s\n", when.c_str());
  }

  // ERRORS
  void queue_errors(Reports reports) { error_queue_.push_back(std::move(reports)); }
  void wait_errors() {
    while (!stopped_ && (!error_queue_.empty() || h_.cycle() < settle_until_)) idle(1);
  }
  bool errors_pending() const { return !error_queue_.empty(); }

  ErrorReport random_report(unsigned kind, bool junk) {
    ErrorReport report;
    report.kind = kind;
    report.line = h_.rng()() & mask64(build().line_width);
    report.set = static_cast<uint32_t>(h_.below(1ull << build().set_width));
    report.way = static_cast<uint32_t>(h_.below(1ull << build().way_width));
    report.half = static_cast<uint32_t>(h_.below(2));
    report.resp = 2 + static_cast<uint32_t>(h_.below(2));
    report.syndrome = static_cast<uint32_t>(h_.below(1024));
    if (junk) return report;

    // Fields a slice has no value for are sent as 0
    const bool has_half = kind <= MXL_ERR_KIND_POISON_FULL;
    const bool has_way = kind <= MXL_ERR_KIND_ECC_DIRTY_UNCORR || kind == MXL_ERR_KIND_TAG_PARITY;
    if (kind == MXL_ERR_KIND_TAG_PARITY) report.line = 0;
    if (!has_half) report.half = 0;
    if (!has_way) report.way = 0;
    if (kind > MXL_ERR_KIND_ECC_DIRTY_UNCORR) report.syndrome = 0;
    if (kind < MXL_ERR_KIND_FILL_RESP) report.resp = 0;
    return report;
  }

  unsigned random_kind() {
    return static_cast<unsigned>(h_.below(MXL_ERR_KINDS));
  }

  // Several slices in one cycle, random kinds
  Reports random_cycle(double chance, bool junk) {
    Reports reports;
    for (unsigned slice = 0; slice < build().slices; ++slice) {
      if (h_.chance(chance)) reports.emplace_back(slice, random_report(random_kind(), junk));
    }
    return reports;
  }

  // EVENTS
  // Deposits the high part of a quiet counter, keeping its low part, and returns the new value
  uint64_t preset_high(uint32_t part, uint32_t kind, uint32_t high) {
    const uint64_t value = (static_cast<uint64_t>(high) << 16) | (model_.counters().certain(part, kind) & 0xFFFFu);
    dut_->rootp->tb_ctrl__DOT__u_dut__DOT__u_counters__DOT__high_q[part][kind] = high;
    model_.counters().set(part, kind, value);
    return value;
  }

  void set_events(Events mode, uint32_t part = 0) {
    events_ = mode;
    flood_part_ = part;
  }

  // MAINTENANCE ENGINE
  bool maint_settled() const {
    const bool will_issue = model_.pending() != 0 && !model_.outstanding() && !engine_.busy;
    return h_.cycle() >= maint_settle_until_ && !will_issue;
  }
  void wait_maint_idle() {
    for (int i = 0; i < 20000 && !stopped_ && (model_.busy() || !maint_settled()); ++i) idle(1);
    h_.check(!model_.busy(), "maintenance never went idle");
  }
  void set_engine_stall(bool stall) { engine_stall_ = stall; }
  unsigned requests_seen() const { return requests_seen_; }

  unsigned max_cfg_delay() const { return max_cfg_delay_; }
  unsigned irq_rises() const { return irq_rises_; }
  unsigned refusals() const { return refusals_; }
  bool stopped() const { return stopped_; }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%03X", value);
    return text;
  }

 private:
  ctrl::Build read_build() {
    dut_->clk_i = 0;
    dut_->init_done_i = 0;
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    dut_->pwrite_i = 0;
    dut_->paddr_i = 0;
    dut_->pwdata_i = 0;
    dut_->pstrb_i = 0;
    dut_->pprot_i = 0;
    dut_->err_valid_i = 0;

    // Reset falls after time 0, so that the asynchronous reset sees its edge
    dut_->rst_ni = 1;
    dut_->eval();
    dut_->rst_ni = 0;
    dut_->eval();
    ctrl::Build build;
    build.layout = dut_->layout_o != 0;
    build.slices = dut_->num_slices_o;
    build.parts = dut_->num_parts_o;
    build.ways = dut_->num_ways_o;
    build.quota_width = dut_->quota_width_o;
    build.mshr_count_width = dut_->mshr_count_width_o;
    build.line_width = dut_->line_width_o;
    build.set_width = dut_->set_width_o;
    build.way_width = dut_->way_width_o;
    build.slice_width = dut_->slice_width_o;
    build.pwr_groups = dut_->pwr_groups_o;
    if (dut_->event_width_o != kEventWidth) h_.error("build has an unexpected event width");
    if (build.parts != MXL_PARTITIONS) h_.error("build has an unexpected partition count");
    return build;
  }

  void scramble_idle_request() {
    dut_->paddr_i = h_.below(0x1000);
    dut_->pwrite_i = h_.below(2);
    dut_->pwdata_i = static_cast<uint32_t>(h_.rng()());
  }

  void drive_errors(const Reports& reports) {
    const unsigned slices = build().slices;
    const unsigned line_w = build().line_width;
    const unsigned set_w = build().set_width;
    const unsigned way_w = build().way_width;

    // Slots without a report carry noise, which must not be logged
    dut_->err_valid_i = 0;
    for (unsigned slice = 0; slice < slices; ++slice) {
      ErrorReport report = random_report(random_kind(), true);
      report.kind = static_cast<unsigned>(h_.below(16));
      bool valid = false;
      for (const auto& [from, sent] : reports) {
        if (from == slice) {
          report = sent;
          valid = true;
        }
      }
      set_bits(dut_->err_valid_i, slice, 1, valid);
      set_bits(dut_->err_kind_i, slice * 4, 4, report.kind);
      set_bits(dut_->err_line_i, slice * line_w, line_w, report.line);
      set_bits(dut_->err_set_i, slice * set_w, set_w, report.set);
      set_bits(dut_->err_way_i, slice * way_w, way_w, report.way);
      set_bits(dut_->err_half_i, slice, 1, report.half);
      set_bits(dut_->err_resp_i, slice * 2, 2, report.resp);
      set_bits(dut_->err_syndrome_i, slice * 10, 10, report.syndrome);
    }
  }

  // Drives one cycle of events and returns what each counter must add
  CounterModel::Incs drive_events() {
    CounterModel::Incs incs{};
    for (unsigned slice = 0; slice < build().slices; ++slice) {
      uint32_t bits = 0;
      if (events_ == Events::kRandom) {
        bits = static_cast<uint32_t>(h_.rng()()) & ((1u << kEventWidth) - 1);
      } else if (events_ == Events::kFlood) {
        bits = (1u << kEvHit) | (1u << kEvMiss) | (1u << kEvPrefetch) | (1u << kEvEvict) | (1u << kEvPfHit) |
               (flood_part_ << kEvPart) | (flood_part_ << kEvEvictPart);
      }
      set_bits(dut_->event_i, slice * event_width_, event_width_, bits);

      const uint32_t part = (bits >> kEvPart) & 0xFu;
      const uint32_t evict_part = (bits >> kEvEvictPart) & 0xFu;
      if ((bits >> kEvHit) & 1u) ++incs[CounterModel::index(part, MXL_CNT_HIT)];
      if ((bits >> kEvMiss) & 1u) ++incs[CounterModel::index(part, MXL_CNT_MISS)];
      if ((bits >> kEvEvict) & 1u) ++incs[CounterModel::index(evict_part, MXL_CNT_EVICT)];
      if ((bits >> kEvPrefetch) & 1u) ++incs[CounterModel::index(part, MXL_CNT_PREFETCH)];
      if ((bits >> kEvPfHit) & 1u) ++incs[CounterModel::index(part, MXL_CNT_PF_HIT)];
    }
    return incs;
  }

  // Stand-in for the maintenance engine. It takes a request after a few cycles, stays busy for a while,
  // pulses done in its last busy cycle (not for a trim), and holds still during a sensitive access.
  bool drive_engine(bool in_reset) {
    dut_->maint_req_ready_i = 0;
    dut_->maint_done_i = 0;
    dut_->maint_wb_error_i = 0;
    dut_->maint_busy_i = engine_.busy;
    dut_->maint_trim_busy_i = engine_.busy && engine_.trim;
    dut_->maint_ways_walked_i = engine_.walked;
    dut_->maint_pwr_down_i = power_groups(engine_.walked);
    if (in_reset || frozen_ || engine_stall_) return false;

    if (!engine_.busy && dut_->maint_req_valid_o) {
      if (engine_.accept_wait == 0) engine_.accept_wait = 1 + static_cast<unsigned>(h_.below(6));
      if (--engine_.accept_wait == 0) dut_->maint_req_ready_i = 1;
    } else if (engine_.busy) {
      if (h_.chance(0.03)) dut_->maint_wb_error_i = 1;
      if (--engine_.left == 0) {
        dut_->maint_done_i = !engine_.trim;
        return true;
      }
    }
    return false;
  }

  uint32_t power_groups(uint32_t walked) const {
    const unsigned groups = build().pwr_groups;
    const unsigned size = build().ways / groups;
    uint32_t down = 0;
    for (unsigned group = 0; group < groups; ++group) {
      const uint32_t mask = ((1u << size) - 1u) << (group * size);
      if ((walked & mask) == mask) down |= 1u << group;
    }
    return down;
  }

  void maint_changed() { maint_settle_until_ = h_.cycle() + kMaintSettle; }

  MaintRequest seen_request() const {
    MaintRequest request;
    request.op = dut_->maint_req_op_o;
    request.scope = dut_->maint_req_scope_o;
    request.first = dut_->maint_req_first_o;
    request.last = dut_->maint_req_last_o;
    request.part = dut_->maint_req_part_o;
    request.slice = dut_->maint_req_slice_o;
    request.set = dut_->maint_req_set_o;
    request.way = dut_->maint_req_way_o;
    request.ways = dut_->maint_req_ways_o;
    return request;
  }

  void check_issue(const MaintRequest& request) {
    ++requests_seen_;
    const std::string fault = model_.issued(request, 0);
    if (!fault.empty()) h_.error(fault);
  }

  void complete_access() {
    const uint32_t addr = dut_->paddr_i;
    const bool mapped = model_.mapped(addr);
    last_.done = true;
    last_.rdata = dut_->prdata_o;
    last_.slverr = dut_->pslverr_o;
    last_.waits = waits_;

    const std::string what = std::string(dut_->pwrite_i ? "write " : "read ") + hex(addr);
    h_.check(waits_ <= kMaxWaits, what + " took " + std::to_string(waits_) + " wait states");
    const bool refused = dut_->pwrite_i && model_.refused(addr, dut_->pwdata_i);
    if (!mapped) {
      h_.check(last_.slverr, what + " (unmapped) got no pslverr");
    } else if (refused) {
      h_.check(last_.slverr, what + " while busy was not refused");
      ++refusals_;
    } else {
      h_.check(!last_.slverr, what + " got pslverr");
    }
    if (dut_->pwrite_i) return;

    if (RegModel::counter_register(addr)) {
      const std::string fault = model_.counters().read(addr & 0xFFCu, last_.rdata);
      if (!fault.empty()) h_.error(fault);
      return;
    }
    if (RegModel::maint_register(addr) && !maint_settled() && !frozen_) {
      h_.error("bench fault: " + what + " issued before the maintenance state settled");
      return;
    }

    const RegModel::Value expected = model_.read(addr);
    const uint32_t offset = addr & 0xFFCu;
    const bool unsettled = (RegModel::log_register(addr) && h_.cycle() < settle_until_) ||
                           (offset == MXL_STATUS && h_.cycle() < status_settle_until_);
    if (unsettled) {
      h_.error("bench fault: " + what + " issued before the log settled");
      return;
    }
    if (((last_.rdata ^ expected.data) & expected.care) != 0) {
      char text[128];
      std::snprintf(text, sizeof text, "%s returned 0x%08X, expected 0x%08X (mask 0x%08X)", what.c_str(),
                    last_.rdata, expected.data, expected.care);
      h_.error(text);
    }
  }

  // A field may show any of the last kCfgDelay + 1 register values. A value that acts as another may
  // be broadcast as that one.
  template <typename Get>
  void check_field(const std::string& name, uint64_t seen, Get get, uint64_t acts_from = ~0ull,
                   uint64_t acts_as = ~0ull) {
    for (unsigned delay = 0; delay < broadcasts_.size(); ++delay) {
      const uint64_t expected = get(broadcasts_[delay]);
      if (seen == expected || (expected == acts_from && seen == acts_as)) {
        max_cfg_delay_ = std::max(max_cfg_delay_, delay);
        return;
      }
    }
    char text[160];
    std::snprintf(text, sizeof text, "cfg_o.%s is 0x%llX, register implies 0x%llX", name.c_str(),
                  static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(get(broadcasts_.front())));
    h_.error(text);
  }

  void check_broadcast() {
    const unsigned ways = build().ways;
    const unsigned quota_w = build().quota_width;
    const unsigned mshr_w = build().mshr_count_width;

    check_field("hash_plain", dut_->hash_plain_o, [](const Broadcast& b) { return b.hash_plain; });
    check_field("way_disable", dut_->way_disable_o, [](const Broadcast& b) { return b.way_disable; });
    for (unsigned part = 0; part < MXL_PARTITIONS; ++part) {
      const std::string prefix = "part[" + std::to_string(part) + "].";
      check_field(prefix + "way_mask", get_bits(dut_->part_way_mask_o, part * ways, ways),
                  [part](const Broadcast& b) { return b.way_mask[part]; });
      check_field(prefix + "quota", get_bits(dut_->part_quota_o, part * quota_w, quota_w),
                  [part](const Broadcast& b) { return b.quota[part]; });

      check_field(prefix + "insert", get_bits(dut_->part_insert_o, part * 2, 2),
                  [part](const Broadcast& b) { return b.insert[part]; }, 3, 0);
    }
    check_field("pf_enable", dut_->pf_enable_o, [](const Broadcast& b) { return b.pf_enable; });
    check_field("pf_distance", dut_->pf_distance_o, [](const Broadcast& b) { return b.pf_distance; });

    // Layout threshold values past the port width have no defined broadcast, so they are not compared
    const uint64_t threshold_limit = 1ull << mshr_w;
    const bool threshold_fits = std::all_of(broadcasts_.begin(), broadcasts_.end(), [&](const Broadcast& b) {
      return b.mshr_threshold < threshold_limit;
    });
    if (threshold_fits) {
      check_field("mshr_threshold", dut_->mshr_threshold_o,
                  [](const Broadcast& b) { return b.mshr_threshold; });
    }
    check_field("wr_high", dut_->wr_high_o, [](const Broadcast& b) { return b.wr_high; });
    check_field("wr_low", dut_->wr_low_o, [](const Broadcast& b) { return b.wr_low; });
    check_field("wr_age", dut_->wr_age_o, [](const Broadcast& b) { return b.wr_age; });
    check_field("scrub_enable", dut_->scrub_enable_o, [](const Broadcast& b) { return b.scrub_enable; });

    check_field("scrub_interval", dut_->scrub_interval_o, [](const Broadcast& b) { return b.scrub_interval; },
                0, 1);
    check_field("age_limit", dut_->age_limit_o, [](const Broadcast& b) { return b.age_limit; });
    check_field("pwr_wake", dut_->pwr_wake_o, [](const Broadcast& b) { return b.pwr_wake; });
  }

  void check_irq() {
    const bool seen = dut_->irq_o;
    for (bool level : irq_levels_) {
      if (seen == level) return;
    }
    char text[128];
    std::snprintf(text, sizeof text, "irq_o is %d, IRQ_STATUS 0x%05X and IRQ_ENABLE 0x%05X imply %d", seen,
                  model_.irq_status(), model_.read(MXL_IRQ_ENABLE).data, model_.irq());
    h_.error(text);
  }

  tb::Harness h_;
  std::unique_ptr<Vtb_ctrl> dut_;
  RegModel model_;
  unsigned event_width_ = 0;
  Events events_ = Events::kRandom;
  uint32_t flood_part_ = 0;
  struct Engine {
    bool busy = false;
    bool trim = false;
    uint32_t ways = 0;
    uint32_t walked = 0;
    unsigned accept_wait = 0;
    unsigned left = 0;
  } engine_;
  bool frozen_ = false;
  bool engine_stall_ = false;
  bool valid_was_high_ = false;
  uint64_t maint_settle_until_ = 0;
  unsigned requests_seen_ = 0;
  unsigned refusals_ = 0;
  bool stopped_ = false;
  unsigned reset_cycles_ = 0;
  unsigned waits_ = 0;
  ApbResult last_;
  std::deque<Reports> error_queue_;
  uint64_t settle_until_ = 0;
  uint64_t status_settle_until_ = 0;
  uint64_t hold_errors_until_ = 0;
  std::deque<Broadcast> broadcasts_;
  std::deque<bool> irq_levels_;
  unsigned max_cfg_delay_ = 0;
  bool irq_was_high_ = false;
  unsigned irq_rises_ = 0;
};

// HELPERS
// MAINT_CTRL.START is left to its own test
uint32_t plain_data(uint32_t addr, uint32_t data) {
  return (addr & 0xFFCu) == MXL_MAINT_CTRL ? data & 0x7FFFFFFFu : data;
}

std::vector<uint32_t> config_registers() {
  std::vector<uint32_t> offsets = {MXL_CTRL,     MXL_XBAR_CTRL,   MXL_PF_CTRL,        MXL_MSHR_THRESHOLD,
                                   MXL_WR_WATERMARK, MXL_WR_AGE, MXL_SCRUB_CTRL, MXL_SCRUB_INTERVAL,
                                   MXL_WAY_DISABLE};
  for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
    offsets.push_back(MXL_PART_WAYS(part));
    offsets.push_back(MXL_PART_CFG(part));
  }
  return offsets;
}

uint32_t random_word(tb::Harness& h) {
  switch (h.below(4)) {
    case 0:
      return 0;
    case 1:
      return 0xFFFFFFFFu;
    default:
      return static_cast<uint32_t>(h.rng()());
  }
}

void start(Bench& bench) {
  bench.reset(5);
  bench.idle(2);
}

// TESTS
void test_reg_reset(Bench& bench) {
  start(bench);
  bench.check_all_registers("its reset value");
  bench.set_init_done(true);
  bench.idle(20);
  bench.check_all_registers("its reset value with init done");
}

void test_reg_identity(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (uint32_t offset = MXL_ID; offset <= MXL_CFG_MISC; offset += 4) {
    bench.read(offset);
    bench.write(offset, random_word(h));
    bench.read(offset);
  }
}

void test_reg_access(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (uint32_t offset : bench.offsets()) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0u, 0xA5A5A5A5u, 0x5A5A5A5Au, static_cast<uint32_t>(h.rng()())}) {
      bench.write(offset, plain_data(offset, pattern));
      bench.read(offset);
    }
  }
  bench.check_all_registers("after the access walk");
}

// Address bits 1:0 are ignored
void test_reg_unaligned(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (uint32_t offset : bench.offsets()) {
    const uint32_t byte = 1 + static_cast<uint32_t>(h.below(3));
    bench.write(offset | byte, plain_data(offset, static_cast<uint32_t>(h.rng()())));
    bench.read(offset | (4 - byte));
  }
  bench.check_all_registers("after unaligned accesses");
}

void test_reg_unmapped(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (uint32_t offset : config_registers()) bench.write(offset, static_cast<uint32_t>(h.rng()()));
  for (uint32_t addr = 0; addr < 0x1000u; addr += 4) {
    if (bench.model().mapped(addr)) continue;
    bench.write(addr, random_word(h));
    bench.read(addr);
  }
  bench.check_all_registers("after writes to every unmapped word");
}

void test_cfg_broadcast(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const std::vector<uint32_t> offsets = config_registers();

  // Walking ones through every field
  for (uint32_t offset : offsets) {
    for (unsigned bit = 0; bit < 32; ++bit) {
      if ((bench.model().writable(offset) >> bit) & 1u) {
        bench.write(offset, 1u << bit);
        bench.idle(kCfgDelay + 1);
      }
    }
    bench.write(offset, bench.model().reset_value(offset));
  }

  // Random values, often back to back
  for (int i = 0; i < 1500 && !bench.stopped(); ++i) {
    const uint32_t offset = offsets[h.below(offsets.size())];
    bench.access(true, offset, random_word(h), h.chance(0.6) ? 0 : static_cast<unsigned>(h.below(6)));
    if (h.chance(0.1)) bench.read(offset);
  }
  bench.idle(kCfgDelay + 1);
  bench.check_all_registers("after random broadcast writes");
  std::printf("ctrl: broadcast followed its registers within %u cycles\n", bench.max_cfg_delay());
}

void test_init_done(Bench& bench) {
  start(bench);
  for (int round = 0; round < 3; ++round) {
    bench.read(MXL_STATUS);
    bench.idle(bench.harness().below(50));
    bench.set_init_done(true);
    bench.read(MXL_STATUS);
    bench.idle(10);
    bench.read(MXL_STATUS);
    bench.reset(3);
    bench.read(MXL_STATUS);
  }
}

void clear_log(Bench& bench) {
  bench.write(MXL_ERR_STATUS, 1u | (1u << 31));
  bench.write(MXL_IRQ_STATUS, 0xFFFFFFFFu);
}

void read_log(Bench& bench) {
  for (uint32_t offset : {MXL_ERR_STATUS, MXL_ERR_ADDR_LO, MXL_ERR_ADDR_HI, MXL_ERR_LOC, MXL_ERR_INFO}) {
    bench.read(offset);
  }
}

void read_counts(Bench& bench) {
  for (uint32_t kind = 0; kind < MXL_ERR_KINDS; ++kind) bench.read(MXL_ERR_COUNT(kind));
  bench.read(MXL_IRQ_STATUS);
}

void test_err_first_capture(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();

  // Each kind alone, from each slice
  for (unsigned kind : {0u, 1u, 2u, 3u, 4u, 5u, 6u, 7u, 8u}) {
    for (unsigned slice = 0; slice < bench.build().slices; ++slice) {
      clear_log(bench);
      bench.queue_errors({{slice, bench.random_report(kind, false)}});
      bench.wait_errors();
      read_log(bench);

      // A second error leaves the record alone
      bench.queue_errors({{(slice + 1) % bench.build().slices, bench.random_report(bench.random_kind(), false)}});
      bench.wait_errors();
      read_log(bench);
      read_counts(bench);
    }
  }

  // Same cycle, the lowest slice wins
  for (int i = 0; i < 100 && !bench.stopped(); ++i) {
    clear_log(bench);
    Reports reports = bench.random_cycle(0.5, false);
    if (reports.empty()) continue;
    bench.queue_errors(reports);
    bench.wait_errors();
    read_log(bench);
  }

  // Back to back, the earliest cycle wins whatever its slice
  for (int i = 0; i < 100 && !bench.stopped(); ++i) {
    clear_log(bench);
    const unsigned slices = bench.build().slices;
    bench.queue_errors({{slices - 1, bench.random_report(bench.random_kind(), false)}});
    bench.queue_errors(bench.random_cycle(0.7, false));
    bench.queue_errors(bench.random_cycle(0.7, false));
    bench.wait_errors();
    read_log(bench);
    read_counts(bench);
    if (h.chance(0.5)) {
      bench.write(MXL_ERR_STATUS, 1u);
      read_log(bench);
    }
  }
}

void test_err_counts(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const unsigned slices = bench.build().slices;

  // Bursts from every slice, then clear
  for (int round = 0; round < 20 && !bench.stopped(); ++round) {
    const unsigned cycles = 1 + static_cast<unsigned>(h.below(40));
    for (unsigned i = 0; i < cycles; ++i) bench.queue_errors(bench.random_cycle(0.6, false));
    bench.wait_errors();
    read_counts(bench);
    read_log(bench);
    if (h.chance(0.5)) {
      bench.write(MXL_ERR_STATUS, 1u << 31);
      read_counts(bench);
      read_log(bench);
    }
  }

  // Saturation, all slices at once
  for (unsigned kind : {0u, 8u}) {
    bench.write(MXL_ERR_STATUS, 1u << 31);
    const unsigned cycles = (0xFFFFu + slices - 1) / slices + 20;
    for (unsigned i = 0; i < cycles; ++i) {
      Reports reports;
      for (unsigned slice = 0; slice < slices; ++slice) {
        reports.emplace_back(slice, bench.random_report(kind, false));
      }
      bench.queue_errors(std::move(reports));
    }
    bench.wait_errors();
    read_counts(bench);
    bench.queue_errors({{0, bench.random_report(kind, false)}});
    bench.wait_errors();
    read_counts(bench);
    bench.write(MXL_ERR_STATUS, 1u << 31);
    read_counts(bench);
    h.check(bench.model().count(kind) == 0, "bench fault: counts not cleared");
  }
}

void test_err_unused_fields(Bench& bench) {
  start(bench);
  for (unsigned kind : {0u, 1u, 2u, 3u, 4u, 5u, 6u, 7u, 8u}) {
    for (int i = 0; i < 8 && !bench.stopped(); ++i) {
      clear_log(bench);
      const unsigned slice = static_cast<unsigned>(bench.harness().below(bench.build().slices));
      bench.queue_errors({{slice, bench.random_report(kind, true)}});
      bench.wait_errors();
      read_log(bench);
    }
  }
}

void test_irq(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();

  for (unsigned kind : {0u, 1u, 2u, 3u, 4u, 5u, 6u, 7u, 8u}) {
    const uint32_t bit = 1u << kind;
    bench.write(MXL_IRQ_ENABLE, 0);
    clear_log(bench);

    // Status sets whether or not it is enabled
    bench.queue_errors({{static_cast<unsigned>(h.below(bench.build().slices)), bench.random_report(kind, false)}});
    bench.wait_errors();
    bench.read(MXL_IRQ_STATUS);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, RegModel::kIrqBits & ~bit);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, bit);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, 0);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, bit);
    bench.idle(4);

    // Writing 0 leaves the bit, writing 1 clears it
    bench.write(MXL_IRQ_STATUS, ~bit);
    bench.read(MXL_IRQ_STATUS);
    bench.write(MXL_IRQ_STATUS, bit);
    bench.read(MXL_IRQ_STATUS);
    bench.idle(4);

    // An event while enabled
    bench.queue_errors({{static_cast<unsigned>(h.below(bench.build().slices)), bench.random_report(kind, false)}});
    bench.wait_errors();
    bench.idle(4);
    bench.write(MXL_IRQ_STATUS, bit);
    bench.idle(4);
  }

  // Random enables, clears and events
  for (int i = 0; i < 400 && !bench.stopped(); ++i) {
    switch (h.below(4)) {
      case 0:
        bench.write(MXL_IRQ_ENABLE, random_word(h));
        break;
      case 1:
        bench.write(MXL_IRQ_STATUS, random_word(h));
        break;
      case 2:
        for (unsigned n = 1 + static_cast<unsigned>(h.below(3)); n > 0; --n) {
          bench.queue_errors(bench.random_cycle(0.2, false));
        }
        bench.idle(h.below(12));
        break;
      default:
        bench.read(h.chance(0.5) ? MXL_IRQ_STATUS : MXL_IRQ_ENABLE);
        break;
    }
  }
  bench.wait_errors();
  read_counts(bench);
  h.check(bench.irq_rises() > 0, "irq_o never rose");
  std::printf("ctrl: irq_o rose %u times\n", bench.irq_rises());
}

// COUNTERS
void read_counter(Bench& bench, uint32_t part, uint32_t kind) {
  bench.read(MXL_CNT_LO(part, kind));
  bench.read(MXL_CNT_HI(part, kind));
}

void read_all_counters(Bench& bench) {
  for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) read_counter(bench, part, kind);
  }
}

// Counters are exact once no event has arrived for the model's lag
void settle_counters(Bench& bench) {
  bench.set_events(Events::kOff);
  bench.idle(CounterModel::kLag + 2);
}

void test_cnt_all_slices(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int round = 0; round < 6 && !bench.stopped(); ++round) {
    bench.set_events(Events::kRandom);
    bench.idle(200 + h.below(400));
    for (int i = 0; i < 40; ++i) {
      read_counter(bench, static_cast<uint32_t>(h.below(MXL_PARTITIONS)), static_cast<uint32_t>(h.below(MXL_CNT_KINDS)));
    }

    // Every slice reports every kind for one partition in every cycle
    const uint32_t part = static_cast<uint32_t>(h.below(MXL_PARTITIONS));
    bench.set_events(Events::kFlood, part);
    bench.idle(100 + h.below(200));
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) read_counter(bench, part, kind);
    settle_counters(bench);
    read_all_counters(bench);
  }
  h.check(bench.model().counters().certain(0, MXL_CNT_HIT) > 0 || bench.stopped(), "no hit was counted");
}

// Each partition is flooded past 2^16 events, so every counter carries from its low part into its high part
void test_cnt_carry(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const uint64_t per_cycle = bench.build().slices;
  const uint64_t target = (1ull << 16) + 500 + h.below(2000);
  for (uint32_t part = 0; part < MXL_PARTITIONS && !bench.stopped(); ++part) {
    bench.set_events(Events::kFlood, part);
    while (!bench.stopped() && bench.model().counters().certain(part, MXL_CNT_HIT) < target) {
      bench.idle(target / per_cycle / 8);
      const uint32_t kind = static_cast<uint32_t>(h.below(MXL_CNT_KINDS));
      read_counter(bench, part, kind);
    }
    settle_counters(bench);
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) read_counter(bench, part, kind);
  }
  read_all_counters(bench);
  std::printf("ctrl: every counter passed %llu events\n", static_cast<unsigned long long>(target));
}

// A deposit puts counters just below bit 32 and just below the 48-bit wrap, then a flood carries across
void test_cnt_wrap(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const uint64_t per_cycle = bench.build().slices;
  for (int round = 0; round < 4 && !bench.stopped(); ++round) {
    const uint32_t part = static_cast<uint32_t>(h.below(MXL_PARTITIONS));
    const uint32_t high = round % 2 ? 0xFFFFFFFFu : 0xFFFFu;
    bench.set_events(Events::kFlood, part);
    bench.idle(h.below(100));
    settle_counters(bench);
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) bench.preset_high(part, kind, high);
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) read_counter(bench, part, kind);

    bench.set_events(Events::kFlood, part);
    const uint64_t cycles = (1ull << 16) / per_cycle + 200;
    for (uint64_t done = 0; done < cycles && !bench.stopped(); done += cycles / 16) {
      bench.idle(cycles / 16);
      read_counter(bench, part, static_cast<uint32_t>(h.below(MXL_CNT_KINDS)));
    }
    settle_counters(bench);
    for (uint32_t kind = 0; kind < MXL_CNT_KINDS; ++kind) read_counter(bench, part, kind);
    std::printf("ctrl: partition %u counters carried past 0x%llx\n", part,
                static_cast<unsigned long long>((static_cast<uint64_t>(high) + 1) << 16));
  }
  read_all_counters(bench);
}

void test_cnt_clear(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int round = 0; round < 30 && !bench.stopped(); ++round) {
    bench.set_events(h.chance(0.5) ? Events::kRandom : Events::kFlood, static_cast<uint32_t>(h.below(MXL_PARTITIONS)));
    bench.idle(h.below(300));

    // A clear under traffic, then one with the counters quiet
    bench.write(MXL_CNT_CTRL, 1);
    for (int i = 0; i < 10; ++i) {
      read_counter(bench, static_cast<uint32_t>(h.below(MXL_PARTITIONS)), static_cast<uint32_t>(h.below(MXL_CNT_KINDS)));
    }
    bench.write(MXL_CNT_CTRL, h.chance(0.5) ? 0u : 0xFFFFFFFEu);
    settle_counters(bench);
    if (h.chance(0.5)) bench.write(MXL_CNT_CTRL, 1);
    read_all_counters(bench);
  }
}

// A CNT_HI read returns the capture only after a CNT_LO read of its own counter
void test_cnt_capture(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int i = 0; i < 300 && !bench.stopped(); ++i) {
    const uint32_t part = static_cast<uint32_t>(h.below(MXL_PARTITIONS));
    const uint32_t kind = static_cast<uint32_t>(h.below(MXL_CNT_KINDS));
    bench.set_events(Events::kFlood, h.chance(0.7) ? part : static_cast<uint32_t>(h.below(MXL_PARTITIONS)));
    bench.read(MXL_CNT_LO(part, kind));
    bench.idle(h.below(20));
    switch (h.below(4)) {
      case 0:
        bench.read(MXL_CNT_HI(part ^ 1u, kind));
        break;
      case 1:
        bench.read(MXL_CNT_LO(part, (kind + 1) % MXL_CNT_KINDS));
        break;
      case 2:
        bench.write(MXL_CNT_CTRL, 1);
        break;
      default:
        break;
    }
    bench.read(MXL_CNT_HI(part, kind));
    bench.read(MXL_CNT_HI(part, kind));
  }
  settle_counters(bench);
  read_all_counters(bench);
}

void test_maint_start(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int i = 0; i < 200 && !bench.stopped(); ++i) {
    const uint32_t data = static_cast<uint32_t>(h.rng()()) | (h.chance(0.7) ? 1u << 31 : 0u);
    bench.write(MXL_MAINT_CTRL, data);
    bench.read(MXL_MAINT_CTRL);
    bench.read(MXL_MAINT_STATUS);
  }
  bench.check_all_registers("after maintenance starts");
}

// MAINTENANCE
void write_operands(Bench& bench) {
  tb::Harness& h = bench.harness();
  for (uint32_t offset : {MXL_MAINT_FIRST_LO, MXL_MAINT_FIRST_HI, MXL_MAINT_LAST_LO, MXL_MAINT_LAST_HI, MXL_MAINT_PART,
                          MXL_MAINT_SET_WAY}) {
    if (h.chance(0.7)) bench.write(offset, static_cast<uint32_t>(h.rng()()));
  }
}

uint32_t start_word(tb::Harness& h) {
  const uint32_t op = 1 + static_cast<uint32_t>(h.below(3));
  const uint32_t scope = static_cast<uint32_t>(h.below(4));
  return (1u << 31) | (scope << 4) | op;
}

void read_maint_status(Bench& bench) {
  for (uint32_t offset : {MXL_MAINT_STATUS, MXL_TRIM_STATUS, MXL_PWR_STATUS, MXL_IRQ_STATUS}) bench.read(offset);
}

void test_maint_requests(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const uint32_t ways = (1u << bench.build().ways) - 1u;
  for (int round = 0; round < 80 && !bench.stopped(); ++round) {
    switch (h.below(4)) {
      case 0: {
        // A start, and while it is held every refusable write
        write_operands(bench);
        const bool stall = h.chance(0.5);
        bench.set_engine_stall(stall);
        bench.write(MXL_MAINT_CTRL, start_word(h));
        read_maint_status(bench);
        if (stall) {
          write_operands(bench);
          bench.write(MXL_MAINT_CTRL, start_word(h));
          bench.write(MXL_MAINT_CTRL, 1u << 31);
          bench.write(MXL_WAY_DISABLE, static_cast<uint32_t>(h.rng()()));
          bench.read(MXL_MAINT_CTRL);
          bench.read(MXL_WAY_DISABLE);
          read_maint_status(bench);
          bench.set_engine_stall(false);
        }
        break;
      }
      case 1:
        // Disable and enable ways, one or several at a time
        bench.write(MXL_WAY_DISABLE, h.chance(0.3) ? 0u : static_cast<uint32_t>(h.rng()()) & ways);
        break;
      case 2:
        // Malformed starts are ignored without error
        bench.write(MXL_MAINT_CTRL, (1u << 31) | (h.chance(0.5) ? 0x30u : 0x51u + (static_cast<uint32_t>(h.below(3)) << 4)));
        bench.read(MXL_MAINT_CTRL);
        break;
      default:
        bench.wait_maint_idle();
        read_maint_status(bench);
        bench.write(MXL_MAINT_STATUS, static_cast<uint32_t>(h.rng()()));
        read_maint_status(bench);
        break;
    }
  }
  bench.wait_maint_idle();
  read_maint_status(bench);
  bench.check_all_registers("after maintenance requests");
  h.check(bench.requests_seen() > 20 || bench.stopped(), "too few maintenance requests");
  h.check(bench.refusals() > 5 || bench.stopped(), "too few refused writes");
  std::printf("ctrl: %u maintenance requests, %u refused writes\n", bench.requests_seen(), bench.refusals());
}

void test_maint_trims(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  const uint32_t ways = (1u << bench.build().ways) - 1u;
  for (int round = 0; round < 40 && !bench.stopped(); ++round) {
    // Shrinks queue up while the engine holds, then drain lowest partition first
    bench.set_engine_stall(h.chance(0.6));
    for (int i = 0; i < 1 + static_cast<int>(h.below(6)); ++i) {
      const uint32_t part = static_cast<uint32_t>(h.below(MXL_PARTITIONS));
      if (h.chance(0.5)) {
        bench.write(MXL_PART_WAYS(part), static_cast<uint32_t>(h.rng()()) & ways);
      } else {
        bench.write(MXL_PART_CFG(part), static_cast<uint32_t>(h.rng()()));
      }
      if (h.chance(0.3)) bench.write(MXL_MAINT_CTRL, start_word(h));
      if (h.chance(0.3)) read_maint_status(bench);
    }
    bench.set_engine_stall(false);

    // Another shrink of a partition while trims run
    bench.idle(h.below(40));
    const uint32_t part = static_cast<uint32_t>(h.below(MXL_PARTITIONS));
    bench.write(MXL_PART_WAYS(part), static_cast<uint32_t>(h.rng()()) & ways);
    read_maint_status(bench);
    if (h.chance(0.3)) {
      bench.write(MXL_PART_WAYS(part), ways);
      bench.write(MXL_PART_CFG(part), 0xFFFFu);
    }
    bench.wait_maint_idle();
    read_maint_status(bench);
  }
  bench.check_all_registers("after trims");
  std::printf("ctrl: %u maintenance requests, %u refused writes\n", bench.requests_seen(), bench.refusals());
}

// Maintenance done raises bit 16, whether or not it is enabled; a trim does not
void test_irq_maint(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int round = 0; round < 30 && !bench.stopped(); ++round) {
    bench.write(MXL_IRQ_ENABLE, h.chance(0.5) ? MXL_IRQ_MAINT_DONE : 0u);
    bench.write(MXL_MAINT_CTRL, start_word(h));
    bench.wait_maint_idle();
    read_maint_status(bench);
    bench.write(MXL_IRQ_ENABLE, MXL_IRQ_MAINT_DONE);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, h.chance(0.5) ? 0u : MXL_IRQ_ECC_CORRECTED);
    bench.idle(4);
    bench.write(MXL_IRQ_ENABLE, MXL_IRQ_MAINT_DONE);
    bench.write(MXL_IRQ_STATUS, ~MXL_IRQ_MAINT_DONE);
    bench.read(MXL_IRQ_STATUS);
    bench.write(MXL_IRQ_STATUS, MXL_IRQ_MAINT_DONE);
    bench.read(MXL_IRQ_STATUS);
    bench.write(MXL_MAINT_STATUS, 0x6u);

    // A trim leaves the bit alone
    bench.write(MXL_PART_CFG(static_cast<uint32_t>(h.below(MXL_PARTITIONS))), 0);
    bench.wait_maint_idle();
    read_maint_status(bench);
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) bench.write(MXL_PART_CFG(part), 0xFFFFu);
  }
  h.check(bench.irq_rises() > 0, "irq_o never rose");
}

// Random accesses over the whole window, with error bursts that run under them
void random_step(Bench& bench) {
  tb::Harness& h = bench.harness();
  const uint64_t roll = h.below(100);
  if (roll < 10) {
    const unsigned cycles = 1 + static_cast<unsigned>(h.below(6));
    for (unsigned i = 0; i < cycles; ++i) bench.queue_errors(bench.random_cycle(0.3, false));
    return;
  }
  if (roll < 12) {
    bench.set_init_done(true);
    return;
  }
  if (roll < 15) {
    bench.idle(h.below(10));
    return;
  }

  uint32_t addr;
  if (roll < 90) {
    const std::vector<uint32_t> offsets = bench.offsets();
    addr = offsets[h.below(offsets.size())];
  } else {
    addr = static_cast<uint32_t>(h.below(0x1000)) & 0xFFCu;
  }

  // A log access waits for the bursts, so most traffic goes elsewhere
  if (RegModel::log_register(addr) && bench.errors_pending() && h.chance(0.7)) return;

  const bool write = h.chance(0.5);
  uint32_t data = plain_data(addr, random_word(h));
  if ((addr & 0xFFCu) == MXL_ERR_STATUS && h.chance(0.8)) data &= 0x7FFFFFFFu;
  bench.access(write, addr, data, bench.pick_gap());
}

void test_random(Bench& bench) {
  start(bench);
  for (int i = 0; i < 4000 && !bench.stopped(); ++i) random_step(bench);
  bench.wait_errors();
  bench.check_all_registers("after random traffic");
}

void test_reset_mid_traffic(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int round = 0; round < 8 && !bench.stopped(); ++round) {
    for (int i = 0; i < 200 + static_cast<int>(h.below(200)) && !bench.stopped(); ++i) {
      random_step(bench);
      if (h.chance(0.01)) break;
    }

    // The reset lands wherever the traffic is, also inside an access
    bench.schedule_reset(1 + static_cast<unsigned>(h.below(4)));
    if (h.chance(0.5)) {
      for (int i = 0; i < 3; ++i) bench.queue_errors(bench.random_cycle(0.5, false));
      bench.idle(h.below(6));
    } else {
      random_step(bench);
    }
    while (bench.in_reset()) bench.idle(1);
    bench.check_all_registers("after a reset under traffic");
  }
}

void test_reset_access(Bench& bench) {
  start(bench);
  tb::Harness& h = bench.harness();
  for (int round = 0; round < 20 && !bench.stopped(); ++round) {
    const std::vector<uint32_t> offsets = config_registers();
    const uint32_t target = offsets[h.below(offsets.size())];
    const uint32_t data = static_cast<uint32_t>(h.rng()());
    const bool write = h.chance(0.5);
    for (uint32_t offset : offsets) bench.write(offset, static_cast<uint32_t>(h.rng()()));

    // An access started in reset waits and then completes
    const unsigned length = 2 + static_cast<unsigned>(h.below(4));
    bench.schedule_reset(length);
    bench.begin_access(write, target, data);
    bench.cycle();
    bench.enter_access_phase();
    for (int i = 0; i < 80 && !bench.last().done && !bench.stopped(); ++i) bench.cycle();
    h.check(bench.last().done, "access started in reset never completed");
    bench.end_access();
    bench.read(target);

    // Setup phase in the first cycle after reset
    bench.schedule_reset(1 + static_cast<unsigned>(h.below(4)));
    while (bench.in_reset()) bench.idle(1);
    bench.begin_access(!write, target, data ^ 0xFFFFu);
    bench.cycle();
    bench.enter_access_phase();
    for (int i = 0; i < 8 && !bench.last().done && !bench.stopped(); ++i) bench.cycle();
    h.check(bench.last().done, "access in the first cycle after reset never completed");
    bench.end_access();
    bench.read(target);
  }
  bench.check_all_registers("after resets around accesses");
}

}  // namespace

int main(int argc, char** argv) {
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"reg_reset", test_reg_reset},
      {"reg_identity", test_reg_identity},
      {"reg_access", test_reg_access},
      {"reg_unaligned", test_reg_unaligned},
      {"reg_unmapped", test_reg_unmapped},
      {"cfg_broadcast", test_cfg_broadcast},
      {"init_done", test_init_done},
      {"err_first_capture", test_err_first_capture},
      {"err_counts", test_err_counts},
      {"err_unused_fields", test_err_unused_fields},
      {"irq", test_irq},
      {"cnt_all_slices", test_cnt_all_slices},
      {"cnt_carry", test_cnt_carry},
      {"cnt_wrap", test_cnt_wrap},
      {"cnt_clear", test_cnt_clear},
      {"cnt_capture", test_cnt_capture},
      {"maint_requests", test_maint_requests},
      {"maint_trims", test_maint_trims},
      {"irq_maint", test_irq_maint},
      {"maint_start", test_maint_start},
      {"random", test_random},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"reset_access", test_reset_access},
  };

  Bench bench(argc, argv);
  const char* plusarg = bench.harness().context()->commandArgsPlusMatch("test=");
  const std::string name = plusarg[0] ? std::string(plusarg).substr(6) : "";
  auto it = tests.find(name);
  if (it == tests.end()) {
    std::fprintf(stderr, "ctrl: unknown test '%s'\n", name.c_str());
    return 2;
  }
  std::printf("ctrl: test %s, %s build\n", name.c_str(), bench.build().layout ? "layout" : "full");
  it->second(bench);
  bench.idle(10);
  return bench.harness().finish();
}
