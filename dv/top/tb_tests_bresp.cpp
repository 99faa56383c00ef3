#include <algorithm>
#include <vector>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

// Partial write that misses and goes to memory without allocating
TxnPtr write_through(Env &env, uint64_t addr, uint32_t id) {
  auto write = make_write(env.rng, addr, 0, 2, kIncr, id);
  write->cache = 0x2;
  return write;
}

// Full-line writes that allocate, so that later writes to the lines hit
void install(Env &env, const std::vector<uint64_t> &lines, int port = 1) {
  std::vector<TxnPtr> fills;
  for (size_t n = 0; n < lines.size(); n++) {
    fills.push_back(make_full_line_write(env.rng, lines[n] / kLineBytes, uint32_t(n)));
    push(env, port, fills.back());
  }
  wait_all(env, fills, 5000, "bresp: installing lines");
  env.drain();
}

}  // namespace

// A write-through miss waits about 160 cycles for memory. Write hits on other
// IDs behind it on the same port must get their B first.
TOP_TEST(bresp_other_ids) {
  const int first_port = int(env.rng.below(4));
  for (int round = 0; round < 4; round++) {
    const uint64_t base = 0x2000000 + uint64_t(round) * 0x10000 + 0x40000 * env.rng.below(16);
    std::vector<uint64_t> hit_lines;
    for (int n = 0; n < 6; n++) hit_lines.push_back(base + 0x1000 + uint64_t(n) * kLineBytes);
    install(env, hit_lines);

    const int port = (first_port + round) % env.num_ports;
    const uint32_t slow_id = uint32_t(env.rng.below(16));
    auto slow = write_through(env, base + 0x8000 + 4 * env.rng.below(16), slow_id);
    push(env, port, slow);
    std::vector<TxnPtr> hits;
    for (int n = 0; n < 6; n++) {
      auto hit = make_write(env.rng, hit_lines[size_t(n)] + 32 * uint64_t(n & 1), 0, 5, kIncr,
                            (slow_id + 1 + uint32_t(n)) % 16);
      hits.push_back(hit);
      push(env, port, hit);
    }
    std::vector<TxnPtr> all = hits;
    all.push_back(slow);
    if (!wait_all(env, all, 5000, "bresp_other_ids")) return;
    for (const TxnPtr &hit : hits) {
      check_resp(*hit, kOkay, "bresp_other_ids");
      if (hit->t_done >= slow->t_done)
        Log::error("bresp_other_ids: %s completed at %llu, not before the slow write at %llu", hit->str().c_str(),
                   (unsigned long long)hit->t_done, (unsigned long long)slow->t_done);
    }
    check_resp(*slow, kOkay, "bresp_other_ids");
    Log::info("bresp_other_ids: port %d, slow write B at %llu, last hit B at %llu", port,
              (unsigned long long)slow->t_done, (unsigned long long)hits.back()->t_done);
    env.drain();
  }
}

// The same case on one ID: the write hit must wait for the older write's B.
TOP_TEST(bresp_same_id) {
  const int first_port = int(env.rng.below(4));
  for (int round = 0; round < 4; round++) {
    const uint64_t base = 0x3000000 + uint64_t(round) * 0x10000 + 0x40000 * env.rng.below(16);
    const std::vector<uint64_t> hit_lines = {base + 0x1000, base + 0x1040 + kLineBytes * env.rng.below(32)};
    install(env, hit_lines);

    const int port = (first_port + round) % env.num_ports;
    const uint32_t id = uint32_t(env.rng.below(16));
    auto slow = write_through(env, base + 0x8000 + 4 * env.rng.below(16), id);
    push(env, port, slow);
    auto hit = make_write(env.rng, hit_lines[0], 1, 5, kIncr, id);
    auto other = make_write(env.rng, hit_lines[1], 1, 5, kIncr, (id + 1 + uint32_t(env.rng.below(15))) % 16);
    push(env, port, hit);
    push(env, port, other);
    if (!wait_all(env, {slow, hit, other}, 5000, "bresp_same_id")) return;
    if (hit->t_done <= slow->t_done)
      Log::error("bresp_same_id: %s completed at %llu, before the older write of its ID at %llu",
                 hit->str().c_str(), (unsigned long long)hit->t_done, (unsigned long long)slow->t_done);
    if (other->t_done >= slow->t_done)
      Log::error("bresp_same_id: %s on another ID completed at %llu, not before %llu", other->str().c_str(),
                 (unsigned long long)other->t_done, (unsigned long long)slow->t_done);
    env.drain();
  }
}

