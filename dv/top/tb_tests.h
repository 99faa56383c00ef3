#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_axi.h"

class Env;
using Test = std::function<void(Env &)>;

const std::map<std::string, Test> &top_tests();

// Flips bits of the stored word of one line half; false when the array
// cannot be located
bool flip_data_bits(Env &env, uint64_t addr, int half, const std::vector<int> &bits);

// TAG ARRAYS
// Entry layout {valid, dirty, part, tag, parity} from the top bit
struct TagEntry {
  bool valid, dirty;
  int part;
  uint32_t tag;
  uint32_t raw;
};

TagEntry tag_entry(const std::vector<uint32_t> &row, int way);

namespace mxl {
struct RamInstance;
}

// Way, dirty bit and partition of a valid line, read from its slice's tag
// array; way -1 when the line is not valid there
struct Placement {
  int way = -1;
  bool dirty = false;
  int part = -1;
  const mxl::RamInstance *ram = nullptr;
  uint32_t set = 0;
};

Placement find_line(Env &env, uint64_t addr);

// Flips one bit of the tag entry of a valid line; false when not found
bool flip_tag(Env &env, uint64_t addr, int bit);

// Valid lines of a partition in one slice, or of every partition for part
// -1; -1 when the tag array cannot be located
int lines_held(Env &env, int slice, int part);

// Stored word of one line half, data and check bits; empty when the line is
// not valid
std::vector<uint32_t> data_word(Env &env, uint64_t addr, int half);

// Line requests leaving an ingress toward the crossbar, seen by the probe
// in the cycle of Log::now
extern std::function<void(int port, bool prefetch)> on_ingress_send;

// TEST REGISTRY
struct TestRegistration {
  TestRegistration(const char *name, Test test);
};

#define TOP_TEST(name)                                    \
  void test_##name(Env &env);                             \
  static TestRegistration register_##name(#name, test_##name); \
  void test_##name(Env &env)

// REGISTER OFFSETS
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegStatus = 0x01C;
constexpr uint32_t kRegCtrl = 0x020;
constexpr uint32_t kRegWrAge = 0x034;
constexpr uint32_t kRegErrStatus = 0x090;
constexpr uint32_t kRegErrAddrLo = 0x094;
constexpr uint32_t kRegErrLoc = 0x09C;
constexpr uint32_t kRegErrInfo = 0x0A0;
constexpr uint32_t kRegErrCount = 0x0C0;
constexpr uint32_t kRegPartWays = 0x100;
constexpr uint32_t kRegPartCfg = 0x104;
constexpr uint32_t kPartTable = 0x100;
constexpr uint32_t kRegPfCtrl = 0x028;
constexpr uint32_t kMaintCtrl = 0x050;
constexpr uint32_t kMaintStatus = 0x054;
constexpr uint32_t kMaintFirstLo = 0x058;
constexpr uint32_t kMaintFirstHi = 0x05C;
constexpr uint32_t kMaintLastLo = 0x060;
constexpr uint32_t kMaintLastHi = 0x064;
constexpr uint32_t kRegCntCtrl = 0x088;
constexpr uint32_t kRegCnt = 0x400;      // counter c of partition p at 0x400 + 64p + 8c
constexpr int kCntKinds = 5;             // hit, miss, evict, prefetch, prefetch hit

// HELPERS
// Address of a line in a given slice, set and tag under the fold hash
uint64_t line_addr(int slice, uint32_t set, uint32_t tag);
void push(Env &env, int port, const TxnPtr &txn);
void random_traffic(Env &env, int count, uint64_t base, uint64_t span, int max_beats = 64);
void check_resp(const Txn &txn, int expected, const char *what);
bool wait_all(Env &env, const std::vector<TxnPtr> &txns, uint64_t limit, const char *what);
void measure(const char *name, double value, const char *unit, const char *relation, double target);

// SEEDED CHOICES
// Every port once, in an order drawn from the seed
std::vector<int> shuffled_ports(Env &env);
// A partition drawn from 1 to 15 and not in the list, because partition 0
// carries the background traffic
uint8_t pick_partition(Env &env, const std::vector<int> &taken = {});
// A line-aligned base in window 1 to 15 of 256 MB each, all below 4 GB, so
// that regions drawn from different windows never overlap
uint64_t pick_region(Env &env, int window);
// A way mask with between one and fifteen ways
uint32_t pick_shrunk_mask(Env &env);
