// Regulation, sequencing and reference tests on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOn = 2;
constexpr int kOff = 0;
constexpr int kSoftStart = 1;
constexpr int kSoftStop = 3;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0) {
    char text[256];
    std::snprintf(text, sizeof text, format, a, b, c, d);
    return text;
}

// Target 1 at one setpoint and steady load on every rail
void target1(TestEnv& env, const std::string& name, double volts, double fraction) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    bool ok = env.start_rails(volts, fraction, 0x40);
    std::string reason;
    if (!ok) reason = "rails did not reach ON";
    if (ok) env.h.run(40000);

    for (int r = 0; ok && r < kRails; ++r) {
        TestEnv::Window w = env.measure(r, 16400);
        double error_mv = (w.mean - volts) * 1e3;
        env.print_figure(name, fmt("rail %.0f mean_error_mv %.3f code_min %.0f code_max %.0f", r,
                                   error_mv, w.code_min, w.code_max) +
                                   fmt(" line_lsb %.3f ripple_line_lsb %.3f dac_span %.0f", w.spectrum_peak,
                                       w.ripple_peak, w.dac_max - w.dac_min) +
                                   fmt(" u_span_lsb %.0f vout_span_mv %.3f", w.u_span, (w.max - w.min) * 1e3));
        if (std::fabs(error_mv) > 0.5 && reason.empty())
            reason = fmt("rail %.0f mean error %.3f mV", r, error_mv);
        if ((w.code_min < -1 || w.code_max > 1) && reason.empty())
            reason = fmt("rail %.0f error code left -1..+1 (%.0f..%.0f)", r, w.code_min, w.code_max);
        if (w.dac_max != w.dac_min && reason.empty()) reason = "DAC code moved while regulating";
        if (w.spectrum_peak > 0.25 && reason.empty())
            reason = fmt("rail %.0f limit cycle: spectral line %.3f LSB", r, w.spectrum_peak);
        if (w.samples < 1000 && reason.empty()) reason = "too few error samples";
        // the dither must carry the sub-LSB bits: the mean applied on-time
        // equals the mean latched command within 2/512 cycle
        double dither_error = w.mean_applied - w.mean_command;
        env.print_figure(name, fmt("rail %.0f mean_command %.2f mean_applied %.2f", r, w.mean_command,
                                   w.mean_applied));
        if (std::fabs(dither_error) > 2.0 && reason.empty())
            reason = fmt("rail %.0f mean applied on-time off the command by %.2f/512 cycle", r, dither_error);
    }
    std::string inv;
    bool inv_ok = env.invariants_ok(inv);
    if (reason.empty() && !inv_ok) reason = inv;
    env.report(name, reason.empty(), reason);
}

struct Target1Registrar {
    Target1Registrar() {
        const double volts[] = {0.5, 0.75, 1.0, 1.2};
        const int loads[] = {10, 50, 100};
        for (double v : volts)
            for (int l : loads) {
                char name[64];
                std::snprintf(name, sizeof name, "target1_v%04d_l%03d",
                              static_cast<int>(std::lround(v * 1000)), l);
                std::string n = name;
                test_registry()[n] = [n, v, l](TestEnv& env) { target1(env, n, v, l / 100.0); };
            }
    }
} target1_registrar;

// Hand-over limit: from the cycle the reference reaches the setpoint, the
// output never departs further from it than it was in that cycle, plus 1 mV
constexpr double kBumpMargin = 1e-3;

// Starts every rail at a fixed load and returns each rail's distance from
// the setpoint in the cycle its DAC reaches the setpoint
std::vector<double> start_to_setpoint(TestEnv& env, double volts, double load, bool& reached) {
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
        env.set_phase_map(map);
    }
    for (int r = 0; r < kRails; ++r) {
        env.load_coefficients(r);
        env.configure_rail(r, volts, LVR_RST_REF_SS_SLEW);
        env.set_load(r, load);
    }
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, true);
    const uint32_t code = env.setpoint_code(volts);
    std::vector<double> at_setpoint(kRails, -1.0);
    reached = env.h.run_until([&] {
        bool all = true;
        for (int r = 0; r < kRails; ++r) {
            if (at_setpoint[r] < 0.0 && env.h.dac(r) == code) {
                at_setpoint[r] = std::fabs(env.h.plant.rails[r].output - volts);
                env.h.plant.rails[r].max_output = env.h.plant.rails[r].output;
                env.h.plant.rails[r].min_output = env.h.plant.rails[r].output;
            }
            all = all && at_setpoint[r] >= 0.0;
        }
        return all;
    }, 600000);
    return at_setpoint;
}

}  // namespace

