// Load steps, transient response and its hand-back on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOn = LVR_SEQ_ON;
constexpr double kEdgeUs = 0.5;           // load step edge
constexpr uint64_t kRecord = 80000;       // 200 us after each step
constexpr uint64_t kRecordLong = 160000;  // 400 us, for the slower loop of a core board
constexpr size_t kBefore = 4000;          // mean before the step, 10 us
constexpr size_t kFinal = 16000;          // settled mean, the last 40 us
constexpr double kCurrentLsb = 3.90625e-3;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0) {
    char text[256];
    std::snprintf(text, sizeof text, format, a, b, c, d);
    return text;
}

struct Checker {
    std::string reason;
    std::string board;  // first pin check or scoreboard failure, reported after the test's own
    uint64_t rises = 0, falls = 0, windows = 0;   // pin checks of earlier runs
    void expect(bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    }
};

// Judges the pin checks and the scoreboard of the run so far, since a
// reset_all clears both
void checkpoint(TestEnv& env, Checker& chk) {
    std::string inv;
    if (!env.invariants_ok(inv) && chk.board.empty()) chk.board = "before a restart, " + inv;
    chk.rises += env.h.rises_checked;
    chk.falls += env.h.falls_checked;
    chk.windows += env.h.duty_windows_checked;
}

void reset_run(TestEnv& env, Checker& chk) {
    if (env.h.cycle > 0) checkpoint(env, chk);
    env.reset_all();
}

bool trans_write(TestEnv& env, int rail, uint32_t offset, uint32_t value) {
    return env.write(LVR_TRANS_REG(rail, offset), value);
}

// Path from the command to the output: switch and DCR of every mapped
// phase in parallel, in 2^-16 x 15.625 mOhm
// NLT_RPATH is the path of one phase, its switch and DCR
uint32_t path_resistance(const TestEnv& env, int rail) {
    double ohms = env.h.plant.switch_resistance + env.board[rail].dcr;
    return static_cast<uint32_t>(std::lround(ohms / (15.625e-3 / 65536.0)));
}

// PH_IND of every phase of the rail from the board, so the overlap cap
// and the predicted peak use the plant's inductance
bool set_inductance(TestEnv& env, int rail) {
    bool ok = true;
    uint32_t nh = static_cast<uint32_t>(std::lround(env.board[rail].inductance * 1e9));
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) ok &= env.write(LVR_PHCFG_REG(p, LVR_Q_IND), nh);
    return ok;
}

double oc_limit_amps() { return LVR_FIELD_GET(LVR_RST_PROT_OC, LVR_PROT_OC_LIMIT) * kCurrentLsb; }

// Light and heavy step levels of the board's rail 0
double light_level() { return kRails == 1 ? 0.10 : 0.25; }

// Output windows of the reset PROT_VOUT, V
double ov_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_OV_TH) * 0.5e-3; }
double uv_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_UV_TH) * 0.5e-3; }

// Largest |e| and |s| (ADC codes) of the rail's last 400 error samples,
// the steady operation just before the thresholds are set. The harness
// has no converter noise, so ripple and dither are all there is.
struct Noise {
    double e_pk = 0.0, s_pk = 0.0;
};

Noise measure_noise(const TestEnv& env, int rail) {
    Noise n;
    std::vector<double> w;
    size_t taken = 0;
    for (auto it = env.h.efe_log.rbegin(); it != env.h.efe_log.rend() && taken < 400; ++it) {
        if (it->rail != rail) continue;
        ++taken;
        n.e_pk = std::max(n.e_pk, std::fabs(it->err / 16.0));
        w.push_back(it->err / 16.0);
    }
    // the reference holds still here, so s is the error's change over K = 2
    for (size_t k = 2; k < w.size(); ++k) n.s_pk = std::max(n.s_pk, std::fabs(w[k - 2] - w[k]));
    return n;
}

// The board's landing rate: SR_up = sqrt(N Vout W / (2 C L)), the
// down-slew's with Vin - Vout, and the smaller of the two
double landing_rate(const TestEnv& env, int rail, double volts) {
    const RailBoard& b = env.board[rail];
    const double w = std::min(uv_window(), ov_window());
    const double up = std::sqrt(b.phases * volts * w / (2.0 * b.capacitance * b.inductance));
    const double down = std::sqrt(b.phases * (env.h.plant.vin - volts) * w / (2.0 * b.capacitance * b.inductance));
    return std::min(up, down);
}

// Detection thresholds by the rule of the transient response's
// specification, from the board's capacitance, ESR, inductance, phase
// count, the crossover of its compensator design and the steady noise, for
// a rail at `volts`. Each magnitude is max(40, Q) at the reset REF_SLEW
// where that fits under its ceiling, and min(40, ceiling) otherwise, which
// lowers the board's rated slew rate to match.
struct Thresholds {
    uint32_t slope = 1, umag = 40, omag = 40;
    double umag_bound = 0.0, omag_bound = 0.0;  // ceilings, V
    double lag = 0.0, landing = 0.0, t_lag = 0.0, rated = 0.0;
    double floor_codes = 0.0, release = 0.0;
    Noise noise;
};

// The reset REF_SLEW in V/s: 1/256 DAC LSB per 40 ns sample
double reset_slew_rate() { return LVR_RST_REF_SLEW / 256.0 * 0.25e-3 / 40e-9; }

Thresholds thresholds(const TestEnv& env, int rail, double volts, double release_amps) {
    const RailBoard& b = env.board[rail];
    const double pi = 3.14159265358979;
    const double fc = env.coef[rail].crossover_hz;
    const double ts = 40e-9;
    Thresholds t;
    // An lvr_nlt without the load estimate detects on the error's own
    // change, and its rule gives every harness board a slope of one code
    // and a magnitude of 40
    if (!env.h.trans_now[rail].load_present) return t;
    t.noise = measure_noise(env, rail);
    const double w = std::min(uv_window(), ov_window());
    const double half_slope = pi * fc * w * 2.0 * ts / 0.5e-3;
    t.slope = static_cast<uint32_t>(std::max(t.noise.s_pk + 1.0, std::floor(half_slope)));

    // ceilings: the ESR step, t_d = 100 ns at dI / C, then the phases' slew
    // to the new load; a step up from the light level to full load, and the
    // release the test holds
    const double step = (1.0 - light_level()) * b.full_load;
    t.release = release_amps > 0.0 ? release_amps : step;
    const double up = b.phases * (env.h.plant.vin - volts) / b.inductance;
    // in a blank the current freewheels through the body diode, or the
    // low-side switch with synchronous diode emulation
    const double vf = env.h.plant.synchronous_de ? 0.0 : env.h.plant.diode_drop;
    const double down = b.phases * (volts + vf) / b.inductance;
    t.umag_bound = uv_window() - step * b.esr - step * 100e-9 / b.capacitance -
                   step * step / (2.0 * up * b.capacitance);
    t.omag_bound = ov_window() - t.release * b.esr - t.release * 100e-9 / b.capacitance -
                   t.release * t.release / (2.0 * down * b.capacitance);
    const double umag_ceiling = std::floor(t.umag_bound / 0.5e-3);
    const double omag_ceiling = std::floor(t.omag_bound / 0.5e-3);

    // tracking lag: velocity error, filter delay of the reset length 16,
    // two samples and half the interleaved reset period
    t.landing = landing_rate(env, rail, volts);
    const double period = LVR_RST_PWM_PERIOD * 2.5e-9;
    t.t_lag = 1.0 / (2.0 * pi * fc) + (16 - 1) / 2.0 * ts + 2.0 * ts + period / (2.0 * b.phases);
    t.floor_codes = std::ceil((reset_slew_rate() * t.t_lag + t.noise.e_pk * 0.5e-3) / 0.5e-3);

    // A release that leaves no ceiling at all is beyond the board's
    // rating, so OMAG then takes UMAG to keep blanks off the ripple.
    const double umag = t.floor_codes <= umag_ceiling ? std::max(40.0, t.floor_codes)
                                                      : std::max(1.0, std::min(40.0, umag_ceiling));
    double omag = umag;
    if (omag_ceiling >= 1.0)
        omag = t.floor_codes <= omag_ceiling ? std::max(40.0, t.floor_codes) : std::min(40.0, omag_ceiling);
    t.umag = static_cast<uint32_t>(umag);
    t.omag = static_cast<uint32_t>(omag);
    const bool fits = t.floor_codes <= umag_ceiling && (omag_ceiling < 1.0 || t.floor_codes <= omag_ceiling);
    t.rated = fits ? reset_slew_rate() : (std::min(umag, omag) - t.noise.e_pk) * 0.5e-3 / t.t_lag;
    t.lag = std::min(reset_slew_rate(), t.rated) * t.t_lag;
    return t;
}

// the thresholds that set_nlt wrote last, the setpoint they were chosen
// for (negative while the reset thresholds are in use) and the release
// the test holds (0 for the full step)
Thresholds last_thresholds[kRails];
double armed_volts[kRails] = {};
double armed_release[kRails] = {};

// Time constant C x ESR of the board's output capacitors in ns
uint32_t board_tau(const TestEnv& env, int rail) {
    return static_cast<uint32_t>(std::lround(env.board[rail].capacitance * env.board[rail].esr * 1e9));
}

// NLT_COUT of the board, C in 10 uF units and, where the register map has
// the field, its TAU
#ifdef LVR_T_NLT_COUT
constexpr bool kHasCout = true;
bool set_cout(TestEnv& env, int rail) {
    uint32_t value = static_cast<uint32_t>(std::lround(env.board[rail].capacitance / 10e-6));
#ifdef LVR_NLT_COUT_TAU_MASK
    value |= LVR_FIELD_SET(LVR_NLT_COUT_TAU, board_tau(env, rail));
#endif
    return trans_write(env, rail, LVR_T_NLT_COUT, value);
}
#else
constexpr bool kHasCout = false;
bool set_cout(TestEnv&, int) { return true; }
#endif

// The tests of the current estimate need NLT_COUT in the register map and
// the estimate in lvr_top, which an older build lacks
void need_estimate(TestEnv& env, Checker& chk) {
    chk.expect(kHasCout, "the register map has no NLT_COUT");
    chk.expect(env.sb.current.estimate_present(), "lvr_top has no current estimate (isn_est)");
}

// NLT_CTRL.LATE, which moves the handback past the turn
bool set_late(TestEnv& env, int rail, uint32_t late) {
#ifdef LVR_NLT_CTRL_LATE_MASK
    const uint32_t ctrl = (LVR_RST_NLT_CTRL & ~LVR_NLT_CTRL_LATE_MASK) | LVR_NLT_CTRL_EN_MASK |
                          LVR_FIELD_SET(LVR_NLT_CTRL_LATE, late);
    return trans_write(env, rail, LVR_T_NLT_CTRL, ctrl);
#else
    (void)env;
    (void)rail;
    return late == 0;
#endif
}

// NLT_CTRL at its reset value with EN set or cleared, the thresholds of
// the rule (or their reset values), NLT_RPATH for the plant, NLT_COUT and
// PH_IND of the board
bool set_nlt(TestEnv& env, int rail, bool on, double volts = 0.75, bool by_rule = true, double release = 0.0) {
    uint32_t ctrl = (LVR_RST_NLT_CTRL & ~LVR_NLT_CTRL_EN_MASK) | (on ? LVR_NLT_CTRL_EN_MASK : 0u);
    bool ok = trans_write(env, rail, LVR_T_NLT_CTRL, ctrl);
    armed_volts[rail] = by_rule ? volts : -1.0;
    armed_release[rail] = release;
    if (by_rule) {
        const Thresholds t = thresholds(env, rail, volts, release);
        last_thresholds[rail] = t;
        const uint32_t under =
            LVR_FIELD_SET(LVR_NLT_UNDER_MAG, t.umag) | LVR_FIELD_SET(LVR_NLT_UNDER_SLOPE, t.slope);
        const uint32_t over = LVR_FIELD_SET(LVR_NLT_OVER_MAG, t.omag) | LVR_FIELD_SET(LVR_NLT_OVER_SLOPE, t.slope);
        ok &= trans_write(env, rail, LVR_T_NLT_UNDER, under);
        ok &= trans_write(env, rail, LVR_T_NLT_OVER, over);
    }
    ok &= trans_write(env, rail, LVR_T_NLT_RPATH, path_resistance(env, rail));
    ok &= set_cout(env, rail);
    ok &= set_inductance(env, rail);
    return ok;
}

// The 100 us after the settings settle the rail. Thresholds by the rule
// are then written again from the noise of this steady stretch, because
// the samples right after a start or a load ramp are not steady.
void settle(TestEnv& env, int rail = 0) {
    env.h.run(40000);
    if (armed_volts[rail] < 0.0 || !env.h.trans_now[rail].load_present) return;
    const Thresholds t = thresholds(env, rail, armed_volts[rail], armed_release[rail]);
    last_thresholds[rail] = t;
    const uint32_t under =
        LVR_FIELD_SET(LVR_NLT_UNDER_MAG, t.umag) | LVR_FIELD_SET(LVR_NLT_UNDER_SLOPE, t.slope);
    const uint32_t over = LVR_FIELD_SET(LVR_NLT_OVER_MAG, t.omag) | LVR_FIELD_SET(LVR_NLT_OVER_SLOPE, t.slope);
    trans_write(env, rail, LVR_T_NLT_UNDER, under);
    trans_write(env, rail, LVR_T_NLT_OVER, over);
    env.commit(rail);
}

// Automatic count held between min and max phases
bool set_phm_auto(TestEnv& env, int rail, uint32_t min, uint32_t max) {
    uint32_t value = (LVR_RST_PHM_AUTO & ~(LVR_PHM_AUTO_MIN_MASK | LVR_PHM_AUTO_MAX_MASK)) |
                     LVR_PHM_AUTO_EN_MASK | LVR_FIELD_SET(LVR_PHM_AUTO_MIN, min) |
                     LVR_FIELD_SET(LVR_PHM_AUTO_MAX, max);
    return trans_write(env, rail, LVR_T_PHM_AUTO, value);
}

double step_slew(const TestEnv& env, int rail, double from, double to) {
    return std::fabs(to - from) * env.board[rail].full_load / kEdgeUs;
}

