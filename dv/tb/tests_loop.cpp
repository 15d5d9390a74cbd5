// Regulation, sequencing and reference tests on the closed loop
#include <cmath>
#include <cstdio>
#include <string>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOn = 2;
constexpr int kOff = 0;
constexpr int kSoftStart = 1;
constexpr int kSoftStop = 3;

// OV and UV at 255 codes: the diode-emulation hand-over at the end of
// soft-start moves the output by up to about 100 mV, which the default
// 50 mV window does not tolerate.
constexpr uint32_t kWideWindow = 0xFF14FF;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0) {
    char text[256];
    std::snprintf(text, sizeof text, format, a, b, c, d);
    return text;
}

// Target 1 at one setpoint and steady load on every rail
void target1(TestEnv& env, const std::string& name, double volts, double fraction) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    env.prot_vout = kWideWindow;
    bool ok = env.start_rails(volts, fraction, 0x40);
    std::string reason;
    if (!ok) reason = "rails did not reach ON";
    if (ok) env.h.run(80000);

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

}  // namespace

// Soft-start to the setpoint, then soft-stop to OFF
LVR_TEST(soft_start_stop) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    env.prot_vout = kWideWindow;
    std::string reason;
    const double volts = 0.75;
    bool ok = env.start_rails(volts, 0.2);
    if (!ok) reason = "rails did not reach ON";
    uint32_t target = env.setpoint_code(volts);
    for (int r = 0; ok && r < kRails; ++r) {
        if (env.h.dac(r) != target) reason = fmt("rail %.0f DAC %.0f after soft-start", r, env.h.dac(r));
        double overshoot = (env.h.plant.rails[r].max_output - volts) * 1e3;
        env.print_figure("soft_start_stop", fmt("rail %.0f start_overshoot_mv %.2f", r, overshoot));
        if (overshoot > 100.0 && reason.empty()) reason = fmt("overshoot %.2f mV", overshoot);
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
    env.prot_vout = kWideWindow;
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
    env.prot_vout = kWideWindow;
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

// Start into a 0.5 V pre-biased output with a 0.75 V setpoint
LVR_TEST(prebias_start) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all(0.5);
    env.prot_vout = kWideWindow;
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
// end of soft-start, with the default 50 mV protection window
LVR_TEST(softstart_handover) {
    env.h.watchdog = env.h.cycle + 2000000;
    const double loads[] = {0.0, 0.2, 0.6};
    std::string reason;
    for (double load : loads) {
        env.reset_all();
        if (kRails > 1) {
            uint32_t map = 0;
            for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
            env.set_phase_map(map);
        }
        for (int r = 0; r < kRails; ++r) {
            env.load_coefficients(r);
            env.configure_rail(r, 0.75, 0x40);
            env.set_load(r, load);
            env.enable_rail(r, true);
        }
        // the figures start where the reference reaches the setpoint
        env.h.run_until([&] { return env.h.dac(0) == env.setpoint_code(0.75); }, 600000);
        env.h.plant.clear_extremes();
        env.h.run(60000);
        for (int r = 0; r < kRails; ++r) {
            double high = (env.h.plant.rails[r].max_output - 0.75) * 1e3;
            double low = (0.75 - env.h.plant.rails[r].min_output) * 1e3;
            bool on = env.h.rail_now[r].seq_state == kOn;
            env.print_figure("softstart_handover", fmt("load %.2f rail %.0f overshoot_mv %.1f undershoot_mv %.1f",
                                                       load, r, high, low) +
                                                       fmt(" on %.0f", on));
            if (!on && reason.empty()) reason = fmt("rail %.0f at load %.2f faulted at the hand-over", r, load);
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
    env.prot_vout = kWideWindow;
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
