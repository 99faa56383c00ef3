#include "tb_env.h"
#include "tb_mem.h"
#include "tb_tests.h"
#include "tb_traffic.h"

namespace {

uint32_t err_count(Env &env, int kind) { return env.apb_read(kRegErrCount + 4 * uint32_t(kind)) & 0xFFFF; }

}  // namespace

// FILL WITH ONE BAD HALF
// Memory fails only one beat of an allocating fill. The beats of that half
// get the memory's response and the other half reads good data with OKAY.
// Nothing is installed, so the next read of the line goes to memory again,
// and a partial write that meets the fill leaves as a write-through of its
// own strobes. One failed beat logs one kind-6 record naming the line.
TOP_TEST(fill_half_error) {
  const int first_slice = int(env.rng.below(8));
  for (int round = 0; round < 8; round++) {
    int bad = round & 1;
    Resp resp = round & 2 ? kDecerr : kSlverr;
    bool whole_line = !(round & 4);
    const int reader_port = int(env.rng.below(env.num_ports));
    const int writer_port = (reader_port + 1 + int(env.rng.below(uint64_t(env.num_ports - 1)))) % env.num_ports;
    uint64_t base = line_addr((first_slice + round) % 8, 0x3C0 + uint32_t(round) + 8 * uint32_t(env.rng.below(8)),
                              0x74 + uint32_t(env.rng.below(64)));
    uint64_t line = line_of(base);
    uint64_t bad_half = base + 32 * uint64_t(bad);
    uint64_t good_half = base + 32 * uint64_t(1 - bad);
    env.mem->regions.push_back({bad_half, bad_half + kBusBytes, resp, true, false});
    env.apb_write(kRegErrStatus, 1);
    uint32_t fills_before = err_count(env, 6);

    int line_reads = 0;
    uint64_t fill_ar = kNever;
    env.mem->on_read = [&](int, uint64_t read_line, uint64_t now) {
      if (read_line != line) return;
      line_reads++;
      if (fill_ar == kNever) fill_ar = now;
    };
    std::vector<uint64_t> throughs;
    env.mem->on_write = [&](int, uint32_t id, uint64_t addr, const std::vector<uint32_t> &strb, uint64_t) {
      if (line_of(addr) == line && !((id >> 6) & 1) && strb.size() == 2)
        throughs.push_back(uint64_t(strb[0]) | uint64_t(strb[1]) << 32);
    };

    // FILL AND MERGED WRITE
    const uint32_t id = uint32_t(env.rng.below(16));
    auto reader = whole_line ? make_read(base, 1, 5, kIncr, id) : make_read(good_half, 0, 5, kIncr, id);
    reader->cache = 0x6;
    push(env, reader_port, reader);
    env.run_until([&] { return fill_ar != kNever; }, 2000, "memory read of the allocating fill");
    auto write = make_write(env.rng, good_half + 8 * env.rng.below(4), 0, 3, kIncr, uint32_t(env.rng.below(16)), 100);
    write->cache = 0xF;
    push(env, writer_port, write);
    env.drain();
    env.mem->regions.clear();

    // RESPONSES
    if (reader->rresp.size() != size_t(reader->beats())) {
      Log::error("fill_half_error round %d: %zu R beats", round, reader->rresp.size());
    } else if (whole_line) {
      if (reader->rresp[bad] != resp || reader->rresp[1 - bad] != kOkay)
        Log::error("fill_half_error round %d: beats %s, %s with half %d failed by %s", round,
                   resp_name(reader->rresp[0]), resp_name(reader->rresp[1]), bad, resp_name(resp));
    } else {
      check_resp(*reader, kOkay, "fill_half_error read of the good half");
    }
    check_resp(*write, kOkay, "fill_half_error write merged into the fill");
    uint64_t written = uint64_t(write->wstrb[0]) << (32 * (1 - bad));
    if (throughs.size() != 1 || throughs[0] != written)
      Log::error("fill_half_error round %d: %zu write-throughs, first strobes 0x%016llx, expected one of 0x%016llx",
                 round, throughs.size(), throughs.empty() ? 0ULL : (unsigned long long)throughs[0],
                 (unsigned long long)written);

    // LOG
    env.run(40);
    uint32_t fill_errors = err_count(env, 6) - fills_before;
    if (fill_errors != 1)
      Log::error("fill_half_error round %d: ERR_COUNT[6] rose by %u for one failed beat", round, fill_errors);
    uint32_t status = env.apb_read(kRegErrStatus);
    uint32_t logged = env.apb_read(kRegErrAddrLo) & ~0x1Fu;
    uint32_t info = env.apb_read(kRegErrInfo);
    if (!(status & 1) || ((status >> 8) & 15) != 6 || logged != uint32_t(base) || ((info >> 16) & 3) != resp)
      Log::error("fill_half_error round %d: ERR_STATUS 0x%x, address 0x%08x, ERR_INFO 0x%x, expected kind 6 at "
                 "0x%08x with response %d",
                 round, status, logged, info, uint32_t(base), int(resp));

    // NOTHING INSTALLED
    auto again = make_read(base, 1, 5, kIncr, 3);
    again->cache = 0x6;
    push(env, int(env.rng.below(env.num_ports)), again);
    env.drain();
    check_resp(*again, kOkay, "fill_half_error read after the failed fill");
    if (line_reads != 2)
      Log::error("fill_half_error round %d: %d memory reads of the line, expected the failed fill and one more",
                 round, line_reads);
    env.mem->on_read = nullptr;
    env.mem->on_write = nullptr;
  }
}