// One recorded load step of a rail
struct Capture {
    std::vector<size_t> fills, events;             // trace indices
    std::vector<std::pair<uint64_t, uint64_t>> overlaps, blanks;  // cycle intervals
    uint64_t start_cycle = 0;
    uint64_t first_event = 0;
    bool any_event = false, fast = false;
    bool left_on = false;
    uint32_t faults = 0;
    uint32_t count_before = 0, count_max = 0;
    double vmin = 1e9, vmax = -1e9;
    TestEnv::StepFigures fig;
    // the plant when the first event starts: output, inductor total, load
    double event_v = 0.0, event_inductors = 0.0, event_load = 0.0;
    // the criterion at the step's last hand-back
    bool bumpless = false;
    double last_mv = 0.0, last_after_mv = 0.0;
    int early_fails = 0;  // earlier hand-backs with no event after them and past the bound
};

// Bumpless is judged at the step's last hand-back: after it the output never
// departs from its final value further than at that hand-back, plus 1 mV.
// An earlier hand-back passes when another event follows it or when it
// meets the same bound.
void judge_handbacks(const std::vector<float>& trace, Capture& c) {
    c.bumpless = false;
    if (c.fills.empty() || trace.empty()) return;
    const double final = c.fig.final;
    std::vector<float> suffix(trace.size() + 1, 0.0f);
    for (size_t k = trace.size(); k-- > 0;)
        suffix[k] = std::max(suffix[k + 1], static_cast<float>(std::fabs(trace[k] - final)));
    c.early_fails = 0;
    for (size_t n = 0; n < c.fills.size(); ++n) {
        const size_t h = c.fills[n];
        if (h >= trace.size()) continue;
        const double at = std::fabs(trace[h] - final), after = suffix[h];
        const bool holds = after <= at + 1e-3;
        if (n + 1 == c.fills.size()) {
            c.bumpless = holds;
            c.last_mv = at * 1e3;
            c.last_after_mv = after * 1e3;
            continue;
        }
        const bool event_after = std::any_of(c.events.begin(), c.events.end(), [h](size_t e) { return e > h; });
        if (!event_after && !holds) ++c.early_fails;
    }
    c.bumpless = c.bumpless && c.early_fails == 0;
}

// Per-cycle watcher of the transient levels of one rail
struct Watch {
    int rail;
    bool overlap = false, blank = false;
    uint64_t since = 0;
    void cycle(TestEnv& env, Capture& c, size_t index) {
        const TransientRailLevels& t = env.h.trans_now[rail];
        const RailLevels& l = env.h.rail_now[rail];
        if (t.fill) c.fills.push_back(index);
        if (t.event) {
            if (!c.any_event) {
                c.first_event = env.h.cycle;
                c.event_v = env.h.plant.rails[rail].output;
                c.event_load = env.h.plant.rails[rail].load_current;
                for (int p = 0; p < kPhases; ++p)
                    if (env.h.phase_rail[p] == rail) c.event_inductors += env.h.plant.phases[p].current;
            }
            c.any_event = true;
            c.events.push_back(index);
        }
        c.fast = c.fast || t.phm_fast;
        if (t.overlap && !overlap) since = env.h.cycle;
        if (!t.overlap && overlap) c.overlaps.push_back({since, env.h.cycle});
        if (t.blank && !blank) since = env.h.cycle;
        if (!t.blank && blank) c.blanks.push_back({since, env.h.cycle});
        overlap = t.overlap;
        blank = t.blank;
        if (l.seq_state != kOn) c.left_on = true;
        c.faults |= l.fault_status;
        c.count_max = std::max(c.count_max, l.count);
        double v = env.h.plant.rails[rail].output;
        c.vmin = std::min(c.vmin, v);
        c.vmax = std::max(c.vmax, v);
    }
    void close(TestEnv& env, Capture& c) {
        if (overlap) c.overlaps.push_back({since, env.h.cycle});
        if (blank) c.blanks.push_back({since, env.h.cycle});
        overlap = blank = false;
    }
};

// Steps the rail's load to `to` (fraction of full load) with an edge of
// kEdgeUs and records `cycles` after it. `each` runs after every cycle.
template <typename F>
Capture capture_step(TestEnv& env, int rail, double from, double to, uint64_t cycles, F each) {
    Capture c;
    for (int r = 0; r < kRails; ++r) env.h.output_trace[r].clear();
    env.h.record_output = true;
    env.h.run(kBefore);
    c.count_before = env.h.rail_now[rail].count;
    c.start_cycle = env.h.cycle;
    env.set_load(rail, to, step_slew(env, rail, from, to));
    Watch w{rail};
    for (uint64_t k = 0; k < cycles; ++k) {
        env.h.step();
        w.cycle(env, c, env.h.output_trace[rail].size() - 1);
        each();
    }
    w.close(env, c);
    env.h.record_output = false;
    c.fig = TestEnv::step_figures(env.h.output_trace[rail], kBefore, kBefore, kFinal, c.fills);
    judge_handbacks(env.h.output_trace[rail], c);
    return c;
}

Capture capture_step(TestEnv& env, int rail, double from, double to, uint64_t cycles = kRecord) {
    return capture_step(env, rail, from, to, cycles, [] {});
}

std::string step_text(const Capture& c) {
    const TestEnv::StepFigures& f = c.fig;
    return fmt("peak_dev_mv %.2f recovery_us %.1f vmin %.4f vmax %.4f", f.peak_deviation * 1e3, f.recovery_us,
               c.vmin, c.vmax) +
           fmt(" events %.0f handbacks %.0f overlaps %.0f blanks %.0f", static_cast<double>(c.events.size()),
               f.handbacks, static_cast<double>(c.overlaps.size()), static_cast<double>(c.blanks.size())) +
           fmt(" handback_mv %.2f after_mv %.2f bump_margin_mv %.2f final_v %.4f", f.handback_mv, f.after_mv,
               f.margin_mv, f.final) +
           fmt(" last_handback_mv %.2f last_after_mv %.2f early_fails %.0f", c.last_mv, c.last_after_mv,
               c.early_fails) +
           fmt(" faults %.0f left_on %.0f count %.0f->%.0f", c.faults, c.left_on, c.count_before, c.count_max);
}

// The hand-back criterion and a fault-free event on one capture
void judge_event(Checker& chk, const Capture& c, const std::string& what, const std::string& bound = "") {
    chk.expect(!c.left_on && c.faults == 0, what + fmt(": rail left ON, fault status %.0f", c.faults) + bound);
    chk.expect(c.any_event, what + ": no transient event started");
    chk.expect(c.fig.handbacks > 0, what + ": no hand-back");
    chk.expect(c.bumpless || c.fig.handbacks == 0,
               what + fmt(": not bumpless, %.2f mV from the final value at the last hand-back, %.2f mV after",
                          c.last_mv, c.last_after_mv) +
                   fmt(", %.0f earlier hand-backs past the bound with no event after them", c.early_fails) + bound);
}

// Least overshoot of a release that any controller leaves: the stored
// inductor energy at the phases' fastest fall, L / N x dI^2 / (2 C Vout)
double release_floor(const TestEnv& env, int rail, double amps, double volts) {
    const RailBoard& b = env.board[rail];
    return b.inductance / b.phases * amps * amps / (2.0 * b.capacitance * volts);
}


// Least deviation of a load step of `amps` over the kEdgeUs edge when every
// phase slews its current at `volts_across` / L from the first instant. The
// load outruns the phases by amps - S x edge at the end of the edge, and the
// charge of that triangle and the edge's ends up on C.
double step_bound(const TestEnv& env, int rail, double amps, double volts_across) {
    const RailBoard& b = env.board[rail];
    double slope = b.phases * volts_across / b.inductance;
    double excess = std::max(0.0, amps - slope * kEdgeUs * 1e-6);
    return excess * amps / (2.0 * slope * b.capacitance);
}

// A blanked phase has its drive off, so its current falls through the low
// side's body diode at (Vout + Vd) / L
double release_bound(const TestEnv& env, int rail, double amps, double volts) {
    return step_bound(env, rail, amps, volts + env.h.plant.diode_drop);
}

double up_bound(const TestEnv& env, int rail, double amps, double volts) {
    return step_bound(env, rail, amps, env.h.plant.vin - volts);
}

std::string release_bound_text(const TestEnv& env, int rail, double amps, double volts) {
    return fmt(" (the board forces at least %.1f mV, %.1f mV through the body diodes of a blank with the"
               " step's edge, against the %.0f mV OV window)",
               1e3 * release_floor(env, rail, amps, volts), 1e3 * release_bound(env, rail, amps, volts),
               1e3 * ov_window());
}

// Freewheel drop of the plant's stages with every switch off
double freewheel_drop(const TestEnv& env) { return env.h.plant.synchronous_de ? 0.0 : env.h.plant.diode_drop; }

// The specification's release bound: with every phase off a release of dI
// overshoots by at least dI^2 L / (2 N (Vout + VF) C)
double spec_release_bound(const TestEnv& env, int rail, double amps, double volts) {
    const RailBoard& b = env.board[rail];
    return amps * amps * b.inductance / (2.0 * b.phases * (volts + freewheel_drop(env)) * b.capacitance);
}

// Overshoot of an up-slew of `rate` (V/s) at its landing, C SR^2 L / (2 N Vout)
double landing_overshoot(const TestEnv& env, int rail, double rate, double volts) {
    const RailBoard& b = env.board[rail];
    return b.capacitance * rate * rate * b.inductance / (2.0 * b.phases * volts);
}

std::string spec_release_text(const TestEnv& env, int rail, double amps, double volts) {
    return fmt(" (release bound %.1f mV for %.0f A at %.2f V against the %.0f mV OV window)",
               1e3 * spec_release_bound(env, rail, amps, volts), amps, volts, 1e3 * ov_window());
}

// Where a release of `amps` can take the output with the thresholds in use:
// the blank starts OMAG below the output, the output keeps rising for t_d =
// 100 ns at dI / C, and then by the release bound. Past the OV window the
// board cannot hold that release with those thresholds.
double release_reach(const TestEnv& env, int rail, double amps, double volts) {
    const RailBoard& b = env.board[rail];
    return last_thresholds[rail].omag * 0.5e-3 + amps * 100e-9 / b.capacitance +
           spec_release_bound(env, rail, amps, volts);
}

// Rise of the output from the first event's start that the plant's state
// there allows: the inductors' excess over the final load decays at N (Vout
// + VF) / L into C, after t_d at the full excess
double rise_from_event(const TestEnv& env, int rail, const Capture& c, double final_load, double volts) {
    const RailBoard& b = env.board[rail];
    const double excess = std::max(0.0, c.event_inductors - final_load);
    const double slope = b.phases * (volts + freewheel_drop(env)) / b.inductance;
    return excess * 100e-9 / b.capacitance + excess * excess / (2.0 * slope * b.capacitance);
}

// Outcome beyond the board's rating. Undervoltage never trips, and an output
// that leaves the window trips overvoltage first, with the reset response
// (latch) and its capture. A rail in any other state than ON or LATCHED at
// the end counts as a hang.
void judge_beyond(TestEnv& env, Checker& chk, int rail, const Capture& c, double volts, const std::string& what) {
    const bool left = c.vmax > volts + ov_window();
    // the overvoltage hold keeps the rail in SHUTDOWN until its time limit
    env.h.run_until([&] { return env.h.rail_now[rail].seq_state != static_cast<int>(LVR_SEQ_SHUTDOWN); }, 400000);
    const int state = env.h.rail_now[rail].seq_state;
    env.print_figure("beyond_rating", what + fmt(" left_window %.0f vmax %.4f faults %.0f state %.0f", left, c.vmax,
                                                 c.faults, state));
    if (!left) {
        chk.expect(c.faults == 0 && state == kOn, what + fmt(": output inside the window, yet fault status %.0f",
                                                              c.faults));
        return;
    }
    const uint32_t first = LVR_FIELD_GET(env.rail_read(rail, LVR_R_FIRST_FAULT), LVR_FIRST_FAULT);
    const uint32_t stamp = env.rail_read(rail, LVR_R_CAP_TIME(LVR_FC_OV));
    chk.expect((c.faults & LVR_STATUS_FAULT(LVR_FC_OV)) != 0,
               what + fmt(": output %.1f mV above the setpoint without an overvoltage trip", (c.vmax - volts) * 1e3));
    chk.expect(first == LVR_FIRST_FAULT_CLASS(LVR_FC_OV), what + fmt(": first fault 0x%02.0f, not overvoltage", first));
    chk.expect(stamp != 0, what + ": overvoltage capture empty");
    chk.expect(state == static_cast<int>(LVR_SEQ_LATCHED),
               what + fmt(": rail in state %.0f after the overvoltage, not latched", state));
}

// Pin checks inside the event windows: edges judged there, and the totals
struct EdgeCount {
    uint64_t rises = 0, falls = 0;
};

EdgeCount edges_in(const TestEnv& env, int rail, const std::vector<std::pair<uint64_t, uint64_t>>& spans) {
    EdgeCount n;
    for (int p = 0; p < kPhases; ++p) {
        if (env.h.phase_rail[p] != rail) continue;
        for (const Pulse& pulse : env.h.pulses[p]) {
            uint64_t rise = static_cast<uint64_t>(pulse.rise_fs / kCycleFs);
            uint64_t fall = static_cast<uint64_t>(pulse.fall_fs / kCycleFs);
            for (const auto& s : spans) {
                if (rise >= s.first && rise <= s.second) ++n.rises;
                if (fall >= s.first && fall <= s.second) ++n.falls;
            }
        }
    }
    return n;
}

// Cycles to wait before a step that starts at `step_at` so that a period end
// of one of the rail's phases falls in the middle of an overlap seen
// `delay` cycles after the step for `length` cycles in an earlier run. An
// overlap pulse in flight there must fall at that end, so the pin checks
// judge a fall inside the overlap.
uint64_t align_wait(const TestEnv& env, int rail, uint64_t period, uint64_t step_at, uint64_t delay,
                    uint64_t length) {
    const uint64_t target = step_at + delay + length / 2;
    uint64_t wait = 0;
    bool found = false;
    for (int p = 0; p < kPhases; ++p) {
        if (env.h.phase_rail[p] != rail || env.h.phase_starts[p].empty()) continue;
        // the guard's period runs to six cycles after the next start
        uint64_t end = env.h.phase_starts[p].back() + 6;
        while (end < target) end += period;
        if (!found || end - target < wait) wait = end - target;
        found = true;
    }
    return wait;
}

