// ============================================================================
// bits.h : bit vector access to Verilated ports
// ============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <type_traits>
#include <vector>

#include "verilated.h"

// ----------------------------------------------------------------------------
// Narrow ports (CData, SData, IData, QData)
// ----------------------------------------------------------------------------
template <typename T, typename = typename std::enable_if<std::is_integral<T>::value>::type>
inline void put_bits(T& port, const std::vector<uint8_t>& bits) {
  T value = 0;
  for (std::size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) value |= static_cast<T>(T(1) << i);
  }
  port = value;
}

template <typename T, typename = typename std::enable_if<std::is_integral<T>::value>::type>
inline std::vector<uint8_t> get_bits(const T& port, int count) {
  std::vector<uint8_t> bits(count, 0);
  for (int i = 0; i < count; ++i) bits[i] = (static_cast<uint64_t>(port) >> i) & 1u;
  return bits;
}

// ----------------------------------------------------------------------------
// Wide ports
// ----------------------------------------------------------------------------
template <std::size_t N>
inline void put_bits(VlWide<N>& port, const std::vector<uint8_t>& bits) {
  for (std::size_t w = 0; w < N; ++w) port[w] = 0;
  for (std::size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) port[i / 32] |= 1u << (i % 32);
  }
}

template <std::size_t N>
inline std::vector<uint8_t> get_bits(const VlWide<N>& port, int count) {
  std::vector<uint8_t> bits(count, 0);
  for (int i = 0; i < count; ++i) bits[i] = (port[i / 32] >> (i % 32)) & 1u;
  return bits;
}

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
inline std::vector<uint32_t> pack_words(const std::vector<uint8_t>& bits) {
  std::vector<uint32_t> words((bits.size() + 31) / 32, 0);
  for (std::size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) words[i / 32] |= 1u << (i % 32);
  }
  return words;
}

inline int count_ones(const std::vector<uint8_t>& bits) {
  int count = 0;
  for (uint8_t bit : bits) count += bit ? 1 : 0;
  return count;
}