// Soft-start to the setpoint, then soft-stop to OFF
LVR_TEST(soft_start_stop) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    std::string reason;
    const double volts = 0.75;
    const double load = 0.2;
    bool reached = false;
    std::vector<double> at_setpoint = start_to_setpoint(env, volts, load, reached);
    bool ok = reached;
    for (int r = 0; r < kRails; ++r) ok = ok && env.wait_state(r, kOn, 400000);
    if (ok) env.h.run(40000);
    if (!ok) reason = "rails did not reach ON";
    uint32_t target = env.setpoint_code(volts);
    for (int r = 0; ok && r < kRails; ++r) {
        if (env.h.dac(r) != target) reason = fmt("rail %.0f DAC %.0f after soft-start", r, env.h.dac(r));
        double overshoot = env.h.plant.rails[r].max_output - volts;
        double undershoot = volts - env.h.plant.rails[r].min_output;
        double limit = at_setpoint[r] + kBumpMargin;
        env.print_figure("soft_start_stop", fmt("rail %.0f at_setpoint_mv %.2f start_overshoot_mv %.2f limit_mv %.2f", r,
                                                at_setpoint[r] * 1e3, overshoot * 1e3, limit * 1e3));
        if (std::max(overshoot, undershoot) > limit && reason.empty())
            reason = fmt("rail %.0f output %.2f mV over and %.2f mV under the setpoint after the reference reached it",
                         r, overshoot * 1e3, undershoot * 1e3);
    }
    env.h.run(20000);
    for (int r = 0; ok && r < kRails; ++r) env.enable_rail(r, false);
    bool stopped = true;
    for (int r = 0; ok && r < kRails; ++r) {
        bool saw_stop = env.h.run_until([&] { return env.h.rail_now[r].seq_state == kSoftStop; }, 2000);
        stopped &= saw_stop && env.wait_state(r, kOff, 200000);
    }
    if (ok && !stopped && reason.empty()) reason = "soft-stop did not reach OFF";
    env.h.run(200);
    for (int r = 0; ok && r < kRails; ++r) {
        if (env.h.dac(r) != 0 && reason.empty()) reason = "DAC not zero after soft-stop";
        env.print_figure("soft_start_stop", fmt("rail %.0f output_after_stop_mv %.1f", r,
                                                env.h.plant.rails[r].output * 1e3));
    }
    for (int p = 0; p < kPhases; ++p)
        if ((env.h.pin_drive(p) || env.h.pin_stage_en(p)) && reason.empty())
            reason = "phase still driven after soft-stop";
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("soft_start_stop", reason.empty(), reason);
}

// Up and down slew between setpoints lands exactly on the new code
LVR_TEST(slew_exact_endpoint) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    std::string reason;
    bool ok = env.start_rails(0.75, 0.3);
    if (!ok) reason = "rails did not reach ON";
    const double steps[] = {0.9013, 0.6502, 0.75};
    for (double v : steps) {
        if (!ok) break;
        uint64_t t0 = env.h.cycle;
        for (int r = 0; r < kRails; ++r) {
            env.rail_write(r, LVR_R_REF_SLEW, 0x40);
            env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(v));
            env.commit(r);
        }
        uint32_t code = env.setpoint_code(v);
        bool done = env.h.run_until([&] {
            for (int r = 0; r < kRails; ++r)
                if (env.h.dac(r) != code) return false;
            return true;
        }, 400000);
        uint64_t cycles = env.h.cycle - t0;
        env.h.run(60000);
        for (int r = 0; r < kRails; ++r) {
            TestEnv::Window w = env.measure(r, 4096);
            env.print_figure("slew_exact_endpoint",
                             fmt("target_v %.4f rail %.0f dac %.0f slew_cycles %.0f", v, r,
                                 w.dac_min, static_cast<double>(cycles)) +
                                 fmt(" mean_error_mv %.3f", (w.mean - code * 0.25e-3) * 1e3));
            if ((!done || w.dac_min != code || w.dac_max != code) && reason.empty())
                reason = fmt("DAC did not land on %.0f", code);
            if (std::fabs(w.mean - code * 0.25e-3) > 0.5e-3 && reason.empty())
                reason = fmt("mean off by %.3f mV after slew", (w.mean - code * 0.25e-3) * 1e3);
        }
    }
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("slew_exact_endpoint", reason.empty(), reason);
}

