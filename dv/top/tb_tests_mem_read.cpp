#include <algorithm>
#include <map>
#include <set>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegWrWatermark = 0x030;
constexpr uint32_t kRegTrimStatus = 0x048;
constexpr uint32_t kWrAgeLargest = 4095;
constexpr uint32_t kWrHighLargest = 255;   // above what a port can hold, so no drain starts
constexpr uint64_t kMissBase = 32;   // the specification's bound is kMissBase + 4N

uint64_t miss_bound(int period) { return kMissBase + 4 * uint64_t(period); }

// One read miss of a slice, checked from its AR handshake at the subordinate
// port to the first cycle its line is offered on ar_valid of the memory port
struct TimedRead {
  TxnPtr txn;
  uint64_t line = 0;
  uint64_t offered = kNever;
  uint64_t accepted = kNever;
};

// Paced read misses, one per slice at a time, on the slices of one memory
// port. The next read of a slice starts only after memory has taken the one
// before, so that no other read of that slice waits at the port.
class PacedReads {
 public:
  PacedReads(Env &env, const char *test, int mem_port, int period, uint64_t check_until)
      : env_(env), test_(test), mem_port_(mem_port), bound_(miss_bound(period)), check_until_(check_until) {
    env_.mem->on_read_addr = [this](int port, uint64_t addr, uint64_t now) {
      if (port != mem_port_) return;
      auto it = by_line_.find(line_of(addr));
      if (it != by_line_.end() && it->second->accepted == kNever) it->second->accepted = now;
    };
  }
  ~PacedReads() { env_.mem->on_read_addr = nullptr; }

  // Offers the read of a slice once its slot is free and its gap has passed
  void offer(int slot, const std::function<TxnPtr()> &make, int port, uint64_t gap) {
    auto &state = slots_[slot];
    if (state.current && state.current->accepted == kNever && state.current->txn->t_done == kNever) return;
    if (state.current) {
      finish(*state.current);
      state.current = nullptr;
      state.start_at = env_.now() + gap;
    }
    if (env_.now() < state.start_at) return;
    auto read = std::make_shared<TimedRead>();
    read->txn = make();
    read->line = line_of(read->txn->addr);
    by_line_[read->line] = read;
    push(env_, port, read->txn);
    state.current = read;
  }

  // Offers reads while the window is open, then lets the last ones reach
  // memory
  void run(const std::function<bool()> &open, const std::function<void()> &offer_reads) {
    while (open()) {
      offer_reads();
      watch();
      env_.step();
    }
    for (uint64_t n = 0; n < 2 * bound_; n++) {
      watch();
      env_.step();
    }
    for (auto &[slot, state] : slots_)
      if (state.current && state.current->accepted != kNever) finish(*state.current);
  }

  void report() const {
    Log::info("%s: %llu read misses checked against %llu cycles, slowest %llu, %zu late", test_,
              (unsigned long long)count_, (unsigned long long)bound_, (unsigned long long)slowest_, late_.size());
    if (count_ < 16)
      Log::error("%s: only %llu read misses were checked, the case needs 16", test_, (unsigned long long)count_);
  }

 private:
  struct Slot {
    std::shared_ptr<TimedRead> current;
    uint64_t start_at = 0;
  };

  // Samples the memory port's AR channel before the cycle is run
  void watch() {
    const uint64_t now = env_.now();
    if (env_.top->m_ar_valid[mem_port_] && !((env_.top->m_ar_id[mem_port_] >> 6) & 1)) {
      auto it = by_line_.find(line_of(env_.top->m_ar_addr[mem_port_]));
      if (it != by_line_.end() && it->second->offered == kNever) it->second->offered = now;
    }
    for (auto &[slot, state] : slots_) {
      auto &read = state.current;
      if (!read || read->offered != kNever || read->txn->t_addr == kNever || late_.count(read->line)) continue;
      if (checked(*read) && now > read->txn->t_addr + bound_) {
        late_.insert(read->line);
        Log::error("%s: read miss of line 0x%llx, AR handshake at cycle %llu, not on ar_valid of memory port %d "
                   "within %llu cycles",
                   test_, (unsigned long long)read->line, (unsigned long long)read->txn->t_addr, mem_port_,
                   (unsigned long long)bound_);
      }
    }
  }

