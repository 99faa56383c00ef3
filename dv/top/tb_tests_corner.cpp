#include <algorithm>
#include <map>
#include <set>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

// Line mask of the strobes of a two-beat line write
uint64_t line_mask(const std::vector<uint32_t> &strb) {
  uint64_t mask = 0;
  for (size_t beat = 0; beat < strb.size() && beat < 2; beat++) mask |= uint64_t(strb[beat]) << (32 * beat);
  return mask;
}

// Line mask of the strobes of a single-piece subordinate write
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

TxnPtr exclusive_read(uint64_t addr, uint32_t id) {
  auto read = make_read(addr, 0, 3, kIncr, id);
  read->lock = true;
  return read;
}

TxnPtr exclusive_write(Rng &rng, uint64_t addr, uint32_t id) {
  auto write = make_write(rng, addr, 0, 3, kIncr, id);
  write->lock = true;
  return write;
}

// Runs one transaction alone and waits for it
TxnPtr alone(Env &env, int port, const TxnPtr &txn) {
  push(env, port, txn);
  env.run_until([&] { return txn->t_done != kNever; }, 5000, txn->str().c_str());
  return txn;
}

void expect_exclusive(const Txn &write, bool pass, const char *what) {
  int expected = pass ? kExokay : kOkay;
  if (write.t_done == kNever) return;
  if (write.bresp != expected)
    Log::error("%s: %s got B %s, expected %s", what, write.str().c_str(), resp_name(write.bresp), resp_name(expected));
}

}  // namespace

// R1: reads of every line of a full dirty set in the cycles right after an
// allocating miss evicts one of them, then a write and a read of each. Memory
// holds AW and W back on some rounds, so the victim waits in the write-back
// buffer, and always answers B after 160 cycles, so it then waits for its B.
TOP_TEST(victim_reread) {
  int in_window = 0;
  const int first_slice = int(env.rng.below(8));
  const uint32_t first_set = 0x180 + 0x10 * uint32_t(env.rng.below(32));
  for (int round = 0; round < 12; round++) {
    int slice = (first_slice + round) % 8;
    uint32_t set = first_set + uint32_t(round);
    std::vector<uint64_t> lines;
    for (uint32_t tag = 1; tag <= 17; tag++) lines.push_back(line_addr(slice, set, tag * 5 + uint32_t(round) * 97));
    env.mem->cfg.aw_stall = env.mem->cfg.w_stall = round & 1 ? 70 : 0;

    for (int i = 0; i < 16; i++) push(env, i & 1, make_full_line_write(env.rng, lines[i] / kLineBytes, uint32_t(i)));
    env.drain();

    std::map<uint64_t, uint64_t> written_back;   // line and cycle its write-back data was in
    env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &, uint64_t now) {
      if ((id >> 6) & 1) written_back.emplace(line_of(addr), now);
    };
    std::vector<TxnPtr> victim_reads;
    auto miss = make_read(lines[16], 1, 5, kIncr, 0);
    miss->cache = 0x6;
    push(env, 1, miss);
    env.run_until([&] { return miss->t_addr != kNever; }, 2000, "AR of the evicting miss");

    // Line i is read at gap (i + round) % 16, written 8 cycles later and read again after 24
    for (int gap = 0; gap < 40; gap++) {
      for (int i = 0; i < 16; i++) {
        int at = (i + round) % 16;
        if (gap == at) {
          auto read = make_read(lines[i] + 32 * (i & 1), 0, 5, kIncr, uint32_t(i));
          read->cache = uint8_t(env.rng.pct(50) ? 0x6 : 0x2);
          push(env, 2 + (i & 1), read);
          victim_reads.push_back(read);
        }
        if (gap == at + 8) {
          auto write = make_write(env.rng, lines[i] + 4 * ((i + round) % 16), 0, 2, kIncr, uint32_t(i));
          write->cache = 0x2;
          push(env, 0, write);
        }
        if (gap == at + 24) {
          auto read = make_read(lines[i], 1, 5, kIncr, uint32_t(i));
          push(env, 3 - (i & 1), read);
        }
      }
      env.step();
    }
    env.drain();
    env.mem->on_write = nullptr;

    int victims = 0;
    for (int i = 0; i < 16; i++) victims += int(written_back.count(line_of(lines[i])));
    if (victims == 0)
      Log::error("victim_reread round %d: no line of slice %d set 0x%x was written back, so no victim was read",
                 round, slice, set);

    // A read accepted after the evicting miss and before the victim's data
    // reached memory found the victim in the buffer or on its way out
    for (auto &read : victim_reads) {
      auto it = written_back.find(line_of(read->addr));
      if (it != written_back.end() && read->t_addr > miss->t_addr && read->t_addr < it->second) in_window++;
    }
  }
  Log::info("victim_reread: %d victim reads accepted while their write-back was pending", in_window);
  if (in_window == 0) Log::error("victim_reread: no read of a victim was accepted before its write-back reached memory");
  env.mem->cfg.aw_stall = env.mem->cfg.w_stall = 0;
}