// Margin high and low move the reference by the programmed codes
LVR_TEST(margining) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    std::string reason;
    bool ok = env.start_rails(1.0, 0.3);
    if (!ok) reason = "rails did not reach ON";
    const uint32_t base = env.setpoint_code(1.0);
    const uint32_t hi = 200, lo = 120;
    struct Case { uint32_t sel; int32_t delta; } cases[] = {{1, static_cast<int32_t>(hi)},
                                                          {2, -static_cast<int32_t>(lo)},
                                                          {0, 0}};
    for (const Case& c : cases) {
        if (!ok) break;
        for (int r = 0; r < kRails; ++r) {
            env.rail_write(r, LVR_R_REF_MARGIN, hi | (lo << 16));
            env.rail_write(r, LVR_R_REF_CTRL, c.sel);
            env.commit(r);
        }
        uint32_t code = static_cast<uint32_t>(static_cast<int32_t>(base) + c.delta);
        env.h.run_until([&] { return env.h.dac(0) == code; }, 60000);
        env.h.run(60000);
        for (int r = 0; r < kRails; ++r) {
            TestEnv::Window w = env.measure(r, 4096);
            env.print_figure("margining", fmt("select %.0f rail %.0f dac %.0f mean_error_mv %.3f", c.sel, r,
                                              w.dac_min, (w.mean - code * 0.25e-3) * 1e3));
            if ((w.dac_min != code || w.dac_max != code) && reason.empty())
                reason = fmt("margin select %.0f: DAC %.0f, expected %.0f", c.sel, w.dac_min, code);
            if (std::fabs(w.mean - code * 0.25e-3) > 0.5e-3 && reason.empty())
                reason = "output does not follow the margin";
        }
    }
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("margining", reason.empty(), reason);
}

namespace {

uint32_t ref_trim_word(uint32_t trim, uint32_t hysteresis) {
    return LVR_FIELD_SET(LVR_REF_TRIM_TRIM, trim) | LVR_FIELD_SET(LVR_REF_TRIM_HYST, hysteresis);
}

}  // namespace

