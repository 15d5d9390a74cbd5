// Light-load tests: conduction mode, gain sets, mode presets and pulse skipping
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <initializer_list>
#include <sstream>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

#ifdef LVR_B_KP_DCM
constexpr uint32_t kKpDcm = LVR_B_KP_DCM, kKiDcm = LVR_B_KI_DCM, kKdDcm = LVR_B_KD_DCM;
#else
constexpr uint32_t kKpDcm = 0x60, kKiDcm = 0x64, kKdDcm = 0x68;
#endif
#ifdef LVR_RAIL_STATUS_DCM_SHIFT
constexpr uint32_t kDcmShift = LVR_RAIL_STATUS_DCM_SHIFT;
#else
constexpr uint32_t kDcmShift = 16;
#endif

constexpr double kVolts = 0.75;
constexpr double kDacLsb = 0.25e-3;
constexpr double kBumpMargin = 1e-3;  // the soft-start hand-over limit's margin
const char* const kCoefFile = "dv/tests/cases/comp_coefficients.txt";

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0) {
    char text[320];
    std::snprintf(text, sizeof text, format, a, b, c, d, e);
    return text;
}

struct Checker {
    std::string reason;
    void expect(bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    }
};

void finish(TestEnv& env, const std::string& test, Checker& c) {
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    const ScoreCounts& k = env.sb.counts;
    env.print_figure(test, fmt("dcm_samples %.0f mode_presets %.0f dcm_reads %.0f dcm_checks %.0f dcm_age %.0f",
                               static_cast<double>(k.dcm_samples), static_cast<double>(k.mode_presets),
                               static_cast<double>(k.dcm_reads), static_cast<double>(k.dcm_checks),
                               static_cast<double>(k.dcm_age)) +
                           fmt(" skip_decisions %.0f skip_flags %.0f skip_unsure %.0f ramp_end_presets %.0f",
                               static_cast<double>(k.skip_decisions), static_cast<double>(k.skip_flags),
                               static_cast<double>(k.skip_unsure), static_cast<double>(k.ramp_ends)));
    env.report(test, c.reason.empty(), c.reason);
}

// Protection window of the reset PROT_VOUT, V
double ov_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_OV_TH) * 0.5e-3; }
double uv_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_UV_TH) * 0.5e-3; }

