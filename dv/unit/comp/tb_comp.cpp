// lvr_comp unit testbench
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlvr_comp.h"
#include "lvr_model.h"
#include "../vl_bits.h"

using namespace lvr;

#ifndef TB_RAILS
#define TB_RAILS 1
#endif
#ifndef TB_PHASES
#define TB_PHASES 6
#endif
#ifndef TB_BUILD
#define TB_BUILD "small"
#endif

static constexpr int kRails = TB_RAILS;
static constexpr int kPhases = TB_PHASES;
static const std::string kBuild = TB_BUILD;

// Configuration bus layout of a bank
static constexpr int kBankW = 202;
static constexpr int kGsW = 12;
static constexpr int kCountW = 5;
static constexpr int kUW = 18;
static constexpr int kErrW = 18;
static constexpr int kDacW = 13;
static constexpr int kCfgPwmW = 50;
static constexpr int kDeEnBit = 49;
static constexpr int kSamplePeriod = 16;
static constexpr int kMaxWait = 5;
static constexpr int kWindow = 5;
// A phase-count change must be in use at every boundary this many cycles later
static constexpr uint64_t kScalerBound = 32;
static constexpr uint64_t kSwapReadyBound = 32;

// ---------------------------------------------------------------------------

struct Expected {
  int rail = 0;
  uint64_t boundary = 0;
  CompRunTracker::Taken taken;
  bool hold = false;
  bool commit = false;
  bool swap = false;
  uint32_t dac = 0;
  int64_t inj = 0;
  bool de_request = false;
  bool dcm = false;  // discontinuous mode: the request and dcm_light
  uint32_t dcm_u = 0;
  bool capped = false;
  int bank = 0;
  std::vector<int> counts;
  int count_now = 0;
  bool fill = false;  // the sample takes a pending hand-back fill
  uint32_t fill_u = 0;
  bool ramp = false;  // the sample takes a pending end of a ramp
  uint32_t load_u = 0;
};

struct TraceRecord {
  int64_t e;
  uint32_t u;
  bool linear;
};

struct Segment {
  int id = 0;
  CoefSet set;
  std::vector<TraceRecord> records;
};

class Tb {
 public:
  Tb() : top_(new Vlvr_comp(&context_)) {
    banks_.assign(kRails, std::array<Bank, 2>());
    for (auto& pair : banks_)
      for (auto& bank : pair) bank.gs.assign(kPhases, 0x400);
    clear_inputs();
  }
  ~Tb() {
    top_->final();
    delete top_;
  }

  // Test-visible inputs
  std::vector<std::array<Bank, 2>> banks_;
  int active_[kRails] = {};
  bool swap_pending_[kRails] = {};
  bool commit_armed_[kRails] = {};
  int count_[kRails] = {};
  bool hold_[kRails] = {};
  uint32_t ceiling_[kRails] = {};
  bool run_[kRails] = {};
  bool prebias_[kRails] = {};
  uint32_t dac_[kRails] = {};
  bool de_[kRails] = {};
  bool down_[kRails] = {};
  bool de_en_[kRails] = {};
  bool light_[kRails] = {};     // dcm_light
  uint32_t dcm_u_[kRails] = {};
  bool capped_[kRails] = {};    // pwm_capped
  int64_t inj_[kRails] = {};  // tel_inj, signed
  bool fill_pulse_[kRails] = {};  // nlt_fill for the next cycle only
  uint32_t fill_u_[kRails] = {};
  bool ramp_pulse_[kRails] = {};  // ref_ramp_end for the next cycle only
  uint32_t load_u_[kRails] = {};  // dcm_load_u
  uint64_t pwm_other_[kRails] = {};  // PWM bus bits below DE_EN, ignored by lvr_comp
  bool efe_valid_ = false;
  int efe_rail_ = 0;
  int64_t efe_err_ = 0;

  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;
  std::vector<CompRecord> records_[kRails];  // model records that matched or were expected
  std::vector<uint32_t> rtl_u_[kRails];
  std::vector<bool> rtl_run_[kRails];
  // The record's sample takes a fill by the rule of the specification, and
  // its value, from the bench's own tracking of the fill pulses
  std::vector<bool> expect_fill_[kRails];
  std::vector<uint32_t> expect_fill_u_[kRails];
  std::vector<uint64_t> boundaries_[kRails];
  std::vector<uint64_t> swap_taken_at_[kRails];
  unsigned dsat_rtl_[kRails] = {}, dsat_model_[kRails] = {};
  unsigned overrun_rtl_[kRails] = {};
  unsigned presets_[kRails] = {};
  unsigned ramp_presets_[kRails] = {};
  int max_wait_ = -1, min_wait_ = 100;
  unsigned latency_errors_ = 0;
  unsigned checked_records_ = 0;
  uint64_t max_swap_ready_latency_ = 0;
  Segment* segment_[kRails] = {};

  void clear_inputs() {
    for (int r = 0; r < kRails; r++) {
      active_[r] = 0;
      swap_pending_[r] = false;
      commit_armed_[r] = false;
      count_[r] = kPhases;
      hold_[r] = false;
      ceiling_[r] = 0x3FFFF;
      run_[r] = false;
      prebias_[r] = false;
      dac_[r] = 0;
      de_[r] = false;
      down_[r] = false;
      de_en_[r] = false;
      light_[r] = false;
      dcm_u_[r] = 0;
      capped_[r] = false;
      inj_[r] = 0;
      pwm_other_[r] = 0;
      fill_pulse_[r] = false;
      fill_u_[r] = 0;
      ramp_pulse_[r] = false;
      load_u_[r] = 0;
    }
    efe_valid_ = false;
  }

  void error(const std::string& text) {
    if (errors_.size() < 2000) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  }

  void reset() {
    top_->rst_n = 0;
    for (int i = 0; i < 4; i++) tick_raw();
    top_->rst_n = 1;
    for (int r = 0; r < kRails; r++) {
      hyps_[r].assign(1, Hypothesis());
      hyps_[r].front().used = count_[r];
      tracker_[r].reset();
      last_count_[r] = count_[r];
      count_before_[r] = count_[r];
      count_seen_[r].clear();
      ready_prev_[r] = false;
      swap_request_at_[r] = 0;
      flag_check_at_[r] = 0;
      ceiling_hist_[r].clear();
      fill_pend_[r] = false;
      fill_pend_u_[r] = 0;
      ramp_pend_[r] = false;
    }
    expected_.clear();
    last_boundary_any_ = 0;
    have_boundary_any_ = false;
  }

  void request_swap(int r) {
    if (!swap_pending_[r]) swap_request_at_[r] = cycle_;
    swap_pending_[r] = true;
  }

  void sample(int r, int64_t e) {
    efe_valid_ = true;
    efe_rail_ = r;
    efe_err_ = e;
  }

