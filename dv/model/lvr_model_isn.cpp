// Loire-VRC reference model: current sense and balance
#include <algorithm>

#include "lvr_model.h"
#include "lvr_model_isn.h"

namespace lvr {

// ---------------------------------------------------------------------------
// Arithmetic

uint32_t isn_recip(uint32_t x, int& n) {
  x = std::min<uint32_t>(std::max<uint32_t>(x, 1), 16383);
  n = 0;
  while (!((x << n) & 0x2000)) n++;
  const uint64_t m = uint64_t(x) << n;
  const uint64_t i = (m >> 7) & 63;
  const uint64_t denom = 8192 + 128 * i + 64;
  const uint64_t y0 = ((uint64_t(1) << 33) / denom + 1) / 2;  // round(2^32 / denom)
  return uint32_t((y0 * ((uint64_t(1) << 33) - m * y0)) >> 32);
}

uint64_t isn_factor_q(uint32_t period) {
  int n = 0;
  const uint64_t y = isn_recip(std::max<uint32_t>(period, 128), n);
  return y << n;
}

uint64_t isn_factor_a(uint32_t vin_code, uint32_t ref_dac, uint32_t vf) {
  int n = 0;
  const uint64_t y = isn_recip(std::max<uint32_t>(ref_dac + vf, 1), n);
  const uint64_t vs = 20 * uint64_t(vin_code) + vf;
  return std::min<uint64_t>((vs * y) >> (16 - n), (1u << 24) - 1);
}

int64_t isn_cal(uint32_t code, uint32_t offset, uint32_t gain) {
  return sat_s(asr((int64_t(code) - int64_t(offset)) * int64_t(gain) + 32, 6), 16);
}

int64_t isn_temp(int64_t i_cal, bool valid, uint32_t t, uint32_t tc, uint32_t tref) {
  int64_t k = 65536;
  if (valid) k = std::min<int64_t>(std::max<int64_t>(65536 - int64_t(tc) * (int64_t(t) - int64_t(tref)), 0), 131071);
  return sat_s(asr(i_cal * k + 32768, 16), 16);
}

uint32_t isn_duty(uint32_t ton, uint64_t q) {
  return uint32_t(std::min<uint64_t>((uint64_t(ton) * q + (uint64_t(1) << 24)) >> 25, 65535));
}

int64_t isn_avg(int64_t i_t, bool de, uint32_t duty, uint64_t a) {
  const int64_t f = de ? int64_t(std::min<uint64_t>((uint64_t(duty) * a) >> 16, 65536)) : 65536;
  return sat_s(asr(i_t * f + 32768, 16), 16);
}

// ---------------------------------------------------------------------------
// lvr_isn

IsnModel::IsnModel(int rails, int phases) : rails_n_(rails), phases_n_(phases) { reset(); }

void IsnModel::reset() {
  pending_.assign(phases_n_, false);
  de_.assign(phases_n_, false);
  temp_valid_.assign(phases_n_, false);
  claimed_.assign(phases_n_, false);
  ton_.assign(phases_n_, 0);
  temp_.assign(phases_n_, 0);
  count_.assign(phases_n_, 0);
  claimed_rail_.assign(phases_n_, 0);
  factors_.assign(rails_n_, std::vector<FactorInputs>());
  unexp_ = overrun_ = temp_err_ = temp_maybe_ = 0;
}

bool IsnModel::step(uint64_t cycle, const IsnInputs& in, IsnEntry& entry) {
  auto rail_of = [&](int p) { return rails_n_ > 1 ? int((in.phase_map >> p) & 1) : 0; };
  unexp_ = overrun_ = temp_err_ = temp_maybe_ = 0;
  bool have = false;

  // Rail factor inputs, kept from 16 cycles back
  for (int r = 0; r < rails_n_; r++) {
    auto& list = factors_[r];
    FactorInputs now{cycle, in.period[r], in.ff_vin[r], in.ref_dac[r], in.cfg[r].vf};
    if (list.empty() || list.back().period != now.period || list.back().vin != now.vin ||
        list.back().dac != now.dac || list.back().vf != now.vf)
      list.push_back(now);
    while (list.size() > 1 && list[1].cycle + 16 <= cycle) list.erase(list.begin());
  }

  // Stop and timeout of every phase in this cycle
  std::vector<bool> stop(phases_n_), asks(phases_n_);
  for (int p = 0; p < phases_n_; p++) {
    const int r = rail_of(p);
    stop[p] = !((in.active >> p) & 1) || ((in.phase_fault >> p) & 1) || !in.run[r] ||
              (claimed_[p] && claimed_rail_[p] != r);
    const bool timed_out = count_[p] > std::max<uint32_t>(in.cfg[r].retire, 1);
    asks[p] = claimed_[p] && (stop[p] || timed_out);
  }

  // Current sample
  int taken = -1;
  if (in.iadc_ok && in.iadc_chan < phases_n_) {
    const int p = in.iadc_chan;
    const int r = rail_of(p);
    if (!pending_[p]) {
      unexp_ |= 1u << r;
    } else {
      taken = p;
      pending_[p] = false;
      if (stop[p]) {
        if (claimed_[p]) {
          entry = IsnEntry();
          entry.cycle = cycle;
          entry.rail = claimed_rail_[p];
          entry.phase = p;
          entry.retire = true;
          have = true;
          claimed_[p] = false;
        }
        if (!temp_valid_[p]) temp_maybe_ |= 1u << r;
      } else {
        const int64_t i_cal = isn_cal(in.iadc_data, in.cal_offset[p], in.cal_gain[p]);
        const int64_t i_t = isn_temp(i_cal, temp_valid_[p], temp_[p], in.cfg[r].tc, in.cfg[r].tref);
        if (!temp_valid_[p]) temp_err_ |= 1u << r;
        entry = IsnEntry();
        entry.cycle = cycle;
        entry.rail = r;
        entry.phase = p;
        entry.mid = i_t;
        entry.ton = ton_[p];
        entry.de = de_[p];
        for (const FactorInputs& f : factors_[r]) {
          const uint32_t d = isn_duty(ton_[p], isn_factor_q(f.period));
          const int64_t avg = isn_avg(i_t, de_[p], d, isn_factor_a(f.vin, f.dac, f.vf));
          std::pair<uint32_t, int64_t> pair(d, avg);
          if (std::find(entry.allowed.begin(), entry.allowed.end(), pair) == entry.allowed.end())
            entry.allowed.push_back(pair);
        }
        have = true;
        claimed_[p] = true;
        claimed_rail_[p] = r;
      }
    }
  } else {
    for (int p = 0; p < phases_n_; p++) {
      if (!asks[p]) continue;
      entry = IsnEntry();
      entry.cycle = cycle;
      entry.rail = claimed_rail_[p];
      entry.phase = p;
      entry.retire = true;
      have = true;
      claimed_[p] = false;
      break;
    }
  }

  // Strobes: latch the pulse; a second strobe without a sample is an overrun
  for (int p = 0; p < phases_n_; p++) {
    if (!((in.istrobe >> p) & 1)) continue;
    const bool sample_now = in.iadc_ok && in.iadc_chan == p;
    if (pending_[p] && !sample_now) overrun_ |= 1u << rail_of(p);
    ton_[p] = in.strobe_ton[p];
    de_[p] = (in.strobe_de >> p) & 1;
    pending_[p] = true;
  }

  // Temperature, for samples from the next cycle
  if (in.tadc_ok && in.tadc_chan < phases_n_) {
    const int p = in.tadc_chan;
    if (in.tadc_data >= 1 && in.tadc_data <= 1022) {
      temp_[p] = in.tadc_data;
      temp_valid_[p] = true;
    } else {
      temp_valid_[p] = false;
    }
  }

  // Period starts since the last taken sample
  for (int p = 0; p < phases_n_; p++) {
    if (p == taken || ((in.skip >> p) & 1))
      count_[p] = 0;
    else if (in.period_start[rail_of(p)])
      count_[p] = std::min<uint32_t>(count_[p] + 1, 31);
  }
  return have;
}

// ---------------------------------------------------------------------------
// lvr_bal

int64_t bal_recip(uint32_t count) {
  if (count == 0) return 0;
  return (2 * 65536 / int64_t(count) + 1) / 2;
}

BalModel::BalModel(int rails, int phases) : rails_n_(rails), phases_n_(phases) { reset(); }

void BalModel::reset() {
  pipe_.clear();
  integ_sums_.clear();
  integ_.assign(phases_n_, 0);
  trim_.assign(phases_n_, 0);
  last_change_.assign(rails_n_, 0);
  changed_once_.assign(rails_n_, false);
  frozen_.assign(rails_n_, false);
  // the previous-cycle registers of the active set reset to zero
  have_prev_ = true;
  prev_active_ = prev_map_ = 0;
  updates = discarded = 0;
}

void BalModel::step(uint64_t cycle, const BalInputs& in) {
  auto rail_of = [&](int p) { return rails_n_ > 1 ? int((in.phase_map >> p) & 1) : 0; };

  // Freeze of each rail in this cycle
  if (have_prev_) {
    for (int p = 0; p < phases_n_; p++) {
      if (((in.active ^ prev_active_) >> p) & 1) {
        last_change_[rail_of(p)] = cycle;
        changed_once_[rail_of(p)] = true;
      }
    }
    if (in.phase_map != prev_map_)
      for (int r = 0; r < rails_n_; r++) {
        last_change_[r] = cycle;
        changed_once_[r] = true;
      }
  }
  prev_active_ = in.active;
  prev_map_ = in.phase_map;
  have_prev_ = true;
  for (int r = 0; r < rails_n_; r++) {
    bool f = in.nlt_hold[r] || in.respace[r] || (r < static_cast<int>(in.skipping.size()) && in.skipping[r]);
    for (int p = 0; p < phases_n_; p++)
      if (rail_of(p) == r && ((in.ramping >> p) & 1)) f = true;
    if (changed_once_[r] && cycle < last_change_[r] + kFreezeCycles) f = true;
    frozen_[r] = f;
  }

  // Integrator sums of this cycle, before its writes
  std::vector<int64_t> sums(rails_n_, 0);
  for (int p = 0; p < phases_n_; p++) sums[rail_of(p)] += integ_[p];
  integ_sums_.push_back(sums);
  while (integ_sums_.size() > 8) integ_sums_.pop_front();

  // New record
  if (in.isn_valid) {
    Record rec;
    rec.cycle = cycle;
    rec.rail = in.isn_rail;
    rec.phase = in.isn_phase;
    rec.retire = in.isn_retire;
    rec.avg = in.isn_avg;
    pipe_.push_back(rec);
  }

  std::vector<bool> clear(phases_n_);
  for (int p = 0; p < phases_n_; p++) {
    const int r = rail_of(p);
    clear[p] = !in.run[r] || !in.cfg[r].en;
  }

  for (Record& rec : pipe_) {
    const uint64_t age = cycle - rec.cycle;
    if (age == 2) {
      rec.total = in.total[rec.rail];
      rec.count = in.count[rec.rail];
      rec.cfg = in.cfg[rec.rail];
      // sums of cycle X - 2, four cycles back from this one
      if (integ_sums_.size() >= 5) rec.integ_sum = integ_sums_[integ_sums_.size() - 5][rec.rail];
    } else if (age == uint64_t(kDecide)) {
      if (rec.retire) {
        integ_[rec.phase] = 0;
        rec.clear_trim = true;
      } else if (frozen_[rec.rail] || !in.run[rec.rail] || !in.cfg[rec.rail].en || clear[rec.phase] ||
                 !(in.cfg[rec.rail] == rec.cfg)) {
        // a commit between the reads of X + 2 and X + 8 discards the record
        discarded++;
      } else {
        const int64_t m = std::min<uint32_t>(rec.cfg.limit, 2047);
        const int64_t mean = sat_s(asr(rec.total * bal_recip(rec.count) + 32768, 16), 16);
        const int64_t e = mean - rec.avg;
        const int64_t pterm = asr(int64_t(rec.cfg.kp) * e + 16, 5);
        const int64_t i_new =
            std::min<int64_t>(std::max<int64_t>(integ_[rec.phase] + int64_t(rec.cfg.ki) * e, -2048 * m), 2048 * m);
        integ_[rec.phase] = i_new;
        const int64_t common = asr(rec.integ_sum * bal_recip(rec.count) + 32768, 16);
        rec.new_trim = std::min<int64_t>(std::max<int64_t>(pterm + asr(i_new - common, 11), -m), m);
        rec.write_trim = true;
        updates++;
      }
    } else if (age > uint64_t(kDecide) && age < uint64_t(kTrimWrite)) {
      // a clear in the cycles after the decision cancels the trim write
      if (clear[rec.phase]) rec.write_trim = false;
    } else if (age == uint64_t(kTrimWrite)) {
      if (rec.clear_trim) trim_[rec.phase] = 0;
      else if (rec.write_trim) trim_[rec.phase] = rec.new_trim;
    }
  }
  while (!pipe_.empty() && cycle - pipe_.front().cycle >= uint64_t(kTrimWrite)) pipe_.erase(pipe_.begin());

  // A clear wins over a write in the same cycle
  for (int p = 0; p < phases_n_; p++) {
    if (clear[p]) {
      integ_[p] = 0;
      trim_[p] = 0;
    }
  }
}

// ---------------------------------------------------------------------------
// Cycle-by-cycle cap

uint32_t isn_cap_exact(const IsnCapInputs& in) {
  const int64_t v = 20 * int64_t(in.vin & 0xFFF) - int64_t(in.dac & 0x1FFF);
  if (in.i >= int64_t(in.limit)) return 0;
  if (v <= 0 || in.ind == 0) return 0xFFFF;
  const int64_t t = (int64_t(in.limit) - in.i) * int64_t(in.ind) * 200 / v;
  return uint32_t(std::min<int64_t>(t, 0xFFFF));
}

uint32_t isn_cap(const IsnCapInputs& in) {
  const int64_t v = 20 * int64_t(in.vin & 0xFFF) - int64_t(in.dac & 0x1FFF);
  const int64_t headroom = int64_t(in.limit) - in.i;
  if (headroom <= 0) return 0;
  if (v <= 0 || in.ind == 0) return 0xFFFF;

  const uint64_t n_full = uint64_t(headroom) * (200ull * in.ind);
  int b = 0;
  while ((v >> (b + 1)) != 0) ++b;
  int x = b - 11;
  int64_t m = 0;
  if (b >= 11) {
    m = v >> x;
    if (v & ((int64_t(1) << x) - 1)) ++m;
    if (m == 4096) {
      m = 2048;
      ++x;
    }
  } else {
    m = v << (11 - b);
  }
  const int64_t y0 = ff_seed(unsigned((m >> 5) & 0x3F));
  const int64_t r = (y0 * ((int64_t(1) << 31) - m * y0)) >> 30;
  const uint64_t r4 = uint64_t(r) >> 2;
  int top = 0;
  while ((n_full >> (top + 1)) != 0) ++top;
  const int q = std::max(0, top - 17);
  const uint64_t n = n_full >> q;
  const int shift = 28 + x - q;
  return uint32_t(std::min<uint64_t>((n * r4) >> shift, 0xFFFF));
}

uint32_t isn_cap_lowest(const IsnCapInputs& in) {
  const int64_t v = 20 * int64_t(in.vin & 0xFFF) - int64_t(in.dac & 0x1FFF);
  const int64_t headroom = int64_t(in.limit) - in.i;
  if (headroom <= 0) return 0;
  if (v <= 0 || in.ind == 0) return 0xFFFF;
  // T > 0.9994 min(t, 65535) - 1, with t exact
  const double t = double(headroom) * double(in.ind) * 200.0 / double(v);
  const double low = 0.9994 * std::min(t, 65535.0) - 1.0;
  return low <= 0 ? 0 : uint32_t(low) + 1;
}

}  // namespace lvr