// The discontinuous set of a board: a line "<board>.dcm kp ki kd ..."
bool dcm_coefficients(const std::string& board, int32_t& kp, int32_t& ki, int32_t& kd) {
    std::ifstream in(kCoefFile);
    std::string line;
    while (std::getline(in, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        std::string name;
        fields >> name;
        if (name != board + ".dcm") continue;
        return static_cast<bool>(fields >> kp >> ki >> kd);
    }
    return false;
}

// Both gain sets into the inactive bank, then the swap
bool load_light(TestEnv& env, int rail, Checker& c) {
    int32_t kp = 0, ki = 0, kd = 0;
    bool have = dcm_coefficients(env.board[rail].coef_name, kp, ki, kd);
    c.expect(have, "no discontinuous coefficients for " + env.board[rail].coef_name + " in the coefficient file");
    int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
    bool ok = env.write(TestEnv::bank_addr(rail, active ^ 1, kKpDcm), static_cast<uint32_t>(kp) & LVR_COEF_MASK);
    ok &= env.write(TestEnv::bank_addr(rail, active ^ 1, kKiDcm), static_cast<uint32_t>(ki) & LVR_COEF_MASK);
    ok &= env.write(TestEnv::bank_addr(rail, active ^ 1, kKdDcm), static_cast<uint32_t>(kd) & LVR_COEF_MASK);
    c.expect(ok, "discontinuous gain registers refused");
    ok &= env.load_coefficients(rail);
    c.expect(ok, fmt("rail %.0f coefficients not loaded", rail));
    return ok;
}

void map_board(TestEnv& env) {
    if (kRails == 1) return;
    uint32_t map = 0;
    for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
    env.set_phase_map(map);
}

void set_de(TestEnv& env, int rail, bool de_en, bool synchronous) {
    uint32_t ctrl = (LVR_RST_PWM_CTRL & ~LVR_PWM_CTRL_DE_MASK) | (de_en ? LVR_PWM_CTRL_DE_MASK : 0u);
    env.rail_write(rail, LVR_R_PWM_CTRL, ctrl);
    uint32_t isn = synchronous ? (LVR_RST_ISN_CTRL & ~LVR_ISN_CTRL_VF_MASK) : LVR_RST_ISN_CTRL;
    env.rail_write(rail, LVR_R_ISN_CTRL, isn);
    env.h.plant.synchronous_de = synchronous;
}

bool rail_dcm(TestEnv& env, int rail) { return (env.rail_read(rail, LVR_R_RAIL_STATUS) >> kDcmShift) & 1u; }

// Per-phase current of a rail at a load, A
double phase_current(const TestEnv& env, int rail, double fraction) {
    return fraction * env.board[rail].full_load / env.board[rail].phases;
}

// The mode the reference model allows at a steady load
lvr::ModeAllowed mode_at(const TestEnv& env, int rail, double fraction, bool de_request) {
    lvr::StagePoint p;
    p.vin = env.h.plant.vin;
    p.vout = env.h.dac(rail) * kDacLsb;
    p.vf = env.h.plant.synchronous_de ? 0.0 : env.h.plant.diode_drop;
    p.inductance = env.board[rail].inductance;
    p.period = LVR_RST_PWM_PERIOD * 2.5e-9;
    // steady state: the ripple of the discontinuous on-time for the stay,
    // of the continuous one for the entry
    const double i = phase_current(env, rail, fraction);
    lvr::ModeAllowed stay = lvr::light_mode_allowed(de_request, i, lvr::light_ripple(p, lvr::light_dcm_on_time(p, i)) / 2);
    lvr::ModeAllowed enter = lvr::light_mode_allowed(de_request, i, lvr::light_ripple(p, lvr::light_ccm_on_time(p)) / 2);
    lvr::ModeAllowed m;
    m.dcm = stay.dcm || enter.dcm;
    m.ccm = stay.ccm && enter.ccm;
    return m;
}

// Output against the reference and the fault status, every cycle
struct WindowWatch {
    double worst_above = 0.0, worst_below = 0.0;
    uint32_t faults = 0;
    bool left = false;
    void cycle(TestEnv& env, int state) {
        // a rail that has left the state is judged by `left` and `faults`
        for (int r = 0; r < kRails; ++r) {
            faults |= env.h.rail_now[r].fault_status;
            left = left || env.h.rail_now[r].seq_state != state;
            if (left) continue;
            double dev = env.h.plant.rails[r].output - env.h.dac(r) * kDacLsb;
            worst_above = std::max(worst_above, dev);
            worst_below = std::max(worst_below, -dev);
        }
    }
    bool inside() const { return worst_above < ov_window() && worst_below < uv_window(); }
};

// What a start from enable to the setpoint did
struct StartWatch {
    std::vector<double> at;     // distance from the setpoint when the DAC reached it, V; negative if never
    double min_output = 1e9;    // lowest output of any rail, V
    double min_current = 0.0;   // lowest phase current while the phase's rail was in SOFTSTART, A
    uint32_t faults = 0;
};

// Start every rail to kVolts at a fixed load and run to the setpoint. The
// plant's extremes restart when a rail's DAC reaches the setpoint, so the
// hand-over limit can be judged from them.
StartWatch start_light(TestEnv& env, double load, Checker& c) {
    map_board(env);
    for (int r = 0; r < kRails; ++r) {
        load_light(env, r, c);
        c.expect(env.set_output_capacitance(r), "NLT_COUT refused");
        c.expect(env.configure_rail(r, kVolts, LVR_RST_REF_SS_SLEW), "configuration not committed");
        env.set_load(r, load);
    }
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, true);
    const uint32_t code = env.setpoint_code(kVolts);
    StartWatch w;
    w.at.assign(kRails, -1.0);
    env.h.run_until([&] {
        bool all = true;
        for (int r = 0; r < kRails; ++r) {
            w.faults |= env.h.rail_now[r].fault_status;
            w.min_output = std::min(w.min_output, env.h.plant.rails[r].output);
            if (w.at[r] < 0.0 && env.h.dac(r) == code) {
                w.at[r] = std::fabs(env.h.plant.rails[r].output - kVolts);
                env.h.plant.rails[r].max_output = env.h.plant.rails[r].output;
                env.h.plant.rails[r].min_output = env.h.plant.rails[r].output;
            }
            all = all && w.at[r] >= 0.0;
        }
        for (int p = 0; p < kPhases; ++p)
            if (env.h.rail_now[env.h.phase_rail[p]].seq_state == LVR_SEQ_SOFTSTART)
                w.min_current = std::min(w.min_current, env.h.plant.phases[p].current);
        return all || w.faults;
    }, 400000);
    return w;
}