  // One clock cycle with checks
  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    efe_valid_ = false;
    for (int r = 0; r < kRails; r++) fill_pulse_[r] = false;
    for (int r = 0; r < kRails; r++) ramp_pulse_[r] = false;
  }

  void finish() {
    for (int i = 0; i < 40; i++) tick();
    for (const auto& x : expected_) error("record of rail " + std::to_string(x.rail) + " for boundary " +
                                          std::to_string(x.boundary) + " never appeared");
    expected_.clear();
    for (int r = 0; r < kRails; r++) {
      if (dsat_rtl_[r] != dsat_model_[r])
        error("rail " + std::to_string(r) + " comp_dsat pulses " + std::to_string(dsat_rtl_[r]) + ", model " +
              std::to_string(dsat_model_[r]));
      if (overrun_rtl_[r] != tracker_[r].overruns())
        error("rail " + std::to_string(r) + " comp_overrun pulses " + std::to_string(overrun_rtl_[r]) + ", model " +
              std::to_string(tracker_[r].overruns()));
    }
  }


 private:
  void tick_raw() {
    drive();
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  void drive() {
    top_->efe_valid = efe_valid_;
    top_->efe_rail = efe_valid_ ? efe_rail_ : 0;
    top_->efe_err = uint32_t(efe_err_) & ((1u << kErrW) - 1);
    for (int r = 0; r < kRails; r++) {
      for (int b = 0; b < 2; b++) {
        const Bank& bank = banks_[r][b];
        const int base = (2 * r + b) * kBankW;
        put_bits(top_->reg_bank, base + 0, 18, uint64_t(bank.kp) & 0x3FFFF);
        put_bits(top_->reg_bank, base + 18, 18, uint64_t(bank.ki) & 0x3FFFF);
        put_bits(top_->reg_bank, base + 36, 18, uint64_t(bank.kd) & 0x3FFFF);
        put_bits(top_->reg_bank, base + 54, 18, bank.pole & 0x3FFFF);
        put_bits(top_->reg_bank, base + 72, 20, uint64_t(bank.int_max) & 0xFFFFF);
        put_bits(top_->reg_bank, base + 92, 20, uint64_t(bank.int_min) & 0xFFFFF);
        put_bits(top_->reg_bank, base + 112, 18, bank.u_max & 0x3FFFF);
        put_bits(top_->reg_bank, base + 130, 18, bank.u_min & 0x3FFFF);
        put_bits(top_->reg_bank, base + 148, 18, uint64_t(bank.kp_dcm) & 0x3FFFF);
        put_bits(top_->reg_bank, base + 166, 18, uint64_t(bank.ki_dcm) & 0x3FFFF);
        put_bits(top_->reg_bank, base + 184, 18, uint64_t(bank.kd_dcm) & 0x3FFFF);
        for (int k = 0; k < kPhases; k++)
          put_bits(top_->reg_bank_gs, ((2 * r + b) * kPhases + k) * kGsW, kGsW, bank.gs[k] & 0xFFF);
      }
      put_bits(top_->reg_active_bank, r, 1, active_[r]);
      put_bits(top_->reg_swap_pending, r, 1, swap_pending_[r]);
      put_bits(top_->reg_commit_armed, r, 1, commit_armed_[r]);
      put_bits(top_->phm_count, r * kCountW, kCountW, count_[r]);
      put_bits(top_->nlt_hold, r, 1, hold_[r]);
      put_bits(top_->ff_ceiling, r * kUW, kUW, ceiling_[r]);
      put_bits(top_->prot_run, r, 1, run_[r]);
      put_bits(top_->ref_prebias, r, 1, prebias_[r]);
      put_bits(top_->ref_dac, r * kDacW, kDacW, dac_[r]);
      put_bits(top_->ref_de, r, 1, de_[r]);
      put_bits(top_->ref_down, r, 1, down_[r]);
      put_bits(top_->reg_cfg_pwm, r * kCfgPwmW, kDeEnBit, pwm_other_[r]);
      put_bits(top_->reg_cfg_pwm, r * kCfgPwmW + kDeEnBit, 1, de_en_[r]);
      put_bits(top_->tel_inj, r * kErrW, kErrW, uint64_t(inj_[r]) & ((1u << kErrW) - 1));
      put_bits(top_->nlt_fill, r, 1, fill_pulse_[r]);
      put_bits(top_->nlt_fill_u, r * kUW, kUW, fill_u_[r]);
      put_bits(top_->dcm_light, r, 1, light_[r]);
      put_bits(top_->dcm_u, r * kUW, kUW, dcm_u_[r]);
      put_bits(top_->dcm_load_u, r * kUW, kUW, load_u_[r]);
      put_bits(top_->ref_ramp_end, r, 1, ramp_pulse_[r]);
      put_bits(top_->pwm_capped, r, 1, capped_[r]);
    }
  }

  void observe() {
    const uint64_t t = cycle_;

    // Register-file emulation scheduled from earlier boundaries
    for (int r = 0; r < kRails; r++) {
      if (count_[r] != last_count_[r]) {
        count_before_[r] = last_count_[r];
        count_seen_[r].push_back({t, count_[r]});
        if (debug_) std::printf("    [%" PRIu64 "] count rail=%d -> %d\n", t, r, count_[r]);
        last_count_[r] = count_[r];
      }
      ceiling_hist_[r].push_back({t, ceiling_[r]});
      if (ceiling_hist_[r].size() > 64) ceiling_hist_[r].pop_front();
      tracker_[r].level(t, run_[r] && !prebias_[r]);
    }
    if (efe_valid_ && efe_rail_ < kRails) tracker_[efe_rail_].sample(t, efe_err_);
    if (debug_ && efe_valid_) std::printf("    [%" PRIu64 "] efe rail=%d e=%" PRId64 "\n", t, efe_rail_, efe_err_);

    const uint64_t boundary = get_bits(top_->comp_boundary, 0, kRails);
    const uint64_t ready = get_bits(top_->comp_swap_ready, 0, kRails);
    const uint64_t taken = get_bits(top_->comp_swap_taken, 0, kRails);
    for (int r = 0; r < kRails; r++) took_run_[r] = false;
    for (int r = 0; r < kRails; r++) {
      const bool b = (boundary >> r) & 1;
      const bool rdy = (ready >> r) & 1;
      const bool tk = (taken >> r) & 1;
      if (tk && !b) error("comp_swap_taken without comp_boundary on rail " + std::to_string(r));
      if (tk && !swap_pending_[r]) error("swap taken with no swap pending on rail " + std::to_string(r));
      if (tk && !(rdy || ready_prev_[r])) error("swap taken before comp_swap_ready on rail " + std::to_string(r));
      if (b && !tk && swap_pending_[r] && ready_prev_[r])
        error("boundary after comp_swap_ready did not take the swap on rail " + std::to_string(r));
      if (rdy && swap_pending_[r] && !ready_prev_[r])
        max_swap_ready_latency_ = std::max(max_swap_ready_latency_, t - swap_request_at_[r]);
      if (swap_pending_[r] && !rdy && t - swap_request_at_[r] > kSwapReadyBound)
        error("comp_swap_ready not raised " + std::to_string(kSwapReadyBound) + " cycles after the request");
      ready_prev_[r] = rdy;

      if (b) on_boundary(r, t, tk);
    }

    // Pending hand-back fills: a pulse counts for boundaries after its
    // cycle, a run sample takes it, and a rail that does not run drops it
    for (int r = 0; r < kRails; r++) {
      if (!(run_[r] && !prebias_[r])) {
        fill_pend_[r] = false;
      } else if (fill_pulse_[r]) {
        fill_pend_[r] = true;
        fill_pend_u_[r] = fill_u_[r];
      } else if (took_run_[r]) {
        fill_pend_[r] = false;
      }
    }

    // Pending ends of a ramp, by the same rule as the fills
    for (int r = 0; r < kRails; r++) {
      if (!(run_[r] && !prebias_[r])) ramp_pend_[r] = false;
      else if (ramp_pulse_[r]) ramp_pend_[r] = true;
      else if (took_run_[r]) ramp_pend_[r] = false;
    }

    // Records
    if (top_->comp_valid) {
      const int rail = top_->comp_rail;
      auto it = std::find_if(expected_.begin(), expected_.end(),
                             [&](const Expected& x) { return x.rail == rail && x.boundary + kCompLatency == t; });
      if (it == expected_.end()) {
        error("unexpected record on rail " + std::to_string(rail) + " (no boundary 11 cycles before)");
        latency_errors_++;
      } else {
        check_record(*it, t);
        expected_.erase(it);
      }
    }
    for (auto it = expected_.begin(); it != expected_.end();) {
      if (it->boundary + kCompLatency < t) {
        error("no record 11 cycles after boundary " + std::to_string(it->boundary) + " of rail " +
              std::to_string(it->rail));
        latency_errors_++;
        it = expected_.erase(it);
      } else {
        ++it;
      }
    }

    // Flag outputs after the record
    const uint64_t hi = get_bits(top_->comp_clamp_hi, 0, kRails);
    const uint64_t lo = get_bits(top_->comp_clamp_lo, 0, kRails);
    const uint64_t dsat = get_bits(top_->comp_dsat, 0, kRails);
    const uint64_t overrun = get_bits(top_->comp_overrun, 0, kRails);
    for (int r = 0; r < kRails; r++) {
      if ((dsat >> r) & 1) dsat_rtl_[r]++;
      if ((overrun >> r) & 1) overrun_rtl_[r]++;
      if (flag_check_at_[r] == t) {
        if (bool((hi >> r) & 1) != flag_hi_[r] || bool((lo >> r) & 1) != flag_lo_[r])
          error("rail " + std::to_string(r) + " clamp flags hi/lo " + std::to_string((hi >> r) & 1) + "/" +
                std::to_string((lo >> r) & 1) + ", record had " + std::to_string(flag_hi_[r]) + "/" +
                std::to_string(flag_lo_[r]));
      }
    }

    // lvr_reg's reaction to this cycle's boundaries, visible from the next cycle
    for (int r = 0; r < kRails; r++) {
      if ((taken >> r) & 1) {
        active_[r] ^= 1;
        swap_pending_[r] = false;
      }
      if (((boundary >> r) & 1) && commit_armed_[r]) commit_armed_[r] = false;
    }
  }

  void on_boundary(int r, uint64_t t, bool swap_taken) {
    if (debug_) std::printf("    [%" PRIu64 "] boundary rail=%d swap=%d\n", t, r, swap_taken);
    if (have_boundary_any_ && t - last_boundary_any_ < uint64_t(kWindow)) {
      error("boundaries " + std::to_string(t - last_boundary_any_) + " cycles apart, MAC window is 5");
      latency_errors_++;
    }
    have_boundary_any_ = true;
    last_boundary_any_ = t;
    boundaries_[r].push_back(t);
    if (swap_taken) swap_taken_at_[r].push_back(t);

    Expected x;
    x.rail = r;
    x.boundary = t;
    x.taken = tracker_[r].take(t);
    if (!x.taken.have) {
      error("boundary on rail " + std::to_string(r) + " with no waiting sample");
      latency_errors_++;
    } else {
      const int64_t wait = int64_t(t - x.taken.arrival);
      max_wait_ = std::max<int>(max_wait_, int(wait));
      min_wait_ = std::min<int>(min_wait_, int(wait));
      if (wait < 0 || wait > kMaxWait) {
        error("boundary " + std::to_string(wait) + " cycles after the sample");
        latency_errors_++;
      }
    }
    x.hold = hold_[r];
    x.dac = dac_[r];
    x.inj = inj_[r];
    x.de_request = comp_de_request(de_[r], down_[r], de_en_[r]);
    x.dcm = x.de_request && de_en_[r] && light_[r];
    x.dcm_u = dcm_u_[r];
    x.capped = capped_[r];
    x.commit = commit_armed_[r];
    x.swap = swap_taken;
    took_run_[r] = x.taken.have && x.taken.run;
    x.fill = fill_pend_[r] && took_run_[r] && !x.taken.start;
    x.fill_u = fill_pend_u_[r];
    x.ramp = ramp_pend_[r] && took_run_[r] && !x.taken.start && !x.fill && x.dcm;
    x.load_u = load_u_[r];
    if (x.ramp) ramp_presets_[r]++;
    x.bank = swap_taken ? (active_[r] ^ 1) : active_[r];

    // Phase counts the effective set may have been scaled for: the count now
    // and, until the scaler bound has passed, every count since the change
    std::set<int> counts;
    counts.insert(count_[r]);
    bool settled = true;
    for (const auto& change : count_seen_[r])
      if (change.first + kScalerBound > t) settled = false;
    if (!settled) {
      for (const auto& change : count_seen_[r])
        if (change.first + 2 * kScalerBound > t) counts.insert(change.second);
      counts.insert(count_before_[r]);
    }
    x.counts.assign(counts.begin(), counts.end());
    x.count_now = count_[r];
    expected_.push_back(x);
  }

  // Several hypotheses survive when different sets give the same output
  // (a clamped u, for example); each keeps its own state.
  struct Hypothesis {
    CompState state;
    int used = 0;
    CompRecord rec;
  };

  static bool same_state(const CompState& a, const CompState& b) {
    return a.integ == b.integ && a.dstate == b.dstate && a.e_prev == b.e_prev && a.clamp_hi == b.clamp_hi &&
           a.clamp_lo == b.clamp_lo && a.started == b.started && a.dcm_prev == b.dcm_prev &&
           a.de_prev == b.de_prev;
  }

  void check_record(const Expected& x, uint64_t t) {
    const int r = x.rail;
    checked_records_++;
    const uint32_t u = top_->comp_u;
    const bool run = top_->comp_run;
    const bool commit = top_->comp_commit;
    const bool swap = top_->comp_swap;
    const bool start = top_->comp_start;
    const uint32_t preset_u = top_->comp_preset;
    const bool fill_bit = top_->comp_fill;

    std::set<uint32_t> ceilings;
    for (const auto& h : ceiling_hist_[r])
      if (h.first >= x.boundary && h.first <= t) ceilings.insert(h.second);

    CompContext ctx;
    ctx.rail = r;
    ctx.boundary = x.boundary;
    ctx.e = x.taken.e;
    ctx.hold = x.hold;
    ctx.run = x.taken.have && x.taken.run;
    ctx.commit = x.commit;
    ctx.swap = x.swap;
    ctx.start = x.taken.start;
    ctx.dac = x.dac;
    ctx.inj = x.inj;
    ctx.de_request = x.de_request;
    ctx.dcm = x.dcm;
    ctx.dcm_u = x.ramp ? x.load_u : x.dcm_u;
    ctx.capped = x.capped;

    std::vector<Hypothesis> next;
    Hypothesis fallback;
    bool have_fallback = false;
    for (const Hypothesis& hyp : hyps_[r]) {
      // A hypothesis keeps its count or moves on to the count now in effect
      std::vector<int> counts;
      counts.push_back(hyp.used);
      if (x.count_now != hyp.used) counts.push_back(x.count_now);
      if (x.swap) counts.assign(x.counts.begin(), x.counts.end());
      for (int count : counts) {
        if (std::find(x.counts.begin(), x.counts.end(), count) == x.counts.end()) continue;
        ctx.set = x.dcm ? dcm_set(banks_[r][x.bank], count, x.bank) : effective_set(banks_[r][x.bank], count, x.bank);
        for (uint32_t ceiling : ceilings) {
          ctx.ceiling = ceiling;
          Hypothesis h;
          h.state = hyp.state;
          h.used = count;
          if (x.fill) h.rec = fill_step(h.state, ctx, x.fill_u);
          else if (x.ramp) h.rec = ramp_step(h.state, ctx);
          else h.rec = comp_step(h.state, ctx);
          if (!have_fallback) {
            fallback = h;
            have_fallback = true;
          }
          if (h.rec.u == u && h.rec.run == run && h.rec.commit == commit && h.rec.swap == swap &&
              h.rec.start == start && h.rec.preset_u == preset_u && h.rec.fill == fill_bit) {
            bool dup = false;
            for (const auto& o : next) dup = dup || (o.used == h.used && same_state(o.state, h.state));
            if (!dup && next.size() < 64) next.push_back(h);
          }
        }
      }
    }

    if (next.empty()) {
      const CompRecord& e = fallback.rec;
      char text[400];
      std::snprintf(text, sizeof text,
                    "rail %d boundary %" PRIu64 " e=%" PRId64
                    " inj=%" PRId64 " bank=%d count=%d dac=%u request=%d preset=%d: expected u=%u run=%d commit=%d "
                    "swap=%d start=%d preset_u=%u, seen u=%u run=%d commit=%d swap=%d start=%d preset_u=%u",
                    r, x.boundary, ctx.e, ctx.inj, x.bank, fallback.used, x.dac, x.de_request, e.preset, e.u, e.run,
                    e.commit, e.swap, e.start, e.preset_u, u, run, commit, swap, start, preset_u);
      error(text);
      for (int b = 0; b < 2; b++)
        for (int count = 1; count <= kPhases; count++)
          for (uint32_t ceiling : ceilings) {
            ctx.set = effective_set(banks_[r][b], count, b);
            ctx.ceiling = ceiling;
            CompState st = hyps_[r].front().state;
            const CompRecord rec = comp_step(st, ctx);
            if (rec.u == u) error("  the seen u matches bank " + std::to_string(b) + " count " + std::to_string(count));
          }
      next.push_back(fallback);
    }
    hyps_[r] = next;
    const CompRecord& chosen = hyps_[r].front().rec;
    if (debug_)
      std::printf("    [%" PRIu64 "] record rail=%d u=%u hypotheses=%zu count=%d e=%" PRId64 "\n", t, r, u,
                  hyps_[r].size(), hyps_[r].front().used, ctx.e);
    if (chosen.dsat) dsat_model_[r]++;
    if (chosen.preset) presets_[r]++;
    records_[r].push_back(chosen);
    rtl_u_[r].push_back(u);
    rtl_run_[r].push_back(run);
    expect_fill_[r].push_back(x.fill);
    expect_fill_u_[r].push_back(x.fill_u);
    flag_hi_[r] = chosen.clamp_hi;
    flag_lo_[r] = chosen.clamp_lo;
    flag_check_at_[r] = t + 1;
    if (segment_[r] && chosen.run) {
      segment_[r]->records.push_back({ctx.e, u, !chosen.nonlinear && !ctx.hold});
    }
  }

  // A sample that takes a hand-back fill starts its integrator from
  // fill_u << 12 in place of a preset on a change of mode or I + F, with the
  // previous clamp flags counting as clear
  static CompRecord fill_step(CompState& state, const CompContext& ctx, uint32_t fill_u) {
    state.fill_pending = true;
    state.fill_u = fill_u;
    return comp_step(state, ctx);
  }

  // The end of a ramp in discontinuous mode presets like a change of mode,
  // from the load command that the context carries as its dcm_u
  static CompRecord ramp_step(CompState& state, const CompContext& ctx) {
    state.dcm_prev = !ctx.dcm;
    return comp_step(state, ctx);
  }

  VerilatedContext context_;
  Vlvr_comp* top_;
  bool debug_ = std::getenv("TB_DEBUG") != nullptr;
  CompRunTracker tracker_[kRails];
  int last_count_[kRails] = {};
  int count_before_[kRails] = {};
  std::vector<Hypothesis> hyps_[kRails];
  std::vector<std::pair<uint64_t, int>> count_seen_[kRails];
  std::deque<std::pair<uint64_t, uint32_t>> ceiling_hist_[kRails];
  bool fill_pend_[kRails] = {};
  bool ramp_pend_[kRails] = {};
  uint32_t fill_pend_u_[kRails] = {};
  bool took_run_[kRails] = {};
  bool ready_prev_[kRails] = {};
  uint64_t swap_request_at_[kRails] = {};
  uint64_t flag_check_at_[kRails] = {};
  bool flag_hi_[kRails] = {}, flag_lo_[kRails] = {};
  std::vector<Expected> expected_;
  uint64_t last_boundary_any_ = 0;
  bool have_boundary_any_ = false;
};

