// Loire-VRC transaction-level reference model
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace lvr {

// Fixed-point helpers
int64_t sext(uint64_t value, int width);
int64_t sat_s(int64_t value, int width);
int64_t sat_u(int64_t value, int width);
int64_t asr(int64_t value, int shift);

constexpr int kClasses = 7;
enum FaultClass { FC_PHASE_OC = 0, FC_TOTAL_OC, FC_OV, FC_UV, FC_OT, FC_VIN_UV, FC_LOF };
enum RailState { RAIL_OFF = 0, RAIL_SOFTSTART, RAIL_ON, RAIL_SOFTSTOP, RAIL_SHUTDOWN, RAIL_WAIT, RAIL_LATCHED };
enum RefState { REF_IDLE = 0, REF_PARK, REF_RAMP, REF_REG, REF_STOP, REF_HOLD };
enum Response { RESP_LATCH = 0, RESP_HICCUP = 1, RESP_RETRY = 2 };

// ---------------------------------------------------------------------------
// Error front end, one instance per rail

struct EfeConfig {
  int offset = 0;        // signed code
  unsigned gain = 1024;  // Q1.10
  unsigned threshold = 0;
  unsigned max_replaced = 0;
};

struct EfeSample {
  int64_t e = 0;
  bool sat = false;
  bool outlier = false;
};

class EfeModel {
 public:
  void reset();
  EfeSample sample(int code, const EfeConfig& cfg);
  unsigned outliers() const { return outlier_count_; }

 private:
  bool have_last_ = false;
  int last_code_ = 0;
  EfeSample last_out_;
  unsigned replaced_ = 0;
  unsigned outlier_count_ = 0;
};

// ---------------------------------------------------------------------------
// Compensator

struct Bank {
  int64_t kp = 0, ki = 0, kd = 0;  // signed 18 bits
  uint32_t pole = 0;               // Q0.17
  int64_t int_max = 0x7FFFF;       // signed 20 bits, u LSB
  int64_t int_min = -0x80000;
  uint32_t u_max = 0x3FFFF;
  uint32_t u_min = 0;
  std::vector<uint32_t> gs;  // Q2.10, entry k for k+1 phases
  int64_t kp_dcm = 0, ki_dcm = 0, kd_dcm = 0;  // discontinuous set, signed 18 bits
};

struct CoefSet {
  int64_t kp = 0, ki = 0, kd = 0;
  uint32_t pole = 0;
  int64_t int_max = 0, int_min = 0;
  uint32_t u_max = 0, u_min = 0;
  int bank = 0;   // bank index the set came from
  int count = 0;  // active phase count it was scaled for
  bool dcm = false;  // the discontinuous-conduction set, not scaled by GS
};

// Effective set of a bank for an active phase count
CoefSet effective_set(const Bank& bank, int count, int bank_index);
// Discontinuous-conduction set of a bank: its own gains, unscaled
CoefSet dcm_set(const Bank& bank, int count, int bank_index);

struct CompState {
  int64_t integ = 0;   // 40 bits, 2^-12 u LSB
  int64_t dstate = 0;  // 35 bits
  int64_t e_prev = 0;
  bool clamp_hi = false;
  bool clamp_lo = false;
  bool started = false;  // a run sample has been taken since the start
  bool dcm_prev = false; // conduction mode of the previous run sample
  bool de_prev = false;  // diode-emulation request of the previous run sample
  uint32_t dac_prev = 0; // DAC code at the previous run sample's boundary
  bool fill_pending = false;  // handback preset waiting for the next run sample
  uint32_t fill_u = 0;
};

// Integrator preset per DAC step, 4.096 * 4096 rounded
constexpr int64_t kPresetPerCode = 16777;
inline int64_t comp_preset(uint32_t dac) { return int64_t(dac & 0x1FFF) * kPresetPerCode; }
// Command of the integrator preset, u LSB
inline uint32_t comp_preset_command(uint32_t dac) { return uint32_t((comp_preset(dac) + 2048) >> 12); }
// Diode-emulation request of a rail in the boundary cycle
inline bool comp_de_request(bool ref_de, bool ref_down, bool de_en) { return ref_de || (de_en && !ref_down); }

struct CompContext {
  int rail = 0;
  uint64_t boundary = 0;  // cycle of comp_boundary
  int64_t e = 0;    // calibrated error
  int64_t inj = 0;  // loop-identification injection, added at the boundary
  CoefSet set;
  bool hold = false;
  bool run = false;  // sample is run (run level and fresh)
  uint32_t ceiling = 0x3FFFF;
  bool commit = false;
  bool swap = false;
  bool start = false;       // first run sample after a start
  uint32_t dac = 0;         // ref_dac in the boundary cycle
  bool de_request = false;  // comp_de_request() in the boundary cycle
  bool dcm = false;         // discontinuous mode: de_request and dcm_light
  uint32_t dcm_u = 0;       // dcm_u of the rail in the boundary cycle
  bool capped = false;      // pwm_capped of the rail in the boundary cycle
  bool ramp_end = false;    // a ramp's end is pending for this sample
  uint32_t dcm_load_u = 0;  // dcm_load_u of the rail in the boundary cycle
  uint32_t dcm_drop_u = 0;  // dcm_drop_u of the rail in the boundary cycle
};

struct CompRecord {
  int rail = 0;
  uint64_t cycle = 0;  // boundary + 11
  uint32_t u = 0;
  bool run = false, commit = false, swap = false;
  bool clamp_hi = false, clamp_lo = false;
  bool dsat = false;
  // Diagnostics: any saturation or clamp that a linear model would not have
  bool nonlinear = false;
  int64_t u_raw = 0;
  bool preset = false;   // the integrator started from the preset
  bool start = false;    // first run sample after a start (comp_start)
  bool fill = false;     // preset on a change of mode without a hand-back (comp_fill)
  uint32_t preset_u = 0; // comp_preset: the preset's command on a start or fill record
  int64_t feed = 0;      // slew feed-forward added to the integrator
  int64_t integ = 0;     // integrator after the sample
};

constexpr int kCompLatency = 11;

// One sample through the five passes; updates the state
CompRecord comp_step(CompState& state, const CompContext& ctx);

// Start and fresh-sample rule for one rail. run_level is prot_run and not
// ref_prebias; call level() every cycle, sample() on each efe_valid, and
// take() at each boundary to learn which sample is used and whether it runs.
class CompRunTracker {
 public:
  void reset();
  void level(uint64_t cycle, bool run_level);
  void sample(uint64_t cycle, int64_t e);
  struct Taken {
    bool have = false;
    int64_t e = 0;
    uint64_t arrival = 0;
    bool run = false;
    bool start = false;  // first run sample since the run level rose
  };
  Taken take(uint64_t boundary);
  unsigned overruns() const { return overruns_; }

 private:
  bool level_ = false;
  uint64_t start_cycle_ = 0;
  bool fresh_ = false;
  bool pending_ = false;
  int64_t pending_e_ = 0;
  uint64_t pending_at_ = 0;
  unsigned overruns_ = 0;
};

// ---------------------------------------------------------------------------
// Feed-forward

// PWM_PERIOD as lvr_pwm takes it with a commit
constexpr uint32_t kPeriodMin = 200, kPeriodMax = 1333;
inline uint32_t pwm_taken_period(uint32_t field) { return std::min(std::max(field, kPeriodMin), kPeriodMax); }
// PWM_MIN_ON as lvr_pwm takes it, in 1/32 cycle
constexpr uint32_t kMinOnFloor = 32;
inline uint32_t pwm_taken_min_on(uint32_t field) { return std::max(field, kMinOnFloor); }

uint32_t ff_seed(unsigned index);
uint32_t ff_recip(uint32_t vin_code);
uint32_t ff_scale(uint32_t period, uint32_t recip);
uint32_t ff_ton(uint32_t u, uint32_t scale);
uint32_t ff_ceiling(uint32_t vin_code, uint32_t dmax);

struct FfConfig {
  bool enable = true;
  uint32_t recip = 0x6D3A0;
  uint32_t period = 400;  // PWM_PERIOD; the scale takes it limited
  uint32_t dmax = 922;
  uint32_t filt = 4;  // FF_CTRL.FILT, log2 of the command filter length
};

// Command filter length for a FILT field value
inline int ff_filter_log2(uint32_t filt) { return filt > 4 ? 4 : int(filt); }

// Per rail. A Vin sample takes effect for records at least 16 cycles after
// its vadc_valid; inside that window both values are allowed.
class FfRail {
 public:
  void reset();
  void vin(uint64_t cycle, uint32_t code);
  // The committed values taken with a flagged record, before its filter step
  void commit(const FfConfig& cfg);
  const FfConfig& config() const { return cfg_; }
  // A pending fill from the fill port, taken by the next run record
  void fill(uint32_t value);
  // Allowed on-times for a record reaching lvr_ff in `cycle` (1 or 2 values).
  // Every record of the rail goes through here once, in order, because the
  // command filter keeps the rail's previous run commands. `start` and
  // `preset` are comp_start and comp_preset of the record.
  std::vector<uint32_t> ton(uint64_t cycle, uint32_t u, bool run, bool start = false, uint32_t preset = 0);
  // Filtered command of a record; advances the history
  uint32_t filter(uint32_t u, bool run, bool start, uint32_t preset);
  uint32_t ceiling() const;
  uint32_t latest_vin() const { return vin_now_; }
  // The Vin before the latest sample, which records may still use while
  // vin_settling() holds, up to 16 cycles after the latest vadc_valid
  uint32_t previous_vin() const { return vin_before_; }
  bool vin_settling(uint64_t cycle) const { return have_vin_ && cycle < vin_at_ + 16; }

 private:
  FfConfig cfg_;
  bool have_vin_ = false;
  uint32_t vin_now_ = 0, vin_before_ = 0;
  uint64_t vin_at_ = 0;
  static constexpr int kHistoryDepth = 15;
  uint32_t history_[kHistoryDepth] = {};  // h1 first
  bool length_changed_ = false;
  bool fill_pending_ = false;
  uint32_t fill_value_ = 0;
};

// ---------------------------------------------------------------------------
// Reference generator, one instance per rail

struct RefConfig {
  uint32_t setpoint = 0;
  uint32_t slew = 0x100;
  uint32_t ss_slew = 0x40;
  uint32_t margin_hi = 0, margin_lo = 0;
  int trim = 0;  // signed 1/16 DAC LSB
  uint32_t hyst = 4;
  uint32_t margin_sel = 0;
  uint32_t ov_abs = 6000;
  int64_t droop = 0;  // ff_droop, 1/16 DAC LSB
};

struct RefOut {
  uint32_t dac = 0;
  int state = REF_IDLE;
  bool prebias = false, de = false, down = false;
  bool down_hold = false;  // forced conduction kept after a down-slew
  bool ss_done = false, stop_done = false, abs_check = false;
  bool abs_fault = false;  // the PARK check saw the output at or above the limit
};

// Call sequencer() every cycle with prot_state and prot_start; it returns
// true when an event applied, and a sample in that cycle is then ignored.
// sample() applies the same events itself when they are still due.
class RefModel {
 public:
  void reset();
  void start();                      // prot_start
  void start(const RefConfig& cfg);  // prot_start, with the PARK code on the DAC at once
  bool sequencer(int rail_state, bool start_pulse, const RefConfig& cfg);
  // One error sample of the rail, with the sequencer state in effect
  RefOut sample(int64_t efe_err, bool efe_sat, int rail_state, const RefConfig& cfg);
  const RefOut& out() const { return out_; }
  uint32_t ramp() const { return ramp_; }
  // The DAC update of a sample takes TRIM, the hysteresis and the droop of
  // the next cycle: apply_dac() in that cycle, before its sequencer events.
  // A return to PARK takes PROT_OV_ABS one cycle later, so apply_dac() is
  // called in every cycle while dac_pending() holds.
  bool dac_pending() const { return dac_mode_ != DAC_NONE; }
  bool apply_dac(const RefConfig& cfg);

 private:
  enum DacMode { DAC_NONE, DAC_HYST, DAC_DIRECT, DAC_OV_ABS, DAC_OV_ABS_LATE };
  void update_flags(const RefConfig& cfg);
  void update_dac(const RefConfig& cfg, bool hysteresis);
  int dac_mode_ = DAC_NONE;
  uint32_t ramp_ = 0;
  RefOut out_;
  int park_count_ = 0;
  int ramp_samples_ = 0;
};

// Target of the ramp in 1/256 DAC LSB: setpoint and margin
int64_t ref_target_of(const RefConfig& cfg);

// ref_slew: a register loaded every cycle from the state, ramp and slew hold
// of that cycle. step() takes cycle c (state and ramp before the edge's
// updates, the target and TRIM of the cycle, its sample, whether a
// sequencer event applied, and the state after the edge) and returns
// ref_slew of cycle c + 1.
class RefSlewModel {
 public:
  void reset() { *this = RefSlewModel(); }
  bool step(int state, uint32_t ramp, int64_t target, int trim, bool sample, int64_t err, bool sat, bool event,
            int next_state);
  bool hold() const { return hold_; }

 private:
  bool hold_ = false;
  int count_ = 0;
  int trim_before_ = 0;
  bool have_trim_ = false;
};

// ---------------------------------------------------------------------------
// PWM pulse rules, for checkers

// Sigma-delta step: returns the request in 1/32 cycle and advances acc
uint32_t pwm_request(uint32_t ton, uint32_t& acc);
// Longest on-time in one of the phase's own periods of `length` cycles
uint32_t pwm_max_on(uint32_t dmax, uint32_t length);
// Guarded on-time for a request in one full period (no min-off wait)
uint32_t pwm_guard_on(uint32_t request, uint32_t min_on, uint32_t dmax, uint32_t length);
// Cycle of istrobe after the rise
uint32_t pwm_strobe_offset(uint32_t on);

// Checks edges of one phase at the delay line output, times in 1/32 cycle
class PulseGuardChecker {
 public:
  void configure(uint32_t min_on, uint32_t min_off, uint32_t dmax);
  void period_start(uint64_t t32);
  void rise(uint64_t t32);
  void fall(uint64_t t32);
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  uint32_t min_on_ = 128, min_off_ = 128, dmax_ = 922;
  bool high_ = false;
  bool have_fall_ = false;
  uint64_t last_rise_ = 0, last_fall_ = 0;
  bool have_period_ = false;
  uint64_t period_at_ = 0;
  uint64_t on_in_period_ = 0;
  std::vector<std::string> errors_;
};

// ---------------------------------------------------------------------------
// Light load: conduction mode, mode commands and pulse skipping
//
// Double-precision operating-point rules, independent of the datapath that
// computes them in lvr_comp. The stage is ideal apart from the freewheel
// drop VF (0 for synchronous diode emulation).

struct StagePoint {
  double vin = 12.0, vout = 0.75, vf = 0.6;
  double inductance = 150e-9;  // per phase, H
  double period = 1e-6;        // per-phase switching period, s
};

// On-time of continuous conduction, s
double light_ccm_on_time(const StagePoint& p);
// On-time that delivers `phase_current` in discontinuous conduction, s
double light_dcm_on_time(const StagePoint& p, double phase_current);
// Peak-to-peak ripple of a pulse of `on_time`, A
double light_ripple(const StagePoint& p, double on_time);
// Per-phase current below which a stage in diode emulation is discontinuous:
// half the ripple of the longest on-time whose current still falls to zero
// within the period, T (Vout + VF) / (Vin + VF)
double light_critical_current(const StagePoint& p);
// Voltage command (u LSB, 2^-14 V) whose feed-forward on-time is `on_time`
double light_command(const StagePoint& p, double on_time);

// Applied mode of a rail from its diode-emulation request, per-phase
// current and half the ripple of its last on-time, held to the plant. The
// design enters discontinuous conduction below 1/2 of that half ripple and
// leaves above 13/16 of it, and we allow a quarter more either way because
// the plant's current stands in for the design's filtered one.
struct ModeAllowed {
  bool ccm = true, dcm = false;
};
ModeAllowed light_mode_allowed(bool de_request, double phase_current, double half_ripple);

// Light-load detection of lvr_comp_dcm, in the design's own codes

// Filtered total current F_i (8 fraction bits), one step per boundary, from
// the clamped input i
int64_t dcm_filter_step(int64_t filtered, int64_t current);

// Signed running average with 8 fraction bits, time constant 2^shift samples
inline int64_t dcm_average_step(int64_t average, int64_t x, int shift) {
  return average + asr(x * 256 - average, shift);
}
// Average as a current code, clamped to 16 bits
inline uint32_t dcm_average_value(int64_t average) {
  return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(asr(average, 8), 0), 65535));
}
constexpr int kDcmInputShift = 4;  // E, isn_est_total
constexpr int kDcmLoadShift = 7;   // A, nlt_load_est

