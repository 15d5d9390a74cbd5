// Feed-forward arithmetic written from the interface specification
#pragma once
#include <cstdint>
#include <vector>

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

// The period field as lvr_pwm takes it, limited to 200 to 1333
inline unsigned taken_period(unsigned field) { return field < 200 ? 200 : field > 1333 ? 1333 : field; }

inline uint64_t scale(unsigned period_field, uint64_t r) {
  return usat((uint64_t(taken_period(period_field)) * r * 25) >> 14, 24);
}

inline uint64_t ton(unsigned u, uint64_t s) { return usat((uint64_t(u) * s) >> 18, 20); }

inline uint64_t ceiling(unsigned vin, unsigned dmax) {
  return usat((uint64_t(vin) * dmax * 5243) >> 16, 18);
}

// Command filter of one rail: mean of the last 2^k run commands
class Filter {
 public:
  void reset(unsigned filt) {
    hist_.assign(15, 0);
    k_ = length_log2(filt);
    refill_ = pending_ = false;
  }

  // Fill port: the next run record after this cycle fills with v
  void fill(uint64_t v) {
    pending_ = true;
    pending_u_ = v;
  }

  uint64_t step(uint64_t u, bool run, bool commit, unsigned bus_filt, bool start, uint64_t preset) {
    if (commit) {
      const unsigned k = length_log2(bus_filt);
      if (k != k_) refill_ = true;
      k_ = k;
    }
    if (!run) return 0;
    const uint64_t len = uint64_t(1) << k_;
    bool fill = true;
    uint64_t v = 0;
    if (start) v = preset;
    else if (pending_) v = pending_u_;
    else if (refill_) v = u;
    else fill = false;
    if (fill) hist_.assign(15, v);
    uint64_t sum = u + (len >> 1);
    for (uint64_t i = 0; i + 1 < len; i++) sum += hist_[i];
    hist_.insert(hist_.begin(), u);
    hist_.pop_back();
    refill_ = pending_ = false;
    return sum >> k_;
  }

 private:
  static unsigned length_log2(unsigned filt) { return filt > 4 ? 4 : filt; }
  std::vector<uint64_t> hist_ = std::vector<uint64_t>(15, 0);
  unsigned k_ = 4;
  bool refill_ = false, pending_ = false;
  uint64_t pending_u_ = 0;
};

// Load line of one rail: I_ll with 16 fraction bits, droop in 1/16 DAC LSB
class LoadLine {
 public:
  static int64_t floor_shift(int64_t x, unsigned k) {
    const int64_t d = int64_t(1) << k;
    return x >= 0 ? x / d : -((-x + d - 1) / d);
  }

  void clear() { acc_ = 0; }
  void take(int64_t total, unsigned filt) { acc_ += floor_shift(total * 65536 - acc_, filt); }
  int64_t current() const { return floor_shift(acc_ + 32768, 16); }

  static int64_t droop(int64_t current, unsigned r_ll) {
    const int64_t d = floor_shift(current * int64_t(r_ll) + 32768, 16);
    return d < 0 ? 0 : (d > 131071 ? 131071 : d);
  }

 private:
  int64_t acc_ = 0;
};

}  // namespace ffref
