// Bit-field access to Verilator ports of any width.
#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <type_traits>
#include <vector>

#include "verilated.h"

namespace bits {

using Words = std::vector<uint32_t>;

template <typename S>
uint32_t get_u32(const S& sig, int lsb, int width) {
  uint64_t value = 0;
  if constexpr (std::is_integral_v<S>) {
    value = static_cast<uint64_t>(sig) >> lsb;
  } else {
    const int word = lsb / 32;
    const int shift = lsb % 32;
    value = sig[word] >> shift;
    if (shift != 0 && shift + width > 32) {
      value |= static_cast<uint64_t>(sig[word + 1]) << (32 - shift);
    }
  }
  return width >= 32 ? static_cast<uint32_t>(value) : static_cast<uint32_t>(value & ((1ull << width) - 1));
}

template <typename S>
void put_u32(S& sig, int lsb, int width, uint32_t value) {
  const uint64_t mask = width >= 32 ? 0xffffffffull : ((1ull << width) - 1);
  const uint64_t field = value & mask;
  if constexpr (std::is_integral_v<S>) {
    using U = std::make_unsigned_t<S>;
    U current = static_cast<U>(sig);
    current &= static_cast<U>(~(mask << lsb));
    current |= static_cast<U>(field << lsb);
    sig = static_cast<S>(current);
  } else {
    const int word = lsb / 32;
    const int shift = lsb % 32;
    const uint64_t wide_mask = mask << shift;
    const uint64_t wide_field = field << shift;
    sig[word] = static_cast<uint32_t>((sig[word] & ~wide_mask) | wide_field);
    if (shift != 0 && shift + width > 32) {
      const uint32_t high_mask = static_cast<uint32_t>(wide_mask >> 32);
      sig[word + 1] = (sig[word + 1] & ~high_mask) | static_cast<uint32_t>(wide_field >> 32);
    }
  }
}

template <typename S>
uint64_t get_u64(const S& sig, int lsb, int width) {
  if (width <= 32) return get_u32(sig, lsb, width);
  return get_u32(sig, lsb, 32) | (static_cast<uint64_t>(get_u32(sig, lsb + 32, width - 32)) << 32);
}

template <typename S>
void put_u64(S& sig, int lsb, int width, uint64_t value) {
  if (width <= 32) {
    put_u32(sig, lsb, width, static_cast<uint32_t>(value));
    return;
  }
  put_u32(sig, lsb, 32, static_cast<uint32_t>(value));
  put_u32(sig, lsb + 32, width - 32, static_cast<uint32_t>(value >> 32));
}

template <typename S>
Words get(const S& sig, int lsb, int width) {
  Words out((width + 31) / 32);
  for (size_t i = 0; i < out.size(); ++i) {
    out[i] = get_u32(sig, lsb + 32 * static_cast<int>(i), std::min(32, width - 32 * static_cast<int>(i)));
  }
  return out;
}

template <typename S>
void put(S& sig, int lsb, int width, const Words& value) {
  for (size_t i = 0; i < value.size(); ++i) {
    put_u32(sig, lsb + 32 * static_cast<int>(i), std::min(32, width - 32 * static_cast<int>(i)), value[i]);
  }
}

inline Words random(std::mt19937_64& rng, int width) {
  Words out((width + 31) / 32);
  for (auto& word : out) word = static_cast<uint32_t>(rng());
  if (width % 32 != 0) out.back() &= (1u << (width % 32)) - 1;
  return out;
}

}  // namespace bits
