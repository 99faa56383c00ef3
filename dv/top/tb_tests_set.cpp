#include <algorithm>
#include <set>
#include <vector>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

constexpr uint32_t kRegMaintCtrl = 0x050;
constexpr uint32_t kRegMaintStatus = 0x054;
constexpr uint32_t kRegMaintFirstLo = 0x058;
constexpr uint32_t kRegMaintFirstHi = 0x05C;
constexpr uint32_t kRegMaintLastLo = 0x060;
constexpr uint32_t kRegMaintLastHi = 0x064;
constexpr uint32_t kMaintBusy = 1u << 0;
constexpr uint32_t kMaintDone = 1u << 1;
constexpr uint32_t kMaintWbErr = 1u << 2;
constexpr uint32_t kPfDistanceOnly = 112u << 8;   // prefetcher off, reset distance kept
constexpr uint32_t kRegScrubCtrl = 0x038;
constexpr uint32_t kRegScrubInterval = 0x03C;

// Lines of one set of one slice whose addresses differ only in the tag bits.
// A tag is kept when the fold hash of its bits gives the slice of the first
// line, so bits 18:0 are the same for every line.
std::vector<uint64_t> set_lines(Env &env, int slice, uint32_t set, size_t count) {
  const uint64_t low = line_addr(slice, set, 1) & ((1ULL << 19) - 1);
  std::set<uint64_t> seen;
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint64_t addr = (env.rng.below(1ULL << 21) << 19) | low;
    if (slice_of(addr, false) != slice || !seen.insert(addr).second) continue;
    lines.push_back(addr);
  }
  return lines;
}

// Lines of the same slice in other sets, for requests that may pass the held ones
std::vector<uint64_t> other_set_lines(Env &env, int slice, uint32_t set, size_t count) {
  std::set<uint64_t> seen;
  std::vector<uint64_t> lines;
  while (lines.size() < count) {
    uint32_t other = (set + 1 + uint32_t(env.rng.below(1023))) % 1024;
    uint64_t line = line_addr(slice, other, 0x100 + uint32_t(env.rng.below(0x1000)));
    if (seen.insert(line).second) lines.push_back(line);
  }
  return lines;
}

// A read, full-line write or partial write of one line, with random hints
TxnPtr line_access(Env &env, uint64_t line_base, uint32_t id) {
  int kind = int(env.rng.below(4));
  TxnPtr txn;
  if (kind == 0) {
    txn = make_full_line_write(env.rng, line_of(line_base), id);
  } else if (kind == 1) {
    int size = int(env.rng.below(6));
    int beats_in_line = kLineBytes >> size;
    int first = int(env.rng.below(uint64_t(beats_in_line)));
    int len = int(env.rng.below(uint64_t(std::min(beats_in_line - first, 4))));
    txn = make_write(env.rng, line_base + (uint64_t(first) << size), len, size, kIncr, id, env.rng.pct(70) ? 100 : 50);
  } else {
    txn = env.rng.pct(70) ? make_read(line_base, 1, 5, kIncr, id) : make_read(line_base + 8 * env.rng.below(8), 0, 3, kIncr, id);
  }
  txn->cache = env.rng.pct(75) ? 0xF : 0x2;
  return txn;
}

TxnPtr exclusive(Env &env, bool write, uint64_t addr, uint32_t id) {
  auto txn = write ? make_write(env.rng, addr, 0, 3, kIncr, id) : make_read(addr, 0, 3, kIncr, id);
  txn->lock = true;
  return txn;
}

}  // namespace

// FOUR PORTS ON ONE SET
// Every port streams reads and writes to its own lines of one set of one
// slice, all at once, with a quarter of its requests to other sets of that
// slice. The set holds 16 ways for 48 lines, so the stream also evicts. In
// the last two rounds the scrubber visits at a short interval, so that its
// overdue visits take the place of queued requests.
TOP_TEST(set_streams) {
  env.require_invariants = true;
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 48);
  auto others = other_set_lines(env, slice, set, 32);

  for (int round = 0; round < 4; round++) {
    if (round == 2) {
      env.apb_write(kRegScrubInterval, uint32_t(1 + env.rng.below(8)));
      env.apb_write(kRegScrubCtrl, 1);
    }
    for (int n = 0; n < 64; n++) {
      for (int port = 0; port < env.num_ports; port++) {
        uint64_t line = env.rng.pct(25)   ? others[env.rng.below(others.size())]
                        : env.rng.pct(80) ? lines[size_t(port) * 12 + env.rng.below(12)]
                                          : lines[env.rng.below(lines.size())];
        push(env, port, line_access(env, line, uint32_t(n & 15)));
      }
    }
    if (!env.drain()) return;
  }

  // Each line read back by a port that did not own it
  env.apb_write(kRegScrubCtrl, 0);
  for (size_t n = 0; n < lines.size(); n++)
    push(env, int((n / 12 + 1) % size_t(env.num_ports)), make_read(lines[n], 1, 5, kIncr, uint32_t(n & 15)));
}