struct DcmOperands {
  uint32_t current = 0;   // F_i >> 8, 3.90625 mA
  uint32_t count = 1;     // max(phm_count, 1)
  uint32_t inductance = 0;  // PH_IND of the rail's lowest phase, nH
  uint32_t vin = 0;       // ff_vin, 5 mV
  uint32_t dac = 0;       // ref_dac, 0.25 mV
  uint32_t vf = 0;        // ISN_CTRL.VF, 0.25 mV
  uint32_t period = 0;    // ff_period, the limited PWM_PERIOD of the scale's commit, cycles
  uint32_t ton = 0;       // last on-time record, 1/512 cycle
  uint32_t min_on = 0;    // PWM_MIN_ON with its floor, x 16, 1/512 cycle
  uint32_t scale = 0;     // lvr_ff's scale
  uint32_t load = 0;      // load estimate L, 3.90625 mA
  bool operator==(const DcmOperands& o) const {
    return current == o.current && count == o.count && inductance == o.inductance && vin == o.vin &&
           dac == o.dac && vf == o.vf && period == o.period && ton == o.ton && min_on == o.min_on &&
           scale == o.scale && load == o.load;
  }
};

struct DcmResult {
  bool light = false;
  uint32_t command = 0;       // dcm_u
  uint32_t load_command = 0;  // dcm_load_u
  uint64_t z = 0, t = 0;      // on-time squared and on-time of dcm_u, 1/512 cycle
};