// R5: WRAP bursts of every length and size from every start offset, with the
// wrap window at every position inside its line, or across lines where it is
// wider. INCR of every length at size 5 from an unaligned start and FIXED of
// every length follow. Every burst is written and then read back in the same
// form by another port.
TOP_TEST(burst_forms) {
  struct Form {
    uint64_t addr;
    int len, size;
    Burst burst;
  };
  std::vector<Form> forms;
  uint64_t slot = 0x8800000;
  for (int size = 0; size <= 5; size++) {
    for (int len : {1, 3, 7, 15}) {
      uint64_t window = uint64_t(len + 1) << size;
      uint64_t positions = window < kLineBytes ? kLineBytes / window : 1;
      for (uint64_t position = 0; position < positions; position++)
        for (int beat = 0; beat <= len; beat++, slot += 0x400)
          forms.push_back({slot + position * window + (uint64_t(beat) << size), len, size, kWrap});
    }
  }
  slot = (slot + 0xFFF) & ~uint64_t(0xFFF);
  for (int len = 0; len < 128; len++, slot += 0x1000) {
    uint64_t addr = slot + env.rng.below(32);
    if (!burst_legal(addr, len, 5, kIncr, nullptr)) addr = slot;
    forms.push_back({addr, len, 5, kIncr});
  }
  for (int size = 0; size <= 5; size++)
    for (int len = 0; len < 16; len++, slot += 0x80) forms.push_back({slot + env.rng.below(64), len, size, kFixed});

  std::vector<TxnPtr> writes;
  for (size_t n = 0; n < forms.size(); n++) {
    auto &form = forms[n];
    std::string why;
    if (!burst_legal(form.addr, form.len, form.size, form.burst, &why)) {
      Log::error("testbench: burst_forms built an illegal burst at 0x%llx (%s)", (unsigned long long)form.addr,
                 why.c_str());
      continue;
    }
    auto write = make_write(env.rng, form.addr, form.len, form.size, form.burst, uint32_t(n % 16),
                            env.rng.pct(75) ? 100 : 60);
    write->cache = uint8_t(env.rng.pct(50) ? 0xF : 0x2);
    push(env, int(n % env.num_ports), write);
    writes.push_back(write);
  }
  env.drain();
  for (size_t n = 0; n < forms.size(); n++) {
    auto &form = forms[n];
    auto read = make_read(form.addr, form.len, form.size, form.burst, uint32_t((n + 5) % 16));
    read->cache = uint8_t(env.rng.pct(50) ? 0x6 : 0x2);
    push(env, int((n + 1) % env.num_ports), read);
  }
  env.drain();
  Log::info("burst_forms: %zu bursts written and read back", forms.size());
}