// Falls inside the capture's overlaps, while its pulse records are kept
uint64_t overlap_falls(const TestEnv& env, int rail, const Capture& c) { return edges_in(env, rail, c.overlaps).falls; }

void finish(TestEnv& env, const std::string& test, Checker& chk, const std::vector<const Capture*>& captures) {
    std::string inv;
    bool inv_ok = env.invariants_ok(inv);
    std::vector<std::pair<uint64_t, uint64_t>> overlaps, blanks;
    // pulse records only go back to the latest reset
    for (const Capture* c : captures) {
        if (c->start_cycle < env.reset_cycle) continue;
        overlaps.insert(overlaps.end(), c->overlaps.begin(), c->overlaps.end());
        blanks.insert(blanks.end(), c->blanks.begin(), c->blanks.end());
    }
    EdgeCount in_overlap, in_blank;
    for (int r = 0; r < kRails; ++r) {
        EdgeCount a = edges_in(env, r, overlaps), b = edges_in(env, r, blanks);
        in_overlap.rises += a.rises;
        in_overlap.falls += a.falls;
        in_blank.rises += b.rises;
        in_blank.falls += b.falls;
    }
    chk.rises += env.h.rises_checked;
    chk.falls += env.h.falls_checked;
    chk.windows += env.h.duty_windows_checked;
    env.print_figure(test, fmt("pin_checks rises %.0f falls %.0f duty_windows %.0f", static_cast<double>(chk.rises),
                               static_cast<double>(chk.falls), static_cast<double>(chk.windows)) +
                               fmt(" overlap_rises %.0f overlap_falls %.0f blank_edges %.0f",
                                   static_cast<double>(in_overlap.rises), static_cast<double>(in_overlap.falls),
                                   static_cast<double>(in_blank.rises + in_blank.falls)));
    chk.expect(env.h.transient.seen, "the monitor delivered no transient levels");
    chk.expect(env.h.rises_checked > 0 && env.h.falls_checked > 0 && env.h.duty_windows_checked > 0,
               "pin checks judged no edge in the last run");
    chk.expect(overlaps.empty() || in_overlap.falls > 0, "no pulse edge inside any overlap was checked");
    if (!inv_ok && chk.board.empty()) chk.board = inv;
    if (chk.reason.empty())
        chk.reason = chk.board;
    else if (!chk.board.empty())
        chk.reason += "; " + chk.board;
    env.report(test, chk.reason.empty(), chk.reason);
}

// A rail that tripped on the way up starts again at full load, so that the
// step down still has something to measure
template <typename F> void restart_heavy(TestEnv& env, Checker& chk, double volts, F settings, bool core = false) {
    if (env.h.cycle > 0) checkpoint(env, chk);
    // a core board starts pre-biased, as in its first start
    env.reset_all(core ? volts - 0.02 : 0.0);
    chk.expect(env.start_rails(volts, 1.0), "rails did not reach ON at full load");
    chk.expect(settings() && env.commit(0), "settings not committed after the restart");
    settle(env);
}


// Steps up and down at one setpoint, with the transient response off and
// then on; the response must cut the deviation in both directions
void step_test(TestEnv& env, const std::string& name, double volts) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    const double lo = light_level(), hi = 1.0;
    Capture up[2], down[2];
    for (int on = 0; on < 2; ++on) {
        reset_run(env, chk);
        chk.expect(env.start_rails(volts, lo), "rails did not reach ON");
        chk.expect(set_nlt(env, rail, on != 0, volts) && env.commit(rail), "NLT settings not committed");
        settle(env);
        up[on] = capture_step(env, rail, lo, hi);
        if (up[on].left_on || env.h.rail_now[rail].seq_state != kOn)
            restart_heavy(env, chk, volts, [&] { return set_nlt(env, rail, on != 0, volts); });
        down[on] = capture_step(env, rail, hi, lo);
        const char* label = on ? "nlt_on" : "nlt_off";
        env.print_figure(name, std::string(label) + " up " + step_text(up[on]));
        env.print_figure(name, std::string(label) + " down " + step_text(down[on]));
    }
    const double amps = (hi - lo) * env.board[rail].full_load;
    const bool beyond = spec_release_bound(env, rail, amps, volts) > ov_window();
    const std::string bound = spec_release_text(env, rail, amps, volts);
    env.print_figure(name, fmt("release_bound_mv %.1f release_floor_mv %.1f release_bound_blank_mv %.1f up_bound_mv %.1f",
                               1e3 * spec_release_bound(env, rail, amps, volts),
                               1e3 * release_floor(env, rail, amps, volts),
                               1e3 * release_bound(env, rail, amps, volts), 1e3 * up_bound(env, rail, amps, volts)) +
                               fmt(" beyond_rating %.0f", beyond));
    judge_event(chk, up[1], "step up");
    chk.expect(up[1].fig.peak_deviation < up[0].fig.peak_deviation,
               fmt("step up: deviation %.2f mV with NLT against %.2f mV without", up[1].fig.peak_deviation * 1e3,
                   up[0].fig.peak_deviation * 1e3));
    // the release is the run's last step, so the rail's state is its outcome
    if (beyond) {
        judge_beyond(env, chk, rail, down[1], volts, "step down" + bound);
    } else {
        judge_event(chk, down[1], "step down", bound);
        chk.expect(down[1].fig.peak_deviation < down[0].fig.peak_deviation,
                   fmt("step down: deviation %.2f mV with NLT against %.2f mV without",
                       down[1].fig.peak_deviation * 1e3, down[0].fig.peak_deviation * 1e3) +
                       bound);
    }
    finish(env, name, chk, {&up[1], &down[1]});
}

struct StepRegistrar {
    StepRegistrar() {
        for (double v : {0.6, 0.75, 1.0}) {
            char name[64];
            std::snprintf(name, sizeof name, "nlt_step_v%04d", static_cast<int>(std::lround(v * 1000)));
            std::string n = name;
            test_registry()[n] = [n, v](TestEnv& env) { step_test(env, n, v); };
        }
    }
} step_registrar;

// Step size that the board can take inside the protection windows. Its
// release leaves at least L / N x dI^2 / (2 C Vout) of overshoot with the
// low side on and no credit for the edge, and we make that half the OV
// window, which leaves the other half for the detection threshold.
double fitting_step(const TestEnv& env, int rail, double volts) {
    const RailBoard& b = env.board[rail];
    return std::sqrt(0.5 * ov_window() * 2.0 * b.capacitance * volts * b.phases / b.inductance);
}

// One fitting step up or down, with the transient response off and then
// on. The rail must not trip, the hand-back must be bumpless, and the
// response must cut the deviation.
void fit_test(TestEnv& env, const std::string& name, double volts, bool release) {
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double full = env.board[rail].full_load;
    const double amps = fitting_step(env, rail, volts);
    const double lo = light_level(), hi = lo + amps / full;
    const double from = release ? hi : lo, to = release ? lo : hi;
    const char* direction = release ? "down" : "up";
    const double held = release ? amps : 0.0;
    Capture c[2];
    for (int on = 0; on < 2; ++on) {
        reset_run(env, chk);
        chk.expect(env.start_rails(volts, from), "rails did not reach ON");
        chk.expect(set_nlt(env, rail, on != 0, volts, true, held) && env.commit(rail), "NLT settings not committed");
        settle(env);
        c[on] = capture_step(env, rail, from, to);
        env.print_figure(name, std::string(on ? "nlt_on " : "nlt_off ") + direction + " " + step_text(c[on]));
    }
    // An overlap shorter than the spacing of the phases' period ends may
    // hold no fall. The step is then repeated, placed so that a period end
    // lands in the middle of the overlap.
    if (!c[1].overlaps.empty() && overlap_falls(env, rail, c[1]) == 0) {
        const uint64_t delay = c[1].overlaps[0].first - c[1].start_cycle;
        const uint64_t length = c[1].overlaps[0].second - c[1].overlaps[0].first;
        reset_run(env, chk);
        chk.expect(env.start_rails(volts, from), "rails did not reach ON");
        chk.expect(set_nlt(env, rail, true, volts, true, held) && env.commit(rail), "NLT settings not committed");
        settle(env);
        const uint64_t wait = align_wait(env, rail, LVR_RST_PWM_PERIOD, env.h.cycle + kBefore, delay, length);
        env.h.run(wait);
        c[1] = capture_step(env, rail, from, to);
        env.print_figure(name, std::string("nlt_on aligned ") + direction + " " + step_text(c[1]) +
                                   fmt(" wait %.0f overlap_delay %.0f overlap_cycles %.0f", static_cast<double>(wait),
                                       static_cast<double>(delay), static_cast<double>(length)));
    }

    const double bound = release ? release_bound(env, rail, amps, volts) : up_bound(env, rail, amps, volts);
    const double window = release ? ov_window() : uv_window();
    env.print_figure(name, fmt("step_a %.1f from_a %.1f to_a %.1f", amps, from * full, to * full) +
                               fmt(" floor_mv %.1f bound_mv %.1f window_mv %.0f", 1e3 * release_floor(env, rail, amps, volts),
                                   1e3 * bound, 1e3 * window));
    const std::string limit =
        fmt(" (least deviation the board allows %.1f mV against the %.0f mV window)", 1e3 * bound, 1e3 * window);
    judge_event(chk, c[1], std::string("step ") + direction, limit);
    chk.expect(c[1].fig.peak_deviation < c[0].fig.peak_deviation,
               std::string("step ") + direction +
                   fmt(": deviation %.2f mV with NLT against %.2f mV without", c[1].fig.peak_deviation * 1e3,
                       c[0].fig.peak_deviation * 1e3));
    finish(env, name, chk, {&c[1]});
}

struct FitRegistrar {
    FitRegistrar() {
        for (double v : {0.75, 1.0})
            for (bool release : {true, false}) {
                char name[64];
                std::snprintf(name, sizeof name, "nlt_%s_fit_v%04d", release ? "release" : "stepup",
                              static_cast<int>(std::lround(v * 1000)));
                std::string n = name;
                test_registry()[n] = [n, v, release](TestEnv& env) { fit_test(env, n, v, release); };
            }
    }
} fit_registrar;

// Gain table for fewer active phases than the rail's N. Above the output
// filter's resonance the plant's gain grows with the phase count, so the
// entry for n phases scales the gains by N / n (the table's format stops at
// 4) and keeps the designed crossover.
bool load_gain_schedule(TestEnv& env, int rail) {
    int target = static_cast<int>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK)) ^ 1;
    const Coefficients& k = env.coef[rail];
    bool ok = env.write(LVR_BANK_REG(rail, target, LVR_B_KP), static_cast<uint32_t>(k.kp) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_POLE), k.pole);
    const double phases = env.board[rail].phases;
    for (int e = 0; e < kPhases; ++e) {
        double scale = e + 1 <= phases ? phases / (e + 1) : 1.0;
        long gs = std::min<long>(LVR_GS_MASK, std::lround(scale * LVR_RST_GS));
        ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_GS(e)), static_cast<uint32_t>(gs));
    }
    ok &= env.rail_write(rail, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
    bool swapped = env.h.run_until([&] {
        uint32_t now = env.rail_read(rail, LVR_R_RAIL_STATUS);
        return !LVR_FIELD_GET(now, LVR_RAIL_STATUS_SWAP_PENDING) &&
               static_cast<int>(LVR_FIELD_GET(now, LVR_RAIL_STATUS_ACTIVE_BANK)) == target;
    }, 4000);
    return ok && swapped;
}

// Brings rail 0 to `phases` active phases under the automatic count at light
// load, then loads it to `amps`
bool start_with_count(TestEnv& env, Checker& chk, uint32_t phases, double amps, uint32_t cap = LVR_RST_PHM_CAP) {
    const int rail = 0;
    env.reset_all();
    chk.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    chk.expect(load_gain_schedule(env, rail), "gain table not swapped in");
    // the response stays off while the count settles and the load ramps
    // in, so only the step itself can add phases
    bool ok = set_nlt(env, rail, false) && set_phm_auto(env, rail, phases, phases) &&
              trans_write(env, rail, LVR_T_PHM_CAP, cap) && env.commit(rail);
    chk.expect(ok, "NLT and PHM_AUTO not committed");
    bool shed = env.h.run_until([&] { return env.h.rail_now[rail].count == phases; }, 400000);
    chk.expect(shed, fmt("automatic count did not reach %.0f phases", phases));
    env.set_load(rail, amps / env.board[rail].full_load, 1.0);
    uint64_t events = 0, fast = 0;
    uint32_t faults = 0;
    env.h.run_until([&] {
        events += env.h.trans_now[rail].event;
        fast += env.h.trans_now[rail].phm_fast;
        faults |= env.h.rail_now[rail].fault_status;
        return env.h.plant.rails[rail].load_current == env.h.plant.rails[rail].load_target;
    }, 2000000);
    chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT_CTRL.EN not committed");
    settle(env);
    env.print_figure("count_" + std::to_string(phases),
                     fmt("at_step count %.0f seq %.0f faults %.0f vout %.4f", env.h.rail_now[rail].count,
                         env.h.rail_now[rail].seq_state, faults, env.h.plant.rails[rail].output) +
                         fmt(" events_in_ramp %.0f fast_adds_in_ramp %.0f", static_cast<double>(events),
                             static_cast<double>(fast)));
    chk.expect(env.h.rail_now[rail].count == phases,
               fmt("count %.0f at the step instead of %.0f", env.h.rail_now[rail].count, phases));
    chk.expect(env.h.rail_now[rail].seq_state == kOn, "rail left ON before the step");
    return chk.reason.empty();
}

int mapped_phases(const TestEnv& env, int rail) {
    int n = 0;
    for (int p = 0; p < kPhases; ++p) n += env.h.phase_rail[p] == rail;
    return n;
}

}  // namespace