  bool checked(const TimedRead &read) const { return read.txn->t_addr + bound_ < check_until_; }

  void finish(const TimedRead &read) {
    if (!checked(read) || read.offered == kNever) return;
    uint64_t wait = read.offered - read.txn->t_addr;
    count_++;
    slowest_ = std::max(slowest_, wait);
    if (wait > bound_ && !late_.count(read.line)) {
      late_.insert(read.line);
      Log::error("%s: read miss of line 0x%llx offered to memory %llu cycles after its AR handshake, bound %llu",
                 test_, (unsigned long long)read.line, (unsigned long long)wait, (unsigned long long)bound_);
    }
  }

  Env &env_;
  const char *test_;
  int mem_port_;
  uint64_t bound_;
  uint64_t check_until_;
  std::map<int, Slot> slots_;
  std::map<uint64_t, std::shared_ptr<TimedRead>> by_line_;
  std::set<uint64_t> late_;
  uint64_t count_ = 0, slowest_ = 0;
};

TxnPtr line_read(uint64_t addr, uint32_t id, uint8_t part) {
  auto read = make_read(addr, 1, 5, kIncr, id);
  read->cache = 0xF;
  read->user = part;
  return read;
}

}  // namespace

// READ PAST A FULL WRITE QUEUE
// Memory port k takes one AR in four cycles. Slice a of the port holds 34 to
// 38 write-throughs, which fill its queue at the port while fewer than
// WR_WATERMARK.HIGH (40) writes wait, and slice b streams read misses from
// the other three ports so that a read always waits and no write is sent
// before WR_AGE.CYCLES (4,095). Slice a then reads fresh lines, one at a
// time, from the port that wrote them, and every such read must be on
// ar_valid within 32 + 4 * 4 cycles of its AR handshake. Reads are checked
// until the first write-through could have reached the write age.
TOP_TEST(mem_read_full_write_queue) {
  const int period = 4;
  const int mem_port = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const int full_slice = 2 * mem_port + int(env.rng.below(2));
  const int busy_slice = full_slice ^ 1;
  const uint32_t tag_base = 0x1000 + uint32_t(env.rng.below(0x400)) * 8;
  const int own_port = int(env.rng.below(uint64_t(env.num_ports)));
  std::vector<int> stream_ports;
  for (int p = 0; p < env.num_ports; p++)
    if (p != own_port) stream_ports.push_back(p);
  if (stream_ports.empty()) stream_ports.push_back(own_port);
  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegWrWatermark, 40 | 8u << 8);
  env.apb_write(kRegWrAge, kWrAgeLargest);
  env.mem->cfg.latency = env.rng.range(60, 100);
  env.mem->cfg.ar_paced = 1u << mem_port;
  env.mem->cfg.ar_period = period;
  env.run(8);

  // READ STREAM OF SLICE B
  const int stream_reads = 1600;
  for (int n = 0; n < stream_reads; n++) {
    uint64_t addr = line_addr(busy_slice, uint32_t(n) & 1023, tag_base + uint32_t(n >> 10));
    push(env, stream_ports[size_t(n) % stream_ports.size()], line_read(addr, uint32_t(env.rng.below(16)), 0));
  }
  env.run(300 + env.rng.below(200));

  // WRITE-THROUGHS OF SLICE A
  const int write_throughs = env.rng.range(34, 38);
  const uint32_t write_set = uint32_t(env.rng.below(1024));
  std::vector<TxnPtr> writes;
  for (int n = 0; n < write_throughs; n++) {
    uint64_t addr = line_addr(full_slice, (write_set + uint32_t(n)) & 1023, tag_base + 4);
    auto write = env.rng.pct(50) ? make_full_line_write(env.rng, line_of(addr), uint32_t(env.rng.below(16)))
                                 : make_write(env.rng, addr, 1, 5, kIncr, uint32_t(env.rng.below(16)), 70);
    write->cache = env.rng.pct(50) ? 0x0 : 0x2;
    push(env, own_port, write);
    writes.push_back(write);
  }
  uint64_t memory_writes = 0;
  env.mem->on_write = [&](int port, uint32_t, uint64_t, const std::vector<uint32_t> &, uint64_t) {
    if (port == mem_port) memory_writes++;
  };
  auto data_sent = [&] {
    return std::all_of(writes.begin(), writes.end(), [](const TxnPtr &write) { return write->t_last_w != kNever; });
  };
  if (!env.run_until(data_sent, 4000, "the W beats of the write-throughs")) return;
  uint64_t first_write = kNever;
  for (auto &write : writes) first_write = std::min(first_write, write->t_addr);
  const uint64_t age_reached = first_write + kWrAgeLargest;
  env.run(100 + env.rng.below(100));

  // PACED READS OF SLICE A
  uint32_t read_index = 0;
  {
    PacedReads reads(env, "mem_read_full_write_queue", mem_port, period, age_reached);
    auto make = [&] {
      uint32_t n = read_index++;
      uint64_t addr = line_addr(full_slice, (write_set + 512 + n) & 1023, tag_base + 5 + (n >> 9));
      return line_read(addr, uint32_t(env.rng.below(16)), 0);
    };
    reads.run([&] { return env.now() + miss_bound(period) < age_reached; },
              [&] { reads.offer(0, make, own_port, env.rng.below(24)); });
    Log::info("mem_read_full_write_queue: memory port %d, slice %d holds %d write-throughs, slice %d streams, "
              "memory latency %d, %llu writes reached memory before the write age",
              mem_port, full_slice, write_throughs, busy_slice, env.mem->cfg.latency,
              (unsigned long long)memory_writes);
    reads.report();
  }
  env.drain(200000);
  env.mem->on_write = nullptr;
  env.mem->cfg.ar_paced = 0;
  env.mem->cfg.ar_period = 0;
  for (auto &write : writes) check_resp(*write, kOkay, "mem_read_full_write_queue");
}