// Random traffic from every port confined to four sets of one slice, with
// partitions whose way masks overlap
TOP_TEST(same_set_random) {
  env.require_invariants = true;
  env.apb_write(kRegPartWays + 8 * 1, 0x000F);
  env.apb_write(kRegPartWays + 8 * 2, 0x003C);
  env.apb_write(kRegPartWays + 8 * 3, 0x0000);
  std::vector<uint64_t> pool;
  for (uint32_t set = 0; set < 4; set++)
    for (uint32_t tag = 0; tag < 24; tag++) pool.push_back(line_addr(6, 0x2A0 + set, 0x400 + tag * 3));

  // A line keeps one partition, because the specification does not say
  // whether a hit from another partition retags the line
  for (int i = 0; i < 1200; i++) {
    size_t pick = env.rng.below(pool.size());
    uint64_t line = pool[pick];
    bool write = env.rng.pct(50);
    int size = int(env.rng.below(6));
    int beats_in_line = kLineBytes >> size;
    int start = int(env.rng.below(uint64_t(beats_in_line)));
    int len = int(env.rng.below(uint64_t(beats_in_line - start)));
    uint64_t addr = line + (uint64_t(start) << size);
    auto txn = write ? make_write(env.rng, addr, len, size, kIncr, uint32_t(env.rng.below(16)), env.rng.pct(70) ? 100 : 50)
                     : make_read(addr, len, size, kIncr, uint32_t(env.rng.below(16)));
    txn->cache = uint8_t(env.rng.below(16));
    txn->user = uint8_t(pick % 4);
    if (env.rng.pct(20)) txn->delay = int(env.rng.below(30));
    push(env, int(env.rng.below(env.num_ports)), txn);
  }
  env.drain();
}

// R2: two ports stream buffers whose lines meet pairwise in one set of one
// slice, within a cycle of each other, in one partition of three ways. Address
// bits 21, 24, 27 and 30 fold into slice bit 0 in pairs, so the offsets below
// keep slice and set and change the tag.
TOP_TEST(same_set_collide) {
  env.require_invariants = true;
  env.apb_write(kRegPartWays + 8 * 1, 0x0007);
  env.apb_write(kRegPartWays + 8 * 2, 0x0006);
  constexpr uint64_t kOther = (1ULL << 21) | (1ULL << 24);
  constexpr uint64_t kPass = (1ULL << 27) | (1ULL << 30);
  constexpr int kLines = 128;

  for (int pass = 0; pass < 5; pass++) {
    uint64_t base = 0x40000000ULL + uint64_t(pass) * kPass;
    if (slice_of(base, false) != slice_of(base + kOther, false))
      Log::error("testbench: buffers at 0x%llx and 0x%llx fall in different slices", (unsigned long long)base,
                 (unsigned long long)(base + kOther));
    for (int i = 0; i < kLines; i++) {
      for (int port = 0; port < 2; port++) {
        uint64_t addr = base + (port ? kOther : 0) + uint64_t(i) * kLineBytes;
        int kind = int(env.rng.below(3));
        TxnPtr txn = kind == 0   ? make_read(addr, 1, 5, kIncr, uint32_t(i & 15))
                     : kind == 1 ? make_full_line_write(env.rng, line_of(addr), uint32_t(i & 15))
                                 : make_write(env.rng, addr + 8, 0, 3, kIncr, uint32_t(i & 15));
        txn->cache = kind == 2 ? 0x2 : 0xF;
        txn->user = uint8_t(pass == 4 ? 1 + port : 1);
        push(env, port, txn);
      }
    }
    env.drain();
  }
}

