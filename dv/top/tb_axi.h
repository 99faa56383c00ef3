#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

constexpr int kBusBytes = 32;
constexpr int kLineBytes = 64;
constexpr uint64_t kNever = ~0ULL;

enum Burst : uint8_t { kFixed = 0, kIncr = 1, kWrap = 2 };
enum Resp : uint8_t { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };

const char *resp_name(int resp);
const char *burst_name(int burst);

using BusData = std::array<uint8_t, kBusBytes>;

// Byte lanes [lo, hi] of one beat at addr
struct Beat {
  uint64_t addr;
  int lo;
  int hi;
};

std::vector<Beat> burst_beats(uint64_t addr, int len, int size, int burst);
bool burst_legal(uint64_t addr, int len, int size, int burst, std::string *why);

inline uint64_t line_of(uint64_t addr) { return addr / kLineBytes; }

// ERROR LOG
struct Log {
  static uint64_t errors;
  static uint64_t now;
  static int verbose;
  static void error(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
  static void info(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
};

// TRANSACTION
struct Txn {
  uint64_t seq = 0;
  bool write = false;
  int port = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 5;
  Burst burst = kIncr;
  bool lock = false;
  uint8_t cache = 0xF;
  uint8_t user = 0;
  uint8_t prot = 0;

  std::vector<BusData> wdata;
  std::vector<uint32_t> wstrb;

  // Issue control
  int delay = 0;          // cycles before the address is offered
  int w_delay = 0;        // cycles from staging to the first W beat
  int aw_delay = 0;       // cycles from staging to AWVALID
  int w_gap = 0;          // percent chance of a bubble between W beats
  uint64_t after = 0;     // sequence number that must complete first
  bool check_data = true;

  // Outcome
  uint64_t t_staged = kNever;
  uint64_t t_addr = kNever;     // AR or AW handshake
  uint64_t t_first_w = kNever;
  uint64_t t_last_w = kNever;
  uint64_t t_first_r = kNever;  // first R beat valid seen
  uint64_t t_done = kNever;
  int beats_done = 0;
  int w_beats = 0;
  std::vector<BusData> rdata;
  std::vector<uint8_t> rresp;
  uint8_t bresp = 0;
  bool mismatch = false;
  bool excl_failed = false;

  std::function<void(Txn &)> on_done;

  int beats() const { return len + 1; }
  std::string str() const;
};

using TxnPtr = std::shared_ptr<Txn>;

// RANDOM
struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed = 1) : gen(seed) {}
  uint64_t u64() { return gen(); }
  uint64_t below(uint64_t n) { return n ? gen() % n : 0; }
  int range(int lo, int hi) { return lo + int(below(uint64_t(hi - lo + 1))); }
  bool pct(int p) { return int(below(100)) < p; }
};

uint64_t mix64(uint64_t x);

// Line piece index of every beat: a new piece wherever the next beat lies in
// another line, and one piece per beat for FIXED
std::vector<int> burst_pieces(uint64_t addr, int len, int size, int burst);
