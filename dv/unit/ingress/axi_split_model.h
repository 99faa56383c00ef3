#pragma once

#include <cstdint>
#include <vector>

namespace axi {

enum Burst : unsigned { kFixed = 0, kIncr = 1, kWrap = 2 };
enum Resp : unsigned { kOkay = 0, kExokay = 1, kSlverr = 2, kDecerr = 3 };

constexpr unsigned kBusBytes = 32;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kMaxSize = 5;

struct Beat {
  uint64_t addr;  // Address_N
  uint64_t low;   // first byte transferred
  uint64_t high;  // one past the last byte transferred
};

struct Burst4 {
  uint64_t addr = 0;
  unsigned len = 0;  // AxLEN
  unsigned size = 0;
  unsigned burst = kIncr;
};

// Beat addresses and byte lanes follow the equations of the AMBA AXI4
// specification, section A3.4.1 (Address structure).
inline std::vector<Beat> beats_of(const Burst4& b) {
  const uint64_t bytes = uint64_t{1} << b.size;
  const uint64_t count = b.len + 1;
  const uint64_t aligned = b.addr / bytes * bytes;
  const uint64_t total = bytes * count;
  const uint64_t wrap_boundary = b.addr / total * total;
  std::vector<Beat> beats;
  for (uint64_t n = 0; n < count; n++) {
    uint64_t addr;
    if (b.burst == kFixed || n == 0) {
      addr = b.addr;
    } else if (b.burst == kIncr) {
      addr = aligned + n * bytes;
    } else {
      addr = wrap_boundary + (b.addr - wrap_boundary + n * bytes) % total;
    }
    beats.push_back({addr, addr, addr / bytes * bytes + bytes});
  }
  return beats;
}

// Bytes of the data bus a beat drives
inline uint32_t lanes_of(const Beat& beat) {
  uint32_t lanes = 0;
  for (uint64_t byte = beat.low; byte < beat.high; byte++) {
    lanes |= uint32_t{1} << (byte % kBusBytes);
  }
  return lanes;
}

struct Piece {
  uint64_t line = 0;
  std::vector<unsigned> beats;  // indices into the burst's beats
  uint64_t mask = 0;            // bytes of the line the beats touch
  unsigned offset = 0;          // first beat, within the line
  bool crit_half = false;
  bool last = false;            // holds the burst's last beat
};

// Runs of consecutive beats within one line; FIXED gives one piece per beat.
inline std::vector<Piece> pieces_of(const Burst4& b) {
  std::vector<Beat> beats = beats_of(b);
  std::vector<Piece> pieces;
  for (unsigned n = 0; n < beats.size(); n++) {
    const uint64_t line = beats[n].addr / kLineBytes;
    if (pieces.empty() || b.burst == kFixed || pieces.back().line != line) {
      Piece piece;
      piece.line = line;
      piece.offset = beats[n].addr % kLineBytes;
      piece.crit_half = piece.offset >= kLineBytes / 2;
      pieces.push_back(piece);
    }
    Piece& piece = pieces.back();
    piece.beats.push_back(n);
    for (uint64_t byte = beats[n].low; byte < beats[n].high; byte++) {
      piece.mask |= uint64_t{1} << (byte - line * kLineBytes);
    }
  }
  pieces.back().last = true;
  return pieces;
}

// A burst is legal here if it keeps to the bus width, the WRAP rules and a 4 KB page.
inline bool legal(const Burst4& b) {
  if (b.size > kMaxSize || b.burst > kWrap) return false;
  const uint64_t bytes = uint64_t{1} << b.size;
  if (b.burst == kWrap) {
    if (b.len != 1 && b.len != 3 && b.len != 7 && b.len != 15) return false;
    if (b.addr % bytes != 0) return false;
  }
  if (b.burst == kIncr) {
    const uint64_t end = b.addr / bytes * bytes + (b.len + 1) * bytes - 1;
    if (end / 4096 != b.addr / 4096) return false;
  }
  return true;
}

// Line slice: plain bits 8:6, or those XORed with every 3-bit group above them
inline unsigned slice_of(uint64_t line, bool plain, unsigned slice_bits, unsigned line_bits) {
  const unsigned mask = (1u << slice_bits) - 1;
  unsigned slice = line & mask;
  if (!plain) {
    for (unsigned shift = slice_bits; shift < line_bits; shift += slice_bits) {
      slice ^= (line >> shift) & mask;
    }
    slice &= mask;
  }
  return slice;
}

// AXI4 allocate hint: modifiable with either allocate bit
inline bool alloc_of(unsigned cache) { return (cache & 2) && (cache & 0xc); }

inline unsigned worse(unsigned a, unsigned b) { return a > b ? a : b; }

}  // namespace axi