// Same-ID reads over several slices while memory port 2 holds AR and 72
// allocating misses take every MSHR of slice 5. Other IDs of the port must complete
// meanwhile, and the ID's reads return in AR order once the port resumes.
TOP_TEST(same_id_slices_mshr_full) {
  const int full = int(env.rng.below(8)), port = int(env.rng.below(env.num_ports));
  const int memory_port = full / 2;
  std::vector<int> others;
  for (int slice = 0; slice < 8; slice++)
    if (slice / 2 != memory_port) others.push_back(slice);
  for (size_t n = others.size() - 1; n > 0; n--) std::swap(others[n], others[env.rng.below(n + 1)]);
  const uint32_t id = uint32_t(env.rng.below(16));

  env.mem->cfg.ar_hold = 1u << memory_port;
  for (int i = 0; i < 72; i++) {
    auto read = make_read(line_addr(full, uint32_t(i), 0x33), 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x6;
    push(env, (port + 1 + i % 3) % env.num_ports, read);
  }
  env.run(200);

  // One ID: first to the blocked slice, then one to every other slice, the
  // one that shares its memory port last
  std::vector<TxnPtr> same_id, other_ids;
  same_id.push_back(make_read(line_addr(full, 0x300, 0x44), 1, 5, kIncr, id));
  for (int slice : others) same_id.push_back(make_read(line_addr(slice, 0x301, 0x44), 1, 5, kIncr, id));
  same_id.push_back(make_read(line_addr(full ^ 1, 0x301, 0x44), 1, 5, kIncr, id));
  for (auto &read : same_id) push(env, port, read);
  for (int i = 0; i < 12; i++) {
    int slice = others[size_t(i) % others.size()];
    other_ids.push_back(
        make_read(line_addr(slice, 0x302 + uint32_t(i), 0x44), 1, 5, kIncr, (id + 1 + uint32_t(i % 15)) % 16));
    push(env, port, other_ids.back());
  }

  wait_all(env, other_ids, 4000, "other IDs of the port while one slice has no free MSHR");
  for (auto &read : same_id)
    if (read->t_first_r != kNever)
      Log::error("same_id_slices_mshr_full: %s returned while the older same-ID read to slice %d waits",
                 read->str().c_str(), full);

  Log::info("same_id_slices_mshr_full: port %d, other IDs done by cycle %llu, memory port %d resumes AR at %llu", port,
            (unsigned long long)std::max_element(other_ids.begin(), other_ids.end(),
                                                 [](auto &a, auto &b) { return a->t_done < b->t_done; })
                ->get()
                ->t_done,
            memory_port, (unsigned long long)env.now());
  // No fill returns within one memory latency of the release, so the reads
  // of the full slice that memory sees in that time were all waiting in MSHRs
  uint64_t release = env.now();
  int held_misses = 0;
  env.mem->on_read = [&](int, uint64_t line, uint64_t now) {
    if (slice_of(line * kLineBytes, false) == full && now < release + uint64_t(env.mem->cfg.latency)) held_misses++;
  };
  env.mem->cfg.ar_hold = 0;
  env.drain();
  env.mem->on_read = nullptr;
  Log::info("same_id_slices_mshr_full: %d reads of slice %d sent within one latency of the release", held_misses, full);
  if (held_misses < 48)
    Log::error("same_id_slices_mshr_full: only %d reads of slice %d were waiting at memory port %d, so its 48 MSHRs "
               "were not all busy",
               held_misses, full, memory_port);
  for (size_t i = 1; i < same_id.size(); i++)
    if (same_id[i]->t_first_r < same_id[i - 1]->t_done)
      Log::error("same_id_slices_mshr_full: %s returned before the older %s finished", same_id[i]->str().c_str(),
                 same_id[i - 1]->str().c_str());
}

// A partial write, and on some rounds a second one, merge into an allocating
// fill that returns SLVERR. The readers get SLVERR, the writes reach memory
// as write-throughs carrying exactly their strobes, and each B carries the
// write-through's response (SLVERR on odd rounds, where memory refuses writes).
TOP_TEST(merge_fill_slverr) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 12; round++) {
    std::vector<int> ports = {0, 1, 2, 3};
    for (size_t n = ports.size() - 1; n > 0; n--) std::swap(ports[n], ports[env.rng.below(n + 1)]);
    uint64_t line_base =
        line_addr((first_slice + round) % 8, 0x2C0 + uint32_t(round), 0x77 + uint32_t(env.rng.below(64)));
    uint64_t line = line_of(line_base);
    Resp write_resp = round & 1 ? kSlverr : kOkay;
    env.mem->regions.push_back({line_base, line_base + kLineBytes, kSlverr, true, (round & 1) != 0});

    std::vector<uint64_t> through;
    env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t) {
      if (line_of(addr) == line && !((id >> 6) & 1)) through.push_back(line_mask(strb));
    };

    auto reader = make_read(line_base, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    reader->cache = 0x6;
    push(env, ports[0], reader);
    env.run_until([&] { return reader->t_addr != kNever; }, 2000, "AR of the allocating read");
    env.run(uint64_t(round));
    auto first = make_write(env.rng, line_base + 8 * (round % 4), 0, 3, kIncr, uint32_t(env.rng.below(16)));
    first->cache = 0x2;
    push(env, ports[1], first);
    std::vector<TxnPtr> writes{first};
    if (round % 3 != 2) {
      auto second = make_write(env.rng, line_base + 40 + 4 * (round % 5), 0, 2, kIncr, 5);
      second->cache = 0x6;
      second->delay = 3;
      push(env, ports[3], second);
      writes.push_back(second);
    }
    auto late_reader = make_read(line_base + 32, 0, 5, kIncr, uint32_t(env.rng.below(16)));
    late_reader->delay = 2;
    push(env, ports[2], late_reader);
    env.drain();

    check_resp(*reader, kSlverr, "merge_fill_slverr first reader");
    check_resp(*late_reader, kSlverr, "merge_fill_slverr second reader");
    uint64_t wanted = 0, seen = 0;
    for (auto &write : writes) {
      check_resp(*write, write_resp, "merge_fill_slverr write");
      wanted |= piece_mask(*write);
    }
    for (uint64_t mask : through) {
      seen |= mask;
      uint64_t rebuilt = 0;
      for (auto &write : writes)
        if ((piece_mask(*write) & mask) != 0) rebuilt |= piece_mask(*write);
      if (rebuilt != mask)
        Log::error("merge_fill_slverr round %d: write-through of line 0x%llx has strobes 0x%016llx, not a union of "
                   "its writes' strobes",
                   round, (unsigned long long)line, (unsigned long long)mask);
    }
    if (seen != wanted)
      Log::error("merge_fill_slverr round %d: write-throughs of line 0x%llx carry strobes 0x%016llx, writes set "
                 "0x%016llx",
                 round, (unsigned long long)line, (unsigned long long)seen, (unsigned long long)wanted);
    env.mem->on_write = nullptr;
    env.mem->regions.clear();

    push(env, 2, make_read(line_base, 1, 5, kIncr, 3));
    env.drain();
  }
}

