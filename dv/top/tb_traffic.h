#pragma once

#include "tb_axi.h"

// BURST BUILDERS
TxnPtr make_read(uint64_t addr, int len, int size, Burst burst, uint32_t id = 0);
TxnPtr make_write(Rng &rng, uint64_t addr, int len, int size, Burst burst, uint32_t id = 0, int strobe_pct = 100);
TxnPtr make_full_line_write(Rng &rng, uint64_t line, uint32_t id = 0);

// A legal burst of random form inside [base, base + span)
TxnPtr random_burst(Rng &rng, bool write, uint64_t base, uint64_t span, int max_beats = 256);

// WORKLOAD CLASSES
enum class Workload { kFriendly, kFitting, kThrashing, kStreaming };
const char *workload_name(Workload kind);

struct TrafficCfg {
  Workload kind = Workload::kFriendly;
  uint64_t base = 0;
  uint64_t span = 1 << 20;   // working set in bytes
  uint8_t part = 0;
  bool read_alloc = true;
  bool write_alloc = true;
  int write_pct = 30;
  int beats = 64;            // beats per sweep burst
  int ids = 16;
};

class Traffic {
 public:
  Traffic(const TrafficCfg &cfg, uint64_t seed) : cfg_(cfg), rng_(seed) {}
  TxnPtr next();

 private:
  TrafficCfg cfg_;
  Rng rng_;
  uint64_t cursor_ = 0;
};
