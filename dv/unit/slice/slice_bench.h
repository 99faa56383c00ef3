#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vmxl_slice_tb.h"
#include "mxl_ram_dpi.h"
#include "verilated.h"

// ADDRESS MAP
// The layout build keeps the line size and ways, with one port, two slices
// and 64 sets.
constexpr int kLineBytes = 64;
constexpr int kHalfBytes = 32;
constexpr int kWays = 16;
constexpr int kParts = 16;
constexpr int kPartBits = 4;
constexpr int kLineBits = 34;
constexpr int kEccBits = 10;
constexpr int kPoison = 8;  // poison-table entries per slice
constexpr int kPassLimit = 4;  // younger requests that may pass one request at the slice input
#ifdef MXL_LAYOUT
constexpr int kPorts = 1;
constexpr int kSets = 64;
constexpr int kSliceBits = 1;
constexpr int kSetBits = 6;
constexpr int kTags = 8;  // response tags per port and kind
#else
constexpr int kPorts = 4;
constexpr int kSets = 1024;
constexpr int kSliceBits = 3;
constexpr int kSetBits = 10;
constexpr int kTags = 64;
#endif
constexpr int kTagBits = kLineBits - kSliceBits - kSetBits;
constexpr int kEntryBits = 1 + 1 + kPartBits + kTagBits + 1;  // valid, dirty, partition, tag, parity

enum Op { OpRead = 0, OpWrite = 1, OpPrefetch = 2 };
enum Resp { RespOkay = 0, RespExokay = 1, RespSlverr = 2, RespDecerr = 3 };
enum MemSrc { SrcMshr = 0, SrcWbb = 1 };
enum ErrKind {
  ErrEccCorrected = 0,
  ErrEccCleanUncorr = 1,
  ErrEccDirtyUncorr = 2,
  ErrPoisonRead = 3,
  ErrPoisonFull = 4,
  ErrTagParity = 5,
  ErrFillResp = 6,
  ErrWriteThruResp = 7,
  ErrWriteBackResp = 8
};

using Line = std::array<uint8_t, kLineBytes>;

inline uint64_t half_mask(int half) { return uint64_t{0xffffffff} << (32 * half); }

uint64_t fold_bits(uint64_t line);
int slice_of(uint64_t line, bool hash_plain);
int set_of(uint64_t line);
uint64_t tag_of(uint64_t line);
uint64_t line_of(uint64_t tag, int set, int slice, bool hash_plain);

struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// LINE REQUEST
struct Request {
  uint64_t serial = 0;
  Op op = OpRead;
  uint64_t line = 0;
  int port = 0;
  int tag = 0;
  int crit = 0;
  uint64_t mask = 0;
  int part = 0;
  bool alloc = true;
  bool excl = false;
  bool excl_pass = true;
  int axi_id = 0;
  Line data{};
  bool data_first = false;
  uint64_t req_release = 0;
  uint64_t flit_release = 0;
  int flits_left = 0;
  int expect_resp = -1;  // exact response demanded by a directed test
  bool bad_half[2] = {false, false};   // read of a dirty half with an uncorrectable error
  bool drop_half[2] = {false, false};  // partial write to such a half

  bool accepted = false;
  uint64_t accept_cycle = 0;
  int passed = 0;  // requests accepted after this one that S0 took first
  Line expect{};
  int version = -1;
  std::vector<int> halves;
  size_t beats_seen = 0;
  int resp_seen = -1;
  bool done = false;
  uint64_t done_cycle = 0;
};
using ReqPtr = std::shared_ptr<Request>;

struct Flit {
  ReqPtr req;
  int half = 0;
  bool last = false;
  uint32_t strb = 0;
};

struct FillError {
  uint64_t cycle = 0;
  int resp = 0;
  int half = 0;
  uint64_t fill = 0;
};

// REFERENCE STATE OF ONE LINE
struct LineState {
  std::vector<Line> versions;  // version k holds the first k accepted writes
  int completed_version = 0;
  int mem_version = 0;
  std::deque<ReqPtr> pending;  // accepted demand requests, oldest first
  std::vector<FillError> read_errors;
  std::set<uint64_t> fills_reported;  // failed fills whose error reached a read
  std::vector<std::pair<uint64_t, int>> thru_errors;   // cycle, resp
  bool thru_error_owed = false;
  bool bad_half[2] = {false, false};  // dirty half with an uncorrectable error
  bool poisoned[2] = {false, false};  // half in the slice's poison table
  bool mem_busy = false;
  int mem_reads = 0;
  int mem_writes = 0;
  uint64_t last_read_req_cycle = 0;
  uint64_t last_fill_cycle = 0;
  uint64_t last_write_req_cycle = 0;
  uint64_t last_wlast_cycle = 0;
  uint64_t last_b_cycle = 0;
};

// MEMORY TRANSACTION
struct MemTxn {
  bool write = false;
  uint64_t line = 0;
  int crit = 0;
  int src = 0;
  int idx = 0;
  int resp[2] = {RespOkay, RespOkay};  // per half for a read
  uint64_t serial = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready = 0;
  int lower_bound = 0;
  int beats = 0;
  Line data{};
  uint64_t strb = 0;
};