// REF_TRIM generations that differ in both fields, each committed with the
// COMMIT access phase 1 to 16 cycles ahead of the boundary it lands on. The
// round goes from the reset word to a trim of 12 that a hysteresis of 7
// holds, then to a trim of 40 with no hysteresis, which moves the code by 3,
// and back. Only the second commit moves the code differently if its
// sample rounds the old trim against the new hysteresis.
LVR_TEST(ref_trim_commit_generation) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    expect(env.start_rails(0.75, 0.1), "rails did not reach ON");
    env.h.run(20000);

    // DAC codes of the pins and of the model, one entry per change
    std::vector<std::vector<uint32_t>> pin(kRails), model(kRails);
    auto note = [&] {
        for (int r = 0; r < kRails; ++r) {
            if (pin[r].empty() || pin[r].back() != env.h.dac(r)) pin[r].push_back(env.h.dac(r));
            if (model[r].empty() || model[r].back() != env.sb.model_dac(r)) model[r].push_back(env.sb.model_dac(r));
        }
    };
    auto run = [&](uint64_t cycles) {
        for (uint64_t k = 0; k < cycles; ++k) {
            env.h.step();
            note();
        }
    };
    note();

    const uint32_t words[] = {ref_trim_word(12, 7), ref_trim_word(40, 0), LVR_RST_REF_TRIM};
    std::vector<int> waits(8, 0);  // boundary minus sample cycle of the commits to trim 40
    for (int lead = 1; lead <= ErrorAdc::kFrame; ++lead) {
        for (int r = 0; r < kRails; ++r) {
            for (uint32_t word : words) {
                bool ok = env.rail_write(r, LVR_R_REF_TRIM, word);
                note();
                uint64_t next = env.h.boundary_log[r].back() + ErrorAdc::kFrame;
                while (next < env.h.cycle + static_cast<uint64_t>(lead) + 2) next += ErrorAdc::kFrame;
                const uint64_t access = next - static_cast<uint64_t>(lead);
                run(access - 1 - env.h.cycle);
                ok &= env.rail_write(r, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
                note();
                expect(ok, "REF_TRIM or COMMIT write refused");
                run(160);

                // the boundary that took the commit, and its sample
                uint64_t boundary = 0;
                for (uint64_t b : env.h.boundary_log[r])
                    if (b > access) {
                        boundary = b;
                        break;
                    }
                bool carried = false;
                for (const CompRecordSeen& rec : env.h.comp_log)
                    carried = carried || (rec.rail == r && rec.commit && rec.cycle == boundary + lvr::kCompLatency);
                expect(boundary != 0 && carried, fmt("rail %.0f: commit at lead %.0f not carried by the next boundary",
                                                     r, lead));
                uint64_t sample = 0;
                for (const EfeRecord& e : env.h.efe_log)
                    if (e.rail == r && e.cycle <= boundary) sample = e.cycle;
                if (word == words[1] && boundary >= sample && boundary - sample < waits.size())
                    ++waits[boundary - sample];
            }
        }
    }

    for (int r = 0; r < kRails; ++r) {
        std::string seq;
        for (uint32_t code : pin[r]) seq += " " + std::to_string(code);
        env.print_figure("ref_trim_commit_generation",
                         fmt("rail %.0f pin_changes %.0f model_changes %.0f", r, static_cast<double>(pin[r].size() - 1),
                             static_cast<double>(model[r].size() - 1)) +
                             (pin[r].size() <= 8 ? " pin" + seq : ""));
        expect(pin[r] == model[r], fmt("rail %.0f: DAC code sequence differs from the model (%.0f changes, model %.0f)",
                                       r, static_cast<double>(pin[r].size() - 1),
                                       static_cast<double>(model[r].size() - 1)));
        // a trim of 40 moves the code and the reset word moves it back
        expect(model[r].size() >= 2 * ErrorAdc::kFrame + 1,
               fmt("rail %.0f: the model moved the code only %.0f times", r, static_cast<double>(model[r].size() - 1)));
        expect(env.h.rail_now[r].seq_state == kOn, fmt("rail %.0f left ON", r));
    }
    std::string hist;
    for (size_t k = 0; k < waits.size(); ++k) hist += " " + std::to_string(waits[k]);
    env.print_figure("ref_trim_commit_generation", "boundary_minus_sample" + hist);
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("ref_trim_commit_generation", reason.empty(), reason);
}

// Start into a 0.5 V pre-biased output with a 0.75 V setpoint
LVR_TEST(prebias_start) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all(0.5);
    std::string reason;
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.0);
    bool ok = true;
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
        ok &= env.set_phase_map(map);
    }
    for (int r = 0; r < kRails; ++r) {
        ok &= env.load_coefficients(r);
        ok &= env.configure_rail(r, 0.75, 0x40);
    }
    env.h.plant.clear_extremes();
    double min_output = 1e9;
    double min_current = 0.0;
    for (int r = 0; r < kRails; ++r) ok &= env.enable_rail(r, true);
    // the start runs until soft-start ends; CCM after that may sink current
    bool reached = env.h.run_until([&] {
        for (int r = 0; r < kRails; ++r) min_output = std::min(min_output, env.h.plant.rails[r].output);
        for (int p = 0; p < kPhases; ++p)
            if (env.h.rail_now[env.h.phase_rail[p]].seq_state == kSoftStart)
                min_current = std::min(min_current, env.h.plant.phases[p].current);
        for (int r = 0; r < kRails; ++r)
            if (env.h.rail_now[r].seq_state != kOn) return false;
        return true;
    }, 1000000);
    env.print_figure("prebias_start", fmt("min_output_v %.4f min_phase_current_a %.3f", min_output, min_current));
    if (!ok || !reached) reason = "rails did not reach ON";
    else if (min_current < 0.0) reason = fmt("negative phase current %.3f A during pre-bias start", min_current);
    else if (min_output < 0.49) reason = fmt("pre-bias discharged to %.4f V", min_output);
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("prebias_start", reason.empty(), reason);
}