// One visit of the engine: the light flag from the flag before, and the
// discontinuous command
DcmResult dcm_visit(const DcmOperands& o, bool light_before);

// Pulse skipping of one rail, cycle by cycle. Commands and m (16 MIN_ON)
// are in 1/512 cycle.
class SkipRail {
 public:
  struct Decision {
    int phase = 0;
    bool pulse = false;
    bool expired = false;  // no decision by the end of cycle M + 3
  };
  void reset() { *this = SkipRail(); }
  // a period start in this cycle that asks for a decision
  void ask(int phase, uint64_t cycle) { asks_.push_back({phase, cycle}); }
  // the decisions of one cycle, after its asks
  std::vector<Decision> step(uint64_t cycle, bool may_switch, bool below, uint32_t command, uint32_t m);
  int64_t accumulator() const { return acc_; }

 private:
  struct Ask {
    int phase;
    uint64_t since;
  };
  std::vector<Ask> asks_;
  int64_t acc_ = 0;
};

// ---------------------------------------------------------------------------
// Protection and rail sequencing

struct ProtConfig {
  uint32_t ov_th = 0x64, ov_rel = 0x14, uv_th = 0x64;
  uint32_t ov_abs = 6000;
  uint32_t vin_uv = 0x640, vin_rel = 0x708;
  uint32_t lof = 64;
  std::array<int, kClasses> resp{};
  uint32_t wait = 0x64, retries = 3;
  uint32_t ot_th = 0x2F4, ot_rel = 0x2A4;
  uint32_t ov_hold = 100;  // PROT_OV_HOLD, 1024 cycles; 0 = no limit
  uint32_t oc_lim = 0x3C00, oc_cnt = 3;  // PROT_OC
  uint32_t toc_lim = 0x7FFFF;            // PROT_TOC
  uint32_t slew = 0x100;                 // PROT_SLEW, 1/256 DAC code per sample
};

