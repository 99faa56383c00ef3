#pragma once

#include <array>
#include <deque>
#include <map>
#include <set>

#include "tb_mem.h"

class Vmxl_tb;
class VerilatedContext;
class Env;

struct AgentCfg {
  int r_stall = 0;   // percent of cycles r_ready is low
  int b_stall = 0;
  int max_outstanding = 64;
};

// AXI4 manager driving one subordinate port
class Agent {
 public:
  Agent(Env &env, int port, uint64_t seed);

  void push(const TxnPtr &txn);
  void drive();
  void sample(uint64_t now);
  void flush();
  bool idle() const;
  size_t outstanding() const { return outstanding_; }
  uint64_t oldest_read_start() const;
  void describe() const;

  AgentCfg cfg;
  uint64_t read_beats = 0, write_beats = 0, read_bytes = 0, completed = 0;
  std::vector<uint64_t> first_beat_latency;

 private:
  struct ReadState {
    TxnPtr txn;
    std::vector<Beat> beats;
    std::vector<int> piece_of;
    uint64_t piece_start = 0;
  };
  struct WriteState {
    TxnPtr txn;
    std::vector<RefModel::WriteOpPtr> ops;
    std::vector<int> piece_of;
  };

  bool ready_to_issue(const TxnPtr &txn) const;
  void finish(const TxnPtr &txn);
  void check_read_beat(ReadState &state, const BusData &data, int resp, bool last, uint64_t now);
  void check_write_resp(WriteState &state, int resp, uint64_t now);

  Env &env_;
  int port_;
  Rng rng_;
  std::deque<TxnPtr> rq_, wq_;
  TxnPtr ar_cur_, aw_cur_;
  std::deque<std::shared_ptr<WriteState>> staged_;   // writes awaiting AW, in order
  std::deque<std::shared_ptr<WriteState>> w_order_;  // writes awaiting W beats
  std::map<uint32_t, std::deque<ReadState>> r_out_;
  std::map<uint32_t, std::deque<std::shared_ptr<WriteState>>> b_out_;
  size_t outstanding_ = 0;
  bool r_ready_ = false, b_ready_ = false;
  int r_mid_piece_id_ = -1;   // ID whose line piece is half sent on R
  int w_bubble_ = 0;

  // Reservations of each ID in the order their exclusive reads took effect.
  // An exclusive read and write of one ID on the two channels are not
  // ordered, so a later read only replaces an earlier reservation for a write
  // whose last W beat follows that read's first R beat.
  struct Reservation {
    uint64_t line;
    uint64_t set_after;   // first R beat of the exclusive read
  };
  std::map<uint32_t, std::vector<Reservation>> excl_;
  void retire_reservations(uint32_t id, uint64_t before);
};

// APB4 requester with blocking access
struct ApbResult {
  uint32_t data;
  bool slverr;
  int wait_states;
};

class Env {
 public:
  Env(int argc, char **argv, uint64_t seed);
  ~Env();