// The hand-over from diode emulation to forced continuous conduction at the
// end of soft-start, with the default protection window
LVR_TEST(softstart_handover) {
    env.h.watchdog = env.h.cycle + 2000000;
    const double loads[] = {0.0, 0.2, 0.6};
    const double volts = 0.75;
    std::string reason;
    for (double load : loads) {
        env.reset_all();
        bool reached = false;
        std::vector<double> at_setpoint = start_to_setpoint(env, volts, load, reached);
        if (!reached && reason.empty()) reason = fmt("reference did not reach the setpoint at load %.2f", load);
        env.h.run(60000);
        for (int r = 0; r < kRails; ++r) {
            double high = env.h.plant.rails[r].max_output - volts;
            double low = volts - env.h.plant.rails[r].min_output;
            double limit = at_setpoint[r] + kBumpMargin;
            bool on = env.h.rail_now[r].seq_state == kOn;
            env.print_figure("softstart_handover", fmt("load %.2f rail %.0f at_setpoint_mv %.2f overshoot_mv %.2f",
                                                       load, r, at_setpoint[r] * 1e3, high * 1e3) +
                                                       fmt(" undershoot_mv %.2f limit_mv %.2f on %.0f", low * 1e3,
                                                           limit * 1e3, on));
            if (!on && reason.empty()) reason = fmt("rail %.0f at load %.2f faulted at the hand-over", r, load);
            if (reached && std::max(high, low) > limit && reason.empty())
                reason = fmt("rail %.0f at load %.2f departs %.2f mV from the setpoint, limit %.2f mV", r, load,
                             std::max(high, low) * 1e3, limit * 1e3);
        }
    }
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("softstart_handover", reason.empty(), reason);
}

// Phases that become active at a start take their interleave offsets at once
LVR_TEST(interleave_at_start) {
    env.h.watchdog = env.h.cycle + 400000;
    env.reset_all();
    std::string reason;
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
        env.set_phase_map(map);
    }
    env.load_coefficients(0);
    env.configure_rail(0, 0.75, 0x40);
    env.enable_rail(0, true);
    int n = env.board[0].phases;
    bool active = env.h.run_until([&] {
        for (int p = 0; p < n; ++p)
            if (!env.h.phase_now[p].active) return false;
        return true;
    }, 20000);
    env.h.run(2);
    // target offset of the j-th active phase: (j * P * round(2^16 / n)) >> 16
    uint64_t recip = static_cast<uint64_t>(std::lround(65536.0 / n));
    uint32_t period = env.h.rail_now[0].period;
    std::string seen;
    for (int p = 0; p < n; ++p) {
        uint32_t target = static_cast<uint32_t>((static_cast<uint64_t>(p) * period * recip) >> 16);
        seen += " " + std::to_string(env.h.phase_now[p].offset);
        if (env.h.phase_now[p].offset != target && reason.empty())
            reason = "phase " + std::to_string(p) + " offset " + std::to_string(env.h.phase_now[p].offset) +
                     " at activation, target " + std::to_string(target);
    }
    if (!active) reason = "phases never became active";
    // the first pulses must not all rise together
    env.h.run_until([&] {
        for (int p = 0; p < n; ++p)
            if (env.h.pulses[p].empty()) return false;
        return true;
    }, 100000);
    int64_t first = env.h.pulses[0].empty() ? 0 : env.h.pulses[0].front().rise_fs;
    int together = 0;
    for (int p = 0; p < n; ++p)
        if (!env.h.pulses[p].empty() && env.h.pulses[p].front().rise_fs == first) ++together;
    env.print_figure("interleave_at_start", "offsets" + seen + " first_pulses_together " + std::to_string(together));
    if (together > 1 && reason.empty()) reason = std::to_string(together) + " phases rose together on the first pulse";
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("interleave_at_start", reason.empty(), reason);
}