namespace {

// WRITE ACKNOWLEDGEMENT FLOOD
void ack_flood(Env &env, bool hold_r, const char *name) {
  const std::vector<int> ports = shuffled_ports(env);
  std::vector<int> slices = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(slices.begin(), slices.end(), env.rng.gen);
  const uint32_t first_tag = 0x2000 + 0x400 * uint32_t(env.rng.below(0x40));
  for (int round = 0; round < 4; round++) {
    const int port = ports[size_t(round % env.num_ports)];
    const int slice = slices[size_t(round)];
    const uint32_t tag = first_tag + 0x400 * uint32_t(round);
    const uint32_t set = uint32_t(env.rng.below(1024 - 0x70));
    const int install_port = int(env.rng.below(uint64_t(env.num_ports)));
    std::vector<uint64_t> written, resident;
    for (uint32_t n = 0; n < 16; n++) written.push_back(line_addr(slice, set + n, tag));
    for (uint32_t n = 0; n < 48; n++) resident.push_back(line_addr(slice, set + 0x10 + n, tag + 0x80));
    install(env, written, install_port);
    for (size_t first = 0; first < resident.size(); first += 16)
      install(env, std::vector<uint64_t>(resident.begin() + long(first), resident.begin() + long(first) + 16),
              install_port);

    // WRITES WITH B HELD, AND READS WITH R HELD
    env.agents[size_t(port)]->cfg.b_stall = 100;
    std::vector<TxnPtr> writes, own_reads;
    if (hold_r) {
      env.agents[size_t(port)]->cfg.r_stall = 100;
      for (size_t n = 0; n < resident.size(); n++) {
        own_reads.push_back(make_read(resident[n], 1, 5, kIncr, uint32_t(env.rng.below(16))));
        push(env, port, own_reads.back());
      }
    }
    const uint32_t id_shift = uint32_t(env.rng.below(16));
    for (int i = 0; i < 200; i++) {
      uint64_t line = written[size_t(i % 16)];
      const uint32_t id = (uint32_t(i) + id_shift) % 16;
      TxnPtr write;
      if (i % 10 == 9) {
        write = write_through(env, line_addr(slice, set + 0x50 + uint32_t(i % 16), tag + 0x100 + uint32_t(i)), id);
      } else if (i % 3 == 0) {
        write = make_write(env.rng, line + 4 * env.rng.below(16), 15, 2, kFixed, id);
      } else {
        write = make_write(env.rng, line + 4 * env.rng.below(16), 0, 2, kIncr, id);
      }
      push(env, port, write);
      writes.push_back(write);
    }
    env.run(200 + env.rng.below(200));

    // READS OF THE SAME SLICE FROM THE OTHER PORTS
    std::vector<TxnPtr> reads;
    for (int other = 0; other < env.num_ports; other++) {
      if (other == port) continue;
      for (int n = 0; n < 60; n++) {
        uint64_t addr;
        int kind = int(env.rng.below(4));
        if (kind < 2) addr = resident[env.rng.below(resident.size())];
        else if (kind == 2) addr = written[env.rng.below(written.size())];
        else addr = line_addr(slice, set + 0x60 + uint32_t(env.rng.below(16)), tag + 0x200 + uint32_t(env.rng.below(64)));
        auto read = make_read(addr, 1, 5, kIncr, uint32_t(env.rng.below(16)));
        read->cache = kind == 3 ? 0x2 : 0xF;
        push(env, other, read);
        reads.push_back(read);
      }
    }
    bool reads_done = wait_all(env, reads, 20000, "reads of other ports while one port holds B");
    size_t held = env.agents[size_t(port)]->outstanding();
    Log::info("%s: port %d holds B, %zu of its bursts outstanding, other ports' reads %s at %llu", name, port, held,
              reads_done ? "done" : "NOT done", (unsigned long long)env.now());
    if (!reads_done) {
      int pending = 0;
      for (auto &read : reads) pending += read->t_done == kNever;
      Log::error("%s: %d of %zu reads of slice %d by other ports still pending while port %d holds B", name, pending,
                 reads.size(), slice, port);
    }
    for (auto &write : writes)
      if (write->t_done != kNever) Log::error("%s: %s completed with B held", name, write->str().c_str());

    // RELEASE
    env.agents[size_t(port)]->cfg.b_stall = 0;
    env.agents[size_t(port)]->cfg.r_stall = 0;
    own_reads.insert(own_reads.end(), writes.begin(), writes.end());
    if (!wait_all(env, own_reads, 20000, "requests of the port after B and R are released")) return;
    for (auto &write : writes) check_resp(*write, kOkay, name);
    env.drain();
    for (size_t n = 0; n < written.size(); n++) push(env, port, make_read(written[n], 1, 5, kIncr, uint32_t(n)));
    env.drain();
  }
}

}  // namespace

// Each port in turn holds B low while it writes small pieces to lines of one
// slice, single beats and FIXED bursts of 16 narrow beats that give a piece
// per beat, as many as the port takes. The other three ports read
// the same slice meanwhile: hits, misses and the lines being written. Their
// reads must complete while B is still held, and once B is released every
// write gets its B and the lines read back as written.
TOP_TEST(write_ack_flood) { ack_flood(env, false, "write_ack_flood"); }

// The same with R held too on the writing port, which first reads 48 lines
// of the slice, so that its read data and write acknowledgements both wait
TOP_TEST(write_ack_flood_r_held) { ack_flood(env, true, "write_ack_flood_r_held"); }