// Reset while every port has requests to one set waiting in the slice, some
// of them exclusive writes, then the same traffic again from the first cycle
// the ports are open
TOP_TEST(set_reset_full_queue) {
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 24);
  auto others = other_set_lines(env, slice, set, 8);
  auto load = [&](int count) {
    for (int n = 0; n < count; n++)
      for (int port = 0; port < env.num_ports; port++) {
        uint64_t line = env.rng.pct(20) ? others[env.rng.below(others.size())] : lines[env.rng.below(lines.size())];
        auto txn = line_access(env, line, uint32_t(n & 15));
        if (txn->write) txn->w_delay = env.rng.pct(40) ? int(env.rng.below(20)) : 0;
        push(env, port, txn);
        if (n % 16 == port) {
          auto read = exclusive(env, false, lines[env.rng.below(lines.size())] + 8, uint32_t(n & 15));
          auto write = exclusive(env, true, read->addr, read->id);
          write->after = read->seq = env.next_seq();
          push(env, port, read);
          push(env, port, write);
        }
      }
  };
  for (int round = 0; round < 3; round++) {
    load(60);
    env.run(150 + env.rng.below(600));
    env.reset(3 + int(env.rng.below(10)));
    if (!env.wait_init()) return;
  }
  load(60);
  if (!env.drain()) return;
  for (size_t n = 0; n < lines.size(); n++) push(env, int(n % size_t(env.num_ports)), make_read(lines[n], 1, 5, kIncr, 1));
}

// Two to four ports each send one request to one set of an idle slice in the
// same cycle. Every request must complete, also the ones that wait in the
// slice's input queue with nothing behind them.
TOP_TEST(set_pair_idle) {
  int rounds = 0;
  for (int round = 0; round < 48; round++) {
    const int slice = int(env.rng.below(8));
    const uint32_t set = uint32_t(env.rng.below(1024));
    const int count = 2 + int(env.rng.below(uint64_t(env.num_ports - 1)));
    auto lines = set_lines(env, slice, set, size_t(count));
    if (env.rng.pct(50))
      for (auto line : lines) push(env, 0, make_full_line_write(env.rng, line_of(line), 1));
    if (!env.drain()) return;
    env.run(40);

    std::vector<int> ports;
    for (int port = 0; port < env.num_ports; port++) ports.push_back(port);
    for (size_t n = ports.size() - 1; n > 0; n--) std::swap(ports[n], ports[env.rng.below(n + 1)]);
    std::vector<TxnPtr> txns;
    for (int n = 0; n < count; n++) {
      auto txn = env.rng.pct(70) ? make_read(lines[size_t(n)], 1, 5, kIncr, uint32_t(n))
                                 : make_write(env.rng, lines[size_t(n)] + 8, 0, 3, kIncr, uint32_t(n));
      push(env, ports[size_t(n)], txn);
      txns.push_back(txn);
    }
    if (!wait_all(env, txns, 2000, "requests of one set sent together to an idle slice")) return;
    rounds++;
  }
  Log::info("set_pair_idle: %d rounds", rounds);
}

// SAME LINE FROM TWO PORTS
// Two ports interleave writes and reads of a few lines of one set while the
// other two ports keep that set busy, so that their requests wait behind the
// interlock and are passed. The reference model checks every value.
TOP_TEST(set_line_two_ports) {
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 20);
  const std::vector<uint64_t> shared(lines.begin(), lines.begin() + 3);
  const int first = int(env.rng.below(uint64_t(env.num_ports)));
  const int second = (first + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;

  for (int round = 0; round < 6; round++) {
    for (int n = 0; n < 80; n++) {
      for (int port : {first, second}) {
        uint64_t line = shared[env.rng.below(shared.size())];
        uint32_t id = uint32_t(env.rng.pct(50) ? 0 : env.rng.below(16));
        TxnPtr txn;
        if (env.rng.pct(50)) {
          int size = int(env.rng.below(4));
          uint64_t offset = (env.rng.below(kLineBytes) >> size) << size;
          txn = make_write(env.rng, line + offset, 0, size, kIncr, id);
        } else {
          txn = make_read(line, 1, 5, kIncr, id);
        }
        txn->cache = round & 1 ? 0x2 : 0xF;
        txn->delay = env.rng.pct(20) ? int(env.rng.below(6)) : 0;
        push(env, port, txn);
      }
      for (int port = 0; port < env.num_ports; port++) {
        if (port == first || port == second || !env.rng.pct(70)) continue;
        push(env, port, line_access(env, lines[3 + env.rng.below(lines.size() - 3)], uint32_t(n & 15)));
      }
    }
    if (!env.drain()) return;
    for (auto line : shared) push(env, (first + 2) % env.num_ports, make_read(line, 1, 5, kIncr, 5));
    if (!env.drain()) return;
  }
}