// PWM_PERIOD committed while the rails regulate: 2 MHz, 600 cycles, then
// back to the reset period
LVR_TEST(period_change_running) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    std::string reason;
    const double volts = 0.75;
    bool ok = env.start_rails(volts, 0.3);
    if (!ok) reason = "rails did not reach ON";
    if (ok) env.h.run(40000);
    const uint32_t periods[] = {200, 600, LVR_RST_PWM_PERIOD};
    for (uint32_t period : periods) {
        if (!ok) break;
        for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_PWM_PERIOD, period);
        for (int r = 0; r < kRails; ++r) env.commit(r);
        bool taken = env.h.run_until([&] {
            for (int r = 0; r < kRails; ++r)
                if (env.h.rail_now[r].period != period) return false;
            return true;
        }, 4000);
        if (!taken && reason.empty()) reason = fmt("PWM_PERIOD %.0f not taken", period);
        env.h.run(40000);
        for (int r = 0; r < kRails; ++r) {
            TestEnv::Window w = env.measure(r, 16400);
            // spacing of the latest period starts of the rail's first phase
            int first = -1;
            for (int p = 0; p < kPhases && first < 0; ++p)
                if (env.h.phase_rail[p] == r) first = p;
            const auto& starts = env.h.phase_starts[first];
            double spacing = starts.size() >= 2 ? static_cast<double>(starts.back() - starts[starts.size() - 2]) : 0.0;
            double error_mv = (w.mean - volts) * 1e3;
            env.print_figure("period_change_running", fmt("period %.0f rail %.0f start_spacing %.0f mean_error_mv %.3f",
                                                          period, r, spacing, error_mv) +
                                                          fmt(" code_min %.0f code_max %.0f", w.code_min, w.code_max));
            if (spacing != period && reason.empty())
                reason = fmt("rail %.0f period starts %.0f cycles apart, PWM_PERIOD %.0f", r, spacing, period);
            if (std::fabs(error_mv) > 0.5 && reason.empty())
                reason = fmt("rail %.0f mean error %.3f mV at period %.0f", r, error_mv, period);
            if (env.h.rail_now[r].seq_state != kOn && reason.empty())
                reason = fmt("rail %.0f left ON at period %.0f", r, period);
        }
    }
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("period_change_running", reason.empty(), reason);
}

namespace {

// Moves a rail's error ADC arrival later by 1 to 15 cycles. The change is
// made in the cycle before the conversion would start, so the next sample
// comes 16 + delta cycles after the previous one and never early.
void move_arrival(TestEnv& env, int rail, int arrival) {
    ErrorAdcRail& adc = env.h.eadc.rails[rail];
    const int frame = ErrorAdc::kFrame;
    const int start = ((adc.arrival - adc.latency) % frame + frame) % frame;
    while (static_cast<int>(env.h.cycle % frame) != (start + frame - 1) % frame) env.h.step();
    adc.arrival = arrival % frame;
}

// Swap to a bank with a changed proportional gain and commit a trim, with
// the access phases placed one cycle before, at or after a boundary
bool swap_and_commit(TestEnv& env, int rail, int step) {
    int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
    const Coefficients& k = env.coef[rail];
    int32_t kp = step % 2 ? k.kp : k.kp * 9 / 10;
    bool ok = true;
    ok &= env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KP), static_cast<uint32_t>(kp) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, active ^ 1, LVR_B_POLE), k.pole);
    ok &= env.rail_write(rail, LVR_R_REF_TRIM, LVR_FIELD_SET(LVR_REF_TRIM_TRIM, step % 4) | LVR_RST_REF_TRIM);
    if (env.h.boundary_log[rail].empty()) return false;
    uint64_t next = env.h.boundary_log[rail].back() + 16;
    while (next < env.h.cycle + 4) next += 16;
    uint64_t access = next + static_cast<uint64_t>(step % 3) - 1;
    while (env.h.cycle + 1 < access) env.h.step();
    const uint32_t bank_ctrl = LVR_RAIL_REG(rail, LVR_R_BANK_CTRL);
    const uint32_t commit = LVR_RAIL_REG(rail, LVR_R_COMMIT);
    env.h.apb_setup(true, bank_ctrl, LVR_BANK_CTRL_SWAP_MASK, 0xF);
    env.h.step();
    ApbResult w1 = env.h.apb_access();
    env.sb.apb_done(env.h.cycle, true, bank_ctrl, LVR_BANK_CTRL_SWAP_MASK, 0xF, w1);
    env.h.apb_setup(true, commit, LVR_COMMIT_GO_MASK, 0xF);
    env.h.step();
    ApbResult w2 = env.h.apb_access();
    env.sb.apb_done(env.h.cycle, true, commit, LVR_COMMIT_GO_MASK, 0xF, w2);
    return ok && w1.ok && !w1.slverr && w2.ok && !w2.slverr;
}

}  // namespace