// ---------------------------------------------------------------------------
// Stimulus helpers

static std::mt19937_64 rng;

static int64_t rand_range(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng); }

static Bank random_bank() {
  Bank bank;
  const int mag = int(rand_range(4, 17));
  const int64_t lim = (int64_t(1) << mag) - 1;
  bank.kp = rand_range(-lim, lim);
  bank.ki = rand_range(-lim, lim) / 8;
  bank.kd = rand_range(-lim, lim);
  bank.kp_dcm = rand_range(-lim, lim);
  bank.ki_dcm = rand_range(-lim, lim) / 8;
  bank.kd_dcm = rand_range(-lim, lim);
  const int kind = int(rand_range(0, 3));
  bank.pole = kind == 0 ? 0x1F800 : (kind == 1 ? uint32_t(rand_range(0x1F800, 0x3FFFF)) : uint32_t(rand_range(0, 0x1F7FF)));
  if (rand_range(0, 1)) {
    bank.int_max = rand_range(0, 0x7FFFF);
    bank.int_min = rand_range(-0x80000, 0);
  }
  if (rand_range(0, 1)) {
    bank.u_max = uint32_t(rand_range(0, 0x3FFFF));
    bank.u_min = uint32_t(rand_range(0, 0x3FFF));
  }
  bank.gs.resize(kPhases);
  for (auto& g : bank.gs) g = uint32_t(rand_range(0, 3)) == 0 ? uint32_t(rand_range(0, 0xFFF)) : uint32_t(rand_range(0x300, 0x500));
  return bank;
}

static Bank linear_bank(uint32_t pole) {
  Bank bank;
  bank.kp = rand_range(500, 20000);
  bank.ki = rand_range(100, 400);
  bank.kd = rand_range(200, 4000);
  bank.pole = pole;
  bank.gs.assign(kPhases, 0x400);
  for (auto& g : bank.gs) g = uint32_t(rand_range(0x300, 0x500));
  return bank;
}

// Loads bank contents into the inactive bank and swaps it in, so that every
// set the compensator uses arrives through the specified swap path.
static bool load_bank(Tb& tb, int r, const Bank& bank) {
  tb.banks_[r][tb.active_[r] ^ 1] = bank;
  for (int i = 0; i < kSamplePeriod; i++) tb.tick();
  tb.request_swap(r);
  for (int i = 0; i < 400 && tb.swap_pending_[r]; i++) {
    if ((i % kSamplePeriod) == 0) tb.sample(r, 0);
    tb.tick();
  }
  if (tb.swap_pending_[r]) {
    tb.error("swap on rail " + std::to_string(r) + " not taken within 400 cycles");
    return false;
  }
  // Keep every rail's sample spacing at 16 cycles or more
  for (int i = 0; i < kSamplePeriod; i++) tb.tick();
  return true;
}

// Drives each rail with a sample every 16 cycles at its own offset
struct Streams {
  int offset[kRails] = {};
  std::function<int64_t(int rail, int index)> error;
  std::function<void(int cycle_in_run)> each_cycle;
  int index[kRails] = {};
};

static void run_streams(Tb& tb, Streams& s, int cycles) {
  for (int c = 0; c < cycles; c++) {
    if (s.each_cycle) s.each_cycle(c);
    for (int r = 0; r < kRails; r++) {
      if ((c % kSamplePeriod) == s.offset[r]) {
        tb.sample(r, s.error(r, s.index[r]));
        s.index[r]++;
      }
    }
    tb.tick();
  }
}

// ---------------------------------------------------------------------------
// Results

struct Totals {
  unsigned latency_errors = 0;
  unsigned records = 0;
  int max_wait = -1, min_wait = 100;
  uint64_t swap_ready = 0;
} totals;

static const uint64_t kWatchdog = 2000000;

