// Telemetry and loop identification reference model
#include <algorithm>
#include <cmath>

#include "lvr_model.h"

namespace lvr {

// ---------------------------------------------------------------------------
// Sample arithmetic

int64_t tel_vout(uint32_t dac, int64_t err) { return sat_s(8 * int64_t(dac) - err, 18); }

int64_t tel_pout(int64_t vout, int64_t iout) { return asr(vout * asr(iout, 2) + 512, 10); }

int64_t tel_prod(int64_t mid, uint32_t duty) { return asr(mid * int64_t(duty) + 512, 10); }

int64_t tel_pin(uint32_t vin, int64_t s) { return asr(int64_t(vin) * sat_s(asr(s, 6), 18) + 256, 9); }

int64_t tel_average(int64_t sum, int window) { return asr(sum, window); }

int64_t tel_window_start(int window) { return window ? int64_t(1) << (window - 1) : 0; }

int64_t tel_energy_add(int64_t energy, int64_t pin, bool& saturated) {
  int64_t sum = 0;
  saturated = __builtin_add_overflow(energy, pin, &sum);
  if (saturated) return pin > 0 ? INT64_MAX : INT64_MIN;
  return sum;
}

// Range of a product over the corners of two ranges
static TelRange corners(const TelRange& a, const TelRange& b, int64_t (*f)(int64_t, int64_t)) {
  int64_t v[4] = {f(a.lo, b.lo), f(a.lo, b.hi), f(a.hi, b.lo), f(a.hi, b.hi)};
  return {*std::min_element(v, v + 4), *std::max_element(v, v + 4)};
}

TelRange tel_pout_range(const TelRange& vout, const TelRange& iout) {
  return corners(vout, iout, [](int64_t v, int64_t i) { return tel_pout(v, i); });
}

TelRange tel_pin_range(const TelRange& vin, const TelRange& s) {
  return corners(vin, s, [](int64_t v, int64_t x) { return tel_pin(uint32_t(v), x); });
}

// ---------------------------------------------------------------------------
// Windows, min/max, energy and snapshot over ranges of samples

TelModel::TelModel(int rails, int phases) : rails_n_(rails), phases_n_(phases) { reset(); }

void TelModel::reset() {
  rail_.assign(rails_n_, Rail());
  phase_sum_.assign(phases_n_, TelRange());
  snap_ = TelView();
  snap_.rail.assign(rails_n_, TelRailView());
  snap_.phase_avg.assign(phases_n_, TelRange());
  for (int r = 0; r < rails_n_; r++) restart(r);
  frames_ = 0;
}

void TelModel::restart(int rail) {
  Rail& x = rail_[rail];
  x.window = x.next_window;
  x.frames = 0;
  int64_t start = tel_window_start(x.window);
  for (auto& s : x.sum) s = {start, start};
  for (int p = 0; p < phases_n_; p++)
    if (phase_rail(p) == rail) phase_sum_[p] = {start, start};
}

int TelModel::phase_rail(int phase) const {
  return phase < int(phase_rail_.size()) ? phase_rail_[phase] : 0;
}

void TelModel::write_ctrl(int rail, uint32_t win) {
  rail_[rail].next_window = int(std::min<uint32_t>(win & 0xF, 12));
  rail_[rail].restart_pending = true;
}

void TelModel::frame_start() {
  // snapshot before clears, both before the restart of a window
  if (snap_pending_) {
    for (int r = 0; r < rails_n_; r++) snap_.rail[r] = rail_[r].view;
    snap_.phase_avg = phase_avg_;
    snap_.valid = true;
    snap_pending_ = false;
  }
  for (int r = 0; r < rails_n_; r++) {
    Rail& x = rail_[r];
    if (x.clear_minmax) {
      x.view.have_minmax = false;
      x.view.windows = 0;
      for (int q = 0; q < kTelQuantities; q++) x.view.min[q] = x.view.max[q] = TelRange();
      x.clear_minmax = false;
    }
    if (x.clear_energy) {
      x.view.energy = {0, 0};
      x.clear_energy = false;
    }
    if (x.restart_pending) {
      x.restart_pending = false;
      restart(r);
    }
  }
}

void TelModel::frame(const std::vector<std::array<TelRange, kTelQuantities>>& rail_q,
                     const std::vector<TelRange>& phase_i, const std::vector<int>& phase_rail_now) {
  frame_start();
  phase_rail_ = phase_rail_now;
  if (phase_avg_.size() != size_t(phases_n_)) phase_avg_.assign(phases_n_, TelRange());
  for (int p = 0; p < phases_n_; p++) {
    phase_sum_[p].lo += phase_i[p].lo;
    phase_sum_[p].hi += phase_i[p].hi;
  }
  for (int r = 0; r < rails_n_; r++) {
    Rail& x = rail_[r];
    for (int q = 0; q < kTelQuantities; q++) {
      x.sum[q].lo += rail_q[r][q].lo;
      x.sum[q].hi += rail_q[r][q].hi;
    }
    bool sat_lo = false, sat_hi = false;
    x.view.energy.lo = tel_energy_add(x.view.energy.lo, rail_q[r][kTelPin].lo, sat_lo);
    x.view.energy.hi = tel_energy_add(x.view.energy.hi, rail_q[r][kTelPin].hi, sat_hi);
    x.e_sat = x.e_sat || sat_lo || sat_hi;
    if (++x.frames < (int64_t(1) << x.window)) continue;

    // window complete
    for (int q = 0; q < kTelQuantities; q++) {
      TelRange avg = {tel_average(x.sum[q].lo, x.window), tel_average(x.sum[q].hi, x.window)};
      x.view.avg[q] = avg;
      if (!x.view.have_minmax) {
        x.view.min[q] = avg;
        x.view.max[q] = avg;
      } else {
        x.view.min[q] = {std::min(x.view.min[q].lo, avg.lo), std::min(x.view.min[q].hi, avg.hi)};
        x.view.max[q] = {std::max(x.view.max[q].lo, avg.lo), std::max(x.view.max[q].hi, avg.hi)};
      }
    }
    x.view.have_minmax = true;
    if (x.view.windows < 65535) x.view.windows++;
    for (int p = 0; p < phases_n_; p++)
      if (phase_rail(p) == r)
        phase_avg_[p] = {tel_average(phase_sum_[p].lo, x.window), tel_average(phase_sum_[p].hi, x.window)};
    restart(r);
  }
  frames_++;
}

// ---------------------------------------------------------------------------
// Loop identification

int64_t lid_sine(uint32_t k) {
  static int64_t table[256];
  static bool built = false;
  if (!built) {
    for (int i = 0; i < 256; i++) table[i] = std::llround(32767.0 * std::sin(2.0 * M_PI * (i + 0.5) / 1024.0));
    built = true;
  }
  k &= 0x3FF;
  uint32_t i = k & 0xFF;
  switch (k >> 8) {
    case 0: return table[i];
    case 1: return table[255 - i];
    case 2: return -table[i];
    default: return -table[255 - i];
  }
}

int64_t lid_cosine(uint32_t k) { return lid_sine((k + 256) & 0x3FF); }

int64_t lid_injection(uint32_t amp, uint32_t k) { return asr(int64_t(amp) * lid_sine(k) + 16384, 15); }

void LidModel::start(uint32_t cfg, uint32_t freq, uint32_t amp) {
  periods_ = std::max<uint32_t>(cfg & 0xFF, 1);
  settle_ = (cfg >> 8) & 0xFF;
  inc_ = freq & 0xFFFFFF;
  amp_ = amp & 0xFFFF;
  ph_ = 0;
  wraps_ = 0;
  sums = LidSums();
  running = true;
  done = false;
  inj_next_ = lid_injection(amp_, 0);
}

int64_t LidModel::sample(int64_t err) {
  if (!running) return 0;
  if (wraps_ == settle_ + periods_) {
    running = false;
    done = true;
    return 0;
  }
  int64_t inj = inj_next_;
  if (wraps_ >= settle_) {
    uint32_t k = ph_ >> 14;
    int64_t c = sat_s(err + inj, 18);
    sums.cs += asr(c * lid_sine(k) + 16384, 15);
    sums.cc += asr(c * lid_cosine(k) + 16384, 15);
    sums.es += asr(err * lid_sine(k) + 16384, 15);
    sums.ec += asr(err * lid_cosine(k) + 16384, 15);
    sums.count++;
  }
  uint32_t next = ph_ + inc_;
  if (next >> 24) wraps_++;
  ph_ = next & 0xFFFFFF;
  inj_next_ = wraps_ == settle_ + periods_ ? 0 : lid_injection(amp_, ph_ >> 14);
  return inj;
}

}  // namespace lvr