// Predicted-peak phase overcurrent: mid-on current i and limit in current
// LSB, on-time in 1/512 cycle, Vin and Vout in 0.25 mV, inductance in nH
bool oc_event(int64_t i, uint32_t ton, uint32_t vin_code, uint32_t ref_dac, uint32_t ind, uint32_t limit);

// Inputs of one cycle
struct ProtInputs {
  bool efe_valid = false;
  int efe_rail = 0;
  int64_t efe_err = 0;
  bool efe_sat = false;
  std::vector<uint32_t> ref_dac;
  std::vector<bool> ref_prebias, ref_abs_check, ref_ss_done, ref_stop_done;
  std::vector<uint32_t> ff_vin;
  std::vector<bool> ff_vin_valid;
  bool tadc_ok = false;
  uint32_t tadc_data = 0;
  int tadc_chan = 0;
  uint32_t phase_map = 0;
  std::vector<bool> rail_en;
  std::vector<uint32_t> fault_clr;  // per rail, class bits
  uint32_t timestamp = 0;
  // current record stream of lvr_isn
  bool isn_valid = false;
  int isn_rail = 0;
  int isn_phase = 0;
  bool isn_retire = false;
  int64_t isn_mid = 0;
  uint32_t isn_ton = 0;
  std::vector<int64_t> isn_total;  // per rail, signed
  std::vector<bool> isn_total_valid;
  std::vector<uint32_t> ph_ind;  // per phase, nH
};