// Review case: 150 A to 650 A with rail 0 of the large build on 3 phases.
// The capacity limit is raised to 52 A per phase, so that the 150 A before
// the step does not already add every phase.
LVR_TEST(nlt_fast_add_three_phases) {
    const std::string name = "nlt_fast_add_three_phases";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    if (kRails == 1) {
        env.report(name, false, "needs the large build");
        return;
    }
    uint32_t cap = (LVR_RST_PHM_CAP & ~LVR_PHM_CAP_CAP_MASK) |
                   LVR_FIELD_SET(LVR_PHM_CAP_CAP, static_cast<uint32_t>(std::lround(52.0 / kCurrentLsb)));
    Capture c;
    if (start_with_count(env, chk, 3, 150.0, cap)) {
        c = capture_step(env, rail, 0.25, 650.0 / env.board[rail].full_load);
        env.print_figure(name, "up " + step_text(c));
        judge_event(chk, c, "150 A to 650 A");
        chk.expect(c.fast, "no fast add");
        chk.expect(static_cast<int>(c.count_max) == mapped_phases(env, rail),
                   fmt("count reached %.0f of %.0f mapped phases", c.count_max, mapped_phases(env, rail)));
    }
    finish(env, name, chk, {&c});
}

// Review case: 150 A to 600 A from 4 of the 12 phases of large rail 0.
// Every mapped phase pulses within one period of the event start, and the
// default undervoltage window does not trip.
LVR_TEST(nlt_fast_add_four_phases) {
    const std::string name = "nlt_fast_add_four_phases";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    if (kRails == 1) {
        env.report(name, false, "needs the large build");
        return;
    }
    Capture c;
    if (start_with_count(env, chk, 4, 150.0)) {
        c = capture_step(env, rail, 0.25, 1.0);
        env.print_figure(name, "up " + step_text(c));
        judge_event(chk, c, "150 A to 600 A");
        chk.expect(c.fast, "no fast add");
        chk.expect(!(c.faults & LVR_STATUS_FAULT(LVR_FC_UV)), "undervoltage tripped");
        // first rise of every mapped phase after the event start
        const uint64_t period = LVR_RST_PWM_PERIOD;
        uint64_t worst = 0;
        int late = 0;
        for (int p = 0; c.any_event && p < kPhases; ++p) {
            if (env.h.phase_rail[p] != rail) continue;
            uint64_t first = UINT64_MAX;
            for (const Pulse& pulse : env.h.pulses[p]) {
                uint64_t rise = static_cast<uint64_t>(pulse.rise_fs / kCycleFs);
                if (rise >= c.first_event) {
                    first = rise;
                    break;
                }
            }
            uint64_t delay = first == UINT64_MAX ? UINT64_MAX : first - c.first_event;
            worst = std::max(worst, delay);
            // one period plus the 8 cycles from a trigger to the pins
            if (delay > period + 8) ++late;
            bool joined = false;
            for (const auto& s : c.overlaps)
                for (const Pulse& pulse : env.h.pulses[p]) {
                    uint64_t rise = static_cast<uint64_t>(pulse.rise_fs / kCycleFs);
                    joined = joined || (rise >= s.first && rise <= s.second);
                }
            chk.expect(joined, fmt("phase %.0f never pulsed in an overlap", p));
        }
        env.print_figure(name, fmt("worst_first_pulse_cycles %.0f late_phases %.0f period %.0f",
                                   static_cast<double>(worst), late, static_cast<double>(period)));
        chk.expect(c.any_event && late == 0,
                   fmt("%.0f phases first pulsed later than one period after the event start", late));
    }
    finish(env, name, chk, {&c});
}

namespace {

// Overlap from light load at a switching period: no plant phase current
// passes the PROT_OC limit while it carries an overlap pulse
void overlap_cap_test(TestEnv& env, const std::string& name, uint32_t period) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;

    // peak of each phase over the cycles in which it carries an overlap pulse
    std::vector<double> peak(kPhases, 0.0);
    std::vector<bool> carrying(kPhases, false);
    uint64_t overlap_cycles = 0;
    auto run = [&](uint64_t delay, uint64_t length) {
        reset_run(env, chk);
        for (int r = 0; r < kRails; ++r) chk.expect(env.rail_write(r, LVR_R_PWM_PERIOD, period), "PWM_PERIOD refused");
        chk.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
        chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT settings not committed");
        settle(env);
        if (length) env.h.run(align_wait(env, rail, period, env.h.cycle + kBefore, delay, length));
        std::fill(carrying.begin(), carrying.end(), false);
        return capture_step(env, rail, 0.03, 1.0, kRecord, [&] {
            bool overlap = env.h.trans_now[rail].overlap;
            overlap_cycles += overlap;
            for (int p = 0; p < kPhases; ++p) {
                PlantPhase& pp = env.h.plant.phases[p];
                if (env.h.phase_rail[p] != rail) continue;
                bool high = pp.mode == StageMode::High;
                if (carrying[p]) peak[p] = std::max(peak[p], pp.max_current);
                carrying[p] = overlap || (carrying[p] && high);
                pp.max_current = pp.current;
            }
        });
    };
    Capture c = run(0, 0);
    env.print_figure(name, "up " + step_text(c));
    // An overlap shorter than the spacing of the phases' period ends may
    // hold no fall, so the step is repeated with a period end placed in the
    // middle of the overlap, and both runs are judged.
    Capture aligned;
    bool repeated = false;
    if (!c.overlaps.empty() && overlap_falls(env, rail, c) == 0) {
        const uint64_t delay = c.overlaps[0].first - c.start_cycle;
        const uint64_t length = c.overlaps[0].second - c.overlaps[0].first;
        aligned = run(delay, length);
        repeated = true;
        env.print_figure(name, "aligned up " + step_text(aligned) +
                                   fmt(" overlap_delay %.0f overlap_cycles %.0f", static_cast<double>(delay),
                                       static_cast<double>(length)));
    }
    double limit = oc_limit_amps();
    double worst = 0.0;
    int worst_phase = -1;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail && peak[p] > worst) {
            worst = peak[p];
            worst_phase = p;
        }
    env.print_figure(name, fmt("period %.0f overlap_cycles %.0f peak_phase_a %.2f limit_a %.2f", period,
                               static_cast<double>(overlap_cycles), worst, limit) +
                               fmt(" phase %.0f", worst_phase));
    chk.expect(c.any_event && overlap_cycles > 0, "no overlap");
    chk.expect(worst < limit, fmt("phase %.0f reached %.2f A against the %.2f A limit", worst_phase, worst, limit));
    chk.expect(!((c.faults | aligned.faults) & LVR_STATUS_FAULT(LVR_FC_PHASE_OC)), "phase overcurrent fault");
    if (repeated)
        finish(env, name, chk, {&aligned});
    else
        finish(env, name, chk, {&c});
}

}  // namespace

LVR_TEST(nlt_overlap_cap_300khz) { overlap_cap_test(env, "nlt_overlap_cap_300khz", 1333); }
LVR_TEST(nlt_overlap_cap_1mhz) { overlap_cap_test(env, "nlt_overlap_cap_1mhz", LVR_RST_PWM_PERIOD); }

namespace {

// The reset SLEW is where the review measured the lag that looked like a
// load step. The specification names no highest rate, so the largest is the
// whole REF_SLEW field (256 DAC LSB per sample, 1.6 V/us).
constexpr uint32_t kSlew = LVR_RST_REF_SLEW;
constexpr uint32_t kSlewMax = LVR_REF_SLEW_STEP_MASK >> LVR_REF_SLEW_STEP_SHIFT;

// Longest undervoltage hold of an up-slew of `volts`: the allowance grows
// by the reset PROT_SLEW (1/256 DAC code) per sample until it covers the gap
double hold_samples(double volts) { return volts / 0.25e-3 / (LVR_RST_PROT_SLEW / 256.0); }

// Review case: commanded slews start no event. Above the board's rated
// slew rate a landing may start an event, first a blank when an up-slew
// lands and its mirror, an overlap, when a down-slew does. An output that
// then leaves the window must trip overvoltage (judge_beyond). The held
// undervoltage never trips while its hold at PROT_SLEW runs, and after it
// only with the output below the window.
void slew_test(TestEnv& env, const std::string& name, double load, uint32_t slew = kSlew, bool by_rule = true) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    env.reset_all();
    chk.expect(env.start_rails(0.75, load), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true, 0.75, by_rule) && env.commit(rail), "NLT settings not committed");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL | LVR_STATUS_NLT_EVENT | LVR_STATUS_PHM_FAST);
    const double rate = slew / 256.0 * 0.25e-3 / 40e-9;
    const double landing = landing_rate(env, rail, 0.75);
    const double rated = by_rule ? last_thresholds[rail].rated : landing;
    const bool above = rate > rated;
    const bool beyond = rate > landing;
    uint64_t ramp_events = 0, wrong_events = 0, landing_events = 0;
    uint32_t faults = 0;
    bool left_on = false, uv_early = false, uv_inside = false;
    Capture outcome;
    double from = 0.75;
    for (double v : {1.0, 0.75}) {
        if (left_on) break;
        const bool rising = v > from;
        chk.expect(env.rail_write(rail, LVR_R_REF_SLEW, slew) &&
                       env.rail_write(rail, LVR_R_REF_SETPOINT, env.setpoint_code(v)) && env.commit(rail),
                   "slew not committed");
        const uint32_t code = env.setpoint_code(v);
        const uint64_t t0 = env.h.cycle;
        const uint64_t hold_end = t0 + static_cast<uint64_t>(std::ceil(hold_samples(std::fabs(v - from)))) * 16 + 40;
        bool ramping = true, first_landing = false;
        double lag = 0.0;
        auto watch = [&] {
            const TransientRailLevels& t = env.h.trans_now[rail];
            const double out = env.h.plant.rails[rail].output;
            const double ref = env.h.dac(rail) * 0.25e-3;
            lag = std::max(lag, std::fabs(ref - out));
            if (t.event) {
                // the landing's first event goes its own way; a handback can
                // then start the other kind
                if (!ramping && !first_landing && (t.fast_add == rising)) ++wrong_events;
                if (!ramping) first_landing = true;
                if (ramping) ++ramp_events;
                else ++landing_events;
            }
            const uint32_t now = env.h.rail_now[rail].fault_status;
            if ((now & LVR_STATUS_FAULT(LVR_FC_UV)) && !(faults & LVR_STATUS_FAULT(LVR_FC_UV))) {
                uv_early = env.h.cycle < hold_end;
                uv_inside = out > ref - uv_window();
            }
            faults |= now;
            left_on = left_on || env.h.rail_now[rail].seq_state != kOn;
            outcome.vmax = std::max(outcome.vmax, out);
            outcome.vmin = std::min(outcome.vmin, out);
        };
        const bool landed = env.h.run_until([&] {
            watch();
            return env.h.dac(rail) == code || left_on;
        }, 400000);
        ramping = false;
        const uint64_t slew_cycles = env.h.cycle - t0;
        // and the settling after the ramp stops, with the mean of its last 20 us
        const int settle = 80000, tail = 8000;
        double sum = 0.0;
        for (int k = 0; k < settle && !(above && left_on); ++k) {
            env.h.step();
            watch();
            if (k >= settle - tail) sum += env.h.plant.rails[rail].output;
        }
        const double settled = sum / tail - v;
        env.print_figure(name, fmt("to_v %.3f slew_cycles %.0f lag_mv %.2f ramp_events %.0f", v,
                                   static_cast<double>(slew_cycles), lag * 1e3, static_cast<double>(ramp_events)) +
                                   fmt(" landing_events %.0f faults %.0f settled_mv %.3f hold_us %.2f",
                                       static_cast<double>(landing_events), faults, settled * 1e3,
                                       (hold_end - t0) * 2.5e-3));
        from = v;
        if (above && left_on) {
            chk.expect(!uv_early, fmt("undervoltage tripped while the hold of the slew to %.3f V ran", v));
            chk.expect(!uv_inside, fmt("undervoltage tripped with the output inside the window (slew to %.3f V)", v));
            outcome.faults = faults & ~LVR_STATUS_FAULT(LVR_FC_UV);
            outcome.left_on = true;
            if (faults & LVR_STATUS_FAULT(LVR_FC_UV)) {
                const int state = env.h.rail_now[rail].seq_state;
                chk.expect(state == static_cast<int>(LVR_SEQ_LATCHED),
                           fmt("rail in state %.0f after the undervoltage, not latched", state));
            } else {
                judge_beyond(env, chk, rail, outcome, v, fmt("slew to %.3f V", v));
            }
            break;
        }
        chk.expect(landed, fmt("reference did not reach %.3f V, fault status %.0f", v, faults));
        // target 1's 0.5 mV once the slew is over
        chk.expect(std::fabs(settled) < 0.5e-3,
                   fmt("output %.3f mV off %.3f V 180 us after the slew", settled * 1e3, v));
    }
    // fastest rise the board allows: every phase at the PROT_OC limit
    // less the load, into C. SLEW is 1/256 DAC LSB per 40 ns sample.
    const RailBoard& b = env.board[rail];
    const double rise_limit = (b.phases * oc_limit_amps() - load * b.full_load) / b.capacitance;
    const std::string physics =
        fmt(" (slew %.4f V/us, rated %.4f V/us, landing rate %.4f V/us, the board's output rises at most %.3f V/us)",
            rate * 1e-6, rated * 1e-6, landing * 1e-6, rise_limit * 1e-6);
    env.print_figure(name, fmt("slew_v_per_us %.4f rated_v_per_us %.4f rise_limit_v_per_us %.3f", rate * 1e-6,
                               rated * 1e-6, rise_limit * 1e-6) +
                               fmt(" landing_rate_v_per_us %.4f landing_overshoot_mv %.1f above_rated %.0f",
                                   landing * 1e-6, 1e3 * landing_overshoot(env, rail, rate, 1.0), above) +
                               fmt(" beyond_rating %.0f", beyond));
    const uint32_t status = env.rail_read(rail, LVR_R_STATUS);
    const uint32_t count = LVR_FIELD_GET(env.read(LVR_TRANS_REG(rail, LVR_T_NLT_STATUS)), LVR_NLT_STATUS_EVENTS);
    env.print_figure(name, fmt("status %.0f nlt_status_events %.0f wrong_direction_events %.0f", status, count,
                               static_cast<double>(wrong_events)));
    chk.expect(ramp_events == 0,
               fmt("%.0f transient events while the reference moved", static_cast<double>(ramp_events)));
    if (above) {
        chk.expect(wrong_events == 0, fmt("%.0f landings began with an event against their direction",
                                          static_cast<double>(wrong_events)));
        if (!left_on) chk.expect(faults == 0, fmt("fault status %.0f during the slews", faults));
        chk.expect(!env.h.trans_now[rail].hold, "an event still runs at the end");
    } else {
        chk.expect(landing_events == 0,
                   fmt("%.0f transient events after the slews", static_cast<double>(landing_events)));
        chk.expect(!(status & LVR_STATUS_NLT_EVENT) && count == 0, "STATUS or NLT_STATUS shows an event");
        chk.expect(faults == 0 && !left_on, fmt("fault status %.0f during the slews", faults));
    }
    if (!chk.reason.empty()) chk.reason += physics;
    finish(env, name, chk, {});
}

