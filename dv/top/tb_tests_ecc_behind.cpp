#include "tb_env.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

enum class Behind { kWholeBadHalf, kPartBadHalf, kPartOtherHalf };
const char *const kBehindNames[] = {"whole bad half", "part of the bad half", "part of the other half"};

}  // namespace

// UNCORRECTABLE READ WITH A WRITE BEHIND IT
// A line half holds two flipped bits. A read of the line is followed a few
// cycles later, from another port, by a write to the same line. The write is
// never lost, and each response is the one of the two pieces in either
// arrival order. Clean lines are fetched again, so both pieces get OKAY. On a
// dirty line the bad half reads SLVERR unless the write replaced it first, a
// partial write to the bad half gets SLVERR and leaves it bad, and a write to
// the other half lands.
TOP_TEST(ecc_read_write_behind) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 12; round++) {
    bool dirty = round & 1;
    Behind behind = Behind((round >> 1) % 3);
    int gap = round / 6;   // cycles from the AR handshake of the read to the offer of the write
    int bad = (round >> 2) & 1;
    const int reader = int(env.rng.below(env.num_ports));
    const int writer = (reader + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;
    const int first_bit = int(env.rng.below(256));
    uint64_t base = line_addr((first_slice + round) % 8, 0x3E0 + uint32_t(round), 0x55 + uint32_t(env.rng.below(64)));
    uint64_t line = line_of(base);

    // RESIDENT LINE
    if (dirty) {
      auto fill = make_full_line_write(env.rng, line, 1);
      fill->cache = 0xF;
      push(env, reader, fill);
    } else {
      auto fill = make_read(base, 1, 5, kIncr, 1);
      fill->cache = 0xF;
      push(env, reader, fill);
    }
    env.drain();
    if (!flip_data_bits(env, base, bad, {first_bit, (first_bit + 1 + int(env.rng.below(255))) % 256})) continue;
    if (dirty) env.ecc_lines.insert(line);
    uint32_t clean_before = err_count(env, 1), dirty_before = err_count(env, 2);

    // READ, THEN THE WRITE
    auto read = make_read(base, 1, 5, kIncr, uint32_t(env.rng.below(16)));
    read->cache = 0x2;
    push(env, reader, read);
    env.run_until([&] { return read->t_addr != kNever; }, 2000, "AR of the read");
    env.run(uint64_t(gap));
    uint64_t half_base = base + 32 * uint64_t(behind == Behind::kPartOtherHalf ? 1 - bad : bad);
    auto write = behind == Behind::kWholeBadHalf
                     ? make_write(env.rng, half_base, 0, 5, kIncr, 3, 100)
                     : make_write(env.rng, half_base + 4 * env.rng.below(8), 0, 2, kIncr, 3, 100);
    write->cache = 0xF;
    push(env, writer, write);
    env.drain();

    // RESPONSES
    char what[96];
    std::snprintf(what, sizeof what, "ecc_read_write_behind round %d (%s line, write to %s)", round,
                  dirty ? "dirty" : "clean", kBehindNames[int(behind)]);
    if (!dirty) {
      check_resp(*read, kOkay, what);
      check_resp(*write, kOkay, what);
    } else {
      if (read->rresp.size() == 2) {
        bool bad_ok = read->rresp[bad] == kSlverr || (behind == Behind::kWholeBadHalf && read->rresp[bad] == kOkay);
        if (!bad_ok || read->rresp[1 - bad] != kOkay)
          Log::error("%s: read beats %s, %s with half %d bad", what, resp_name(read->rresp[0]),
                     resp_name(read->rresp[1]), bad);
      }
      check_resp(*write, behind == Behind::kPartBadHalf ? kSlverr : kOkay, what);
    }

    // LOG
    env.run(40);
    uint32_t clean_errors = err_count(env, 1) - clean_before;
    uint32_t dirty_errors = err_count(env, 2) - dirty_before;
    // A whole-half write that arrives first replaces the half unread
    bool replaced_first = behind == Behind::kWholeBadHalf && read->rresp.size() == 2 && read->rresp[bad] == kOkay;
    uint32_t least = replaced_first ? 0 : 1;
    if (dirty ? (dirty_errors < least || clean_errors) : (clean_errors < 1 || dirty_errors))
      Log::error("%s: ERR_COUNT[1] rose by %u and ERR_COUNT[2] by %u", what, clean_errors, dirty_errors);

    // LINE AFTERWARDS
    // A clean line was fetched again and a replaced half holds good data, so
    // their flipped bits are gone from the arrays.
    bool still_bad = dirty && behind != Behind::kWholeBadHalf;
    if (!still_bad) {
      env.flips.erase({line, bad});
      env.ecc_lines.erase(line);
    }
    auto after = make_read(base, 1, 5, kIncr, 4);
    after->cache = 0x2;
    push(env, 2, after);
    env.drain();
    if (after->rresp.size() == 2 &&
        (after->rresp[bad] != (still_bad ? kSlverr : kOkay) || after->rresp[1 - bad] != kOkay))
      Log::error("%s: read afterwards got %s, %s", what, resp_name(after->rresp[0]), resp_name(after->rresp[1]));
  }
}

// WRITE OVER AN UNCORRECTABLE DIRTY HALF
// A write covering the whole bad half of a dirty line, alone or as part of
// a full-line write, replaces the half with OKAY. The half is never read,
// so nothing is logged. A read afterwards gets the written data with OKAY.
TOP_TEST(ecc_dirty_whole_half_write) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 4; round++) {
    int bad = round & 1;
    bool full_line = round & 2;
    const int first_bit = int(env.rng.below(256));
    uint64_t base = line_addr((first_slice + 2 * round + 1) % 8, 0x3F0 + uint32_t(round), 0x66 + uint32_t(env.rng.below(64)));
    auto fill = make_full_line_write(env.rng, line_of(base), 1);
    fill->cache = 0xF;
    push(env, int(env.rng.below(env.num_ports)), fill);
    env.drain();
    if (!flip_data_bits(env, base, bad, {first_bit, (first_bit + 1 + int(env.rng.below(255))) % 256})) continue;
    env.ecc_lines.insert(line_of(base));
    uint32_t before = err_count(env, 2);

    auto write = full_line ? make_full_line_write(env.rng, line_of(base), 2)
                           : make_write(env.rng, base + 32 * uint64_t(bad), 0, 5, kIncr, 2, 100);
    push(env, 1, write);
    env.drain();
    env.run(40);
    check_resp(*write, kOkay, "ecc_dirty_whole_half_write write");
    uint32_t logged = err_count(env, 2) - before;
    if (logged)
      Log::error("ecc_dirty_whole_half_write round %d: ERR_COUNT[2] rose by %u for a %s write over the bad half",
                 round, logged, full_line ? "full-line" : "whole-half");

    env.flips.erase({line_of(base), bad});
    env.ecc_lines.erase(line_of(base));
    auto read = make_read(base, 1, 5, kIncr, 3);
    read->cache = 0x2;
    push(env, 2, read);
    env.drain();
    check_resp(*read, kOkay, "ecc_dirty_whole_half_write read afterwards");
  }
}