// Every arrival of rail 0's error samples in the 16-cycle frame and, on the
// large build, every offset of rail 1's arrival from rail 0's, each with a
// swap and a commit; every sample meets the 24-cycle budget from eadc_valid
// to its on-time record
LVR_TEST(relative_arrivals) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    const uint64_t budget = 24;
    expect(env.start_rails(0.75, 0.2), "rails did not reach ON");
    env.h.run(20000);
    std::vector<int> swaps(kRails, 0);
    std::string seen;
    for (int step = 0; step < ErrorAdc::kFrame && reason.empty(); ++step) {
        // Rail 0 moves one cycle later per step. Rail 1 sits 1 to 15 cycles
        // after it; an offset of 0 cannot occur because the port carries one
        // sample per cycle, so the last step repeats an offset of 1.
        const int a0 = (env.h.eadc.rails[0].arrival + 1) % ErrorAdc::kFrame;
        move_arrival(env, 0, a0);
        if (kRails > 1) {
            const int offset = 1 + step % (ErrorAdc::kFrame - 1);
            move_arrival(env, 1, a0 + offset);
            seen += " " + std::to_string(offset);
        }
        env.h.run(400);
        std::vector<size_t> before(kRails);
        for (int r = 0; r < kRails; ++r) before[r] = env.h.swap_taken_log[r].size();
        for (int r = 0; r < kRails; ++r) expect(swap_and_commit(env, r, step), "swap or commit refused");
        env.h.run(2000);
        for (int r = 0; r < kRails; ++r) {
            if (env.h.swap_taken_log[r].size() > before[r]) ++swaps[r];
            expect(env.h.rail_now[r].seq_state == kOn, fmt("rail %.0f left ON at step %.0f", r, step));
        }
    }

    // every on-time record against the sample it came from, in order
    uint64_t worst = 0, records = 0;
    for (int r = 0; r < kRails; ++r) {
        size_t k = 0;
        // A record earlier than 16 cycles after the first logged sample
        // belongs to a sample from before the log was cleared.
        for (const FfRecordSeen& f : env.h.ff_log) {
            if (f.rail != r || env.h.eadc_sent[r].empty() || f.cycle < env.h.eadc_sent[r][0] + 16) continue;
            if (k >= env.h.eadc_sent[r].size()) {
                expect(false, fmt("rail %.0f on-time record without a sample", r));
                break;
            }
            uint64_t latency = f.cycle - env.h.eadc_sent[r][k++];
            worst = std::max(worst, latency);
            ++records;
            expect(latency <= budget, fmt("rail %.0f sample %.0f took %.0f cycles to its on-time record", r,
                                          static_cast<double>(k), static_cast<double>(latency)));
        }
        expect(env.h.eadc_sent[r].size() - k <= 2, fmt("rail %.0f samples without an on-time record", r));
    }
    for (int r = 0; r < kRails; ++r)
        env.print_figure("relative_arrivals", fmt("rail %.0f swaps %.0f of 16 worst_latency %.0f records %.0f", r, swaps[r],
                                                  static_cast<double>(worst), static_cast<double>(records)) +
                                                  (seen.empty() ? "" : " offsets" + seen));
    for (int r = 0; r < kRails; ++r) expect(swaps[r] == ErrorAdc::kFrame, fmt("rail %.0f took %.0f of 16 swaps", r, swaps[r]));
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report("relative_arrivals", reason.empty(), reason);
}

namespace {

// A start into a pre-biased output with the command filter at length
// 2^log2: the first on-time commands after the start must be the filter
// filled with the preset command, computed here from the specification's
// formulas, and later a change of the length starts from a full history.
void command_filter(TestEnv& env, const std::string& name, int log2) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all(0.5);
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    const int length = 1 << log2;
    const uint32_t ff_ctrl = LVR_FF_CTRL_EN_MASK | LVR_FIELD_SET(LVR_FF_CTRL_FILT, static_cast<uint32_t>(log2));
    env.set_load(0, 0.0);
    bool ok = env.rail_write(0, LVR_R_FF_CTRL, ff_ctrl);
    ok &= env.load_coefficients(0);
    ok &= env.configure_rail(0, 0.75, LVR_RST_REF_SS_SLEW);
    expect(ok, "configuration refused");
    expect(env.rail_read(0, LVR_R_FF_CTRL) == ff_ctrl, "FF_CTRL does not read back");
    size_t comp_from = env.h.comp_log.size(), ff_from = env.h.ff_log.size();
    env.enable_rail(0, true);

