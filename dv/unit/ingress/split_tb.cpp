#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vmxl_burst_split.h"
#include "axi_split_model.h"
#include "verilated.h"

// Coverage builds write their data file before the model is deleted
#if VM_COVERAGE
extern "C" void mxl_cov_write();
#endif

namespace {

constexpr unsigned kMaxPieces = 300;

unsigned long long g_bursts = 0;
unsigned long long g_pieces = 0;
unsigned g_errors = 0;

void fail(const axi::Burst4& b, unsigned piece, const char* what, uint64_t got, uint64_t want) {
  if (g_errors < 20) {
    std::printf("ERROR burst addr=%#llx len=%u size=%u burst=%u piece %u: %s got %#llx want %#llx\n",
                (unsigned long long)b.addr, b.len, b.size, b.burst, piece, what,
                (unsigned long long)got, (unsigned long long)want);
  }
  g_errors++;
}

// Walks one burst through the splitter, feeding its next address back, and
// compares every piece with the reference.
void check_burst(Vmxl_burst_split& dut, const axi::Burst4& b) {
  const std::vector<axi::Piece> want = axi::pieces_of(b);
  const std::vector<axi::Beat> beats = axi::beats_of(b);
  uint64_t addr = b.addr;
  unsigned rest = b.len;  // beats after the next one
  g_bursts++;
  for (unsigned n = 0; n < want.size(); n++) {
    if (n >= kMaxPieces) {
      fail(b, n, "runaway split", n, want.size());
      return;
    }
    dut.addr_i = addr;
    dut.rest_i = rest;
    dut.len_i = b.len;
    dut.size_i = b.size;
    dut.burst_i = b.burst;
    dut.eval();
    const axi::Piece& p = want[n];
    g_pieces++;
    if (dut.line_o != p.line) fail(b, n, "line", dut.line_o, p.line);
    if (dut.offset_o != p.offset) fail(b, n, "offset", dut.offset_o, p.offset);
    if (dut.tail_o + 1u != p.beats.size()) fail(b, n, "beats", dut.tail_o + 1u, p.beats.size());
    if (dut.mask_o != p.mask) fail(b, n, "mask", dut.mask_o, p.mask);
    if (dut.crit_half_o != p.crit_half) fail(b, n, "crit_half", dut.crit_half_o, p.crit_half);
    if (dut.last_o != p.last) fail(b, n, "last", dut.last_o, p.last);
    if (!p.last && dut.next_rest_o != rest - p.beats.size()) {
      fail(b, n, "next_rest", dut.next_rest_o, rest - p.beats.size());
    }
    // The ROB steps beat offsets with the wrap mask; replay that here.
    unsigned offset = dut.offset_o;
    const unsigned size_mask = (1u << b.size) - 1;
    for (unsigned k = 0; k < p.beats.size(); k++) {
      const unsigned expect = beats[p.beats[k]].addr % axi::kLineBytes;
      if (offset != expect) {
        fail(b, n, "stepped beat offset", offset, expect);
        break;
      }
      const unsigned stepped = ((offset & ~size_mask) + size_mask + 1) & 63;
      offset = (offset & ~dut.wrap_o & 63) | (stepped & dut.wrap_o);
    }
    if (!p.last) {
      const uint64_t next = beats[p.beats.back() + 1].addr;
      if (dut.next_addr_o != next) fail(b, n, "next_addr", dut.next_addr_o, next);
      addr = dut.next_addr_o;
      rest = dut.next_rest_o;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vmxl_burst_split>(context.get());

  // Every line offset, two lines deep so that pieces cross, at two page
  // positions with different upper address bits
  const uint64_t bases[] = {0x00000000000ull, 0xa5c3e1f000ull};
  for (uint64_t base : bases) {
    for (unsigned size = 0; size <= axi::kMaxSize; size++) {
      for (unsigned offset = 0; offset < 2 * axi::kLineBytes; offset++) {
        for (unsigned len = 0; len < 256; len++) {
          axi::Burst4 b{base + offset, len, size, axi::kIncr};
          if (axi::legal(b)) check_burst(*dut, b);
          b.burst = axi::kFixed;
          if (offset < axi::kLineBytes && (len < 32 || len == 255) && axi::legal(b)) {
            check_burst(*dut, b);
          }
        }
        // WRAP: every aligned start inside containers of up to 512 bytes
        for (unsigned len : {1u, 3u, 7u, 15u}) {
          for (unsigned start = 0; start < 512; start += 1u << size) {
            axi::Burst4 b{base + 4096 - 512 + start, len, size, axi::kWrap};
            if (offset == 0 && axi::legal(b)) check_burst(*dut, b);
          }
        }
      }
    }
  }

  std::printf("split: %llu bursts, %llu pieces, %u errors\n", g_bursts, g_pieces, g_errors);
#if VM_COVERAGE
  mxl_cov_write();
#endif
  if (g_bursts == 0 || g_errors != 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
