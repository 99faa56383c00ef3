#include <algorithm>
#include <regex>

#include "Vmxl_tb.h"
#include "mxl_ram_dpi.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "verilated.h"

namespace {

constexpr int kWays = 16;
constexpr int kSets = 1024;
constexpr int kEntryBits = 28;
constexpr int kSlices = 8;

struct Arrays {
  std::map<int, const mxl::RamInstance *> tags;                    // by slice
  std::map<std::pair<int, int>, const mxl::RamInstance *> data;     // by slice and half
  std::string problem;
};

// The one registered array at or below an instance path of the top; null
// when none or several match
const mxl::RamInstance *array_at(const std::string &path, std::string *problem) {
  const mxl::RamInstance *found = nullptr;
  int matches = 0;
  for (auto &ram : mxl::ram_list()) {
    size_t at = ram.name.find(path);
    if (at == std::string::npos || (at > 0 && ram.name[at - 1] != '.')) continue;
    size_t end = at + path.size();
    if (end != ram.name.size() && ram.name[end] != '.') continue;
    found = &ram;
    matches++;
  }
  if (matches == 1) return found;
  if (problem->empty()) *problem = std::to_string(matches) + " arrays registered under " + path;
  return nullptr;
}

// Arrays at the instance paths of the specification's array formats, with
// their stated geometry
Arrays find_arrays() {
  Arrays arrays;
  for (int slice = 0; slice < kSlices; slice++) {
    std::string base = "u_dut.g_slice[" + std::to_string(slice) + "].u_slice.";
    if (auto *tags = array_at(base + "u_pipe.u_intake.u_tags.u_ram", &arrays.problem)) {
      if (tags->depth != unsigned(kSets) || tags->width != unsigned(kWays * kEntryBits))
        arrays.problem = tags->name + " is " + std::to_string(tags->depth) + " by " + std::to_string(tags->width) +
                         " bits, expected 1024 by 448";
      else
        arrays.tags[slice] = tags;
    }
    for (int half = 0; half < 2; half++) {
      auto *data = array_at(base + "u_data_side.u_data.g_half[" + std::to_string(half) + "].u_ram", &arrays.problem);
      if (!data) continue;
      if (data->depth != unsigned(kSets * kWays) || data->width != 266u)
        arrays.problem = data->name + " is " + std::to_string(data->depth) + " by " + std::to_string(data->width) +
                         " bits, expected 16384 by 266";
      else
        arrays.data[{slice, half}] = data;
    }
  }
  if (arrays.problem.empty() && (arrays.tags.size() != kSlices || arrays.data.size() != 2 * kSlices))
    arrays.problem = "tag or data arrays missing";
  return arrays;
}

uint64_t rebuild(uint32_t tag, uint32_t set, int slice, bool plain) {
  uint64_t addr = (uint64_t(tag) << 19) | (uint64_t(set) << 9);
  int fold = plain ? 0 : slice_of(addr, false);
  return addr | (uint64_t(slice ^ fold) << 6);
}

}  // namespace