// The hand-over limit over 100 us from the setpoint's arrival
void hand_over(TestEnv& env, StartWatch& w, WindowWatch& watch) {
    for (int k = 0; k < 40000; ++k) {
        env.h.step();
        watch.cycle(env, LVR_SEQ_ON);
        for (int p = 0; p < kPhases; ++p)
            if (env.h.rail_now[env.h.phase_rail[p]].seq_state == LVR_SEQ_SOFTSTART)
                w.min_current = std::min(w.min_current, env.h.plant.phases[p].current);
    }
    w.faults |= watch.faults;
}

// Departure from the setpoint after its arrival, V
double departure(const TestEnv& env, int rail, double target) {
    return std::max(env.h.plant.rails[rail].max_output - target, target - env.h.plant.rails[rail].min_output);
}

// Soft-start at each load, then the hand-over limit and the mode
void softstart(TestEnv& env, const std::string& test, bool de_en, bool synchronous,
               std::initializer_list<double> loads) {
    env.h.watchdog = env.h.cycle + 1000000 * loads.size();
    Checker c;
    for (double load : loads) {
        env.reset_all();
        for (int r = 0; r < kRails; ++r) set_de(env, r, de_en, synchronous);
        StartWatch w = start_light(env, load, c);
        WindowWatch watch;
        hand_over(env, w, watch);
        for (int r = 0; r < kRails; ++r) {
            double high = env.h.plant.rails[r].max_output - kVolts;
            double low = kVolts - env.h.plant.rails[r].min_output;
            double limit = w.at[r] + kBumpMargin;
            bool dcm = rail_dcm(env, r);
            lvr::ModeAllowed allowed = mode_at(env, r, load, de_en);
            env.print_figure(test, fmt("load %.2f rail %.0f at_setpoint_mv %.2f overshoot_mv %.2f undershoot_mv %.2f",
                                       load, r, w.at[r] * 1e3, high * 1e3, low * 1e3) +
                                       fmt(" limit_mv %.2f dcm %.0f faults %.0f", limit * 1e3, dcm, w.faults));
            c.expect(w.at[r] >= 0.0, fmt("rail %.0f at load %.2f: reference did not reach the setpoint", r, load));
            c.expect(w.faults == 0, fmt("load %.2f: fault status 0x%02.0f", load, w.faults));
            c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_ON, fmt("rail %.0f at load %.2f left ON", r, load));
            c.expect(w.at[r] < 0.0 || std::max(high, low) <= limit,
                     fmt("rail %.0f at load %.2f departs %.2f mV from the setpoint, limit %.2f mV", r, load,
                         std::max(high, low) * 1e3, limit * 1e3));
            c.expect(dcm ? allowed.dcm : allowed.ccm,
                     fmt("rail %.0f at load %.2f: RAIL_STATUS DCM %.0f, the model allows only ", r, load, dcm) +
                         (allowed.dcm ? "discontinuous" : "continuous") + " conduction");
        }
    }
    finish(env, test, c);
}

// Start into a 0.5 V pre-biased output at no load: no phase sinks current
// before soft-start ends, and the output never falls below its pre-bias
void prebias(TestEnv& env, const std::string& test, bool de_en) {
    const double level = 0.5;
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all(level);
    Checker c;
    for (int r = 0; r < kRails; ++r) set_de(env, r, de_en, false);
    StartWatch w = start_light(env, 0.0, c);
    WindowWatch watch;
    hand_over(env, w, watch);
    for (int r = 0; r < kRails; ++r) {
        double dev = departure(env, r, kVolts);
        env.print_figure(test, fmt("rail %.0f at_setpoint_mv %.2f worst_after_mv %.2f min_output_v %.4f "
                                   "min_phase_current_a %.3f", r, w.at[r] * 1e3, dev * 1e3, w.min_output,
                                   w.min_current));
        c.expect(w.at[r] >= 0.0, fmt("rail %.0f: reference did not reach the setpoint", r));
        c.expect(w.at[r] < 0.0 || dev <= w.at[r] + kBumpMargin,
                 fmt("rail %.0f departs %.2f mV from the setpoint after the hand-over, limit %.2f mV", r, dev * 1e3,
                     (w.at[r] + kBumpMargin) * 1e3));
        if (!de_en) c.expect(!rail_dcm(env, r), fmt("rail %.0f RAIL_STATUS DCM set with DE_EN clear", r));
    }
    c.expect(w.faults == 0, fmt("fault status 0x%02.0f", w.faults));
    c.expect(w.min_current >= 0.0, fmt("negative phase current %.3f A during the pre-bias start", w.min_current));
    c.expect(w.min_output >= level, fmt("pre-bias discharged to %.4f V", w.min_output));
    finish(env, test, c);
}