static void report(const std::string& name, Tb& tb, const std::string& figures) {
  totals.latency_errors += tb.latency_errors_;
  totals.records += tb.checked_records_;
  totals.max_wait = std::max(totals.max_wait, tb.max_wait_);
  totals.min_wait = std::min(totals.min_wait, tb.min_wait_);
  totals.swap_ready = std::max(totals.swap_ready, tb.max_swap_ready_latency_);
  const std::string full = "comp_" + kBuild + "_" + name;
  if (tb.cycle_ > kWatchdog) tb.error("watchdog: " + std::to_string(tb.cycle_) + " cycles");
  if (tb.checked_records_ == 0) tb.error("no record was checked");
  for (size_t i = 0; i < std::min<size_t>(tb.errors_.size(), 8); i++)
    std::printf("  %s: %s\n", full.c_str(), tb.errors_[i].c_str());
  std::printf("  %s: records=%u cycles=%" PRIu64 " errors=%zu %s\n", full.c_str(), tb.checked_records_, tb.cycle_,
              tb.errors_.size(), figures.c_str());
  if (tb.errors_.empty())
    std::printf("RESULT %s PASS\n", full.c_str());
  else
    std::printf("RESULT %s FAIL %s\n", full.c_str(), tb.errors_[0].c_str());
  std::fflush(stdout);
}

static void enable_all(Tb& tb) {
  for (int r = 0; r < kRails; r++) tb.run_[r] = true;
}

static int default_offset(int r) { return r == 0 ? 0 : 7; }

// ---------------------------------------------------------------------------
// Tests

static void test_reset_idle() {
  Tb tb;
  tb.reset();
  Streams s;
  for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
  s.error = [](int, int) { return rand_range(-3000, 3000); };
  run_streams(tb, s, 40 * kSamplePeriod);
  unsigned nonzero = 0;
  for (int r = 0; r < kRails; r++)
    for (size_t i = 0; i < tb.rtl_u_[r].size(); i++)
      if (tb.rtl_u_[r][i] != 0 || tb.rtl_run_[r][i]) nonzero++;
  if (nonzero) tb.error(std::to_string(nonzero) + " records with run or u set while prot_run is low");
  tb.finish();
  report("reset_idle", tb, "");
}

static void test_random(uint64_t seed) {
  Tb tb;
  tb.reset();
  enable_all(tb);
  for (int r = 0; r < kRails; r++) tb.count_[r] = int(rand_range(1, kPhases));
  int segments = 0;
  for (int seg = 0; seg < 12; seg++) {
    for (int r = 0; r < kRails; r++) load_bank(tb, r, random_bank());
    Streams s;
    for (int r = 0; r < kRails; r++) s.offset[r] = int(rand_range(0, 15));
    if (kRails > 1 && s.offset[1] == s.offset[0]) s.offset[1] = (s.offset[0] + 1) % kSamplePeriod;
    std::vector<int64_t> level(kRails, 0);
    const int mode = seg % 3;
    s.error = [&](int r, int) {
      if (mode == 0) level[r] = std::min<int64_t>(std::max<int64_t>(level[r] + rand_range(-400, 400), -16000), 16000);
      if (mode == 1) level[r] = rand_range(-16384, 16383);
      if (mode == 2) level[r] = rand_range(0, 7) == 0 ? rand_range(-131072, 131071) : rand_range(-2000, 2000);
      return level[r];
    };
    s.each_cycle = [&](int) {
      for (int r = 0; r < kRails; r++) {
        if (rand_range(0, 99) == 0) tb.hold_[r] = !tb.hold_[r];
        if (rand_range(0, 150) == 0) tb.commit_armed_[r] = true;
        if (rand_range(0, 300) == 0) tb.ceiling_[r] = rand_range(0, 3) ? 0x3FFFF : uint32_t(rand_range(0, 0x3FFFF));
        if (rand_range(0, 40) == 0) tb.de_[r] = !tb.de_[r];
        if (rand_range(0, 40) == 0) tb.down_[r] = !tb.down_[r];
        if (rand_range(0, 120) == 0) tb.de_en_[r] = !tb.de_en_[r];
        if (rand_range(0, 60) == 0) tb.light_[r] = !tb.light_[r];
        if (rand_range(0, 30) == 0) tb.dcm_u_[r] = uint32_t(rand_range(0, 20000));
        if (rand_range(0, 30) == 0) tb.load_u_[r] = uint32_t(rand_range(0, 20000));
        if (rand_range(0, 90) == 0) tb.ramp_pulse_[r] = true;
        if (rand_range(0, 50) == 0) tb.capped_[r] = !tb.capped_[r];
        if (rand_range(0, 200) == 0) tb.pwm_other_[r] = uint64_t(rand_range(0, (int64_t(1) << kDeEnBit) - 1));
        if (rand_range(0, 7) == 0)
          tb.dac_[r] = uint32_t(std::min<int64_t>(std::max<int64_t>(int64_t(tb.dac_[r]) + rand_range(-40, 40), 0), 8191));
        if (rand_range(0, 500) == 0) tb.dac_[r] = uint32_t(rand_range(0, 8191));
        if (rand_range(0, 700) == 0) tb.run_[r] = !tb.run_[r];
        if (!tb.run_[r] && rand_range(0, 30) == 0) tb.run_[r] = true;
        if (rand_range(0, 900) == 0) tb.prebias_[r] = !tb.prebias_[r];
        if (tb.prebias_[r] && rand_range(0, 60) == 0) tb.prebias_[r] = false;
      }
    };
    run_streams(tb, s, 120 * kSamplePeriod);
    segments++;
  }
  tb.finish();
  unsigned presets = 0;
  for (int r = 0; r < kRails; r++) presets += tb.presets_[r];
  if (presets == 0) tb.error("no preset was taken");
  report("random_seed" + std::to_string(seed), tb,
         "segments=" + std::to_string(segments) + " presets=" + std::to_string(presets));
}

// Both rails at every relative arrival offset
static void test_arrival() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  int offsets = 0;
  for (int offset = 0; offset < kSamplePeriod; offset++) {
    for (int r = 0; r < kRails; r++) load_bank(tb, r, random_bank());
    Streams s;
    s.offset[0] = 0;
    if (kRails > 1) s.offset[1] = offset;
    // One converter port carries both rails, so offset 0 lands one cycle apart
    if (kRails > 1 && offset == 0) s.offset[1] = 1;
    s.error = [](int, int) { return rand_range(-6000, 6000); };
    run_streams(tb, s, 30 * kSamplePeriod);
    offsets++;
  }
  tb.finish();
  char fig[120];
  std::snprintf(fig, sizeof fig, "offsets=%d wait=%d..%d", offsets, tb.min_wait_, tb.max_wait_);
  report("arrival_offsets", tb, fig);
}

static void test_swap_boundary() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  for (int r = 0; r < kRails; r++) load_bank(tb, r, random_bank());
  Streams s;
  for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
  s.error = [](int, int) { return rand_range(-5000, 5000); };
  int swaps = 0;
  for (int phase = 0; phase < kSamplePeriod; phase++) {
    for (int r = 0; r < kRails; r++) tb.banks_[r][tb.active_[r] ^ 1] = random_bank();
    const int rail = phase % kRails;
    s.each_cycle = [&, phase, rail](int c) {
      if (c == 4 * kSamplePeriod + phase) {
        tb.request_swap(rail);
        swaps++;
      }
      if (kRails > 1 && c == 4 * kSamplePeriod + ((phase + 5) % kSamplePeriod)) tb.request_swap(rail ^ 1);
      if (c == 2 * kSamplePeriod + phase) tb.commit_armed_[rail] = true;
    };
    run_streams(tb, s, 10 * kSamplePeriod);
  }
  tb.finish();
  unsigned taken = 0;
  for (int r = 0; r < kRails; r++) taken += unsigned(tb.swap_taken_at_[r].size());
  char fig[160];
  std::snprintf(fig, sizeof fig, "swaps_requested=%d swaps_taken=%u ready_latency_max=%" PRIu64, swaps, taken,
                tb.max_swap_ready_latency_);
  report("swap_every_boundary", tb, fig);
}

static void test_count_boundary() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  for (int r = 0; r < kRails; r++) {
    Bank bank = random_bank();
    for (int k = 0; k < kPhases; k++) bank.gs[k] = 0x200 + 0x40 * uint32_t(k);
    bank.kp = 12000;
    bank.ki = 900;
    bank.kd = -7000;
    bank.u_max = 0x3FFFF;
    bank.u_min = 0;
    bank.int_max = 0x7FFFF;
    bank.int_min = -0x80000;
    load_bank(tb, r, bank);
  }
  Streams s;
  for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
  s.error = [](int, int) { return rand_range(-3000, 3000); };
  int changes = 0;
  for (int phase = 0; phase < kSamplePeriod; phase++) {
    s.each_cycle = [&, phase](int c) {
      if (c == 3 * kSamplePeriod + phase) {
        for (int r = 0; r < kRails; r++) tb.count_[r] = 1 + (tb.count_[r] + 2 + r) % kPhases;
        changes++;
      }
    };
    run_streams(tb, s, 8 * kSamplePeriod);
  }
  tb.finish();
  report("count_every_boundary", tb, "changes=" + std::to_string(changes));
}

// Swap while the derivative state is large; the first sample after the swap
// must use bank B for both p x D passes.
static void test_swap_transient() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  const int r = kRails - 1;
  Bank a;
  a.kd = 2048;
  a.pole = 0x10000;
  a.gs.assign(kPhases, 0x400);
  Bank b = a;
  b.pole = 0x1CCCD;
  load_bank(tb, r, a);
  tb.banks_[r][tb.active_[r] ^ 1] = b;
  Streams s;
  for (int q = 0; q < kRails; q++) s.offset[q] = default_offset(q);
  s.error = [](int, int index) { return int64_t(1000) * (index % 24) - 4000; };
  size_t before = 0;
  s.each_cycle = [&](int c) {
    if (c == 20 * kSamplePeriod + 3) {
      tb.request_swap(r);
      before = tb.records_[r].size();
    }
  };
  run_streams(tb, s, 40 * kSamplePeriod);
  tb.finish();

  // The swapped record, and what a mixed set would have produced
  char fig[240] = "";
  if (tb.swap_taken_at_[r].size() != 2) {
    tb.error("expected the load swap and one more, saw " + std::to_string(tb.swap_taken_at_[r].size()));
  } else {
    size_t idx = before;
    while (idx < tb.records_[r].size() && !tb.records_[r][idx].swap) idx++;
    if (idx >= tb.records_[r].size() || idx == 0) {
      tb.error("swapped record not found");
    } else {
      const uint32_t seen = tb.rtl_u_[r][idx];
      const uint32_t expected = tb.records_[r][idx].u;
      // Derivative state before the swap, from the model's own history
      std::snprintf(fig, sizeof fig, "swap_record_u=%u model_u=%u previous_u=%u", seen, expected,
                    tb.rtl_u_[r][idx - 1]);
      if (seen != expected) tb.error("swapped sample does not use bank B for both passes");
      if (tb.rtl_u_[r][idx - 1] < 900) tb.error("derivative state before the swap was not large");
    }
  }
  report("swap_transient", tb, fig);
}

