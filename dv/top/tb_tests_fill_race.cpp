#include <algorithm>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kPfOff = 112u << 8;   // prefetcher off, reset distance kept
constexpr uint64_t kHold = 48;           // cycles from the fill's AR to its first R beat
constexpr int kEarliest = -40;           // write offers relative to the first R beat
constexpr int kLatest = 40;
constexpr int kWindowEarliest = -28;     // offers without +full_sweep
constexpr int kWindowLatest = 16;
constexpr int kDataBits = 266;
constexpr int kWritePart = 5;            // partitions whose counters classify each write
constexpr int kRacingPart = 7;
constexpr int kHit = 0;
constexpr int kMiss = 1;

enum class Shape { kCritHalf, kOtherHalf, kFullLine, kBothHalves };
const char *const kShapeNames[] = {"partial write to the critical half", "partial write to the other half",
                                   "full-line write", "partial writes to both halves"};

struct Race {
  int offset = 0;          // first write offered this many cycles after the first R beat
  int beat_gap = 0;        // idle cycles between the two R beats
  int crit = 0;            // critical half of the read miss
  Shape shape = Shape::kCritHalf;
  bool same_port = false;  // first write from the reader's port
  int second_delay = 0;    // cycles from the first write to the second
  bool backpressure = false;
  int flip_half = -1;      // half given one flipped bit once the line is valid
  int flip_delay = 0;      // cycles from the tag turning valid to the flip
  int bad_half = -1;       // half whose fill beat returns SLVERR
};

struct Sweep {
  const char *name;
  int trials = 0;
  int last_w_min = 1 << 30, last_w_max = -(1 << 30);   // last W beat from the first R beat
  int b_min = 1 << 30, b_max = -(1 << 30);             // B from the second R beat
  int flips = 0;
  int merged = 0, hits = 0;
  int split = 0;   // one write of a pair merged and the other waited for the install
  int merged_latest = -(1 << 30), hit_earliest = 1 << 30;   // last W beat of the first write
  uint32_t set = 0;

  void note(const Txn &write, uint64_t first_beat, uint64_t second_beat) {
    int last_w = int(int64_t(write.t_last_w) - int64_t(first_beat));
    int b = int(int64_t(write.t_done) - int64_t(second_beat));
    last_w_min = std::min(last_w_min, last_w);
    last_w_max = std::max(last_w_max, last_w);
    b_min = std::min(b_min, b);
    b_max = std::max(b_max, b);
  }

  void classify(bool hit, int last_w) {
    if (hit) {
      hits++;
      hit_earliest = std::min(hit_earliest, last_w);
    } else {
      merged++;
      merged_latest = std::max(merged_latest, last_w);
    }
  }

  // Prints the figures of one beat gap and starts them again
  void report(const char *what) {
    Log::info("%s %s: %d trials, last W beat %+d to %+d cycles from the first R beat, B %+d to %+d cycles from the "
              "second, %d bits flipped",
              name, what, trials, last_w_min, last_w_max, b_min, b_max, flips);
    if (merged + hits)
      Log::info("%s %s: first write counted as a miss %d times (last W at most %+d), as a hit %d times (last W at "
                "least %+d), pairs split %d times",
                name, what, merged, merged_latest, hits, hit_earliest, split);
    Sweep next{name};
    next.set = set;
    *this = next;
  }
};

// A partial write inside one half with at least one strobe set
TxnPtr half_write(Env &env, uint64_t base, int half, uint32_t id) {
  auto txn = make_write(env.rng, base + 32 * uint64_t(half), 0, 5, kIncr, id, 40);
  txn->wstrb[0] |= 1u << env.rng.below(kBusBytes);
  if (txn->wstrb[0] == 0xFFFFFFFFu) txn->wstrb[0] &= ~(1u << env.rng.below(kBusBytes));
  return txn;
}

uint32_t counter(Env &env, int part, int kind) {
  return env.apb_read(kRegCnt + 0x40 * uint32_t(part) + 8 * uint32_t(kind));
}

// HIT and MISS of the writes' and the racing read's partitions, exact once
// the block has been quiet for 32 cycles
std::vector<uint32_t> counters(Env &env) {
  env.run(40);
  std::vector<uint32_t> values;
  for (int part : {kWritePart, kWritePart + 1, kRacingPart})
    for (int kind : {kHit, kMiss}) values.push_back(counter(env, part, kind));
  return values;
}