// Soft-stop from a load to zero
std::string softstop(TestEnv& env, const std::string& test, double load, bool de_en) {
    Checker c;
    env.reset_all();
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, de_en, false);
        load_light(env, r, c);
    }
    env.start_load = std::min(load, 0.03);
    c.expect(env.start_rails(kVolts, load, LVR_RST_REF_SS_SLEW), "rails did not reach ON");
    env.start_load = -1.0;
    env.h.run(4000);
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, false);
    uint32_t faults = 0;
    for (int r = 0; r < kRails; ++r) {
        c.expect(env.wait_state(r, LVR_SEQ_SOFTSTOP, 2000), fmt("rail %.0f did not enter SOFTSTOP", r));
        faults |= env.h.rail_now[r].fault_status;
    }
    WindowWatch watch;
    watch.faults = faults;
    std::vector<double> at_off(kRails, -1.0);
    env.h.run_until([&] {
        watch.cycle(env, LVR_SEQ_SOFTSTOP);
        bool all = true;
        for (int r = 0; r < kRails; ++r) {
            if (at_off[r] < 0.0 && env.h.rail_now[r].seq_state == LVR_SEQ_OFF)
                at_off[r] = env.h.plant.rails[r].output;
            all = all && at_off[r] >= 0.0;
        }
        return all;
    }, 500000);
    for (int r = 0; r < kRails; ++r) {
        env.print_figure(test, fmt("load %.2f de_en %.0f rail %.0f output_at_off_mv %.2f worst_above_ref_mv %.2f",
                                   load, de_en, r, at_off[r] * 1e3, watch.worst_above * 1e3) +
                                   fmt(" faults %.0f", watch.faults));
        c.expect(at_off[r] >= 0.0, fmt("rail %.0f never reached OFF", r));
        c.expect(at_off[r] < ov_window(), fmt("rail %.0f output %.2f mV when soft-stop ended", r, at_off[r] * 1e3));
    }
    c.expect(watch.faults == 0, fmt("fault status 0x%02.0f during soft-stop", watch.faults));
    c.expect(watch.worst_above < ov_window(), fmt("output %.2f mV above the reference", watch.worst_above * 1e3));
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    return c.reason.empty() ? "" : fmt("load %.2f DE_EN %.0f: ", load, de_en) + c.reason;
}

void softstop_pair(TestEnv& env, const std::string& test, double load) {
    env.h.watchdog = env.h.cycle + 3000000;
    std::string reason;
    for (bool de_en : {true, false}) {
        std::string r = softstop(env, test, load, de_en);
        if (!r.empty()) std::printf("  %s\n", r.c_str());
        if (reason.empty()) reason = r;
    }
    env.report(test, reason.empty(), reason);
}

// PHM_AUTO enabled with the reset thresholds, counts between 1 and all phases
bool phm_auto(TestEnv& env, int rail) {
    uint32_t value = LVR_RST_PHM_AUTO | LVR_PHM_AUTO_EN_MASK;
    return env.write(LVR_TRANS_REG(rail, LVR_T_PHM_AUTO), value);
}

}  // namespace

// Both gain sets of every board, for tests in other files
bool light_load_gain_sets(TestEnv& env, int rail) {
    Checker c;
    load_light(env, rail, c);
    if (!c.reason.empty()) std::printf("  %s\n", c.reason.c_str());
    return c.reason.empty();
}

LVR_TEST(light_softstart_de_body) { softstart(env, "light_softstart_de_body", true, false, {0.0, 0.01, 0.02}); }
LVR_TEST(light_softstart_de_sync) { softstart(env, "light_softstart_de_sync", true, true, {0.0, 0.01, 0.02}); }
LVR_TEST(light_softstart_fc_body) { softstart(env, "light_softstart_fc_body", false, false, {0.0, 0.01, 0.02}); }
LVR_TEST(light_softstart_fc_sync) { softstart(env, "light_softstart_fc_sync", false, true, {0.0, 0.01, 0.02}); }
LVR_TEST(light_softstart_de_heavy) { softstart(env, "light_softstart_de_heavy", true, false, {0.5, 1.0}); }
LVR_TEST(light_softstart_fc_heavy) { softstart(env, "light_softstart_fc_heavy", false, false, {0.5, 1.0}); }