// REF_SLEW code of a rate in V/s: 1/256 DAC LSB per 40 ns sample
uint32_t slew_code(double volts_per_s) {
    return static_cast<uint32_t>(std::lround(volts_per_s * 40e-9 / 0.25e-3 * 256.0));
}

// The board's landing rate at the slew's lower end, rounded down to a code
uint32_t landing_code(TestEnv& env, int rail) {
    const double rate = landing_rate(env, rail, 0.75);
    return static_cast<uint32_t>(std::floor(rate * 40e-9 / 0.25e-3 * 256.0));
}

}  // namespace

// At the reset detection thresholds, and at the thresholds of the rule
LVR_TEST(nlt_slew_no_event_light) { slew_test(env, "nlt_slew_no_event_light", 0.03, kSlew, false); }
LVR_TEST(nlt_slew_no_event_heavy) { slew_test(env, "nlt_slew_no_event_heavy", 1.0, kSlew, false); }
LVR_TEST(nlt_slew_no_event_light_rule) { slew_test(env, "nlt_slew_no_event_light_rule", 0.03); }
LVR_TEST(nlt_slew_no_event_heavy_rule) { slew_test(env, "nlt_slew_no_event_heavy_rule", 1.0); }
LVR_TEST(nlt_slew_no_event_light_max) { slew_test(env, "nlt_slew_no_event_light_max", 0.03, kSlewMax); }
LVR_TEST(nlt_slew_no_event_heavy_max) { slew_test(env, "nlt_slew_no_event_heavy_max", 1.0, kSlewMax); }
LVR_TEST(nlt_slew_landing_light) {
    slew_test(env, "nlt_slew_landing_light", 0.03, landing_code(env, 0));
}
LVR_TEST(nlt_slew_landing_heavy) {
    slew_test(env, "nlt_slew_landing_heavy", 1.0, landing_code(env, 0));
}

// Review case: hand-back without a bump, load line off and on
LVR_TEST(nlt_bumpless_load_line) {
    const std::string name = "nlt_bumpless_load_line";
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    const double lo = light_level(), hi = 1.0;
    // 0.1 mOhm of load line
    const uint32_t r_ll = 1638;
    Capture up[2], down[2];
    for (int ll = 0; ll < 2; ++ll) {
        reset_run(env, chk);
        chk.expect(env.start_rails(0.75, lo), "rails did not reach ON");
        uint32_t ctrl = (LVR_RST_LL_CTRL & ~LVR_LL_CTRL_R_MASK) | LVR_FIELD_SET(LVR_LL_CTRL_R, ll ? r_ll : 0u);
        chk.expect(set_nlt(env, rail, true) && trans_write(env, rail, LVR_T_LL_CTRL, ctrl) && env.commit(rail),
                   "NLT and LL_CTRL not committed");
        settle(env);
        up[ll] = capture_step(env, rail, lo, hi);
        if (up[ll].left_on || env.h.rail_now[rail].seq_state != kOn)
            restart_heavy(env, chk, 0.75, [&] {
                return set_nlt(env, rail, true) && trans_write(env, rail, LVR_T_LL_CTRL, ctrl);
            });
        down[ll] = capture_step(env, rail, hi, lo);
        const char* label = ll ? "ll_on" : "ll_off";
        env.print_figure(name, std::string(label) + " up " + step_text(up[ll]));
        env.print_figure(name, std::string(label) + " down " + step_text(down[ll]));
        judge_event(chk, up[ll], std::string(label) + " step up");
        const double amps = (hi - lo) * env.board[rail].full_load;
        const std::string bound = spec_release_text(env, rail, amps, 0.75);
        if (spec_release_bound(env, rail, amps, 0.75) > ov_window())
            judge_beyond(env, chk, rail, down[ll], 0.75, std::string(label) + " step down" + bound);
        else
            judge_event(chk, down[ll], std::string(label) + " step down", bound);
    }
    finish(env, name, chk, {&up[0], &down[0], &up[1], &down[1]});
}

namespace {

// Load release with blanking: the rail total in ISN_TOTAL comes back to the
// plant's current, within target 4's 0.5% of full scale. On a board that
// cannot hold the release the outcome beyond the rating is judged instead.
void release_totals_test(TestEnv& env, const std::string& name, bool core) {
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double lo = light_level(), hi = 1.0, volts = 0.75;
    if (core && !env.use_core_board(rail)) {
        env.report(name, false, "no coefficients of the core board in the coefficient file");
        return;
    }
    if (core) {
        // pre-biased start, as the core step tests
        env.start_load = 0.0;
        env.reset_all(volts - 0.02);
    } else {
        env.reset_all();
    }
    chk.expect(env.start_rails(volts, lo), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true, volts) && env.commit(rail), "NLT settings not committed");
    settle(env);
    const uint64_t record = core ? kRecordLong : kRecord;
    Capture up = capture_step(env, rail, lo, hi, record / 2);
    if (up.left_on || env.h.rail_now[rail].seq_state != kOn)
        restart_heavy(env, chk, volts, [&] { return set_nlt(env, rail, true, volts); }, core);
    const double tolerance = 0.005 * env.board[rail].full_load;
    const double amps = (hi - lo) * env.board[rail].full_load;
    Capture down = capture_step(env, rail, hi, lo, record);
    env.print_figure(name, "up " + step_text(up));
    env.print_figure(name, "down " + step_text(down));
    const bool beyond = spec_release_bound(env, rail, amps, volts) > ov_window();
    env.print_figure(name, fmt("release_bound_mv %.1f reach_mv %.1f ov_window_mv %.0f beyond_rating %.0f",
                               1e3 * spec_release_bound(env, rail, amps, volts),
                               1e3 * release_reach(env, rail, amps, volts), 1e3 * ov_window(), beyond) +
                               fmt(" event_mv %.2f rise_from_event_mv %.1f seen_rise_mv %.1f",
                                   (down.event_v - volts) * 1e3,
                                   1e3 * rise_from_event(env, rail, down, lo * env.board[rail].full_load, volts),
                                   (down.vmax - down.event_v) * 1e3));
    chk.expect(!down.blanks.empty(), "the release started no blanking");
    if (beyond) {
        judge_beyond(env, chk, rail, down, volts, "release" + spec_release_text(env, rail, amps, volts));
    } else {
        judge_event(chk, down, "release", spec_release_text(env, rail, amps, volts));
    }

    // settled: the register against the plant's mean over 20 periods
    if (env.h.rail_now[rail].seq_state == kOn) {
        Plant::Snapshot a = env.h.plant.snapshot();
        env.h.run(20 * LVR_RST_PWM_PERIOD);
        Plant::Snapshot b = env.h.plant.snapshot();
        double plant = 0.0;
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == rail) plant += Plant::mean_current(a, b, p);
        int32_t code = static_cast<int32_t>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_ISN_TOTAL), LVR_ISN_TOTAL_CURRENT));
        if (code & 0x80000) code -= 0x100000;
        double total = code * kCurrentLsb;
        env.print_figure(name, fmt("isn_total_a %.3f plant_a %.3f tolerance_a %.3f", total, plant, tolerance));
        chk.expect(std::fabs(total - plant) <= tolerance,
                   fmt("ISN_TOTAL %.3f A against the plant's %.3f A", total, plant));
    }
    finish(env, name, chk, {&up, &down});
}

}  // namespace

LVR_TEST(nlt_release_totals) { release_totals_test(env, "nlt_release_totals", false); }
LVR_TEST(nlt_release_totals_core) { release_totals_test(env, "nlt_release_totals_core", true); }

// Bank swap and commit while an overlap runs
LVR_TEST(nlt_commit_mid_transient) {
    const std::string name = "nlt_commit_mid_transient";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double lo = light_level(), hi = 1.0;
    env.reset_all();
    chk.expect(env.start_rails(0.75, lo), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT settings not committed");
    settle(env);
    // second bank: the same loop with the proportional gain 10% lower
    int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
    const Coefficients& k = env.coef[rail];
    env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KP), static_cast<uint32_t>(k.kp * 9 / 10) & LVR_COEF_MASK);
    env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
    env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
    env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_POLE), k.pole);
    size_t swaps_before = env.h.swap_taken_log[rail].size();
    bool issued = false, in_event = false;
    uint64_t issued_cycle = 0;
    Capture c = capture_step(env, rail, lo, hi, kRecord, [&] {
        if (issued || !env.h.trans_now[rail].overlap) return;
        issued = true;
        in_event = true;
        issued_cycle = env.h.cycle;
        env.rail_write(rail, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
        env.rail_write(rail, LVR_R_REF_SETPOINT, env.setpoint_code(0.76));
        env.rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
        in_event = env.h.trans_now[rail].overlap;
    });
    env.h.run(80000);
    TestEnv::Window w = env.measure(rail, 8000);
    env.print_figure(name, "up " + step_text(c));
    env.print_figure(name, fmt("issued_cycle %.0f writes_inside_overlap %.0f mean_error_mv %.3f",
                               static_cast<double>(issued_cycle), in_event, (w.mean - 0.76) * 1e3));
    chk.expect(issued, "no overlap to commit into");
    chk.expect(env.h.swap_taken_log[rail].size() > swaps_before, "swap not taken");
    chk.expect(std::fabs(w.mean - 0.76) < 0.5e-3, fmt("settled %.3f mV off 0.76 V", (w.mean - 0.76) * 1e3));
    chk.expect(!c.left_on && c.faults == 0 && env.h.rail_now[rail].seq_state == kOn,
               fmt("rail left ON, fault status %.0f", c.faults));
    finish(env, name, chk, {&c});
}

namespace {

// Full-load step up and release on the build's core board, whose output
// capacitance keeps the release inside the OV window (harness document),
// with the transient response off and then on, thresholds as every
// transient test sets them.
void core_step_test(TestEnv& env, const std::string& name, double volts) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    const double lo = light_level(), hi = 1.0;
    if (!env.use_core_board(rail)) {
        env.report(name, false, "no coefficients of the core board in the coefficient file");
        return;
    }
    // The core board's loop has a low integrator gain, so a soft-start
    // from zero leaves the output more than the UV window behind the ramp
    // when undervoltage starts to be judged. We start it into an output
    // pre-biased 20 mV below the setpoint, with no load until ON.

    // EN clear first, over a shorter record, for the deviation the
    // response must beat
    Capture up[2], down[2];
    for (int on = 0; on < 2; ++on) {
        const uint64_t record = on ? kRecordLong : kRecordLong / 2;
        if (env.h.cycle > 0) checkpoint(env, chk);
        env.start_load = 0.0;
        env.reset_all(volts - 0.02);
        chk.expect(env.start_rails(volts, lo), "rails did not reach ON");
        chk.expect(set_nlt(env, rail, on != 0, volts) && env.commit(rail), "NLT settings not committed");
        settle(env);
        up[on] = capture_step(env, rail, lo, hi, record);
        if (up[on].left_on || env.h.rail_now[rail].seq_state != kOn)
            restart_heavy(env, chk, volts, [&] { return set_nlt(env, rail, on != 0, volts); }, true);
        down[on] = capture_step(env, rail, hi, lo, record);
    }
    const double amps = (hi - lo) * env.board[rail].full_load;
    const char* label[2] = {"nlt_off", "nlt_on"};
    for (int on = 0; on < 2; ++on) {
        env.print_figure(name, std::string(label[on]) + " up " + step_text(up[on]));
        env.print_figure(name, std::string(label[on]) + " down " + step_text(down[on]));
    }
    const Thresholds& t = last_thresholds[rail];
    env.print_figure(name, fmt("capacitance_mf %.1f release_bound_mv %.1f ov_window_mv %.0f",
                               env.board[rail].capacitance * 1e3, 1e3 * spec_release_bound(env, rail, amps, volts),
                               1e3 * ov_window()) +
                               fmt(" slope_codes %.0f umag %.0f omag %.0f crossover_hz %.0f", t.slope, t.umag, t.omag,
                                   env.coef[rail].crossover_hz) +
                               fmt(" lag_mv %.1f landing_v_per_us %.4f e_pk %.1f s_pk %.1f", t.lag * 1e3,
                                   t.landing * 1e-6, t.noise.e_pk, t.noise.s_pk));
    for (int on = 0; on < 2; ++on)
        env.print_figure(name, std::string(label[on]) +
                                   fmt(" up_peak_dev_mv %.2f up_recovery_us %.1f down_peak_dev_mv %.2f down_recovery_us %.1f",
                                       up[on].fig.peak_deviation * 1e3, up[on].fig.recovery_us,
                                       down[on].fig.peak_deviation * 1e3, down[on].fig.recovery_us) +
                                   fmt(" up_last_handback_mv %.2f up_last_after_mv %.2f", up[on].last_mv,
                                       up[on].last_after_mv) +
                                   fmt(" down_last_handback_mv %.2f down_last_after_mv %.2f", down[on].last_mv,
                                       down[on].last_after_mv));

