// =============================================================================
// bits.h : field access on packed Verilated port arrays
// =============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace bdz {

// =============================================================================
// Scalar ports (up to 64 bits)
// =============================================================================

template <typename T>
inline typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(
    const T& signal, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <typename T>
inline typename std::enable_if<std::is_integral<T>::value>::type set_bits(T& signal, unsigned lsb,
                                                                          unsigned width,
                                                                          uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<T>(word);
}

// =============================================================================
// Wide ports
// =============================================================================

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  unsigned done  = 0;
  while (done < width) {
    const unsigned at     = lsb + done;
    const unsigned offset = at % 32;
    const unsigned take   = std::min(32 - offset, width - done);
    const uint64_t chunk  = (uint64_t(signal[at / 32]) >> offset) & ((1ull << take) - 1);
    value |= chunk << done;
    done += take;
  }
  return value;
}

template <std::size_t N>
inline void set_bits(VlWide<N>& signal, unsigned lsb, unsigned width, uint64_t value) {
  unsigned done = 0;
  while (done < width) {
    const unsigned at     = lsb + done;
    const unsigned offset = at % 32;
    const unsigned take   = std::min(32 - offset, width - done);
    const uint32_t mask   = static_cast<uint32_t>(((1ull << take) - 1) << offset);
    const uint32_t chunk  = static_cast<uint32_t>(((value >> done) << offset)) & mask;
    signal[at / 32] = (signal[at / 32] & ~mask) | chunk;
    done += take;
  }
}

// Byte lanes of a 256-bit beat held at a 32-bit-aligned offset
template <std::size_t N>
inline void get_beat(const VlWide<N>& signal, unsigned lsb, uint8_t bytes[32]) {
  for (unsigned word = 0; word < 8; ++word) {
    const uint32_t value = signal[lsb / 32 + word];
    for (unsigned lane = 0; lane < 4; ++lane) bytes[4 * word + lane] = value >> (8 * lane);
  }
}

template <std::size_t N>
inline void set_beat(VlWide<N>& signal, unsigned lsb, const uint8_t bytes[32]) {
  for (unsigned word = 0; word < 8; ++word) {
    uint32_t value = 0;
    for (unsigned lane = 0; lane < 4; ++lane) value |= uint32_t(bytes[4 * word + lane]) << (8 * lane);
    signal[lsb / 32 + word] = value;
  }
}

}  // namespace bdz