static void test_ceiling_windup() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  const int r = 0;
  Bank bank;
  bank.kp = 4000;
  bank.ki = 2000;
  bank.kd = 0;
  bank.pole = 0;
  bank.gs.assign(kPhases, 0x400);
  load_bank(tb, r, bank);
  tb.ceiling_[r] = 5000;
  Streams s;
  for (int q = 0; q < kRails; q++) s.offset[q] = default_offset(q);
  int phase = 0;
  s.error = [&](int q, int index) -> int64_t {
    if (q != r) return 0;
    if (phase == 0) return 3000;
    if (phase == 1) return 3000;
    return index % 2 ? -2500 : -2400;
  };
  s.each_cycle = [&](int c) {
    if (c == 60 * kSamplePeriod) phase = 1;
    if (c == 60 * kSamplePeriod + 5) tb.ceiling_[r] = 8000;
    if (c == 70 * kSamplePeriod + 9) tb.ceiling_[r] = 6500;
    if (c == 90 * kSamplePeriod) phase = 2;
  };
  run_streams(tb, s, 120 * kSamplePeriod);
  tb.finish();

  unsigned clamped = 0, released_after = 0;
  bool seen_release = false;
  const size_t n = tb.records_[r].size();
  for (size_t i = 0; i < n; i++) {
    if (tb.records_[r][i].clamp_hi) clamped++;
    if (i > 0 && tb.records_[r][i - 1].clamp_hi && !tb.records_[r][i].clamp_hi && !seen_release) {
      seen_release = true;
      released_after = unsigned(i);
    }
  }
  if (clamped < 20) tb.error("integrator never held at the ceiling");
  if (!seen_release) tb.error("clamp never released");
  report("ceiling_windup", tb,
         "clamped_records=" + std::to_string(clamped) + " release_record=" + std::to_string(released_after));
}

static void test_overrun() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  for (int r = 0; r < kRails; r++) load_bank(tb, r, random_bank());
  for (int burst = 0; burst < 12; burst++) {
    for (int i = 0; i < 40; i++) tb.tick();
    const int r = burst % kRails;
    const int other = (r + 1) % kRails;
    if (kRails > 1 && (burst / kRails) % 2) {
      // The other rail holds the MAC while two samples of this rail arrive
      tb.sample(other, rand_range(-1000, 1000));
      tb.tick();
      tb.sample(r, rand_range(-1000, 1000));
      tb.tick();
      tb.sample(r, rand_range(-1000, 1000));
      tb.tick();
    } else {
      tb.sample(r, rand_range(-1000, 1000));
      tb.tick();
      tb.tick();
      tb.sample(r, rand_range(-1000, 1000));
      tb.tick();
      tb.sample(r, rand_range(-1000, 1000));
      tb.tick();
    }
  }
  tb.finish();
  unsigned overruns = 0;
  for (int r = 0; r < kRails; r++) overruns += tb.overrun_rtl_[r];
  if (overruns == 0) tb.error("no overrun was produced");
  report("overrun", tb, "overruns=" + std::to_string(overruns));
}

// prot_run and ref_prebias edges at every offset around a sample's arrival
static void test_start_fresh() {
  Tb tb;
  tb.reset();
  for (int r = 0; r < kRails; r++) load_bank(tb, r, random_bank());
  Streams s;
  for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
  s.error = [](int, int) { return rand_range(-4000, 4000); };
  int starts = 0;
  for (int delta = 0; delta < kSamplePeriod; delta++) {
    const bool use_prebias = delta % 2;
    s.each_cycle = [&, delta, use_prebias](int c) {
      if (c == 0) {
        for (int r = 0; r < kRails; r++) {
          tb.run_[r] = use_prebias;
          tb.prebias_[r] = use_prebias;
        }
      }
      if (c == 4 * kSamplePeriod + delta) {
        for (int r = 0; r < kRails; r++) {
          tb.run_[r] = true;
          tb.prebias_[r] = false;
        }
        starts++;
      }
    };
    run_streams(tb, s, 12 * kSamplePeriod);
  }
  tb.finish();
  report("start_fresh", tb, "starts=" + std::to_string(starts));
}

// Directed corner sets: saturating gains and states, inverted limits, zero gains
static void test_directed() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  std::vector<Bank> sets;
  Bank big;
  big.kp = -131072;
  big.ki = 131071;
  big.kd = 131071;
  big.pole = 0x3FFFF;
  big.gs.assign(kPhases, 0xFFF);
  sets.push_back(big);
  Bank neg = big;
  neg.kp = 131071;
  neg.ki = -131072;
  neg.kd = -131072;
  neg.pole = 0x1F7FF;
  sets.push_back(neg);
  Bank zero = big;
  zero.gs.assign(kPhases, 0);
  sets.push_back(zero);
  Bank inverted;
  inverted.kp = 3000;
  inverted.ki = 5000;
  inverted.kd = 9000;
  inverted.pole = 0;
  inverted.int_max = -1000;
  inverted.int_min = 2000;
  inverted.u_max = 1000;
  inverted.u_min = 3000;
  inverted.gs.assign(kPhases, 0x400);
  sets.push_back(inverted);
  Bank narrow = inverted;
  narrow.int_max = 100;
  narrow.int_min = -100;
  narrow.u_max = 20000;
  narrow.u_min = 10000;
  narrow.pole = 0x1F800;
  sets.push_back(narrow);

  for (size_t i = 0; i < sets.size(); i++) {
    for (int r = 0; r < kRails; r++) load_bank(tb, r, sets[i]);
    for (int pattern = 0; pattern < 4; pattern++) {
      Streams s;
      for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
      s.error = [pattern](int, int index) -> int64_t {
        switch (pattern) {
          case 0:
            return index % 2 ? 131071 : -131072;
          case 1:
            return 131071;
          case 2:
            return -131072 + int64_t(index) * 9000 % 262144;
          default:
            return index % 7 < 3 ? -131072 : 5;
        }
      };
      tb.ceiling_[0] = pattern == 3 ? 700 : 0x3FFFF;
      run_streams(tb, s, 40 * kSamplePeriod);
    }
  }
  tb.finish();
  unsigned dsat = 0;
  for (int r = 0; r < kRails; r++) dsat += tb.dsat_rtl_[r];
  if (dsat == 0) tb.error("no saturated difference was produced");
  report("directed_corners", tb, "sets=" + std::to_string(sets.size()) + " dsat_events=" + std::to_string(dsat));
}

// Unsaturated runs for the double-precision comparison
static void test_linear(const std::string& trace_path) {
  Tb tb;
  tb.reset();
  enable_all(tb);
  std::vector<Segment> segments;
  segments.reserve(64);
  const uint32_t poles[] = {0x1F800, 0x3FFFF, 0x1F000, 0x18000, 0x10000, 0x0};
  int id = 0;
  for (uint32_t pole : poles) {
    for (int rep = 0; rep < 2; rep++) {
      std::vector<Bank> banks(kRails);
      for (int r = 0; r < kRails; r++) {
        banks[r] = linear_bank(pole);
        load_bank(tb, r, banks[r]);
        tb.count_[r] = int(rand_range(1, kPhases));
      }
      // Wait for the count to settle, then start from a clean state
      for (int r = 0; r < kRails; r++) tb.run_[r] = false;
      Streams idle;
      for (int r = 0; r < kRails; r++) idle.offset[r] = default_offset(r);
      idle.error = [](int, int) { return 0; };
      run_streams(tb, idle, 4 * kSamplePeriod);
      for (int r = 0; r < kRails; r++) {
        segments.emplace_back();
        segments.back().id = id++;
        segments.back().set = effective_set(banks[r], tb.count_[r], tb.active_[r]);
        tb.segment_[r] = &segments.back();
        tb.run_[r] = true;
      }
      Streams s;
      for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
      std::vector<int64_t> level(kRails, 0);
      s.error = [&](int r, int index) -> int64_t {
        if (index < 60) return 4000;
        if (index < 100) return 4000 - 100 * (index - 60);
        level[r] = std::min<int64_t>(std::max<int64_t>(level[r] + rand_range(-60, 60), -900), 900);
        return level[r] + rand_range(-8, 8);
      };
      run_streams(tb, s, 700 * kSamplePeriod);
      for (int r = 0; r < kRails; r++) tb.segment_[r] = nullptr;
    }
  }
  tb.finish();

  FILE* f = std::fopen(trace_path.c_str(), "w");
  unsigned linear_segments = 0;
  if (!f) {
    tb.error("cannot write " + trace_path);
  } else {
    for (const auto& seg : segments) {
      bool linear = !seg.records.empty();
      for (const auto& rec : seg.records) linear = linear && rec.linear;
      if (linear) linear_segments++;
      std::fprintf(f, "S %d %" PRId64 " %" PRId64 " %" PRId64 " %u %d\n", seg.id, seg.set.kp, seg.set.ki, seg.set.kd,
                   seg.set.pole, linear ? 1 : 0);
      for (const auto& rec : seg.records) std::fprintf(f, "X %d %" PRId64 " %u\n", seg.id, rec.e, rec.u);
    }
    std::fclose(f);
  }
  if (linear_segments < 8) tb.error("only " + std::to_string(linear_segments) + " unsaturated segments");
  report("linear_trace", tb,
         "segments=" + std::to_string(segments.size()) + " unsaturated=" + std::to_string(linear_segments));
}

// ---------------------------------------------------------------------------
// Integrator preset

// Inputs of one sample of a preset schedule. The run level of a step is set
// six cycles before its sample arrives, and stop_at (cycles after the
// arrival) drops the run level for stop_length cycles before the next sample.
struct PresetStep {
  int64_t e = 0;
  uint32_t dac = 0;
  bool de = false, down = false, de_en = false;
  bool light = false;  // dcm_light
  uint32_t dcm_u = 0;
  bool run = true;
  uint32_t ceiling = 0x3FFFF;
  int64_t inj = 0;
  int stop_at = -1;
  int stop_length = 0;
  int fill_at = -1;  // nlt_fill pulse this many cycles after the sample arrives
  uint32_t fill_u = 0;
  bool hold = false;
};