LVR_TEST(light_prebias_no_load) { prebias(env, "light_prebias_no_load", false); }
LVR_TEST(light_prebias_de) { prebias(env, "light_prebias_de", true); }

LVR_TEST(light_softstop_light) { softstop_pair(env, "light_softstop_light", 0.02); }
LVR_TEST(light_softstop_full) { softstop_pair(env, "light_softstop_full", 1.0); }

// Down-slew 1.0 to 0.8 V and up-slew back from 1 A, diode emulation on, at
// the reset REF_SLEW
LVR_TEST(light_slew_de) {
    const std::string test = "light_slew_de";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, true, false);
        load_light(env, r, c);
    }
    env.start_load = 1.0 / env.board[0].full_load;
    c.expect(env.start_rails(1.0, 1.0 / env.board[0].full_load), "rails did not reach ON");
    env.start_load = -1.0;
    for (int r = 0; r < kRails; ++r) env.set_load(r, 1.0 / env.board[r].full_load);
    env.h.run(20000);
    for (int r = 0; r < kRails; ++r)
        c.expect(rail_dcm(env, r), fmt("rail %.0f not in discontinuous conduction at 1 A before the slews", r));
    for (double target : {0.8, 1.0}) {
        for (int r = 0; r < kRails; ++r) {
            env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(target));
            env.commit(r);
        }
        // the ramp's end is judged like soft-start's hand-over
        WindowWatch watch;
        std::vector<double> at(kRails, -1.0);
        bool reached = env.h.run_until([&] {
            watch.cycle(env, LVR_SEQ_ON);
            bool all = true;
            for (int r = 0; r < kRails; ++r) {
                if (at[r] < 0.0 && env.h.dac(r) == env.setpoint_code(target)) {
                    at[r] = std::fabs(env.h.plant.rails[r].output - target);
                    env.h.plant.rails[r].max_output = env.h.plant.rails[r].output;
                    env.h.plant.rails[r].min_output = env.h.plant.rails[r].output;
                }
                all = all && at[r] >= 0.0;
            }
            return all;
        }, 100000);
        for (int k = 0; k < 40000; ++k) {
            env.h.step();
            watch.cycle(env, LVR_SEQ_ON);
        }
        for (int r = 0; r < kRails; ++r) {
            TestEnv::Window w = env.measure(r, 8000);
            bool dcm = rail_dcm(env, r);
            double dev = departure(env, r, target);
            env.print_figure(test, fmt("to_v %.2f rail %.0f worst_above_ref_mv %.2f worst_below_ref_mv %.2f "
                                       "mean_error_mv %.3f", target, r, watch.worst_above * 1e3,
                                       watch.worst_below * 1e3, (w.mean - target) * 1e3) +
                                       fmt(" at_setpoint_mv %.2f departure_mv %.2f limit_mv %.2f dcm %.0f faults %.0f",
                                           at[r] * 1e3, dev * 1e3, (at[r] + kBumpMargin) * 1e3, dcm, watch.faults));
            c.expect(dcm, fmt("rail %.0f not back in discontinuous conduction after the slew to %.2f V", r, target));
            c.expect(at[r] >= 0.0 && dev <= at[r] + kBumpMargin,
                     fmt("rail %.0f departs %.2f mV from %.2f V after the ramp's end, limit %.2f mV", r, dev * 1e3,
                         target, (at[r] + kBumpMargin) * 1e3));
        }
        c.expect(reached, fmt("reference did not reach %.2f V", target));
        c.expect(watch.faults == 0 && !watch.left, fmt("slew to %.2f V: fault status 0x%02.0f", target, watch.faults));
        c.expect(watch.inside(), fmt("slew to %.2f V: output %.2f mV above or %.2f mV below the reference", target,
                                     watch.worst_above * 1e3, watch.worst_below * 1e3));
    }
    finish(env, test, c);
}