struct Knobs {
  int req_rate = 90;  // percent of idle cycles that present a request
  int wdata_rate = 90;
  int write_lag_max = 12;  // cycles between a write's request and its flits
  int mem_req_ready = 80;      // read channel, and the write channel unless set below
  int mem_wr_req_ready = -1;   // write channel, -1 to follow mem_req_ready
  int wbeat_ready = 80;
  int wbeat_ready_every = 0;  // ready in one cycle of this many, 0 for a random ready
  int wbeat_ready_run = 1;    // with wbeat_ready_every, ready cycles in a row
  int wpull_rate = 50;
  int max_pulls = 2;
  int rd_lat_min = 20;
  int rd_lat_max = 80;
  int b_lat_min = 10;
  int b_lat_max = 60;
  bool reorder = true;
  bool interleave = true;
  bool writes_first = false;  // every ready B goes ahead of R beats
  int rsp_rate = 90;
  int credit_lat_min = 1;
  int credit_lat_max = 6;
  int slow_port = -1;  // this port's credits take slow_credit_lat more cycles
  int slow_credit_lat = 0;
  int verdict_lat_min = 2;
  int verdict_lat_max = 20;
  int rd_err_permille = 0;
  int wr_err_permille = 0;
  uint64_t max_cycles = 400000;
  uint64_t hang_cycles = 20000;
};

struct PartCfg {
  uint32_t way_mask = 0xffff;
  uint32_t quota = kSets * kWays;
  int insert = 0;
};

// ERROR LOG AND EVENTS
struct ErrRecord {
  uint64_t cycle = 0;
  int kind = 0;
  uint64_t line = 0;
  int set = 0;
  int way = 0;
  int half = 0;
  int resp = 0;
  int syndrome = 0;
};

struct EventCounts {
  int hit[kParts] = {};
  int miss[kParts] = {};
  int prefetch[kParts] = {};
  int evict[kParts] = {};
  int pf_hit[kParts] = {};
};

// TAG ENTRY AS READ FROM THE TAG ARRAY
struct TagEntry {
  bool valid = false;
  bool dirty = false;
  int part = 0;
  uint64_t tag = 0;
  uint64_t raw = 0;
};

struct Traffic {
  std::vector<uint64_t> lines;
  std::vector<int> parts{0};
  int pct_read = 50;
  int pct_write = 40;  // the rest are prefetches
  int pct_full = 40;
  int pct_half_full = 0;  // of the other writes, one half full and the other partial
  int pct_alloc = 80;
  int pct_excl = 0;
  int pct_data_first = 50;
  int rate = 60;
  int queue_limit = 4;
  int tag_limit = 16;  // outstanding reads or writes per port
  int count = 2000;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  Knobs knobs;
  bool trace = false;  // +trace prints every port event
  bool hash_plain = false;
  uint32_t way_disable = 0;
  PartCfg parts[kParts];
  int mshr_threshold = 44;
  bool pf_enable = true;
  bool scrub_enable = false;
  uint32_t scrub_interval = 4096;

  std::mt19937_64 rng;
  uint64_t cycle = 0;
  int slice_idx = 0;
  int num_mshrs = 0;
  int num_wbb = 0;
  int num_wpt = 0;
  int rsp_depth = 0;

  // STATISTICS
  uint64_t accepted[3] = {0, 0, 0};
  uint64_t completed = 0;
  uint64_t mem_reads = 0;
  uint64_t mem_writes = 0;
  int max_mshr_reads = 0;
  int max_wbb_unwritten = 0;
  int max_wbb_in_flight = 0;
  uint64_t verdict_full_cycles = 0;  // cycles with every verdict number in use
  int max_passed = 0;                // most requests that passed one request before S0
  int max_outstanding = 0;
  uint64_t ds_read_write = 0;  // cycles in which the data store reads one half and writes the other
  uint64_t ds_paired = 0;      // cycles in which the scheduler issues a read and a write
  uint64_t ds_paired_rmw = 0;  // of those, cycles whose write is a full half of a partial write
  uint64_t ds_paired_last = 0; // of those, cycles whose write finishes the op behind the head
  std::vector<uint64_t> write_beat_cycles;  // of every write beat taken
  uint64_t wr_req_refused = 0;  // cycles in which the write channel offered and was refused

  std::vector<std::string> errors;
  std::map<uint64_t, LineState> lines;
  std::map<uint64_t, int> read_error_once;  // line to resp of its next memory read
  std::map<uint64_t, int> read_error_lines;
  std::map<uint64_t, int> write_error_lines;
  std::map<uint64_t, int> read_error_half_lines;  // line to the one half whose fill fails with SLVERR
  std::vector<ErrRecord> ecc_log;  // ECC and tag parity records not yet examined by the test
  EventCounts events;
  uint64_t demand[kParts] = {};  // accepted reads and writes per partition
  bool check_events = false;     // every demand piece gives exactly one hit or miss event
  bool check_tags = true;        // end-of-test scan of the tag array
  bool tag_parity_logged = false;
  std::set<uint64_t> poison_lines;  // lines with a poisoned half
  int poison_full = 0;              // bad halves the full table could not take  // the quota counts cannot follow a flipped partition or valid bit
  bool count_by_kind = false;    // memory error records checked per kind, not per line
  bool had_mid_reset = false;