// EXCLUSIVE ACCESS
// Sequences whose outcome follows from the reservation rules alone, each
// access completing before the next starts
TOP_TEST(excl_basic) {
  const uint64_t base = 0x3800000 + 0x100000 * env.rng.below(32);
  auto addr = [&](int n) { return base + uint64_t(n) * 0x1040; };
  std::vector<int> ports = {0, 1, 2, 3};
  for (size_t n = ports.size() - 1; n > 0; n--) std::swap(ports[n], ports[env.rng.below(n + 1)]);

  // Seventeen reservations: the oldest is dropped
  for (int id = 0; id < 16; id++) alone(env, ports[0], exclusive_read(addr(id), uint32_t(id)));
  alone(env, ports[1], exclusive_read(addr(16), 0));
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(0), 0)), false, "oldest of 17 reservations");
  for (int id = 1; id < 16; id++)
    expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(id), uint32_t(id))), true, "reservation kept");
  expect_exclusive(*alone(env, ports[1], exclusive_write(env.rng, addr(16), 0)), true, "youngest reservation");

  // A passing write clears its own reservation
  alone(env, ports[0], exclusive_read(addr(20), 1));
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(20), 1)), true, "pair");
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(20), 1)), false, "second write of one reservation");

  // A plain write from another port clears it, one with no strobe does not
  alone(env, ports[0], exclusive_read(addr(21), 2));
  alone(env, ports[1], make_write(env.rng, addr(21) + 32, 0, 2, kIncr, 2));
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(21), 2)), false, "plain write between");
  alone(env, ports[0], exclusive_read(addr(22), 3));
  alone(env, ports[1], make_write(env.rng, addr(22), 0, 3, kIncr, 3, 0));
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(22), 3)), true, "write without strobes between");

  // Two holders: the first write passes and clears the other
  alone(env, ports[0], exclusive_read(addr(23), 4));
  alone(env, ports[2], exclusive_read(addr(23), 4));
  expect_exclusive(*alone(env, ports[2], exclusive_write(env.rng, addr(23), 4)), true, "first of two holders");
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(23), 4)), false, "second of two holders");

  // A failing write clears only its own reservation
  alone(env, ports[0], exclusive_read(addr(24), 5));
  expect_exclusive(*alone(env, ports[2], exclusive_write(env.rng, addr(24), 5)), false, "write without reservation");
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(24), 5)), true, "holder after a failed write");

  // A reservation is replaced by the next exclusive read of its port and ID
  alone(env, ports[0], exclusive_read(addr(25), 6));
  alone(env, ports[0], exclusive_read(addr(26), 6));
  expect_exclusive(*alone(env, ports[0], exclusive_write(env.rng, addr(25), 6)), false, "replaced reservation");

  // Exclusives wider than a line piece are normal accesses with OKAY, and
  // their writes clear reservations
  alone(env, ports[1], exclusive_read(addr(27) + kLineBytes, 7));
  auto wide_read = make_read(addr(27) + 32, 1, 5, kIncr, 7);
  wide_read->lock = true;
  check_resp(*alone(env, ports[0], wide_read), kOkay, "exclusive read of two pieces");
  auto wide_write = make_write(env.rng, addr(27) + 32, 1, 5, kIncr, 7);
  wide_write->lock = true;
  check_resp(*alone(env, ports[0], wide_write), kOkay, "exclusive write of two pieces");
  expect_exclusive(*alone(env, ports[1], exclusive_write(env.rng, addr(27) + kLineBytes, 7)), false,
                   "reservation after a wide exclusive write");
  env.drain();
  for (int n = 0; n < 28; n++) push(env, 3, make_read(addr(n), 1, 5, kIncr, 9));
  env.drain();
}

