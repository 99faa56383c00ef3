#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "mxl_regs.h"

namespace ctrl {

struct Build {
  bool layout = false;
  unsigned slices = 8;
  unsigned parts = 16;
  unsigned ways = 16;
  unsigned quota_width = 15;
  unsigned mshr_count_width = 6;
  unsigned line_width = 34;
  unsigned set_width = 10;
  unsigned way_width = 4;
  unsigned slice_width = 3;
  unsigned pwr_groups = 8;
};

inline uint32_t low_mask(unsigned width) { return width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1u; }

// One error report of a slice, as carried by err_i
struct ErrorReport {
  unsigned kind = 0;
  uint64_t line = 0;
  uint32_t set = 0;
  uint32_t way = 0;
  uint32_t half = 0;
  uint32_t resp = 0;
  uint32_t syndrome = 0;
};

// The broadcast that the registers imply
struct Broadcast {
  bool hash_plain = false;
  uint32_t way_disable = 0;
  std::array<uint32_t, MXL_PARTITIONS> way_mask{};
  std::array<uint32_t, MXL_PARTITIONS> quota{};
  std::array<uint32_t, MXL_PARTITIONS> insert{};
  bool pf_enable = false;
  uint32_t pf_distance = 0;
  uint32_t mshr_threshold = 0;
  uint32_t wr_high = 0;
  uint32_t wr_low = 0;
  uint32_t wr_age = 0;
  bool scrub_enable = false;
  uint32_t scrub_interval = 0;
  uint32_t age_limit = 0;
  uint32_t pwr_wake = 0;
};

// One maintenance request as the engine sees it
struct MaintRequest {
  uint32_t op = 0;
  uint32_t scope = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint32_t part = 0;
  uint32_t slice = 0;
  uint32_t set = 0;
  uint32_t way = 0;
  uint32_t ways = 0;

  bool operator==(const MaintRequest& other) const {
    return op == other.op && scope == other.scope && first == other.first && last == other.last &&
           part == other.part && slice == other.slice && set == other.set && way == other.way && ways == other.ways;
  }
  std::string text() const {
    char buffer[160];
    std::snprintf(buffer, sizeof buffer, "op %u scope %u first 0x%llx last 0x%llx part %u slice %u set %u way %u ways 0x%x",
                  op, scope, static_cast<unsigned long long>(first), static_cast<unsigned long long>(last), part,
                  slice, set, way, ways);
    return buffer;
  }
};

constexpr uint32_t kScopeWayDisable = 4;
constexpr uint32_t kScopeTrim = 5;

// Engine state that the bench drives and the registers show
struct EngineState {
  bool active = false;  // from the handshake until busy falls
  bool trim = false;
  uint32_t ways_walked = 0;
  uint32_t pwr_down = 0;
};

// Per-partition counters. Events of the last kLag cycles may or may not be in a read value, and
// events of the kLag cycles before a clear may or may not survive it.
class CounterModel {
 public:
  static constexpr unsigned kCounters = MXL_PARTITIONS * MXL_CNT_KINDS;
  static constexpr unsigned kLag = 8;
  static constexpr uint64_t kMask = (1ull << MXL_CNT_WIDTH) - 1;
  using Incs = std::array<uint8_t, kCounters>;

  CounterModel() { reset(); }

  void reset() {
    certain_.fill(0);
    possible_.fill(0);
    history_.assign(kLag + 1, certain_);
    recent_.assign(kLag, Incs{});
    capture_valid_ = false;
  }

  // Events reported in one cycle
  void events(const Incs& incs) {
    for (unsigned i = 0; i < kCounters; ++i) {
      certain_[i] += incs[i];
      possible_[i] += incs[i];
    }
    recent_.push_back(incs);
    recent_.pop_front();
    history_.push_back(certain_);
    history_.pop_front();
  }

