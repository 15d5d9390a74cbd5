// Feed-forward arithmetic written from the interface specification
#pragma once
#include <cstdint>

namespace ffref {

inline uint64_t seed(unsigned index) {
  // round(2^30 / (2048 + 32 i + 16)) in exact integers, halves up
  const uint64_t den = 2048 + 32 * uint64_t(index) + 16;
  return ((uint64_t(1) << 31) + den) / (2 * den);
}

inline uint64_t recip(unsigned vin) {
  const uint64_t v = vin < 256 ? 256 : vin;
  unsigned n = 0;
  while ((v << n) < 2048) n++;
  const uint64_t m = v << n;
  const uint64_t y0 = seed(unsigned((m >> 5) & 63));
  // y1 = (y0 * (2^31 - m * y0)) >> 30, evaluated exactly in 128 bits
  const __int128 e = (__int128(1) << 31) - __int128(m) * __int128(y0);
  const __int128 prod = __int128(y0) * e;
  const uint64_t y1 = uint64_t(prod >> 30);
  return y1 << n;
}

inline uint64_t usat(uint64_t x, unsigned width) {
  const uint64_t max = (uint64_t(1) << width) - 1;
  return x > max ? max : x;
}

inline uint64_t scale(unsigned period, uint64_t r) {
  return usat((uint64_t(period) * r * 25) >> 14, 24);
}

inline uint64_t ton(unsigned u, uint64_t s) { return usat((uint64_t(u) * s) >> 18, 20); }

inline uint64_t ceiling(unsigned vin, unsigned dmax) {
  return usat((uint64_t(vin) * dmax * 5243) >> 16, 18);
}

}  // namespace ffref