// Exclusive pairs while plain writes from other ports race the exclusive
// write on its line. Either outcome is legal, and the reference model
// checks that a failed exclusive write changed nothing.
TOP_TEST(excl_race) {
  int passed = 0, failed = 0;
  for (int round = 0; round < 48; round++) {
    uint64_t addr = 0x3900000 + uint64_t(round % 6) * 0x2040 + 8 * uint64_t(round % 4);
    int port = round % env.num_ports;
    uint32_t id = uint32_t(round % 16);
    alone(env, port, exclusive_read(addr, id));

    int lead = int(env.rng.below(24));
    auto excl = exclusive_write(env.rng, addr, id);
    excl->delay = lead;
    push(env, port, excl);
    std::vector<TxnPtr> all{excl};
    for (int other = 1; other <= 2; other++) {
      auto plain = make_write(env.rng, addr - 8 * other + 8, 0, 3, kIncr, uint32_t(other));
      plain->delay = int(env.rng.below(24));
      push(env, (port + other) % env.num_ports, plain);
      all.push_back(plain);
    }
    wait_all(env, all, 5000, "exclusive write and racing plain writes");
    (excl->bresp == kExokay ? passed : failed)++;
    alone(env, (port + 3) % env.num_ports, make_read(addr & ~uint64_t(63), 1, 5, kIncr, 12));
  }
  env.drain();
  Log::info("excl_race: %d exclusive writes passed, %d failed", passed, failed);
}