  void clear() {
    certain_.fill(0);
    for (auto& entry : history_) entry.fill(0);
    possible_.fill(0);
    for (const Incs& incs : recent_) {
      for (unsigned i = 0; i < kCounters; ++i) possible_[i] += incs[i];
    }
    capture_valid_ = false;
  }

  static unsigned index(uint32_t part, uint32_t kind) { return part * MXL_CNT_KINDS + kind; }

  // Checks one read and returns an empty string or the fault
  std::string read(uint32_t offset, uint32_t data) {
    const uint32_t part = (offset - MXL_CNT_LO(0, 0)) / 0x40u;
    const uint32_t kind = ((offset - MXL_CNT_LO(0, 0)) % 0x40u) / 8u;
    const bool high = offset & 4u;
    const unsigned i = index(part, kind);
    const uint64_t lower = history_.front()[i];
    const uint64_t upper = possible_[i];
    char text[200];

    if (!high) {
      std::vector<uint32_t> highs;
      for (uint64_t value = lower; value <= upper; ++value) {
        if (static_cast<uint32_t>(value & kMask) == data) highs.push_back(static_cast<uint32_t>((value & kMask) >> 32));
      }
      if (highs.empty()) {
        std::snprintf(text, sizeof text, "CNT_LO[%u][%u] read 0x%08X, expected a count in %llu..%llu", part, kind,
                      data, static_cast<unsigned long long>(lower), static_cast<unsigned long long>(upper));
        return text;
      }
      capture_valid_ = true;
      capture_index_ = i;
      capture_highs_ = highs;
      return "";
    }

    if (data >> 16) return "CNT_HI reserved bits set";
    if (capture_valid_ && capture_index_ == i) {
      for (uint32_t expected : capture_highs_) {
        if (expected == data) return "";
      }
      std::snprintf(text, sizeof text, "CNT_HI[%u][%u] read 0x%04X, not the upper bits captured by CNT_LO (0x%04X)",
                    part, kind, data, capture_highs_.front());
      return text;
    }
    for (uint64_t value = lower; value <= upper; ++value) {
      if (((value & kMask) >> 32) == data) return "";
    }
    std::snprintf(text, sizeof text, "CNT_HI[%u][%u] read 0x%04X, expected the upper bits of %llu..%llu", part, kind,
                  data, static_cast<unsigned long long>(lower), static_cast<unsigned long long>(upper));
    return text;
  }

  uint64_t certain(uint32_t part, uint32_t kind) const { return certain_[index(part, kind)]; }

  // A value deposited into a quiet counter
  void set(uint32_t part, uint32_t kind, uint64_t value) {
    const unsigned i = index(part, kind);
    certain_[i] = value;
    possible_[i] = value;
    for (auto& entry : history_) entry[i] = value;
  }

 private:
  std::array<uint64_t, kCounters> certain_{};
  std::array<uint64_t, kCounters> possible_{};
  std::deque<std::array<uint64_t, kCounters>> history_;
  std::deque<Incs> recent_;
  bool capture_valid_ = false;
  unsigned capture_index_ = 0;
  std::vector<uint32_t> capture_highs_;
};

// Register map and error log of one build
class RegModel {
 public:
  struct Value {
    uint32_t data;
    uint32_t care;  // bits whose value the specification fixes
  };

  static constexpr uint32_t kBuiltKinds = 0x1FFu;
  static constexpr uint32_t kIrqBits = 0x101FFu;
  static constexpr uint32_t kCountMax = 0xFFFFu;