    // one line for the transient table, EN set and clear
    std::string table = fmt("vout_v %.3f from_a %.1f to_a %.1f", volts, lo * env.board[rail].full_load,
                            hi * env.board[rail].full_load);
    for (int on = 1; on >= 0; --on) {
        const std::string key = on ? " en1_" : " en0_";
        for (const Capture* c : {&up[on], &down[on]}) {
            const std::string dir = c == &up[on] ? "up_" : "down_";
            table += key + dir + fmt("peak_mv %.2f", c->fig.peak_deviation * 1e3) + key + dir +
                     fmt("recovery_us %.1f", c->fig.recovery_us) + key + dir +
                     fmt("handbacks %.0f", c->fig.handbacks) + key + dir + fmt("last_handback_mv %.2f", c->last_mv) +
                     key + dir + fmt("last_after_mv %.2f", c->last_after_mv) + key + dir +
                     fmt("faults %.0f", c->faults);
        }
    }
    env.print_figure(name, "transient_table " + table);
    judge_event(chk, up[1], "step up");
    chk.expect(up[1].fig.peak_deviation < up[0].fig.peak_deviation,
               fmt("step up: deviation %.2f mV with NLT against %.2f mV without", up[1].fig.peak_deviation * 1e3,
                   up[0].fig.peak_deviation * 1e3));
    const double reach = release_reach(env, rail, amps, volts);
    const std::string bound = spec_release_text(env, rail, amps, volts) +
                              fmt(" and %.1f mV with the blank from OMAG", 1e3 * reach);
    env.print_figure(name, fmt("release_reach_mv %.1f event_mv %.2f event_inductors_a %.1f rise_from_event_mv %.1f",
                               1e3 * reach, (down[1].event_v - volts) * 1e3, down[1].event_inductors,
                               1e3 * rise_from_event(env, rail, down[1], lo * env.board[rail].full_load, volts)) +
                               fmt(" seen_rise_mv %.1f", (down[1].vmax - down[1].event_v) * 1e3));
    judge_event(chk, down[1], "release", bound);
    chk.expect(down[1].fig.peak_deviation < down[0].fig.peak_deviation,
               fmt("release: deviation %.2f mV with NLT against %.2f mV without", down[1].fig.peak_deviation * 1e3,
                   down[0].fig.peak_deviation * 1e3));
    finish(env, name, chk, {&up[1], &down[1]});
}

struct CoreRegistrar {
    CoreRegistrar() {
        for (double v : {0.6, 0.75, 1.0}) {
            char name[64];
            std::snprintf(name, sizeof name, "nlt_core_step_v%04d", static_cast<int>(std::lround(v * 1000)));
            std::string n = name;
            test_registry()[n] = [n, v](TestEnv& env) { core_step_test(env, n, v); };
        }
    }
} core_registrar;

// Fastest rise of the rail's output: every phase at the PROT_OC limit less
// the load, into C
double board_rise_limit(const TestEnv& env, int rail, double load) {
    const RailBoard& b = env.board[rail];
    return (b.phases * oc_limit_amps() - load * b.full_load) / b.capacitance;
}


}  // namespace

// An output that collapses during an up-slew under a fault load still
// trips, at the latest when the hold's time at PROT_SLEW ends. The cap takes
// Vin less the reference across the inductor, so once the output has
// collapsed the phases rise faster than it allows and pass the PROT_OC
// limit. Their samples are then overcurrent events, and phase overcurrent
// may come first. Undervoltage is the outcome while no phase passes it.
LVR_TEST(nlt_slew_collapse_uv) {
    const std::string name = "nlt_slew_collapse_uv";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double from = 0.75, to = 1.05;
    env.reset_all();
    chk.expect(env.start_rails(from, 0.03), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT settings not committed");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL);

    // largest REF_SLEW, so the held bound leaves the ADC's range
    const uint32_t slew = LVR_REF_SLEW_STEP_MASK >> LVR_REF_SLEW_STEP_SHIFT;
    chk.expect(env.rail_write(rail, LVR_R_REF_SLEW, slew) &&
                   env.rail_write(rail, LVR_R_REF_SETPOINT, env.setpoint_code(to)),
               "slew not written");
    env.rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
    const uint32_t start_code = env.setpoint_code(from), mid_code = env.setpoint_code(0.5 * (from + to));
    bool moved = env.h.run_until([&] { return env.h.dac(rail) > start_code; }, 4000);
    const uint64_t slew_start = env.h.cycle;
    env.h.run_until([&] { return env.h.dac(rail) >= mid_code; }, 4000);

    // a fault load four times what every phase at its limit can carry
    const RailBoard& b = env.board[rail];
    const double fault_amps = 4.0 * b.phases * oc_limit_amps();
    env.set_load(rail, fault_amps / b.full_load);
    const uint64_t fault_at = env.h.cycle;
    // the hold ends at the latest after the slew's length at PROT_SLEW, and
    // the decision takes two samples more
    const uint64_t latest = slew_start + static_cast<uint64_t>(std::ceil(hold_samples(to - from))) * 16 + 2 * 16 + 8;
    uint32_t faults = 0;
    uint64_t trip_at = 0;
    double vmin = 1e9;
    env.h.plant.clear_extremes();
    const uint32_t trips = LVR_STATUS_FAULT(LVR_FC_UV) | LVR_STATUS_FAULT(LVR_FC_PHASE_OC);
    env.h.run_until([&] {
        faults |= env.h.rail_now[rail].fault_status;
        vmin = std::min(vmin, env.h.plant.rails[rail].output);
        if (!trip_at && (faults & trips)) trip_at = env.h.cycle;
        return trip_at != 0 || env.h.cycle > latest;
    }, latest - env.h.cycle + 2);
    int phase = -1;
    const double peak = env.h.plant.peak_phase_current(rail, &phase);
    env.set_load(rail, 0.0);
    const uint32_t first = LVR_FIELD_GET(env.rail_read(rail, LVR_R_FIRST_FAULT), LVR_FIRST_FAULT);
    const double limit = oc_limit_amps();
    env.print_figure(name, fmt("fault_load_a %.0f vmin %.4f trip_after_fault_us %.2f latest_us %.2f", fault_amps,
                               vmin, trip_at ? (trip_at - fault_at) * 2.5e-3 : -1.0, (latest - fault_at) * 2.5e-3) +
                               fmt(" faults %.0f first_fault %.0f peak_phase_a %.2f limit_a %.2f", faults, first,
                                   peak, limit));
    chk.expect(moved, "the slew did not start");
    chk.expect(trip_at != 0, fmt("no undervoltage or phase overcurrent by %.2f us after the fault load (fault"
                                 " status %.0f)", (latest - fault_at) * 2.5e-3, faults));
    const bool by_uv = first == LVR_FIRST_FAULT_CLASS(LVR_FC_UV);
    const bool by_oc = first == LVR_FIRST_FAULT_CLASS(LVR_FC_PHASE_OC);
    chk.expect(!trip_at || by_uv || by_oc,
               fmt("first fault 0x%02.0f, neither undervoltage nor phase overcurrent", first));
    chk.expect(!by_oc || peak > limit,
               fmt("phase overcurrent while no phase passed the %.2f A limit (peak %.2f A)", limit, peak));
    finish(env, name, chk, {});
}

// Up-slew at the board's current-limited rate, far beyond its landing
// rate: no phase passes the cycle-by-cycle limit or faults, and the landing
// gives the outcome of a slew beyond the rating
LVR_TEST(nlt_slew_current_limited) {
    const std::string name = "nlt_slew_current_limited";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double from = 0.75, to = 1.2, load = 0.03;
    // 2 MHz, where the review worked the case
    const uint32_t period = 200;
    env.reset_all();
    for (int r = 0; r < kRails; ++r) chk.expect(env.rail_write(r, LVR_R_PWM_PERIOD, period), "PWM_PERIOD refused");
    chk.expect(env.start_rails(from, load), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT settings not committed");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL);

    const double rate = board_rise_limit(env, rail, load);
    const uint32_t slew = slew_code(rate);
    chk.expect(env.rail_write(rail, LVR_R_REF_SLEW, slew) &&
                   env.rail_write(rail, LVR_R_REF_SETPOINT, env.setpoint_code(to)) && env.commit(rail),
               "slew not committed");
    env.h.plant.clear_extremes();
    uint32_t faults = 0;
    uint64_t overlaps = 0;
    bool left_on = false;
    double vmax = -1e9;
    auto watch = [&] {
        faults |= env.h.rail_now[rail].fault_status;
        overlaps += env.h.trans_now[rail].event && env.h.trans_now[rail].fast_add;
        left_on = left_on || env.h.rail_now[rail].seq_state != kOn;
        vmax = std::max(vmax, env.h.plant.rails[rail].output);
    };
    const uint32_t code = env.setpoint_code(to);
    const uint64_t t0 = env.h.cycle;
    bool landed = env.h.run_until([&] {
        watch();
        return env.h.dac(rail) == code || left_on;
    }, 400000);
    const uint64_t slew_cycles = env.h.cycle - t0;
    const uint32_t slew_faults = faults;
    int phase = -1;
    const double peak_slew = env.h.plant.peak_phase_current(rail, &phase);
    for (int k = 0; k < 40000 && !left_on; ++k) {
        env.h.step();
        watch();
    }
    const double peak = env.h.plant.peak_phase_current(rail, &phase);
    // ripple of one pulse at the slew's end: the cap holds the peak within it
    const RailBoard& b = env.board[rail];
    const double ripple = (env.h.plant.vin - to) * (to / env.h.plant.vin) * period * 2.5e-9 / b.inductance;
    const double limit = oc_limit_amps();
    const double overshoot = vmax - to;
    const double landing = landing_rate(env, rail, from);
    env.print_figure(name, fmt("slew_v_per_us %.3f rise_limit_v_per_us %.3f slew_cycles %.0f", rate * 1e-6,
                               board_rise_limit(env, rail, load) * 1e-6, static_cast<double>(slew_cycles)) +
                               fmt(" peak_phase_a %.2f peak_in_slew_a %.2f limit_a %.2f ripple_a %.2f", peak,
                                   peak_slew, limit, ripple));
    env.print_figure(name, fmt("landing_rate_v_per_us %.4f landing_overshoot_mv %.1f", landing * 1e-6,
                               1e3 * landing_overshoot(env, rail, rate, to)) +
                               fmt(" overshoot_mv %.2f ov_window_mv %.0f faults %.0f overlaps %.0f", overshoot * 1e3,
                                   ov_window() * 1e3, faults, static_cast<double>(overlaps)));
    const std::string bound = fmt(" (landing overshoot at this rate %.0f mV, landing rate %.3f V/us)",
                                  1e3 * landing_overshoot(env, rail, rate, to), landing * 1e-6);

    // beyond the landing rate: no undervoltage during the slew, the
    // cycle-by-cycle limit holds, and an output that leaves the window trips
    // overvoltage with its response and capture
    chk.expect(landed || left_on, fmt("reference did not reach %.3f V, fault status %.0f", to, faults));
    chk.expect(!(slew_faults & LVR_STATUS_FAULT(LVR_FC_UV)), "undervoltage tripped during the slew" + bound);
    chk.expect(!(faults & LVR_STATUS_FAULT(LVR_FC_PHASE_OC)), "phase overcurrent fault on capped pulses");
    chk.expect(overlaps == 0, fmt("%.0f overlaps during the slew", static_cast<double>(overlaps)));
    chk.expect(peak <= limit, fmt("phase %.0f reached %.2f A past the %.2f A limit", phase, peak, limit));
    Capture outcome;
    outcome.vmax = vmax;
    outcome.faults = faults;
    outcome.left_on = left_on;
    judge_beyond(env, chk, rail, outcome, to, "current-limited slew");
    finish(env, name, chk, {});
}

namespace {

// Fill command against the reference model over the range of NLT_RPATH and
// the load. With zero thresholds, K = 1 and MAX_DUR = 1 every event lasts
// one sample and hands back at the next, so a fill comes every few samples
// while the load ramps and NLT_RPATH takes a new value every two
// microseconds. The scoreboard compares every nlt_fill_u and, with the load
// estimate, every nlt_load_est. NLT_RPATH stays within 2 mV of command from
// the plant's path, which keeps the loop quiet and still moves the low half
// of RPATH x RECIP[n] over its whole range. With `arithmetic` NLT_COUT also
// takes a new value between half and one and a half times the board's and K
// one from 1 to 7, and the fills must have met most values of the load
// estimate's low byte.
void fill_sweep(TestEnv& env, const std::string& name, bool arithmetic) {
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const RailBoard& b = env.board[rail];
    env.reset_all();
    chk.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    if (arithmetic) need_estimate(env, chk);
    uint32_t ctrl = (LVR_RST_NLT_CTRL & ~(LVR_NLT_CTRL_K_MASK | LVR_NLT_CTRL_MAX_DUR_MASK)) | LVR_NLT_CTRL_EN_MASK |
                    LVR_FIELD_SET(LVR_NLT_CTRL_K, 1u) | LVR_FIELD_SET(LVR_NLT_CTRL_MAX_DUR, 1u);
    chk.expect(set_nlt(env, rail, true) && trans_write(env, rail, LVR_T_NLT_CTRL, ctrl) &&
                   trans_write(env, rail, LVR_T_NLT_UNDER, 0u) && trans_write(env, rail, LVR_T_NLT_OVER, 0u) &&
                   env.commit(rail),
               "NLT settings not committed");
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL);
    const uint64_t fills_before = env.sb.transient.counts.fills;
    const uint64_t loads_before = env.sb.transient.counts.loads;

    // load from 3% to 100% of the board at the bring-up's 1 A/us per 150 A
    const double rate = b.full_load / 150.0;
    env.set_load(rail, 1.0, rate);
    const uint32_t plant_path = path_resistance(env, rail);
    const double ohms_per_code = 15.625e-3 / 65536.0;
    uint32_t lcg = env.seed * 2654435761u + 1u;
    uint32_t rpath_min = 0xFFFF, rpath_max = 0, writes = 0, cout_min = 0xFFFF, cout_max = 0, k_seen = 0;
    uint32_t tau_max = 0;
    uint32_t faults = 0;
    bool left_on = false;
    double imin = 1e9, imax = 0.0, est_min = 1e9, est_max = -1e9;
    std::vector<bool> low_bytes(256, false);
    std::deque<int64_t> loads;
    const uint64_t end = env.h.cycle + static_cast<uint64_t>(0.97 * b.full_load / rate * 400.0) + 20000;
    while (env.h.cycle < end && !left_on) {
        // NLT_RPATH anywhere within 2 mV of command error at this load
        const double amps = std::max(1.0, env.h.plant.load_current(rail));
        const double span = std::min(65535.0, 2e-3 * b.phases / amps / ohms_per_code);
        lcg = lcg * 1664525u + 1013904223u;
        const double offset = (static_cast<double>(lcg >> 8) / 16777216.0 * 2.0 - 1.0) * span;
        const long code = std::lround(plant_path + offset);
        const uint32_t rpath = static_cast<uint32_t>(std::min(65535L, std::max(0L, code)));
        rpath_min = std::min(rpath_min, rpath);
        rpath_max = std::max(rpath_max, rpath);
        ++writes;
        trans_write(env, rail, LVR_T_NLT_RPATH, rpath);
#ifdef LVR_T_NLT_COUT
        if (arithmetic) {
            // K picks RK[K] of the estimate's slope term
            lcg = lcg * 1664525u + 1013904223u;
            const uint32_t k = 1 + (lcg >> 8) % 7;
            k_seen |= 1u << k;
            trans_write(env, rail, LVR_T_NLT_CTRL,
                        (ctrl & ~LVR_NLT_CTRL_K_MASK) | LVR_FIELD_SET(LVR_NLT_CTRL_K, k));
            const double cout = std::lround(b.capacitance / 10e-6);
            lcg = lcg * 1664525u + 1013904223u;
            const double scale = 0.5 + static_cast<double>(lcg >> 8) / 16777216.0;
            uint32_t c = static_cast<uint32_t>(std::lround(cout * scale));
            cout_min = std::min(cout_min, c);
            cout_max = std::max(cout_max, c);
#ifdef LVR_NLT_COUT_TAU_MASK
            // TAU from 0 to twice the board's, for the ESR term's coefficient
            lcg = lcg * 1664525u + 1013904223u;
            const uint32_t tau = (lcg >> 8) % (2 * board_tau(env, rail) + 1);
            tau_max = std::max(tau_max, tau);
            c |= LVR_FIELD_SET(LVR_NLT_COUT_TAU, tau);
#endif
            trans_write(env, rail, LVR_T_NLT_COUT, c);
        }
#endif
        env.rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
        for (int k = 0; k < 800; ++k) {
            env.h.step();
            faults |= env.h.rail_now[rail].fault_status;
            left_on = left_on || env.h.rail_now[rail].seq_state != kOn;
            imin = std::min(imin, env.h.plant.load_current(rail));
            imax = std::max(imax, env.h.plant.load_current(rail));
            const TransientRailLevels& t = env.h.trans_now[rail];
            loads.push_back(t.load_est);
            while (loads.size() > 8) loads.pop_front();
            if (t.fill && loads.size() == 8) {
                low_bytes[static_cast<size_t>(loads.front() & 0xFF)] = true;
                est_min = std::min<double>(est_min, loads.front() * kCurrentLsb);
                est_max = std::max<double>(est_max, loads.front() * kCurrentLsb);
            }
        }
    }
    const uint64_t fills = env.sb.transient.counts.fills - fills_before;
    const uint64_t compared = env.sb.transient.counts.loads - loads_before;
    const auto bytes = std::count(low_bytes.begin(), low_bytes.end(), true);
    env.print_figure(name, fmt("fills %.0f rpath_writes %.0f rpath_min %.0f rpath_max %.0f",
                               static_cast<double>(fills), writes, rpath_min, rpath_max) +
                               fmt(" load_a %.1f to %.1f faults %.0f", imin, imax, faults));
    if (arithmetic)
        env.print_figure(name, fmt("cout_min %.0f cout_max %.0f tau_max_ns %.0f", cout_min, cout_max, tau_max) +
                                   fmt(" load_estimates %.0f low_bytes %.0f", static_cast<double>(compared),
                                       static_cast<double>(bytes)) +
                                   fmt(" fill_load_a %.1f to %.1f k_values %.0f", est_min, est_max,
                                       __builtin_popcount(k_seen)));
    chk.expect(!left_on && faults == 0, fmt("rail left ON, fault status %.0f", faults));
    // one fill per few samples over the ramp; far fewer means the events stopped
    chk.expect(fills > 1000, fmt("only %.0f fills", static_cast<double>(fills)));
    if (arithmetic) {
        chk.expect(compared > 1000, fmt("only %.0f load estimates compared", static_cast<double>(compared)));
        chk.expect(bytes >= 200,
                   fmt("fills met %.0f of the 256 low bytes of the load estimate", static_cast<double>(bytes)));
        chk.expect(k_seen == 0xFE, fmt("K took %.0f of its 7 values", __builtin_popcount(k_seen)));
        chk.expect(est_max - est_min > 0.8 * b.full_load,
                   fmt("fills spanned %.1f A to %.1f A of load estimate", est_min, est_max));
    }
    finish(env, name, chk, {});
}

}  // namespace

LVR_TEST(nlt_fill_sweep) { fill_sweep(env, "nlt_fill_sweep", false); }
LVR_TEST(nlt_fill_arithmetic) { fill_sweep(env, "nlt_fill_arithmetic", true); }

namespace {

// Every fill of a capture: the load estimate it was made from (nlt_load_est
// seven cycles before the pulse, that of the sample 17 cycles before it)
// against the estimate's formula on the plant's own inductor currents and
// output. The tolerance is the sum of the rail's estimate bounds plus one
// ADC code of the output's fall over K samples through NLT_COUT. The gap
// between that formula and the plant's load (the capacitor's ESR, and the
// error samples converted before the totals they are paired with) is the
// board's and is printed.
struct FillCheck {
    int rail = 0;
    std::deque<int64_t> loads;  // nlt_load_est of the last cycles, newest last
    std::deque<double> inductors, outputs, plant_loads;
    int fills = 0, misses = 0;
    double worst = 0.0, worst_tolerance = 0.0, worst_plant = 0.0, worst_estimate = 0.0, worst_formula = 0.0;
    double worst_phase_ratio = 0.0;  // estimate against the plant at the fills
    double board_gap = 0.0;          // largest |formula - load| at a fill
    std::string text;

    static constexpr size_t kSpan = 72;

    // plant value `back` cycles before the newest
    static double at(const std::deque<double>& ring, size_t back) { return ring[ring.size() - 1 - back]; }

    void cycle(TestEnv& env) {
        const TransientRailLevels& t = env.h.trans_now[rail];
        const PlantRail& pr = env.h.plant.rails[rail];
        double sum = 0.0;
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == rail) sum += std::max(env.h.plant.phases[p].current, 0.0);
        loads.push_back(t.load_est);
        inductors.push_back(sum);
        outputs.push_back(pr.output);
        plant_loads.push_back(pr.load_current);
        while (loads.size() > 8) loads.pop_front();
        for (auto* ring : {&inductors, &outputs, &plant_loads})
            while (ring->size() > kSpan) ring->pop_front();
        if (!t.fill || loads.size() < 8 || inductors.size() < kSpan) return;
        const RailBoard& b = env.board[rail];
        const double estimate = loads.front() * kCurrentLsb;
#ifdef LVR_NLT_COUT_TAU_MASK
        const double tau = board_tau(env, rail) * 1e-9;
#else
        const double tau = 0.0;
#endif

        // The sample is 17 cycles back, its total three or four cycles of
        // adder tree behind the pins, and its error converted about 11
        // cycles before it. We allow a few cycles either way on each.
        const size_t tree = kRails == 1 ? 3 : 4;
        const double window = 32 * 2.5e-9;
        double low = 1e9, high = -1e9;
        for (size_t total_back = 17 + tree - 2; total_back <= 17 + tree + 2; ++total_back) {
            const double mean = 0.5 * (at(inductors, total_back) + at(inductors, total_back + 32));
            const double esr_term = tau * (at(inductors, total_back) - at(inductors, total_back + 32)) / window;
            for (size_t error_back = 24; error_back <= 32; ++error_back) {
                const double fall = at(outputs, error_back + 32) - at(outputs, error_back);
                const double formula = mean + b.capacitance * fall / window + esr_term;
                low = std::min(low, formula);
                high = std::max(high, formula);
            }
        }
        const double formula = std::min(high, std::max(low, estimate));
        const double plant = at(plant_loads, 17);
        board_gap = std::max(board_gap, std::max(std::fabs(low - plant), std::fabs(high - plant)));

        double bounds = 0.0, ratio = 0.0;
        for (int p = 0; p < kPhases; ++p) {
            if (env.h.phase_rail[p] != rail || !env.sb.current.estimate_judged(p)) continue;
            bounds += env.sb.current.estimate_bound(p);
            const double error = env.sb.current.phase[p].est * kCurrentLsb - std::max(env.h.plant.phases[p].current, 0.0);
            ratio = std::max(ratio, std::fabs(error) / env.sb.current.estimate_bound(p));
        }
        const double cout = std::lround(b.capacitance / 10e-6);
        const double quantum = 2.0 * cout * (16.0 / 2.0 + 1.0) * kCurrentLsb;
        // the ESR term takes each end's error times tau over the window
        const double tolerance = bounds * (1.0 + 2.0 * tau / window) + quantum;
        const double error = std::fabs(estimate - formula);
        ++fills;
        worst_phase_ratio = std::max(worst_phase_ratio, ratio);
        if (error > tolerance) ++misses;
        if (error - tolerance > worst - worst_tolerance || fills == 1) {
            worst = error;
            worst_tolerance = tolerance;
            worst_plant = plant;
            worst_estimate = estimate;
            worst_formula = formula;
        }
    }
    std::string figures() const {
        return fmt("fills %.0f misses %.0f worst_fill_a %.2f plant_load_a %.2f", fills, misses, worst_estimate,
                   worst_plant) +
               fmt(" formula_a %.2f error_a %.2f tolerance_a %.2f estimate_ratio_at_fills %.2f", worst_formula, worst,
                   worst_tolerance, worst_phase_ratio) +
               fmt(" board_gap_a %.2f", board_gap);
    }
    void judge(Checker& chk, const std::string& what) const {
        chk.expect(fills > 0, what + ": no fill");
        chk.expect(misses == 0, what + fmt(": %.0f fills off the estimate's formula on the plant, worst %.2f A for"
                                          " %.2f A", misses, worst_estimate, worst_formula) +
                                    fmt(" (tolerance %.2f A, plant load %.2f A)", worst_tolerance, worst_plant));
        chk.expect(worst_phase_ratio <= 1.0,
                   what + fmt(": a phase estimate %.2f times its bound at a handback", worst_phase_ratio));
    }
};

}  // namespace

