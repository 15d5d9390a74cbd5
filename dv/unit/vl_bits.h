// Bit-field access on Verilator port types
#ifndef LVR_VL_BITS_H
#define LVR_VL_BITS_H

#include <verilated.h>

#include <cstddef>
#include <cstdint>
#include <type_traits>

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put_bits(T& sig, int lsb, int width, uint64_t value) {
  const uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t W>
void put_bits(VlWide<W>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    uint32_t& word = sig[bit / 32];
    if ((value >> i) & 1)
      word |= 1u << (bit % 32);
    else
      word &= ~(1u << (bit % 32));
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T& sig, int lsb, int width) {
  return (uint64_t(sig) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t W>
uint64_t get_bits(const VlWide<W>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((sig[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}

#endif