int other_port(Env &env, int port) { return (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports; }

// One read miss of a fresh line with its R beats released by the test, and
// the race's writes offered around them. Every later read is checked by the
// reference model, the memory traffic of the line and the responses here.
void run_race(Env &env, Sweep &sweep, const Race &race) {
  const int slice = int(env.rng.below(8));
  const uint64_t base = line_addr(slice, sweep.set++ % 1024, 0x400 + uint32_t(env.rng.below(0x1000)));
  const uint64_t line = line_of(base);
  const int mem_port = slice / 2;
  const int reader = int(env.rng.below(uint64_t(env.num_ports)));
  const int writer = race.same_port ? reader : other_port(env, reader);
  const int second_writer = other_port(env, writer);
  char what[160];
  std::snprintf(what, sizeof what, "%s offset %+d, beat gap %d, %s", sweep.name, race.offset, race.beat_gap,
                kShapeNames[int(race.shape)]);

  // MEMORY HOOKS
  env.mem->cfg.latency = 2;
  env.mem->cfg.r_gap = 100;
  if (race.bad_half >= 0)
    env.mem->regions.push_back({base + 32 * uint64_t(race.bad_half), base + 32 * uint64_t(race.bad_half) + kBusBytes,
                                kSlverr, true, false});
  uint64_t fill_ar = kNever;
  int line_reads = 0, line_writes = 0;
  env.mem->on_read = [&](int, uint64_t read_line, uint64_t now) {
    if (read_line != line) return;
    if (line_reads++ == 0) fill_ar = now;
    // Only the fill fails, so that a refetch reads good data
    env.mem->regions.clear();
  };
  env.mem->on_write = [&](int, uint32_t, uint64_t addr, const std::vector<uint32_t> &, uint64_t) {
    if (line_of(addr) == line) line_writes++;
  };
  if (race.backpressure) {
    env.agents[size_t(reader)]->cfg.r_stall = env.rng.pct(50) ? 100 : 70;
    env.agents[size_t(writer)]->cfg.b_stall = 50;
    env.agents[size_t(second_writer)]->cfg.b_stall = 50;
  }

  const std::vector<uint32_t> before = counters(env);

  // READ MISS
  auto miss = make_read(base + 32 * uint64_t(race.crit), 1, 5, kWrap, uint32_t(env.rng.below(16)));
  miss->cache = 0xF;
  push(env, reader, miss);
  if (!env.run_until([&] { return fill_ar != kNever; }, 2000, "memory read of the fill")) return;

  // WRITES
  std::vector<TxnPtr> writes;
  const uint32_t id = uint32_t(env.rng.below(16));
  switch (race.shape) {
    case Shape::kCritHalf:
      writes.push_back(half_write(env, base, race.crit, id));
      break;
    case Shape::kOtherHalf:
      writes.push_back(half_write(env, base, 1 - race.crit, id));
      break;
    case Shape::kFullLine:
      writes.push_back(make_full_line_write(env.rng, line, id));
      break;
    case Shape::kBothHalves: {
      int first_half = int(env.rng.below(2));
      writes.push_back(half_write(env, base, first_half, id));
      writes.push_back(half_write(env, base, 1 - first_half, uint32_t(env.rng.below(16))));
      break;
    }
  }
  for (size_t n = 0; n < writes.size(); n++) {
    auto &write = writes[n];
    write->user = uint8_t(kWritePart + n);
    write->cache = env.rng.pct(70) ? 0xF : 0x2;
    if (race.backpressure) {
      write->w_delay = int(env.rng.below(5));
      write->w_gap = 50;
    }
  }
  auto racing_read = make_read(base, 1, 5, kIncr, uint32_t(env.rng.below(16)));
  racing_read->cache = env.rng.pct(50) ? 0xF : 0x2;
  racing_read->user = kRacingPart;
  const int racing_port = other_port(env, reader);

  // BEATS AND OFFERS
  // Memory latency is short and R is held, so the test alone places both
  // beats. A beat is presented only in a cycle with r_gap at 0, and
  // r_ready of a manager port is always high, so it moves in that cycle.
  const uint64_t release = fill_ar + kHold;
  const uint64_t offer = uint64_t(int64_t(release) + race.offset);
  const uint64_t racing_offer = offer + env.rng.below(8);
  uint64_t beat_at[2] = {kNever, kNever};
  int beats = 0;
  bool flipped = race.flip_half < 0;
  uint64_t valid_at = kNever;
  for (uint64_t limit = env.now() + 4000; env.now() < limit;) {
    uint64_t now = env.now();
    if (now == offer) push(env, writer, writes[0]);
    if (writes.size() > 1 && now == offer + uint64_t(race.second_delay)) push(env, second_writer, writes[1]);
    if (now == racing_offer) push(env, racing_port, racing_read);
    bool wanted = beats == 0 ? now >= release : beats == 1 && now >= beat_at[0] + 1 + uint64_t(race.beat_gap);
    env.mem->cfg.r_gap = wanted ? 0 : 100;
    uint64_t moved = env.mem->read_beats(mem_port);
    env.step();
    if (env.mem->read_beats(mem_port) != moved && beats < 2) beat_at[beats++] = now;
    if (!flipped && beats > 0 && valid_at == kNever && find_line(env, base).way >= 0) valid_at = now;
    if (!flipped && valid_at != kNever && now >= valid_at + uint64_t(race.flip_delay)) {
      int bit = int(env.rng.below(kDataBits));
      sweep.flips += flip_data_bits(env, base, race.flip_half, {bit});
      flipped = true;
    }
    if (beats == 2 && now > racing_offer + uint64_t(race.second_delay) && flipped) break;
  }
  env.mem->cfg.r_gap = 0;
  if (beats < 2) Log::error("%s: the fill's R beats were not taken (%d of 2)", what, beats);
  if (!flipped) Log::error("%s: line 0x%llx never became valid for the bit flip", what, (unsigned long long)line);

  // The reader's port holds R until a little after the race
  if (race.backpressure) {
    env.run(env.rng.below(40));
    env.agents[size_t(reader)]->cfg.r_stall = 0;
  }

  std::vector<TxnPtr> all = writes;
  all.push_back(miss);
  all.push_back(racing_read);
  bool finished = wait_all(env, all, 6000, "the racing requests");
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 0;
  if (!finished) return;

  // RESPONSES
  for (auto &write : writes) {
    check_resp(*write, kOkay, what);
    if (write->t_done <= beat_at[1])
      Log::error("%s: B of %s at %llu, before the second fill beat at %llu", what, write->str().c_str(),
                 (unsigned long long)write->t_done, (unsigned long long)beat_at[1]);
    sweep.note(*write, beat_at[0], beat_at[1]);
  }
  if (race.bad_half < 0) {
    check_resp(*miss, kOkay, what);
    check_resp(*racing_read, kOkay, what);
  } else if (miss->rresp.size() == 2) {
    for (int n = 0; n < 2; n++) {
      int expected = (race.crit ^ n) == race.bad_half ? kSlverr : kOkay;
      if (miss->rresp[size_t(n)] != expected)
        Log::error("%s: read miss beat %d (half %d) got %s, expected %s", what, n + 1, race.crit ^ n,
                   resp_name(miss->rresp[size_t(n)]), resp_name(expected));
    }
  }

  // READS AFTERWARDS
  std::vector<TxnPtr> after;
  for (int n = 0; n < 3; n++) {
    auto read = n < 2 ? make_read(base, 1, 5, kIncr, uint32_t(n)) : make_read(base + 32 * uint64_t(n & 1), 0, 5, kIncr, 9);
    read->cache = n == 1 ? 0x2 : 0xF;
    push(env, (reader + n) % env.num_ports, read);
    after.push_back(read);
  }
  if (!wait_all(env, after, 4000, "reads after the race")) return;
  for (auto &read : after) check_resp(*read, kOkay, what);
  env.drain();

  // MEMORY TRAFFIC
  // A good fill installs the line and every write merges or hits, so the
  // line is read from memory once and not written before the final clean.
  if (race.bad_half < 0 && (line_reads != 1 || line_writes != 0))
    Log::error("%s: %d memory reads and %d memory writes of line 0x%llx, expected the fill alone", what, line_reads,
               line_writes, (unsigned long long)line);
  env.mem->on_read = nullptr;
  env.mem->on_write = nullptr;
  env.mem->regions.clear();

  // COUNTERS
  // Every piece adds exactly one to HIT or MISS. A write that merged into
  // the fill is a miss and one that waited for the install is a hit.
  const std::vector<uint32_t> after_counts = counters(env);
  int write_hits = 0;
  for (size_t n = 0; n < 3; n++) {
    uint32_t hits = after_counts[2 * n] - before[2 * n];
    uint32_t misses = after_counts[2 * n + 1] - before[2 * n + 1];
    uint32_t expected = n < writes.size() || n == 2 ? 1 : 0;
    if (hits + misses != expected)
      Log::error("%s: partition %d counted %u hits and %u misses for %u pieces", what,
                 n < 2 ? kWritePart + int(n) : kRacingPart, hits, misses, expected);
    if (n == 0 && hits + misses == 1 && race.bad_half < 0)
      sweep.classify(hits == 1, int(int64_t(writes[0]->t_last_w) - int64_t(beat_at[0])));
    if (n < writes.size()) write_hits += int(hits);
  }
  if (writes.size() == 2 && race.bad_half < 0 && write_hits == 1) sweep.split++;
  sweep.trials++;
}

// Every offset of the window for each beat gap, with the shape chosen per
// offset. A single write whose last W beat is accepted 14 or more cycles
// before the first beat always merges, and one of a pair can hit from 23
// cycles before. Offers outside the window repeat the outcome of its ends,
// so they run only with +full_sweep.
void sweep_offsets(Env &env, Sweep &sweep, const std::vector<int> &gaps, const std::vector<Shape> &shapes,
                   const std::function<void(Race &)> &adjust) {
  const bool full = env.top_plusarg("full_sweep", 0) != 0;
  const int earliest = full ? kEarliest : kWindowEarliest;
  const int latest = full ? kLatest : kWindowLatest;
  for (int gap : gaps) {
    for (int offset = earliest; offset <= latest; offset++) {
      for (Shape shape : shapes) {
        Race race;
        race.offset = offset;
        race.beat_gap = gap;
        race.crit = int(env.rng.below(2));
        race.shape = shape;
        race.same_port = (offset & 3) == 0;
        race.second_delay = int(env.rng.below(4));
        if (adjust) adjust(race);
        run_race(env, sweep, race);
      }
    }
    char what[32];
    std::snprintf(what, sizeof what, "beat gap %d", gap);
    sweep.report(what);
  }
}

}  // namespace