struct ProtRail {
  int state = RAIL_OFF;
  bool start = false, run = false, shutdown = false, hold_low = false;
  uint32_t status = 0;
  uint32_t first_fault = 0;
  std::array<uint32_t, kClasses> lost{};
  std::array<uint32_t, kClasses> cap_value{};  // CAP_VALUE layout, [31] valid
  std::array<uint32_t, kClasses> cap_time{};
  uint32_t retry_count = 0;
  // Internal state
  uint32_t ov_ref = 0;
  uint32_t uv_ref = 0;
  uint32_t ov_allow = 0, uv_allow = 0;  // slew allowances, 1/256 DAC code
  bool hold = false;
  uint64_t hold_timer = 0;  // cycles of the running hold, 1 in its first
  uint32_t responses = 0;  // bit per response code seen since the last start
  uint32_t retry_budget = 255;  // smallest PROT_RETRY count among the set's retry responses
  uint64_t wait_timer = 0;
  uint32_t lof_count = 0;
  uint32_t fired = 0;  // classes that fired in the latest decision
};

// Cycle model of lvr_prot. Call configure() with the committed values of
// the cycle, then step() with the inputs of cycle C; the outputs read
// afterwards are those visible in cycle C + 1. An event keeps the thresholds,
// response, retry count and PROT_SLEW of its class's read cycle until its
// decision.
class ProtModel {
 public:
  static constexpr int kPipe = 2;  // input event in T decides in T + 2
  ProtModel(int rails, int phases);
  void reset();
  void configure(int rail, const ProtConfig& cfg) { cfg_[rail] = cfg; }
  void step(const ProtInputs& in);
  const ProtRail& rail(int r) const { return rails_[r]; }
  uint32_t phase_fault() const { return phase_fault_; }
  bool hot(int phase) const { return hot_[phase]; }
  uint32_t oc_cut() const { return oc_cut_; }
  uint32_t oc_count(int phase) const { return oc_count_[phase]; }
  static constexpr int kOcPipe = 4;  // current record in T decides in T + 4

