#pragma once

#include <cstdint>

namespace tb {

// WIDE PORTS
// Words is a VlWide port or a pointer to its 32-bit words
template <typename Words>
void put_bits(Words&& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      words[pos / 32] |= mask;
    } else {
      words[pos / 32] &= ~mask;
    }
  }
}

template <typename Words>
uint64_t get_bits(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    value |= static_cast<uint64_t>((words[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

template <typename Words>
int64_t get_signed(const Words& words, int lsb, int width) {
  const uint64_t value = get_bits(words, lsb, width);
  const uint64_t sign = uint64_t{1} << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace tb