static int64_t floor_div_pow2(int64_t value, int shift) {
  const int64_t d = int64_t(1) << shift;
  return value >= 0 ? value / d : -((-value + d - 1) / d);
}

static int64_t clip(int64_t value, int64_t lo, int64_t hi) { return std::min(std::max(value, lo), hi); }

static constexpr int64_t kAcc40 = int64_t(1) << 39;

// Integrator and output of a sample with no derivative term and clear clamp
// flags, straight from the arithmetic of the specification. The upper
// integrator limit is the lower of INT_MAX and the output's upper clamp.
static int64_t spec_integrator(const Bank& bank, int64_t start, int64_t e, uint32_t ceiling, bool hold = false) {
  const int64_t i_c = hold ? start : clip(start + bank.ki * e, -kAcc40, kAcc40 - 1);
  const int64_t u_hi = std::min<int64_t>(bank.u_max, ceiling);
  const int64_t hi = std::min<int64_t>(bank.int_max, u_hi) * 4096;
  return std::min(std::max(i_c, bank.int_min * 4096), hi);
}

static int64_t spec_context_error(int64_t e, int64_t inj) { return clip(e + inj, -(1 << 17), (1 << 17) - 1); }

static uint32_t spec_output(const Bank& bank, int64_t e, int64_t integ, uint32_t ceiling) {
  const int64_t pd = clip(bank.kp * e, -kAcc40, kAcc40 - 1);
  const int64_t y = clip(pd + integ, -kAcc40, kAcc40 - 1);
  const int64_t u_raw = floor_div_pow2(y + 2048, 12);
  const int64_t hi = std::min<int64_t>(bank.u_max, ceiling);
  return uint32_t(std::min(std::max(u_raw, int64_t(bank.u_min)), hi));
}

struct PresetFigures {
  unsigned checked = 0;  // records compared with the independent expectation
  unsigned presets = 0;  // samples where the schedule calls for a preset
  unsigned switches = 0; // samples that preset on a change of mode
  unsigned fills = 0;    // samples that started from a hand-back fill
  double worst_start_error = 0;  // largest |u - 4.096 d| of a start with e = 0
  unsigned starts_at_zero = 0;
};

// Runs the schedule on rail r with the bank loaded, then compares every record
// that the schedule determines on its own: the first run sample after a start
// (D is zero there) and, for a bank with Ki = Kd = 0, every run sample.
// Returns the index of the first step's record.
static size_t run_preset_schedule(Tb& tb, int r, const Bank& bank, const std::vector<PresetStep>& steps,
                                PresetFigures& fig) {
  for (int q = 0; q < kRails; q++) tb.run_[q] = false;
  tb.dac_[r] = 0;
  tb.de_[r] = tb.down_[r] = tb.de_en_[r] = tb.light_[r] = false;
  tb.dcm_u_[r] = 0;
  Bank flat = bank;
  flat.gs.assign(kPhases, 0x400);
  tb.count_[r] = kPhases;
  load_bank(tb, r, flat);
  for (int i = 0; i < 2 * kSamplePeriod; i++) tb.tick();

  const size_t base = tb.rtl_u_[r].size();
  tb.run_[r] = steps.empty() ? false : steps[0].run;
  for (int i = 0; i < 6; i++) tb.tick();
  for (size_t k = 0; k < steps.size(); k++) {
    const PresetStep& step = steps[k];
    for (int c = 0; c < kSamplePeriod; c++) {
      if (c == 0) {
        tb.dac_[r] = step.dac;
        tb.de_[r] = step.de;
        tb.down_[r] = step.down;
        tb.de_en_[r] = step.de_en;
        tb.light_[r] = step.light;
        tb.dcm_u_[r] = step.dcm_u;
        tb.ceiling_[r] = step.ceiling;
        tb.inj_[r] = step.inj;
        tb.hold_[r] = step.hold;
        tb.sample(r, step.e);
      }
      if (c == step.fill_at) {
        tb.fill_pulse_[r] = true;
        tb.fill_u_[r] = step.fill_u;
      }
      if (step.stop_at >= 0 && c == step.stop_at) tb.run_[r] = false;
      if (step.stop_at >= 0 && c == step.stop_at + step.stop_length) tb.run_[r] = true;
      if (c == kSamplePeriod - 6) tb.run_[r] = k + 1 < steps.size() ? steps[k + 1].run : false;
      tb.tick();
    }
  }
  tb.run_[r] = false;
  tb.hold_[r] = false;
  for (int i = 0; i < 2 * kSamplePeriod; i++) tb.tick();

  if (tb.rtl_u_[r].size() < base + steps.size()) {
    tb.error("schedule on rail " + std::to_string(r) + " produced " + std::to_string(tb.rtl_u_[r].size() - base) +
             " records for " + std::to_string(steps.size()) + " samples");
    return base;
  }
  const bool flat_gains = bank.ki == 0 && bank.kd == 0 && bank.ki_dcm == 0 && bank.kd_dcm == 0;
  Bank dcm_gains = bank;
  dcm_gains.kp = bank.kp_dcm;
  dcm_gains.ki = bank.ki_dcm;
  dcm_gains.kd = bank.kd_dcm;
  bool running = false, mode_before = false, request_before = false;
  int64_t integ = 0;
  uint32_t dac_before = 0;
  // Fill pending from a pulse well clear of the boundary (the bench's own
  // tracking also covers pulses near it)
  bool fill_pending = false;
  uint32_t fill_value = 0;
  for (size_t k = 0; k < steps.size(); k++) {
    const PresetStep& step = steps[k];
    const size_t idx = base + k;
    const uint32_t seen = tb.rtl_u_[r][idx];
    const bool seen_run = tb.rtl_run_[r][idx];
    const CompRecord& model = tb.records_[r][idx];
    const std::string where = "rail " + std::to_string(r) + " step " + std::to_string(k) + ": ";
    if (!step.run) {
      if (seen != 0 || seen_run) tb.error(where + "record of a stopped rail has u=" + std::to_string(seen));
      running = false;
      fill_pending = false;
      continue;
    }
    const bool request = step.de || (step.de_en && !step.down);
    const bool mode = request && step.de_en && step.light;
    const bool first = !running;
    const bool fill = tb.expect_fill_[r][idx];
    const bool preset = first || (mode != mode_before) || (request_before && !request);
    const int64_t e = spec_context_error(step.e, step.inj);
    if (preset) fig.presets++;
    if (preset && !first && !fill) fig.switches++;
    if (model.preset != (preset || fill))
      tb.error(where + "model preset=" + std::to_string(model.preset) + ", schedule " + std::to_string(preset));
    if (!seen_run) tb.error(where + "run bit clear");
    const int64_t ip = mode ? int64_t(step.dcm_u) << 12 : int64_t(step.dac) * 16777;
    int64_t start = integ;
    if (preset) start = ip;
    else if (!request) start = integ + (int64_t(step.dac) - int64_t(dac_before)) * 16777;
    if (first) fill_pending = false;
    auto near_boundary = [&](size_t j) { return steps[j].fill_at >= 0 && steps[j].fill_at < 6; };
    const bool clear_of_boundary =
        !near_boundary(k) && !(k >= 1 && near_boundary(k - 1)) && !(k >= 2 && near_boundary(k - 2));
    if (clear_of_boundary && (fill != fill_pending || (fill && tb.expect_fill_u_[r][idx] != fill_value)))
      tb.error(where + "fill taken " + std::to_string(fill) + ", schedule " + std::to_string(fill_pending));
    if (fill) {
      start = int64_t(tb.expect_fill_u_[r][idx]) << 12;
      fig.fills++;
    }
    fill_pending = false;
    const Bank& gains = mode ? dcm_gains : bank;
    if (first || flat_gains) integ = spec_integrator(gains, start, e, step.ceiling, step.hold);
    dac_before = step.dac;
    if (first || flat_gains) {
      const uint32_t expected = spec_output(gains, e, integ, step.ceiling);
      fig.checked++;
      if (seen != expected)
        tb.error(where + "dac=" + std::to_string(step.dac) + " e=" + std::to_string(step.e) + " request=" +
                 std::to_string(request) + (preset ? " preset" : "") + ": expected u=" + std::to_string(expected) +
                 ", seen u=" + std::to_string(seen));
      if (first && !mode && e == 0 && step.dac != 0 && integ == ip) {
        fig.starts_at_zero++;
        fig.worst_start_error = std::max(fig.worst_start_error, std::abs(double(seen) - 4.096 * step.dac));
      }
    }
    running = true;
    mode_before = mode;
    request_before = request;
    if (step.stop_at >= 0) running = false;
    if (step.fill_at >= 0 && (step.stop_at < 0 || step.fill_at < step.stop_at)) {
      fill_pending = true;
      fill_value = step.fill_u;
    }
    if (step.stop_at >= 0) fill_pending = false;
  }
  return base;
}

static std::string preset_figures(const PresetFigures& fig) {
  char text[200];
  std::snprintf(text, sizeof text, "independent_checks=%u presets=%u switches=%u fills=%u", fig.checked,
                fig.presets, fig.switches, fig.fills);
  std::string out = text;
  if (fig.starts_at_zero) {
    std::snprintf(text, sizeof text, " starts_at_zero_error=%u worst_abs_u_minus_4.096d=%.3f", fig.starts_at_zero,
                  fig.worst_start_error);
    out += text;
  }
  return out;
}

static Bank flat_bank() {
  Bank bank;
  bank.kp = rand_range(300, 3000);
  bank.ki = 0;
  bank.kd = 0;
  bank.pole = 0x1C000;
  bank.kp_dcm = rand_range(300, 6000);
  return bank;
}

static Bank full_bank() {
  Bank bank;
  bank.kp = rand_range(300, 3000);
  bank.ki = rand_range(50, 400);
  bank.kd = rand_range(-4000, 4000);
  bank.pole = uint32_t(rand_range(0, 0x1F800));
  bank.kp_dcm = rand_range(300, 6000);
  bank.ki_dcm = rand_range(50, 800);
  bank.kd_dcm = rand_range(-4000, 4000);
  return bank;
}

static std::vector<PresetStep> steps_of(int count, const PresetStep& proto) { return std::vector<PresetStep>(count, proto); }