// EXCLUSIVES ON ONE SET
// Every port and ID pair (16, the monitor's size) runs exclusive pairs on a
// line of its own in one set while plain traffic keeps the set busy. With no
// other write to its line every exclusive write must pass. The second pass
// moves half the pairs to other sets of the slice, so that exclusive writes
// of free sets pass held ones and use their verdict numbers out of order.
// In the third, plain writes of other ports race the exclusive writes on
// their lines, where either outcome is legal and the agents and the model
// check the one seen. In the last, half the reservations are cleared before
// the exclusive writes start, and each write must get the outcome of its own
// reservation.
TOP_TEST(set_exclusive_pairs) {
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 28);
  auto spread_lines = other_set_lines(env, slice, set, 16);
  const uint32_t first_id = uint32_t(env.rng.below(16));
  auto pair_id = [&](int k) { return (first_id + uint32_t(k)) % 16; };
  bool spread = false;
  auto pair_line = [&](int port, int k) {
    size_t n = size_t(port * 4 + k);
    return (spread && (k & 1) ? spread_lines[n] : lines[n]) + 8 * uint64_t((port + k) % 8);
  };

  for (int pass = 0; pass < 3; pass++) {
    const bool racing = pass == 2;
    spread = pass > 0;
    int passed = 0, failed = 0;
    for (int round = 0; round < 6; round++) {
      std::vector<TxnPtr> writes;
      for (int port = 0; port < env.num_ports; port++) {
        for (int k = 0; k < 4; k++) {
          auto read = exclusive(env, false, pair_line(port, k), pair_id(k));
          auto write = exclusive(env, true, pair_line(port, k), pair_id(k));
          write->after = read->seq = env.next_seq();
          write->delay = int(env.rng.below(8));
          push(env, port, read);
          push(env, port, write);
          writes.push_back(write);
          if (racing && env.rng.pct(60)) {
            auto plain = make_write(env.rng, pair_line(port, k), 0, 3, kIncr, 15);
            plain->delay = int(env.rng.below(30));
            push(env, (port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports, plain);
          }
        }
      }
      for (int n = 0; n < 24; n++)
        push(env, int(env.rng.below(uint64_t(env.num_ports))),
             line_access(env, lines[16 + env.rng.below(lines.size() - 16)], 14));
      if (!env.drain()) return;
      for (auto &write : writes) {
        (write->bresp == kExokay ? passed : failed)++;
        if (!racing && write->bresp != kExokay)
          Log::error("set_exclusive_pairs: %s got B %s with no other write to its line", write->str().c_str(),
                     resp_name(write->bresp));
      }
    }
    Log::info("set_exclusive_pairs pass %d: %d exclusive writes passed, %d failed", pass, passed, failed);
  }

  // Half the reservations cleared by a plain write that completes before
  // the exclusive writes start, so that passing and failing writes of free
  // and held sets use their verdicts in one batch
  for (int round = 0; round < 6; round++) {
    for (int port = 0; port < env.num_ports; port++)
      for (int k = 0; k < 4; k++) push(env, port, exclusive(env, false, pair_line(port, k), pair_id(k)));
    if (!env.drain()) return;
    std::vector<bool> cleared;
    for (int port = 0; port < env.num_ports; port++) {
      for (int k = 0; k < 4; k++) {
        cleared.push_back(env.rng.pct(50));
        if (cleared.back()) push(env, (port + 1) % env.num_ports, make_write(env.rng, pair_line(port, k), 0, 3, kIncr, 13));
      }
    }
    if (!env.drain()) return;
    std::vector<TxnPtr> writes;
    for (int port = 0; port < env.num_ports; port++) {
      for (int k = 0; k < 4; k++) {
        auto write = exclusive(env, true, pair_line(port, k), pair_id(k));
        write->delay = int(env.rng.below(4));
        push(env, port, write);
        writes.push_back(write);
      }
    }
    for (int n = 0; n < 24; n++)
      push(env, int(env.rng.below(uint64_t(env.num_ports))),
           line_access(env, lines[16 + env.rng.below(lines.size() - 16)], 14));
    if (!env.drain()) return;
    for (size_t n = 0; n < writes.size(); n++) {
      int expected = cleared[n] ? kOkay : kExokay;
      if (writes[n]->bresp != expected)
        Log::error("set_exclusive_pairs: %s got B %s, expected %s (reservation %s)", writes[n]->str().c_str(),
                   resp_name(writes[n]->bresp), resp_name(expected), cleared[n] ? "cleared" : "kept");
    }
  }
  for (int port = 0; port < env.num_ports; port++)
    for (int k = 0; k < 4; k++) push(env, (port + 2) % env.num_ports, make_read(pair_line(port, k) & ~63ULL, 1, 5, kIncr, 3));
}