 private:
  struct Candidate {
    uint32_t classes = 0;
    uint32_t value[kClasses] = {};
    uint32_t where[kClasses] = {};
    bool uv_ok = false;  // undervoltage gating held in T and T + 1
    bool ov_track = false, ov_abs = false;
    bool ov_blank = false;  // pre-bias in T, or prot_start in T or T + 1
    bool release = false;
    bool follow = false;
    uint32_t follow_dac = 0;
    uint32_t oc_phases = 0;
    bool sample = false, ov_expire = false, uv_follow = false, uv_expire = false;
    uint32_t ov_allow = 0, uv_allow = 0;
    uint32_t slew = 0;  // PROT_SLEW of the sample's cycle
    int resp[kClasses] = {};  // PROT_RESP of each class's read cycle
    uint32_t retries[kClasses] = {};  // PROT_RETRY count taken with it
  };
  int rails_n_, phases_n_;
  std::vector<ProtConfig> cfg_;
  std::vector<ProtRail> rails_;
  std::vector<bool> hot_;
  uint32_t phase_fault_ = 0;
  // pipe_[0] decides this cycle, pipe_[1] next cycle
  std::vector<std::array<Candidate, kPipe>> pipe_;
  // Phase overcurrent records by age: oc_pipe_[k] entered k + 1 steps ago
  struct OcRecord {
    bool valid = false;
    int rail = 0, phase = 0;
    bool retire = false, event = false, candidate = false;
    uint32_t threshold = 1;
    uint32_t value = 0;
    int resp = RESP_LATCH;
    uint32_t retries = 0;
  };
  std::array<OcRecord, kOcPipe> oc_pipe_{};
  std::vector<uint32_t> oc_count_;
  uint32_t oc_cut_ = 0;
  std::vector<bool> toc_pending_;
};

// ---------------------------------------------------------------------------
// Current sense (lvr_isn) and balance (lvr_bal)

// Reciprocal of the current path: y(x) about 2^32 / (x << n), n leading zeros in 14 bits
uint32_t isn_recip(uint32_t x, int& n);
// Rail factors: Q about 2^32 / P, A about 2^16 (Vin + VF) / (Vout + VF)
uint64_t isn_factor_q(uint32_t period);
uint64_t isn_factor_a(uint32_t vin_code, uint32_t ref_dac, uint32_t vf);
int64_t isn_cal(uint32_t code, uint32_t offset, uint32_t gain);
int64_t isn_temp(int64_t i_cal, bool valid, uint32_t t, uint32_t tc, uint32_t tref);
uint32_t isn_duty(uint32_t ton, uint64_t q);
int64_t isn_avg(int64_t i_t, bool de, uint32_t duty, uint64_t a);

struct IsnRailConfig {
  uint32_t vf = 0x960, retire = 4, tc = 0, tref = 0x164;
};

// Inputs of one cycle
struct IsnInputs {
  bool iadc_ok = false;
  uint32_t iadc_data = 0;
  int iadc_chan = 0;
  bool tadc_ok = false;
  uint32_t tadc_data = 0;
  int tadc_chan = 0;
  uint32_t istrobe = 0;
  std::vector<uint32_t> strobe_ton;  // per phase
  uint32_t strobe_de = 0;
  uint32_t skip = 0;  // pwm_ph_skip: a period skipped below the minimum on-time
  uint32_t active = 0, phase_fault = 0;
  uint32_t phase_map = 0;
  std::vector<bool> run, period_start;  // per rail
  std::vector<uint32_t> period, ff_vin, ref_dac;
  std::vector<IsnRailConfig> cfg;
  std::vector<uint32_t> cal_offset, cal_gain;  // per phase
};

// A record as it enters the pipeline; a sample has one or more allowed
// (duty, avg) pairs while the rail factors change
struct IsnEntry {
  uint64_t cycle = 0;  // enters; on isn_valid 10 cycles later
  int rail = 0, phase = 0;
  bool retire = false;
  int64_t mid = 0;
  uint32_t ton = 0;
  bool de = false;
  std::vector<std::pair<uint32_t, int64_t>> allowed;  // (duty, avg)
};

constexpr int kIsnRecordLatency = 10;

// Cycle model of lvr_isn up to the record stream. step() takes the inputs
// of cycle C; events() are the pulses due in C + 1.
class IsnModel {
 public:
  IsnModel(int rails, int phases);
  void reset();
  bool step(uint64_t cycle, const IsnInputs& in, IsnEntry& entry);
  uint32_t unexp() const { return unexp_; }
  uint32_t overrun() const { return overrun_; }
  uint32_t temp_err() const { return temp_err_; }
  // the event may or may not come (a taken sample that did not enter as a sample)
  uint32_t temp_err_maybe() const { return temp_maybe_; }
  bool claimed(int phase) const { return claimed_[phase]; }