// A load step out of diode emulation and its release back to 2% hands the
// rail back into diode emulation
LVR_TEST(light_nlt_handback_de) {
    const std::string test = "light_nlt_handback_de";
    const int rail = 0;
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, true, false);
        load_light(env, r, c);
    }
    env.start_load = 0.02;
    c.expect(env.start_rails(kVolts, 0.02), "rails did not reach ON");
    env.start_load = -1.0;
    uint32_t ctrl = LVR_RST_NLT_CTRL | LVR_NLT_CTRL_EN_MASK;
    double ohms = env.h.plant.switch_resistance + env.board[rail].dcr;
    c.expect(env.write(LVR_TRANS_REG(rail, LVR_T_NLT_CTRL), ctrl), "NLT_CTRL refused");
    c.expect(env.write(LVR_TRANS_REG(rail, LVR_T_NLT_RPATH),
                       static_cast<uint32_t>(std::lround(ohms / (15.625e-3 / 65536.0)))), "NLT_RPATH refused");
    c.expect(env.commit(rail), "NLT settings not committed");
    env.h.run(20000);
    // a third of full load in 1 us and back, each edge beyond the slope threshold
    const double high = 0.35;
    const double slew = (high - 0.02) * env.board[rail].full_load / 1.0;
    size_t fills = 0, fills_into_de = 0;
    WindowWatch watch;
    for (double to : {high, 0.02}) {
        env.set_load(rail, to, slew);
        for (int k = 0; k < 40000; ++k) {
            env.h.step();
            watch.cycle(env, LVR_SEQ_ON);
            if (env.h.trans_now[rail].fill) {
                ++fills;
                const RailLevels& l = env.h.rail_now[rail];
                if (lvr::comp_de_request(l.de, l.down, l.de_en) && to < high) ++fills_into_de;
            }
        }
    }
    env.h.run(20000);
    bool dcm = rail_dcm(env, rail);
    env.print_figure(test, fmt("handbacks %.0f into_de %.0f worst_above_ref_mv %.2f worst_below_ref_mv %.2f dcm %.0f",
                               static_cast<double>(fills), static_cast<double>(fills_into_de),
                               watch.worst_above * 1e3, watch.worst_below * 1e3, dcm) +
                               fmt(" faults %.0f", watch.faults));
    c.expect(fills_into_de > 0, "no hand-back into diode emulation on the release");
    c.expect(watch.faults == 0 && !watch.left, fmt("fault status 0x%02.0f", watch.faults));
    c.expect(watch.inside(), fmt("output %.2f mV above or %.2f mV below the reference", watch.worst_above * 1e3,
                                 watch.worst_below * 1e3));
    c.expect(dcm, "not in discontinuous conduction at 2% after the hand-back");
    finish(env, test, c);
}

// Load 0 to 20% and back through the mode threshold with the phase manager
// adding and shedding: one switch each way, output inside the window
LVR_TEST(light_mode_ramp_phase_add) {
    const std::string test = "light_mode_ramp_phase_add";
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, true, false);
        load_light(env, r, c);
        c.expect(phm_auto(env, r), "PHM_AUTO refused");
    }
    env.start_load = 0.0;
    c.expect(env.start_rails(kVolts, 0.0), "rails did not reach ON");
    env.start_load = -1.0;
    env.h.run(10000);
    std::vector<int> to_ccm(kRails, 0), to_dcm(kRails, 0);
    std::vector<uint32_t> count_min(kRails, 99), count_max(kRails, 0);
    std::vector<bool> was(kRails);
    for (int r = 0; r < kRails; ++r) was[r] = env.sb.rail_dcm[r];
    bool ramping_seen = false;
    WindowWatch watch;
    for (double to : {0.2, 0.0}) {
        // 20% in 300 us each way
        for (int r = 0; r < kRails; ++r) env.set_load(r, to, 0.2 * env.board[r].full_load / 300.0);
        for (int k = 0; k < 160000; ++k) {
            env.h.step();
            watch.cycle(env, LVR_SEQ_ON);
            for (int r = 0; r < kRails; ++r) {
                bool now = env.sb.rail_dcm[r];
                if (was[r] && !now) ++to_ccm[r];
                if (!was[r] && now) ++to_dcm[r];
                was[r] = now;
                count_min[r] = std::min(count_min[r], env.h.rail_now[r].count);
                count_max[r] = std::max(count_max[r], env.h.rail_now[r].count);
            }
            for (int p = 0; p < kPhases; ++p) ramping_seen = ramping_seen || env.h.phase_now[p].ramping;
        }
    }
    for (int r = 0; r < kRails; ++r) {
        env.print_figure(test, fmt("rail %.0f to_ccm %.0f to_dcm %.0f count %.0f..%.0f", r, to_ccm[r], to_dcm[r],
                                   count_min[r], count_max[r]) +
                                   fmt(" worst_above_ref_mv %.2f worst_below_ref_mv %.2f faults %.0f",
                                       watch.worst_above * 1e3, watch.worst_below * 1e3, watch.faults));
        c.expect(to_ccm[r] == 1 && to_dcm[r] == 1,
                 fmt("rail %.0f switched %.0f times to continuous and %.0f times to discontinuous", r, to_ccm[r],
                     to_dcm[r]));
    }
    c.expect(ramping_seen, "no phase ramped in during the load ramp");
    c.expect(watch.faults == 0 && !watch.left, fmt("fault status 0x%02.0f", watch.faults));
    c.expect(watch.inside(), fmt("output %.2f mV above or %.2f mV below the reference", watch.worst_above * 1e3,
                                 watch.worst_below * 1e3));
    finish(env, test, c);
}

