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

struct Arrays {
  std::map<int, const mxl::RamInstance *> tags;                    // by slice
  std::map<std::pair<int, int>, const mxl::RamInstance *> data;     // by slice and half
  std::string problem;
};

int index_after(const std::string &name, const char *word) {
  std::smatch match;
  std::regex pattern(std::string(word) + R"([A-Za-z_]*\[(\d+)\])");
  if (std::regex_search(name, match, pattern)) return std::stoi(match[1]);
  return -1;
}

// The tag rows and data words are found by geometry and by name, because the
// specification names neither the arrays nor the tag entry layout
Arrays find_arrays() {
  Arrays arrays;
  for (auto &ram : mxl::ram_list()) {
    std::string lower = ram.name;
    std::transform(lower.begin(), lower.end(), lower.begin(), ::tolower);
    int slice = index_after(lower, "slice");
    if (ram.depth == unsigned(kSets) && ram.width == unsigned(kWays * kEntryBits) && lower.find("tag") != std::string::npos)
      arrays.tags[slice] = &ram;
    if (ram.depth == unsigned(kSets * kWays) && ram.width >= 256 && lower.find("data") != std::string::npos)
      arrays.data[{slice, index_after(lower, "half")}] = &ram;
  }
  if (arrays.tags.size() != 8 || arrays.tags.count(-1))
    arrays.problem = "no set of eight tag arrays of 1,024 rows by 448 bits with a slice index in the name";
  else if (arrays.data.size() != 16)
    arrays.problem = "no set of sixteen data arrays of 16,384 words with slice and half indices in the name";
  return arrays;
}

struct Entry {
  bool valid, dirty;
  int part;
  uint32_t tag;
  uint32_t raw;
};

// Entry layout taken as {valid, dirty, part, tag, parity} from the top bit
Entry decode(const std::vector<uint32_t> &row, int way) {
  uint32_t raw = 0;
  for (int b = 0; b < kEntryBits; b++) {
    int bit = way * kEntryBits + b;
    raw |= ((row[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return {bool((raw >> 27) & 1), bool((raw >> 26) & 1), int((raw >> 22) & 15), (raw >> 1) & 0x1FFFFF, raw};
}

uint64_t rebuild(uint32_t tag, uint32_t set, int slice, bool plain) {
  uint64_t addr = (uint64_t(tag) << 19) | (uint64_t(set) << 9);
  int fold = plain ? 0 : slice_of(addr, false);
  return addr | (uint64_t(slice ^ fold) << 6);
}

}  // namespace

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
    Entry entry = decode(row, way);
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

uint64_t Env::top_plusarg(const char *name, uint64_t fallback) const {
  std::string match = context->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.compare(0, prefix.size(), prefix) != 0) return fallback;
  return std::stoull(match.substr(prefix.size()), nullptr, 0);
}

// Memory with the dirty lines of the cache laid over it must equal the model;
// no line is valid in two ways and no partition holds a way outside its mask
void Env::end_of_test(bool require_arrays) {
  model.collapse(cycle_);

  std::map<uint64_t, std::array<uint8_t, kLineBytes>> dirty;
  bool overlay = double_build;
  if (!double_build) {
    Arrays arrays = find_arrays();
    if (!arrays.problem.empty()) {
      Log::info("INVARIANTS NOT RUN: %s (%zu RAMs registered)", arrays.problem.c_str(), mxl::ram_list().size());
      if (require_arrays) Log::error("invariant check could not run");
    } else {
      overlay = true;
      uint64_t valid_lines = 0;
      std::vector<uint32_t> masks(16);
      for (int p = 0; p < 16; p++) masks[p] = apb_read(0x100 + 8 * p) & 0xFFFF;
      for (auto &[slice, ram] : arrays.tags) {
        for (uint32_t set = 0; set < ram->depth; set++) {
          auto row = mxl::ram_read(*ram, set);
          std::set<uint32_t> seen;
          for (int way = 0; way < kWays; way++) {
            Entry entry = decode(row, way);
            if (!entry.valid) continue;
            valid_lines++;
            if (__builtin_popcount(entry.raw) & 1)
              Log::error("slice %d set %u way %d: tag entry 0x%07x fails parity", slice, set, way, entry.raw);
            if (!seen.insert(entry.tag).second)
              Log::error("slice %d set %u: tag 0x%x valid in two ways", slice, set, entry.tag);
            if (!((masks[entry.part] >> way) & 1))
              Log::error("slice %d set %u way %d: line of partition %d outside its way mask 0x%04x", slice, set, way,
                         entry.part, masks[entry.part]);
            if (!entry.dirty) continue;
            uint64_t line = line_of(rebuild(entry.tag, set, slice, hash_plain));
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
      }
      Log::info("invariants: %llu valid lines, %zu dirty", (unsigned long long)valid_lines, dirty.size());
    }
  }
  if (!overlay) return;

  uint64_t compared = 0, ambiguous = 0, bad = 0;
  for (uint64_t line : model.touched_lines()) {
    auto it = dirty.find(line);
    for (int b = 0; b < kLineBytes; b++) {
      uint64_t addr = line * kLineBytes + b;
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
  Log::info("end of test: %llu bytes compared, %llu with more than one legal value", (unsigned long long)compared,
            (unsigned long long)ambiguous);
}

#ifdef MXL_TB_DOUBLE
// The test double has no RAM models, so nothing registers and these exports
// are never called
extern "C" unsigned int mxl_ram_peek(unsigned int, unsigned int) { return 0; }
extern "C" void mxl_ram_poke(unsigned int, unsigned int, unsigned int) {}
#endif