// FULL INPUT QUEUE
// Every port sends writes to one set, so the slice takes one every five
// cycles and its input queue fills, with a third of the writes to other sets
// of the slice. W beats come late and with gaps, and writes of several
// lines gather their data piece by piece.
TOP_TEST(set_queue_full_late_data) {
  env.require_invariants = true;
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 24);
  auto others = other_set_lines(env, slice, set, 24);

  for (int round = 0; round < 3; round++) {
    for (int n = 0; n < 60; n++) {
      for (int port = 0; port < env.num_ports; port++) {
        uint64_t line = env.rng.pct(33) ? others[env.rng.below(others.size())] : lines[env.rng.below(lines.size())];
        TxnPtr txn;
        int kind = int(env.rng.below(10));
        if (kind < 4) {
          txn = make_full_line_write(env.rng, line_of(line), uint32_t(n & 15));
        } else if (kind < 7) {
          txn = make_write(env.rng, line + 4 * env.rng.below(8), int(env.rng.below(4)), 2, kIncr, uint32_t(n & 15), 80);
        } else if (kind < 8) {
          // Two lines of one burst, the second in the next slice
          uint64_t start = (line & 0xFFF) == 0xFC0 ? line - kLineBytes : line;
          txn = make_write(env.rng, start, 3, 5, kIncr, uint32_t(n & 15));
        } else {
          txn = make_read(line, 1, 5, kIncr, uint32_t(n & 15));
        }
        txn->cache = env.rng.pct(80) ? 0xF : 0x2;
        if (txn->write) {
          txn->aw_delay = env.rng.pct(30) ? int(env.rng.below(6)) : 0;
          txn->w_delay = env.rng.pct(60) ? int(env.rng.below(40)) : 0;
          txn->w_gap = env.rng.pct(50) ? 60 : 0;
        }
        push(env, port, txn);
      }
    }
    if (!env.drain()) return;
  }
  for (size_t n = 0; n < lines.size(); n++) push(env, int(n % size_t(env.num_ports)), make_read(lines[n], 1, 5, kIncr, 2));
}

// BACKPRESSURE
// The traffic of set_queue_full_late_data with R and B stalled on every port,
// then one port holds R and B low with requests of the set outstanding while
// the other ports go on with the set and must complete.
TOP_TEST(set_backpressure) {
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 24);
  auto others = other_set_lines(env, slice, set, 16);
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 60;

  for (int n = 0; n < 120; n++) {
    for (int port = 0; port < env.num_ports; port++) {
      uint64_t line = env.rng.pct(25) ? others[env.rng.below(others.size())] : lines[env.rng.below(lines.size())];
      auto txn = line_access(env, line, uint32_t(n & 15));
      if (txn->write) txn->w_delay = env.rng.pct(40) ? int(env.rng.below(30)) : 0;
      push(env, port, txn);
    }
  }
  if (!env.drain()) return;

  const int stalled = int(env.rng.below(uint64_t(env.num_ports)));
  for (auto *agent : env.agents) agent->cfg.r_stall = agent->cfg.b_stall = 0;
  env.agents[size_t(stalled)]->cfg.r_stall = 100;
  env.agents[size_t(stalled)]->cfg.b_stall = 100;
  std::vector<TxnPtr> held;
  for (int n = 0; n < 40; n++) {
    auto txn = line_access(env, lines[env.rng.below(lines.size())], uint32_t(n & 15));
    push(env, stalled, txn);
    held.push_back(txn);
  }
  env.run(500);
  std::vector<TxnPtr> others_done;
  for (int n = 0; n < 150; n++) {
    int port = (stalled + 1 + n % (env.num_ports - 1)) % env.num_ports;
    auto txn = line_access(env, env.rng.pct(80) ? lines[env.rng.below(lines.size())] : others[env.rng.below(others.size())],
                           uint32_t(n & 15));
    push(env, port, txn);
    others_done.push_back(txn);
  }
  wait_all(env, others_done, 20000, "other ports on the set while one port holds R and B low");
  for (auto &txn : held)
    if (txn->t_done != kNever) Log::error("set_backpressure: %s completed while its port stalls", txn->str().c_str());
  env.agents[size_t(stalled)]->cfg.r_stall = 0;
  env.agents[size_t(stalled)]->cfg.b_stall = 0;
}