 private:
  struct FactorInputs {
    uint64_t cycle;
    uint32_t period, vin, dac, vf;
  };
  int rails_n_, phases_n_;
  std::vector<bool> pending_, de_, temp_valid_, claimed_;
  std::vector<uint32_t> ton_, temp_, count_;
  std::vector<int> claimed_rail_;
  std::vector<std::vector<FactorInputs>> factors_;  // per rail, newest last
  uint32_t unexp_ = 0, overrun_ = 0, temp_err_ = 0, temp_maybe_ = 0;
};

struct BalRailConfig {
  bool en = true;
  uint32_t kp = 16, ki = 16, limit = 0x200;
  bool operator==(const BalRailConfig& o) const { return en == o.en && kp == o.kp && ki == o.ki && limit == o.limit; }
};

struct BalInputs {
  bool isn_valid = false;
  int isn_rail = 0, isn_phase = 0;
  bool isn_retire = false;
  int64_t isn_avg = 0;
  std::vector<int64_t> total;  // per rail, as seen in this cycle
  std::vector<uint32_t> count;
  std::vector<BalRailConfig> cfg;
  std::vector<bool> run, nlt_hold, respace, skipping;
  uint32_t active = 0, ramping = 0, phase_map = 0;
};

int64_t bal_recip(uint32_t count);

// Cycle model of lvr_bal; trim(p) after step(C) is bal_trim in C + 1
class BalModel {
 public:
  static constexpr int kDecide = 8;
  static constexpr int kTrimWrite = 11;
  static constexpr uint64_t kFreezeCycles = 4096;
  BalModel(int rails, int phases);
  void reset();
  void step(uint64_t cycle, const BalInputs& in);
  int64_t trim(int phase) const { return trim_[phase]; }
  int64_t integrator(int phase) const { return integ_[phase]; }
  bool frozen(int rail) const { return frozen_[rail]; }
  uint64_t updates = 0, discarded = 0;

 private:
  struct Record {
    uint64_t cycle;
    int rail, phase;
    bool retire;
    int64_t avg;
    int64_t total = 0;
    uint32_t count = 0;
    int64_t integ_sum = 0;  // the rail's integrators in cycle X - 2
    BalRailConfig cfg;
    int64_t new_trim = 0;
    bool write_trim = false, clear_trim = false;
  };
  int rails_n_, phases_n_;
  std::vector<Record> pipe_;
  std::vector<int64_t> integ_, trim_;
  std::deque<std::vector<int64_t>> integ_sums_;  // per cycle, newest last: each rail's sum
  std::vector<uint64_t> last_change_;
  std::vector<bool> changed_once_, frozen_;
  uint32_t prev_active_ = 0, prev_map_ = 0;
  bool have_prev_ = false;
};

// ---------------------------------------------------------------------------
// Register file

enum Access { ACC_RO, ACC_RW, ACC_SH, ACC_BK, ACC_W1C, ACC_CMD };

struct RegInfo {
  uint32_t addr = 0;
  std::string name;
  Access access = ACC_RO;
  uint32_t reset = 0;
  uint32_t mask = 0;  // writable or readable bits
};

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
};

class RegModel {
 public:
  RegModel(int rails, int phases);
  void reset();
  const RegInfo* find(uint32_t addr) const;
  // One access, decided from the state of the setup cycle
  ApbResult write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
  ApbResult read(uint32_t addr) const;
  // Sample boundary of a rail; returns true when a commit applied there
  bool boundary(int rail);
  void swap_ready(int rail, bool ready) { swap_ready_[rail] = ready; }
  // A boundary that took a swap
  void swap_taken(int rail);
  bool rail_off(int rail) const { return rail_off_[rail]; }
  void set_rail_off(int rail, bool off) { rail_off_[rail] = off; }
  // Live status injection (W1C sources, RO values)
  void set_ro(uint32_t addr, uint32_t value);
  void raise_status(int rail, uint32_t bits);
  uint32_t shadow(uint32_t addr) const;
  uint32_t committed(uint32_t addr) const;
  int active_bank(int rail) const { return active_bank_[rail]; }
  bool swap_pending(int rail) const { return swap_pending_[rail]; }
  bool commit_pending(int rail) const { return commit_pending_[rail]; }
  const std::vector<RegInfo>& map() const { return map_; }