  explicit RegModel(const Build& build) : build_(build) {
    add_rw(MXL_CTRL, 0x1u, 0);
    add_rw(MXL_XBAR_CTRL, 0xFu, 4);
    add_rw(MXL_PF_CTRL, 0xFF01u, (112u << 8) | 1u);
    add_rw(MXL_MSHR_THRESHOLD, 0x3Fu, 47);
    add_rw(MXL_WR_WATERMARK, 0xFFFFu, (8u << 8) | 16u);
    add_rw(MXL_WR_AGE, 0xFFFu, 512);
    add_rw(MXL_SCRUB_CTRL, 0x1u, 0);
    add_rw(MXL_SCRUB_INTERVAL, 0xFFFFFu, 4096);
    add_rw(MXL_WAY_DISABLE, low_mask(build.ways), 0);
    add_rw(MXL_MAINT_CTRL, 0x73u, 0);
    add_rw(MXL_MAINT_FIRST_LO, 0xFFFFFFC0u, 0);
    add_rw(MXL_MAINT_FIRST_HI, 0xFFu, 0);
    add_rw(MXL_MAINT_LAST_LO, 0xFFFFFFC0u, 0);
    add_rw(MXL_MAINT_LAST_HI, 0xFFu, 0);
    add_rw(MXL_MAINT_PART, 0xFu, 0);
    add_rw(MXL_MAINT_SET_WAY, 0x070F03FFu, 0);
    add_rw(MXL_IRQ_ENABLE, kIrqBits, 0);
    add_rw(MXL_PWR_WAKE, 0xFFFFu, 16);
    const uint32_t quota_reset = build.layout ? 1024u : 16384u;
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      add_rw(MXL_PART_WAYS(part), low_mask(build.ways), low_mask(build.ways));
      add_rw(MXL_PART_CFG(part), (0x3u << 16) | low_mask(build.quota_width), quota_reset);
    }

    // Identification, per build
    constants_[MXL_ID] = MXL_ID_VALUE;
    constants_[MXL_VERSION] = 1u << 8;
    if (build.layout) {
      constants_[MXL_CFG_PORTS] = pack4(1, 1, 2, 16);
      constants_[MXL_CFG_SLICE] = 64u | (16u << 16) | (64u << 24);
      constants_[MXL_CFG_TABLES] = pack4(8, 8, 8, 8);
      constants_[MXL_CFG_INGRESS] = pack4(16, 8, 8, 4);
      constants_[MXL_CFG_MISC] = pack4(4, 4, 40, 0);
    } else {
      constants_[MXL_CFG_PORTS] = pack4(4, 4, 8, 16);
      constants_[MXL_CFG_SLICE] = 1024u | (16u << 16) | (64u << 24);
      constants_[MXL_CFG_TABLES] = pack4(48, 16, 48, 8);
      constants_[MXL_CFG_INGRESS] = pack4(16, 64, 32, 16);
      constants_[MXL_CFG_MISC] = pack4(16, 2, 40, 0);
    }