// BACKPRESSURE
// Port 0 holds R and B low with reads and writes outstanding on lines that
// the other ports then read and write. The others must complete meanwhile.
TOP_TEST(backpressure_one_port) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; i++) lines.push_back(line_addr(i % 8, 0x1C0 + uint32_t(i / 8), 0x91));
  env.agents[0]->cfg.r_stall = 100;
  env.agents[0]->cfg.b_stall = 100;
  std::vector<TxnPtr> stalled;
  for (int i = 0; i < 24; i++) {
    auto txn = i & 1 ? make_write(env.rng, lines[i] + 16, 1, 4, kIncr, uint32_t(i % 16))
                     : make_read(lines[i], 1, 5, kIncr, uint32_t(i % 16));
    push(env, 0, txn);
    stalled.push_back(txn);
  }
  env.run(600);

  std::vector<TxnPtr> others;
  for (int i = 0; i < 180; i++) {
    uint64_t line = env.rng.pct(60) ? lines[env.rng.below(lines.size())] : 0xD400000 + env.rng.below(256) * 64;
    auto txn = env.rng.pct(50) ? make_write(env.rng, line + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(i % 16))
                               : make_read(line, 1, 5, kIncr, uint32_t(i % 16));
    txn->cache = uint8_t(env.rng.below(16));
    push(env, 1 + i % (env.num_ports - 1), txn);
    others.push_back(txn);
  }
  wait_all(env, others, 20000, "other ports while port 0 holds R and B low");
  for (auto &txn : stalled)
    if (txn->t_done != kNever) Log::error("backpressure_one_port: %s completed while its port stalls", txn->str().c_str());

  env.agents[0]->cfg.r_stall = 0;
  env.agents[0]->cfg.b_stall = 0;
  env.drain();
}

// RESET
// After a reset in mid-traffic: an APB read of STATUS started in the first
// cycle after rst_ni rises, and an AR and an AW waiting from that cycle. The
// ready must rise with STATUS.INIT_DONE and serve both normally.
TOP_TEST(reset_first_cycle) {
  for (int round = 0; round < 2; round++) {
    random_traffic(env, 300, 0xE400000, 0x10000);
    env.run(400 + env.rng.below(800));
    env.reset(4 + round * 5);

    uint64_t addr = 0xE480000 + uint64_t(round) * 0x1000;
    auto read = make_read(addr + 0x40, 1, 5, kIncr, 1);
    auto write = make_write(env.rng, addr, 1, 5, kIncr, 2);
    push(env, 0, read);
    push(env, 1, write);

    auto status = env.apb(false, kRegStatus);
    if (env.now() > env.reset_release() + 8)
      Log::error("reset_first_cycle: APB read started with rst_ni rising completed %llu cycles later",
                 (unsigned long long)(env.now() - env.reset_release()));
    if (status.slverr || (status.data & 1))
      Log::error("reset_first_cycle: STATUS read 0x%x (pslverr %d) during initialisation", status.data, status.slverr);

    // STATUS.INIT_DONE polled until set, bracketing the first handshake
    uint64_t last_clear = env.now();
    while (!(env.apb_read(kRegStatus) & 1) && env.now() < env.reset_release() + env.init_limit + 50)
      last_clear = env.now();
    uint64_t first_set = env.now();
    if (env.first_accept == kNever || env.first_accept + 4 < last_clear || env.first_accept > first_set + 4)
      Log::error("reset_first_cycle: first address handshake at %llu, INIT_DONE read clear at %llu and set at %llu",
                 (unsigned long long)env.first_accept, (unsigned long long)last_clear,
                 (unsigned long long)first_set);
    env.drain();
    push(env, 2, make_read(addr, 1, 5, kIncr, 3));
    env.drain();
  }
}

// Reset asserted again while the slices clear their tags
TOP_TEST(reset_during_init) {
  random_traffic(env, 200, 0xE500000, 0x10000);
  env.drain();
  for (int round = 0; round < 3; round++) {
    env.reset(6);
    env.run(100 + env.rng.below(800));
    push(env, 0, make_read(0xE500000 + uint64_t(round) * 0x400, 3, 5, kIncr, 1));
    env.reset(6);
    env.wait_init();
    env.drain();
  }
  random_traffic(env, 200, 0xE500000, 0x10000);
  env.drain();
}