// WRITES RACING A FILL
// A read miss of line L has its two R beats placed by the test, and writes
// to L are offered at every cycle from 28 before to 16 after the first beat
// (40 before to 40 after with +full_sweep).
// A write that reaches the slice before the first beat merges into the fill
// and one after it waits for the install and hits. Either way its bytes must
// be in every later read, and the line is fetched once and not written.
TOP_TEST(fill_race_partial) {
  env.apb_write(kRegPfCtrl, kPfOff);
  Sweep sweep{"fill_race_partial"};
  sweep.set = 0x100;
  sweep_offsets(env, sweep, {0, 2, 9}, {Shape::kCritHalf, Shape::kOtherHalf}, nullptr);
}

TOP_TEST(fill_race_full) {
  env.apb_write(kRegPfCtrl, kPfOff);
  Sweep sweep{"fill_race_full"};
  sweep.set = 0x200;
  sweep_offsets(env, sweep, {0, 5}, {Shape::kFullLine}, nullptr);
}

// Two partial writes, one to each half, from two ports up to three cycles
// apart, so that one can merge while the other waits for the install
TOP_TEST(fill_race_halves) {
  env.apb_write(kRegPfCtrl, kPfOff);
  Sweep sweep{"fill_race_halves"};
  sweep.set = 0x280;
  sweep_offsets(env, sweep, {0, 1, 6}, {Shape::kBothHalves}, nullptr);
}

