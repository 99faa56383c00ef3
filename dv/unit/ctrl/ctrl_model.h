#pragma once

#include <array>
#include <cstdint>
#include <map>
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
};

// Register map and error log of one build
class RegModel {
 public:
  struct Value {
    uint32_t data;
    uint32_t care;  // bits whose value the specification fixes
  };

  static constexpr uint32_t kBuiltKinds = 0x1E7u;  // kinds 0, 1, 2, 5, 6, 7, 8
  static constexpr uint32_t kIrqBits = 0x101FFu;
  static constexpr uint32_t kCountMax = 0xFFFFu;

  explicit RegModel(const Build& build) : build_(build) {
    add_rw(MXL_CTRL, 0x1u, 0);
    add_rw(MXL_XBAR_CTRL, 0xFu, 4);
    add_rw(MXL_PF_CTRL, 0xFF01u, (96u << 8) | 1u);
    add_rw(MXL_MSHR_THRESHOLD, 0x3Fu, 44);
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
    const uint32_t quota_reset = build.layout ? 1024u : 16384u;
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      add_rw(MXL_PART_WAYS(part), low_mask(build.ways), low_mask(build.ways));
      add_rw(MXL_PART_CFG(part), (0x3u << 16) | low_mask(build.quota_width), quota_reset);
    }

    // Identification, per build
    constants_[MXL_ID] = MXL_ID_VALUE;
    constants_[MXL_VERSION] = 1u << 8;
    if (build.layout) {
      constants_[MXL_CFG_PORTS] = pack4(2, 1, 2, 16);
      constants_[MXL_CFG_SLICE] = 64u | (16u << 16) | (64u << 24);
      constants_[MXL_CFG_TABLES] = pack4(16, 8, 16, 8);
      constants_[MXL_CFG_INGRESS] = pack4(16, 16, 16, 4);
      constants_[MXL_CFG_MISC] = pack4(8, 4, 40, 0);
    } else {
      constants_[MXL_CFG_PORTS] = pack4(4, 4, 8, 16);
      constants_[MXL_CFG_SLICE] = 1024u | (16u << 16) | (64u << 24);
      constants_[MXL_CFG_TABLES] = pack4(48, 16, 32, 8);
      constants_[MXL_CFG_INGRESS] = pack4(16, 64, 32, 16);
      constants_[MXL_CFG_MISC] = pack4(16, 2, 40, 0);
    }

    // Status of features not built, and action registers, read 0
    for (uint32_t offset : {MXL_PWR_STATUS, MXL_TRIM_STATUS, MXL_MAINT_STATUS, MXL_CNT_CTRL}) {
      constants_[offset] = 0;
    }
    for (uint32_t part = 0; part < MXL_PARTITIONS; ++part) {
      for (uint32_t counter = 0; counter < 4; ++counter) {
        constants_[MXL_CNT_LO(part, counter)] = 0;
        constants_[MXL_CNT_HI(part, counter)] = 0;
      }
    }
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
  }

  bool mapped(uint32_t addr) const {
    const uint32_t offset = addr & 0xFFCu;
    if (rw_.count(offset) || constants_.count(offset)) return true;
    for (uint32_t special : special_) {
      if (special == offset) return true;
    }
    return false;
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

  void write(uint32_t addr, uint32_t data) {
    const uint32_t offset = addr & 0xFFCu;
    if (offset == MXL_MAINT_CTRL && (data >> 31) != 0) {
      const uint32_t op = data & 0x3u;
      const uint32_t scope = (data >> 4) & 0x7u;
      if (op == 0 || scope > 3) return;  // malformed START is ignored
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
    cfg.pf_enable = reg(MXL_PF_CTRL) & 1u;
    cfg.pf_distance = (reg(MXL_PF_CTRL) >> 8) & 0xFFu;
    cfg.mshr_threshold = reg(MXL_MSHR_THRESHOLD);
    cfg.wr_high = reg(MXL_WR_WATERMARK) & 0xFFu;
    cfg.wr_low = (reg(MXL_WR_WATERMARK) >> 8) & 0xFFu;
    cfg.wr_age = reg(MXL_WR_AGE);
    cfg.scrub_enable = reg(MXL_SCRUB_CTRL) & 1u;
    cfg.scrub_interval = reg(MXL_SCRUB_INTERVAL);
    cfg.age_limit = reg(MXL_XBAR_CTRL);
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

  Build build_;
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
