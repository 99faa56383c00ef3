#pragma once

#include <deque>
#include <list>
#include <map>
#include <set>
#include <algorithm>

#include "tb_ref.h"

class Vmxl_tb;

struct MemCfg {
  int latency = 160;
  int latency_jitter = 0;
  int ar_stall = 0;  // percent of cycles each ready is held low
  int aw_stall = 0;
  int w_stall = 0;
  int r_gap = 0;     // percent of cycles a free R or B slot stays idle
  int b_gap = 0;
  bool out_of_order = true;
  bool interleave = false;  // R beats of different IDs interleave
  bool shared_bus = true;   // R and W share 32 bytes per cycle
  int max_outstanding = 256;
  uint32_t ar_hold = 0;     // memory ports that keep ar_ready low, one bit each
  uint32_t ar_paced = 0;    // memory ports whose ar_ready is high in one cycle of every ar_period
  int ar_period = 0;
  uint32_t r_hold = 0;      // memory ports that offer no new R beat
  uint32_t b_hold = 0;      // memory ports that offer no new B
  uint32_t aw_hold = 0;     // memory ports that keep aw_ready low, one bit each
  uint32_t w_hold = 0;      // memory ports that keep w_ready low, one bit each
  int w_period = 0;         // w_ready low for the first w_low cycles of every w_period
  int w_low = 0;
  int read_err_per_10k = 0;
  int write_err_per_10k = 0;
  Resp rate_err = kSlverr;
  bool check_write_through = true;   // strobed bytes of an MSHR write come from pending writes
};

struct ErrRegion {
  uint64_t lo, hi;
  Resp resp;
  bool reads, writes;
};

struct ErrEvent {
  uint64_t line;
  bool write;
  Resp resp;
  uint64_t time;
  int half = -1;   // line half of a read beat, -1 for the whole line
};

class MemPort;

// Memory controllers behind the manager ports, one image behind all of them
class MemSystem {
 public:
  MemSystem(Vmxl_tb *top, int ports, MemImage &image, RefModel &model, uint64_t seed);
  ~MemSystem();

  void drive();
  void sample(uint64_t now, bool in_reset);
  void flush();

  MemCfg cfg;
  std::vector<ErrRegion> regions;
  std::deque<ErrEvent> errors;

  // SLVERR or DECERR seen by memory for line, or for one half of it, with
  // time inside the window
  bool error_seen(uint64_t line, bool write, Resp resp, uint64_t from, uint64_t to, int half = -1) const;

  bool idle() const;
  void describe() const;
  uint64_t busy_cycles(int port) const;
  uint64_t read_beats(int port) const;
  uint64_t write_beats(int port) const;
  uint64_t read_bursts() const;
  size_t reads_waiting(int port) const;    // AR taken, last R beat not yet sent
  size_t responses_waiting(int port) const;   // write data in, B not yet sent
  uint64_t write_bursts() const;
  void clear_stats();
  int ports() const { return int(ports_.size()); }

  // Lines whose AR handshakes were seen, for prefetch and miss counting
  std::function<void(int port, uint64_t line, uint64_t now)> on_read;
  std::function<void(int port, uint64_t addr, uint64_t now)> on_read_addr;

  // Write bursts once all their beats are in
  std::function<void(int port, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t now)> on_write;
  std::function<void(int port, uint32_t id, uint64_t addr, const std::vector<BusData> &data,
                     const std::vector<uint32_t> &strb, uint64_t now)>
      on_write_data;

  // Cycles in which w_ready was high, out of reset
  uint64_t w_open_cycles(int port) const;

  MemImage &image;
  RefModel &model;

 private:
  friend class MemPort;
  std::vector<MemPort *> ports_;
};
