#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "slice_bench.h"

namespace {

uint64_t full_mask() { return ~uint64_t{0}; }

// Both halves, a few bytes each, so that a write is a read-modify-write of each.
uint64_t split_mask(Bench& bench) {
  uint64_t mask = bench.rng() & 0x00ff00ff00ff00ffull;
  return mask | 0x0000000100000001ull;
}

std::vector<uint64_t> set_lines(Bench& bench, int set, int count, uint64_t first_tag) {
  std::vector<uint64_t> lines;
  for (int index = 0; index < count; index++) {
    lines.push_back(bench.make_line(set, first_tag + static_cast<uint64_t>(index)));
  }
  return lines;
}

void must_issue(Bench& bench, const ReqPtr& req) {
  bench.run_until([&] { return bench.tag_free(req->port, req->op); }, 20000, "a free tag");
  bench.issue(req);
}

void fill_dirty(Bench& bench, const std::vector<uint64_t>& lines, int part = 0) {
  for (size_t index = 0; index < lines.size(); index++) {
    must_issue(bench, bench.write(lines[index], static_cast<int>(index % kPorts), full_mask(), part));
  }
  bench.drain();
}

void fill_clean(Bench& bench, const std::vector<uint64_t>& lines, int part = 0) {
  for (size_t index = 0; index < lines.size(); index++) {
    must_issue(bench, bench.read(lines[index], static_cast<int>(index % kPorts), part));
  }
  bench.drain();
}

void wait_cycle(Bench& bench, uint64_t target) {
  if (bench.cycle < target) bench.run(target - bench.cycle);
}

void fixed_memory(Bench& bench, int read_latency, int b_latency) {
  bench.knobs.rd_lat_min = bench.knobs.rd_lat_max = read_latency;
  bench.knobs.b_lat_min = bench.knobs.b_lat_max = b_latency;
  bench.knobs.reorder = false;
  bench.knobs.interleave = false;
  bench.knobs.rsp_rate = 100;
  bench.knobs.mem_req_ready = 100;
  bench.knobs.wbeat_ready = 100;
  bench.knobs.wpull_rate = 100;
  bench.knobs.req_rate = 100;
  bench.knobs.wdata_rate = 100;
  bench.knobs.write_lag_max = 0;
  bench.knobs.credit_lat_min = bench.knobs.credit_lat_max = 1;
}

void use_partitions(Bench& bench) {
  bench.parts[1].way_mask = 0x000f;
  bench.parts[2].way_mask = 0x0ff0;
  bench.parts[3].way_mask = 0xff00;
}

std::vector<uint64_t> pool(Bench& bench, const std::vector<int>& sets, int per_set) {
  std::vector<uint64_t> lines;
  for (int set : sets) {
    auto more = set_lines(bench, set, per_set, 0x100 + static_cast<uint64_t>(set) * 64);
    lines.insert(lines.end(), more.begin(), more.end());
  }
  return lines;
}

// BASIC OPERATION
void basic_read_write(Bench& bench) {
  fixed_memory(bench, 30, 20);
  uint64_t line = bench.make_line(5, 0x123);
  for (int crit = 0; crit < 2; crit++) {
    bench.issue(bench.read_mask(line, 0, full_mask(), crit));
    bench.drain(3000);
  }
  bench.issue(bench.write(line, 1, split_mask(bench)));
  bench.drain(3000);
  bench.issue(bench.read(line, 2));
  bench.drain(3000);
  uint64_t other = bench.make_line(6, 0x124);
  bench.issue(bench.write(other, 3, full_mask()));
  bench.drain(3000);
  bench.issue(bench.write(bench.make_line(7, 0x125), 3, split_mask(bench)));
  bench.drain(3000);
  bench.issue(bench.read_mask(other, 0, uint64_t{0xffffffff} << 32, 1));
  bench.drain(3000);
}

// RANDOM TRAFFIC
void random_mixed(Bench& bench) {
  use_partitions(bench);
  Traffic traffic;
  traffic.lines = pool(bench, {3, 4, 517, 1023}, 24);
  traffic.parts = {0, 1, 2, 3};
  traffic.count = 20000;
  bench.run_traffic(traffic);
}

void random_hash_plain(Bench& bench) {
  Traffic traffic;
  traffic.lines = pool(bench, {0, 77}, 40);
  traffic.pct_alloc = 70;
  traffic.count = 15000;
  bench.run_traffic(traffic);
}

void random_backpressure(Bench& bench) {
  use_partitions(bench);
  bench.knobs.credit_lat_min = 1;
  bench.knobs.credit_lat_max = 60;
  bench.knobs.mem_req_ready = 30;
  bench.knobs.wbeat_ready = 25;
  bench.knobs.wpull_rate = 20;
  bench.knobs.rd_lat_min = 50;
  bench.knobs.rd_lat_max = 300;
  bench.knobs.rsp_rate = 50;
  Traffic traffic;
  traffic.lines = pool(bench, {9, 10}, 28);
  traffic.parts = {0, 2, 3};
  traffic.count = 10000;
  bench.run_traffic(traffic);
}

void random_noalloc(Bench& bench) {
  Traffic traffic;
  traffic.lines = pool(bench, {100, 200, 300}, 20);
  traffic.pct_alloc = 25;
  traffic.pct_full = 25;
  traffic.pct_read = 45;
  traffic.pct_write = 50;
  traffic.count = 15000;
  bench.run_traffic(traffic);
}

void errors_fill_and_write_through(Bench& bench) {
  Traffic traffic;
  traffic.lines = pool(bench, {12, 13, 14}, 24);
  bench.read_error_lines[traffic.lines[0]] = RespSlverr;
  bench.read_error_lines[traffic.lines[1]] = RespDecerr;
  bench.write_error_lines[traffic.lines[2]] = RespSlverr;
  bench.knobs.rd_err_permille = 80;
  bench.knobs.wr_err_permille = 80;
  traffic.pct_alloc = 60;
  traffic.count = 15000;
  bench.run_traffic(traffic);
}

// Verdicts return in the order the slice accepted its exclusive writes.
void exclusive_verdicts(Bench& bench) {
  Traffic traffic;
  traffic.lines = pool(bench, {60, 61}, 10);
  traffic.pct_excl = 30;
  traffic.count = 10000;
  bench.run_traffic(traffic);
}

// STRESS
void stress_mshr_full(Bench& bench) {
  bench.knobs.rd_lat_min = 300;
  bench.knobs.rd_lat_max = 500;
  bench.knobs.mem_req_ready = 100;
  std::vector<int> sets;
  for (int set = 0; set < 64; set++) sets.push_back(set * 16 + 5);
  Traffic traffic;
  traffic.lines = pool(bench, sets, 4);
  traffic.pct_read = 85;
  traffic.pct_write = 10;
  traffic.pct_alloc = 90;
  traffic.tag_limit = kTags;
  traffic.queue_limit = 8;
  traffic.rate = 100;
  traffic.count = 1500;
  bench.run_traffic(traffic);
  bench.drain();
  if (bench.max_mshr_reads < bench.num_mshrs) {
    bench.fail("stress did not fill the MSHRs: at most " + std::to_string(bench.max_mshr_reads) +
               " memory reads outstanding");
  }
}

void stress_wbb_full(Bench& bench) {
  std::vector<int> sets = {20, 21, 22, 23, 24, 25, 26, 27};
  for (int set : sets) fill_dirty(bench, set_lines(bench, set, kWays, 0x900));
  bench.knobs.wpull_rate = 3;
  bench.knobs.max_pulls = 1;
  bench.knobs.wbeat_ready = 20;
  bench.knobs.mem_req_ready = 100;
  Traffic traffic;
  traffic.lines = pool(bench, sets, 40);
  traffic.pct_read = 40;
  traffic.pct_write = 58;
  traffic.pct_full = 60;
  traffic.pct_alloc = 95;
  traffic.tag_limit = 32;
  traffic.rate = 100;
  traffic.count = 2500;
  bench.run_traffic(traffic);
  bench.drain();
  if (bench.max_wbb_unwritten < bench.num_wbb) {
    bench.fail("stress did not fill the write-back buffer: at most " +
               std::to_string(bench.max_wbb_unwritten) + " write-backs waited for W");
  }
}

// Non-allocating and partial writes keep each line at memory for a long
// round trip, so that every other request to it waits in the replay queue.
void stress_replay_full(Bench& bench) {
  bench.knobs.rd_lat_min = 150;
  bench.knobs.rd_lat_max = 250;
  bench.knobs.b_lat_min = 150;
  bench.knobs.b_lat_max = 300;
  Traffic traffic;
  traffic.lines = {bench.make_line(40, 0x11), bench.make_line(40, 0x12), bench.make_line(41, 0x13)};
  traffic.pct_read = 50;
  traffic.pct_write = 45;
  traffic.pct_full = 20;
  traffic.pct_alloc = 15;
  traffic.tag_limit = kTags;
  traffic.queue_limit = 8;
  traffic.rate = 100;
  traffic.count = 1500;
  bench.run_traffic(traffic);
}

// DIRECTED CASES
// The read of the first line is the likely victim under NRU, so it goes first
// at every offset after the miss that evicts it.
void victim_just_moved_to_wbb(Bench& bench) {
  for (int offset = 0; offset < 16; offset++) {
    int set = 500 + offset;
    auto lines = set_lines(bench, set, kWays, 0x40);
    fixed_memory(bench, 30, 40);
    fill_dirty(bench, lines);
    bench.knobs.wbeat_ready = 5;
    bench.knobs.wpull_rate = 10;
    must_issue(bench, bench.read(bench.make_line(set, 0x7f), 0));
    bench.run(static_cast<uint64_t>(offset));
    for (size_t index = 0; index < lines.size(); index++) {
      must_issue(bench, bench.read(lines[index], 1 + static_cast<int>(index % 3)));
    }
    bench.drain();
  }
}

void two_misses_one_set(Bench& bench) {
  bench.parts[1].way_mask = 0x0006;
  bench.parts[2].way_mask = 0x0700;
  int iteration = 0;
  for (int count = 2; count <= 3; count++) {
    for (int spacing = 0; spacing <= 5; spacing++) {
      for (int stash = 0; stash < 2; stash++) {
        int set = 600 + iteration++;
        int part = count - 1;
        auto lines = set_lines(bench, set, count, 0x55);
        for (int index = 0; index < count; index++) {
          if (stash) {
            bench.issue(bench.write(lines[index], index, full_mask(), part));
          } else {
            bench.issue(bench.read(lines[index], index, part));
          }
          bench.run(static_cast<uint64_t>(spacing));
        }
        bench.drain();
        std::vector<int> reads_before;
        for (uint64_t line : lines) reads_before.push_back(bench.state(line).mem_reads);
        for (int index = 0; index < count; index++) {
          bench.issue(bench.read(lines[index], index, 0, false));
        }
        bench.drain();
        for (int index = 0; index < count; index++) {
          if (bench.state(lines[index]).mem_reads != reads_before[index]) {
            bench.fail("set " + std::to_string(set) + ": " + std::to_string(count) +
                       (stash ? " stashes" : " misses") + " spaced " + std::to_string(spacing) +
                       " cycles into a " + std::to_string(count) + "-way partition, line " +
                       std::to_string(index) + " was not kept");
          }
        }
      }
    }
  }
}

void read_races_prefetch_fill(Bench& bench) {
  const int latency = 40;
  fixed_memory(bench, latency, 20);
  for (int offset = -12; offset <= 12; offset++) {
    int set = 300 + offset + 12;
    uint64_t line = bench.make_line(set, 0x33);
    LineState& entry = bench.state(line);
    bench.issue(bench.prefetch(line, 0));
    bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the prefetch's memory read");
    wait_cycle(bench, entry.last_read_req_cycle + latency + offset);
    bench.issue(bench.read(line, 1));
    bench.issue(bench.read_mask(line, 2, uint64_t{0xffffffff} << 32, 1));
    bench.drain();
  }
}

// A read that arrives once the failing fill has begun must replay and fetch
// again, so it cannot take that fill's error.
void read_races_failed_fill(Bench& bench) {
  const int latency = 40;
  fixed_memory(bench, latency, 20);
  for (int variant = 0; variant < 4; variant++) {
    bool alloc = variant & 1;
    uint64_t first_mask = variant & 2 ? uint64_t{0xffffffff} << 32 : full_mask();
    for (int offset = -6; offset <= 6; offset++) {
      int set = 340 + offset + 6;
      uint64_t line = bench.make_line(set, 0x35 + static_cast<uint64_t>(variant));
      LineState& entry = bench.state(line);
      bench.read_error_once[line] = RespSlverr;
      bench.issue(bench.read_mask(line, 0, first_mask, 1, 0, alloc));
      bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the miss's memory read");
      wait_cycle(bench, entry.last_read_req_cycle + latency + offset);
      bench.issue(bench.read(line, 1, 0, alloc));
      bench.drain();
    }
  }
}

void write_behind_read_same_line(Bench& bench) {
  fixed_memory(bench, 30, 20);
  int iteration = 0;
  for (int hit = 0; hit < 2; hit++) {
    for (int gap = 0; gap <= 8; gap++) {
      uint64_t line = bench.make_line(700 + iteration++, 0x21);
      if (hit) fill_clean(bench, {line});
      bench.issue(bench.read(line, 0));
      bench.run(static_cast<uint64_t>(gap));
      uint64_t mask = (gap % 3 == 0) ? full_mask() : split_mask(bench);
      bench.issue(bench.write(line, 1, mask));
      bench.issue(bench.read(line, 2));
      bench.drain();
    }
  }
}

void wbb_freed_at_w_accept(Bench& bench) {
  std::vector<int> sets = {800, 801};
  std::vector<uint64_t> victims;
  fixed_memory(bench, 30, 20);
  for (int set : sets) {
    auto lines = set_lines(bench, set, kWays, 0x60);
    fill_dirty(bench, lines);
    victims.insert(victims.end(), lines.begin(), lines.end());
  }
  bench.knobs.b_lat_min = bench.knobs.b_lat_max = 700;
  bench.knobs.max_pulls = 4;
  int port = 0;
  for (int set : sets) {
    for (uint64_t line : set_lines(bench, set, kWays, 0x80)) {
      must_issue(bench, bench.read(line, port));
      port = (port + 1) % kPorts;
    }
  }
  bench.run(250);
  for (size_t index = 0; index < victims.size(); index += 3) {
    must_issue(bench, bench.read(victims[index], 0));
    must_issue(bench, bench.write(victims[index + 1], 1, split_mask(bench)));
  }
  bench.drain();
  if (bench.max_wbb_in_flight <= bench.num_wbb) {
    bench.fail("write-back entries were not freed at W acceptance: at most " +
               std::to_string(bench.max_wbb_in_flight) + " write-backs awaited B");
  }
}

// A victim read booked into a free data-store slot ahead of an older partial
// write to the same way would write stale data back to memory.
void victim_read_after_partial_write(Bench& bench) {
  fixed_memory(bench, 20, 20);
  auto busy = set_lines(bench, 900, 8, 0x70);
  fill_clean(bench, busy);
  int iteration = 0;
  for (int hits : {0, 2, 4, 7}) {
    for (int gap = 0; gap <= 5; gap++) {
      int set = 901 + iteration++;
      auto lines = set_lines(bench, set, kWays, 0x71);
      fill_clean(bench, lines);
      fill_clean(bench, lines);
      for (int index = 0; index < hits; index++) bench.issue(bench.read(busy[index], 1));
      bench.issue(bench.write(lines[0], 1, split_mask(bench)));
      bench.run(static_cast<uint64_t>(hits + gap));
      bench.issue(bench.read(bench.make_line(set, 0xf0), 2));
      bench.drain();
      bench.issue(bench.read(lines[0], 3, 0, false));
      bench.drain();
    }
  }
}

void write_merge_after_fill_copied(Bench& bench) {
  const int latency = 40;
  fixed_memory(bench, latency, 20);
  for (int offset = -10; offset <= 12; offset++) {
    int set = 200 + offset + 10;
    uint64_t line = bench.make_line(set, 0x44);
    LineState& entry = bench.state(line);
    bench.issue(bench.read(line, 0));
    bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the miss's memory read");
    wait_cycle(bench, entry.last_read_req_cycle + latency + offset);
    uint64_t mask = offset % 3 == 0   ? (bench.rng() & 0xffffffffull) | 1
                    : offset % 3 == 1 ? split_mask(bench)
                                      : (bench.rng() & 0xffffffff00000000ull) | (uint64_t{1} << 32);
    bench.issue(bench.write(line, 1, mask));
    bench.issue(bench.read(line, 2));
    bench.drain();
    bench.issue(bench.read(line, 3, 0, false));
    bench.drain();
  }
}

// The write-back's B arrives a fixed time after its last W beat, so requests
// can be placed on either side of it.
void request_waits_for_b_already_arrived(Bench& bench) {
  const int b_latency = 60;
  int iteration = 0;
  for (int offset = -12; offset <= 8; offset++) {
    int set = 400 + iteration++;
    fixed_memory(bench, 30, b_latency);
    bench.knobs.hang_cycles = 5000;
    auto lines = set_lines(bench, set, kWays, 0x90);
    fill_dirty(bench, lines);
    std::vector<int> writes_before;
    for (uint64_t line : lines) writes_before.push_back(bench.state(line).mem_writes);
    bench.issue(bench.read(bench.make_line(set, 0xa0), 0));
    uint64_t victim = 0;
    bench.run_until(
        [&] {
          for (size_t index = 0; index < lines.size(); index++) {
            LineState& entry = bench.state(lines[index]);
            if (entry.mem_writes > writes_before[index] && entry.last_wlast_cycle > 0 &&
                entry.last_wlast_cycle >= entry.last_write_req_cycle) {
              victim = lines[index];
              return true;
            }
          }
          return false;
        },
        3000, "a write-back of the victim");
    wait_cycle(bench, bench.state(victim).last_wlast_cycle + b_latency + offset);
    if (offset % 2 == 0) {
      bench.issue(bench.read(victim, 1));
    } else {
      bench.issue(bench.write(victim, 1, split_mask(bench)));
    }
    bench.issue(bench.read(victim, 2));
    bench.drain();
  }
}

void partial_write_merged_into_fill_that_returns_slverr(Bench& bench) {
  fixed_memory(bench, 60, 20);
  int iteration = 0;
  for (int error : {RespSlverr, RespDecerr}) {
    for (int gap = 0; gap <= 4; gap++) {
      for (int through_error = 0; through_error < 2; through_error++) {
        uint64_t line = bench.make_line(960 + iteration++, 0x66);
        bench.read_error_once[line] = error;
        if (through_error) bench.write_error_lines[line] = RespSlverr;
        ReqPtr miss = bench.read(line, 0);
        miss->expect_resp = error;
        bench.issue(miss);
        bench.run(static_cast<uint64_t>(gap + 1));
        ReqPtr write = bench.write(line, 1, gap % 2 ? split_mask(bench) : uint64_t{0xff00});
        write->expect_resp = through_error ? RespSlverr : RespOkay;
        bench.issue(write);
        bench.drain();
        bench.write_error_lines.erase(line);
        ReqPtr after = bench.read(line, 2);
        after->expect_resp = RespOkay;
        bench.issue(after);
        bench.drain();
      }
    }
  }
}

// PARTITIONS
// A line is resident when a non-allocating read of it needs no memory read.
void partition_way_mask(Bench& bench) {
  bench.parts[1].way_mask = 0x0003;
  bench.parts[2].way_mask = 0xfffc;
  bench.parts[3].way_mask = 0x0030;
  bench.parts[4].way_mask = 0x0000;
  bench.way_disable = 0x0010;
  bench.apply_cfg();
  const int set = 1000;

  auto own = set_lines(bench, set, 2, 0x200);
  fill_clean(bench, own, 1);
  Traffic traffic;
  traffic.lines = set_lines(bench, set, 60, 0x300);
  traffic.parts = {2};
  traffic.pct_alloc = 100;
  traffic.count = 1500;
  bench.run_traffic(traffic);
  bench.drain();

  auto probe = [&](const std::vector<uint64_t>& lines) {
    int misses = 0;
    for (uint64_t line : lines) {
      int before = bench.state(line).mem_reads;
      bench.issue(bench.read(line, 3, 0, false));
      bench.drain();
      misses += bench.state(line).mem_reads != before;
    }
    return misses;
  };
  int lost = probe(own);
  if (lost) {
    bench.fail("partition 2 evicted " + std::to_string(lost) +
               " lines of partition 1 from ways outside its own mask");
  }

  auto third = set_lines(bench, set, 3, 0x200);
  fill_clean(bench, {third[2]}, 1);
  if (probe(third) == 0) bench.fail("partition 1 held three lines in a two-way mask");

  auto narrow = set_lines(bench, set, 2, 0x400);
  fill_clean(bench, narrow, 3);
  if (probe(narrow) == 0) bench.fail("partition 3 held two lines in one enabled way");

  auto none = set_lines(bench, set, 1, 0x500);
  fill_clean(bench, none, 4);
  if (probe(none) == 0) bench.fail("partition 4 with an empty mask allocated");
}

// RESET
void reset_mid_traffic(Bench& bench) {
  use_partitions(bench);
  Traffic traffic;
  traffic.lines = pool(bench, {50, 51}, 24);
  traffic.parts = {0, 1, 2};
  traffic.count = 1500;
  bench.run_traffic(traffic);
  bench.mid_reset(6);
  bench.wait_init();
  bench.knobs.req_rate = 100;
  bench.issue(bench.read(traffic.lines[0], 0));
  bench.drain();
  bench.knobs.req_rate = 90;
  bench.run_traffic(traffic);
}

struct TestCase {
  const char* name;
  void (*body)(Bench&);
  bool hash_plain;
};

const TestCase kTests[] = {
    {"basic_read_write", basic_read_write, false},
    {"random_mixed", random_mixed, false},
    {"random_hash_plain", random_hash_plain, true},
    {"random_backpressure", random_backpressure, false},
    {"random_noalloc", random_noalloc, false},
    {"errors_fill_and_write_through", errors_fill_and_write_through, false},
    {"exclusive_verdicts", exclusive_verdicts, false},
    {"stress_mshr_full", stress_mshr_full, false},
    {"stress_wbb_full", stress_wbb_full, false},
    {"stress_replay_full", stress_replay_full, false},
    {"victim_just_moved_to_wbb", victim_just_moved_to_wbb, false},
    {"two_misses_one_set", two_misses_one_set, false},
    {"read_races_prefetch_fill", read_races_prefetch_fill, false},
    {"read_races_failed_fill", read_races_failed_fill, false},
    {"write_behind_read_same_line", write_behind_read_same_line, false},
    {"wbb_freed_at_w_accept", wbb_freed_at_w_accept, false},
    {"victim_read_after_partial_write", victim_read_after_partial_write, false},
    {"write_merge_after_fill_copied", write_merge_after_fill_copied, false},
    {"request_waits_for_b_already_arrived", request_waits_for_b_already_arrived, false},
    {"partial_write_merged_into_fill_that_returns_slverr",
     partial_write_merged_into_fill_that_returns_slverr, false},
    {"partition_way_mask", partition_way_mask, false},
    {"reset_mid_traffic", reset_mid_traffic, false},
};

const char* plus_arg(int argc, char** argv, const char* prefix) {
  size_t length = std::strlen(prefix);
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], prefix, length) == 0) return argv[index] + length;
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* name = plus_arg(argc, argv, "+test=");
  const char* seed_text = plus_arg(argc, argv, "+verilator+seed+");
  if (!name) {
    std::printf("usage: %s +test=NAME +verilator+seed+N [+trace]\n", argv[0]);
    for (const auto& test : kTests) std::printf("  %s\n", test.name);
    return 2;
  }
  const TestCase* chosen = nullptr;
  for (const auto& test : kTests) {
    if (std::strcmp(test.name, name) == 0) chosen = &test;
  }
  if (!chosen) {
    std::printf("FAIL %s: no such test\n", name);
    return 2;
  }
  uint64_t seed = seed_text ? std::strtoull(seed_text, nullptr, 0) : 1;

  Bench bench(context.get(), seed * 1000003u + std::strlen(name));
  bench.hash_plain = chosen->hash_plain;
  bench.trace = plus_arg(argc, argv, "+trace") != nullptr;
  try {
    bench.apply_cfg();
    bench.reset();
    bench.wait_init();
    chosen->body(bench);
    bench.finish();
  } catch (const TestAbort&) {
    std::printf("test stopped early\n");
  }
  if (bench.errors.empty()) {
    std::printf("PASS %s seed %llu\n", name, static_cast<unsigned long long>(seed));
    return 0;
  }
  std::printf("FAIL %s seed %llu: %zu errors\n", name, static_cast<unsigned long long>(seed),
              bench.errors.size());
  return 1;
}