// READS BESIDE ANOTHER PORT'S WRITE-BACKS
// Partition 1 allocates in one way of ways 0 to 7 and partition 2 in ways 8
// to 15. The writer ports first stash partition 1 lines into a range of sets
// of both slices of memory port k, then write new lines to the same sets, so
// that each write evicts a dirty line. Memory takes W in one cycle of two to
// eight, so the write-backs back up, and one AR in every N cycles (N of 1, 2
// or 4). The reader port reads fresh partition 2 lines of both slices, one
// per slice at a time, and each read must be on ar_valid within 32 + 4N
// cycles of its AR handshake. WR_WATERMARK.HIGH at 255 keeps drains between
// the watermarks from starting, and with WR_AGE.CYCLES at 4,095 no write
// reaches the write age before the check ends.
TOP_TEST(mem_read_beside_write_backs) {
  const int periods[] = {1, 2, 4};
  const int period = periods[env.rng.below(3)];
  const int mem_port = int(env.rng.below(uint64_t(env.num_mem_ports)));
  const int reader = int(env.rng.below(uint64_t(env.num_ports)));
  const uint8_t writer_part = 1, reader_part = 2;
  const uint32_t writer_way = uint32_t(env.rng.below(8));
  const uint32_t sets = uint32_t(env.rng.range(160, 256));
  const uint32_t first_set = uint32_t(env.rng.below(1024));
  const uint32_t tag_base = 0x3000 + uint32_t(env.rng.below(0x400)) * 8;
  std::vector<int> writers;
  for (int p = 0; p < env.num_ports; p++)
    if (p != reader) writers.push_back(p);
  if (writers.empty()) writers.push_back(reader);

  env.apb_write(kRegPfCtrl, 0);
  env.apb_write(kRegWrWatermark, kWrHighLargest | uint32_t(env.rng.range(1, 16)) << 8);
  env.apb_write(kRegWrAge, kWrAgeLargest);
  env.apb_write(kRegPartWays + 8 * writer_part, 1u << writer_way);
  env.apb_write(kRegPartWays + 8 * reader_part, 0xFF00);
  env.run_until([&] { return (env.apb_read(kRegTrimStatus) & 1) == 0; }, env.maint_limit, "the trim walks");

  // DIRTY LINES
  auto writer_line = [&](int slice, uint32_t n, uint32_t generation) {
    return line_of(line_addr(slice, (first_set + n) & 1023, tag_base + generation));
  };
  int next_writer = int(env.rng.below(writers.size()));
  auto write_lines = [&](uint32_t generation, std::vector<TxnPtr> &out) {
    for (uint32_t n = 0; n < sets; n++) {
      for (int half = 0; half < 2; half++) {
        auto write = make_full_line_write(env.rng, writer_line(2 * mem_port + half, n, generation),
                                          uint32_t(env.rng.below(16)));
        write->cache = 0xF;
        write->user = writer_part;
        push(env, writers[size_t(next_writer++) % writers.size()], write);
        out.push_back(write);
      }
    }
  };
  std::vector<TxnPtr> warm_up, stream;
  write_lines(0, warm_up);
  env.drain();

  // WRITE-BACK STREAM
  const int w_periods[] = {2, 3, 4, 8};
  env.mem->cfg.w_period = w_periods[env.rng.below(4)];
  env.mem->cfg.w_low = env.mem->cfg.w_period - 1;
  env.mem->cfg.ar_paced = 1u << mem_port;
  env.mem->cfg.ar_period = period;
  uint64_t write_backs = 0;
  env.mem->on_write = [&](int port, uint32_t id, uint64_t, const std::vector<uint32_t> &, uint64_t) {
    if (port == mem_port && ((id >> 6) & 1)) write_backs++;
  };
  const uint64_t stream_start = env.now();
  write_lines(1, stream);

  // PACED READS OF BOTH SLICES
  uint32_t read_index = 0;
  const uint32_t read_set = uint32_t(env.rng.below(1024));
  {
    PacedReads reads(env, "mem_read_beside_write_backs", mem_port, period, stream_start + kWrAgeLargest);
    auto make_for = [&](int slice) {
      return [&, slice] {
        uint32_t n = read_index++;
        uint64_t addr = line_addr(slice, (read_set + n) & 1023, tag_base + 4 + (n >> 10));
        return line_read(addr, uint32_t(env.rng.below(16)), reader_part);
      };
    };
    auto busy = [&] {
      return std::any_of(stream.begin(), stream.end(), [](const TxnPtr &w) { return w->t_done == kNever; });
    };
    reads.run([&] { return busy() && env.now() + miss_bound(period) < stream_start + kWrAgeLargest; },
              [&] {
                for (int half = 0; half < 2; half++)
                  reads.offer(half, make_for(2 * mem_port + half), reader, env.rng.below(32));
              });
    Log::info("mem_read_beside_write_backs: memory port %d, N %d, W ready 1 in %d, %u sets, reader port %d, "
              "%llu write-backs in the window of %llu cycles",
              mem_port, period, env.mem->cfg.w_period, sets, reader, (unsigned long long)write_backs,
              (unsigned long long)(env.now() - stream_start));
    reads.report();
  }
  env.drain(400000);
  env.mem->on_write = nullptr;
  env.mem->cfg.ar_paced = 0;
  env.mem->cfg.ar_period = 0;
  env.mem->cfg.w_period = 0;
  env.mem->cfg.w_low = 0;
  for (auto &write : stream) check_resp(*write, kOkay, "mem_read_beside_write_backs");
  if (write_backs != 2 * uint64_t(sets))
    Log::error("mem_read_beside_write_backs: %llu write-backs on memory port %d, expected %u", (unsigned long long)write_backs,
               mem_port, 2 * sets);
}
