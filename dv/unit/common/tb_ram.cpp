#include <array>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_ram.h"
#include "tb_util.h"

// MXL_TILED builds this test on the macro tiling that synthesis reads, where
// the contents cannot be reached through DPI-C.
#ifndef MXL_TILED
#include "mxl_ram_dpi.h"
#endif

namespace {

constexpr unsigned kNumSp = 5;
constexpr unsigned kNumRf = 9;
constexpr unsigned kSlotWords = 20;
constexpr std::array<unsigned, kNumSp> kSpDepth = {16384, 1024, 64, 600, 16384};
constexpr std::array<unsigned, kNumSp> kSpWidth = {266, 448, 32, 70, 266};
constexpr std::array<bool, kNumSp> kSpCmdReg = {false, false, false, false, true};
constexpr std::array<unsigned, kNumRf> kRfDepth = {48, 1024, 16, 64, 32, 48, 1024, 64, 256};
constexpr std::array<unsigned, kNumRf> kRfWidth = {576, 16, 580, 256, 100, 576, 16, 256, 100};
constexpr std::array<bool, kNumRf> kRfCmdReg = {false, false, false, false, false, true, true, true, true};
constexpr unsigned kReadLatency = 2;

using Word = std::vector<uint32_t>;

struct Phase {
  double read_probability;
  double write_probability;
  double hot_probability;  // address drawn from a small window
};

constexpr std::array<Phase, 6> kPhases = {{
    {0.5, 0.5, 0.8},
    {0.9, 0.3, 0.5},
    {0.3, 0.9, 0.2},
    {1.0, 1.0, 0.9},
    {0.6, 0.6, 0.0},
    {0.03, 0.5, 0.9},  // sparse reads, so the output is held for tens of cycles
}};
constexpr uint64_t kPhaseCycles = 5000;

// Reference memory with the read pipeline of a wrapper
class RamRef {
 public:
  RamRef(std::string name, unsigned depth, unsigned width)
      : name(std::move(name)), depth(depth), width(width), words((width + 31) / 32),
        mem(depth, Word(words, 0)), known(depth, false) {}

  Word mask(Word word) const {
    if (width % 32 != 0) word.back() &= (1u << (width % 32)) - 1;
    return word;
  }

  void issue_read(unsigned addr, uint64_t cycle) {
    pipeline.push_back({cycle + kReadLatency, mem[addr], known[addr]});
  }

  void write(unsigned addr, const Word& word) {
    mem[addr] = mask(word);
    known[addr] = true;
  }

  // Moves every read due by this cycle to the output register.
  void advance(uint64_t cycle) {
    while (!pipeline.empty() && pipeline.front().due <= cycle) {
      held = pipeline.front().value;
      held_known = pipeline.front().known;
      pipeline.pop_front();
    }
  }

  // Reset drops the reads that have not reached the output register, a
  // registered command, and a write still held in front of the macros.
  void reset() {
    pipeline.clear();
    command = {};
    if (late_write.valid) {
      mem[late_write.addr] = late_write.old_word;
      known[late_write.addr] = late_write.old_known;
    }
    late_write = {};
    if (write_late) held_known = false;
  }

  // A register file whose commands are registered at the macros writes a
  // cycle later, so a reset in that cycle loses the write. Its output passes
  // the macro word in the cycle it arrives and holds it only from the next
  // edge, so the word held across a reset is not defined.
  struct LateWrite {
    bool valid = false;
    unsigned addr = 0;
    Word old_word;
    bool old_known = false;
  };
  bool write_late = false;
  LateWrite late_write;

  // With a registered command the array acts a cycle after the command, and
  // a write takes the data of that later cycle.
  struct Command {
    bool valid = false;
    bool write = false;
    unsigned addr = 0;
  };
  bool cmd_reg = false;
  Command command;

  std::string name;
  unsigned depth;
  unsigned width;
  unsigned words;
  std::vector<Word> mem;
  std::vector<bool> known;
  Word held;
  bool held_known = false;
  uint64_t checked_cycles = 0;
  uint64_t same_address = 0;

 private:
  struct Pending {
    uint64_t due;
    Word value;
    bool known;
  };
  std::deque<Pending> pipeline;
};

}  // namespace