// A start with a nonzero DAC code, first with e = 0 so that u is the
// reference itself, then with an error
static void test_preset_start() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  const uint32_t codes[] = {1, 700, 2930, 4096, 8191};
  for (int r = 0; r < kRails; r++)
    for (uint32_t dac : codes)
      for (int variant = 0; variant < 3; variant++) {
        PresetStep on;
        on.dac = dac;
        std::vector<PresetStep> steps = steps_of(8, on);
        steps[0].run = false;
        steps[1].e = variant == 2 ? rand_range(-3000, 3000) : 0;
        for (size_t k = 2; k < steps.size(); k++) steps[k].e = rand_range(-1500, 1500);
        run_preset_schedule(tb, r, variant == 0 ? flat_bank() : full_bank(), steps, fig);
      }
  tb.finish();
  report("preset_start", tb, preset_figures(fig));
}

// Presets beyond INT_MAX and below INT_MIN are clamped like any integrator
static void test_preset_clamped() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  unsigned clamped = 0;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      Bank bank = variant < 2 ? flat_bank() : full_bank();
      PresetStep on;
      on.dac = 3000;
      if (variant % 2 == 0) {
        bank.int_max = 5000;  // preset is 12288 u
      } else {
        on.dac = 500;
        bank.int_min = 4000;  // preset is 2048 u
        bank.int_max = 9000;
      }
      std::vector<PresetStep> steps = steps_of(10, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) steps[k].e = k == 1 ? 500 : rand_range(-800, 800);
      // Leave diode emulation into the same clamp
      for (size_t k = 4; k < 7; k++) steps[k].de = true;
      const size_t base = run_preset_schedule(tb, r, bank, steps, fig);
      if (tb.records_[r].size() > base + 1) {
        const int64_t limit = (variant % 2 == 0 ? bank.int_max : bank.int_min) * 4096;
        if (tb.records_[r][base + 1].integ == limit)
          clamped++;
        else
          tb.error("first sample's model integrator " + std::to_string(tb.records_[r][base + 1].integ) +
                   " is not the clamp " + std::to_string(limit));
      }
    }
  tb.finish();
  report("preset_clamped", tb, preset_figures(fig) + " clamped_starts=" + std::to_string(clamped));
}

// Diode emulation hands over to continuous conduction through ref_de
// falling, and through ref_down rising with DE_EN set
static void test_preset_handover() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      const bool via_down = variant >= 2;
      PresetStep on;
      std::vector<PresetStep> steps = steps_of(20, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].dac = uint32_t(1200 + 37 * k);
        steps[k].e = rand_range(-1000, 1000);
        if (via_down) {
          steps[k].de_en = true;
          steps[k].down = (k >= 7 && k < 12) || k >= 15;
        } else {
          steps[k].de = k < 8 || (k >= 12 && k < 15);
        }
      }
      run_preset_schedule(tb, r, variant % 2 ? full_bank() : flat_bank(), steps, fig);
    }
  // With DE_EN clear, ref_down alone never presets
  for (int r = 0; r < kRails; r++) {
    PresetStep on;
    std::vector<PresetStep> steps = steps_of(12, on);
    steps[0].run = false;
    for (size_t k = 1; k < steps.size(); k++) {
      steps[k].dac = uint32_t(900 + 50 * k);
      steps[k].down = k % 3 == 0;
      steps[k].e = 200;
    }
    run_preset_schedule(tb, r, flat_bank(), steps, fig);
  }
  tb.finish();
  report("preset_handover", tb, preset_figures(fig));
}

// The request toggles on consecutive samples, so every other sample presets
static void test_preset_toggle() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 3; variant++) {
      PresetStep on;
      std::vector<PresetStep> steps = steps_of(24, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].dac = uint32_t(rand_range(100, 6000));
        steps[k].e = rand_range(-2000, 2000);
        if (variant == 2) {
          steps[k].de_en = true;
          steps[k].down = k % 2 == 0;
        } else {
          steps[k].de = k % 2 == 1;
        }
      }
      run_preset_schedule(tb, r, variant == 1 ? full_bank() : flat_bank(), steps, fig);
    }
  tb.finish();
  report("preset_toggle", tb, preset_figures(fig));
}

// A start while the request is set presets once, and its fall presets again
static void test_preset_start_in_de() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      PresetStep on;
      std::vector<PresetStep> steps = steps_of(16, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].dac = uint32_t(200 * k);
        steps[k].e = k == 1 ? 0 : rand_range(-1500, 1500);
        if (variant >= 2) {
          steps[k].de_en = true;
          steps[k].down = k >= 9;
        } else {
          steps[k].de = k < 9;
        }
      }
      run_preset_schedule(tb, r, variant % 2 ? full_bank() : flat_bank(), steps, fig);
    }
  tb.finish();
  report("preset_start_in_de", tb, preset_figures(fig));
}

// After a preset the previous clamp flags count as clear: the sample that
// leaves discontinuous conduction integrates although the output before was
// clamped high and q > 0
static void test_preset_clears_clamp() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 2; variant++) {
      Bank bank;
      bank.kp = 1500;
      bank.ki = 3000;
      bank.kd = 0;
      bank.kp_dcm = 1500;
      bank.ki_dcm = 3000;
      PresetStep on;
      on.e = 1200;
      on.dac = 2000;
      on.de = true;
      on.de_en = true;
      on.light = true;  // discontinuous until the hand-over
      on.dcm_u = 200;
      on.ceiling = 300;
      std::vector<PresetStep> steps = steps_of(12, on);
      steps[0].run = false;
      for (size_t k = 6; k < steps.size(); k++) {
        steps[k].de = false;
        steps[k].de_en = false;
        steps[k].ceiling = 0x3FFFF;
        steps[k].dac = 2500;
      }
      if (variant) steps[6].e = -1200;  // q < 0 after a clamp high integrates anyway
      const size_t base = run_preset_schedule(tb, r, bank, steps, fig);
      if (tb.records_[r].size() > base + 6) {
        if (!tb.records_[r][base + 5].clamp_hi) tb.error("output before the hand-over was not clamped high");
        const int64_t expected = spec_integrator(bank, 2500 * 16777, steps[6].e, 0x3FFFF);
        const uint32_t u = spec_output(bank, steps[6].e, expected, 0x3FFFF);
        if (tb.rtl_u_[r][base + 6] != u)
          tb.error("hand-over after a clamp: expected u=" + std::to_string(u) + ", seen u=" +
                   std::to_string(tb.rtl_u_[r][base + 6]));
        fig.checked++;
      }
    }
  tb.finish();
  report("preset_clears_clamp", tb, preset_figures(fig));
}

// The rail stops and restarts between two boundaries, with no sample in
// between; the next sample starts from cleared state and the preset
static void test_stop_restart() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  int restarts = 0;
  // Stops start after the boundary (at most 5 cycles after the arrival) and
  // end before the next arrival; the earliest fall inside the MAC window.
  const int stops[][2] = {{6, 1}, {6, 4}, {7, 3}, {8, 2}, {9, 1}, {11, 4}, {12, 2}, {13, 1}, {14, 1}};
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 3; variant++) {
      // The last variant keeps the DAC at zero, so only the cleared state
      // tells a restart from a continued run
      PresetStep on;
      std::vector<PresetStep> steps = steps_of(4 + 4 * int(sizeof stops / sizeof stops[0]), on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].dac = variant == 2 ? 0 : uint32_t(rand_range(200, 5000));
        steps[k].e = rand_range(-2500, 2500);
        steps[k].de = variant != 2 && k % 4 == 2;
      }
      for (size_t i = 0; i < sizeof stops / sizeof stops[0]; i++) {
        PresetStep& step = steps[3 + 4 * i];
        step.stop_at = stops[i][0];
        step.stop_length = stops[i][1];
        restarts++;
      }
      run_preset_schedule(tb, r, variant ? full_bank() : flat_bank(), steps, fig);
    }
  tb.finish();
  report("stop_restart", tb, preset_figures(fig) + " restarts=" + std::to_string(restarts));
}

// The DAC code moves every sample in forced conduction, up and down, then
// stands still, then moves in diode emulation where nothing is fed forward
static void test_slew_feedforward() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      PresetStep on;
      on.dac = 3200;
      std::vector<PresetStep> steps = steps_of(48, on);
      steps[0].run = false;
      int64_t dac = 3200;
      for (size_t k = 2; k < steps.size(); k++) {
        if (k < 16) dac -= rand_range(0, 40);
        else if (k < 26) dac += rand_range(0, 25);
        else if (k >= 32 && k < 40) dac += rand_range(-3, 3);
        steps[k].dac = uint32_t(clip(dac, 0, 8191));
        steps[k].e = rand_range(-600, 600);
        steps[k].de = k >= 36;
      }
      // The last variant walks the code from the top of the range to zero
      if (variant == 3)
        for (size_t k = 1; k < steps.size(); k++) steps[k].dac = uint32_t(k < 20 ? 8191 - 400 * (k - 1) : 0);
      run_preset_schedule(tb, r, variant == 0 ? flat_bank() : full_bank(), steps, fig);
    }
  tb.finish();
  report("slew_feedforward", tb, preset_figures(fig));
}

// Diode emulation below the critical current (dcm_light), forced conduction
// through ref_down, diode emulation above it and back: every change of mode
// presets the integrator with that mode's command, and nothing else does
static void test_mode_switch() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      PresetStep on;
      on.dac = 4000;
      on.de_en = true;
      on.light = true;
      on.dcm_u = uint32_t(rand_range(0, 3000));
      std::vector<PresetStep> steps = steps_of(40, on);
      steps[0].run = false;
      steps[1].de = true;  // soft-start into discontinuous conduction
      for (size_t k = 1; k < steps.size(); k++) steps[k].e = rand_range(-900, 900);
      // A down-slew forces conduction whatever the current
      for (size_t k = 8; k < 20; k++) {
        steps[k].down = true;
        steps[k].dac = uint32_t(4000 - 30 * (k - 7));
      }
      for (size_t k = 20; k < steps.size(); k++) steps[k].dac = 3640;
      // Above the critical current, a one-sample down-slew, a new command
      for (size_t k = 24; k < 27; k++) steps[k].light = false;
      steps[28].down = true;
      for (size_t k = 31; k < steps.size(); k++) steps[k].dcm_u = uint32_t(rand_range(0, 3000));
      if (variant == 3) steps[20].ceiling = 1000;  // the preset meets the ceiling
      if (variant == 2) steps[33].de_en = false;  // diode emulation disabled for one sample
      run_preset_schedule(tb, r, variant == 0 ? flat_bank() : full_bank(), steps, fig);
    }
  tb.finish();
  if (fig.switches == 0) tb.error("no change of mode was produced");
  report("mode_switch", tb, preset_figures(fig));
}