// Review row 24: the handback one and three samples past the turn. Step up
// from the light load to full load and a release the board can hold, both
// with NLT_CTRL.LATE; every fill within tolerance of the plant's load.
LVR_TEST(nlt_handback_late) {
    const std::string name = "nlt_handback_late";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const double volts = 0.75, lo = light_level(), hi = 1.0;
    const double release = fitting_step(env, rail, volts) / env.board[rail].full_load;
    std::vector<Capture> captures(4);
    for (uint32_t late : {1u, 3u}) {
        reset_run(env, chk);
        chk.expect(env.start_rails(volts, lo), "rails did not reach ON");
        need_estimate(env, chk);
        chk.expect(set_nlt(env, rail, true, volts) && set_late(env, rail, late) && env.commit(rail),
                   "NLT settings and LATE not committed");
        settle(env);
        FillCheck up{rail}, down{rail};
        Capture& c_up = captures[late == 1 ? 0 : 2];
        Capture& c_down = captures[late == 1 ? 1 : 3];
        c_up = capture_step(env, rail, lo, hi, 20000, [&] { up.cycle(env); });
        if (c_up.left_on || env.h.rail_now[rail].seq_state != kOn)
            restart_heavy(env, chk, volts, [&] { return set_nlt(env, rail, true, volts) && set_late(env, rail, late); });
        settle(env);
        c_down = capture_step(env, rail, hi, hi - release, 20000, [&] { down.cycle(env); });
        const std::string label = fmt("late %.0f", late);
        env.print_figure(name, label + " up " + step_text(c_up) + " " + up.figures());
        env.print_figure(name, label + " down " + step_text(c_down) + " " + down.figures());
        chk.expect(c_up.any_event && c_down.any_event, label + ": a step started no event");
        up.judge(chk, label + " step up");
        down.judge(chk, label + " release");
        // Each sample past the turn adds N (Vin - Vout) / L x 40 ns above the
        // load, which the output pays back as overshoot. One sample must not
        // trip. Three may, and then only by overvoltage with its response.
        const RailBoard& b = env.board[rail];
        const double excess = late * b.phases * (env.h.plant.vin - volts) / b.inductance * 40e-9;
        env.print_figure(name, label + fmt(" excess_a %.1f up_vmax %.4f up_faults %.0f", excess, c_up.vmax,
                                           c_up.faults));
        chk.expect(c_down.faults == 0, label + fmt(": release fault status %.0f", c_down.faults));
        if (late == 1) {
            chk.expect(c_up.faults == 0, label + fmt(": step up fault status %.0f", c_up.faults));
        } else {
            chk.expect((c_up.faults & ~LVR_STATUS_FAULT(LVR_FC_OV)) == 0,
                       label + fmt(": step up fault status %.0f, other than overvoltage", c_up.faults));
            chk.expect(!c_up.faults || c_up.vmax > volts + ov_window(),
                       label + fmt(": overvoltage with the output at most %.1f mV above the setpoint",
                                   (c_up.vmax - volts) * 1e3));
        }
    }
    finish(env, name, chk, {&captures[2], &captures[3]});
}