// CONTROL
// Fold placement of the specification's examples, then plain mode set after
// initialisation and before traffic. Placement is checked through the memory
// port and ID of every memory request and through ERR_LOC of a fill error.
TOP_TEST(hash_mode) {
  env.require_invariants = true;
  struct Example {
    uint64_t addr;
    int fold, plain;
    uint32_t set;
  } examples[] = {{0x0000000040, 1, 1, 0x000}, {0x0000000200, 1, 0, 0x001}, {0x8000000000, 1, 0, 0x000},
                  {0x1234567890, 0, 2, 0x33C}};
  for (auto &example : examples)
    if (slice_of(example.addr, false) != example.fold || slice_of(example.addr, true) != example.plain)
      Log::error("testbench: slice hash of 0x%llx disagrees with the specification's example",
                 (unsigned long long)example.addr);

  if (env.apb_read(kRegCtrl) != 0) Log::error("CTRL reads 0x%x after reset, expected 0", env.apb_read(kRegCtrl));
  uint64_t error_line = 0x2234567880;
  uint32_t error_set = uint32_t(error_line >> 9) & 0x3FF;
  for (int plain = 0; plain < 2; plain++) {
    if (plain) {
      env.reset(8);
      env.wait_init();
      env.apb_write(kRegCtrl, 1);
      env.hash_plain = true;
      if (env.apb_read(kRegCtrl) != 1) Log::error("CTRL.HASH_PLAIN does not read back 1");
    }
    for (auto &example : examples) {
      push(env, 0, make_read(example.addr & ~uint64_t(63), 1, 5, kIncr, 1));
      push(env, 1, make_full_line_write(env.rng, line_of(example.addr) + 4, 2));
    }
    for (int i = 0; i < 256; i++) {
      uint64_t addr = 0x7400000 + uint64_t(i) * 0x1040;
      push(env, i % env.num_ports, make_write(env.rng, addr + 4 * (i % 16), 3, 2, kIncr, uint32_t(i % 16)));
      push(env, (i + 1) % env.num_ports, make_read(addr, 1, 5, kIncr, uint32_t(i % 16)));
    }
    env.drain();

    env.apb_write(kRegErrStatus, 1);
    env.mem->regions.push_back({error_line, error_line + kLineBytes, kSlverr, true, false});
    auto read = make_read(error_line, 1, 5, kIncr, 4);
    push(env, 2, read);
    env.drain();
    env.mem->regions.clear();
    uint32_t status = env.apb_read(kRegErrStatus);
    uint32_t loc = env.apb_read(kRegErrLoc);
    uint32_t info = env.apb_read(kRegErrInfo);
    uint64_t logged = (uint64_t(env.apb_read(kRegErrAddrLo + 4) & 0xFF) << 32) | (env.apb_read(kRegErrAddrLo) & ~31u);
    if (logged != error_line)
      Log::error("hash_mode %s: fill error at 0x%llx logged address 0x%llx", plain ? "plain" : "fold",
                 (unsigned long long)error_line, (unsigned long long)logged);
    int slice = slice_of(error_line, plain);
    if (!(status & 1) || ((status >> 8) & 15) != 6 || ((loc >> 24) & 7) != uint32_t(slice) || (loc & 0x3FF) != error_set ||
        ((info >> 16) & 3) != kSlverr)
      Log::error("hash_mode %s: fill error at 0x%llx logged ERR_STATUS 0x%x ERR_LOC 0x%x ERR_INFO 0x%x, expected "
                 "kind 6, slice %d, set 0x%x, response SLVERR",
                 plain ? "plain" : "fold", (unsigned long long)error_line, status, loc, info, slice, error_set);
    env.apb_write(kRegErrStatus, 1);
  }
}