 private:
  int bank_of(uint32_t addr, int& rail) const;
  int rails_n_, phases_n_;
  std::vector<RegInfo> map_;
  std::vector<uint32_t> value_;      // live or shadow value per map entry
  std::vector<uint32_t> committed_;  // committed copy per map entry
  std::vector<int> active_bank_;
  std::vector<bool> swap_pending_, swap_ready_, commit_pending_, commit_block_;
  std::vector<int> commit_block_count_;
  std::vector<bool> rail_off_;
};

// ---------------------------------------------------------------------------
// Telemetry (lvr_tel)
//
// The model keeps each value as a range. With the inputs of each
// operation's own issue cycle every range is a single value.

constexpr int kTelFrame = 128;
constexpr int kTelQuantities = 5;
enum TelQuantity { kTelVout = 0, kTelIout, kTelVin, kTelPout, kTelPin };

struct TelRange {
  int64_t lo = 0, hi = 0;
  bool holds(int64_t v) const { return v >= lo && v <= hi; }
  void widen(int64_t v) {
    lo = std::min(lo, v);
    hi = std::max(hi, v);
  }
};

int64_t tel_vout(uint32_t dac, int64_t err);
int64_t tel_pout(int64_t vout, int64_t iout);
int64_t tel_prod(int64_t mid, uint32_t duty);
int64_t tel_pin(uint32_t vin, int64_t s);
int64_t tel_average(int64_t sum, int window);
int64_t tel_window_start(int window);
// the 64-bit energy addition, saturating at the limit it passes
int64_t tel_energy_add(int64_t energy, int64_t pin, bool& saturated);
TelRange tel_pout_range(const TelRange& vout, const TelRange& iout);
TelRange tel_pin_range(const TelRange& vin, const TelRange& s);

struct TelRailView {
  TelRange avg[kTelQuantities], min[kTelQuantities], max[kTelQuantities];
  TelRange energy;
  uint32_t windows = 0;
  bool have_minmax = false;
};

struct TelView {
  std::vector<TelRailView> rail;
  std::vector<TelRange> phase_avg;
  bool valid = false;
};

class TelModel {
 public:
  TelModel(int rails, int phases);
  void reset();
  // register writes, acting at the next frame start
  void write_ctrl(int rail, uint32_t win);
  void request_snapshot() { snap_pending_ = true; }
  void request_clear(int rail, bool minmax, bool energy) {
    rail_[rail].clear_minmax |= minmax;
    rail_[rail].clear_energy |= energy;
  }
  // one frame: sample ranges per rail and quantity, per phase current
  void frame(const std::vector<std::array<TelRange, kTelQuantities>>& rail_q, const std::vector<TelRange>& phase_i,
             const std::vector<int>& phase_rail_now);
  const TelView& snapshot() const { return snap_; }
  const TelRailView& live(int rail) const { return rail_[rail].view; }
  // the energy register loaded directly, after the frame's addition
  void load_energy(int rail, int64_t value) { rail_[rail].view.energy = {value, value}; }
  bool e_sat(int rail) const { return rail_[rail].e_sat; }
  void clear_e_sat(int rail) { rail_[rail].e_sat = false; }
  bool snapshot_pending() const { return snap_pending_; }
  uint64_t frames() const { return frames_; }
  int window(int rail) const { return rail_[rail].window; }

 private:
  struct Rail {
    int window = 8, next_window = 8;
    int64_t frames = 0;
    TelRange sum[kTelQuantities];
    TelRailView view;
    bool restart_pending = false, clear_minmax = false, clear_energy = false;
    bool e_sat = false;
  };
  void frame_start();
  void restart(int rail);
  int phase_rail(int phase) const;
  int rails_n_, phases_n_;
  std::vector<Rail> rail_;
  std::vector<TelRange> phase_sum_, phase_avg_;
  std::vector<int> phase_rail_;
  TelView snap_;
  bool snap_pending_ = false;
  uint64_t frames_ = 0;
};

// Loop identification: NCO, sine table, injection and the four sums
int64_t lid_sine(uint32_t k);
int64_t lid_cosine(uint32_t k);
int64_t lid_injection(uint32_t amp, uint32_t k);

struct LidSums {
  int64_t cs = 0, cc = 0, es = 0, ec = 0;
  uint32_t count = 0;
};

class LidModel {
 public:
  // LID_CFG, LID_FREQ and LID_AMP at the start
  void start(uint32_t cfg, uint32_t freq, uint32_t amp);
  // one sample of the measured rail in RUN: returns the injection its
  // boundary adds and correlates the sample
  int64_t sample(int64_t err);
  // the injection after the latest sample is the closing zero
  bool closing() const { return wraps_ == settle_ + periods_; }
  LidSums sums;
  bool running = false, done = false;

 private:
  uint32_t periods_ = 1, settle_ = 0, inc_ = 0, amp_ = 0;
  uint32_t ph_ = 0, wraps_ = 0;
  int64_t inj_next_ = 0;
};

}  // namespace lvr