// RANGE LINE HOLD
// Memory holds AR on the port of one slice while a read miss of line L is
// pending there. A clean by range over L waits for that miss, and a read of L
// waits at the slice input meanwhile. Read hits of the other ports to other
// sets of the slice, fewer than the input queue holds, must go on.
TOP_TEST(range_hold_hits) {
  env.apb_write(kRegPfCtrl, kPfDistanceOnly);
  for (int round = 0; round < 3; round++) {
    const int slice = int(env.rng.below(8));
    const uint32_t set = uint32_t(env.rng.below(1024));
    const uint64_t held_line = line_addr(slice, set, 0x2000 + uint32_t(env.rng.below(0x1000)));
    auto resident = other_set_lines(env, slice, set, 6);
    for (auto line : resident) push(env, 2, make_full_line_write(env.rng, line_of(line), 1));
    if (!env.drain()) return;

    env.mem->cfg.ar_hold = 1u << (slice / 2);
    auto miss = make_read(held_line, 1, 5, kIncr, 4);
    push(env, 0, miss);
    env.run(100);
    env.apb_write(kRegMaintFirstLo, uint32_t(held_line) & ~63u);
    env.apb_write(kRegMaintFirstHi, uint32_t(held_line >> 32) & 0xFF);
    env.apb_write(kRegMaintLastLo, uint32_t(held_line) & ~63u);
    env.apb_write(kRegMaintLastHi, uint32_t(held_line >> 32) & 0xFF);
    if (env.apb(true, kRegMaintCtrl, (1u << 31) | 1u).slverr) Log::error("range_hold_hits: clean by range refused");
    env.run(100);
    auto behind = make_read(held_line, 0, 5, kIncr, 5);
    push(env, 1, behind);
    env.run(40);

    std::vector<TxnPtr> hits;
    for (size_t n = 0; n < resident.size(); n++) {
      auto read = make_read(resident[n], 1, 5, kIncr, uint32_t(n));
      push(env, 2 + int(n & 1), read);
      hits.push_back(read);
    }
    bool went_on = wait_all(env, hits, 1500, "read hits of other sets while a range line holds a line of the slice");
    if (miss->t_done != kNever || behind->t_done != kNever)
      Log::error("range_hold_hits: a read of the held line completed while memory held AR");
    if (!(env.apb_read(kRegMaintStatus) & kMaintBusy))
      Log::error("range_hold_hits: the clean by range ended while the miss of its line was pending");
    Log::info("range_hold_hits round %d: slice %d, hits %s", round, slice, went_on ? "went on" : "stopped");

    env.mem->cfg.ar_hold = 0;
    if (!env.drain()) return;
    uint64_t until = env.now() + 20000;
    while (env.now() < until && (env.apb_read(kRegMaintStatus) & kMaintBusy)) env.run(20);
    uint32_t status = env.apb_read(kRegMaintStatus);
    if ((status & kMaintBusy) || !(status & kMaintDone))
      Log::error("range_hold_hits: clean by range not done after the miss returned (MAINT_STATUS 0x%x)", status);
    env.apb_write(kRegMaintStatus, kMaintDone | kMaintWbErr);
  }
}