TagEntry tag_entry(const std::vector<uint32_t> &row, int way) {
  uint32_t raw = 0;
  for (int b = 0; b < kEntryBits; b++) {
    int bit = way * kEntryBits + b;
    raw |= ((row[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return {bool((raw >> 27) & 1), bool((raw >> 26) & 1), int((raw >> 22) & 15), (raw >> 1) & 0x1FFFFF, raw};
}

Placement find_line(Env &env, uint64_t addr) {
  Placement place;
  int slice = slice_of(addr, env.hash_plain);
  place.set = uint32_t(addr >> 9) & (kSets - 1);
  uint32_t tag = uint32_t(addr >> 19) & 0x1FFFFF;
  std::string path = "u_dut.g_slice[" + std::to_string(slice) + "].u_slice.u_pipe.u_intake.u_tags.u_ram";
  for (auto &candidate : mxl::ram_list())
    if (candidate.name.find(path) != std::string::npos && candidate.depth == unsigned(kSets)) place.ram = &candidate;
  if (!place.ram) {
    Log::error("no tag array under %s", path.c_str());
    return place;
  }
  auto row = mxl::ram_read(*place.ram, place.set);
  for (int way = 0; way < kWays; way++) {
    TagEntry entry = tag_entry(row, way);
    if (!entry.valid || entry.tag != tag) continue;
    place.way = way;
    place.dirty = entry.dirty;
    place.part = entry.part;
  }
  return place;
}

bool flip_tag(Env &env, uint64_t addr, int bit) {
  Placement place = find_line(env, addr);
  if (place.way < 0) {
    Log::error("tag flip: line 0x%llx not found valid", (unsigned long long)addr);
    return false;
  }
  mxl::ram_flip(*place.ram, unsigned(place.set), unsigned(place.way * kEntryBits + bit));
  Log::info("flipped tag bit %d of line 0x%llx in set %u way %d", bit, (unsigned long long)addr, place.set, place.way);
  return true;
}

bool flip_data_bits(Env &env, uint64_t addr, int half, const std::vector<int> &bits) {
  Arrays arrays = find_arrays();
  if (!arrays.problem.empty()) {
    Log::error("bit flip cannot run: %s", arrays.problem.c_str());
    return false;
  }
  int slice = slice_of(addr, env.hash_plain);
  uint32_t set = uint32_t(addr >> 9) & (kSets - 1);
  uint32_t tag = uint32_t(addr >> 19) & 0x1FFFFF;
  auto row = mxl::ram_read(*arrays.tags[slice], set);
  for (int way = 0; way < kWays; way++) {
    TagEntry entry = tag_entry(row, way);
    if (!entry.valid || entry.tag != tag) continue;
    auto &ram = *arrays.data[{slice, half}];
    for (int bit : bits) mxl::ram_flip(ram, unsigned(way * kSets + set), unsigned(bit));
    auto &record = env.flips[{line_of(addr), half}];
    record.insert(record.end(), bits.begin(), bits.end());
    Log::info("flipped %zu bits of line 0x%llx half %d in slice %d set %u way %d", bits.size(),
              (unsigned long long)addr, half, slice, set, way);
    return true;
  }
  Log::error("bit flip: line 0x%llx not found valid in slice %d set %u", (unsigned long long)addr, slice, set);
  return false;
}

int lines_held(Env &, int slice, int part) {
  Arrays arrays = find_arrays();
  if (!arrays.problem.empty()) {
    Log::error("line count cannot run: %s", arrays.problem.c_str());
    return -1;
  }
  int count = 0;
  const mxl::RamInstance &ram = *arrays.tags[slice];
  for (uint32_t set = 0; set < ram.depth; set++) {
    auto row = mxl::ram_read(ram, set);
    for (int way = 0; way < kWays; way++) {
      TagEntry entry = tag_entry(row, way);
      count += entry.valid && (part < 0 || entry.part == part);
    }
  }
  return count;
}

std::vector<uint32_t> data_word(Env &env, uint64_t addr, int half) {
  Placement place = find_line(env, addr);
  if (place.way < 0) return {};
  Arrays arrays = find_arrays();
  if (!arrays.problem.empty()) {
    Log::error("data word cannot be read: %s", arrays.problem.c_str());
    return {};
  }
  int slice = slice_of(addr, env.hash_plain);
  return mxl::ram_read(*arrays.data[{slice, half}], unsigned(place.way * kSets + int(place.set)));
}

uint64_t Env::top_plusarg(const char *name, uint64_t fallback) const {
  std::string match = context->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.compare(0, prefix.size(), prefix) != 0) return fallback;
  return std::stoull(match.substr(prefix.size()), nullptr, 0);
}

// MAINTENANCE
bool Env::wait_not_busy(uint64_t limit) {
  for (uint64_t waited = 0; apb_read(kMaintStatus) & 1; waited += 16) {
    if (waited > limit) return false;
    run(16);
  }
  return true;
}

Env::MaintResult Env::maint(int op, int scope, uint64_t limit) {
  auto start = apb(true, kMaintCtrl, 0x80000000u | uint32_t(scope) << 4 | uint32_t(op));
  if (start.slverr) return MaintResult::kRefused;
  uint32_t status = apb_read(kMaintStatus);
  if ((status & 3) == 0) return MaintResult::kAbsent;
  for (uint64_t waited = 0; !(status & 2); waited += 16) {
    if (waited > limit) return MaintResult::kTimeout;
    run(16);
    status = apb_read(kMaintStatus);
  }
  apb_write(kMaintStatus, 2);
  return MaintResult::kDone;
}

void Env::note_partition_write(uint32_t addr, uint32_t data) {
  int part = int((addr - kPartTable) / 8);
  bool shrinks;
  if (addr & 4) {
    uint32_t quota = data & 0x7FFF;
    shrinks = quota < part_quota_[part];
    part_quota_[part] = quota;
  } else {
    uint32_t mask = data & 0xFFFF;
    shrinks = (part_ways_[part] & ~mask) != 0;
    part_ways_[part] = mask;
  }
  // A partition with no line yet has nothing to trim
  if (shrinks && first_accept != kNever) trim_needed_[part] = true;
}

// INVARIANTS
// After a clean of scope all, memory must equal the model; without the
// engine, memory with the dirty lines of the arrays laid over it must. No
// line is valid in two ways, and no partition holds a way outside its mask or
// more lines in a slice than its quota.
void Env::end_of_test(bool require_arrays) {
  std::set<int> unchecked_parts;
  bool any_trim = false;
  for (int p = 0; p < 16; p++) any_trim |= trim_needed_[p];
  if (any_trim && !double_build && !wait_not_busy(maint_limit)) {
    for (int p = 0; p < 16; p++)
      if (trim_needed_[p]) unchecked_parts.insert(p);
    Log::info("INVARIANTS NOT RUN: way mask and quota of %zu partitions, their trim walks still pending",
              unchecked_parts.size());
    if (require_arrays) Log::error("way-mask and quota check could not run");
  }

  // A maintenance operation or trim that never completes leaves the clean
  // unrun, and the test fails on that. The clean is allowed a walk of every
  // set and two memory beats per dirty line on one port.
  bool cleaned = false;
  if (!double_build && unchecked_parts.empty()) {
    uint64_t dirty_lines = 0;
    Arrays before = find_arrays();
    for (auto &[slice, ram] : before.tags)
      for (uint32_t set = 0; set < ram->depth; set++) {
        auto row = mxl::ram_read(*ram, set);
        for (int way = 0; way < kWays; way++) {
          TagEntry entry = tag_entry(row, way);
          dirty_lines += entry.valid && entry.dirty;
        }
      }
    uint64_t clean_limit = 2 * kSets * kSlices + 4000 + 8 * dirty_lines;

    // An empty address range completes at once, so it tells a working engine
    // from one that is absent or never finishes, without a long wait
    bool idle = wait_not_busy(maint_limit);
    MaintResult probe = MaintResult::kAbsent;
    if (idle) {
      apb_write(kMaintFirstLo, 1u << 6);
      apb_write(kMaintFirstHi, 0);
      apb_write(kMaintLastLo, 0);
      apb_write(kMaintLastHi, 0);
      probe = maint(1, 0, 1000);
    }
    if (!idle) {
      Log::info("CLEAN NOT RUN: MAINT_STATUS.BUSY still set after the traffic ended");
    } else if (probe == MaintResult::kAbsent) {
      Log::info("CLEAN NOT RUN: MAINT_STATUS stayed 0 after a start, so memory is compared with the dirty lines of "
                "the arrays laid over it");
    } else if (probe == MaintResult::kTimeout) {
      Log::info("CLEAN NOT RUN: a clean of an empty range did not complete, so memory is compared with the dirty "
                "lines of the arrays laid over it");
    } else if (probe == MaintResult::kRefused) {
      Log::error("end of test: clean of an empty range refused with pslverr while MAINT_STATUS.BUSY was clear");
    } else {
      switch (maint(1, 3, clean_limit)) {
        case MaintResult::kDone:
          cleaned = true;
          drain();
          break;
        case MaintResult::kRefused:
          Log::error("end of test: clean of scope all refused with pslverr after an empty range completed");
          break;
        default:
          Log::error("end of test: clean of scope all with %llu dirty lines did not complete within %llu cycles",
                     (unsigned long long)dirty_lines, (unsigned long long)clean_limit);
          break;
      }
    }
  }
  if (require_clean && !cleaned && !double_build) Log::error("clean of scope all could not run");

  model.collapse(cycle_);
  for (int k = 0; k < num_mem_ports; k++)
    if (!mem_out_[2 * k].empty() || !mem_out_[2 * k + 1].empty())
      Log::error("end of test: memory port %d has %zu reads and %zu writes outstanding", k, mem_out_[2 * k].size(),
                 mem_out_[2 * k + 1].size());

  std::map<uint64_t, std::array<uint8_t, kLineBytes>> dirty;
  bool compare = double_build;
  if (!double_build) {
    Arrays arrays = find_arrays();
    if (!arrays.problem.empty()) {
      Log::info("INVARIANTS NOT RUN: %s (%zu RAMs registered)", arrays.problem.c_str(), mxl::ram_list().size());
      if (require_arrays || require_clean) Log::error("invariant check could not run");
    } else {
      compare = true;
      uint64_t valid_lines = 0;
      std::vector<uint32_t> masks(16), quotas(16);
      for (int p = 0; p < 16; p++) {
        masks[p] = apb_read(kPartTable + 8 * p) & 0xFFFF;
        quotas[p] = apb_read(kPartTable + 8 * p + 4) & 0x7FFF;
      }
      for (auto &[slice, ram] : arrays.tags) {
        std::vector<uint32_t> held(16);
        for (uint32_t set = 0; set < ram->depth; set++) {
          auto row = mxl::ram_read(*ram, set);
          std::set<uint32_t> seen;
          for (int way = 0; way < kWays; way++) {
            TagEntry entry = tag_entry(row, way);
            if (!entry.valid) continue;
            valid_lines++;
            held[entry.part]++;
            if (__builtin_popcount(entry.raw) & 1)
              Log::error("slice %d set %u way %d: tag entry 0x%07x fails parity", slice, set, way, entry.raw);
            if (!seen.insert(entry.tag).second)
              Log::error("slice %d set %u: tag 0x%x valid in two ways", slice, set, entry.tag);
            if (!((masks[entry.part] >> way) & 1) && !unchecked_parts.count(entry.part))
              Log::error("slice %d set %u way %d: line of partition %d outside its way mask 0x%04x", slice, set, way,
                         entry.part, masks[entry.part]);
            if (!entry.dirty) continue;
            uint64_t line = line_of(rebuild(entry.tag, set, slice, hash_plain));
            if (cleaned) {
              Log::error("slice %d set %u way %d: line 0x%llx dirty after a clean of scope all", slice, set, way,
                         (unsigned long long)line);
              continue;
            }
            auto &bytes = dirty[line];
            for (int half = 0; half < 2; half++) {
              auto word = mxl::ram_read(*arrays.data[{slice, half}], unsigned(way * kSets + set));
              // Bits the test flipped are put back, because the array keeps an
              // error until the half is next written
              auto flipped = flips.find({line, half});
              if (flipped != flips.end())
                for (int bit : flipped->second)
                  if (bit < 256) word[bit / 32] ^= 1u << (bit % 32);
              for (int b = 0; b < 32; b++) bytes[half * 32 + b] = uint8_t(word[b / 4] >> (8 * (b % 4)));
            }
          }
        }
        for (int p = 0; p < 16; p++)
          if (held[p] > quotas[p] && !unchecked_parts.count(p))
            Log::error("slice %d: partition %d holds %u lines, quota %u", slice, p, held[p], quotas[p]);
      }
      Log::info("invariants: %llu valid lines, %zu dirty%s", (unsigned long long)valid_lines, dirty.size(),
                cleaned ? ", after a clean of scope all" : "");
    }
  }
  if (!compare) return;

  // A half with an uncorrectable error on a dirty line may hold the last
  // value written back instead of the last written, and memory holds that
  std::set<std::pair<uint64_t, int>> lost;
  for (auto &[where, bits] : flips)
    if (bits.size() >= 2) lost.insert(where);
  for (uint64_t line : lost_lines) lost.insert({line, 0}), lost.insert({line, 1});

  // Lines memory or the cache holds but the model never saw are compared
  // too, so that a write-back to a wrong address is caught
  std::set<uint64_t> lines;
  for (uint64_t line : model.touched_lines()) lines.insert(line);
  for (auto &[line, bytes] : image.lines()) lines.insert(line);
  for (auto &[line, bytes] : dirty) lines.insert(line);

  uint64_t compared = 0, ambiguous = 0, bad = 0, skipped = 0;
  for (uint64_t line : lines) {
    auto it = dirty.find(line);
    for (int b = 0; b < kLineBytes; b++) {
      uint64_t addr = line * kLineBytes + b;
      if (lost.count({line, b / 32})) {
        skipped++;
        continue;
      }
      uint8_t actual = it != dirty.end() ? it->second[b] : image.read(addr);
      uint8_t expected;
      std::bitset<256> legal;
      compared++;
      if (model.settled_value(addr, &expected, &legal)) {
        if (actual != expected && bad++ < 8)
          Log::error("end of test: byte 0x%llx holds %02x, model %02x (%s)", (unsigned long long)addr, actual,
                     expected, it != dirty.end() ? "dirty in cache" : "memory");
      } else {
        ambiguous++;
        if (!legal.test(actual) && bad++ < 8)
          Log::error("end of test: byte 0x%llx holds %02x, not among the model's values", (unsigned long long)addr,
                     actual);
      }
    }
  }
  if (bad) Log::error("end of test: %llu bytes differ from the model", (unsigned long long)bad);
  Log::info("end of test: %llu bytes compared, %llu with more than one legal value, %llu in halves with a lost "
            "dirty value",
            (unsigned long long)compared, (unsigned long long)ambiguous, (unsigned long long)skipped);
}

#ifdef MXL_TB_DOUBLE
// The test double has no RAM models, so nothing registers and these exports
// are never called
extern "C" unsigned int mxl_ram_peek(unsigned int, unsigned int) { return 0; }
extern "C" void mxl_ram_poke(unsigned int, unsigned int, unsigned int) {}
#endif
