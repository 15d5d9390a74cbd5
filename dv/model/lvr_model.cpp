// Loire-VRC reference model: arithmetic and sequencing units
#include "lvr_model.h"

#include <algorithm>
#include <cmath>

namespace lvr {

int64_t sext(uint64_t value, int width) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  value &= mask;
  if (width < 64 && (value >> (width - 1)) & 1) return static_cast<int64_t>(value | ~mask);
  return static_cast<int64_t>(value);
}

int64_t sat_s(int64_t value, int width) {
  const int64_t hi = (int64_t(1) << (width - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (width - 1));
  return std::min(std::max(value, lo), hi);
}

int64_t sat_u(int64_t value, int width) {
  const int64_t hi = (int64_t(1) << width) - 1;
  return std::min(std::max(value, int64_t(0)), hi);
}

// Floor division by a power of two, also for negative values
int64_t asr(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -(((-value) + (int64_t(1) << shift) - 1) >> shift);
}

// ---------------------------------------------------------------------------
// Error front end

void EfeModel::reset() { *this = EfeModel(); }

EfeSample EfeModel::sample(int code, const EfeConfig& cfg) {
  EfeSample fresh;
  fresh.sat = (code == -256) || (code == 255);
  const int64_t y = int64_t(code - cfg.offset) * int64_t(cfg.gain);
  fresh.e = asr(y + 32, 6);

  const int distance = code > last_code_ ? code - last_code_ : last_code_ - code;
  if (cfg.threshold != 0 && have_last_ && distance > int(cfg.threshold) && replaced_ < cfg.max_replaced) {
    EfeSample again = last_out_;
    again.outlier = true;
    replaced_++;
    outlier_count_++;
    last_out_ = again;
    return again;
  }

  have_last_ = true;
  last_code_ = code;
  replaced_ = 0;
  last_out_ = fresh;
  return fresh;
}

// ---------------------------------------------------------------------------
// Compensator

static constexpr uint32_t kPoleMax = 0x1F800;

CoefSet effective_set(const Bank& bank, int count, int bank_index) {
  CoefSet set;
  const int k = std::max(count, 1) - 1;
  const int64_t gain = (k < int(bank.gs.size())) ? int64_t(bank.gs[k]) : 0x400;
  auto scale = [gain](int64_t coef) { return sat_s(asr(coef * gain + 512, 10), 18); };
  set.kp = scale(bank.kp);
  set.ki = scale(bank.ki);
  set.kd = scale(bank.kd);
  set.pole = std::min(bank.pole, kPoleMax);
  set.int_max = bank.int_max;
  set.int_min = bank.int_min;
  set.u_max = bank.u_max;
  set.u_min = bank.u_min;
  set.bank = bank_index;
  set.count = count;
  return set;
}

CoefSet dcm_set(const Bank& bank, int count, int bank_index) {
  CoefSet set = effective_set(bank, count, bank_index);
  set.kp = bank.kp_dcm;
  set.ki = bank.ki_dcm;
  set.kd = bank.kd_dcm;
  set.dcm = true;
  return set;
}

CompRecord comp_step(CompState& st, const CompContext& ctx) {
  CompRecord rec;
  rec.rail = ctx.rail;
  rec.cycle = ctx.boundary + kCompLatency;
  rec.commit = ctx.commit;
  rec.swap = ctx.swap;
  rec.run = ctx.run;
  if (!ctx.run) {
    st = CompState();
    return rec;
  }

  const CoefSet& c = ctx.set;
  bool nonlinear = false;

  // Context error with the injection
  const int64_t e_sum = ctx.e + ctx.inj;
  const int64_t e = sat_s(e_sum, 18);
  const bool esat = e != e_sum;

  // Preset of the applied mode on a start and on every change of mode
  bool preset = false;
  // A continuous preset adds the path drop except on a start, which begins
  // from an output that carries no current yet.
  const bool first = ctx.start || !st.started;
  int64_t preset_value = comp_preset(ctx.dac);
  if (ctx.dcm) preset_value = int64_t(ctx.dcm_u) << 12;
  else if (!first) preset_value += int64_t(ctx.dcm_drop_u) << 12;
  if (first) {
    st = CompState();
    st.e_prev = e;
    st.dac_prev = ctx.dac;
    st.started = true;
    preset = true;
    rec.start = true;
    rec.preset_u = uint32_t((preset_value + 2048) >> 12);
  } else if (st.fill_pending) {
    preset_value = int64_t(st.fill_u) << 12;
    preset = true;
  } else if (ctx.ramp_end && ctx.dcm) {
    preset_value = int64_t(ctx.dcm_load_u) << 12;
    preset = true;
    rec.fill = true;
    rec.preset_u = ctx.dcm_load_u;
  } else if (st.dcm_prev != ctx.dcm || (st.de_prev && !ctx.de_request)) {
    preset = true;
    rec.fill = true;
    rec.preset_u = uint32_t((preset_value + 2048) >> 12);
  }

  // Difference
  const int64_t diff = e - st.e_prev;
  const int64_t dlt = sat_s(diff, 18);
  rec.dsat = (dlt != diff) || esat;
  nonlinear |= rec.dsat;

  // Derivative state: two passes over D
  const int64_t pole = std::min(c.pole, kPoleMax);
  const int64_t d_low = st.dstate & 0x1FFFF;
  const int64_t d_high = asr(st.dstate, 17);
  const int64_t a = pole * d_low;
  const int64_t dp = asr(a, 17) + pole * d_high;
  const int64_t d_sum = dp + c.kd * dlt;
  const int64_t d_new = sat_s(d_sum, 35);
  nonlinear |= (d_new != d_sum);

  // Integrator with conditional integration. A preset replaces I and makes
  // the previous clamp flags count as clear. Without a preset, the DAC
  // code's motion since the previous run sample is fed forward while the
  // rail is out of diode emulation.
  const int64_t q = c.ki * e;
  const int64_t feed =
      (preset || ctx.de_request) ? 0 : (int64_t(ctx.dac & 0x1FFF) - int64_t(st.dac_prev & 0x1FFF)) * kPresetPerCode;
  const int64_t i_start = preset ? preset_value : st.integ + feed;
  st.fill_pending = false;
  nonlinear |= (i_start != st.integ);
  rec.feed = feed;
  const bool was_hi = st.clamp_hi && !preset;
  const bool was_lo = st.clamp_lo && !preset;
  const bool freeze = ctx.hold || ((was_hi || ctx.capped) && q > 0) || (was_lo && q < 0);
  int64_t i_c = i_start;
  if (!freeze) {
    const int64_t i_sum = i_start + q;
    i_c = sat_s(i_sum, 40);
    nonlinear |= (i_c != i_sum);
  } else if (q != 0) {
    nonlinear = true;
  }
  // The upper limit follows the output's upper clamp, and wins when the
  // limits cross
  const int64_t u_hi = std::min<int64_t>(c.u_max, ctx.ceiling);
  const int64_t i_hi = std::min<int64_t>(c.int_max, u_hi) * 4096;
  const int64_t i_new = std::min(std::max(i_c, c.int_min * 4096), i_hi);
  nonlinear |= (i_new != i_c);

  // Output
  const int64_t pd_sum = c.kp * e + d_new;
  const int64_t pd = sat_s(pd_sum, 40);
  const int64_t y_sum = pd + i_new;
  const int64_t y = sat_s(y_sum, 40);
  nonlinear |= (pd != pd_sum) || (y != y_sum);
  const int64_t u_raw = asr(y + 2048, 12);
  const int64_t u = std::min(std::max(u_raw, int64_t(c.u_min)), u_hi);
  rec.clamp_hi = u_raw > u_hi;
  rec.clamp_lo = u_raw < int64_t(c.u_min);
  nonlinear |= rec.clamp_hi || rec.clamp_lo;
  rec.u = uint32_t(u);
  rec.u_raw = u_raw;
  rec.nonlinear = nonlinear;
  rec.preset = preset;
  rec.integ = i_new;

  st.e_prev = e;
  st.dac_prev = ctx.dac;
  st.dstate = d_new;
  st.integ = i_new;
  st.clamp_hi = rec.clamp_hi;
  st.clamp_lo = rec.clamp_lo;
  st.dcm_prev = ctx.dcm;
  st.de_prev = ctx.de_request;
  return rec;
}

void CompRunTracker::reset() { *this = CompRunTracker(); }

void CompRunTracker::level(uint64_t cycle, bool run_level) {
  if (run_level && !level_) {
    start_cycle_ = cycle;
    fresh_ = true;
  }
  level_ = run_level;
}

void CompRunTracker::sample(uint64_t cycle, int64_t e) {
  if (pending_) overruns_++;
  pending_ = true;
  pending_e_ = e;
  pending_at_ = cycle;
}

CompRunTracker::Taken CompRunTracker::take(uint64_t boundary) {
  (void)boundary;
  Taken t;
  if (!pending_) return t;
  t.have = true;
  t.e = pending_e_;
  t.arrival = pending_at_;
  t.run = level_ && pending_at_ >= start_cycle_;
  if (t.run) {
    t.start = fresh_;
    fresh_ = false;
  }
  pending_ = false;
  return t;
}

// ---------------------------------------------------------------------------
// Feed-forward

uint32_t ff_seed(unsigned index) {
  const uint64_t d = 2048 + 32 * uint64_t(index) + 16;
  return uint32_t(((uint64_t(1) << 31) + d) / (2 * d));
}

uint32_t ff_recip(uint32_t vin_code) {
  uint32_t v = std::max<uint32_t>(vin_code & 0xFFF, 256);
  unsigned n = 0;
  while (!((v << n) & 0x800)) n++;
  const int64_t m = int64_t(v) << n;
  const int64_t y0 = ff_seed(unsigned((m >> 5) & 0x3F));
  const int64_t y1 = asr(y0 * ((int64_t(1) << 31) - m * y0), 30);
  return uint32_t(y1 << n);
}

uint32_t ff_scale(uint32_t period, uint32_t recip) {
  return uint32_t(sat_u(int64_t((uint64_t(period) * recip * 25) >> 14), 24));
}

uint32_t ff_ton(uint32_t u, uint32_t scale) {
  return uint32_t(sat_u(int64_t((uint64_t(u) * scale) >> 18), 20));
}

uint32_t ff_ceiling(uint32_t vin_code, uint32_t dmax) {
  return uint32_t(sat_u(int64_t((uint64_t(vin_code) * dmax * 5243) >> 16), 18));
}

void FfRail::reset() { *this = FfRail(); }

void FfRail::vin(uint64_t cycle, uint32_t code) {
  vin_before_ = have_vin_ ? vin_now_ : 0;
  vin_now_ = code;
  vin_at_ = cycle;
  have_vin_ = true;
}

void FfRail::commit(const FfConfig& cfg) {
  if (ff_filter_log2(cfg.filt) != ff_filter_log2(cfg_.filt)) length_changed_ = true;
  cfg_ = cfg;
  cfg_.period = pwm_taken_period(cfg.period);
}

void FfRail::fill(uint32_t value) {
  fill_pending_ = true;
  fill_value_ = value;
}

uint32_t FfRail::filter(uint32_t u, bool run, bool start, uint32_t preset) {
  if (!run) return 0;
  const int k = ff_filter_log2(cfg_.filt);
  const int length = 1 << k;

  // Fill value by priority: start, fill port, length change
  bool fill = true;
  uint32_t value = 0;
  if (start)
    value = preset;
  else if (fill_pending_)
    value = fill_value_;
  else if (length_changed_)
    value = u;
  else
    fill = false;
  if (fill) {
    for (uint32_t& h : history_) h = value;
    fill_pending_ = false;
  }
  length_changed_ = false;

  uint64_t sum = u + uint64_t(length >> 1);
  for (int j = 0; j < length - 1; ++j) sum += history_[j];
  for (int j = kHistoryDepth - 1; j > 0; --j) history_[j] = history_[j - 1];
  history_[0] = u;
  return uint32_t(sum >> k);
}

std::vector<uint32_t> FfRail::ton(uint64_t cycle, uint32_t u_record, bool run, bool start, uint32_t preset) {
  const uint32_t u = filter(u_record, run, start, preset);
  std::vector<uint32_t> out;
  if (!cfg_.enable) {
    out.push_back(ff_ton(u, ff_scale(cfg_.period, cfg_.recip)));
    return out;
  }
  out.push_back(ff_ton(u, ff_scale(cfg_.period, ff_recip(vin_now_))));
  if (vin_settling(cycle)) {
    const uint32_t old = ff_ton(u, ff_scale(cfg_.period, ff_recip(vin_before_)));
    if (old != out[0]) out.push_back(old);
  }
  return out;
}

uint32_t FfRail::ceiling() const { return have_vin_ ? ff_ceiling(vin_now_, cfg_.dmax) : 0; }

// ---------------------------------------------------------------------------
// Reference generator

static constexpr int kParkInterval = 64;
static constexpr uint32_t kDacMax = 8191;
static constexpr int kTrimW = 12;
static constexpr int64_t kDownBand = 32;  // 1 mV in calibrated error units

static int64_t ref_target(const RefConfig& cfg) {
  int64_t margin = 0;
  if (cfg.margin_sel == 1) margin = cfg.margin_hi;
  if (cfg.margin_sel == 2) margin = -int64_t(cfg.margin_lo);
  return std::min<int64_t>(std::max<int64_t>((int64_t(cfg.setpoint) + margin) * 256, 0), int64_t(kDacMax) << 8);
}

void RefModel::reset() { *this = RefModel(); }

void RefModel::start() {
  ramp_ = 0;
  dac_mode_ = DAC_NONE;
  out_.prebias = true;
  out_.de = true;
  out_.abs_check = false;
  out_.state = REF_PARK;
  park_count_ = 0;
  ramp_samples_ = 0;
  out_.ss_done = false;
  out_.stop_done = false;
  out_.down = false;
}

void RefModel::start(const RefConfig& cfg) {
  start();
  out_.dac = cfg.ov_abs & kDacMax;
}

void RefModel::update_flags(const RefConfig& cfg) {
  const bool above = out_.state == REF_REG && int64_t(ramp_) > ref_target(cfg);
  if (out_.state != REF_REG) out_.down_hold = false;
  if (above) out_.down_hold = true;
  out_.ss_done = out_.state == REF_REG || out_.state == REF_STOP;
  out_.stop_done = out_.state == REF_STOP && ramp_ == 0;
  out_.down = out_.state == REF_STOP || above || (out_.state == REF_REG && out_.down_hold);
}

void RefModel::update_dac(const RefConfig& cfg, bool hysteresis) {
  const int64_t trim = sext(uint64_t(cfg.trim), kTrimW);
  const int64_t x = std::min<int64_t>(std::max<int64_t>((ramp_ >> 4) + trim - cfg.droop, 0), int64_t(kDacMax) * 16);
  const int64_t h = std::min<uint32_t>(cfg.hyst, 7);
  const int64_t diff = x - 16 * int64_t(out_.dac);
  if (!hysteresis || (diff < 0 ? -diff : diff) > 8 + h)
    out_.dac = uint32_t(std::min<int64_t>((x + 8) >> 4, kDacMax));
}

bool RefModel::apply_dac(const RefConfig& cfg) {
  const int mode = dac_mode_;
  dac_mode_ = DAC_NONE;
  if (mode == DAC_HYST) update_dac(cfg, true);
  else if (mode == DAC_DIRECT) update_dac(cfg, false);
  else if (mode == DAC_OV_ABS) dac_mode_ = DAC_OV_ABS_LATE;
  else if (mode == DAC_OV_ABS_LATE) out_.dac = cfg.ov_abs & kDacMax;
  return mode != DAC_NONE;
}

bool RefModel::sequencer(int rail_state, bool start_pulse, const RefConfig& cfg) {
  bool applied = false;
  if (start_pulse) {
    start(cfg);
    applied = true;
  } else if ((rail_state == RAIL_OFF || rail_state == RAIL_LATCHED) && out_.state != REF_IDLE) {
    out_ = RefOut();
    ramp_ = 0;
    dac_mode_ = DAC_NONE;
    applied = true;
  } else if ((rail_state == RAIL_SHUTDOWN || rail_state == RAIL_WAIT) && out_.state != REF_HOLD) {
    out_.state = REF_HOLD;
    out_.abs_check = false;
    applied = true;
  } else if (rail_state == RAIL_SOFTSTOP &&
             (out_.state == REF_PARK || out_.state == REF_RAMP || out_.state == REF_REG)) {
    out_.state = REF_STOP;
    out_.de = false;
    out_.abs_check = false;
    applied = true;
  }
  if (applied) {
    update_flags(cfg);
  } else if (out_.state == REF_REG && int64_t(ramp_) > ref_target(cfg)) {
    // The down hold is set in every cycle in REG with the ramp above the
    // target, so a target that drops between samples sets it before the
    // sample that moves the ramp, even when that sample lands on the target
    update_flags(cfg);
  }
  return applied;
}

int64_t ref_target_of(const RefConfig& cfg) { return ref_target(cfg); }

bool RefSlewModel::step(int state, uint32_t ramp, int64_t target, int trim, bool sample, int64_t err, bool sat,
                        bool event, int next_state) {
  const bool reg = state == REF_REG;
  const bool moving = reg && int64_t(ramp) != target;
  const bool slew = reg && (moving || hold_);

  // setting wins over clearing
  const bool trim_step = reg && have_trim_ && trim != trim_before_;
  const bool enters = !reg && next_state == REF_REG;
  bool clear = !reg || event;
  if (sample && reg && !moving && hold_) {
    ++count_;
    if ((!sat && err >= -kDownBand && err <= kDownBand) || count_ >= 64) clear = true;
  }
  if (moving || trim_step || enters) {
    hold_ = true;
    count_ = 0;
  } else if (clear) {
    hold_ = false;
  }
  trim_before_ = trim;
  have_trim_ = true;
  return slew;
}

RefOut RefModel::sample(int64_t efe_err, bool efe_sat, int rail_state, const RefConfig& cfg) {
  if (sequencer(rail_state, false, cfg)) return out_;
  const int64_t target = ref_target(cfg);

  switch (out_.state) {
    case REF_PARK:
      park_count_++;
      if (park_count_ == 1) {
        out_.abs_check = true;
      } else if (park_count_ == 2) {
        out_.abs_check = false;
        dac_mode_ = DAC_DIRECT;
      } else {
        out_.state = REF_RAMP;
        park_count_ = 0;
        ramp_samples_ = 0;
      }
      break;
    case REF_RAMP: {
      if (out_.prebias && efe_err >= 0) out_.prebias = false;
      bool park = false;
      if (target <= int64_t(ramp_) + cfg.ss_slew) {
        ramp_ = uint32_t(std::max<int64_t>(target, ramp_));
        out_.state = REF_REG;
        out_.prebias = false;
        out_.de = false;
      } else {
        ramp_ += cfg.ss_slew;
        ramp_samples_++;
        if (out_.prebias && ramp_samples_ >= kParkInterval) park = true;
      }
      if (park) {
        out_.state = REF_PARK;
        park_count_ = 0;
        ramp_samples_ = 0;
        dac_mode_ = DAC_OV_ABS;
      } else {
        dac_mode_ = DAC_HYST;
      }
      break;
    }
    case REF_REG: {
      const int64_t r = ramp_;
      // the down hold ends with a sample near the reference once the ramp
      // has stopped above the output
      if (r <= target && !efe_sat && efe_err >= -kDownBand && efe_err <= kDownBand) out_.down_hold = false;
      if (r < target)
        ramp_ = uint32_t(std::min<int64_t>(r + cfg.slew, target));
      else if (r > target)
        ramp_ = uint32_t(std::max<int64_t>(r - cfg.slew, target));
      dac_mode_ = DAC_HYST;
      break;
    }
    case REF_STOP:
      ramp_ = uint32_t(std::max<int64_t>(int64_t(ramp_) - cfg.ss_slew, 0));
      dac_mode_ = DAC_HYST;
      break;
    default:
      break;
  }
  update_flags(cfg);
  return out_;
}

// ---------------------------------------------------------------------------
// Light load

double light_ccm_on_time(const StagePoint& p) { return p.vin > 0.0 ? p.vout / p.vin * p.period : 0.0; }

// Triangle of height h = (Vin - Vout) t / L falling at (Vout + VF) / L:
// I = h / 2 (t + t_fall) / T, so I = t^2 (Vin - Vout)(Vin + VF) / (2 L T (Vout + VF))
// Longest on-time whose freewheel ends within the period
static double light_boundary_on_time(const StagePoint& p) { return p.period * (p.vout + p.vf) / (p.vin + p.vf); }

double light_dcm_on_time(const StagePoint& p, double phase_current) {
  const double rise = p.vin - p.vout;
  if (rise <= 0.0 || phase_current <= 0.0) return 0.0;
  const double t2 = 2.0 * p.inductance * p.period * phase_current * (p.vout + p.vf) / (rise * (p.vin + p.vf));
  return std::min(std::sqrt(t2), light_boundary_on_time(p));
}

double light_ripple(const StagePoint& p, double on_time) { return (p.vin - p.vout) * on_time / p.inductance; }

double light_critical_current(const StagePoint& p) { return 0.5 * light_ripple(p, light_boundary_on_time(p)); }

double light_command(const StagePoint& p, double on_time) {
  return p.period > 0.0 ? on_time * p.vin / p.period * 16384.0 : 0.0;
}

ModeAllowed light_mode_allowed(bool de_request, double phase_current, double half_ripple) {
  ModeAllowed m;
  if (!de_request) return m;
  // The band of the specification (enter below 1/2, leave above 13/16 of
  // half the ripple), widened by a quarter either way because the plant's
  // current stands in for the design's filtered reading
  m.dcm = phase_current <= 0.0 || phase_current < 1.25 * (13.0 / 16.0) * half_ripple;
  m.ccm = phase_current > 0.75 * 0.5 * half_ripple;
  return m;
}

int64_t dcm_filter_step(int64_t filtered, int64_t current) {
  const int64_t i = std::min<int64_t>(std::max<int64_t>(current, 0), 65535);
  const int64_t x = (i << 8) - filtered;
  return filtered + (x >= 0 ? asr(x, 2) : asr(x, 6));
}

static uint64_t isqrt(uint64_t z) {
  uint64_t t = static_cast<uint64_t>(std::sqrt(static_cast<double>(z)));
  while (t * t > z) --t;
  while ((t + 1) * (t + 1) <= z) ++t;
  return t;
}

DcmResult dcm_visit(const DcmOperands& o, bool light_before) {
  using wide = unsigned __int128;
  DcmResult r;
  const int64_t a1 = 20 * int64_t(o.vin) + o.vf;
  const int64_t a2 = 20 * int64_t(o.vin) - o.dac;
  const wide w = wide(6400) * o.inductance * o.current;
  const uint64_t t = std::max(o.ton, o.min_on);
  const wide h = a2 > 0 ? wide(o.count) * uint64_t(a2) * t : 0;
  if (a2 <= 0) r.light = false;
  else if (o.current == 0 || 2 * w < h) r.light = true;
  else if (o.ton >= o.min_on && 16 * w > 13 * h) r.light = false;
  else if (o.ton < o.min_on && w > 2 * h) r.light = false;
  else r.light = light_before;

  if (a2 <= 0 || a1 <= 0 || o.scale == 0) return r;
  const wide d = wide(o.count) * uint64_t(a1) * uint64_t(a2);
  const wide limit = (wide(1) << 40) - 1;
  auto pass = [&](uint32_t current, uint64_t& z, uint64_t& t) {
    const wide n = wide(25) * o.inductance * current * o.period * (uint64_t(o.dac) + o.vf);
    z = static_cast<uint64_t>(std::min<wide>((n << 17) / d, limit));
    t = isqrt(z);
    return t >= o.scale ? (1u << 18) - 1 : static_cast<uint32_t>((t << 18) / o.scale);
  };
  r.command = pass(o.current, r.z, r.t);
  uint64_t z_load = 0, t_load = 0;
  r.load_command = pass(o.load, z_load, t_load);
  return r;
}

std::vector<SkipRail::Decision> SkipRail::step(uint64_t cycle, bool may_switch, bool below, uint32_t command,
                                                uint32_t m) {
  std::vector<Decision> out;
  if (may_switch && !asks_.empty()) {
    auto first = std::min_element(asks_.begin(), asks_.end(),
                                  [](const Ask& x, const Ask& y) { return x.phase < y.phase; });
    const int64_t s = acc_ + (below ? command : m);
    Decision d;
    d.phase = first->phase;
    d.pulse = s >= int64_t(m);
    acc_ = d.pulse ? s - m : s;
    out.push_back(d);
    asks_.erase(first);
  } else if (!may_switch) {
    acc_ = m / 2;
  }
  for (auto it = asks_.begin(); it != asks_.end();) {
    if (it->since + 3 > cycle) {
      ++it;
      continue;
    }
    Decision d;
    d.phase = it->phase;
    d.expired = true;
    out.push_back(d);
    it = asks_.erase(it);
  }
  return out;
}

// ---------------------------------------------------------------------------
// PWM pulse rules

uint32_t pwm_request(uint32_t ton, uint32_t& acc) {
  const uint32_t s = (ton & 0xF) + acc;
  acc = s & 0xF;
  return (ton >> 4) + (s >= 16 ? 1 : 0);
}

uint32_t pwm_max_on(uint32_t dmax, uint32_t length) { return uint32_t((uint64_t(dmax) * length * 32) >> 10); }

uint32_t pwm_guard_on(uint32_t request, uint32_t min_on, uint32_t dmax, uint32_t length) {
  if (request == 0) return 0;
  const uint32_t on = std::max(request, min_on);
  return std::min(on, pwm_max_on(dmax, length));
}

uint32_t pwm_strobe_offset(uint32_t on) { return on < 64 ? 0 : (on + 32) / 64; }

void PulseGuardChecker::configure(uint32_t min_on, uint32_t min_off, uint32_t dmax) {
  min_on_ = min_on;
  min_off_ = min_off;
  dmax_ = dmax;
}

void PulseGuardChecker::period_start(uint64_t t32) {
  if (high_) on_in_period_ += t32 - std::max(last_rise_, period_at_);
  if (have_period_) {
    const uint64_t length = (t32 - period_at_) / 32;
    if (on_in_period_ > pwm_max_on(dmax_, uint32_t(length)))
      errors_.push_back("on-time " + std::to_string(on_in_period_) + " over the limit of a " +
                        std::to_string(length) + "-cycle period at t32=" + std::to_string(t32));
  }
  have_period_ = true;
  period_at_ = t32;
  on_in_period_ = 0;
}

void PulseGuardChecker::rise(uint64_t t32) {
  if (have_fall_ && t32 - last_fall_ < min_off_)
    errors_.push_back("off-time " + std::to_string(t32 - last_fall_) + " below minimum at t32=" + std::to_string(t32));
  high_ = true;
  last_rise_ = t32;
}

void PulseGuardChecker::fall(uint64_t t32) {
  if (!high_) return;
  if (t32 - last_rise_ < min_on_)
    errors_.push_back("on-time " + std::to_string(t32 - last_rise_) + " below minimum at t32=" + std::to_string(t32));
  on_in_period_ += t32 - (have_period_ ? std::max(last_rise_, period_at_) : last_rise_);
  high_ = false;
  have_fall_ = true;
  last_fall_ = t32;
}

}  // namespace lvr