    // Action registers read 0
    constants_[MXL_CNT_CTRL] = 0;
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      for (uint32_t counter = 0; counter < MXL_CNT_KINDS; ++counter) {
        special_.push_back(MXL_CNT_LO(part, counter));
        special_.push_back(MXL_CNT_HI(part, counter));
      }
    }
    for (uint32_t offset : {MXL_PWR_STATUS, MXL_TRIM_STATUS, MXL_MAINT_STATUS}) special_.push_back(offset);
    for (uint32_t kind = 0; kind < MXL_ERR_KINDS; ++kind) {
      special_.push_back(MXL_ERR_COUNT(kind));
    }
    for (uint32_t offset : {MXL_STATUS, MXL_IRQ_STATUS, MXL_ERR_STATUS, MXL_ERR_ADDR_LO, MXL_ERR_ADDR_HI,
                            MXL_ERR_LOC, MXL_ERR_INFO}) {
      special_.push_back(offset);
    }
    reset();
  }

  const Build& build() const { return build_; }

  void reset() {
    for (auto& [offset, reg] : rw_) reg.value = reg.reset;
    irq_status_ = 0;
    record_ = {};
    record_known_ = true;
    counts_.fill(0);
    init_done_ = false;
    counters_.reset();
    engine_ = {};
    pending_ = 0;
    outstanding_ = false;
    expected_ = {};
    done_ = false;
    wb_error_ = false;
    trim_part_ = 0;
    pf_hold_ = false;
  }

  bool mapped(uint32_t addr) const {
    const uint32_t offset = addr & 0xFFCu;
    if (rw_.count(offset) || constants_.count(offset)) return true;
    for (uint32_t special : special_) {
      if (special == offset) return true;
    }
    return false;
  }

  static bool counter_register(uint32_t addr) {
    const uint32_t offset = addr & 0xFFCu;
    return offset >= MXL_CNT_LO(0, 0) && offset < MXL_CNT_LO(MXL_PARTITIONS, 0) &&
           (offset & 0x3Fu) < 8u * MXL_CNT_KINDS;
  }

  // Offsets that the engine's status decides
  static bool maint_register(uint32_t addr) {
    const uint32_t offset = addr & 0xFFCu;
    return offset == MXL_MAINT_STATUS || offset == MXL_TRIM_STATUS || offset == MXL_PWR_STATUS ||
           offset == MXL_IRQ_STATUS;
  }

  // Writes that BUSY can refuse
  static bool refusable(uint32_t addr, uint32_t data) {
    const uint32_t offset = addr & 0xFFCu;
    return (offset == MXL_MAINT_CTRL && (data >> 31) != 0) || offset == MXL_WAY_DISABLE;
  }

  // Offsets that the error log and interrupt status decide
  static bool log_register(uint32_t addr) {
    const uint32_t offset = addr & 0xFFCu;
    return offset == MXL_IRQ_STATUS || (offset >= MXL_ERR_STATUS && offset <= MXL_ERR_COUNT(MXL_ERR_KINDS - 1));
  }

  std::vector<uint32_t> offsets() const {
    std::vector<uint32_t> all;
    for (uint32_t addr = 0; addr < 0x1000u; addr += 4) {
      if (mapped(addr)) all.push_back(addr);
    }
    return all;
  }

  Value read(uint32_t addr) const {
    const uint32_t offset = addr & 0xFFCu;
    if (auto it = rw_.find(offset); it != rw_.end()) {
      return {it->second.value & it->second.mask, care_of(offset)};
    }
    if (auto it = constants_.find(offset); it != constants_.end()) return {it->second, ~0u};
    if (offset == MXL_STATUS) return {init_done_ ? 1u : 0u, ~0u};
    if (offset == MXL_MAINT_STATUS) return {(busy() ? 1u : 0u) | (done_ ? 2u : 0u) | (wb_error_ ? 4u : 0u), ~0u};
    if (offset == MXL_TRIM_STATUS) {
      const bool trim_busy = pending_ != 0 || (outstanding_ && expected_.scope == kScopeTrim) || engine_.trim;
      return {(trim_busy ? 1u : 0u) | (trim_part_ << 4), trim_busy ? ~0u : ~0xF0u};
    }
    if (offset == MXL_PWR_STATUS) {
      return {(engine_.ways_walked & reg(MXL_WAY_DISABLE)) | (engine_.pwr_down << 16), ~0u};
    }
    if (counter_register(offset)) return {0, 0};
    if (offset == MXL_IRQ_STATUS) return {irq_status_, ~0u};
    if (offset >= MXL_ERR_COUNT(0) && offset <= MXL_ERR_COUNT(MXL_ERR_KINDS - 1)) {
      return {counts_[(offset - MXL_ERR_COUNT(0)) / 4], ~0u};
    }

    // Only VALID is defined after a clear, so the record fields are not compared
    const uint32_t record_care = record_known_ ? ~0u : 0u;
    switch (offset) {
      case MXL_ERR_STATUS:
        return {(record_.valid ? 1u : 0u) | (record_.kind << 8), record_known_ ? ~0u : ~0xF00u};
      case MXL_ERR_ADDR_LO:
        return {record_.addr_lo, record_care};
      case MXL_ERR_ADDR_HI:
        return {record_.addr_hi, record_care};
      case MXL_ERR_LOC:
        return {record_.loc, record_care};
      case MXL_ERR_INFO:
        return {record_.info, record_care};
      default:
        return {0, ~0u};
    }
  }

  bool refused(uint32_t addr, uint32_t data) const { return refusable(addr, data) && busy(); }

  void write(uint32_t addr, uint32_t data) {
    const uint32_t offset = addr & 0xFFCu;
    if (refused(addr, data)) return;
    if (offset == MXL_MAINT_CTRL && (data >> 31) != 0) {
      const uint32_t op = data & 0x3u;
      const uint32_t scope = (data >> 4) & 0x7u;
      if (op == 0 || scope > 3) return;  // malformed START is ignored
      start_request(op, scope);
    }
    if (offset == MXL_WAY_DISABLE) {
      const uint32_t added = data & low_mask(build_.ways) & ~reg(MXL_WAY_DISABLE);
      if (added != 0) {
        MaintRequest request;
        request.op = MXL_MAINT_OP_CLEAN_INVALIDATE;
        request.scope = kScopeWayDisable;
        request.ways = added;
        outstanding_ = true;
        expected_ = request;
      }
    }
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      const uint32_t quota_mask = low_mask(build_.quota_width);
      if (offset == MXL_PART_WAYS(part) && (reg(offset) & ~data & low_mask(build_.ways)) != 0) {
        pending_ |= 1u << part;
      }
      if (offset == MXL_PART_CFG(part) && (data & quota_mask) < (reg(offset) & quota_mask)) pending_ |= 1u << part;
    }
    if (offset == MXL_CNT_CTRL && (data & 1u)) counters_.clear();
    if (offset == MXL_MAINT_STATUS) {
      if (data & 2u) done_ = false;
      if (data & 4u) wb_error_ = false;
    }
    if (auto it = rw_.find(offset); it != rw_.end()) {
      it->second.value = data & it->second.mask;
      return;
    }
    if (offset == MXL_IRQ_STATUS) {
      irq_status_ &= ~data;
      return;
    }
    if (offset == MXL_ERR_STATUS) {
      if (data & 1u) {
        record_.valid = false;
        record_known_ = false;
      }
      if (data >> 31) counts_.fill(0);
    }
  }

  // Reports of one cycle, lowest slice first
  void errors(const std::vector<std::pair<unsigned, ErrorReport>>& reports) {
    for (const auto& [slice, report] : reports) {
      if (counts_[report.kind] < kCountMax) ++counts_[report.kind];
      if ((kBuiltKinds >> report.kind) & 1u) irq_status_ |= 1u << report.kind;
      if (!record_.valid) capture(slice, report);
    }
  }

  void set_init_done(bool done) { init_done_ = done; }

  // MAINTENANCE
  bool busy() const { return pending_ != 0 || outstanding_ || engine_.active; }
  EngineState& engine() { return engine_; }
  uint32_t pending() const { return pending_; }
  bool outstanding() const { return outstanding_; }

  // A request the design issued. Returns an empty string or the fault.
  std::string issued(const MaintRequest& request, uint32_t new_pending) {
    if (request.scope == kScopeTrim) {
      const uint32_t part = request.part;
      const uint32_t older = pending_ & ~new_pending;
      if (outstanding_) return "trim issued while another request waits: " + request.text();
      if (engine_.active) return "trim issued while the engine is busy: " + request.text();
      if (!((pending_ >> part) & 1u)) return "trim of a partition without a pending trim: " + request.text();
      if ((older & ((1u << part) - 1u)) != 0) return "trim issued ahead of a lower pending partition: " + request.text();
      MaintRequest expected;
      expected.op = MXL_MAINT_OP_CLEAN_INVALIDATE;
      expected.scope = kScopeTrim;
      expected.part = part;
      if (!(request == expected)) return "malformed trim request: " + request.text();
      pending_ &= ~(1u << part);
      trim_part_ = part;
      expected_ = request;
      outstanding_ = true;
      return "";
    }
    if (!outstanding_) return "request issued without a START or way-disable write: " + request.text();
    if (!(request == expected_)) return "request " + request.text() + ", expected " + expected_.text();
    return "";
  }

  // Handshake: the engine has the request
  void taken() {
    outstanding_ = false;
    engine_.active = true;
    engine_.trim = expected_.scope == kScopeTrim;
  }
  const MaintRequest& expected_request() const { return expected_; }

  void engine_done(bool pulse_done) {
    engine_.active = false;
    engine_.trim = false;
    pf_hold_ = false;
    if (pulse_done) {
      done_ = true;
      irq_status_ |= 1u << MXL_IRQ_MAINT_DONE_BIT;
    }
  }
  void engine_wb_error() { wb_error_ = true; }

  CounterModel& counters() { return counters_; }

  bool irq() const { return (irq_status_ & rw_.at(MXL_IRQ_ENABLE).value) != 0; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t count(unsigned kind) const { return counts_[kind]; }
  bool record_valid() const { return record_.valid; }

  Broadcast broadcast() const {
    Broadcast cfg;
    cfg.hash_plain = reg(MXL_CTRL) & 1u;
    cfg.way_disable = reg(MXL_WAY_DISABLE);
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      cfg.way_mask[part] = reg(MXL_PART_WAYS(part));
      cfg.quota[part] = reg(MXL_PART_CFG(part)) & low_mask(build_.quota_width);
      cfg.insert[part] = (reg(MXL_PART_CFG(part)) >> 16) & 0x3u;
    }
    cfg.pf_enable = (reg(MXL_PF_CTRL) & 1u) && !pf_hold_;
    cfg.pf_distance = (reg(MXL_PF_CTRL) >> 8) & 0xFFu;
    cfg.mshr_threshold = reg(MXL_MSHR_THRESHOLD);
    cfg.wr_high = reg(MXL_WR_WATERMARK) & 0xFFu;
    cfg.wr_low = (reg(MXL_WR_WATERMARK) >> 8) & 0xFFu;
    cfg.wr_age = reg(MXL_WR_AGE);
    cfg.scrub_enable = reg(MXL_SCRUB_CTRL) & 1u;
    cfg.scrub_interval = reg(MXL_SCRUB_INTERVAL);
    cfg.age_limit = reg(MXL_XBAR_CTRL);
    cfg.pwr_wake = reg(MXL_PWR_WAKE);
    return cfg;
  }

  // Bits that a write can change, for the access-type walk
  uint32_t writable(uint32_t addr) const {
    auto it = rw_.find(addr & 0xFFCu);
    return it == rw_.end() ? 0u : it->second.mask;
  }
  uint32_t reset_value(uint32_t addr) const {
    auto it = rw_.find(addr & 0xFFCu);
    return it == rw_.end() ? 0u : it->second.reset;
  }

 private:
  struct Rw {
    uint32_t mask;
    uint32_t reset;
    uint32_t value;
  };

  struct Record {
    bool valid = false;
    uint32_t kind = 0;
    uint32_t addr_lo = 0;
    uint32_t addr_hi = 0;
    uint32_t loc = 0;
    uint32_t info = 0;
  };

  static uint32_t pack4(uint32_t b0, uint32_t b1, uint32_t b2, uint32_t b3) {
    return b0 | (b1 << 8) | (b2 << 16) | (b3 << 24);
  }

  void add_rw(uint32_t offset, uint32_t mask, uint32_t reset) { rw_[offset] = {mask, reset, reset}; }
  uint32_t reg(uint32_t offset) const { return rw_.at(offset).value; }

  // The layout build narrows SET and SLICE of MAINT_SET_WAY by an undocumented amount, so those bits are not
  // compared
  uint32_t care_of(uint32_t offset) const {
    if (offset != MXL_MAINT_SET_WAY || !build_.layout) return ~0u;
    const uint32_t set_loose = 0x3FFu & ~low_mask(build_.set_width);
    const uint32_t slice_loose = (0x7u & ~low_mask(build_.slice_width)) << 24;
    return ~(set_loose | slice_loose);
  }

  void capture(unsigned slice, const ErrorReport& report) {
    const unsigned kind = report.kind;
    const bool has_address = kind != MXL_ERR_KIND_TAG_PARITY;
    const bool has_half = kind <= MXL_ERR_KIND_POISON_FULL;
    const bool has_way = kind <= MXL_ERR_KIND_ECC_DIRTY_UNCORR || kind == MXL_ERR_KIND_TAG_PARITY;
    const bool has_syndrome = kind <= MXL_ERR_KIND_ECC_DIRTY_UNCORR;
    const bool has_resp = kind >= MXL_ERR_KIND_FILL_RESP;

    record_.valid = true;
    record_known_ = true;
    record_.kind = kind;
    record_.addr_lo = 0;
    record_.addr_hi = 0;
    if (has_address) {
      record_.addr_lo = static_cast<uint32_t>(report.line & 0x3FFFFFFu) << 6;
      if (has_half) record_.addr_lo |= (report.half & 1u) << 5;
      record_.addr_hi = static_cast<uint32_t>(report.line >> 26) & 0xFFu;
    }
    record_.loc = (report.set & low_mask(build_.set_width)) | (slice << 24);
    if (has_way) record_.loc |= (report.way & low_mask(build_.way_width)) << 16;
    if (has_half) record_.loc |= (report.half & 1u) << 28;
    record_.info = 0;
    if (has_syndrome) record_.info |= report.syndrome & 0x3FFu;
    if (has_resp) record_.info |= (report.resp & 0x3u) << 16;
  }

  static constexpr unsigned MXL_IRQ_MAINT_DONE_BIT = 16;

  void start_request(uint32_t op, uint32_t scope) {
    MaintRequest request;
    request.op = op;
    request.scope = scope;
    request.first = (static_cast<uint64_t>(reg(MXL_MAINT_FIRST_HI)) << 26) | (reg(MXL_MAINT_FIRST_LO) >> 6);
    request.last = (static_cast<uint64_t>(reg(MXL_MAINT_LAST_HI)) << 26) | (reg(MXL_MAINT_LAST_LO) >> 6);
    request.part = reg(MXL_MAINT_PART);
    request.set = reg(MXL_MAINT_SET_WAY) & low_mask(build_.set_width);
    request.way = (reg(MXL_MAINT_SET_WAY) >> 16) & 0xFu;
    request.slice = (reg(MXL_MAINT_SET_WAY) >> 24) & low_mask(build_.slice_width);
    outstanding_ = true;
    expected_ = request;
    // An invalidating operation of scope all holds the prefetches off until it completes
    if (scope == MXL_MAINT_SCOPE_ALL && (op == MXL_MAINT_OP_INVALIDATE || op == MXL_MAINT_OP_CLEAN_INVALIDATE)) {
      pf_hold_ = true;
    }
  }

  Build build_;
  CounterModel counters_;
  EngineState engine_;
  uint32_t pending_ = 0;
  bool outstanding_ = false;
  MaintRequest expected_;
  bool done_ = false;
  bool wb_error_ = false;
  uint32_t trim_part_ = 0;
  bool pf_hold_ = false;
  std::map<uint32_t, Rw> rw_;
  std::map<uint32_t, uint32_t> constants_;
  std::vector<uint32_t> special_;
  uint32_t irq_status_ = 0;
  Record record_;
  bool record_known_ = true;
  std::array<uint32_t, MXL_ERR_KINDS> counts_{};
  bool init_done_ = false;
};

}  // namespace ctrl