  // SIMULATION
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  void reset(int cycles = 8);
  void begin_reset();
  void end_reset();
  bool wait_init();
  bool drain(uint64_t limit = 400000);
  bool quiet() const;

  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0);
  uint32_t apb_read(uint32_t addr) { return apb(false, addr).data; }
  void apb_write(uint32_t addr, uint32_t data) { apb(true, addr, data); }

  // MAINTENANCE
  enum class MaintResult { kDone, kAbsent, kRefused, kTimeout };
  MaintResult maint(int op, int scope, uint64_t limit);
  bool wait_not_busy(uint64_t limit);

  // CHECKS
  void end_of_test(bool require_arrays);
  void describe_outstanding() const;
  uint64_t top_plusarg(const char *name, uint64_t fallback) const;

  // Response codes other than OKAY and EXOKAY that the injected errors allow
  bool error_allowed(uint64_t line, bool write, int resp, uint64_t from, uint64_t to, int half = -1) const;
  std::set<uint64_t> ecc_lines;   // lines with an uncorrectable error injected
  std::map<std::pair<uint64_t, int>, std::vector<int>> flips;  // injected bits by line and half

  // WRITE-BACK ERRORS
  // A failed write-back may reach the error log late by one cycle for every
  // R beat of its slice that memory returns from its B handshake on, so each
  // one keeps the slice's R beat count of that cycle
  static constexpr uint64_t kLogCycles = 32;   // error-log bound with no error waiting
  struct WriteBackError {
    uint64_t line;
    int slice;
    int resp;
    uint64_t time;           // memory B handshake
    uint64_t beats_before;   // R beats of the slice before that cycle
  };
  std::vector<WriteBackError> write_back_errors;
  uint64_t slice_read_beats(int slice) const { return slice_read_beats_[slice]; }

  // First register sample that must show the error. Every R beat of the
  // slice up to the last cycle run is counted, because the cycle in which
  // the slice takes the B is not seen at the ports.
  uint64_t log_deadline(const WriteBackError &error) const {
    return error.time + kLogCycles + slice_read_beats_[error.slice] - error.beats_before;
  }

  uint64_t now() const { return cycle_; }
  uint64_t next_seq() { return ++seq_; }
  bool done(uint64_t seq) const { return seq == 0 || done_.count(seq); }
  void mark_done(uint64_t seq) { done_.insert(seq); }
  bool in_reset() const { return !rst_n_; }
  uint64_t reset_release() const { return release_; }

  Vmxl_tb *top;
  VerilatedContext *context;
  Rng rng;
  MemImage image;
  RefModel model;
  MemSystem *mem;
  std::vector<Agent *> agents;
  int num_ports;
  int num_mem_ports;

  uint64_t deadline = 2000000;
  uint64_t hang_limit = 30000;
  bool hash_plain = false;
  bool check_memory_side = true;
  bool allow_ecc_errors = false;
  bool double_build = false;
  bool require_invariants = false;   // the array checks must run at the end
  bool offer_in_reset = false;       // agents keep requests valid while rst_ni is low
  bool require_clean = true;         // the clean of scope all must run at the end
  uint64_t maint_limit = 40000;      // cycles allowed for a walk or an operation
  std::set<uint64_t> lost_lines;     // lines whose dirty data the test destroyed
  uint64_t handshakes = 0;
  uint64_t init_limit = 1100;        // cycles from rst_ni rising to ready
  uint64_t first_accept = kNever;    // cycle of the first AR or AW accepted

 private:
  void check_ports();
  void note_partition_write(uint32_t addr, uint32_t data);
  void check_memory_request(int port, bool write);

  uint64_t cycle_ = 0;
  uint64_t seq_ = 0;
  bool rst_n_ = false;
  uint64_t release_ = 0;
  uint64_t first_offer_ = kNever;   // first AR or AW offered after the reset
  uint64_t last_progress_ = 0;
  std::set<uint64_t> done_;

  // Partition table as written, and partitions shrunk after traffic began
  std::array<uint32_t, 16> part_ways_{};
  std::array<uint32_t, 16> part_quota_{};
  std::array<bool, 16> trim_needed_{};

  struct Held {
    bool valid = false;
    bool ready = false;
    uint64_t hash = 0;
  };
  std::map<std::string, Held> held_;
  void stable(const std::string &name, bool valid, bool ready, uint64_t hash);

  // Memory-side line and ID tracking
  struct MemTxn {
    uint64_t line;
    bool write;
    int beats = 0;
  };
  std::vector<std::map<uint32_t, MemTxn>> mem_out_;
  std::vector<std::deque<uint32_t>> mem_w_order_;
  std::vector<std::deque<std::pair<bool, uint32_t>>> mem_w_beats_;   // WLAST and strobes
  std::map<uint64_t, int> lines_in_flight_;
  std::vector<uint64_t> slice_read_beats_;
  std::set<int> attr_reported_;
};

uint64_t hash_wide(const uint32_t *words, int count);
int slice_of(uint64_t addr, bool plain);