    // DAC code at every boundary, for the preset of the start record
    std::vector<std::pair<uint64_t, uint32_t>> boundary_dac;
    size_t run_seen = 0;
    const size_t wanted = static_cast<size_t>(2 * length + 4);
    env.h.run_until([&] {
        if (env.h.rail_now[0].boundary) boundary_dac.push_back({env.h.cycle - 1, env.h.rail_now[0].dac});
        run_seen = 0;
        for (size_t k = ff_from; k < env.h.ff_log.size(); ++k) run_seen += env.h.ff_log[k].rail == 0 && env.h.ff_log[k].run;
        return run_seen >= wanted;
    }, 400000);
    expect(run_seen >= wanted, "too few run records after the start");

    // the filter of the specification, fed with the compensator records seen
    const uint32_t scale = lvr::ff_scale(LVR_RST_PWM_PERIOD, lvr::ff_recip(env.h.vadc.last_code[0]));
    std::vector<uint32_t> history;
    uint32_t preset = 0;
    size_t compared = 0, first_ff = ff_from;
    bool first = true;
    for (size_t k = comp_from; k < env.h.comp_log.size() && compared < wanted; ++k) {
        const CompRecordSeen& c = env.h.comp_log[k];
        if (c.rail != 0 || !c.run) continue;
        if (first) {
            // the boundary of the start record is 11 cycles before it
            uint32_t dac = 0;
            for (const auto& b : boundary_dac)
                if (b.first == c.cycle - 11) dac = b.second;
            preset = lvr::comp_preset_command(dac);
            history.assign(static_cast<size_t>(length - 1), preset);
            first = false;
        }
        uint64_t sum = c.u + static_cast<uint64_t>(length >> 1);
        for (uint32_t h : history) sum += h;
        uint32_t filtered = static_cast<uint32_t>(sum >> log2);
        if (!history.empty()) {
            history.insert(history.begin(), c.u);
            history.pop_back();
        }
        // its on-time record comes 3 cycles later
        const FfRecordSeen* f = nullptr;
        for (size_t j = first_ff; j < env.h.ff_log.size() && !f; ++j)
            if (env.h.ff_log[j].rail == 0 && env.h.ff_log[j].cycle == c.cycle + 3) {
                f = &env.h.ff_log[j];
                first_ff = j;
            }
        uint32_t expected = lvr::ff_ton(filtered, scale);
        expect(f != nullptr, "on-time record missing");
        if (f) {
            expect(f->ton == expected, fmt("run record %.0f: on-time %.0f, filter of the specification gives %.0f",
                                           static_cast<double>(compared), f->ton, expected));
            if (compared == 0)
                env.print_figure(name, fmt("length %.0f preset_u %.0f first_u %.0f first_ton %.0f", length, preset, c.u, f->ton) +
                                           fmt(" zero_filled_ton %.0f", lvr::ff_ton(c.u >> log2, scale)));
        }
        ++compared;
    }
    expect(preset > 0, "preset command is zero, so the start cannot show a fill");
    expect(compared == wanted, "fewer records compared than wanted");

    // reach ON, then change the length while the rail regulates
    expect(env.wait_state(0, kOn, 600000), "rail did not reach ON");
    env.h.run(20000);
    const uint32_t other = static_cast<uint32_t>((log2 + 2) % 5);
    env.rail_write(0, LVR_R_FF_CTRL, LVR_FF_CTRL_EN_MASK | LVR_FIELD_SET(LVR_FF_CTRL_FILT, other));
    expect(env.commit(0), "length change not committed");
    env.h.run(40000);
    TestEnv::Window w = env.measure(0, 8000);
    env.print_figure(name, fmt("new_length %.0f mean_error_mv %.3f records_compared %.0f", 1 << other, (w.mean - 0.75) * 1e3,
                               static_cast<double>(compared)));
    expect(env.h.rail_now[0].seq_state == kOn, "rail left ON after the length change");
    expect(env.sb.counts.ff > 0, "scoreboard compared no on-time record");
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report(name, reason.empty(), reason);
}

struct CommandFilterRegistrar {
    CommandFilterRegistrar() {
        for (int log2 = 0; log2 <= 4; ++log2) {
            std::string n = "command_filter_len" + std::to_string(1 << log2);
            test_registry()[n] = [n, log2](TestEnv& env) { command_filter(env, n, log2); };
        }
    }
} command_filter_registrar;

}  // namespace