// The reader's port holds r_ready low for all or most cycles, the writers'
// ports stall B, and the writes' W beats come late and with gaps
TOP_TEST(fill_race_backpressure) {
  env.apb_write(kRegPfCtrl, kPfOff);
  Sweep sweep{"fill_race_backpressure"};
  sweep.set = 0x300;
  sweep_offsets(env, sweep, {0, 3}, {Shape::kCritHalf, Shape::kFullLine},
                [](Race &race) { race.backpressure = true; });
}

// ERRORS ON THE FILL
// First a single flipped bit in one half of the line as soon as its tag is
// valid, which must be corrected under the racing writes. Then the fill
// beat of one half returns SLVERR. Readers waiting on the fill get it on
// that half only, writes that merged leave as a write-through, and writes
// that waited miss again. Later reads get OKAY and the written bytes.
TOP_TEST(fill_race_errors) {
  env.apb_write(kRegPfCtrl, kPfOff);
  Sweep flips{"fill_race_errors"};
  flips.set = 0x380;
  const uint32_t corrected = env.apb_read(kRegErrCount) & 0xFFFF;
  sweep_offsets(env, flips, {0, 4}, {Shape::kBothHalves},
                [&](Race &race) {
                  race.flip_half = int(env.rng.below(2));
                  race.flip_delay = int(env.rng.below(16));
                });
  Log::info("fill_race_errors: ERR_COUNT[0] rose by %u during the sweep with flipped bits",
            (env.apb_read(kRegErrCount) & 0xFFFF) - corrected);
  Sweep errors{"fill_race_errors"};
  errors.set = 0x3C0;
  sweep_offsets(env, errors, {0, 4}, {Shape::kCritHalf, Shape::kOtherHalf},
                [&](Race &race) { race.bad_half = int(env.rng.below(2)); });
}
