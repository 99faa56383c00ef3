#include <algorithm>
#include <set>

#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr int kMergeWrites = 8;   // two IDs on each of four ports
constexpr int kMergeLimit = kMergeWrites;   // every write before the first fill beat merges
constexpr uint64_t kMergeSettle = 60;

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

// Line mask of the strobes of a write of one line piece
uint64_t piece_mask(const Txn &txn) {
  uint64_t mask = 0;
  auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  for (size_t n = 0; n < beats.size(); n++) {
    uint64_t base = beats[n].addr & ~uint64_t(kBusBytes - 1);
    for (int lane = beats[n].lo; lane <= beats[n].hi; lane++)
      if ((txn.wstrb[n] >> lane) & 1) mask |= 1ULL << ((base + lane) % kLineBytes);
  }
  return mask;
}

enum LineState { kAbsent, kValidClean, kValidDirty };

// State of a line in its slice's tag array
LineState line_state(Env &env, uint64_t addr) {
  Placement place = find_line(env, addr);
  if (place.way < 0) return kAbsent;
  return place.dirty ? kValidDirty : kValidClean;
}

struct MemoryWrite {
  uint64_t mask;
  uint64_t time;
};

}  // namespace

// MERGED WRITES
// Eight partial writes from four ports and two IDs each meet one line whose
// allocating fill is pending, followed by a read that arrives after they
// merged and reads of the line from every port. Round r picks the outcome:
// bit 0 overlaps the writes in pairs, bit 1 fails the fill with SLVERR, and
// bit 2 with bit 1 also fails every write-through.
TOP_TEST(merge_many_writes) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 8; round++) {
    bool overlap = round & 1;
    bool fill_fails = (round >> 1) & 1;
    bool write_fails = fill_fails && ((round >> 2) & 1);
    const int first_port = int(env.rng.below(env.num_ports));
    const uint32_t first_id = uint32_t(env.rng.below(15));
    uint64_t base = line_addr((first_slice + round) % 8, 0x1A0 + uint32_t(round) + 8 * uint32_t(env.rng.below(32)),
                              0x2C5 + uint32_t(env.rng.below(64)));
    uint64_t line = line_of(base);
    uint64_t latency = uint64_t(env.mem->cfg.latency);
    if (write_fails) env.mem->regions.push_back({base, base + kLineBytes, kSlverr, false, true});
    uint32_t fills_before = err_count(env, 6), throughs_before = err_count(env, 7);

    // Only the first memory read of the line fails, so that a read which
    // waits for the failed fill fetches good data again
    uint64_t fill_ar = kNever;
    int line_reads = 0;
    if (fill_fails) env.mem->regions.push_back({base, base + kLineBytes, kSlverr, true, false});
    env.mem->on_read = [&](int, uint64_t read_line, uint64_t now) {
      if (read_line != line) return;
      line_reads++;
      if (fill_ar != kNever) return;
      fill_ar = now;
      env.mem->regions.erase(std::remove_if(env.mem->regions.begin(), env.mem->regions.end(),
                                            [](const ErrRegion &region) { return region.reads; }),
                             env.mem->regions.end());
    };
    std::vector<MemoryWrite> memory_writes;
    env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t now) {
      if (line_of(addr) != line || strb.size() != 2) return;
      if ((id >> 6) & 1) {
        Log::error("merge_many_writes round %d: write-back of line 0x%llx before the final clean", round,
                   (unsigned long long)line);
        return;
      }
      memory_writes.push_back({uint64_t(strb[0]) | uint64_t(strb[1]) << 32, now});
    };

    // FILL AND WRITES
    auto reader = make_read(base, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    reader->cache = 0x6;
    push(env, first_port, reader);
    env.run_until([&] { return fill_ar != kNever; }, 2000, "memory read of the allocating fill");
    std::vector<TxnPtr> writes;
    for (int n = 0; n < kMergeWrites; n++) {
      int slot = overlap ? n % 4 : (n * 3) % 8;
      auto write = make_write(env.rng, base + 8 * uint64_t(slot), 0, 3, kIncr, first_id + uint32_t(n / 4), 75);
      write->wstrb[0] |= 1u << ((8 * slot) % kBusBytes);
      write->cache = uint8_t(n & 1 ? 0x2 : 0xF);
      push(env, (first_port + n) % 4, write);
      writes.push_back(write);
    }
    wait_all(env, writes, 4000, "merge_many_writes writes");
    uint64_t last_w = 0;
    for (auto &write : writes) last_w = std::max(last_w, write->t_last_w);
    env.run(20);
    auto late_reader = make_read(base, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    push(env, int(env.rng.below(env.num_ports)), late_reader);
    env.drain();
    env.mem->on_read = nullptr;
    env.mem->on_write = nullptr;
    env.mem->regions.clear();
    bool early = last_w + kMergeSettle < fill_ar + latency;
    bool late_early = late_reader->t_addr + 20 < fill_ar + latency;

    Log::info("merge_many_writes round %d: fill %s, write-throughs %s, %zu memory writes of the line, writes%s "
              "before the fill returned",
              round, fill_fails ? "SLVERR" : "OKAY", write_fails ? "SLVERR" : "OKAY", memory_writes.size(),
              early ? " all in" : " not all in");

    // RESPONSES
    check_resp(*reader, fill_fails ? kSlverr : kOkay, "merge_many_writes reader");
    for (auto &write : writes) {
      check_resp(*write, write_fails ? kSlverr : kOkay, "merge_many_writes write");
      if (!fill_fails && write->t_done < fill_ar + latency)
        Log::error("merge_many_writes round %d: B of %s at %llu, before the fill could return at %llu", round,
                   write->str().c_str(), (unsigned long long)write->t_done,
                   (unsigned long long)(fill_ar + latency));
    }
    if (late_early) check_resp(*late_reader, kOkay, "merge_many_writes read after the writes merged");

    // MEMORY TRAFFIC
    // With a good fill every write lands in the installed line, so the line
    // is written to memory only by the final clean. With a failed fill the
    // merged writes leave as one write-through with the union of their
    // strobes and the others as write-throughs of their own.
    if (!fill_fails) {
      if (!memory_writes.empty())
        Log::error("merge_many_writes round %d: %zu write-throughs of line 0x%llx after a good fill", round,
                   memory_writes.size(), (unsigned long long)line);
      if (line_reads != 1)
        Log::error("merge_many_writes round %d: %d memory reads of line 0x%llx, expected the one fill", round,
                   line_reads, (unsigned long long)line);
      int state = line_state(env, base);
      if (state != kValidDirty)
        Log::error("merge_many_writes round %d: line 0x%llx is %s after the merged writes, expected valid and dirty",
                   round, (unsigned long long)line, state == kAbsent ? "not valid" : "valid and clean");
    } else {
      uint64_t wanted = 0, seen = 0;
      for (auto &write : writes) wanted |= piece_mask(*write);
      std::multiset<int> sizes;
      for (auto &through : memory_writes) {
        seen |= through.mask;
        if (through.time < fill_ar + latency)
          Log::error("merge_many_writes round %d: write-through at %llu, before the fill returned", round,
                     (unsigned long long)through.time);
        int merged = 0;
        uint64_t rebuilt = 0;
        for (auto &write : writes) {
          if (!(piece_mask(*write) & through.mask)) continue;
          rebuilt |= piece_mask(*write);
          merged++;
        }
        if (!overlap && rebuilt != through.mask)
          Log::error("merge_many_writes round %d: write-through strobes 0x%016llx are not a union of whole writes",
                     round, (unsigned long long)through.mask);
        sizes.insert(merged);
      }
      uint64_t first_through = kNever;
      for (auto &through : memory_writes) first_through = std::min(first_through, through.time);
      for (auto &write : writes)
        if (first_through == kNever || write->t_done < first_through + latency)
          Log::error("merge_many_writes round %d: B of %s at %llu, before any write-through of the line was answered",
                     round, write->str().c_str(), (unsigned long long)write->t_done);
      if (seen != wanted)
        Log::error("merge_many_writes round %d: write-throughs carry 0x%016llx, the writes set 0x%016llx", round,
                   (unsigned long long)seen, (unsigned long long)wanted);
      size_t expected = 1 + kMergeWrites - kMergeLimit;
      if (early && !overlap && (memory_writes.size() != expected || *sizes.rbegin() != kMergeLimit)) {
        std::string list;
        for (int size : sizes) list += " " + std::to_string(size);
        Log::error("merge_many_writes round %d: %zu write-throughs carrying%s writes each, expected one of %d and "
                   "%d alone",
                   round, memory_writes.size(), list.c_str(), kMergeLimit, kMergeWrites - kMergeLimit);
      }
      env.run(40);
      uint32_t fill_errors = err_count(env, 6) - fills_before;
      if (fill_errors != 2)
        Log::error("merge_many_writes round %d: ERR_COUNT[6] rose by %u for a fill with two failed beats", round,
                   fill_errors);
      uint32_t through_errors = err_count(env, 7) - throughs_before;
      if (through_errors != (write_fails ? memory_writes.size() : 0))
        Log::error("merge_many_writes round %d: ERR_COUNT[7] rose by %u for %zu failed write-throughs", round,
                   through_errors, write_fails ? memory_writes.size() : size_t(0));
    }

    // READ BACK
    for (int port = 0; port < env.num_ports; port++) {
      auto read = make_read(port < 2 ? base + 32 * uint64_t(port) : base, port < 2 ? 0 : 1, 5, kIncr, 11);
      read->cache = uint8_t(port & 1 ? 0x2 : 0xF);
      push(env, port, read);
    }
    env.drain();
  }
}