// A DE_EN commit and a bank swap requested at every phase of the sample
// period, so that some swaps land in the sample of the mode change; the
// scoreboard holds every sample to one bank and one set
LVR_TEST(light_swap_mode_change) {
    const std::string test = "light_swap_mode_change";
    const int rail = 0;
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, false, false);
        load_light(env, r, c);
    }
    env.start_load = 0.02;
    c.expect(env.start_rails(kVolts, 0.02), "rails did not reach ON");
    env.start_load = -1.0;
    env.h.run(10000);
    int32_t kp = 0, ki = 0, kd = 0;
    dcm_coefficients(env.board[rail].coef_name, kp, ki, kd);
    int same_sample = 0;
    bool de_en = false;
    for (int delay = 0; delay < 16; ++delay) {
        // the inactive bank: the same loop with both proportional gains 10% lower
        int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS),
                                                    LVR_RAIL_STATUS_ACTIVE_BANK));
        const Coefficients& k = env.coef[rail];
        int spare = active ^ 1;
        int32_t kp_ccm = delay % 2 ? k.kp * 9 / 10 : k.kp;
        int32_t kp_dcm = delay % 2 ? kp * 9 / 10 : kp;
        bool ok = env.write(LVR_BANK_REG(rail, spare, LVR_B_KP), static_cast<uint32_t>(kp_ccm) & LVR_COEF_MASK);
        ok &= env.write(LVR_BANK_REG(rail, spare, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
        ok &= env.write(LVR_BANK_REG(rail, spare, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
        ok &= env.write(LVR_BANK_REG(rail, spare, LVR_B_POLE), k.pole);
        ok &= env.write(LVR_BANK_REG(rail, spare, kKpDcm), static_cast<uint32_t>(kp_dcm) & LVR_COEF_MASK);
        ok &= env.write(LVR_BANK_REG(rail, spare, kKiDcm), static_cast<uint32_t>(ki) & LVR_COEF_MASK);
        ok &= env.write(LVR_BANK_REG(rail, spare, kKdDcm), static_cast<uint32_t>(kd) & LVR_COEF_MASK);
        c.expect(ok, "spare bank writes refused");
        de_en = !de_en;
        uint32_t pwm = (LVR_RST_PWM_CTRL & ~LVR_PWM_CTRL_DE_MASK) | (de_en ? LVR_PWM_CTRL_DE_MASK : 0u);
        env.rail_write(rail, LVR_R_PWM_CTRL, pwm);
        size_t swaps = env.h.swap_taken_log[rail].size();
        uint64_t mode_before = env.sb.counts.mode_presets;
        bool dcm_before = env.sb.rail_dcm[rail];
        uint64_t switched_at = 0;
        // DE_EN reaches the mode one sample after its commit, and the swap
        // needs its set prepared first, so the commit goes first and the
        // requests start at every phase of the sample period in turn
        env.h.run(static_cast<uint64_t>(delay));
        env.rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
        env.rail_write(rail, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
        env.h.run_until([&] {
            if (!switched_at && env.sb.rail_dcm[rail] != dcm_before) switched_at = env.h.cycle;
            return switched_at && env.h.swap_taken_log[rail].size() > swaps;
        }, 4000);
        env.h.run(6000);
        // the swap boundary's record is 11 cycles later, and is seen after its edge
        bool together = env.h.swap_taken_log[rail].size() > swaps && switched_at &&
                        switched_at >= env.h.swap_taken_log[rail][swaps] + lvr::kCompLatency &&
                        switched_at <= env.h.swap_taken_log[rail][swaps] + lvr::kCompLatency + 2;
        same_sample += together ? 1 : 0;
        env.print_figure(test, fmt("delay %.0f de_en %.0f swap_taken %.0f mode_switch_cycle %.0f same_sample %.0f",
                                   delay, de_en, env.h.swap_taken_log[rail].size() > swaps,
                                   static_cast<double>(switched_at), together) +
                                   fmt(" presets %.0f", static_cast<double>(env.sb.counts.mode_presets - mode_before)));
    }
    c.expect(same_sample > 0, "no swap landed in the sample of a mode change");
    c.expect(env.h.rail_now[rail].seq_state == LVR_SEQ_ON && env.h.rail_now[rail].fault_status == 0,
             "rail left ON or faulted");
    finish(env, test, c);
}

// No-load pulse skipping on rail 0: six phases on the small build, twelve
// on the large one. The average on-time equals the command within the
// accumulator's one minimum on-time, and every phase takes its share.
// The output carries only a 50 mA bleed (a feedback divider), because with
// nothing at all to discharge it the right command is zero and nothing
// pulses.
LVR_TEST(light_skip_no_load) {
    const std::string test = "light_skip_no_load";
    const int rail = 0;
    const double bleed = 0.05;
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        set_de(env, r, true, false);
        load_light(env, r, c);
    }
    env.start_load = 0.0;
    c.expect(env.start_rails(kVolts, 0.0), "rails did not reach ON");
    env.start_load = -1.0;
    for (int r = 0; r < kRails; ++r) env.set_load(r, bleed / env.board[r].full_load);
    env.h.run(20000);
    env.sb.skips.assign(kPhases, Scoreboard::SkipCounts());
    WindowWatch watch;
    for (int k = 0; k < 200000; ++k) {
        env.h.step();
        watch.cycle(env, LVR_SEQ_ON);
    }
    uint64_t periods = 0, predicted = 0, seen = 0, least = ~0ull, most = 0;
    double command = 0.0, applied = 0.0;
    int phases = 0;
    for (int p = 0; p < kPhases; ++p) {
        if (env.h.phase_rail[p] != rail) continue;
        const Scoreboard::SkipCounts& k = env.sb.skips[p];
        ++phases;
        periods += k.periods;
        predicted += k.predicted;
        seen += k.seen;
        command += k.command;
        applied += k.applied;
        least = std::min(least, k.seen);
        most = std::max(most, k.seen);
        env.print_figure(test, fmt("phase %.0f periods %.0f pulses %.0f model_pulses %.0f", p,
                                   static_cast<double>(k.periods), static_cast<double>(k.seen),
                                   static_cast<double>(k.predicted)));
    }
    const double min_on = LVR_RST_PWM_MIN_ON * 16.0;
    const double mean_command = periods ? command / periods : 0.0;
    const double mean_applied = periods ? applied / periods : 0.0;
    // the rail's deficit stays within [0, MIN_ON), plus one pulse of the
    // latch-cycle uncertainty of the nearest command
    const double bound = periods ? 2.0 * min_on / periods : 0.0;
    const double share = periods ? static_cast<double>(seen) / phases : 0.0;
    env.print_figure(test, fmt("phases %.0f periods %.0f pulses %.0f model_pulses %.0f",
                               phases, static_cast<double>(periods), static_cast<double>(seen),
                               static_cast<double>(predicted)) +
                               fmt(" mean_command %.2f mean_applied %.2f bound %.2f least %.0f most %.0f", mean_command,
                                   mean_applied, bound, static_cast<double>(least), static_cast<double>(most)) +
                               fmt(" worst_above_ref_mv %.2f worst_below_ref_mv %.2f", watch.worst_above * 1e3,
                                   watch.worst_below * 1e3));
    c.expect(periods > 1000, fmt("only %.0f periods below the minimum on-time", static_cast<double>(periods)));
    c.expect(seen > 0 && mean_command > 0.0 && mean_command < min_on,
             fmt("mean command %.2f (1/512 cycle) with %.0f pulses, where the bleed needs a command between zero "
                 "and the minimum on-time %.0f", mean_command, static_cast<double>(seen), min_on));
    c.expect(std::fabs(mean_applied - mean_command) <= bound,
             fmt("mean on-time %.2f against the command %.2f (1/512 cycle), bound %.2f", mean_applied, mean_command,
                 bound));
    c.expect(seen < periods, "no period skipped");
    c.expect(static_cast<double>(least) >= 0.5 * share && static_cast<double>(most) <= 1.5 * share,
             fmt("pulses per phase %.0f to %.0f against a share of %.1f", static_cast<double>(least),
                 static_cast<double>(most), share));
    c.expect(watch.faults == 0 && !watch.left, fmt("fault status 0x%02.0f", watch.faults));
    c.expect(watch.inside(), fmt("output %.2f mV above or %.2f mV below the reference", watch.worst_above * 1e3,
                                 watch.worst_below * 1e3));
    finish(env, test, c);
}
