#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>

#include "slice_bench.h"

namespace {

uint64_t full_mask() { return ~uint64_t{0}; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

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

// A partition whose mask holds one way evicts exactly the line in that way.
void one_way(Bench& bench, int part, int way) { bench.parts[part].way_mask = 1u << way; }

void expect_way(Bench& bench, uint64_t line, int way) {
  int found = bench.locate(line);
  if (found != way) {
    bench.fail("line " + hex(line) + " allocated in way " + std::to_string(found) +
               ", outside the one-way mask of way " + std::to_string(way));
    throw TestAbort("way");
  }
}

void wait_written_back(Bench& bench, uint64_t line, int writes_before) {
  LineState& entry = bench.state(line);
  bench.run_until([&] { return entry.mem_writes > writes_before && !entry.mem_busy; }, 5000,
                  "the victim's write-back and its B");
}

// Bytes of the last reference version under the mask must be in memory.
void expect_memory(Bench& bench, uint64_t line, uint64_t mask, const char* what) {
  Line image = bench.memory_line(line);
  const Line& expect = bench.state(line).versions.back();
  for (int byte = 0; byte < kLineBytes; byte++) {
    if (((mask >> byte) & 1) && image[byte] != expect[byte]) {
      bench.fail(std::string(what) + ": memory byte " + std::to_string(byte) + " of line " +
                 hex(line) + " is " + std::to_string(image[byte]) + ", expected " +
                 std::to_string(expect[byte]));
      return;
    }
  }
}

ReqPtr read_okay(Bench& bench, uint64_t line, int port, int part = 0, bool alloc = true) {
  ReqPtr req = bench.read(line, port, part, alloc);
  req->expect_resp = RespOkay;
  bench.issue(req);
  return req;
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

// Slow verdicts on back-to-back exclusive writes fill the verdict table, so
// the slice input closes until a write has used its own.
void exclusive_verdicts_table_full(Bench& bench) {
  bench.knobs.verdict_lat_min = 40;
  bench.knobs.verdict_lat_max = 60;
  Traffic traffic;
  traffic.lines = pool(bench, {12, 300, 701}, 16);
  traffic.pct_read = 10;
  traffic.pct_write = 90;
  traffic.pct_excl = 100;
  traffic.rate = 100;
  traffic.queue_limit = 8;
  traffic.count = 3000;
  bench.run_traffic(traffic);
  bench.drain();
  if (bench.verdict_full_cycles == 0) bench.fail("the verdict table never filled");
}

// One port returns its credits slowly, so its responses wait in the slice.
// Fills forwarded to several targets, reads served from the write-back
// buffer and write acknowledgements all meet in that port's queue while the
// other ports go on.
void rsp_queue_slow_port(Bench& bench) {
  bench.knobs.slow_port = 0;
  bench.knobs.slow_credit_lat = 40;
  bench.knobs.rd_lat_min = 20;
  bench.knobs.rd_lat_max = 80;
  Traffic traffic;
  traffic.lines = pool(bench, {40, 41}, 24);
  traffic.pct_read = 70;
  traffic.pct_write = 28;
  traffic.pct_alloc = 90;
  traffic.rate = 100;
  traffic.count = 8000;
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

// A prefetch whose fill fails is logged only if a demand read merged into
// it, and then once for each failing beat. A read that arrives once the
// first beat is in replays and fetches again, so the prefetch stays unlogged.
void failed_prefetch_fill_logging(Bench& bench) {
  const int latency = 40;
  fixed_memory(bench, latency, 20);
  auto prefetch_failing = [&](uint64_t line) {
    LineState& entry = bench.state(line);
    bench.read_error_once[line] = RespSlverr;
    bench.issue(bench.prefetch(line, 0));
    bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the prefetch's memory read");
  };
  auto expect_records = [&](uint64_t line, int expected, const std::string& what) {
    bench.settle();
    int logged = bench.records(ErrFillResp, line);
    if (logged != expected) {
      bench.fail(what + ": line " + hex(line) + " has " + std::to_string(logged) +
                 " fill error records, expected " + std::to_string(expected));
    }
  };

  // No demand read
  uint64_t alone = bench.make_line(380, 0x37);
  prefetch_failing(alone);
  bench.drain();
  expect_records(alone, 0, "failed prefetch with no reader");

  // A read merged ahead of the fill
  uint64_t merged = bench.make_line(381, 0x37);
  prefetch_failing(merged);
  ReqPtr read = bench.read(merged, 1);
  read->expect_resp = RespSlverr;
  bench.issue(read);
  bench.drain();
  expect_records(merged, 2, "failed prefetch with a merged read");

  // A write merged ahead of the fill leaves as a write-through
  uint64_t written = bench.make_line(382, 0x37);
  prefetch_failing(written);
  ReqPtr write = bench.write(written, 2, split_mask(bench));
  write->expect_resp = RespOkay;
  bench.issue(write);
  bench.drain();
  expect_records(written, 0, "failed prefetch with a merged write");

  // Reads around the first fill beat either merge and take SLVERR, or
  // replay and fetch the line again
  int merges = 0;
  int replays = 0;
  for (int offset = -6; offset <= 6; offset++) {
    uint64_t line = bench.make_line(390 + offset + 6, 0x38);
    LineState& entry = bench.state(line);
    prefetch_failing(line);
    wait_cycle(bench, entry.last_read_req_cycle + latency + offset);
    ReqPtr racing = bench.read(line, 1);
    bench.issue(racing);
    bench.drain();
    bool took_error = racing->resp_seen == RespSlverr;
    if (took_error) {
      merges++;
    } else {
      replays++;
    }
    expect_records(line, took_error ? 2 : 0,
                   "read " + std::to_string(offset) + " cycles from the failed prefetch fill");
  }
  if (merges == 0 || replays == 0) {
    bench.fail("reads around the first fill beat gave " + std::to_string(merges) + " merges and " +
               std::to_string(replays) + " replays, so one case did not arise");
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
  // Normal insertion, so that every miss evicts one of the dirty lines
  // rather than a line it has just filled.
  bench.parts[0].insert = 1;
  bench.apply_cfg();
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

  // The model's case: A clean in the only way of its partition, read hits to
  // another set ahead of a partial write to A, then a miss that evicts A.
  // Everything goes through one port so that it reaches the slice in order.
  one_way(bench, 1, 0);
  for (int hits : {0, 1, 2, 3, 4}) {
    for (int gap = 0; gap <= 6; gap++) {
      for (int split = 0; split < 2; split++) {
        int set = 20 + iteration++;
        uint64_t victim = bench.make_line(set, 0x74);
        bench.issue(bench.read(victim, 1, 1));
        bench.drain();
        expect_way(bench, victim, 0);
        int writes_before = bench.state(victim).mem_writes;
        for (int index = 0; index < hits; index++) bench.issue(bench.read(busy[index], 1));
        uint64_t mask = split ? split_mask(bench) : (bench.rng() & 0xffffffffull) | 1;
        bench.issue(bench.write(victim, 1, mask, 1));
        bench.run(static_cast<uint64_t>(gap));
        bench.issue(bench.read(bench.make_line(set, 0x75), 1, 1));
        bench.drain();
        wait_written_back(bench, victim, writes_before);
        expect_memory(bench, victim, mask, "victim written back after a partial write");
        read_okay(bench, victim, 3, 0, false);
        bench.drain();
      }
    }
  }
}

// A fill written into the victim way in a free slot ahead of the victim read
// would send the new line's data to the victim's address.
void victim_read_after_fill(Bench& bench) {
  fixed_memory(bench, 20, 20);
  auto busy = set_lines(bench, 890, 8, 0x72);
  fill_clean(bench, busy);
  one_way(bench, 1, 0);
  int iteration = 0;
  for (int latency : {0, 1, 2, 3, 5}) {
    for (int hits : {0, 1, 2, 3, 4, 6}) {
      for (int gap = 0; gap <= 2; gap++) {
        fixed_memory(bench, latency, 20);
        int set = 20 + iteration++;
        uint64_t victim = bench.make_line(set, 0x81);
        uint64_t mask = iteration % 3 ? full_mask() : split_mask(bench);
        if (mask != full_mask()) {
          bench.issue(bench.read(victim, 1, 1));
          bench.drain();
        }
        bench.issue(bench.write(victim, 1, mask, 1));
        bench.drain();
        expect_way(bench, victim, 0);
        if (!bench.tag_entry(set_of(victim), 0).dirty) bench.fail("line " + hex(victim) + " is not dirty after a write hit");
        int writes_before = bench.state(victim).mem_writes;
        for (int index = 0; index < hits; index++) bench.issue(bench.read(busy[index], 1));
        bench.run(static_cast<uint64_t>(gap));
        bench.issue(bench.read(bench.make_line(set, 0x82), 1, 1));
        bench.drain();
        wait_written_back(bench, victim, writes_before);
        expect_memory(bench, victim, full_mask(), "victim written back while the new line filled");
        read_okay(bench, victim, 3, 0, false);
        bench.drain();
      }
    }
  }
}

void write_merge_after_install(Bench& bench) {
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

  // The model's case: the shortest memory latency, and the write a few cycles
  // behind its read miss on the same port, so that it is in S1 or S2 when the
  // fill's first half arrives.
  int iteration = 0;
  for (int fill_latency : {0, 1, 2, 3}) {
    fixed_memory(bench, fill_latency, 20);
    for (int gap = 0; gap <= 6; gap++) {
      for (int crit = 0; crit < 2; crit++) {
        for (int shape = 0; shape < 3; shape++) {
          uint64_t line = bench.make_line(240 + iteration++, 0x45);
          bench.issue(bench.read_mask(line, 0, full_mask(), crit));
          bench.run(static_cast<uint64_t>(gap));
          uint64_t mask = shape == 0   ? (bench.rng() & 0xffffffffull) | 1
                          : shape == 1 ? (bench.rng() & 0xffffffff00000000ull) | (uint64_t{1} << 32)
                                       : split_mask(bench);
          bench.issue(bench.write(line, 0, mask));
          bench.drain();
          read_okay(bench, line, 3, 0, false);
          bench.drain();
        }
      }
    }
  }
}

// WRITES AROUND THE FILL BEATS
// The memory return is held and the test releases the fill's two beats
// itself, with a chosen gap between them. Writes reach the slice input at
// every offset from 16 cycles before to 20 after the first beat, in five
// shapes, and then with the fill of one half failing. Every read is checked
// against the reference versions, and a good fill must leave the line read
// from memory once and never written.
void writes_around_fill_beats(Bench& bench) {
  const int latency = 30;
  fixed_memory(bench, latency, 20);
  int iteration = 0;
  auto trial = [&](int gap, int offset, int shape, int bad_half) {
    uint64_t line = bench.make_line(iteration % kSets, 0x150 + static_cast<uint64_t>(iteration / kSets));
    iteration++;
    LineState& entry = bench.state(line);
    const int crit = bench.rand_range(0, 1);
    const int writer = offset % 2 ? 0 : 1;
    if (bad_half >= 0) bench.read_error_half_lines[line] = bad_half;
    bench.knobs.rsp_rate = 0;
    bench.issue(bench.read_mask(line, 0, full_mask(), crit));
    bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the fill's memory read");
    bench.read_error_half_lines.erase(line);

    // WRITES
    std::vector<std::pair<uint64_t, ReqPtr>> plan;
    const uint64_t release = entry.last_read_req_cycle + latency;
    const uint64_t offer = release + static_cast<uint64_t>(offset);
    uint64_t crit_part = (bench.rng() & half_mask(crit) & 0x00ff00ff00ff00ffull) | (uint64_t{1} << (32 * crit));
    uint64_t other_part = (bench.rng() & half_mask(crit ^ 1) & 0xff00ff00ff00ff00ull) |
                          (uint64_t{1} << (32 * (crit ^ 1) + 31));
    switch (shape) {
      case 0: plan.emplace_back(offer, bench.write(line, writer, crit_part)); break;
      case 1: plan.emplace_back(offer, bench.write(line, writer, other_part)); break;
      case 2: plan.emplace_back(offer, bench.write(line, writer, split_mask(bench))); break;
      case 3: plan.emplace_back(offer, bench.write(line, writer, full_mask(), 0, bench.chance(50))); break;
      default:
        plan.emplace_back(offer, bench.write(line, writer, crit_part));
        plan.emplace_back(offer + static_cast<uint64_t>(bench.rand_range(0, 3)), bench.write(line, 2, other_part));
        break;
    }
    plan.emplace_back(offer + static_cast<uint64_t>(bench.rand_range(0, 4)), bench.read(line, 3));

    // BEATS
    // Only the fill is outstanding, so the return carries its beats alone
    // and each goes in the first cycle that rsp_rate allows.
    uint64_t first_beat = 0;
    bool first = false;
    size_t issued = 0;
    while (entry.mem_busy || issued < plan.size()) {
      for (auto& [when, req] : plan) {
        if (when == bench.cycle) {
          must_issue(bench, req);
          issued++;
        }
      }
      bool open = first ? bench.cycle >= first_beat + 1 + static_cast<uint64_t>(gap) : bench.cycle >= release;
      bench.knobs.rsp_rate = open || !entry.mem_busy ? 100 : 0;
      bench.tick();
      if (!first && entry.last_fill_cycle >= release) {
        first = true;
        first_beat = entry.last_fill_cycle;
      }
    }
    bench.knobs.rsp_rate = 100;
    if (first_beat != release) {
      bench.fail("line " + hex(line) + ": first fill beat at cycle " + std::to_string(first_beat) +
                 ", the test released it at " + std::to_string(release));
    }
    bench.drain();

    // READS AFTERWARDS
    read_okay(bench, line, 2);
    read_okay(bench, line, 3, 0, false);
    bench.drain();
    if (bad_half < 0 && (entry.mem_reads != 1 || entry.mem_writes != 0)) {
      bench.fail("line " + hex(line) + " with a write offered " + std::to_string(offset) +
                 " cycles from the first fill beat (gap " + std::to_string(gap) + ", shape " +
                 std::to_string(shape) + "): " + std::to_string(entry.mem_reads) + " memory reads and " +
                 std::to_string(entry.mem_writes) + " memory writes, expected the fill alone");
    }
  };

  for (int gap : {0, 1, 3, 8}) {
    for (int offset = -16; offset <= 20; offset++) {
      for (int shape = 0; shape < 5; shape++) trial(gap, offset, shape, -1);
    }
  }
  for (int gap : {0, 4}) {
    for (int offset = -16; offset <= 20; offset++) {
      for (int shape = 0; shape < 2; shape++) trial(gap, offset, shape, bench.rand_range(0, 1));
    }
  }
  std::printf("writes_around_fill_beats: %d trials\n", iteration);
}

// The write-back's B arrives a fixed time after its last W beat, so requests
// can be placed on either side of it.
void write_pending_b_during_lookup(Bench& bench) {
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

  // The model's case, with the victim forced by a one-way partition and both
  // a read and a partial write at every offset from the B. Each must complete
  // within a few memory round trips.
  one_way(bench, 1, 0);
  for (int offset = -8; offset <= 6; offset++) {
    for (int op = 0; op < 2; op++) {
      fixed_memory(bench, 30, b_latency);
      int set = 450 + iteration++;
      uint64_t victim = bench.make_line(set, 0x91);
      bench.issue(bench.write(victim, 0, full_mask(), 1));
      bench.drain();
      expect_way(bench, victim, 0);
      LineState& entry = bench.state(victim);
      int writes_before = entry.mem_writes;
      bench.issue(bench.read(bench.make_line(set, 0x92), 0, 1));
      bench.run_until([&] { return entry.mem_writes > writes_before && entry.last_wlast_cycle >= entry.last_write_req_cycle; },
                      3000, "the victim's last W beat");
      wait_cycle(bench, entry.last_wlast_cycle + b_latency + offset);
      ReqPtr req = op ? bench.write(victim, 1, split_mask(bench)) : bench.read(victim, 1);
      uint64_t issued = bench.cycle;
      bench.issue(req);
      bench.run_until([&] { return req->done; }, 1000, "a request that met the write-back's B");
      if (req->done_cycle - issued > 400) {
        bench.fail("request to line " + hex(victim) + " took " + std::to_string(req->done_cycle - issued) +
                   " cycles after meeting the write-back's B");
      }
      bench.drain();
    }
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

// Four partial writes from three ports reach one pending line before its
// fill and all merge. When the fill fails, they leave as one write-through,
// so memory must then hold the bytes of every one of them.
void writes_merged_into_pending_line(Bench& bench) {
  const uint64_t masks[4] = {0x00000000000000ffull, 0x0000ff0000000000ull, 0x00ff000000ff0000ull,
                             0xff00000000000000ull};
  const int ports[4] = {1, 2, 3, 1};
  int iteration = 0;
  for (int error : {RespOkay, RespSlverr}) {
    for (int repeat = 0; repeat < 4; repeat++) {
      fixed_memory(bench, 150, 20);
      uint64_t line = bench.make_line(900 + iteration++, 0x77);
      if (error != RespOkay) bench.read_error_once[line] = error;
      ReqPtr miss = bench.read(line, 0);
      miss->expect_resp = error;
      bench.issue(miss);
      bench.run(static_cast<uint64_t>(repeat + 2));
      uint64_t all = 0;
      for (int index = 0; index < 4; index++) {
        ReqPtr write = bench.write(line, ports[index], masks[index]);
        write->expect_resp = RespOkay;
        bench.issue(write);
        all |= masks[index];
      }
      bench.drain();
      if (error != RespOkay) expect_memory(bench, line, all, "write-through of the merged writes");
      for (int port = 0; port < kPorts; port++) {
        ReqPtr after = bench.read(line, port);
        after->expect_resp = RespOkay;
        bench.issue(after);
      }
      bench.drain();
    }
  }
}

// Twelve partial writes from all four ports, some to the same bytes, reach a
// pending line before its fill. Every one merges, so the line leaves the slice
// in no write at all when the fill is good and in exactly one write-through
// when it fails. The model checks the bytes and each write's response.
void writes_merged_many_into_pending_line(Bench& bench) {
  const int kWrites = 12;
  int iteration = 0;
  for (int error : {RespOkay, RespSlverr, RespDecerr}) {
    for (int through_error = 0; through_error < (error == RespOkay ? 1 : 2); through_error++) {
      fixed_memory(bench, 200, 20);
      uint64_t line = bench.make_line(860 + iteration++, 0x78);
      if (error != RespOkay) bench.read_error_once[line] = error;
      if (through_error) bench.write_error_lines[line] = RespSlverr;
      ReqPtr miss = bench.read(line, 0);
      miss->expect_resp = error;
      bench.issue(miss);
      bench.run(3);
      LineState& entry = bench.state(line);
      int writes_before = entry.mem_writes;
      uint64_t all = 0;
      for (int index = 0; index < kWrites; index++) {
        uint64_t mask = 0xffull << (8 * ((index * 3) % 8));
        if (index % 4 == 3) mask |= 0xf0ull << 32;
        ReqPtr write = bench.write(line, index % kPorts, mask);
        write->expect_resp = through_error ? RespSlverr : RespOkay;
        if (!bench.issue(write)) bench.fail("write " + std::to_string(index) + " found no free tag");
        all |= mask;
      }
      bench.drain();
      bench.write_error_lines.erase(line);
      int writes = entry.mem_writes - writes_before;
      if (writes != (error == RespOkay ? 0 : 1)) {
        bench.fail("line " + hex(line) + " left in " + std::to_string(writes) + " memory writes after " +
                   std::to_string(kWrites) + " merged writes");
      }
      if (error != RespOkay && !through_error) expect_memory(bench, line, all, "write-through of the merged writes");
      for (int port = 0; port < kPorts; port++) {
        ReqPtr after = bench.read(line, port);
        after->expect_resp = RespOkay;
        bench.issue(after);
      }
      bench.drain();
    }
  }
}

// Eight pending lines take sixteen writes each, more than the slice keeps
// beyond the first write of each MSHR, so some writes wait for their fill.
// Half of the fills fail. Nothing may be lost, and every line must read back
// the model's bytes.
void merged_write_store_full(Bench& bench) {
  const int kLines = 8;
  const int kWritesPerLine = 16;
  for (int round = 0; round < 2; round++) {
    fixed_memory(bench, 700, 20);
    std::vector<uint64_t> lines;
    std::vector<int> writes_before;
    for (int index = 0; index < kLines; index++) {
      uint64_t line = bench.make_line(800 + 16 * round + index, 0x79);
      lines.push_back(line);
      writes_before.push_back(bench.state(line).mem_writes);
      int error = (index + round) % 2 ? RespSlverr : RespOkay;
      if (error != RespOkay) bench.read_error_once[line] = error;
      ReqPtr miss = bench.read(line, index % kPorts);
      miss->expect_resp = error;
      bench.issue(miss);
    }
    bench.run(4);
    // A port keeps few requests ahead of the slice, as the ingress does, so
    // that its data never holds more write-data lines than the port owns.
    std::vector<ReqPtr> issued[kPorts];
    auto queued = [&](int port) {
      int count = 0;
      for (const ReqPtr& req : issued[port]) count += !req->accepted;
      return count;
    };
    for (int index = 0; index < kWritesPerLine; index++) {
      for (int line_index = 0; line_index < kLines; line_index++) {
        int port = (index + line_index) % kPorts;
        bench.run_until([&] { return queued(port) < 4 && bench.tag_free(port, OpWrite); }, 5000,
                        "room for a write request");
        ReqPtr write = bench.write(lines[line_index], port, 0xffull << (8 * (index % 8)));
        write->expect_resp = RespOkay;
        must_issue(bench, write);
        issued[port].push_back(write);
      }
    }
    bench.drain();

    // A write that waited out a failed fill leaves in a write-through of its
    // own, so the failed lines must show more writes than there are of them.
    int failed = 0;
    int through = 0;
    for (int index = 0; index < kLines; index++) {
      if ((index + round) % 2 == 0) continue;
      failed++;
      through += bench.state(lines[index]).mem_writes - writes_before[index];
    }
    if (through <= failed) {
      bench.fail("no write waited for the merged-write store: " + std::to_string(through) +
                 " write-throughs for " + std::to_string(failed) + " failed fills");
    }

    for (uint64_t line : lines) {
      for (int port = 0; port < kPorts; port++) {
        ReqPtr after = bench.read(line, port);
        after->expect_resp = RespOkay;
        bench.issue(after);
      }
    }
    bench.drain();
  }
}

// ECC
// Syndromes are checked only for what any linear SECDED code gives: the same
// nonzero value for a bit wherever it is flipped, distinct values for distinct
// bits, and the XOR of the two single-bit values for a pair.
struct Syndromes {
  std::map<std::pair<int, int>, int> single;  // (half, bit) to syndrome

  void note(Bench& bench, int half, int bit, int syndrome) {
    if (syndrome == 0) bench.fail("zero syndrome for a flip of bit " + std::to_string(bit));
    auto key = std::make_pair(half, bit);
    auto found = single.find(key);
    if (found != single.end() && found->second != syndrome) {
      bench.fail("bit " + std::to_string(bit) + " of half " + std::to_string(half) + " gave syndrome " +
                 hex(syndrome) + ", earlier " + hex(found->second));
    }
    for (auto& [other, value] : single) {
      if (other.first == half && other.second != bit && value == syndrome) {
        bench.fail("bits " + std::to_string(bit) + " and " + std::to_string(other.second) +
                   " give the same syndrome " + hex(syndrome));
      }
    }
    single[key] = syndrome;
  }

  int pair(int half, int first, int second) const {
    auto a = single.find({half, first});
    auto b = single.find({half, second});
    if (a == single.end() || b == single.end()) return -1;
    return a->second ^ b->second;
  }
};

// Every record must be of the kind and place given, and their number within
// bounds. Tag parity records carry no address.
std::vector<ErrRecord> expect_records(Bench& bench, int kind, uint64_t line, int way, int half, int low,
                                      int high, const std::string& what) {
  std::vector<ErrRecord> records = bench.take_errors();
  int count = 0;
  for (const ErrRecord& record : records) {
    bool place = record.set == set_of(line) && record.way == way &&
                 (kind == ErrTagParity || (record.line == line && record.half == half));
    if (record.kind != kind || !place) {
      bench.fail(what + ": logged kind " + std::to_string(record.kind) + " line " + hex(record.line) +
                 " set " + std::to_string(record.set) + " way " + std::to_string(record.way) + " half " +
                 std::to_string(record.half) + ", expected kind " + std::to_string(kind) + " line " +
                 hex(line) + " set " + std::to_string(set_of(line)) + " way " + std::to_string(way) +
                 " half " + std::to_string(half));
    } else {
      count++;
    }
  }
  if (count < low || count > high) {
    bench.fail(what + ": " + std::to_string(count) + " records of kind " + std::to_string(kind) +
               " for line " + hex(line) + ", expected " + std::to_string(low) +
               (high > low ? " to " + std::to_string(high) : ""));
  }
  return records;
}

void expect_dirty(Bench& bench, uint64_t line, int way, bool dirty, const std::string& what) {
  TagEntry entry = bench.tag_entry(set_of(line), way);
  if (!entry.valid || entry.tag != tag_of(line) || entry.dirty != dirty) {
    bench.fail(what + ": line " + hex(line) + " way " + std::to_string(way) + " valid " +
               std::to_string(entry.valid) + " dirty " + std::to_string(entry.dirty) + ", expected valid " +
               (dirty ? "and dirty" : "and clean"));
  }
}

// Some bytes of one half, never all of them
uint64_t partial_of_half(Bench& bench, int half) {
  uint64_t mask = (bench.rng() & half_mask(half)) | (uint64_t{1} << (32 * half + 3));
  return mask & ~(uint64_t{1} << (32 * half + 30));
}

// Singles are measured on a line of their own, which is rewritten afterwards.
void measure_singles(Bench& bench, Syndromes& table, int half, const std::vector<int>& bits, int set) {
  uint64_t line = bench.make_line(set, 0x3ff);
  for (int bit : bits) {
    bench.issue(bench.write(line, 0, full_mask()));
    bench.drain();
    bench.take_errors();
    int way = bench.locate(line);
    bench.flip_data(line, half, {bit});
    read_okay(bench, line, 1);
    bench.drain();
    for (const ErrRecord& record :
         expect_records(bench, ErrEccCorrected, line, way, half, 1, 1, "single-bit flip for a syndrome")) {
      table.note(bench, half, bit, record.syndrome);
    }
  }
  bench.issue(bench.write(line, 0, full_mask()));
  bench.drain();
  bench.take_errors();
}

void ecc_single_bit(Bench& bench) {
  fixed_memory(bench, 20, 20);
  Syndromes table;
  int iteration = 0;
  for (int bit : {0, 1, 77, 128, 200, 255, 256, 261, 265}) {
    for (int half = 0; half < 2; half++) {
      for (int dirty = 0; dirty < 2; dirty++) {
        uint64_t line = bench.make_line(100 + iteration++, 0x31);
        std::string what = "bit " + std::to_string(bit) + " of half " + std::to_string(half) +
                           (dirty ? " of a dirty line" : " of a clean line");
        if (dirty) {
          bench.issue(bench.write(line, 0, full_mask()));
        } else {
          bench.issue(bench.read(line, 0));
        }
        bench.drain();
        int way = bench.locate(line);
        expect_dirty(bench, line, way, dirty, what);
        bench.flip_data(line, half, {bit});

        // The stored word keeps its error, so every read corrects and logs it
        for (int pass = 0; pass < 2; pass++) {
          read_okay(bench, line, 1 + pass);
          bench.drain();
          for (const ErrRecord& record :
               expect_records(bench, ErrEccCorrected, line, way, half, 1, 1, what + ", read")) {
            table.note(bench, half, bit, record.syndrome);
          }
        }

        // A partial write merges into the corrected half and rewrites it
        ReqPtr write = bench.write(line, 2, partial_of_half(bench, half));
        write->expect_resp = RespOkay;
        bench.issue(write);
        bench.drain();
        for (const ErrRecord& record :
             expect_records(bench, ErrEccCorrected, line, way, half, 1, 1, what + ", partial write")) {
          table.note(bench, half, bit, record.syndrome);
        }
        read_okay(bench, line, 3);
        bench.drain();
        expect_records(bench, ErrEccCorrected, line, way, half, 0, 0, what + ", read after the half was rewritten");
      }
    }
  }
}

const std::pair<int, int> kPairs[] = {{3, 200}, {0, 256}, {256, 265}, {100, 101}};

void ecc_double_bit_clean(Bench& bench) {
  fixed_memory(bench, 20, 20);
  Syndromes table;
  for (int half = 0; half < 2; half++) {
    std::vector<int> bits;
    for (auto [first, second] : kPairs) bits.insert(bits.end(), {first, second});
    measure_singles(bench, table, half, bits, 90 + half);
  }
  int iteration = 0;
  for (auto [first, second] : kPairs) {
    for (int half = 0; half < 2; half++) {
      for (int access = 0; access < 3; access++) {
        uint64_t line = bench.make_line(100 + iteration++, 0x32);
        std::string what = "bits " + std::to_string(first) + " and " + std::to_string(second) + " of half " +
                           std::to_string(half) + " of a clean line, " +
                           (access < 2 ? "read with critical half " + std::to_string(access) : "partial write");
        bench.issue(bench.read(line, 0));
        bench.drain();
        int way = bench.locate(line);
        expect_dirty(bench, line, way, false, what);
        bench.flip_data(line, half, {first, second});
        LineState& entry = bench.state(line);
        int reads_before = entry.mem_reads;
        int writes_before = entry.mem_writes;

        // Invalidated and retried as a miss
        if (access < 2) {
          ReqPtr read = bench.read_mask(line, 1, full_mask(), access);
          read->expect_resp = RespOkay;
          bench.issue(read);
        } else {
          ReqPtr write = bench.write(line, 1, partial_of_half(bench, half));
          write->expect_resp = RespOkay;
          bench.issue(write);
        }
        bench.drain();
        for (const ErrRecord& record : expect_records(bench, ErrEccCleanUncorr, line, way, half, 1, 1, what)) {
          int expect = table.pair(half, first, second);
          if (record.syndrome != expect) {
            bench.fail(what + ": syndrome " + hex(record.syndrome) + ", the XOR of the single-bit syndromes is " +
                       hex(expect));
          }
        }
        if (access < 2 && entry.mem_reads != reads_before + 1) {
          bench.fail(what + ": " + std::to_string(entry.mem_reads - reads_before) +
                     " memory reads, expected one refetch");
        }
        if (access == 2 && entry.mem_writes != writes_before + 1) {
          bench.fail(what + ": the write did not go to memory as a miss");
        }
        read_okay(bench, line, 2);
        bench.drain();
        expect_records(bench, ErrEccCleanUncorr, line, way, half, 0, 0, what + ", read after the refetch");
      }
    }
  }
}

void ecc_double_bit_dirty(Bench& bench) {
  fixed_memory(bench, 20, 20);
  Syndromes table;
  for (int half = 0; half < 2; half++) measure_singles(bench, table, half, {5, 250, 257, 264}, 90 + half);
  int iteration = 0;
  for (auto [first, second] : {std::make_pair(5, 250), std::make_pair(257, 264)}) {
    for (int half = 0; half < 2; half++) {
      uint64_t line = bench.make_line(100 + iteration++, 0x33);
      std::string what = "bits " + std::to_string(first) + " and " + std::to_string(second) + " of half " +
                         std::to_string(half) + " of a dirty line";
      bench.issue(bench.write(line, 0, full_mask()));
      bench.drain();
      int way = bench.locate(line);
      bench.flip_data(line, half, {first, second});
      bench.state(line).bad_half[half] = true;

      // Every read gets SLVERR on the bad half, and the line stays dirty
      for (int pass = 0; pass < 2; pass++) {
        bench.issue(bench.read_mask(line, 1, full_mask(), pass));
        bench.drain();
        for (const ErrRecord& record :
             expect_records(bench, ErrEccDirtyUncorr, line, way, half, 1, 1, what + ", read")) {
          if (record.syndrome != table.pair(half, first, second)) {
            bench.fail(what + ": syndrome " + hex(record.syndrome) + ", expected " +
                       hex(table.pair(half, first, second)));
          }
        }
        expect_dirty(bench, line, way, true, what + ", after a read");
      }

      // A partial write is dropped for the bad half with SLVERR, and its bytes
      // in the other half are written.
      uint64_t mask = partial_of_half(bench, half) | (uint64_t{0x0f} << (32 * (half ^ 1) + 8));
      bench.issue(bench.write(line, 2, mask));
      bench.drain();
      expect_records(bench, ErrEccDirtyUncorr, line, way, half, 1, 1, what + ", partial write");
      bench.issue(bench.read_mask(line, 3, full_mask(), half ^ 1));
      bench.drain();
      expect_records(bench, ErrEccDirtyUncorr, line, way, half, 1, 1, what + ", read after the dropped write");

      // A write of the whole half repairs it. It need not read the half, so
      // it may or may not be logged.
      ReqPtr repair = bench.write(line, 0, half_mask(half));
      repair->expect_resp = RespOkay;
      bench.issue(repair);
      bench.drain();
      expect_records(bench, ErrEccDirtyUncorr, line, way, half, 0, 1, what + ", write of the whole half");
      read_okay(bench, line, 1);
      bench.drain();
      expect_records(bench, ErrEccDirtyUncorr, line, way, half, 0, 0, what + ", read after the repair");
    }
  }
}

// The victim's bad half leaves with its strobes clear and enters the poison
// table. Later reads of that half get SLVERR, served from memory or from the
// refetched line, until a write covers the half.
void ecc_dirty_victim(Bench& bench) {
  fixed_memory(bench, 20, 20);
  one_way(bench, 1, 3);
  int iteration = 0;
  for (int bits : {2, 1}) {
    for (int half = 0; half < 2; half++) {
      for (int partial = 0; partial < 2; partial++) {
        int set = 150 + iteration++;
        uint64_t victim = bench.make_line(set, 0x51);
        std::string what = std::to_string(bits) + " flipped bits in half " + std::to_string(half) +
                           " of a dirty victim" + (partial ? " written in part" : "");
        if (partial) {
          bench.issue(bench.read(victim, 0, 1));
          bench.drain();
        }
        bench.issue(bench.write(victim, 0, partial ? split_mask(bench) : full_mask(), 1));
        bench.drain();
        expect_way(bench, victim, 3);
        expect_dirty(bench, victim, 3, true, what);
        bench.flip_data(victim, half, bits == 2 ? std::vector<int>{17, 230} : std::vector<int>{131});
        LineState& entry = bench.state(victim);
        if (bits == 2) entry.bad_half[half] = true;
        int writes_before = entry.mem_writes;

        bench.issue(bench.read(bench.make_line(set, 0x52), 1, 1));
        bench.drain();
        wait_written_back(bench, victim, writes_before);
        expect_records(bench, bits == 2 ? ErrEccDirtyUncorr : ErrEccCorrected, victim, 3, half, 1, 1, what);
        if (bench.find_way(victim) >= 0) bench.fail(what + ": the victim is still valid");
        expect_memory(bench, victim, full_mask(), what.c_str());

        if (bits == 1) {
          read_okay(bench, victim, 2, 0, false);
          bench.drain();
          read_okay(bench, victim, 3);
          bench.drain();
          expect_records(bench, ErrEccDirtyUncorr, victim, 3, half, 0, 0, what + ", reads after the write-back");
          continue;
        }
        bench.issue(bench.read(victim, 2, 0, false));
        bench.drain();
        bench.issue(bench.read(victim, 3));
        bench.drain();
        bench.issue(bench.read(victim, 1));
        bench.drain();
        expect_records(bench, ErrPoisonRead, victim, 0, half, 3, 3, what + ", reads after the write-back");
        ReqPtr repair = bench.write(victim, 0, half_mask(half));
        repair->expect_resp = RespOkay;
        bench.issue(repair);
        bench.drain();
        read_okay(bench, victim, 1);
        bench.drain();
        expect_records(bench, ErrPoisonRead, victim, 0, half, 0, 0, what + ", read after a write of the half");
      }
    }
  }
}

// An entry with bad parity leaves the hit compare. The line is refetched, a
// dirty line's data is lost, and the entry is rewritten at the next write of
// the set.
void ecc_tag_parity(Bench& bench) {
  fixed_memory(bench, 20, 20);
  int iteration = 0;
  const std::pair<const char*, int> fields[] = {
      {"parity", 0}, {"tag", 1}, {"partition", kEntryBits - 3}, {"dirty", kEntryBits - 2}};
  for (auto [field, bit] : fields) {
    for (int dirty = 0; dirty < 2; dirty++) {
      uint64_t line = bench.make_line(100 + iteration++, 0x34);
      std::string what = std::string(field) + " bit flipped in the tag entry of a " +
                         (dirty ? "dirty" : "clean") + " line";
      if (dirty) {
        bench.issue(bench.write(line, 0, full_mask()));
      } else {
        bench.issue(bench.read(line, 0));
      }
      bench.drain();
      int way = bench.locate(line);
      expect_dirty(bench, line, way, dirty, what);
      bench.flip_tag(set_of(line), way, bit);
      uint64_t flipped = bench.tag_entry(set_of(line), way).raw;
      if (dirty) bench.rebase(line, full_mask());
      LineState& entry = bench.state(line);
      int reads_before = entry.mem_reads;

      read_okay(bench, line, 1);
      bench.drain();
      expect_records(bench, ErrTagParity, line, way, 0, 1, 4, what);
      if (entry.mem_reads != reads_before + 1) bench.fail(what + ": the line was not refetched");
      if (bench.tag_entry(set_of(line), way).raw == flipped) {
        bench.fail(what + ": the entry still holds bad parity after the set was written");
      }
      bench.locate(line);

      reads_before = entry.mem_reads;
      read_okay(bench, line, 2);
      bench.drain();
      expect_records(bench, ErrTagParity, line, way, 0, 0, 0, what + ", read after the refetch");
      if (entry.mem_reads != reads_before) bench.fail(what + ": the refetched line does not hit");
    }
  }
}

// A younger write right behind a read that finds an uncorrectable error on a
// clean line must not be lost when the read invalidates the line.
void clean_uncorrectable_write_behind(Bench& bench) {
  fixed_memory(bench, 20, 20);
  int iteration = 0;
  for (int gap = 0; gap <= 6; gap++) {
    for (int crit = 0; crit < 2; crit++) {
      for (int shape = 0; shape < 4; shape++) {
        uint64_t line = bench.make_line(100 + iteration++, 0x35);
        std::string what = "write " + std::to_string(gap) +
                           " cycles behind a read of a clean line with an uncorrectable half 0, shape " +
                           std::to_string(shape) + ", critical half " + std::to_string(crit);
        bench.issue(bench.read(line, 0));
        bench.drain();
        int way = bench.locate(line);
        bench.flip_data(line, 0, {40, 41});

        ReqPtr read = bench.read_mask(line, 1, full_mask(), crit);
        read->expect_resp = RespOkay;
        bench.issue(read);
        bench.run(static_cast<uint64_t>(gap));
        uint64_t mask = shape == 0   ? full_mask()
                        : shape == 1 ? partial_of_half(bench, 0)
                        : shape == 2 ? partial_of_half(bench, 1)
                                     : split_mask(bench);
        ReqPtr write = bench.write(line, 1, mask, 0, shape != 2);
        write->expect_resp = RespOkay;
        bench.issue(write);
        read_okay(bench, line, 1);
        bench.drain();
        expect_records(bench, ErrEccCleanUncorr, line, way, 0, 1, 3, what);
        read_okay(bench, line, 2, 0, false);
        bench.drain();
        expect_records(bench, ErrEccCleanUncorr, line, way, 0, 0, 0, what + ", read back");
      }
    }
  }
}

// EVENTS
// Each step is checked against the partitions' expected hit, miss, prefetch
// and evict counts. One-way masks fix every victim.
void events_hit_miss_evict(Bench& bench) {
  fixed_memory(bench, 30, 20);
  bench.check_events = true;
  one_way(bench, 1, 0);
  one_way(bench, 3, 0);
  one_way(bench, 2, 1);
  one_way(bench, 5, 2);
  bench.parts[4].way_mask = 0;
  const int set = 333;
  auto line = [&](int index) { return bench.make_line(set, 0x700 + static_cast<uint64_t>(index)); };
  enum { A, B, C, D, E, F, G, H, J };

  EventCounts expect = bench.events;
  auto step = [&](const char* what) {
    bench.drain();
    bench.run(300);
    const char* names[] = {"hit", "miss", "prefetch", "evict"};
    const int* seen[] = {bench.events.hit, bench.events.miss, bench.events.prefetch, bench.events.evict};
    const int* want[] = {expect.hit, expect.miss, expect.prefetch, expect.evict};
    for (int part = 0; part < kParts; part++) {
      for (int kind = 0; kind < 4; kind++) {
        if (seen[kind][part] != want[kind][part]) {
          bench.fail(std::string(what) + ": partition " + std::to_string(part) + " has " +
                     std::to_string(seen[kind][part]) + " " + names[kind] + " events, expected " +
                     std::to_string(want[kind][part]));
        }
      }
    }
    expect = bench.events;
  };

  bench.issue(bench.read(line(A), 0, 1));
  expect.miss[1]++;
  step("read miss into an empty way");
  bench.issue(bench.read(line(A), 0, 1));
  expect.hit[1]++;
  step("read hit");
  bench.issue(bench.write(line(A), 0, split_mask(bench), 1));
  expect.hit[1]++;
  step("partial write hit");

  // A dirty victim held in the write-back buffer still counts as a hit
  bench.knobs.wpull_rate = 0;
  int writes_before = bench.state(line(A)).mem_writes;
  bench.issue(bench.read(line(B), 0, 3));
  expect.miss[3]++;
  expect.evict[1]++;
  step("miss of another partition evicting a dirty line");
  bench.issue(bench.read(line(A), 0, 1));
  expect.hit[1]++;
  step("read served from the write-back buffer");
  bench.knobs.wpull_rate = 100;
  wait_written_back(bench, line(A), writes_before);

  bench.issue(bench.read(line(A), 0, 1));
  expect.miss[1]++;
  expect.evict[3]++;
  step("miss evicting a clean line of another partition");
  bench.issue(bench.read(line(C), 0, 2));
  expect.miss[2]++;
  step("miss into another empty way");
  bench.issue(bench.read(line(D), 0, 4));
  expect.miss[4]++;
  step("miss of a partition with an empty mask");
  bench.issue(bench.write(line(E), 0, split_mask(bench), 2));
  expect.miss[2]++;
  step("partial write miss");
  bench.issue(bench.write(line(F), 0, full_mask(), 2));
  expect.miss[2]++;
  expect.evict[2]++;
  step("stash evicting a clean line");
  bench.issue(bench.read(line(F), 0, 2));
  expect.hit[2]++;
  step("read hit on a stashed line");

  // A demand read that merges into a pending prefetch is a miss
  fixed_memory(bench, 200, 20);
  bench.issue(bench.prefetch(line(G), 0, 5));
  bench.issue(bench.read(line(G), 0, 5));
  expect.prefetch[5]++;
  expect.miss[5]++;
  step("prefetch and a read merged into it");
  fixed_memory(bench, 30, 20);
  bench.issue(bench.prefetch(line(G), 0, 5));
  step("prefetch that hits");
  bench.issue(bench.prefetch(line(H), 0, 2));
  expect.prefetch[2]++;
  expect.evict[2]++;
  step("prefetch evicting a dirty line");
  bench.issue(bench.read(line(G), 0, 1));
  expect.hit[1]++;
  step("hit by another partition");
  bench.issue(bench.read(line(J), 0, 5));
  bench.issue(bench.read(line(J), 0, 5));
  expect.miss[5] += 2;
  expect.evict[5]++;
  step("two reads of one line, the second merged into the first");
  bench.issue(bench.read(line(C), 0, 0, false));
  expect.miss[0]++;
  step("non-allocating read miss");

  // A read retried as a miss after an uncorrectable error on a clean line is
  // counted once, at its final decision.
  bench.issue(bench.read(line(J), 0, 6));
  bench.drain();
  bench.flip_data(line(J), 0, {9, 90});
  expect.hit[6]++;
  step("read hit");
  bench.issue(bench.read(line(J), 0, 6));
  expect.miss[6]++;
  step("read of a clean line with an uncorrectable half, retried as a miss");
  bench.take_errors();
}

// RANDOM TRAFFIC WITH EVERY CHECK
void random_checked(Bench& bench) {
  use_partitions(bench);
  bench.check_events = true;
  Traffic traffic;
  traffic.lines = pool(bench, {7, 8, 9}, 24);
  traffic.parts = {0, 1, 2, 3};
  traffic.count = 15000;
  bench.run_traffic(traffic);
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

// ERROR LOG UNDER LOAD
// Every corrected error must give one kind-0 record. A record sent after its
// queue was full names the latest line of its kind, so only the kind and the
// group of lines are checked.
void expect_corrected(Bench& bench, const std::set<uint64_t>& group, int count, const std::string& what) {
  bench.run(500);
  int seen = 0;
  for (const ErrRecord& record : bench.take_errors()) {
    if (record.kind != ErrEccCorrected || !group.count(record.line)) {
      bench.fail(what + ": logged kind " + std::to_string(record.kind) + " line " + hex(record.line) +
                 ", expected kind 0 for a line with a flipped bit");
    } else {
      seen++;
    }
  }
  if (seen != count) {
    bench.fail(what + ": " + std::to_string(count) + " corrected errors, " + std::to_string(seen) +
               " kind-0 records");
  }
}

// Each round holds memory until its misses are all out, then returns every B
// back to back, with SLVERR, while words with a flipped bit are read, and the
// failed fills after them. Errors of kinds 0, 6, 7 and 8 are then detected
// faster than one record a cycle.
void error_flood(Bench& bench) {
  constexpr int kRounds = 4;
  constexpr int kPerRound = 14;
  constexpr int kLines = kRounds * kPerRound;
  fixed_memory(bench, 20, 20);
  one_way(bench, 1, 3);
  bench.count_by_kind = true;

  std::vector<uint64_t> corrected;
  std::vector<uint64_t> victims;
  std::vector<uint64_t> evicting;
  std::vector<uint64_t> failing;
  std::vector<uint64_t> through;
  for (int index = 0; index < kLines; index++) {
    corrected.push_back(bench.make_line(600 + index, 0x61));
    victims.push_back(bench.make_line(700 + index, 0x71));
    evicting.push_back(bench.make_line(700 + index, 0x72));
    failing.push_back(bench.make_line(800 + index, 0x81));
    through.push_back(bench.make_line(900 + index, 0x91));
  }

  // Clean and dirty lines
  fill_clean(bench, corrected);
  fill_dirty(bench, victims, 1);
  for (uint64_t victim : victims) expect_way(bench, victim, 3);

  // Single-bit flips
  std::vector<int> halves;
  for (uint64_t line : corrected) {
    halves.push_back(bench.rand_range(0, 1));
    bench.flip_data(line, halves.back(), {bench.rand_range(0, 8 * kHalfBytes + kEccBits - 1)});
  }

  // Memory errors
  for (int index = 0; index < kLines; index++) {
    bench.read_error_half_lines[failing[index]] = index % 2;
    bench.write_error_lines[through[index]] = RespSlverr;
    bench.write_error_lines[victims[index]] = RespSlverr;
  }

  bench.knobs.writes_first = true;
  for (int round = 0; round < kRounds; round++) {
    // Misses with memory held
    bench.knobs.rsp_rate = 0;
    for (int index = round * kPerRound; index < (round + 1) * kPerRound; index++) {
      ReqPtr write = bench.write(through[index], index, full_mask(), 0, false);
      write->expect_resp = RespSlverr;
      bench.issue(write);
      bench.issue(bench.read(failing[index], index + 1));
    }
    for (int index = round * kPerRound; index < (round + 1) * kPerRound; index++) {
      ReqPtr read = bench.read(evicting[index], index + 2, 1);
      read->expect_resp = RespOkay;
      bench.issue(read);
    }
    bench.run(300);

    // Hits, then release
    for (int pass = 0; pass < 2; pass++) {
      for (int index = round * kPerRound; index < (round + 1) * kPerRound; index++) {
        read_okay(bench, corrected[index], index + pass);
      }
    }
    bench.run(2);
    bench.knobs.rsp_rate = 100;
    bench.drain();
  }
  std::set<uint64_t> group(corrected.begin(), corrected.end());
  expect_corrected(bench, group, 2 * kLines, "reads of corrected words");

  // Rewrite flipped halves
  for (int index = 0; index < kLines; index++) {
    ReqPtr write = bench.write(corrected[index], index, partial_of_half(bench, halves[index]));
    write->expect_resp = RespOkay;
    bench.issue(write);
  }
  bench.drain();
  expect_corrected(bench, group, kLines, "partial writes over corrected words");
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

// REPLAY AND ECC RETRY
// Requests to a line with a write merged into its miss fill the replay queue,
// the oldest of them a write. A read of another line of the set finds an
// uncorrectable clean half, and reads behind it take the last replay slots
// before its retry. Writes to the set wait for that retry.
void replay_full_behind_ecc_retry(Bench& bench) {
  fixed_memory(bench, 300, 20);
  int iteration = 0;
  for (int before = 12; before <= 15; before++) {
    for (int gap = 0; gap <= 3; gap++) {
      int set = 700 + iteration++;
      uint64_t bad = bench.make_line(set, 0x61);
      uint64_t busy = bench.make_line(set, 0x62);
      std::string what = std::to_string(before) + " replays ahead of the read, gap " + std::to_string(gap);
      bench.issue(bench.read(bad, 0));
      bench.drain();
      int way = bench.locate(bad);
      bench.flip_data(bad, 0, {40, 41});

      bench.issue(bench.read(busy, 0));
      bench.issue(bench.write(busy, 0, partial_of_half(bench, 0)));
      for (int index = 0; index < before; index++) {
        if (index % 2 == 0) {
          bench.issue(bench.write(busy, 0, partial_of_half(bench, index % 4 == 0)));
        } else {
          bench.issue(bench.read(busy, 0));
        }
      }
      ReqPtr read = bench.read_mask(bad, 0, full_mask(), 0);
      read->expect_resp = RespOkay;
      bench.issue(read);
      bench.run(static_cast<uint64_t>(gap));
      for (int index = 0; index < 4; index++) bench.issue(bench.read(busy, 0));
      bench.drain(5000);
      expect_records(bench, ErrEccCleanUncorr, bad, way, 0, 1, 1, what);
    }
  }
}

// QUOTAS
int lines_of(Bench& bench, int part) {
  int held = 0;
  for (int set = 0; set < kSets; set++) {
    for (int way = 0; way < kWays; way++) {
      TagEntry entry = bench.tag_entry(set, way);
      held += entry.valid && entry.part == part;
    }
  }
  return held;
}

void expect_count(Bench& bench, int part, int count, const std::string& what) {
  bench.run(8);
  if (lines_of(bench, part) != count || bench.quota_count(part) != count) {
    bench.fail(what + ": partition " + std::to_string(part) + " holds " + std::to_string(lines_of(bench, part)) +
               " lines and counts " + std::to_string(bench.quota_count(part)) + ", expected " +
               std::to_string(count));
  }
}

// A partition at its quota replaces only its own lines of the set. With none
// there, a read is served without install, a write goes to memory and a
// prefetch is dropped.
void quota_own_lines(Bench& bench) {
  fixed_memory(bench, 30, 20);
  bench.parts[1].quota = 3;
  std::vector<uint64_t> held = {bench.make_line(10, 0x81), bench.make_line(11, 0x81), bench.make_line(12, 0x81)};
  fill_clean(bench, held, 1);
  expect_count(bench, 1, 3, "three reads under a quota of three");

  uint64_t outside = bench.make_line(13, 0x81);
  fill_clean(bench, set_lines(bench, 13, 4, 0x90), 0);
  bench.issue(bench.read(outside, 0, 1));
  bench.drain();
  if (bench.find_way(outside) >= 0) bench.fail("a read at quota allocated in a set without own lines");
  int writes_before = bench.state(outside).mem_writes;
  bench.issue(bench.write(outside, 1, full_mask(), 1));
  bench.drain();
  if (bench.find_way(outside) >= 0) bench.fail("a full write at quota was stashed in a set without own lines");
  if (bench.state(outside).mem_writes != writes_before + 1) bench.fail("the write at quota did not go to memory");
  uint64_t fetched = bench.make_line(14, 0x81);
  int reads_before = bench.state(fetched).mem_reads;
  bench.issue(bench.prefetch(fetched, 2, 1));
  bench.drain();
  bench.run(100);
  if (bench.state(fetched).mem_reads != reads_before) bench.fail("a prefetch at quota was sent to memory");
  expect_count(bench, 1, 3, "requests at quota in other sets");

  uint64_t replacing = bench.make_line(10, 0x82);
  bench.issue(bench.read(replacing, 3, 1));
  bench.drain();
  if (bench.find_way(replacing) < 0 || bench.find_way(held[0]) >= 0) {
    bench.fail("a read at quota did not replace the partition's own line of its set");
  }
  expect_count(bench, 1, 3, "a replacement at quota");

  // Other partitions are not limited, and a larger quota allocates again
  fill_clean(bench, set_lines(bench, 15, 8, 0xa0), 2);
  expect_count(bench, 2, 8, "partition 2 without a quota");
  bench.parts[1].quota = 4;
  bench.run(8);
  bench.issue(bench.read(outside, 0, 1));
  bench.drain();
  if (bench.find_way(outside) < 0) bench.fail("a read below the raised quota did not allocate");
  expect_count(bench, 1, 4, "a raised quota");

  bench.parts[3].quota = 0;
  bench.run(8);
  bench.issue(bench.write(bench.make_line(16, 0x81), 0, full_mask(), 3));
  bench.issue(bench.read(bench.make_line(17, 0x81), 1, 3));
  bench.drain();
  expect_count(bench, 3, 0, "a quota of zero");
}

// Misses of one partition back to back in different sets, stashes and failed
// fills among them, never take it past its quota.
void quota_back_to_back(Bench& bench) {
  fixed_memory(bench, 40, 20);
  int set = 200;
  for (int quota : {1, 2, 5, 9}) {
    int part = 1 + quota % 3;
    bench.parts[part].quota = static_cast<uint32_t>(quota);
    bench.run(8);
    std::vector<uint64_t> lines;
    for (int index = 0; index < 24; index++) lines.push_back(bench.make_line(set++, 0xc0));
    for (size_t index = 0; index < lines.size(); index++) {
      if (index % 5 == 3) bench.read_error_once[lines[index]] = RespSlverr;
      if (index % 3 == 1) {
        bench.issue(bench.write(lines[index], static_cast<int>(index), full_mask(), part));
      } else {
        bench.issue(bench.read(lines[index], static_cast<int>(index), part));
      }
    }
    bench.drain();
    int held = lines_of(bench, part);
    if (held > quota) {
      bench.fail("partition " + std::to_string(part) + " holds " + std::to_string(held) + " lines under a quota of " +
                 std::to_string(quota));
    }
    expect_count(bench, part, held, "back-to-back misses");
    for (uint64_t line : lines) {
      if (lines_of(bench, part) == quota) break;
      if (bench.find_way(line) >= 0) continue;
      bench.issue(bench.read(line, 0, part));
      bench.drain();
    }
    expect_count(bench, part, quota, "single misses up to the quota");
  }
}

// POISON TABLE
// Nine dirty victims with a bad half: eight enter the table, the ninth is
// logged as uncontained and reads as the older memory data. Freeing an entry
// by a write of its half makes room for the next one.
void poison_table_full(Bench& bench) {
  fixed_memory(bench, 20, 20);
  one_way(bench, 1, 5);
  std::vector<uint64_t> victims;
  auto evict_bad = [&](int set, int half) {
    uint64_t victim = bench.make_line(set, 0x91);
    bench.issue(bench.write(victim, 0, full_mask(), 1));
    bench.drain();
    bench.flip_data(victim, half, {7, 99});
    bench.state(victim).bad_half[half] = true;
    int writes_before = bench.state(victim).mem_writes;
    bench.issue(bench.read(bench.make_line(set, 0x92), 1, 1));
    bench.drain();
    wait_written_back(bench, victim, writes_before);
    bench.run(20);
    victims.push_back(victim);
    return victim;
  };
  for (int index = 0; index < kPoison + 1; index++) {
    uint64_t victim = evict_bad(400 + index, index & 1);
    std::vector<ErrRecord> records = bench.take_errors();
    int full = 0;
    for (const ErrRecord& record : records) {
      if (record.kind == ErrPoisonFull && record.line == victim && record.half == (index & 1)) full++;
      else if (record.kind != ErrEccDirtyUncorr) bench.fail("victim " + std::to_string(index) + ": unexpected record of kind " + std::to_string(record.kind));
    }
    if (full != (index == kPoison ? 1 : 0)) {
      bench.fail("victim " + std::to_string(index) + ": " + std::to_string(full) + " poison-full records");
    }
  }
  if (bench.poison_full != 1) bench.fail("the bench expected one victim to find the table full");

  // The uncontained half reads as memory with OKAY, the others get SLVERR
  for (int index = 0; index <= kPoison; index++) {
    bench.issue(bench.read(victims[static_cast<size_t>(index)], index % kPorts));
    bench.drain();
  }
  bench.take_errors();

  // A write of a whole poisoned half frees its entry for the next victim
  ReqPtr repair = bench.write(victims[0], 0, half_mask(0));
  repair->expect_resp = RespOkay;
  bench.issue(repair);
  bench.drain();
  uint64_t next = evict_bad(420, 1);
  for (const ErrRecord& record : bench.take_errors()) {
    if (record.kind == ErrPoisonFull) bench.fail("a victim found the table full after an entry was freed");
  }
  bench.issue(bench.read(next, 2, 0, false));
  bench.drain();
  expect_records(bench, ErrPoisonRead, next, 0, 1, 1, 1, "read of the victim entered after a write freed an entry");
}

// INSERTION POLICY AND SET DUELING
constexpr int kLeadBits = kSetBits / 2;
constexpr int kLeadMask = (1 << kLeadBits) - 1;

bool normal_leader(int set) { return ((set >> kLeadBits) & kLeadMask) == (set & kLeadMask); }
bool low_leader(int set) { return ((set >> kLeadBits) & kLeadMask) == (~set & kLeadMask); }

int leader_set(bool low, int index) {
  int lead = index & kLeadMask;
  return ((low ? ~lead & kLeadMask : lead) << kLeadBits) | lead;
}

int follower_set(int index) {
  for (int set = 3 + index;; set++) {
    if (!normal_leader(set) && !low_leader(set)) return set;
  }
}

// Reference and prefetched bits of the way that holds the line
std::pair<bool, bool> nru_of(Bench& bench, uint64_t line, const std::string& what) {
  int way = bench.find_way(line);
  if (way < 0) {
    bench.fail(what + ": line " + hex(line) + " was not installed");
    return {false, false};
  }
  auto [refs, prefetched] = bench.nru_bits(set_of(line));
  return {((refs >> way) & 1) != 0, ((prefetched >> way) & 1) != 0};
}

void expect_nru(Bench& bench, uint64_t line, bool ref, bool prefetched, const std::string& what) {
  auto [seen_ref, seen_pf] = nru_of(bench, line, what);
  if (seen_ref != ref || seen_pf != prefetched) {
    bench.fail(what + ": reference bit " + std::to_string(seen_ref) + " prefetched bit " + std::to_string(seen_pf) +
               ", expected " + std::to_string(ref) + " and " + std::to_string(prefetched));
  }
}

// Fills under each policy, the first and later demand hits of a prefetched
// line, and a read merged into a prefetch's fill.
void insertion_policies(Bench& bench) {
  fixed_memory(bench, 40, 20);
  bench.parts[1].insert = 1;
  bench.parts[2].insert = 2;
  bench.parts[3].insert = 0;
  bench.parts[4].insert = 3;
  bench.apply_cfg();
  int tag = 0x600;
  auto fresh = [&](int set) { return bench.make_line(set, static_cast<uint64_t>(tag++)); };

  for (int part : {1, 2}) {
    bool low = part == 2;
    std::string name = low ? "low-priority insertion" : "normal insertion";
    uint64_t line = fresh(follower_set(part));
    fill_clean(bench, {line}, part);
    expect_nru(bench, line, !low, false, name + ", demand fill");

    uint64_t fetched = fresh(follower_set(part));
    int pf_hits = bench.events.pf_hit[part];
    bench.issue(bench.prefetch(fetched, 0, part));
    bench.drain();
    bench.run(100);
    expect_nru(bench, fetched, !low, true, name + ", prefetch fill");
    bench.issue(bench.read(fetched, 1, part));
    bench.drain();
    bench.run(20);
    expect_nru(bench, fetched, !low, false, name + ", first demand hit on a prefetched line");
    bench.issue(bench.read(fetched, 2, part));
    bench.drain();
    bench.run(20);
    expect_nru(bench, fetched, true, false, name + ", second demand hit");
    if (bench.events.pf_hit[part] != pf_hits + 1) {
      bench.fail(name + ": " + std::to_string(bench.events.pf_hit[part] - pf_hits) +
                 " prefetch-hit events for one prefetched line read twice");
    }

    // A read that merges into the prefetch's pending fill is its first use
    uint64_t merged = fresh(follower_set(part));
    LineState& entry = bench.state(merged);
    pf_hits = bench.events.pf_hit[part];
    bench.issue(bench.prefetch(merged, 0, part));
    bench.run_until([&] { return entry.mem_reads > 0; }, 2000, "the prefetch's memory read");
    bench.issue(bench.read(merged, 3, part));
    bench.drain();
    bench.run(20);
    expect_nru(bench, merged, !low, false, name + ", read merged into a prefetch");
    if (bench.events.pf_hit[part] != pf_hits + 1) {
      bench.fail(name + ": a read merged into a prefetch gave " +
                 std::to_string(bench.events.pf_hit[part] - pf_hits) + " prefetch-hit events");
    }
  }

  // Dueling: leaders keep their policy, followers follow the selector, which
  // a miss in a normal leader moves towards low priority and a miss in a low
  // leader moves back. Policy value 3 duels like 0.
  for (int part : {3, 4}) {
    int selector = 575;
    int index = 0;
    auto miss = [&](int set, bool expect_low, const std::string& what) {
      uint64_t line = fresh(set);
      fill_clean(bench, {line}, part);
      expect_nru(bench, line, !expect_low, false, what);
      if (normal_leader(set)) selector = std::min(selector + 1, 1023);
      if (low_leader(set)) selector = std::max(selector - 1, 0);
    };
    std::string name = "partition " + std::to_string(part) + " dueling";
    miss(follower_set(index++), selector >= 512, name + ", follower at reset");
    miss(leader_set(true, index++), true, name + ", low leader");
    miss(leader_set(false, index++), false, name + ", normal leader");
    for (int count = 0; count < 3; count++) miss(leader_set(false, index++), false, name + ", normal leader");
    miss(follower_set(index++), selector >= 512, name + ", follower after normal leaders missed");
    for (int count = 0; count < 4; count++) miss(leader_set(true, index++), true, name + ", low leader");
    miss(follower_set(index++), selector >= 512, name + ", follower after low leaders missed");
    for (int count = 0; count < 64; count++) miss(leader_set(true, count % 8), true, name + ", low leader");
    miss(follower_set(index++), selector >= 512, name + ", follower after many low leader misses");
  }

  // Under dueling a prefetch fill is low priority outside the normal leaders,
  // and prefetches leave the selector of partition 5 at 575, so a demand fill
  // in a follower is low priority.
  auto prefetch_fill = [&](int set, bool expect_low, const std::string& what) {
    uint64_t line = fresh(set);
    bench.issue(bench.prefetch(line, 0, 5));
    bench.drain();
    bench.run(100);
    expect_nru(bench, line, !expect_low, true, "partition 5 dueling, " + what);
  };
  prefetch_fill(follower_set(20), true, "prefetch fill in a follower");
  prefetch_fill(leader_set(false, 8), false, "prefetch fill in a normal leader");
  prefetch_fill(leader_set(false, 9), false, "prefetch fill in a normal leader");
  prefetch_fill(leader_set(true, 10), true, "prefetch fill in a low leader");
  uint64_t line = fresh(follower_set(21));
  fill_clean(bench, {line}, 5);
  expect_nru(bench, line, false, false, "partition 5 dueling, demand fill in a follower after prefetch fills");
}

// SCRUBBER
// A pass visits every set once and every valid way once more, one visit per
// interval at most.
uint64_t scrub_period(Bench& bench, int lines) {
  return static_cast<uint64_t>(kSets + lines) * std::max<uint64_t>(bench.scrub_interval, 6) + 2000;
}

struct Flip {
  uint64_t line;
  int half;
  int way;
  std::vector<uint32_t> word;  // stored word before the flip
};

// Single-bit flips in idle clean and dirty lines are rewritten by the
// scrubber within one pass, each logged once as corrected.
void scrub_single_bit(Bench& bench) {
  fixed_memory(bench, 20, 20);
  std::vector<Flip> flips;
  for (int index = 0; index < 12; index++) {
    uint64_t line = bench.make_line(37 * index + 5, 0x71);
    if (index % 2) {
      bench.issue(bench.write(line, 0, full_mask()));
    } else {
      bench.issue(bench.read(line, 0));
    }
    bench.drain();
    int half = index % 3 == 0 ? 1 : 0;
    int way = bench.locate(line);
    bench.settle();
    flips.push_back({line, half, way, bench.data_word(half, set_of(line), way)});
    bench.flip_data(line, half, {(index * 23) % 266});
  }
  bench.scrub_enable = true;
  bench.scrub_interval = 1;
  bench.run(scrub_period(bench, 12));
  bench.scrub_enable = false;
  bench.run(200);
  for (const Flip& flip : flips) {
    if (bench.data_word(flip.half, set_of(flip.line), flip.way) != flip.word) {
      bench.fail("line " + hex(flip.line) + " half " + std::to_string(flip.half) +
                 ": the flipped bit is still in the array after a scrub pass");
    }
  }
  std::map<uint64_t, int> corrected;
  for (const ErrRecord& record : bench.take_errors()) {
    if (record.kind != ErrEccCorrected) bench.fail("scrub pass logged kind " + std::to_string(record.kind));
    corrected[record.line]++;
  }
  for (const Flip& flip : flips) {
    if (corrected[flip.line] != 1) {
      bench.fail("line " + hex(flip.line) + ": " + std::to_string(corrected[flip.line]) + " corrected records");
    }
  }
}

// A double-bit flip in an idle clean line invalidates it, and in an idle
// dirty line it is logged and the half is poisoned, until a write covers it.
void scrub_double_bit(Bench& bench) {
  fixed_memory(bench, 20, 20);
  uint64_t clean = bench.make_line(60, 0x72);
  uint64_t dirty = bench.make_line(61, 0x72);
  bench.issue(bench.read(clean, 0));
  bench.issue(bench.write(dirty, 1, full_mask()));
  bench.drain();
  int clean_way = bench.locate(clean);
  int dirty_way = bench.locate(dirty);
  bench.flip_data(clean, 0, {3, 77});
  bench.flip_data(dirty, 1, {12, 200});
  bench.state(dirty).bad_half[1] = true;

  bench.scrub_enable = true;
  bench.scrub_interval = 2;
  bench.run_until([&] { return bench.find_way(clean) < 0; }, scrub_period(bench, 2), "the scrubber to invalidate the clean line");
  bench.run_until([&] {
    for (const ErrRecord& record : bench.ecc_log) {
      if (record.kind == ErrEccDirtyUncorr) return true;
    }
    return false;
  }, scrub_period(bench, 2), "the scrubber to log the dirty line");
  bench.scrub_enable = false;
  bench.run(200);
  std::vector<ErrRecord> records = bench.take_errors();
  int clean_seen = 0;
  int dirty_seen = 0;
  for (const ErrRecord& record : records) {
    if (record.kind == ErrEccCleanUncorr && record.line == clean && record.way == clean_way && record.half == 0) {
      clean_seen++;
    } else if (record.kind == ErrEccDirtyUncorr && record.line == dirty && record.way == dirty_way &&
               record.half == 1) {
      dirty_seen++;
    } else {
      bench.fail("scrub pass logged kind " + std::to_string(record.kind) + " line " + hex(record.line));
    }
  }
  if (clean_seen != 1 || dirty_seen != 1) {
    bench.fail(std::to_string(clean_seen) + " clean and " + std::to_string(dirty_seen) +
               " dirty uncorrectable records, expected one each");
  }
  expect_dirty(bench, dirty, dirty_way, true, "dirty line after the scrub");

  // The clean line is fetched again, the dirty half reads as SLVERR
  read_okay(bench, clean, 2);
  bench.issue(bench.read(dirty, 3));
  bench.drain();
  for (const ErrRecord& record : bench.take_errors()) {
    if (record.kind != ErrEccDirtyUncorr || record.line != dirty) {
      bench.fail("read after the scrub logged kind " + std::to_string(record.kind));
    }
  }
  if (bench.find_way(clean) < 0) bench.fail("the clean line was not fetched again");

  // A write of the whole half repairs it and clears its poison entry
  ReqPtr repair = bench.write(dirty, 0, half_mask(1));
  repair->expect_resp = RespOkay;
  bench.issue(repair);
  bench.drain();
  read_okay(bench, dirty, 1);
  bench.drain();
  bench.take_errors();
  int writes_before = bench.state(dirty).mem_writes;
  one_way(bench, 2, dirty_way);
  bench.issue(bench.read(bench.make_line(61, 0x73), 2, 2));
  bench.drain();
  wait_written_back(bench, dirty, writes_before);
  read_okay(bench, dirty, 3, 0, false);
  bench.drain();
  expect_records(bench, ErrPoisonRead, dirty, 0, 1, 0, 0, "read of the repaired half from memory");
}

// The scrubber at its shortest interval over a few hot lines loses no write.
void scrub_races_writes(Bench& bench) {
  bench.scrub_enable = true;
  bench.scrub_interval = 0;
  Traffic traffic;
  traffic.lines = set_lines(bench, 3, 6, 0x20);
  auto more = set_lines(bench, 4, 4, 0x20);
  traffic.lines.insert(traffic.lines.end(), more.begin(), more.end());
  traffic.pct_read = 40;
  traffic.pct_write = 55;
  traffic.rate = 50;
  traffic.count = 3000;
  bench.run_traffic(traffic);
  bench.drain();
}

// Single-bit flips in idle lines are rewritten within a pass of one visit a
// cycle at interval 1 when the slice is idle, and within a pass of one visit
// per interval at interval 3 while reads of other lines arrive without a gap.
void scrub_rate(Bench& bench) {
  fixed_memory(bench, 20, 20);
  std::vector<uint64_t> hot = set_lines(bench, 2, 4, 0x30);
  fill_clean(bench, hot);
  std::vector<uint64_t> idle;
  for (int index = 0; index < 16; index++) idle.push_back(bench.make_line(61 * index + 9, 0x72));
  fill_clean(bench, idle);
  bench.settle();
  int held = 0;
  for (int part = 0; part < kParts; part++) held += lines_of(bench, part);

  std::vector<Flip> flips;
  auto flip_all = [&](int round) {
    flips.clear();
    for (size_t index = 0; index < idle.size(); index++) {
      uint64_t line = idle[index];
      int half = static_cast<int>(index + round) % 2;
      int way = bench.locate(line);
      flips.push_back({line, half, way, bench.data_word(half, set_of(line), way)});
      bench.flip_data(line, half, {static_cast<int>(index * 17 + round) % 266});
    }
  };
  auto repaired = [&] {
    for (const Flip& flip : flips) {
      if (bench.data_word(flip.half, set_of(flip.line), flip.way) != flip.word) return false;
    }
    return true;
  };

  // IDLE
  flip_all(0);
  bench.scrub_interval = 1;
  bench.scrub_enable = true;
  uint64_t start = bench.cycle;
  uint64_t pass = static_cast<uint64_t>(kSets + held);
  bench.run_until(repaired, pass + 64, "the idle flips to be rewritten at interval 1");
  std::printf("scrub_rate: idle flips rewritten in %llu cycles, a pass is %llu visits\n",
              static_cast<unsigned long long>(bench.cycle - start), static_cast<unsigned long long>(pass));
  bench.scrub_enable = false;
  bench.run(200);
  bench.take_errors();

  // UNDER TRAFFIC
  flip_all(1);
  bench.scrub_interval = 3;
  bench.scrub_enable = true;
  start = bench.cycle;
  uint64_t limit = 3 * pass + 200;
  int sent = 0;
  while (!repaired() && bench.cycle < start + limit) {
    for (int port = 0; port < kPorts; port++) {
      if (bench.tag_free(port, OpRead)) {
        bench.issue(bench.read(hot[static_cast<size_t>(sent) % hot.size()], port));
        sent++;
      }
    }
    bench.tick();
  }
  std::printf("scrub_rate: flips under %d reads rewritten in %llu cycles, limit %llu\n", sent,
              static_cast<unsigned long long>(bench.cycle - start), static_cast<unsigned long long>(limit));
  if (!repaired()) bench.fail("flips not rewritten within a pass of one visit per interval under traffic");
  bench.scrub_enable = false;
  bench.drain();
  bench.run(200);
  bench.take_errors();
}

// Tag parity errors on a partition bit, on the valid bit of a free way and on
// the valid bit of a held line never leave a count below the lines held, so no
// partition passes its quota. A line of partition 9 whose entry reads as
// partition 1 must not be taken off partition 1's count. A scrub pass then
// makes every count exact.
void quota_after_tag_parity(Bench& bench) {
  fixed_memory(bench, 20, 20);
  const int valid_bit = kEntryBits - 1;
  const int part_bit = kEntryBits - 3;
  bench.parts[1].quota = 8;
  bench.run(8);
  std::vector<uint64_t> first = set_lines(bench, 0x50, 3, 0x40);
  std::vector<uint64_t> second = set_lines(bench, 0x51, 2, 0x40);
  std::vector<uint64_t> third = set_lines(bench, 0x52, 2, 0x40);
  fill_clean(bench, first, 1);
  fill_clean(bench, second, 1);
  fill_clean(bench, third, 2);
  uint64_t ninth = bench.make_line(0x50, 0x48);
  fill_clean(bench, {ninth}, 9);
  expect_count(bench, 1, 5, "five lines of partition 1 before the flips");

  bench.flip_tag(0x50, bench.locate(ninth), part_bit);
  int free_way = 0;
  while (bench.tag_entry(0x51, free_way).valid) free_way++;
  bench.flip_tag(0x51, free_way, valid_bit);
  bench.flip_tag(0x52, bench.locate(third[1]), valid_bit);

  // A read of each set drops its bad entry
  fill_clean(bench, {bench.make_line(0x50, 0x60), bench.make_line(0x51, 0x60), bench.make_line(0x52, 0x60)}, 3);
  bench.run(8);
  for (int part = 0; part < kParts; part++) {
    if (bench.quota_count(part) < lines_of(bench, part)) {
      bench.fail("partition " + std::to_string(part) + " counts " + std::to_string(bench.quota_count(part)) +
                 " lines and holds " + std::to_string(lines_of(bench, part)) + " after the tag parity errors");
    }
  }

  // Partition 1 fills up to its quota and no further
  fill_clean(bench, set_lines(bench, 0x53, 6, 0x40), 1);
  if (lines_of(bench, 1) > 8) bench.fail("partition 1 holds " + std::to_string(lines_of(bench, 1)) + " lines, quota 8");

  // Two scrub passes, so that one starts after the last error
  int held = 0;
  for (int part = 0; part < kParts; part++) held += lines_of(bench, part);
  bench.scrub_interval = 1;
  bench.scrub_enable = true;
  bench.run(2 * scrub_period(bench, held));
  bench.scrub_enable = false;
  bench.run(200);
  for (int part = 0; part < kParts; part++) {
    if (bench.quota_count(part) != lines_of(bench, part)) {
      bench.fail("partition " + std::to_string(part) + " counts " + std::to_string(bench.quota_count(part)) +
                 " lines and holds " + std::to_string(lines_of(bench, part)) + " after two scrub passes");
    }
  }
  int before = lines_of(bench, 1);
  fill_clean(bench, set_lines(bench, 0x54, 8 - before + 1, 0x40), 1);
  expect_count(bench, 1, 8, "partition 1 filled to its quota after the recount");
  bench.take_errors();
  bench.tag_parity_logged = false;
}

// PREFETCH DROPS
// A prefetch is dropped, with no memory read and no wait, when its line is in
// a way, an MSHR, the write-back buffer or the write-pending table, when the
// broadcast has prefetching off, or when the slice's busy MSHRs reach the
// threshold.
void prefetch_drops(Bench& bench) {
  fixed_memory(bench, 150, 20);
  one_way(bench, 1, 6);
  int set = 900;
  auto dropped = [&](uint64_t line, const std::string& why) {
    LineState& entry = bench.state(line);
    int reads_before = entry.mem_reads;
    int prefetches = bench.events.prefetch[0];
    uint64_t accepted = bench.accepted[OpPrefetch];
    bench.issue(bench.prefetch(line, 3));
    bench.run_until([&] { return bench.accepted[OpPrefetch] > accepted; }, 200, "the prefetch to be accepted");
    bench.run(40);
    if (entry.mem_reads != reads_before || bench.events.prefetch[0] != prefetches) {
      bench.fail("a prefetch of a line " + why + " was not dropped");
    }
  };

  // In a way
  uint64_t held = bench.make_line(set++, 0xd0);
  fill_clean(bench, {held});
  dropped(held, "in a way");

  // In an MSHR
  uint64_t missing = bench.make_line(set++, 0xd0);
  bench.issue(bench.read(missing, 0));
  bench.run_until([&] { return bench.state(missing).mem_reads > 0; }, 500, "the miss to reach memory");
  dropped(missing, "with a pending miss");
  bench.drain();

  // In the write-back buffer, then in the write-pending table
  int victim_set = set++;
  uint64_t victim = bench.make_line(victim_set, 0xd1);
  bench.issue(bench.write(victim, 0, full_mask(), 1));
  bench.drain();
  bench.knobs.wpull_rate = 0;
  bench.knobs.b_lat_min = bench.knobs.b_lat_max = 600;
  bench.issue(bench.read(bench.make_line(victim_set, 0xd2), 1, 1));
  bench.run(30);
  dropped(victim, "in the write-back buffer");
  bench.knobs.wpull_rate = 100;
  bench.run_until([&] { return bench.state(victim).mem_writes > 0; }, 2000, "the write-back to be sent");
  bench.run(20);
  dropped(victim, "waiting for its write-back's B");
  bench.drain();
  bench.knobs.b_lat_min = bench.knobs.b_lat_max = 20;

  // While prefetching is off, then the same line once it is on again
  uint64_t paused = bench.make_line(set++, 0xd4);
  bench.pf_enable = false;
  dropped(paused, "while prefetching is off");
  if (bench.find_way(paused) >= 0) bench.fail("a prefetch while prefetching is off installed its line");
  bench.pf_enable = true;
  int paused_reads = bench.state(paused).mem_reads;
  bench.issue(bench.prefetch(paused, 3));
  bench.drain();
  bench.run(300);
  if (bench.state(paused).mem_reads != paused_reads + 1 || bench.find_way(paused) < 0) {
    bench.fail("a prefetch with prefetching on again did not fetch and install its line");
  }

  // Busy MSHRs at the threshold
  bench.mshr_threshold = 2;
  std::vector<uint64_t> misses = {bench.make_line(set++, 0xd3), bench.make_line(set++, 0xd3)};
  for (size_t index = 0; index < misses.size(); index++) bench.issue(bench.read(misses[index], static_cast<int>(index)));
  bench.run_until([&] { return bench.state(misses[1]).mem_reads > 0 && bench.state(misses[0]).mem_reads > 0; },
                  500, "two misses to reach memory");
  uint64_t spare = bench.make_line(set++, 0xd3);
  dropped(spare, "while the busy MSHRs reach the threshold");
  bench.drain();

  // Below the threshold it allocates and fills without a response
  int reads_before = bench.state(spare).mem_reads;
  bench.issue(bench.prefetch(spare, 2));
  bench.drain();
  bench.run(300);
  if (bench.state(spare).mem_reads != reads_before + 1 || bench.find_way(spare) < 0) {
    bench.fail("a prefetch below the threshold did not fetch and install its line");
  }
  bench.mshr_threshold = 44;
}

// ERROR LOG
// Two lines of one set, each with an uncorrectable half, accessed a few
// cycles apart by reads and partial writes. The first line is clean, the
// second clean or dirty. Each error logs one record of its own kind (1 for a
// clean line, 2 for a dirty one).
void error_log_two_uncorrectable(Bench& bench) {
  fixed_memory(bench, 20, 20);
  int set = 120;
  for (int shape = 0; shape < 8; shape++) {
    for (int gap = 0; gap <= 6; gap++) {
      std::vector<uint64_t> lines = {bench.make_line(set, 0x41), bench.make_line(set, 0x42)};
      bool dirty = shape >= 4;
      std::string what = "shape " + std::to_string(shape) + ", gap " + std::to_string(gap) + ", set " +
                         std::to_string(set);
      fill_clean(bench, {lines[0]});
      if (dirty) {
        fill_dirty(bench, {lines[1]});
      } else {
        fill_clean(bench, {lines[1]});
      }
      std::vector<int> ways = {bench.locate(lines[0]), bench.locate(lines[1])};
      bench.flip_data(lines[0], 0, {9, 140});
      bench.flip_data(lines[1], 1, {20, 260});
      if (dirty) bench.state(lines[1]).bad_half[1] = true;
      int kinds[2] = {ErrEccCleanUncorr, dirty ? ErrEccDirtyUncorr : ErrEccCleanUncorr};
      for (int index = 0; index < 2; index++) {
        bool write = (shape >> index) & 1;
        int half = index;
        if (write) {
          ReqPtr req = bench.write(lines[static_cast<size_t>(index)], index, partial_of_half(bench, half));
          if (kinds[index] == ErrEccCleanUncorr) req->expect_resp = RespOkay;
          bench.issue(req);
        } else {
          ReqPtr req = bench.read_mask(lines[static_cast<size_t>(index)], index, full_mask(), half);
          if (kinds[index] == ErrEccCleanUncorr) req->expect_resp = RespOkay;
          bench.issue(req);
        }
        if (index == 0) bench.run(static_cast<uint64_t>(gap));
      }
      bench.drain();
      int seen[2] = {0, 0};
      for (const ErrRecord& record : bench.take_errors()) {
        int index = record.line == lines[1];
        if (record.kind != kinds[index] || record.line != lines[static_cast<size_t>(index)] ||
            record.way != ways[static_cast<size_t>(index)] || record.half != index) {
          bench.fail(what + ": logged kind " + std::to_string(record.kind) + " line " + hex(record.line) + " way " +
                     std::to_string(record.way) + " half " + std::to_string(record.half));
        } else {
          seen[index]++;
        }
      }
      if (seen[0] != 1 || seen[1] != 1) {
        bench.fail(what + ": " + std::to_string(seen[0]) + " and " + std::to_string(seen[1]) +
                   " records, expected one per line");
      }
      if (dirty) {
        ReqPtr repair = bench.write(lines[1], 0, half_mask(1));
        bench.issue(repair);
        bench.drain();
        bench.take_errors();
      }
      set++;
    }
  }
}

// Two entries of one row with bad parity give one kind-5 record naming the
// lower way, and both entries are cleared by that pass.
void error_log_two_bad_tags(Bench& bench) {
  fixed_memory(bench, 20, 20);
  for (int pair = 0; pair < 4; pair++) {
    int set = 140 + pair;
    auto lines = set_lines(bench, set, 3, 0x43);
    fill_clean(bench, lines);
    int low = std::min(bench.locate(lines[0]), bench.locate(lines[1]));
    int high = std::max(bench.locate(lines[0]), bench.locate(lines[1]));
    bench.flip_tag(set, low, pair % 2 ? 0 : 2);
    bench.flip_tag(set, high, pair % 2 ? 5 : 0);
    read_okay(bench, lines[2], 1);
    bench.drain();
    std::vector<ErrRecord> records = bench.take_errors();
    if (records.size() != 1 || records[0].kind != ErrTagParity || records[0].set != set || records[0].way != low) {
      bench.fail("set " + std::to_string(set) + ": " + std::to_string(records.size()) +
                 " records for two bad entries, expected one kind-5 record naming way " + std::to_string(low));
    }
    if (bench.tag_entry(set, low).raw != 0 || bench.tag_entry(set, high).raw != 0) {
      bench.fail("set " + std::to_string(set) + ": the bad entries were not cleared by the pass that found them");
    }
  }
}

// DATA STORE OVERLAP
// Read hits, full-line write hits and misses with fills on a few sets. The
// scheduler must issue a read and a write in one cycle, and the data store
// must read one half while it writes the other, in some cycles.
void read_beside_write_mixed(Bench& bench) {
  Traffic traffic;
  traffic.lines = pool(bench, {9, 10, 300, 301, 700, 701}, 12);
  auto thrash = set_lines(bench, 702, 24, 0x400);
  fill_clean(bench, traffic.lines);
  traffic.lines.insert(traffic.lines.end(), thrash.begin(), thrash.end());
  traffic.pct_read = 50;
  traffic.pct_write = 45;
  traffic.pct_full = 100;
  traffic.pct_alloc = 100;
  traffic.rate = 90;
  traffic.count = 8000;
  uint64_t overlap_before = bench.ds_read_write;
  uint64_t paired_before = bench.ds_paired;
  uint64_t start = bench.cycle;
  bench.run_traffic(traffic);
  bench.drain();
  uint64_t overlap = bench.ds_read_write - overlap_before;
  uint64_t paired = bench.ds_paired - paired_before;
  std::printf("%llu cycles, read and write issued together in %llu, one half read while the other "
              "is written in %llu\n",
              static_cast<unsigned long long>(bench.cycle - start),
              static_cast<unsigned long long>(paired), static_cast<unsigned long long>(overlap));
  if (paired == 0) bench.fail("the scheduler never issued a read and a write in one cycle");
  if (overlap == 0) bench.fail("the data store never read one half while writing the other");
}

// Read hits and writes that cover one half and part of the other, on dirty
// and clean lines of a few sets, with misses that evict. The full half of a
// write queued behind a read must be issued beside that read in some cycles.
void partial_write_beside_read_mixed(Bench& bench) {
  Traffic traffic;
  auto dirty = pool(bench, {14, 15, 320, 321}, 12);
  auto clean = pool(bench, {720, 721}, 12);
  auto thrash = set_lines(bench, 722, 24, 0x410);
  fill_dirty(bench, dirty);
  fill_clean(bench, clean);
  traffic.lines = dirty;
  traffic.lines.insert(traffic.lines.end(), clean.begin(), clean.end());
  traffic.lines.insert(traffic.lines.end(), thrash.begin(), thrash.end());
  traffic.pct_read = 55;
  traffic.pct_write = 45;
  traffic.pct_full = 0;
  traffic.pct_half_full = 80;
  traffic.pct_alloc = 100;
  traffic.rate = 90;
  traffic.count = 8000;
  uint64_t paired_before = bench.ds_paired;
  uint64_t rmw_before = bench.ds_paired_rmw;
  uint64_t start = bench.cycle;
  bench.run_traffic(traffic);
  bench.drain();
  uint64_t paired = bench.ds_paired - paired_before;
  uint64_t rmw = bench.ds_paired_rmw - rmw_before;
  std::printf("%llu cycles, read and write issued together in %llu, with a half of a partial write "
              "in %llu\n",
              static_cast<unsigned long long>(bench.cycle - start),
              static_cast<unsigned long long>(paired), static_cast<unsigned long long>(rmw));
  if (rmw == 0) bench.fail("no half of a partial write was issued beside a read");
}

// Full-line writes and partial writes behind dirty victims on thrashing sets,
// with read hits. The op behind a victim move must in some cycles be written
// whole beside its victim reads.
void write_whole_beside_victim(Bench& bench) {
  Traffic traffic;
  auto hits = pool(bench, {16, 17}, 12);
  auto thrash = set_lines(bench, 330, 24, 0x420);
  auto thrash_other = set_lines(bench, 331, 24, 0x430);
  fill_dirty(bench, hits);
  traffic.lines = hits;
  traffic.lines.insert(traffic.lines.end(), thrash.begin(), thrash.end());
  traffic.lines.insert(traffic.lines.end(), thrash_other.begin(), thrash_other.end());
  traffic.pct_read = 30;
  traffic.pct_write = 70;
  traffic.pct_full = 70;
  traffic.pct_half_full = 50;
  traffic.pct_alloc = 100;
  traffic.rate = 90;
  traffic.count = 8000;
  uint64_t last_before = bench.ds_paired_last;
  uint64_t start = bench.cycle;
  bench.run_traffic(traffic);
  bench.drain();
  uint64_t last = bench.ds_paired_last - last_before;
  std::printf("%llu cycles, the op behind the head finished beside a victim read in %llu\n",
              static_cast<unsigned long long>(bench.cycle - start),
              static_cast<unsigned long long>(last));
  if (last == 0) bench.fail("the op behind the head never finished beside a victim read");
}

// Full-line write misses without the allocate hint go through to memory.
// Forty of them are taken while memory refuses every request, so that their
// data waits in the merge buffer and no flit competes with the beat reads.
// Memory then takes requests freely but a write beat only in run cycles of
// every period, with four pulled writes allowed. A refused head must stay
// offered while the next beats are read behind it. Three beats read ahead
// cover the three-cycle RAM read, so the queue must send a beat in every
// ready cycle, and the 64 beats after the first eight must take at most
// period / run cycles each.
void write_beats_at_ready(Bench& bench, int period, int run, uint64_t first_tag, const char* pattern) {
  fixed_memory(bench, 40, 10);
  bench.knobs.mem_req_ready = 0;
  bench.knobs.wbeat_ready_every = period;
  bench.knobs.wbeat_ready_run = run;
  bench.knobs.max_pulls = 4;
  const int writes = 40;
  const size_t beats_before = bench.write_beat_cycles.size();
  for (int index = 0; index < writes; index++) {
    uint64_t line = bench.make_line(40 + index, first_tag + static_cast<uint64_t>(index));
    must_issue(bench, bench.write(line, index % kPorts, full_mask(), 0, false));
  }
  bench.run(400);
  if (bench.write_beat_cycles.size() != beats_before) bench.fail("write beat sent while memory refused requests");
  bench.knobs.mem_req_ready = 100;
  bench.drain();

  const std::vector<uint64_t>& taken = bench.write_beat_cycles;
  if (taken.size() - beats_before != 2 * static_cast<size_t>(writes)) {
    bench.fail("not every write-through sent two beats");
    return;
  }
  const size_t first = beats_before + 8;
  const uint64_t cycles = taken[first + 64] - taken[first];
  std::printf("64 write beats in %llu cycles (%.3f per cycle) with %s\n", static_cast<unsigned long long>(cycles),
              64.0 / static_cast<double>(cycles), pattern);
  if (cycles > static_cast<uint64_t>(64 * period / run)) bench.fail("write beats slower than one in every ready cycle");
}

void write_beats_alternate_ready(Bench& bench) {
  write_beats_at_ready(bench, 2, 1, 0x300, "W ready every other cycle");
}

// The port alternates its W turns between its two slices, so each slice sees
// W ready for two cycles in every four. A beat refused while three more are
// read ahead must not be read again.
void write_beats_paired_ready(Bench& bench) {
  write_beats_at_ready(bench, 4, 2, 0x340, "W ready two cycles in four");
}

// Full-line allocating writes of a one-way partition, each of which evicts a
// dirty line, against a 160-cycle memory whose W is ready two cycles in four,
// as when the port alternates between its two slices. Each request goes
// ahead of its data and a port has at most four requests not yet taken, so
// that no port has more lines of data waiting than the slice allows. The victim reads beside the stashes, the write-back buffer
// and the write-pending entries held to the B must keep W busy in at least
// 85% of its ready cycles, counted over the beats after the first 64 and
// before the last 64.
void write_back_rate(Bench& bench) {
  const int lines = 512;
  one_way(bench, 1, 0);
  std::vector<uint64_t> victims;
  std::vector<uint64_t> stream;
  for (int set = 0; set < lines; set++) {
    victims.push_back(bench.make_line(set, 0x400));
    stream.push_back(bench.make_line(set, 0x401));
  }
  std::vector<ReqPtr> issued;
  auto write_first = [&](uint64_t line, int port) {
    bench.run_until(
        [&] {
          int waiting = 0;
          for (const ReqPtr& req : issued) waiting += req->port == port && !req->accepted;
          return waiting < 4;
        },
        20000, "the slice to take a port's requests");
    ReqPtr req = bench.write(line, port, full_mask(), 1);
    req->data_first = false;
    must_issue(bench, req);
    issued.push_back(req);
  };
  for (int index = 0; index < lines; index++) write_first(victims[static_cast<size_t>(index)], index % kPorts);
  bench.drain();

  fixed_memory(bench, 160, 160);
  bench.knobs.wbeat_ready_every = 4;
  bench.knobs.wbeat_ready_run = 2;
  bench.knobs.max_pulls = 4;
  const size_t beats_before = bench.write_beat_cycles.size();
  for (int index = 0; index < lines; index++) write_first(stream[static_cast<size_t>(index)], index % kPorts);
  bench.drain();

  // The write-backs leave after their stashes have completed
  const std::vector<uint64_t>& taken = bench.write_beat_cycles;
  const size_t beats = 2 * static_cast<size_t>(lines);
  bench.run_until([&] { return taken.size() - beats_before >= beats; }, 20000, "every victim's write beats");
  const size_t first = beats_before + 64;
  const size_t last = beats_before + beats - 64;
  const uint64_t ready_cycles = (taken[last] - taken[first]) / 2;
  const double share = static_cast<double>(last - first) / static_cast<double>(ready_cycles);
  std::printf("%zu write-back beats in %llu ready cycles (%.1f%%) with W ready two cycles in four\n", last - first,
              static_cast<unsigned long long>(ready_cycles), 100.0 * share);
  if (share < 0.85) bench.fail("write-backs keep W busy in under 85% of its ready cycles");
}

// Writes held at the port must not hold back read misses. The write channel
// refuses every request while write-throughs wait in the slice, and read
// misses of other lines must still reach memory and complete.
void read_miss_beside_held_writes(Bench& bench) {
  fixed_memory(bench, 40, 10);
  bench.knobs.mem_wr_req_ready = 0;
  const int writes = 8;
  const int reads = 8;
  for (int index = 0; index < writes; index++) {
    uint64_t line = bench.make_line(80 + index, 0x380 + static_cast<uint64_t>(index));
    must_issue(bench, bench.write(line, index % kPorts, full_mask(), 0, false));
  }
  bench.run(200);
  const uint64_t writes_before = bench.mem_writes;
  if (writes_before != 0) bench.fail("a write reached memory while the write channel refused it");
  if (bench.wr_req_refused == 0) bench.fail("no write waited on the write channel");

  std::vector<ReqPtr> misses;
  for (int index = 0; index < reads; index++) {
    uint64_t line = bench.make_line(100 + index, 0x3a0 + static_cast<uint64_t>(index));
    ReqPtr req = bench.read(line, index % kPorts);
    must_issue(bench, req);
    misses.push_back(req);
  }
  const uint64_t start = bench.cycle;
  bench.run_until(
      [&] {
        for (const ReqPtr& req : misses) {
          if (!req->done) return false;
        }
        return true;
      },
      2000, "the read misses beside held writes");
  std::printf("%d read misses done in %llu cycles with the write channel held\n", reads,
              static_cast<unsigned long long>(bench.cycle - start));
  if (bench.mem_writes != writes_before) bench.fail("a write reached memory while the write channel refused it");
  bench.knobs.mem_wr_req_ready = -1;
  bench.drain();
}

// An older read of a way and a younger full-line write to the same half of
// that way, queued behind read hits to other sets so that the write could be
// paired ahead of its turn. The read must see the old line and the victim's
// write-back must carry it.
void write_after_read_same_half(Bench& bench) {
  fixed_memory(bench, 20, 20);
  auto busy = set_lines(bench, 610, 8, 0x90);
  fill_clean(bench, busy);
  int iteration = 0;

  // SAME LINE
  for (int hits : {0, 1, 3, 6}) {
    for (int crit = 0; crit < 2; crit++) {
      uint64_t line = bench.make_line(620 + iteration++, 0x91);
      fill_dirty(bench, {line});
      for (int index = 0; index < hits; index++) bench.issue(bench.read(busy[index], 1));
      bench.issue(bench.read_mask(line, 1, full_mask(), crit));
      bench.issue(bench.write(line, 1, full_mask()));
      bench.issue(bench.read(line, 1));
      bench.drain();
    }
  }

  // SAME WAY, NEW LINE
  // The partition has one way, so the write evicts the line just read.
  one_way(bench, 1, 0);
  for (int hits : {0, 1, 3, 6}) {
    for (int dirty = 0; dirty < 2; dirty++) {
      int set = 640 + iteration++;
      uint64_t old_line = bench.make_line(set, 0x92);
      uint64_t new_line = bench.make_line(set, 0x93);
      if (dirty) {
        fill_dirty(bench, {old_line}, 1);
      } else {
        fill_clean(bench, {old_line}, 1);
      }
      expect_way(bench, old_line, 0);
      int writes_before = bench.state(old_line).mem_writes;
      for (int index = 0; index < hits; index++) bench.issue(bench.read(busy[index], 1));
      bench.issue(bench.read(old_line, 1, 1));
      bench.issue(bench.write(new_line, 1, full_mask(), 1));
      bench.drain();
      expect_way(bench, new_line, 0);
      if (dirty) {
        wait_written_back(bench, old_line, writes_before);
        expect_memory(bench, old_line, full_mask(), "victim written back behind a read");
      }
      read_okay(bench, new_line, 2, 1);
      read_okay(bench, old_line, 3, 0, false);
      bench.drain();
    }
  }
}

// INPUT QUEUE AGING
// Twelve read misses of one set, each with a write merged into it, finish
// with a tag pass each. The passes come one every five cycles and hold the
// set with a free cycle or two between them. A read of that set arrives
// while they run, and hits of other sets from two other ports stream in
// behind it. No more than kPassLimit of them may reach S0 ahead of it.
void input_queue_aging(Bench& bench) {
  const int latency = 200;
  const int set = 400;
  std::vector<uint64_t> others;
  for (int index = 0; index < 48; index++) others.push_back(bench.make_line(500 + index, 0x21));
  fill_clean(bench, others);

  fixed_memory(bench, latency, 20);
  auto misses = set_lines(bench, set, 12, 0x40);
  for (uint64_t line : misses) bench.issue(bench.read(line, 0));
  for (uint64_t line : misses) bench.issue(bench.write(line, 0, full_mask()));
  bench.run_until([&] { return bench.state(misses[0]).last_fill_cycle != 0; }, 2000, "the first fill");
  bench.run(8);

  ReqPtr held = bench.read(bench.make_line(set, 0x80), 1);
  bench.issue(held);
  for (size_t index = 0; index < others.size(); index++) {
    bench.issue(bench.read(others[index], 2 + static_cast<int>(index % 2)));
  }
  bench.drain();
  std::printf("input_queue_aging: the read of the held set was passed %d times, at most %d for any request\n",
              held->passed, bench.max_passed);
  if (held->passed == 0) bench.fail("the read of the held set was never passed, so the case did not arise");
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
    {"exclusive_verdicts_table_full", exclusive_verdicts_table_full, false},
    {"rsp_queue_slow_port", rsp_queue_slow_port, false},
    {"stress_mshr_full", stress_mshr_full, false},
    {"stress_wbb_full", stress_wbb_full, false},
    {"stress_replay_full", stress_replay_full, false},
    {"victim_just_moved_to_wbb", victim_just_moved_to_wbb, false},
    {"two_misses_one_set", two_misses_one_set, false},
    {"read_races_prefetch_fill", read_races_prefetch_fill, false},
    {"read_races_failed_fill", read_races_failed_fill, false},
    {"failed_prefetch_fill_logging", failed_prefetch_fill_logging, false},
    {"write_behind_read_same_line", write_behind_read_same_line, false},
    {"wbb_freed_at_w_accept", wbb_freed_at_w_accept, false},
    {"victim_read_after_partial_write", victim_read_after_partial_write, false},
    {"victim_read_after_fill", victim_read_after_fill, false},
    {"write_merge_after_install", write_merge_after_install, false},
    {"writes_around_fill_beats", writes_around_fill_beats, false},
    {"write_pending_b_during_lookup", write_pending_b_during_lookup, false},
    {"partial_write_merged_into_fill_that_returns_slverr",
     partial_write_merged_into_fill_that_returns_slverr, false},
    {"writes_merged_into_pending_line", writes_merged_into_pending_line, false},
    {"writes_merged_many_into_pending_line", writes_merged_many_into_pending_line, false},
    {"merged_write_store_full", merged_write_store_full, false},
    {"partition_way_mask", partition_way_mask, false},
    {"reset_mid_traffic", reset_mid_traffic, false},
    {"ecc_single_bit", ecc_single_bit, false},
    {"ecc_double_bit_clean", ecc_double_bit_clean, false},
    {"ecc_double_bit_dirty", ecc_double_bit_dirty, false},
    {"ecc_dirty_victim", ecc_dirty_victim, false},
    {"ecc_tag_parity", ecc_tag_parity, false},
    {"clean_uncorrectable_write_behind", clean_uncorrectable_write_behind, false},
    {"events_hit_miss_evict", events_hit_miss_evict, false},
    {"random_checked", random_checked, false},
    {"error_flood", error_flood, false},
    {"replay_full_behind_ecc_retry", replay_full_behind_ecc_retry, false},
    {"quota_own_lines", quota_own_lines, false},
    {"quota_back_to_back", quota_back_to_back, false},
    {"poison_table_full", poison_table_full, false},
    {"insertion_policies", insertion_policies, false},
    {"scrub_single_bit", scrub_single_bit, false},
    {"scrub_double_bit", scrub_double_bit, false},
    {"scrub_races_writes", scrub_races_writes, false},
    {"scrub_rate", scrub_rate, false},
    {"quota_after_tag_parity", quota_after_tag_parity, false},
    {"prefetch_drops", prefetch_drops, false},
    {"error_log_two_uncorrectable", error_log_two_uncorrectable, false},
    {"error_log_two_bad_tags", error_log_two_bad_tags, false},
    {"read_beside_write_mixed", read_beside_write_mixed, false},
    {"partial_write_beside_read_mixed", partial_write_beside_read_mixed, false},
    {"write_whole_beside_victim", write_whole_beside_victim, false},
    {"write_after_read_same_half", write_after_read_same_half, false},
    {"write_beats_alternate_ready", write_beats_alternate_ready, false},
    {"write_beats_paired_ready", write_beats_paired_ready, false},
    {"read_miss_beside_held_writes", read_miss_beside_held_writes, false},
    {"write_back_rate", write_back_rate, false},
    {"input_queue_aging", input_queue_aging, false},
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