namespace {

// Review row 25: the automatic count held at one or two phases at light
// load, then a step to full load. The fast add brings every mapped phase in;
// no plant phase current reaches the PROT_OC limit, and the estimate of
// every phase that joins tracks the plant within its bound.
void fast_add_test(TestEnv& env, const std::string& name, uint32_t phases) {
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const RailBoard& b = env.board[rail];
    // a light load that one phase carries well inside its capacity
    const double light = kRails == 1 ? 15.0 : 30.0;
    Capture c;
    if (start_with_count(env, chk, phases, light)) {
        need_estimate(env, chk);
        uint32_t joined = 0;
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == rail && !env.h.phase_now[p].active) joined |= 1u << p;
        env.h.plant.clear_extremes();
        env.sb.current.clear_estimate_worst();
        c = capture_step(env, rail, light / b.full_load, 1.0, 16000);
        int phase = -1;
        const double peak = env.h.plant.peak_phase_current(rail, &phase);
        const double limit = oc_limit_amps();
        double worst = 0.0, error = 0.0, bound = 0.0;
        int worst_phase = -1;
        for (int p = 0; p < kPhases; ++p) {
            if (!((joined >> p) & 1)) continue;
            const EstimateFigure& f = env.sb.current.estimate_worst[p];
            if (f.ratio >= worst) {
                worst = f.ratio;
                error = f.error;
                bound = f.bound;
                worst_phase = p;
            }
        }
        env.print_figure(name, "up " + step_text(c));
        env.print_figure(name, fmt("joined_phases %.0f peak_phase_a %.2f limit_a %.2f", __builtin_popcount(joined),
                                   peak, limit) +
                                   fmt(" worst_new_phase %.0f estimate_error_a %.2f bound_a %.2f ratio %.2f",
                                       worst_phase, error, bound, worst));
        chk.expect(c.any_event && c.fast, "no overlap with a fast add");
        chk.expect(joined != 0, "no phase was shed before the step");
        chk.expect(static_cast<int>(c.count_max) == mapped_phases(env, rail),
                   fmt("count reached %.0f of %.0f mapped phases", c.count_max, mapped_phases(env, rail)));
        chk.expect(peak < limit, fmt("phase %.0f reached %.2f A against the %.2f A limit", phase, peak, limit));
        chk.expect(worst <= 1.0, fmt("phase %.0f estimate %.2f A off the plant, bound %.2f A", worst_phase, error,
                                     bound));
    }
    finish(env, name, chk, {&c});
}

}  // namespace

LVR_TEST(nlt_fast_add_one_phase) { fast_add_test(env, "nlt_fast_add_one_phase", 1); }
LVR_TEST(nlt_fast_add_two_phases) { fast_add_test(env, "nlt_fast_add_two_phases", 2); }

namespace {

// Review row 26: a full release on the core board, whose capacitance holds
// it, with body-diode stages (VF 0.6 V) and with synchronous diode emulation
// (VF 0). The estimate against the plant at every handback, each fill within
// tolerance, no trip and a bumpless last handback.
void release_freewheel_test(TestEnv& env, const std::string& name, bool synchronous) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    const double volts = 0.75, lo = light_level(), hi = 1.0;
    if (!env.use_core_board(rail)) {
        env.report(name, false, "no coefficients of the core board in the coefficient file");
        return;
    }
    env.start_load = 0.0;
    env.reset_all(volts - 0.02);
    env.h.plant.synchronous_de = synchronous;
    if (synchronous) chk.expect(env.rail_write(rail, LVR_R_ISN_CTRL, LVR_RST_ISN_CTRL & ~LVR_ISN_CTRL_VF_MASK),
                                "ISN_CTRL refused");
    // straight to full load at the bring-up's rate per 150 A of the board
    chk.expect(env.start_rails(volts, hi, LVR_RST_REF_SS_SLEW, env.board[rail].full_load / 150.0),
               "rails did not reach ON");
    need_estimate(env, chk);
    chk.expect(set_nlt(env, rail, true, volts) && env.commit(rail), "NLT settings not committed");
    settle(env);
    FillCheck fills{rail};
    Capture down = capture_step(env, rail, hi, lo, kRecordLong, [&] { fills.cycle(env); });
    const double amps = (hi - lo) * env.board[rail].full_load;
    env.print_figure(name, "down " + step_text(down) + " " + fills.figures());
    const double reach = release_reach(env, rail, amps, volts);
    const double from_event = rise_from_event(env, rail, down, lo * env.board[rail].full_load, volts);
    env.print_figure(name, fmt("vf_v %.2f release_bound_mv %.1f reach_mv %.1f ov_window_mv %.0f", freewheel_drop(env),
                               1e3 * spec_release_bound(env, rail, amps, volts), 1e3 * reach, 1e3 * ov_window()) +
                               fmt(" omag %.0f event_mv %.2f event_inductors_a %.1f event_load_a %.1f",
                                   last_thresholds[rail].omag, (down.event_v - volts) * 1e3, down.event_inductors,
                                   down.event_load) +
                               fmt(" rise_from_event_mv %.1f seen_rise_mv %.1f", 1e3 * from_event,
                                   (down.vmax - down.event_v) * 1e3));
    chk.expect(!down.blanks.empty(), "the release started no blank");
    const std::string bound = spec_release_text(env, rail, amps, volts) +
                              fmt(" and %.1f mV with the blank from OMAG", 1e3 * reach);
    fills.judge(chk, "release");
    judge_event(chk, down, "release", bound);
    finish(env, name, chk, {&down});
}

}  // namespace

LVR_TEST(nlt_release_body_diode) { release_freewheel_test(env, "nlt_release_body_diode", false); }
LVR_TEST(nlt_release_sync_de) { release_freewheel_test(env, "nlt_release_sync_de", true); }

namespace {

// Overload with PH_IND far below the plant's inductance: every pulse is
// capped too long, and the overload must still end in a fault
void wrong_inductance_run(TestEnv& env, Checker& chk, const std::string& name) {
    const int rail = 0;
    env.reset_all();
    chk.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    chk.expect(set_nlt(env, rail, true) && env.commit(rail), "NLT settings not committed");
    const RailBoard& b = env.board[rail];
    const uint32_t wrong = static_cast<uint32_t>(std::lround(b.inductance * 1e9 / 8));
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) chk.expect(env.write(LVR_PHCFG_REG(p, LVR_Q_IND), wrong), "PH_IND refused");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL);

    // twice what every phase at its limit can carry, ramped in under a
    // microsecond, so the phases run into the limit first
    const double overload = 2.0 * b.phases * oc_limit_amps();
    env.set_load(rail, overload / b.full_load, 1000.0);
    uint32_t faults = 0;
    const uint64_t t0 = env.h.cycle;
    bool tripped = env.h.run_until([&] {
        faults |= env.h.rail_now[rail].fault_status;
        return env.h.rail_now[rail].seq_state != kOn;
    }, 400000);
    env.set_load(rail, 0.0);
    uint32_t first = env.rail_read(rail, LVR_R_FIRST_FAULT);
    env.print_figure(name, fmt("ph_ind_nh %.0f plant_nh %.0f overload_a %.0f trip_us %.2f", wrong,
                               b.inductance * 1e9, overload, tripped ? (env.h.cycle - t0) * 2.5e-3 : -1.0) +
                               fmt(" faults %.0f first_fault %.0f", faults, first));
    chk.expect(tripped && (faults & LVR_STATUS_FAULT_MASK) != 0,
               fmt("the overload left the rail ON without a fault (fault status %.0f)", faults));
}

}  // namespace

LVR_TEST(nlt_oc_wrong_inductance) {
    const std::string name = "nlt_oc_wrong_inductance";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    wrong_inductance_run(env, chk, name);
    finish(env, name, chk, {});
}

// Review row 27: pulses held to the cycle-by-cycle limit for eight periods
// in a row. PROT_OC is set so that the capped phases carry 90% of full
// load, and the load ramps up from 80% until the rail has shown capped
// pulses in eight periods in a row, then back. No overcurrent event, no
// fault. A wrong inductance register still faults.
LVR_TEST(nlt_capped_periods) {
    const std::string name = "nlt_capped_periods";
    env.h.watchdog = env.h.cycle + 3000000;
    Checker chk;
    const int rail = 0;
    const RailBoard& b = env.board[rail];
    const double volts = 0.75;
    const double period = LVR_RST_PWM_PERIOD * 2.5e-9;
    const double ripple = (env.h.plant.vin - volts) * volts / env.h.plant.vin * period / b.inductance;
    const double limit = 0.9 * b.full_load / b.phases + ripple / 2.0;
    const uint32_t code = static_cast<uint32_t>(std::lround(limit / kCurrentLsb));
    env.reset_all();
    chk.expect(env.start_rails(volts, 0.8), "rails did not reach ON");
    need_estimate(env, chk);
    chk.expect(set_inductance(env, rail) &&
                   env.rail_write(rail, LVR_R_PROT_OC, (LVR_RST_PROT_OC & ~LVR_PROT_OC_LIMIT_MASK) |
                                                           LVR_FIELD_SET(LVR_PROT_OC_LIMIT, code)) &&
                   env.commit(rail),
               "PH_IND and PROT_OC not committed");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL);

    // half the bring-up's rate, so the output sags little past the capacity
    const double rate = 0.5 * b.full_load / 150.0;
    uint64_t cuts = 0, periods = 0, run = 0, longest = 0;
    uint32_t faults = 0;
    bool capped = false, left_on = false;
    double peak = 0.0, vmin = 1e9, turn_load = 0.0;
    auto watch = [&] {
        const RailLevels& l = env.h.rail_now[rail];
        faults |= l.fault_status;
        left_on = left_on || l.seq_state != kOn;
        vmin = std::min(vmin, env.h.plant.rails[rail].output);
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == rail) {
                cuts += env.sb.current.phase[p].oc_cut;
                peak = std::max(peak, env.h.plant.phases[p].current);
            }
        capped = capped || l.capped;
        if (l.period_start) {
            ++periods;
            run = capped ? run + 1 : 0;
            longest = std::max(longest, run);
            capped = false;
        }
    };
    env.set_load(rail, 1.0, rate);
    env.h.run_until([&] {
        watch();
        return longest >= 8 || env.h.plant.rails[rail].load_current >= b.full_load - 1e-6 || left_on;
    }, 800000);
    turn_load = env.h.plant.rails[rail].load_current;
    env.set_load(rail, 0.8, rate);
    env.h.run_until([&] {
        watch();
        return env.h.plant.rails[rail].load_current <= 0.8 * b.full_load + 1e-6 || left_on;
    }, 800000);
    for (int k = 0; k < 8000; ++k) {
        env.h.step();
        watch();
    }
    env.print_figure(name, fmt("limit_a %.2f ripple_a %.2f peak_phase_a %.2f longest_capped_periods %.0f",
                               limit, ripple, peak, static_cast<double>(longest)) +
                               fmt(" turn_load_a %.1f vmin %.4f periods %.0f", turn_load, vmin,
                                   static_cast<double>(periods)) +
                               fmt(" oc_cuts %.0f faults %.0f", static_cast<double>(cuts), faults));
    chk.expect(longest >= 8, fmt("capped for %.0f periods in a row at most", static_cast<double>(longest)));
    chk.expect(cuts == 0, fmt("%.0f phase overcurrent events on capped pulses", static_cast<double>(cuts)));
    chk.expect(faults == 0 && !left_on, fmt("fault status %.0f", faults));
    Checker part;
    checkpoint(env, chk);
    wrong_inductance_run(env, part, name);
    chk.expect(part.reason.empty(), "wrong inductance: " + part.reason);
    finish(env, name, chk, {});
}

namespace {

// Review row 28: a load step during a slew at the board's landing rate.
// Up-slew from 0.6 to 1.1 V with a step from the light load to full load
// 10 us in; down-slew from 1.1 to 0.6 V at full load with a release the
// board can hold 10 us in. The slew alone starts no event, the step does,
// and nothing trips.
void slew_step_test(TestEnv& env, const std::string& name, bool up) {
    env.h.watchdog = env.h.cycle + 4000000;
    Checker chk;
    const int rail = 0;
    const RailBoard& b = env.board[rail];
    const double low = 0.6, high = 1.1;
    const double from = up ? low : high, to = up ? high : low;
    const double start_load = up ? light_level() : 1.0;
    const double step_to = up ? 1.0 : 1.0 - fitting_step(env, rail, low) / b.full_load;
    env.reset_all();
    chk.expect(env.start_rails(from, start_load), "rails did not reach ON");
    const double held = up ? 0.0 : (1.0 - step_to) * b.full_load;
    chk.expect(set_nlt(env, rail, true, low, true, held) && env.commit(rail), "NLT settings not committed");
    settle(env);
    env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_ALL | LVR_STATUS_NLT_EVENT | LVR_STATUS_PHM_FAST);

    const double rate = landing_rate(env, rail, low);
    const uint32_t slew = static_cast<uint32_t>(std::floor(rate * 40e-9 / 0.25e-3 * 256.0));
    chk.expect(env.rail_write(rail, LVR_R_REF_SLEW, slew) &&
                   env.rail_write(rail, LVR_R_REF_SETPOINT, env.setpoint_code(to)) && env.commit(rail),
               "slew not committed");
    uint64_t before = 0, after = 0;
    uint32_t faults = 0;
    bool left_on = false, stepped = false;
    double vmin = 1e9, vmax = -1e9;
    const uint64_t t0 = env.h.cycle, step_at = t0 + 4000;
    const uint32_t code = env.setpoint_code(to);
    bool landed = false;
    for (uint64_t k = 0; k < 400000 && !left_on; ++k) {
        if (env.h.cycle == step_at) {
            env.set_load(rail, step_to, step_slew(env, rail, start_load, step_to));
            stepped = true;
        }
        env.h.step();
        const bool event = env.h.trans_now[rail].event;
        (stepped ? after : before) += event;
        faults |= env.h.rail_now[rail].fault_status;
        left_on = left_on || env.h.rail_now[rail].seq_state != kOn;
        vmin = std::min(vmin, env.h.plant.rails[rail].output);
        vmax = std::max(vmax, env.h.plant.rails[rail].output);
        landed = landed || env.h.dac(rail) == code;
        if (landed && env.h.cycle > step_at + 40000) break;
    }
    env.print_figure(name, fmt("slew_v_per_us %.4f landing_rate_v_per_us %.4f step_at_us %.1f",
                               slew / 256.0 * 0.25e-3 / 40e-9 * 1e-6, rate * 1e-6, (step_at - t0) * 2.5e-3) +
                               fmt(" events_before %.0f events_after %.0f faults %.0f", static_cast<double>(before),
                                   static_cast<double>(after), faults) +
                               fmt(" vmin %.4f vmax %.4f umag %.0f omag %.0f", vmin, vmax, last_thresholds[rail].umag,
                                   last_thresholds[rail].omag));
    chk.expect(landed, "the reference did not land");
    chk.expect(before == 0, fmt("%.0f events during the slew before the step", static_cast<double>(before)));
    chk.expect(after > 0, "the load step during the slew started no event");
    chk.expect(faults == 0 && !left_on, fmt("fault status %.0f", faults));
    finish(env, name, chk, {});
}

}  // namespace

LVR_TEST(nlt_step_during_upslew) { slew_step_test(env, "nlt_step_during_upslew", true); }
LVR_TEST(nlt_step_during_downslew) { slew_step_test(env, "nlt_step_during_downslew", false); }