// Injected error: small values, values that saturate the context error and
// the same stream with zero injection
static void test_injection() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  unsigned saturated = 0;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      PresetStep on;
      on.dac = 2400;
      std::vector<PresetStep> steps = steps_of(30, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].e = rand_range(-4000, 4000);
        steps[k].inj = variant == 1 ? 0 : rand_range(-2000, 2000);
        if (variant >= 2 && k % 5 == 0) {
          steps[k].e = (k % 10 ? 1 : -1) * rand_range(90000, 131071);
          steps[k].inj = (k % 10 ? 1 : -1) * rand_range(60000, 131071);
          saturated++;
        }
      }
      run_preset_schedule(tb, r, variant == 0 || variant == 2 ? flat_bank() : full_bank(), steps, fig);
    }
  tb.finish();
  unsigned dsat = 0;
  for (int r = 0; r < kRails; r++) dsat += tb.dsat_rtl_[r];
  if (dsat < saturated) tb.error("fewer comp_dsat pulses than saturated context errors");
  report("injection", tb, preset_figures(fig) + " saturated_sums=" + std::to_string(saturated));
}

// The integrator never rises above the output's upper clamp: a start preset
// above the ceiling, and a ceiling that falls under a running integrator
static void test_integrator_ceiling() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      Bank bank = variant < 2 ? flat_bank() : full_bank();
      PresetStep on;
      on.dac = 3000;  // preset 12288 u
      std::vector<PresetStep> steps = steps_of(30, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].e = rand_range(0, 1500);
        steps[k].ceiling = k < 10 ? (variant % 2 ? 9000 : 0x3FFFF) : uint32_t(11000 - 200 * (k - 10));
      }
      if (variant % 2) bank.u_max = 10000;
      run_preset_schedule(tb, r, bank, steps, fig);
    }
  tb.finish();
  report("integrator_ceiling", tb, preset_figures(fig));
}

// Hand-back fill from lvr_nlt: the next run sample starts its integrator
// from fill_u << 12, held or not, with every bank kind and moving DAC codes
static void test_fill_handback() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 4; variant++) {
      PresetStep on;
      on.dac = 3000;
      std::vector<PresetStep> steps = steps_of(40, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) {
        steps[k].e = rand_range(-1200, 1200);
        steps[k].dac = uint32_t(3000 + (variant == 3 ? 2 * int(k) : 0));
        if (k % 6 == 2) {
          steps[k].fill_at = int(rand_range(6, 14));
          steps[k].fill_u = uint32_t(rand_range(9000, 16000));
        }
        // Held through the event, released in the fill's own sample
        steps[k].hold = variant == 2 && (k % 6 == 0 || k % 6 == 1 || k % 6 == 2);
      }
      run_preset_schedule(tb, r, variant == 0 ? flat_bank() : full_bank(), steps, fig);
    }
  tb.finish();
  if (fig.fills == 0) tb.error("no fill was taken");
  report("fill_handback", tb, preset_figures(fig));
}

// Fill pulses against the rules around them: before and at the boundary, a
// second pulse that replaces the first, a start that wins, a stop that drops
// it, leaving and returning to diode emulation, and clamps after a fill
static void test_fill_edges() {
  Tb tb;
  tb.reset();
  PresetFigures fig;
  unsigned near = 0;
  for (int r = 0; r < kRails; r++)
    for (int variant = 0; variant < 3; variant++) {
      Bank bank = variant == 0 ? flat_bank() : full_bank();
      if (variant == 2) {
        bank.int_max = 11000;
        bank.u_max = 11100;
        bank.ki = rand_range(200, 400);
        bank.kp = rand_range(1000, 3000);
      }
      PresetStep on;
      on.dac = 3000;
      on.de_en = true;
      on.down = true;
      std::vector<PresetStep> steps = steps_of(44, on);
      steps[0].run = false;
      for (size_t k = 1; k < steps.size(); k++) steps[k].e = rand_range(-900, 900);
      // Pulses near the boundary: the arrival cycle and the cycles after it
      for (int c = 0; c < 6; c++) {
        steps[2 + 2 * c].fill_at = c;
        steps[2 + 2 * c].fill_u = uint32_t(10000 + 500 * c);
        near++;
      }
      // The second of two pulses wins
      steps[15].fill_at = 8;
      steps[15].fill_u = 9000;
      steps[16].fill_at = 0;
      steps[16].fill_u = 14000;
      // A fill before a stop is dropped, and the restart is a start
      steps[19].fill_at = 7;
      steps[19].fill_u = 15000;
      steps[19].stop_at = 9;
      steps[19].stop_length = 4;
      // A fill meets a start after a stopped sample, and a pulse after the
      // run level rises waits for the start, which wins
      steps[22].fill_at = 8;
      steps[22].fill_u = 15500;
      steps[23].run = false;
      steps[23].fill_at = 13;
      steps[23].fill_u = 16500;
      // A fill on the return to diode emulation and on leaving it again
      for (size_t k = 26; k < 32; k++) steps[k].down = false;
      steps[25].fill_at = 9;
      steps[25].fill_u = 12500;
      steps[31].fill_at = 9;
      steps[31].fill_u = 13500;
      // Fills above the clamps, and a fill right after a clamped output with
      // the error still pushing up, where the old clamp flag must not count
      steps[34].fill_at = 10;
      steps[34].fill_u = 200000;
      steps[35].fill_at = 10;
      steps[35].fill_u = 8000;
      for (size_t k = 33; k < 37; k++) steps[k].e = 3000;
      steps[36].fill_at = 10;
      steps[36].fill_u = 0;
      steps[38].fill_at = 10;
      steps[38].fill_u = 262143;
      run_preset_schedule(tb, r, bank, steps, fig);
    }
  tb.finish();
  if (fig.fills < 8) tb.error("fewer fills taken than the schedule calls for");
  report("fill_edges", tb, preset_figures(fig) + " pulses_near_boundary=" + std::to_string(near));
}

// Ends of a ramp at every cycle of the sample period, in discontinuous and
// continuous mode, against a pending fill, a start and a stopped rail
static void test_ramp_end() {
  Tb tb;
  tb.reset();
  enable_all(tb);
  for (int r = 0; r < kRails; r++) {
    load_bank(tb, r, random_bank());
    tb.de_en_[r] = true;
    tb.light_[r] = true;
    tb.dac_[r] = 3000;
    tb.dcm_u_[r] = 6500;
  }
  Streams s;
  for (int r = 0; r < kRails; r++) s.offset[r] = default_offset(r);
  s.error = [&](int, int) { return rand_range(-300, 300); };
  const int period = 3 * kSamplePeriod + 1;
  s.each_cycle = [&](int c) {
    const int round = c / (period * kSamplePeriod);
    for (int r = 0; r < kRails; r++) {
      tb.light_[r] = round != 1;
      if (c % period == 0) {
        tb.ramp_pulse_[r] = true;
        tb.load_u_[r] = uint32_t(rand_range(0, 8000));
      }
      if (round == 2 && c % period == period - 3) {
        tb.fill_pulse_[r] = true;
        tb.fill_u_[r] = uint32_t(rand_range(9000, 13000));
      }
      if (round == 3 && c % (4 * period) == 2) tb.run_[r] = false;
      if (round == 3 && c % (4 * period) == 9) tb.run_[r] = true;
    }
  };
  run_streams(tb, s, 4 * period * kSamplePeriod);
  tb.finish();
  unsigned presets = 0;
  for (int r = 0; r < kRails; r++) presets += tb.ramp_presets_[r];
  if (presets == 0) tb.error("no ramp-end preset was taken");
  report("ramp_end", tb, "ramp_presets=" + std::to_string(presets));
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string trace = "comp_trace.txt";
  std::string only;
  uint64_t seed = 20260101;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--trace=", 0) == 0) trace = arg.substr(8);
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("--only=", 0) == 0) only = arg.substr(7);
  }
  auto want = [&](const char* name) { return only.empty() || only == name; };
  std::printf("lvr_comp unit testbench, build %s (rails %d, phases %d), seed %" PRIu64 "\n", kBuild.c_str(), kRails,
              kPhases, seed);
  rng.seed(seed);

  if (want("reset_idle")) test_reset_idle();
  for (uint64_t k = 0; k < 3; k++) {
    rng.seed(seed + k);
    if (want("random")) test_random(k);
  }
  rng.seed(seed + 10);
  if (want("arrival")) test_arrival();
  if (want("directed")) test_directed();
  if (want("swap")) test_swap_boundary();
  if (want("count")) test_count_boundary();
  if (want("transient")) test_swap_transient();
  if (want("ceiling")) test_ceiling_windup();
  if (want("overrun")) test_overrun();
  if (want("start")) test_start_fresh();
  if (want("linear")) test_linear(trace);
  rng.seed(seed + 20);
  if (want("preset")) {
    test_preset_start();
    test_preset_clamped();
    test_preset_handover();
    test_preset_toggle();
    test_preset_start_in_de();
    test_preset_clears_clamp();
  }
  if (want("stop_restart")) test_stop_restart();
  rng.seed(seed + 30);
  if (want("slew")) test_slew_feedforward();
  if (want("mode_switch")) test_mode_switch();
  if (want("injection")) test_injection();
  if (want("integrator_ceiling")) test_integrator_ceiling();
  rng.seed(seed + 40);
  if (want("fill")) {
    test_fill_handback();
    test_fill_edges();
  }
  rng.seed(seed + 50);
  if (want("ramp_end")) test_ramp_end();

  // Latency summary over every record of every test
  std::printf("  comp_%s_latency: records=%u boundary_wait=%d..%d record_delay=%d swap_ready_latency_max=%" PRIu64
              " violations=%u\n",
              kBuild.c_str(), totals.records, totals.min_wait, totals.max_wait, kCompLatency, totals.swap_ready,
              totals.latency_errors);
  if (totals.latency_errors == 0 && totals.records > 0)
    std::printf("RESULT comp_%s_latency PASS\n", kBuild.c_str());
  else
    std::printf("RESULT comp_%s_latency FAIL %u timing violations\n", kBuild.c_str(), totals.latency_errors);
  return 0;
}