// WRITE DATA OF ONE PORT
// One port alone sends full-line writes and two-line bursts to one set of one
// slice as fast as it can, first all to the set and then alternating with
// other sets of the slice. Its data runs ahead of requests that wait for the
// set, so the slice holds as many of its write lines as it ever can.
TOP_TEST(set_one_port_writes) {
  env.require_invariants = true;
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  const int port = int(env.rng.below(uint64_t(env.num_ports)));
  auto lines = set_lines(env, slice, set, 32);
  auto others = other_set_lines(env, slice, set, 32);

  for (int phase = 0; phase < 2; phase++) {
    for (int n = 0; n < 160; n++) {
      uint64_t line = phase && (n & 1) ? others[env.rng.below(others.size())] : lines[env.rng.below(lines.size())];
      TxnPtr txn;
      if (env.rng.pct(80)) {
        txn = make_full_line_write(env.rng, line_of(line), uint32_t(n & 15));
      } else {
        uint64_t start = (line & 0xFFF) == 0xFC0 ? line - kLineBytes : line;
        txn = make_write(env.rng, start, 3, 5, kIncr, uint32_t(n & 15));
      }
      txn->cache = env.rng.pct(80) ? 0xF : 0x2;
      push(env, port, txn);
    }
    if (!env.drain()) return;
  }
  for (size_t n = 0; n < lines.size(); n++)
    push(env, (port + 1) % env.num_ports, make_read(lines[n], 1, 5, kIncr, uint32_t(n & 15)));
}

// SLOW MEMORY WRITES
// Every port writes and reads lines of one set while memory holds AW and W
// back and answers late, so that victims wait in the write-back buffer and
// for their B, and writes to those lines replay with their data held.
TOP_TEST(set_writes_slow_memory) {
  env.require_invariants = true;
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 40);
  auto others = other_set_lines(env, slice, set, 16);
  env.mem->cfg.aw_stall = env.mem->cfg.w_stall = 60;
  env.mem->cfg.latency_jitter = 200;
  env.mem->cfg.b_gap = 40;

  for (int round = 0; round < 3; round++) {
    for (int n = 0; n < 70; n++) {
      for (int port = 0; port < env.num_ports; port++) {
        uint64_t line = env.rng.pct(20) ? others[env.rng.below(others.size())] : lines[env.rng.below(lines.size())];
        auto txn = line_access(env, line, uint32_t(n & 15));
        if (txn->write) txn->w_delay = env.rng.pct(30) ? int(env.rng.below(20)) : 0;
        push(env, port, txn);
      }
    }
    if (!env.drain()) return;
  }
  env.mem->cfg.aw_stall = env.mem->cfg.w_stall = 0;
  env.mem->cfg.latency_jitter = 0;
  env.mem->cfg.b_gap = 0;
  for (size_t n = 0; n < lines.size(); n++) push(env, int(n % size_t(env.num_ports)), make_read(lines[n], 1, 5, kIncr, 6));
}

// REPLAY FLOOD
// Memory holds AR on the port of one slice while every port sends read
// misses and partial writes to 24 lines of one set, so that writes merge into
// pending fills, later reads replay behind them and the replay and input
// queues fill. Hits to other sets of the slice are mixed in. Memory then
// lets the reads go and everything must complete with the right data.
TOP_TEST(set_replay_flood) {
  env.require_invariants = true;
  env.apb_write(kRegPfCtrl, kPfDistanceOnly);
  const int slice = int(env.rng.below(8));
  const uint32_t set = uint32_t(env.rng.below(1024));
  auto lines = set_lines(env, slice, set, 24);
  auto resident = other_set_lines(env, slice, set, 16);
  for (auto line : resident) push(env, 0, make_full_line_write(env.rng, line_of(line), 1));
  if (!env.drain()) return;

  for (int round = 0; round < 3; round++) {
    env.mem->cfg.ar_hold = 1u << (slice / 2);
    for (int n = 0; n < 40; n++) {
      for (int port = 0; port < env.num_ports; port++) {
        uint64_t line = lines[env.rng.below(lines.size())];
        TxnPtr txn;
        int kind = int(env.rng.below(10));
        if (kind < 4) {
          txn = make_read(line, 1, 5, kIncr, uint32_t(n & 15));
        } else if (kind < 8) {
          txn = make_write(env.rng, line + 4 * env.rng.below(16), 0, 2, kIncr, uint32_t(n & 15));
        } else {
          txn = make_read(resident[env.rng.below(resident.size())], 1, 5, kIncr, uint32_t(n & 15));
        }
        txn->cache = 0xF;
        push(env, port, txn);
      }
    }
    env.run(1500 + env.rng.below(1000));
    env.mem->cfg.ar_hold = 0;
    if (!env.drain()) return;
  }
  for (size_t n = 0; n < lines.size(); n++) push(env, int(n % size_t(env.num_ports)), make_read(lines[n], 1, 5, kIncr, 7));
}