  // SETUP AND RUN
  void reset(int cycles = 8);
  void wait_init();
  void apply_cfg();
  void tick();
  void run(uint64_t count);
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void drain(uint64_t limit = 200000);
  void readback();
  void finish();
  void fail(const std::string& message);
  int rand_range(int low, int high);
  bool chance(int percent);

  // STIMULUS
  uint64_t make_line(int set, uint64_t tag) const;
  ReqPtr read(uint64_t line, int port, int part = 0, bool alloc = true);
  ReqPtr read_mask(uint64_t line, int port, uint64_t mask, int crit, int part = 0,
                   bool alloc = true);
  ReqPtr write(uint64_t line, int port, uint64_t mask, int part = 0, bool alloc = true);
  ReqPtr prefetch(uint64_t line, int port, int part = 0);
  bool issue(const ReqPtr& req);
  bool tag_free(int port, Op op, int limit = kTags) const;
  void random_request(const Traffic& traffic);
  void run_traffic(const Traffic& traffic);
  size_t outstanding() const { return tracked.size(); }
  bool mem_idle() const { return mem_txns.empty(); }
  bool idle() const;
  LineState& state(uint64_t line);
  Line memory_line(uint64_t line);
  void mid_reset(int cycles);
  void rebase(uint64_t line, uint64_t mask);

  // ARRAY ACCESS
  TagEntry tag_entry(int set, int way);
  int find_way(uint64_t line);
  int locate(uint64_t line);
  std::vector<uint32_t> data_word(int half, int set, int way);
  void check_data_word(uint64_t line, int half, int way);
  void flip_data(uint64_t line, int half, const std::vector<int>& bits);
  void flip_tag(int set, int way, int bit);
  void scan_tags();
  void check_quota_counts();
  std::pair<uint32_t, uint32_t> nru_bits(int set);  // reference and prefetched bits, way 0 lowest
  int quota_count(int part);
  std::vector<ErrRecord> take_errors();
  int records(int kind, uint64_t line) const;  // memory error records naming a line
  void settle();
  static constexpr int kSettleCycles = 64;

 private:
  VerilatedContext* context;
  Vmxl_slice_tb* top;
  uint64_t serial = 0;
  uint64_t last_progress = 0;
  uint64_t reset_release = 0;
  bool in_reset = false;

  std::deque<ReqPtr> req_queue[kPorts];
  std::deque<Flit> flit_queue[kPorts];
  ReqPtr presented;
  bool flit_presented = false;
  Flit flit;
  std::vector<bool> tag_busy[kPorts][2];
  int tags_used[kPorts][2] = {};
  std::unordered_map<int, ReqPtr> tracked;  // (port, kind, tag)
  std::deque<ReqPtr> before_s0;             // accepted and not yet taken by S0, oldest first

  std::unordered_map<uint64_t, Line> memory;
  std::unordered_map<int, MemTxn> mem_txns;  // (src, idx)
  std::deque<int> pull_queue;
  std::deque<int> beat_queue;
  std::vector<int> return_queue;
  std::vector<int> second_beats;
  uint64_t mem_serial = 0;
  int mem_mshr_reads = 0;
  int mem_wbb_unwritten = 0;
  int mem_wbb_in_flight = 0;
  bool drive_pull = false;
  int drive_rsp = -1;
  bool drive_rsp_second = false;

  int credits_used[kPorts] = {};
  std::deque<uint64_t> credit_due[kPorts];
  uint32_t drive_credits = 0;
  std::deque<std::pair<uint64_t, bool>> verdicts;
  bool drive_verdict = false;

  std::map<std::pair<int, uint64_t>, int> errors_injected;
  std::map<std::pair<int, uint64_t>, int> errors_logged;
  int kind_logged[ErrWriteBackResp + 1] = {};

  void drive();
  void sample();
  void accept_request(const ReqPtr& req);
  void on_s0_take();
  void on_response();
  void complete(const ReqPtr& req);
  void on_mem_request(bool write);
  void on_write_beat();
  void send_mem_rsp(int key, bool second);
  void on_error();
  void on_event();
  void find_arrays();
  const mxl::RamInstance* tag_ram = nullptr;
  std::vector<const mxl::RamInstance*> nru_rams;  // groups of sets, in set order
  const mxl::RamInstance* data_ram[2] = {nullptr, nullptr};
  void check_mem_write(MemTxn& txn);
  void release_tag(const ReqPtr& req);
  void dump_outstanding();
  static int track_key(int port, int kind, int tag) { return (port * 2 + kind) * kTags + tag; }
};