int main(int argc, char** argv) {
#ifdef MXL_TILED
  tb::Harness h(argc, argv, "ram_tiled", 100000);
#else
  tb::Harness h(argc, argv, "ram", 100000);
#endif
  auto dut = std::make_unique<Vtb_ram>(h.context());

  std::vector<RamRef> sp;
  std::vector<RamRef> rf;
  for (unsigned i = 0; i < kNumSp; ++i) {
    sp.emplace_back("g_sp[" + std::to_string(i) + "]", kSpDepth[i], kSpWidth[i]);
    sp.back().cmd_reg = kSpCmdReg[i];
  }
  for (unsigned i = 0; i < kNumRf; ++i) {
    rf.emplace_back("g_rf[" + std::to_string(i) + "]", kRfDepth[i], kRfWidth[i]);
#ifdef MXL_TILED
    rf.back().write_late = kRfCmdReg[i];
#endif
  }
  std::vector<unsigned> hot_base(kNumSp + kNumRf, 0);

  auto clock = [&] {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  };
  auto random_word = [&](const RamRef& ram) {
    Word word(ram.words);
    for (auto& chunk : word) chunk = static_cast<uint32_t>(h.below(1ull << 32));
    return ram.mask(word);
  };
  auto address = [&](const RamRef& ram, unsigned index, double hot_probability) {
    if (h.chance(hot_probability)) {
      const unsigned window = std::min(ram.depth, 8u);
      return (hot_base[index] + static_cast<unsigned>(h.below(window))) % ram.depth;
    }
    return static_cast<unsigned>(h.below(ram.depth));
  };
  auto compare = [&](RamRef& ram, const auto& port, unsigned slot, const char* what) {
    if (!ram.held_known) return;
    ++ram.checked_cycles;
    for (unsigned k = 0; k < ram.words; ++k) {
      if (port[slot * kSlotWords + k] != ram.held[k]) {
        h.error(ram.name + ": " + what + " chunk " + std::to_string(k) + " is " +
                std::to_string(port[slot * kSlotWords + k]) + ", expected " + std::to_string(ram.held[k]));
        return;
      }
    }
  };

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->sp_req_i = 0;
  dut->rf_rd_req_i = 0;
  dut->rf_wr_req_i = 0;
  dut->eval();

#ifndef MXL_TILED
  // Every array model has registered itself and starts from random contents.
  h.check(mxl::ram_list().size() == kNumSp + kNumRf,
          "expected " + std::to_string(kNumSp + kNumRf) + " registered arrays, found " +
              std::to_string(mxl::ram_list().size()));
  std::vector<const mxl::RamInstance*> handles;
  for (RamRef* ram : [&] {
         std::vector<RamRef*> all;
         for (auto& r : sp) all.push_back(&r);
         for (auto& r : rf) all.push_back(&r);
         return all;
       }()) {
    const mxl::RamInstance& instance = mxl::ram_find(ram->name + ".u_ram.g_array.u_array");
    h.check(instance.depth == ram->depth && instance.width == ram->width, ram->name + ": wrong shape registered");
    handles.push_back(&instance);
    unsigned nonzero = 0;
    for (unsigned addr = 0; addr < ram->depth; ++addr) {
      ram->mem[addr] = mxl::ram_read(instance, addr);
      ram->known[addr] = true;
      nonzero += ram->mem[addr] != Word(ram->words, 0);
    }
    h.check(nonzero > ram->depth / 2, ram->name + ": start-up contents are mostly zero");
  }
  uint64_t backdoor_operations = 0;
#endif

  for (int i = 0; i < 3; ++i) clock();
  dut->rst_ni = 1;
  dut->eval();

  bool running = true;
  for (uint64_t cycle = 0; running && cycle < kPhaseCycles * kPhases.size(); ++cycle) {
    running = h.tick();
    const Phase& phase = kPhases[cycle / kPhaseCycles];
    if (cycle % 500 == 0) {
      for (unsigned i = 0; i < kNumSp; ++i) hot_base[i] = static_cast<unsigned>(h.below(sp[i].depth));
      for (unsigned i = 0; i < kNumRf; ++i) hot_base[kNumSp + i] = static_cast<unsigned>(h.below(rf[i].depth));
    }
    for (auto& ram : sp) ram.advance(cycle);
    for (auto& ram : rf) ram.advance(cycle);

    // Reset in mid-traffic, then traffic again from the first cycle after it
    if (cycle == kPhaseCycles * 3 + 99) {
      dut->rst_ni = 0;
      dut->sp_req_i = 0;
      dut->rf_rd_req_i = 0;
      dut->rf_wr_req_i = 0;
      dut->eval();
      for (auto& ram : sp) ram.reset();
      for (auto& ram : rf) ram.reset();
      clock();
      clock();
      dut->rst_ni = 1;
      dut->eval();
    }

#ifndef MXL_TILED
    // BACKDOOR
    // Writes, bit flips and reads through DPI-C between two clock edges
    if (h.chance(0.05)) {
      const unsigned index = static_cast<unsigned>(h.below(kNumSp + kNumRf));
      RamRef& ram = index < kNumSp ? sp[index] : rf[index - kNumSp];
      const mxl::RamInstance& instance = *handles[index];
      const unsigned addr = address(ram, index, 0.5);
      switch (h.below(3)) {
        case 0:
          ram.write(addr, random_word(ram));
          mxl::ram_write(instance, addr, ram.mem[addr]);
          break;
        case 1: {
          const unsigned bit = static_cast<unsigned>(h.below(ram.width));
          ram.mem[addr][bit / 32] ^= 1u << (bit % 32);
          mxl::ram_flip(instance, addr, bit);
          break;
        }
        default:
          h.check(mxl::ram_read(instance, addr) == ram.mem[addr], ram.name + ": backdoor read differs");
          break;
      }
      ++backdoor_operations;
    }
#endif

    // CHECK OUTPUTS
    for (unsigned i = 0; i < kNumSp; ++i) compare(sp[i], dut->sp_rdata_o, i, "rdata_o");
    for (unsigned i = 0; i < kNumRf; ++i) compare(rf[i], dut->rf_rd_data_o, i, "rd_data_o");

    // SINGLE-PORT TRAFFIC
    unsigned sp_req = 0;
    unsigned sp_we = 0;
    for (unsigned i = 0; i < kNumSp; ++i) {
      RamRef& ram = sp[i];
      const bool read = h.chance(phase.read_probability * 0.6);
      const bool write = !read && h.chance(phase.write_probability * 0.6);
      const unsigned addr = address(ram, i, phase.hot_probability);
      const Word data = random_word(ram);
      dut->sp_addr_i[i] = addr;
      for (unsigned k = 0; k < kSlotWords; ++k) dut->sp_wdata_i[i * kSlotWords + k] = k < ram.words ? data[k] : 0;
      if (read || write) {
        sp_req |= 1u << i;
        sp_we |= write ? 1u << i : 0u;
      }
      if (ram.cmd_reg) {
        if (ram.command.valid && ram.command.write) ram.write(ram.command.addr, data);
        if (ram.command.valid && !ram.command.write) ram.issue_read(ram.command.addr, cycle);
        ram.command = {read || write, write, addr};
      } else if (read) {
        ram.issue_read(addr, cycle);
      } else if (write) {
        ram.write(addr, data);
      }
    }
    dut->sp_req_i = sp_req;
    dut->sp_we_i = sp_we;

    // READ AND WRITE PORT TRAFFIC
    // A read of the address written in the same cycle returns the old word.
    unsigned rd_req = 0;
    unsigned wr_req = 0;
    for (unsigned i = 0; i < kNumRf; ++i) {
      RamRef& ram = rf[i];
      const bool read = h.chance(phase.read_probability);
      const bool write = h.chance(phase.write_probability);
      const unsigned rd_addr = address(ram, kNumSp + i, phase.hot_probability);
      const unsigned wr_addr = h.chance(0.3) ? rd_addr : address(ram, kNumSp + i, phase.hot_probability);
      const Word data = random_word(ram);
      dut->rf_rd_addr_i[i] = rd_addr;
      dut->rf_wr_addr_i[i] = wr_addr;
      for (unsigned k = 0; k < kSlotWords; ++k) dut->rf_wr_data_i[i * kSlotWords + k] = k < ram.words ? data[k] : 0;
      if (read) {
        rd_req |= 1u << i;
        ram.issue_read(rd_addr, cycle);
        if (write && wr_addr == rd_addr && ram.known[rd_addr] && ram.mem[rd_addr] != data) ++ram.same_address;
      }
      ram.late_write = {};
      if (write) {
        wr_req |= 1u << i;
        if (ram.write_late) ram.late_write = {true, wr_addr, ram.mem[wr_addr], ram.known[wr_addr]};
        ram.write(wr_addr, data);
      }
    }
    dut->rf_rd_req_i = rd_req;
    dut->rf_wr_req_i = wr_req;
    dut->eval();
    clock();
  }

  // COVERAGE AND END-OF-TEST CONTENTS
  for (auto& ram : sp) {
    std::printf("%s: %s %ux%u, %llu output cycles checked\n", h.name(), ram.name.c_str(), ram.depth, ram.width,
                static_cast<unsigned long long>(ram.checked_cycles));
    h.check(ram.checked_cycles > 1000, ram.name + ": too few output cycles checked");
  }
  for (auto& ram : rf) {
    std::printf("%s: %s %ux%u, %llu output cycles checked, %llu same-address read and write\n", h.name(), ram.name.c_str(),
                ram.depth, ram.width, static_cast<unsigned long long>(ram.checked_cycles),
                static_cast<unsigned long long>(ram.same_address));
    h.check(ram.checked_cycles > 1000, ram.name + ": too few output cycles checked");
    h.check(ram.same_address > 100, ram.name + ": too few same-address reads and writes");
  }
#ifndef MXL_TILED
  std::printf("%s: %llu backdoor operations\n", h.name(), static_cast<unsigned long long>(backdoor_operations));
  for (unsigned index = 0; index < kNumSp + kNumRf; ++index) {
    const RamRef& ram = index < kNumSp ? sp[index] : rf[index - kNumSp];
    for (unsigned addr = 0; addr < ram.depth; ++addr) {
      if (mxl::ram_read(*handles[index], addr) != ram.mem[addr]) {
        h.error(ram.name + ": contents differ at the end of the test, address " + std::to_string(addr));
        break;
      }
    }
  }
#endif
  dut->final();
  return h.finish();
}
