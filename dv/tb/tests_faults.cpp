// Corner cases and design-review cases on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOff = LVR_SEQ_OFF;
constexpr int kSoftStart = LVR_SEQ_SOFTSTART;
constexpr int kOn = LVR_SEQ_ON;
constexpr int kShutdown = LVR_SEQ_SHUTDOWN;
constexpr int kWait = LVR_SEQ_WAIT;

std::string hex(uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%X", v);
    return text;
}

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0) {
    char text[256];
    std::snprintf(text, sizeof text, format, a, b, c, d);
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
    env.report(test, c.reason.empty(), c.reason);
}

// Shadow write and commit on every rail
void commit_all(TestEnv& env, uint32_t offset, uint32_t value) {
    for (int r = 0; r < kRails; ++r) env.rail_write(r, offset, value);
    for (int r = 0; r < kRails; ++r) env.commit(r);
}

uint32_t responses(int cls_a, uint32_t resp_a, int cls_b = -1, uint32_t resp_b = 0) {
    uint32_t out = (resp_a << LVR_PROT_RESP_SHIFT(cls_a)) & LVR_PROT_RESP_MASK(cls_a);
    if (cls_b >= 0) out |= (resp_b << LVR_PROT_RESP_SHIFT(cls_b)) & LVR_PROT_RESP_MASK(cls_b);
    return out;
}

bool all_rails(TestEnv& env, int state) {
    for (int r = 0; r < kRails; ++r)
        if (env.h.rail_now[r].seq_state != state) return false;
    return true;
}

}  // namespace

// A bank swap and a commit land while the loop recovers from a load step
LVR_TEST(commit_mid_transient) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.2), "rails did not reach ON");
    env.h.run(40000);
    // second bank: same loop with the proportional gain 10% lower
    for (int r = 0; r < kRails; ++r) {
        int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(r, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
        const Coefficients& k = env.coef[r];
        env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KP), static_cast<uint32_t>(k.kp * 9 / 10) & LVR_COEF_MASK);
        env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
        env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
        env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_POLE), k.pole);
    }
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.3, 20.0);
    env.h.run(300);
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
        env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(0.76));
        env.rail_write(r, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
    }
    size_t swaps_before = env.h.swap_taken_log[0].size();
    env.h.run(150000);
    c.expect(env.h.swap_taken_log[0].size() > swaps_before, "swap not taken");
    for (int r = 0; r < kRails; ++r) {
        TestEnv::Window w = env.measure(r, 8000);
        env.print_figure("commit_mid_transient", fmt("rail %.0f mean_error_mv %.3f min_v %.4f max_v %.4f", r,
                                                     (w.mean - 0.76) * 1e3, env.h.plant.rails[r].min_output,
                                                     env.h.plant.rails[r].max_output));
        c.expect(std::fabs(w.mean - 0.76) < 0.5e-3, fmt("rail %.0f settled %.3f mV off", r, (w.mean - 0.76) * 1e3));
        c.expect(env.h.rail_now[r].seq_state == kOn, "rail left ON");
    }
    finish(env, "commit_mid_transient", c);
}

// Vin sags below its undervoltage threshold during soft-start; the rail
// retries once Vin is back
LVR_TEST(vin_uv_during_softstart) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_VIN_UV, LVR_RESP_RETRY));
        env.rail_write(r, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 4) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
        env.load_coefficients(r);
        env.configure_rail(r, 0.75, 0x40);
        env.set_load(r, 0.03);
    }
    if (kRails > 1) env.set_phase_map(0xF000);
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, true);
    c.expect(env.h.run_until([&] { return env.h.dac(0) > env.setpoint_code(0.3); }, 400000),
             "soft-start did not reach 0.3 V");
    env.h.plant.vin = 7.0;
    bool tripped = env.h.run_until([&] { return all_rails(env, kWait); }, 20000);
    c.expect(tripped, "input undervoltage did not shut the rails down");
    env.h.run(5000);
    c.expect(all_rails(env, kWait), "rails restarted while Vin was low");
    env.h.plant.vin = 12.0;
    bool restarted = env.h.run_until([&] { return all_rails(env, kOn); }, 600000);
    c.expect(restarted, "rails did not restart after Vin returned");
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        uint32_t cap = env.rail_read(r, LVR_R_CAP_VALUE(LVR_FC_VIN_UV));
        uint32_t retries = env.rail_read(r, LVR_R_RETRY_COUNT);
        env.print_figure("vin_uv_during_softstart", fmt("rail %.0f vin_capture %.0f retries %.0f", r,
                                                        LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE), retries) +
                                                        " status " + hex(status));
        c.expect(status & LVR_STATUS_FAULT(LVR_FC_VIN_UV), "VIN_UV status not set");
        c.expect(!(status & LVR_STATUS_FAULT(LVR_FC_UV)), "false output undervoltage");
        c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALID) == 1 && LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE) < 1600,
                 "VIN_UV capture missing or above the threshold");
        c.expect(retries >= 1, "RETRY_COUNT did not count the restart");
    }
    finish(env, "vin_uv_during_softstart", c);
}

// Vin falls until the duty ceiling clamps the integrator, then returns. The
// overshoot after the release may not exceed the overshoot of the same rail
// for an unclamped reference step of the same size, measured afterwards.
LVR_TEST(integrator_clamp_max_duty) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    const double volts = 1.2;
    for (int r = 0; r < kRails; ++r)
        env.rail_write(r, LVR_R_PROT_VIN, LVR_FIELD_SET(LVR_PROT_VIN_UV, 100) | LVR_FIELD_SET(LVR_PROT_VIN_REL, 150));
    c.expect(env.start_rails(volts, 0.2), "rails did not reach ON");
    env.h.run(40000);
    // Vin comes down until u clamps at the duty ceiling (90% of Vin at the
    // reset PWM_MAX_DUTY), 10 mV at a time below 1.5 V so the output sags
    // only as far as the clamp makes it. Feed-forward saturates below 1.28 V.
    while (env.h.plant.vin > 1.5) {
        env.h.plant.vin = std::max(1.5, env.h.plant.vin - 0.1);
        env.h.run(200);
    }
    while (!env.h.rail_now[0].clamp_hi && env.h.plant.vin > 1.3) {
        env.h.plant.vin -= 0.01;
        env.h.run(4000);
    }
    env.h.run(20000);
    bool clamped = env.h.rail_now[0].clamp_hi;
    uint32_t status = env.rail_read(0, LVR_R_RAIL_STATUS);
    c.expect(env.h.rail_now[0].seq_state == kOn, "rail left ON during the clamp, STATUS " + hex(env.rail_read(0, LVR_R_STATUS)));
    c.expect(clamped && LVR_FIELD_GET(status, LVR_RAIL_STATUS_CLAMP_HI), "u not clamped high at maximum duty");
    double low = env.h.plant.rails[0].output;
    const double vin_clamp = env.h.plant.vin;
    // Vin comes back in one-code steps at 5 mV/us to 1.5 V, where the clamp
    // has long released. Feed-forward lags Vin by up to a switching period,
    // so a faster return near the duty limit adds a line transient of its
    // own (about 20 mV at 50 mV/us) to what the integrator does.
    env.h.plant.clear_extremes();
    while (env.h.plant.vin < 1.5) {
        env.h.plant.vin += VinAdc::kLsb;
        env.h.run(400);
    }
    env.h.run(120000);
    double overshoot = (env.h.plant.rails[0].max_output - volts) * 1e3;
    while (env.h.plant.vin < 12.0) {
        env.h.plant.vin = std::min(12.0, env.h.plant.vin + 0.1);
        env.h.run(800);
    }
    env.h.run(120000);
    TestEnv::Window w = env.measure(0, 8000);
    c.expect(std::fabs(w.mean - volts) < 0.5e-3, "output did not settle after the release");

    // Reference step of the same size, from below, with the slew at its
    // largest so the step lands in one sample
    const uint32_t top = env.setpoint_code(volts);
    const uint32_t depth = low < volts ? env.setpoint_code(volts - low) : 0;
    const uint32_t bottom = top - depth;
    commit_all(env, LVR_R_REF_SLEW, LVR_REF_SLEW_STEP_MASK);
    commit_all(env, LVR_R_REF_SETPOINT, bottom);
    env.h.run_until([&] { return env.h.dac(0) == bottom; }, 20000);
    env.h.run(120000);
    env.h.plant.clear_extremes();
    commit_all(env, LVR_R_REF_SETPOINT, top);
    env.h.run(120000);
    double step_overshoot = (env.h.plant.rails[0].max_output - volts) * 1e3;
    env.print_figure("integrator_clamp_max_duty",
                     fmt("vin_v %.2f clamped_output_v %.4f overshoot_mv %.2f step_mv %.2f", vin_clamp, low, overshoot,
                         depth * 0.25) +
                         fmt(" step_overshoot_mv %.2f", step_overshoot) +
                         fmt(" mean_error_mv %.3f", (w.mean - volts) * 1e3));
    c.expect(overshoot <= step_overshoot,
             fmt("overshoot %.2f mV after the clamp released, %.2f mV for a reference step of %.2f mV", overshoot,
                 step_overshoot, depth * 0.25));
    for (int r = 0; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "rail left ON");
    finish(env, "integrator_clamp_max_duty", c);
}

// Software enables phases while the setpoint ramps up
LVR_TEST(ramp_during_phase_add) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    // rail 0 runs without its last two phases
    uint32_t all = LVR_PHASE_BITS;
    int first = 0, count = env.board[0].phases;
    uint32_t held = (1u << (first + count - 1)) | (1u << (first + count - 2));
    env.write(LVR_A_PHASE_EN, all & ~held);
    c.expect(env.start_rails(0.75, 0.1), "rails did not reach ON");
    env.h.run(20000);
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_REF_SLEW, 0x40);
        env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(0.85));
        env.commit(r);
    }
    env.h.run(2000);
    for (int p = 0; p < kPhases; ++p) env.h.plant.phases[p].min_current = env.h.plant.phases[p].current;
    env.write(LVR_A_PHASE_EN, all);
    bool ramped = env.h.run_until([&] { return env.h.phase_now[first + count - 1].ramping; }, 2000);
    c.expect(ramped, "added phase did not ramp in");
    // ramp-in runs in diode emulation, so the new phases never go negative
    double min_new = 0.0;
    env.h.run_until([&] {
        for (int p = first + count - 2; p < first + count; ++p)
            if (env.h.phase_now[p].ramping) min_new = std::min(min_new, env.h.plant.phases[p].current);
        return !env.h.phase_now[first + count - 1].ramping && !env.h.phase_now[first + count - 2].ramping;
    }, 400000);
    env.h.run_until([&] { return env.h.dac(0) == env.setpoint_code(0.85); }, 200000);
    env.h.run(60000);
    TestEnv::Window w = env.measure(0, 8000);
    env.print_figure("ramp_during_phase_add", fmt("new_phase_min_current_a %.3f mean_error_mv %.3f active %.0f",
                                                  min_new, (w.mean - 0.85) * 1e3, env.h.rail_now[0].count));
    c.expect(env.h.dac(0) == env.setpoint_code(0.85), "ramp did not land on the setpoint");
    c.expect(min_new >= 0.0, fmt("added phase current went to %.3f A", min_new));
    c.expect(static_cast<int>(env.h.rail_now[0].count) == count, "phase count wrong after the add");
    c.expect(std::fabs(w.mean - 0.85) < 0.5e-3, "output off the setpoint after the add");
    finish(env, "ramp_during_phase_add", c);
}

// Commit and swap at each of the 16 arrival phases of the error samples
LVR_TEST(commit_swap_arrival_phases) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.2), "rails did not reach ON");
    env.h.run(20000);
    int swaps = 0, commits = 0;
    for (int step = 0; step < 16 && c.reason.empty(); ++step) {
        size_t before = env.h.swap_taken_log[0].size();
        // move rail 0 one cycle later and rail 1 two, so the relative phase sweeps too
        env.h.eadc.rails[0].arrival = (env.h.eadc.rails[0].arrival + 1) % 16;
        if (kRails > 1) env.h.eadc.rails[1].arrival = (env.h.eadc.rails[1].arrival + 2) % 16;
        if (kRails > 1 && env.h.eadc.rails[1].arrival == env.h.eadc.rails[0].arrival)
            env.h.eadc.rails[1].arrival = (env.h.eadc.rails[1].arrival + 1) % 16;
        env.h.run(400);
        for (int r = 0; r < kRails; ++r) {
            int active = static_cast<int>(LVR_FIELD_GET(env.rail_read(r, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
            const Coefficients& k = env.coef[r];
            int32_t kp = step % 2 ? k.kp : k.kp * 9 / 10;
            env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KP), static_cast<uint32_t>(kp) & LVR_COEF_MASK);
            env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
            env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
            env.write(LVR_BANK_REG(r, active ^ 1, LVR_B_POLE), k.pole);
            env.rail_write(r, LVR_R_REF_TRIM, LVR_FIELD_SET(LVR_REF_TRIM_TRIM, step % 4) | LVR_RST_REF_TRIM);
            // put the access phases of BANK_CTRL and COMMIT around a boundary
            if (env.h.boundary_log[r].empty()) continue;
            uint64_t next = env.h.boundary_log[r].back() + 16;
            while (next < env.h.cycle + 4) next += 16;
            int offset = step % 3 - 1;
            uint64_t access = next + static_cast<uint64_t>(offset + 1) - 1;
            while (env.h.cycle + 1 < access) env.h.step();
            env.h.apb_setup(true, LVR_RAIL_REG(r, LVR_R_BANK_CTRL), LVR_BANK_CTRL_SWAP_MASK, 0xF);
            env.h.step();
            ApbResult w1 = env.h.apb_access();
            env.sb.apb_done(env.h.cycle, true, LVR_RAIL_REG(r, LVR_R_BANK_CTRL), LVR_BANK_CTRL_SWAP_MASK, 0xF, w1);
            env.h.apb_setup(true, LVR_RAIL_REG(r, LVR_R_COMMIT), LVR_COMMIT_GO_MASK, 0xF);
            env.h.step();
            ApbResult w2 = env.h.apb_access();
            env.sb.apb_done(env.h.cycle, true, LVR_RAIL_REG(r, LVR_R_COMMIT), LVR_COMMIT_GO_MASK, 0xF, w2);
            c.expect(w1.ok && !w1.slverr && w2.ok && !w2.slverr, "swap or commit refused");
        }
        env.h.run(2000);
        if (env.h.swap_taken_log[0].size() > before) ++swaps;
        for (const auto& rec : env.h.comp_log)
            if (rec.commit && rec.cycle + 2000 > env.h.cycle) ++commits;
    }
    for (int r = 0; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "rail left ON");
    env.print_figure("commit_swap_arrival_phases", fmt("swaps %.0f commit_records %.0f comp_records_checked %.0f",
                                                       swaps, commits, static_cast<double>(env.sb.counts.comp)));
    c.expect(swaps == 16, fmt("only %.0f of 16 swaps taken on rail 0", swaps));
    finish(env, "commit_swap_arrival_phases", c);
}

// Reference trimmed by 0.375 mV, which is 0.37 mV modulo the 0.5 mV LSB
LVR_TEST(trim_sub_lsb) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_REF_TRIM, LVR_FIELD_SET(LVR_REF_TRIM_TRIM, 24) | LVR_RST_REF_TRIM);
    c.expect(env.start_rails(0.75, 0.5), "rails did not reach ON");
    env.h.run(80000);
    const double target = 0.75 + 24 * 0.25e-3 / 16;
    for (int r = 0; r < kRails; ++r) {
        TestEnv::Window w = env.measure(r, 16400);
        env.print_figure("trim_sub_lsb", fmt("rail %.0f dac %.0f mean_error_mv %.3f line_lsb %.3f", r, w.dac_min,
                                             (w.mean - target) * 1e3, w.spectrum_peak) +
                                             fmt(" code_min %.0f code_max %.0f", w.code_min, w.code_max));
        c.expect(std::fabs(w.mean - target) < 0.5e-3, fmt("mean %.3f mV from the trimmed setpoint", (w.mean - target) * 1e3));
        c.expect(w.code_min >= -1 && w.code_max <= 1, "error code left -1..+1");
        c.expect(w.dac_min == w.dac_max, "DAC code toggles");
        c.expect(w.spectrum_peak <= 0.25, "limit cycle in the code");
    }
    finish(env, "trim_sub_lsb", c);
}

// Down-slew at light load with light-load diode emulation enabled
LVR_TEST(downslew_light_load_de) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r)
        env.rail_write(r, LVR_R_PWM_CTRL, LVR_RST_PWM_CTRL | LVR_FIELD_SET(LVR_PWM_CTRL_DE, 1));
    env.start_load = 0.02;
    c.expect(env.start_rails(1.0, 0.02), "rails did not reach ON");
    env.h.run(40000);
    // 10 mV/us is 0x19A in 1/256 DAC LSB per sample
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_REF_SLEW, 0x19A);
        env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(0.8));
        env.commit(r);
    }
    bool saw_down = env.h.run_until([&] { return env.h.rail_now[0].down; }, 2000);
    env.h.run_until([&] { return env.h.dac(0) == env.setpoint_code(0.8); }, 100000);
    env.h.run(80000);
    for (int r = 0; r < kRails; ++r) {
        TestEnv::Window w = env.measure(r, 8000);
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        env.print_figure("downslew_light_load_de", fmt("rail %.0f mean_error_mv %.3f", r, (w.mean - 0.8) * 1e3) +
                                                       " status " + hex(status));
        c.expect(!(status & LVR_STATUS_FAULT(LVR_FC_OV)), "overvoltage tripped on the down-slew");
        c.expect(env.h.rail_now[r].seq_state == kOn, "rail left ON");
        c.expect(std::fabs(w.mean - 0.8) < 2e-3, fmt("output %.3f mV from 0.8 V", (w.mean - 0.8) * 1e3));
    }
    c.expect(saw_down, "ref_down not raised during the down-slew");
    finish(env, "downslew_light_load_de", c);
}

// An outside source pushes the output up: overvoltage holds the phases
// low, releases to off, and the hiccup restarts the rail
LVR_TEST(ov_trip_release) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_OV, LVR_RESP_HICCUP));
        env.rail_write(r, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 4) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    }
    // The restart runs into this load in diode emulation; above a few percent
    // the harness loop cannot raise the output fast enough (see test plan).
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);
    env.h.plant.rails[0].injected = 2.0 * env.board[0].full_load;
    bool held = env.h.run_until([&] { return env.h.rail_now[0].hold_low; }, 20000);
    c.expect(held, "overvoltage did not hold the phases low");
    env.h.run(20);
    bool all_low = true;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == 0 && (!env.h.pin_drive(p) || env.h.pin_level(p))) all_low = false;
    c.expect(all_low, "phases of the rail not low during the hold");
    env.h.plant.rails[0].injected = 0.0;
    bool released = env.h.run_until([&] { return !env.h.rail_now[0].hold_low; }, 200000);
    c.expect(released, "hold never released");
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.0);
    bool restarted = env.h.run_until([&] { return env.h.rail_now[0].seq_state == kOn; }, 800000);
    c.expect(restarted, "rail did not restart after the hiccup");
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    uint32_t first = env.rail_read(0, LVR_R_FIRST_FAULT);
    uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_OV));
    env.print_figure("ov_trip_release", "status " + hex(status) + " first_fault " + hex(first) + " cap_value " + hex(cap));
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_OV), "OV status not set");
    c.expect(first & LVR_STATUS_FAULT(LVR_FC_OV), "OV not in FIRST_FAULT");
    c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALID) == 1, "OV capture empty");
    env.write(LVR_RAIL_REG(0, LVR_R_STATUS), LVR_STATUS_FAULT(LVR_FC_OV));
    c.expect(!(env.rail_read(0, LVR_R_STATUS) & LVR_STATUS_FAULT(LVR_FC_OV)), "W1C did not clear OV");
    finish(env, "ov_trip_release", c);
}

// The error ADC stalls during an overvoltage hold: the hold ends after
// PROT_OV_HOLD x 1024 cycles and the rail's phases are turned off
LVR_TEST(ov_hold_stalled_stream) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_OV, LVR_RESP_LATCH));
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);
    const uint64_t limit = static_cast<uint64_t>(LVR_RST_PROT_OV_HOLD) * 1024;
    // pins follow prot_shutdown within the fault budget
    const uint64_t pin_budget = 8;

    env.h.plant.rails[0].injected = 2.0 * env.board[0].full_load;
    bool held = env.h.run_until([&] { return env.h.rail_now[0].hold_low; }, 20000);
    c.expect(held, "overvoltage did not hold the phases low");
    env.h.eadc.rails[0].stall = true;

    // the forced current stops 200 cycles into the hold
    uint64_t hold_cycles = 1;
    bool low_during_hold = true;
    while (held && env.h.rail_now[0].hold_low && hold_cycles < limit + 1000) {
        if (hold_cycles == 200) env.h.plant.rails[0].injected = 0.0;
        env.h.step();
        if (!env.h.rail_now[0].hold_low) break;
        ++hold_cycles;
        if (hold_cycles > 16)
            for (int p = 0; p < kPhases; ++p)
                if (env.h.phase_rail[p] == 0 && (!env.h.pin_drive(p) || env.h.pin_level(p))) low_during_hold = false;
    }
    uint64_t end = env.h.cycle;
    bool shutdown_seen = env.h.rail_now[0].shutdown;
    uint64_t off_after = 0;
    bool off = env.h.run_until([&] {
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == 0 && env.h.pin_drive(p)) return false;
        return true;
    }, 1000);
    off_after = env.h.cycle - end;
    bool latched = env.wait_state(0, LVR_SEQ_LATCHED, 100);
    auto rail0_pulses = [&] {
        uint64_t n = 0;
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == 0) n += env.h.pulse_count(p);
        return n;
    };
    uint64_t rises_before = rail0_pulses();
    env.h.run(20000);
    bool quiet = rail0_pulses() == rises_before;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == 0 && env.h.pin_drive(p)) quiet = false;
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    env.print_figure("ov_hold_stalled_stream", fmt("hold_cycles %.0f limit %.0f pins_off_after %.0f", static_cast<double>(hold_cycles),
                                                   static_cast<double>(limit), static_cast<double>(off_after)) +
                                                   fmt(" output_v %.4f", env.h.plant.rails[0].output) + " status " + hex(status));
    c.expect(low_during_hold, "phases of rail 0 not low during the hold");
    c.expect(hold_cycles == limit, fmt("prot_hold_low high for %.0f cycles, limit %.0f", static_cast<double>(hold_cycles),
                                       static_cast<double>(limit)));
    c.expect(shutdown_seen, "prot_shutdown not high when the hold ended");
    c.expect(off && off_after <= pin_budget, fmt("phases off %.0f cycles after the hold ended", static_cast<double>(off_after)));
    c.expect(latched, "rail not LATCHED after the hold ended (response latch)");
    c.expect(quiet, "rail 0 switched after the hold ended");
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_OV), "OV status not set");
    c.expect(!(status & LVR_STATUS_FAULT(LVR_FC_LOF)), "loss of feedback fired in SHUTDOWN");
    for (int r = 1; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "other rail left ON");
    finish(env, "ov_hold_stalled_stream", c);
}

// Error ADC stall while regulating and again during the restart: no pulse
// on a stale command, and no switching until samples resume
LVR_TEST(eadc_stall) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_LOF, LVR_RESP_HICCUP));
        env.rail_write(r, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 2) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    }
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);

    // stall while regulating
    env.h.eadc.rails[0].stall = true;
    uint64_t stall_at = env.h.cycle;
    env.h.run(40);
    uint64_t last_ff = 0;
    for (const auto& f : env.h.ff_log)
        if (f.rail == 0) last_ff = f.cycle;
    env.h.run(20000);
    // stale limit 4 x 16 cycles after the last on-time record, plus the pin pipeline
    uint64_t limit = last_ff + 64 + 8;
    uint64_t late = env.h.last_rise_cycle(0);
    env.print_figure("eadc_stall", fmt("stall_cycle %.0f last_record %.0f last_rise %.0f", static_cast<double>(stall_at),
                                       static_cast<double>(last_ff), static_cast<double>(late)));
    c.expect(late <= limit, fmt("pulse %.0f cycles after the last on-time record", static_cast<double>(late - last_ff)));
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_LOF), "loss of feedback not raised");

    // the hiccup restarts while the stream is still stalled: no switching
    uint64_t quiet_from = env.h.cycle;
    env.h.run(30000);
    c.expect(env.h.last_rise_cycle(0) <= std::max(limit, quiet_from),
             "rail switched while the error stream was stalled");

    // samples resume: the rail must come back
    env.h.eadc.rails[0].stall = false;
    bool back = env.h.run_until([&] { return env.h.rail_now[0].seq_state == kOn; }, 800000);
    c.expect(back, "rail did not recover after samples resumed");
    finish(env, "eadc_stall", c);
}

// A phase enabled while the rail regulates ramps in without negative current
LVR_TEST(phase_rampin_no_negative) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    int last = env.board[0].phases - 1;
    env.write(LVR_A_PHASE_EN, LVR_PHASE_BITS & ~(1u << last));
    c.expect(env.start_rails(0.75, 0.05), "rails did not reach ON");
    env.h.run(20000);
    env.h.plant.phases[last].min_current = 0.0;
    env.write(LVR_A_PHASE_EN, LVR_PHASE_BITS);
    c.expect(env.h.run_until([&] { return env.h.phase_now[last].ramping; }, 2000), "phase did not ramp in");
    env.h.run_until([&] { return !env.h.phase_now[last].ramping; }, 400000);
    double min_current = env.h.plant.phases[last].min_current;
    env.print_figure("phase_rampin_no_negative", fmt("phase %.0f min_current_a %.3f", last, min_current));
    c.expect(!env.h.phase_now[last].ramping, "ramp-in never ended");
    c.expect(min_current >= 0.0, fmt("negative current %.3f A during ramp-in", min_current));
    finish(env, "phase_rampin_no_negative", c);
}

// A shorted high-side switch pulls the output up while the rail starts
LVR_TEST(hs_short_startup) {
    env.h.watchdog = env.h.cycle + 600000;
    env.reset_all();
    Checker c;
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
        env.set_phase_map(map);
    }
    env.load_coefficients(0);
    env.configure_rail(0, 0.75, 0x40);
    env.set_load(0, 0.02);
    env.h.plant.phases[0].high_side_short = true;
    env.h.run(400);
    env.enable_rail(0, true);
    bool ov = env.h.run_until([&] { return env.h.rail_now[0].hold_low; }, 20000);
    c.expect(ov, "no overvoltage hold with the output pulled up");
    env.h.run(40);
    bool all_low = true;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == 0 && (!env.h.pin_drive(p) || env.h.pin_level(p))) all_low = false;
    c.expect(all_low, "phases not held low");
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    env.print_figure("hs_short_startup", fmt("output_v %.3f pulses %.0f", env.h.plant.rails[0].output,
                                             static_cast<double>(env.h.total_pulses())) + " status " + hex(status));
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_OV), "OV status not set");
    c.expect(env.h.total_pulses() == 0, "a phase switched high with the short present");
    finish(env, "hs_short_startup", c);
}

// Input undervoltage set to retry and output undervoltage to latch: the
// shutdown by one class must not raise the other
LVR_TEST(vin_uv_no_false_uv) {
    env.h.watchdog = env.h.cycle + 2500000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_VIN_UV, LVR_RESP_RETRY, LVR_FC_UV, LVR_RESP_LATCH));
        env.rail_write(r, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 4) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    }
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);
    env.h.plant.vin = 7.0;
    c.expect(env.h.run_until([&] { return all_rails(env, kWait) || all_rails(env, LVR_SEQ_LATCHED); }, 20000),
             "rails did not shut down on input undervoltage");
    env.h.run(20000);
    // The restart itself runs unloaded; restarts into a load are covered by
    // restart_into_prebias_load.
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.0);
    env.h.plant.vin = 12.0;
    bool back = env.h.run_until([&] { return all_rails(env, kOn); }, 800000);
    c.expect(back, "rails did not restart after Vin returned");
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        uint32_t cap = env.rail_read(r, LVR_R_CAP_VALUE(LVR_FC_UV));
        uint32_t uv_time = env.rail_read(r, LVR_R_CAP_TIME(LVR_FC_UV));
        uint32_t vin_time = env.rail_read(r, LVR_R_CAP_TIME(LVR_FC_VIN_UV));
        env.print_figure("vin_uv_no_false_uv", fmt("rail %.0f uv_time %.0f vin_uv_time %.0f", r, uv_time, vin_time) +
                                                   " status " + hex(status) + " uv_capture " + hex(cap));
        c.expect(status & LVR_STATUS_FAULT(LVR_FC_VIN_UV), "VIN_UV not recorded");
        c.expect(!(status & LVR_STATUS_FAULT(LVR_FC_UV)), "false output undervoltage");
        c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALID) == 0, "UV capture not empty");
    }
    finish(env, "vin_uv_no_false_uv", c);
}

// A hiccup restart into a partly discharged output that still carries a
// light load: pre-bias start, then the loop must take over without an
// undervoltage trip
LVR_TEST(restart_into_prebias_load) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, responses(LVR_FC_VIN_UV, LVR_RESP_HICCUP));
        env.rail_write(r, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 4) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    }
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);
    env.h.plant.vin = 7.0;
    c.expect(env.h.run_until([&] { return all_rails(env, kWait); }, 20000), "no shutdown on input undervoltage");
    env.h.plant.vin = 12.0;
    bool back = env.h.run_until([&] { return all_rails(env, kOn); }, 800000);
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        env.print_figure("restart_into_prebias_load", fmt("rail %.0f min_output_v %.3f", r,
                                                          env.h.plant.rails[r].min_output) + " status " + hex(status));
    }
    c.expect(back, "restart into the pre-biased, loaded output did not reach ON");
    finish(env, "restart_into_prebias_load", c);
}

// Error ADC glitches and steps against the outlier filter, at several
// replacement limits
LVR_TEST(efe_outlier_filter) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.1), "rails did not reach ON");
    env.h.run(20000);
    const int rail = 0;
    const int threshold = 20;
    const int jump = 40;
    const int burst = 5;
    const int latency = env.h.eadc.rails[rail].latency;
    const std::vector<uint64_t>& sent = env.h.eadc_sent[rail];
    const std::vector<int>& codes = env.h.eadc_code_sent[rail];
    uint64_t efe_before = env.sb.counts.efe;

    // delivered record of the sample sent in `cycle`, 3 cycles later
    auto record_of = [&](uint64_t cycle) -> const EfeRecord* {
        for (auto it = env.h.efe_log.rbegin(); it != env.h.efe_log.rend(); ++it) {
            if (it->cycle + 16 < cycle) break;
            if (it->rail == rail && it->cycle >= cycle + 2 && it->cycle <= cycle + 4) return &*it;
        }
        return nullptr;
    };
    // first sample index carrying a glitch set in `cycle`
    auto first_glitched = [&](uint64_t cycle) {
        size_t k = 0;
        while (k < sent.size() && sent[k] < cycle + static_cast<uint64_t>(latency)) ++k;
        return k;
    };

    for (int limit : {1, 2, 3}) {
        c.expect(env.rail_write(rail, LVR_R_EFE_OUTLIER,
                                LVR_FIELD_SET(LVR_EFE_OUTLIER_TH, threshold) |
                                    LVR_FIELD_SET(LVR_EFE_OUTLIER_MAX, limit)),
                 "EFE_OUTLIER write failed");
        c.expect(env.commit(rail), "EFE_OUTLIER commit did not apply");
        env.h.run(400);
        env.write(LVR_RAIL_REG(rail, LVR_R_STATUS), LVR_STATUS_EFE_OUTLIER);
        env.h.run(40);
        uint32_t counts_clear = env.rail_read(rail, LVR_R_COUNTS);
        c.expect(LVR_FIELD_GET(counts_clear, LVR_COUNTS_OUTLIER) == 0,
                 fmt("M=%.0f: outlier count %.0f after the clear", limit,
                     LVR_FIELD_GET(counts_clear, LVR_COUNTS_OUTLIER)));
        size_t window = codes.size();

        // isolated glitches up and down
        env.h.eadc.rails[rail].glitch_codes = jump;
        env.h.eadc.rails[rail].glitch_samples = 1;
        uint64_t up_at = env.h.cycle;
        env.h.run(16 * 30);
        env.h.eadc.rails[rail].glitch_codes = -jump;
        env.h.eadc.rails[rail].glitch_samples = 1;
        uint64_t down_at = env.h.cycle;
        env.h.run(16 * 30);
        // a step held for a burst of samples
        env.h.eadc.rails[rail].glitch_codes = jump;
        env.h.eadc.rails[rail].glitch_samples = burst;
        uint64_t burst_at = env.h.cycle;
        env.h.run(16 * 60);
        size_t window_end = codes.size();
        env.h.run(40);

        // the rule on the codes sent, from the last sample before the window
        int last = codes[window - 1];
        int run = 0;
        int expected = 0;
        std::vector<bool> replaced(codes.size(), false);
        for (size_t k = window; k < window_end; ++k) {
            if (std::abs(codes[k] - last) > threshold && run < limit) {
                replaced[k] = true;
                ++run;
                ++expected;
            } else {
                last = codes[k];
                run = 0;
            }
        }
        size_t up = first_glitched(up_at), down = first_glitched(down_at), step = first_glitched(burst_at);
        c.expect(step + burst < window_end, "burst samples not delivered");
        c.expect(replaced[up] && replaced[down], fmt("M=%.0f: isolated glitch not out of threshold", limit));
        int rule_burst = 0;
        for (int k = 0; k < burst; ++k) rule_burst += replaced[step + k];
        c.expect(rule_burst == limit, fmt("M=%.0f: rule replaces %.0f of the burst", limit, rule_burst));

        // what the front end delivered
        int seen = 0, seen_burst = 0;
        bool missing = false;
        for (size_t k = window; k < window_end; ++k) {
            const EfeRecord* rec = record_of(sent[k]);
            if (!rec) {
                missing = true;
                continue;
            }
            seen += rec->outlier;
            c.expect(rec->outlier == replaced[k],
                     fmt("M=%.0f: sample %.0f code %.0f outlier flag %.0f", limit, static_cast<double>(k - window),
                         codes[k], rec->outlier));
            if (k >= step && k < step + burst) seen_burst += rec->outlier;
        }
        c.expect(!missing, "calibrated sample missing from the front-end stream");
        const EfeRecord* accepted = record_of(sent[step + limit]);
        c.expect(accepted && !accepted->outlier,
                 fmt("M=%.0f: burst sample %.0f not accepted", limit, limit + 1));
        uint32_t status = env.rail_read(rail, LVR_R_STATUS);
        uint32_t count = LVR_FIELD_GET(env.rail_read(rail, LVR_R_COUNTS), LVR_COUNTS_OUTLIER);
        env.print_figure("efe_outlier_filter", fmt("M %.0f expected %.0f count %.0f burst_replaced %.0f", limit,
                                                   expected, count, seen_burst) +
                                                   " status " + hex(status));
        c.expect(status & LVR_STATUS_EFE_OUTLIER, fmt("M=%.0f: STATUS.EFE_OUTLIER not set", limit));
        c.expect(static_cast<int>(count) == expected,
                 fmt("M=%.0f: COUNTS outliers %.0f, rule gives %.0f", limit, count, expected));
        c.expect(seen == expected, fmt("M=%.0f: %.0f outlier records, rule gives %.0f", limit, seen, expected));
        c.expect(seen_burst == limit, fmt("M=%.0f: %.0f of the burst replaced", limit, seen_burst));
        c.expect(env.h.rail_now[rail].seq_state == kOn, "rail left ON");
    }
    c.expect(env.sb.counts.efe > efe_before, "scoreboard compared no calibrated sample");
    finish(env, "efe_outlier_filter", c);
}

// Soft-stop at no load pulls the output down in forced conduction
static std::string softstop_forced(TestEnv& env, const std::string& name, bool de_en) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    const int rail = 0;
    if (de_en)
        for (int r = 0; r < kRails; ++r)
            env.rail_write(r, LVR_R_PWM_CTRL, LVR_RST_PWM_CTRL | LVR_FIELD_SET(LVR_PWM_CTRL_DE, 1));
    c.expect(env.start_rails(0.75, 0.0), "rails did not reach ON");
    env.h.run(20000);
    // SS_SLEW 0x40 is 1/4 DAC LSB per 40 ns sample, 1.5625 mV/us
    env.h.run(200);
    env.enable_rail(rail, false);
    bool entered = env.h.run_until([&] { return env.h.rail_now[rail].seq_state == LVR_SEQ_SOFTSTOP; }, 2000);
    c.expect(entered, "SOFTSTOP not entered");

    // The loop lags the 1.5625 mV/us ramp; 30 mV is 19 us of lag, several
    // times the loop's settling time. Below Vin x MIN_ON / PERIOD, 120 mV at
    // the reset limits, every pulse is at least MIN_ON long and the output
    // cannot follow until the command reaches zero, so the bound holds while
    // the reference is at least 150 mV. With DE_EN set the rail enters
    // SOFTSTOP above the reference, and only forced conduction brings it down.
    const double above_limit = 30e-3;
    const double floor_reference = 150e-3;
    const uint64_t converge_limit = 40000;
    const int grace = 8;  // ref_down and the drive follow the state change
    uint64_t in_stop = 0, checked = 0, floating = 0, down_low = 0, converged_at = 0;
    bool converged = false;
    double worst_above = -1.0, last_output = 0.0, entry_above = 0.0;
    std::string first_float;
    while (entered && env.h.rail_now[rail].seq_state == LVR_SEQ_SOFTSTOP && env.h.cycle < env.h.watchdog - 1000) {
        last_output = env.h.plant.rails[rail].output;
        double reference = env.h.dac(rail) * ErrorAdc::kDacLsb;
        if (in_stop == 0) entry_above = last_output - reference;
        if (in_stop >= static_cast<uint64_t>(grace)) {
            if (!env.h.rail_now[rail].down) ++down_low;
            for (int p = 0; p < kPhases; ++p) {
                if (env.h.phase_rail[p] != rail || !env.h.phase_now[p].active || env.h.pin_level(p)) continue;
                ++checked;
                if (!env.h.pin_drive(p)) {
                    if (first_float.empty())
                        first_float = fmt("phase %.0f off between pulses at cycle %.0f of SOFTSTOP", p,
                                          static_cast<double>(in_stop));
                    ++floating;
                }
            }
            if (!converged && last_output - reference < above_limit) {
                converged = true;
                converged_at = in_stop;
            }
            if (converged && reference >= floor_reference)
                worst_above = std::max(worst_above, last_output - reference);
        }
        ++in_stop;
        env.h.step();
    }
    bool off = env.wait_state(rail, LVR_SEQ_OFF, 2000);
    env.print_figure(name, fmt("softstop_cycles %.0f phase_cycles_checked %.0f phase_cycles_off %.0f",
                               static_cast<double>(in_stop), static_cast<double>(checked),
                               static_cast<double>(floating)) +
                               fmt(" de_en %.0f entry_above_ref_mv %.2f converged_cycle %.0f", de_en,
                                   entry_above * 1e3, static_cast<double>(converged_at)) +
                               fmt(" worst_above_ref_mv %.2f output_at_end_mv %.2f", worst_above * 1e3,
                                   last_output * 1e3));
    c.expect(converged && converged_at <= converge_limit,
             fmt("output not within %.0f mV of the reference after %.0f cycles", above_limit * 1e3,
                 static_cast<double>(converge_limit)));
    c.expect(off, "soft-stop did not reach OFF");
    c.expect(checked > 0, "no phase cycle checked during SOFTSTOP");
    c.expect(floating == 0, first_float + fmt(" (%.0f phase cycles in all)", static_cast<double>(floating)));
    c.expect(down_low == 0, "ref_down low during SOFTSTOP");
    c.expect(worst_above < above_limit, fmt("output %.2f mV above the reference", worst_above * 1e3));
    // the reference ends at zero, so the same bound holds at the end
    c.expect(last_output < above_limit, fmt("output %.2f mV at the end of SOFTSTOP", last_output * 1e3));
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    return c.reason.empty() ? c.reason : (de_en ? "DE_EN set: " : "DE_EN clear: ") + c.reason;
}

// Once with light-load diode emulation disabled and once with it enabled
LVR_TEST(softstop_forced_conduction) {
    std::string plain = softstop_forced(env, "softstop_forced_conduction", false);
    if (!plain.empty()) std::printf("  %s\n", plain.c_str());
    std::string de = softstop_forced(env, "softstop_forced_conduction", true);
    std::string reason = plain.empty() ? de : plain;
    env.report("softstop_forced_conduction", reason.empty(), reason);
}

// ---------------------------------------------------------------------------
// Fault classes together and in order, against the protection model

namespace {

// Reference model of lvr_prot, fed in every cycle with the unit's inputs as
// the monitor sees them and compared with its state and status outputs.
// It sits in the current-path sink chain because on_current_cycle is the
// last monitor call of each edge, when every input of the edge is known.
class ProtShadow : public CurrentTap {
public:
    ProtShadow(TestEnv& env, const std::vector<lvr::ProtConfig>& cfg)
        : env_(env), cfg_(cfg), model_(kRails, kPhases), rail_(kRails), ind_(kPhases, 0) {
        model_.reset();
        efe_seen_ = env.h.efe_log.size();
    }

    void on_current_rail(int rail, const CurrentRailLevels& l) override {
        CurrentTap::on_current_rail(rail, l);
        rail_[rail] = l;
    }
    void on_current_phase(int phase, const CurrentPhaseLevels& l) override {
        CurrentTap::on_current_phase(phase, l);
        ind_[phase] = l.ind;
    }
    void on_isn(const IsnRecordSeen& r) override {
        CurrentTap::on_isn(r);
        isn_.push_back(r);
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        compare(cycle);
        step(cycle, in);
    }

    const lvr::ProtModel& model() const { return model_; }
    // classes the model fired in each decision cycle of rail 0
    std::vector<std::pair<uint64_t, uint32_t>> fired;
    std::vector<std::string> errors;
    uint64_t compared = 0;

private:
    void compare(uint64_t cycle) {
        if (!stepped_) return;
        compared++;
        for (int r = 0; r < kRails; ++r) {
            const RailLevels& seen = env_.h.rail_now[r];
            const lvr::ProtRail& m = model_.rail(r);
            check(cycle, r, "state", seen.seq_state, m.state);
            check(cycle, r, "STATUS", seen.fault_status & LVR_STATUS_FAULT_MASK, m.status);
            check(cycle, r, "FIRST_FAULT", seen.first_fault, m.first_fault);
            check(cycle, r, "prot_start", seen.start, m.start);
            check(cycle, r, "prot_run", seen.run, m.run);
            check(cycle, r, "prot_shutdown", seen.shutdown, m.shutdown);
            check(cycle, r, "prot_hold_low", seen.hold_low, m.hold_low);
        }
    }
    void check(uint64_t cycle, int rail, const char* what, uint32_t seen, uint32_t expected) {
        if (seen == expected || errors.size() >= 8) return;
        char text[160];
        std::snprintf(text, sizeof text, "cycle %llu rail %d %s 0x%X, model 0x%X", static_cast<unsigned long long>(cycle),
                      rail, what, seen, expected);
        errors.push_back(text);
    }

    void step(uint64_t cycle, const CurrentInputs& cur) {
        lvr::ProtInputs in;
        in.ref_dac.assign(kRails, 0);
        in.ref_prebias.assign(kRails, false);
        in.ref_abs_check.assign(kRails, false);
        in.ref_ss_done.assign(kRails, false);
        in.ref_stop_done.assign(kRails, false);
        in.ff_vin.assign(kRails, 0);
        in.ff_vin_valid.assign(kRails, false);
        in.rail_en.assign(kRails, false);
        in.fault_clr.assign(kRails, 0);
        in.isn_total.assign(kRails, 0);
        in.isn_total_valid.assign(kRails, false);
        in.ph_ind = ind_;

        for (; efe_seen_ < env_.h.efe_log.size(); ++efe_seen_) {
            const EfeRecord& e = env_.h.efe_log[efe_seen_];
            if (e.cycle != cycle) continue;
            in.efe_valid = true;
            in.efe_rail = e.rail;
            in.efe_err = e.err;
            in.efe_sat = e.sat;
        }
        for (int r = 0; r < kRails; ++r) {
            const RailLevels& l = env_.h.rail_now[r];
            in.ref_dac[r] = l.dac;
            in.ref_prebias[r] = l.prebias;
            in.ref_abs_check[r] = l.abs_check;
            in.ref_ss_done[r] = l.ss_done;
            in.ref_stop_done[r] = l.stop_done;
            in.ff_vin[r] = l.vin;
            in.ff_vin_valid[r] = l.vin_valid;
            in.rail_en[r] = l.rail_en;
            in.isn_total[r] = rail_[r].total;
            in.isn_total_valid[r] = rail_[r].total_valid;
            lvr::ProtConfig c = cfg_[r];
            c.oc_lim = rail_[r].oc_lim;
            c.oc_cnt = rail_[r].oc_cnt;
            c.toc_lim = rail_[r].toc_lim;
            model_.configure(r, c);
        }
        in.tadc_ok = cur.tadc_ok;
        in.tadc_data = cur.tadc_data;
        in.tadc_chan = static_cast<int>(cur.tadc_chan);
        in.phase_map = cur.phase_map;
        in.timestamp = static_cast<uint32_t>(cycle);
        for (const IsnRecordSeen& r : isn_) {
            if (r.cycle != cycle) continue;
            in.isn_valid = true;
            in.isn_rail = r.rail;
            in.isn_phase = r.phase;
            in.isn_retire = r.retire;
            in.isn_mid = r.mid;
            in.isn_ton = r.ton;
        }
        isn_.clear();

        model_.step(in);
        stepped_ = true;
        if (model_.rail(0).fired) fired.push_back({cycle, model_.rail(0).fired});
    }

    TestEnv& env_;
    std::vector<lvr::ProtConfig> cfg_;
    lvr::ProtModel model_;
    std::vector<CurrentRailLevels> rail_;
    std::vector<uint32_t> ind_;
    std::vector<IsnRecordSeen> isn_;
    size_t efe_seen_ = 0;
    bool stepped_ = false;
};

// Protection settings of every rail: reset values with these responses,
// phase overcurrent count and wait
std::vector<lvr::ProtConfig> prot_settings(TestEnv& env, uint32_t resp, uint32_t oc_count, uint32_t wait) {
    std::vector<lvr::ProtConfig> cfg(kRails);
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, resp);
        env.rail_write(r, LVR_R_PROT_OC, (LVR_RST_PROT_OC & LVR_PROT_OC_LIMIT_MASK) | LVR_FIELD_SET(LVR_PROT_OC_COUNT, oc_count));
        env.rail_write(r, LVR_R_PROT_RETRY, (LVR_RST_PROT_RETRY & LVR_PROT_RETRY_COUNT_MASK) | LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, wait));
        lvr::ProtConfig& c = cfg[r];
        for (int k = 0; k < lvr::kClasses; ++k) c.resp[k] = static_cast<int>((resp >> LVR_PROT_RESP_SHIFT(k)) & 3u);
        c.wait = wait;
        c.oc_cnt = oc_count;
    }
    return cfg;
}

// Captures, lost counts and the retry count over APB against the model.
// CAP_TIME holds the block's timestamp and the model the cycle number, so
// only their difference is compared, which must be the same for every class.
void check_records(TestEnv& env, const ProtShadow& shadow, Checker& c, const std::string& name) {
    for (int r = 0; r < kRails; ++r) {
        const lvr::ProtRail& m = shadow.model().rail(r);
        const uint32_t lost = env.rail_read(r, LVR_R_LOST);
        bool have_offset = false;
        uint32_t offset = 0;
        for (int k = 0; k < lvr::kClasses; ++k) {
            const uint32_t value = env.rail_read(r, LVR_R_CAP_VALUE(k));
            const uint32_t time = env.rail_read(r, LVR_R_CAP_TIME(k));
            c.expect(value == m.cap_value[k], "rail " + std::to_string(r) + " CAP_VALUE" + std::to_string(k) + " " +
                                                  hex(value) + ", model " + hex(m.cap_value[k]));
            c.expect(((lost & LVR_LOST_MASK(k)) >> LVR_LOST_SHIFT(k)) == m.lost[k],
                     "rail " + std::to_string(r) + " LOST of class " + std::to_string(k) + " differs from the model");
            if (!(value >> 31)) continue;
            if (!have_offset) offset = time - m.cap_time[k];
            have_offset = true;
            c.expect(time - m.cap_time[k] == offset, "rail " + std::to_string(r) + " CAP_TIME" + std::to_string(k) +
                                                        " apart from the other captures by a different time");
        }
        c.expect(env.rail_read(r, LVR_R_RETRY_COUNT) == m.retry_count, "RETRY_COUNT differs from the model");
        c.expect((env.rail_read(r, LVR_R_STATUS) & LVR_STATUS_FAULT_MASK) == m.status, "STATUS differs from the model");
        c.expect(env.rail_read(r, LVR_R_FIRST_FAULT) == m.first_fault, "FIRST_FAULT differs from the model");
        env.print_figure(name, fmt("rail %.0f state %.0f compared %.0f", r, m.state, static_cast<double>(shadow.compared)) +
                                   " status " + hex(m.status) + " first_fault " + hex(m.first_fault));
    }
    for (const std::string& e : shadow.errors) {
        std::printf("  model: %s\n", e.c_str());
        c.expect(false, e);
    }
    c.expect(shadow.compared > 1000, "model compared in too few cycles");
}

// Decision cycles of the model's firings of rail 0 with the given classes
std::vector<uint64_t> fired_cycles(const ProtShadow& shadow, uint32_t classes) {
    std::vector<uint64_t> cycles;
    for (const auto& f : shadow.fired)
        if (f.second & classes) cycles.push_back(f.first);
    return cycles;
}

uint32_t class_bit(int cls) { return 1u << cls; }

// Cycles at which the unit's input ports last saw a sample, from the monitor
struct PortWatch : public CurrentTap {
    explicit PortWatch(int sensor) : sensor_(sensor) {}
    void on_isn(const IsnRecordSeen& r) override {
        CurrentTap::on_isn(r);
        isn.push_back(r.cycle);
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        if (in.tadc_ok && static_cast<int>(in.tadc_chan) == sensor_) {
            if (last_temp) temp_period = cycle - last_temp;
            last_temp = cycle;
        }
    }
    uint64_t last_temp = 0, temp_period = 0;
    std::vector<uint64_t> isn;

private:
    int sensor_;
};

}  // namespace

// Phase overcurrent and undervoltage of rail 0 decided in one cycle, from a
// current sample moved onto the cycle of a full-scale error sample
LVR_TEST(fault_pair_oc_uv) {
    const std::string name = "fault_pair_oc_uv";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    const uint32_t resp = responses(LVR_FC_UV, LVR_RESP_HICCUP) | responses(LVR_FC_PHASE_OC, LVR_RESP_LATCH);
    ProtShadow shadow(env, prot_settings(env, resp, 1, LVR_FIELD_GET(LVR_RST_PROT_RETRY, LVR_PROT_RETRY_WAIT)));
    c.expect(env.start_rails(0.75, 0.3), "rails did not reach ON");
    env.h.run(20000);

    // A current sample in cycle a is decided in a + 14, an error sample
    // delivered in e in e + 5
    int phase = 0;
    while (env.h.phase_rail[phase] != 0) ++phase;
    const int arrival = env.h.eadc.rails[0].arrival;
    c.expect(env.h.run_until([&] { return env.h.pin_istrobe(phase); }, 4000), "no strobe");
    uint64_t a = env.h.cycle + 4;
    while ((a + 9) % ErrorAdc::kFrame != static_cast<uint64_t>(arrival)) ++a;
    c.expect(env.h.iadc.retime(phase, a, 1023), "no current sample to move");
    const uint64_t conversion = a + 9 - static_cast<uint64_t>(env.h.eadc.rails[0].latency);
    env.h.run_until([&] { return env.h.cycle == conversion; }, 100);
    env.h.eadc.rails[0].glitch_samples = 1;
    env.h.eadc.rails[0].glitch_codes = 400;
    env.h.run(200);

    const uint32_t both = class_bit(LVR_FC_PHASE_OC) | class_bit(LVR_FC_UV);
    bool together = false;
    for (const auto& f : shadow.fired)
        if ((f.second & both) == both) together = true;
    c.expect(together, "the model did not fire both classes in one cycle");
    c.expect(env.h.rail_now[0].seq_state == LVR_SEQ_LATCHED, "latch did not win over hiccup");
    check_records(env, shadow, c, name);
    finish(env, name, c);
}

// Overtemperature of a rail 0 sensor and input undervoltage decided in one
// cycle. The Vin converter runs every 33 cycles here, so that its samples
// meet every sensor's samples at the unit's inputs.
LVR_TEST(fault_pair_ot_vin_uv) {
    const std::string name = "fault_pair_ot_vin_uv";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    env.h.vadc.interval = 33;
    const uint32_t resp = responses(LVR_FC_VIN_UV, LVR_RESP_HICCUP) | responses(LVR_FC_OT, LVR_RESP_LATCH);
    ProtShadow shadow(env, prot_settings(env, resp, 3, LVR_FIELD_GET(LVR_RST_PROT_RETRY, LVR_PROT_RETRY_WAIT)));
    c.expect(env.start_rails(0.75, 0.3), "rails did not reach ON");
    env.h.run(20000);

    int sensor = 0;
    while (env.h.phase_rail[sensor] != 0) ++sensor;
    PortWatch watch(sensor);
    uint64_t last_vin = 0, vin_period = 0;
    auto step = [&] {
        env.h.step();
        if (!env.h.rail_now[0].vin_valid) return;
        const uint64_t at = env.h.cycle - 1;
        if (last_vin) vin_period = at - last_vin;
        last_vin = at;
    };
    for (int k = 0; k < 400; ++k) step();
    c.expect(watch.temp_period && vin_period == 33, "no regular temperature or Vin samples at the unit");

    // The next cycle where both samples reach the unit together
    uint64_t target = 0;
    for (uint64_t t = watch.last_temp + watch.temp_period; !target && t < watch.last_temp + 40 * watch.temp_period;
         t += watch.temp_period)
        if (t > last_vin && (t - last_vin) % vin_period == 0) target = t;
    c.expect(target != 0, "temperature and Vin samples never meet");

    // Each condition is set once the sample before the target has reached
    // the unit, and removed once the target sample has
    const uint32_t ot_code = LVR_FIELD_GET(LVR_RST_PROT_OT, LVR_PROT_OT_TH) + 1;
    bool temp_set = false, vin_set = false;
    while (target && env.h.cycle <= target + 1) {
        if (!temp_set && watch.last_temp == target - watch.temp_period) {
            env.h.tadc.forced_code[sensor] = static_cast<int>(ot_code);
            temp_set = true;
        }
        if (!vin_set && last_vin == target - vin_period) {
            env.h.plant.vin = 7.0;
            vin_set = true;
        }
        step();
    }
    env.h.tadc.forced_code[sensor] = -1;
    env.h.plant.vin = 12.0;
    env.h.run(400);

    const uint32_t both = class_bit(LVR_FC_OT) | class_bit(LVR_FC_VIN_UV);
    bool together = false;
    for (const auto& f : shadow.fired)
        if ((f.second & both) == both && f.first == target + 2) together = true;
    c.expect(together, "the model did not fire both classes in the target cycle");
    c.expect(env.h.rail_now[0].seq_state == LVR_SEQ_LATCHED, "latch did not win over hiccup");
    env.print_figure(name, fmt("target %.0f temp_period %.0f vin_period %.0f", static_cast<double>(target),
                               static_cast<double>(watch.temp_period), static_cast<double>(vin_period)));
    check_records(env, shadow, c, name);
    finish(env, name, c);
}

// Phase overcurrent in D, overtemperature in D + 1 and overvoltage in D + 2
// on rail 0. The first two restart (hiccup), so the rail is in WAIT when the
// overvoltage arrives, and its latch wins at the end of the hold.
LVR_TEST(fault_triple_one_cycle) {
    const std::string name = "fault_triple_one_cycle";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    const uint32_t resp = responses(LVR_FC_PHASE_OC, LVR_RESP_HICCUP) | responses(LVR_FC_OT, LVR_RESP_HICCUP) |
                          responses(LVR_FC_OV, LVR_RESP_LATCH);
    ProtShadow shadow(env, prot_settings(env, resp, 1, LVR_FIELD_GET(LVR_RST_PROT_RETRY, LVR_PROT_RETRY_WAIT)));
    c.expect(env.start_rails(0.75, 0.3), "rails did not reach ON");
    env.h.run(20000);

    int sensor = 0;
    while (env.h.phase_rail[sensor] != 0) ++sensor;
    const int phase = sensor;
    PortWatch watch(sensor);
    env.h.run_until([&] { return watch.temp_period != 0; }, 4000);
    c.expect(watch.temp_period != 0, "no regular temperature samples at the unit");

    // Overtemperature's sample reaches the unit in X = D - 1, at least 17
    // cycles after a strobe of the phase, whose current sample is moved to
    // D - 14. The error sample of the overvoltage must reach lvr_efe in
    // D - 3, so the error ADC's arrival is moved there.
    c.expect(env.h.run_until([&] { return env.h.pin_istrobe(phase); }, 4000), "no strobe");
    uint64_t x = watch.last_temp;
    while (x < env.h.cycle + 17) x += watch.temp_period;
    const uint64_t d = x + 1;
    const bool moved = env.h.iadc.retime(phase, d - 14, 1023);
    env.h.eadc.rails[0].arrival = static_cast<int>((d - 3) % ErrorAdc::kFrame);
    const uint32_t ot_code = LVR_FIELD_GET(LVR_RST_PROT_OT, LVR_PROT_OT_TH) + 1;
    bool glitched = false, hot = false;
    const uint64_t conversion = d - 3 - static_cast<uint64_t>(env.h.eadc.rails[0].latency);
    while (env.h.cycle <= d + 4) {
        const uint64_t now = env.h.cycle;
        if (!hot && watch.last_temp == x - watch.temp_period) {
            env.h.tadc.forced_code[sensor] = static_cast<int>(ot_code);
            hot = true;
        }
        if (now == conversion) {
            env.h.eadc.rails[0].glitch_samples = 1;
            env.h.eadc.rails[0].glitch_codes = -400;
            glitched = true;
        }
        env.h.step();
    }
    env.h.tadc.forced_code[sensor] = -1;
    c.expect(moved && glitched && hot, "the three inputs were not all placed");
    env.h.run(2000);

    const std::vector<uint64_t> oc = fired_cycles(shadow, class_bit(LVR_FC_PHASE_OC));
    const std::vector<uint64_t> ot = fired_cycles(shadow, class_bit(LVR_FC_OT));
    const std::vector<uint64_t> ov = fired_cycles(shadow, class_bit(LVR_FC_OV));
    const bool ordered = !oc.empty() && !ot.empty() && !ov.empty() && oc.front() == d && ot.front() == d + 1 &&
                         ov.front() == d + 2;
    c.expect(ordered, "the model did not fire the three classes one cycle apart from D");
    c.expect(env.h.rail_now[0].seq_state == LVR_SEQ_LATCHED, "latch did not win after the hold");
    env.print_figure(name, fmt("d %.0f phase_oc %.0f ot %.0f ov %.0f", static_cast<double>(d),
                               oc.empty() ? 0.0 : static_cast<double>(oc.front()),
                               ot.empty() ? 0.0 : static_cast<double>(ot.front()),
                               ov.empty() ? 0.0 : static_cast<double>(ov.front())));
    check_records(env, shadow, c, name);
    finish(env, name, c);
}

// ---------------------------------------------------------------------------
// Pre-biased starts and the end of the overvoltage hold

namespace {

// Reset values with one response for every class and the given
// PROT_OV_HOLD, written to every rail and handed to the model
std::vector<lvr::ProtConfig> hold_settings(TestEnv& env, uint32_t resp_code, uint32_t hold) {
    std::vector<lvr::ProtConfig> cfg(kRails);
    uint32_t resp = 0;
    for (int k = 0; k < lvr::kClasses; ++k) resp |= responses(k, resp_code);
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PROT_RESP, resp);
        env.rail_write(r, LVR_R_PROT_OV_HOLD, hold);
        cfg[r].resp.fill(static_cast<int>(resp_code));
        cfg[r].ov_hold = hold;
    }
    return cfg;
}

// Codes forced onto the error ADC port in place of one rail's conversions,
// which are stalled meanwhile. code(n) gives the n-th forced sample.
class ForcedStream {
public:
    ForcedStream(TestEnv& env, int rail, std::function<int(int)> code) : env_(env), rail_(rail), code_(code) {
        const uint64_t frame = ErrorAdc::kFrame;
        next_ = env.h.cycle + 1;
        while (next_ % frame != static_cast<uint64_t>(env.h.eadc.rails[rail].arrival)) ++next_;
        env.h.eadc.rails[rail].stall = true;
    }
    // queues the samples due up to `until`
    void fill(uint64_t until) {
        for (; next_ <= until; next_ += ErrorAdc::kFrame) {
            env_.h.eadc.force(next_, rail_, code_(static_cast<int>(sent.size())));
            sent.push_back(next_);
        }
    }
    void step() {
        fill(env_.h.cycle + ErrorAdc::kFrame);
        env_.h.step();
    }
    // the converter takes over again after the samples already queued
    void stop() { env_.h.eadc.rails[rail_].stall = false; }
    std::vector<uint64_t> sent;  // port cycles of the forced samples

private:
    TestEnv& env_;
    int rail_;
    std::function<int(int)> code_;
    uint64_t next_ = 0;
};

// The first calibrated sample of a rail at or after a port cycle, and its
// efe_valid cycle (0 when there is none)
const EfeRecord* efe_record_from(const TestEnv& env, int rail, uint64_t port_cycle) {
    for (const EfeRecord& e : env.h.efe_log)
        if (e.rail == rail && e.cycle >= port_cycle) return &e;
    return nullptr;
}

uint64_t efe_cycle_from(const TestEnv& env, int rail, uint64_t port_cycle) {
    const EfeRecord* e = efe_record_from(env, rail, port_cycle);
    return e ? e->cycle : 0;
}

// Rail 0's enable and sequencer outputs and its phases' drive in every cycle,
// also through APB accesses
struct RailTrace : public CurrentTap {
    explicit RailTrace(TestEnv& env) : env_(env) {}
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        const RailLevels& l = env_.h.rail_now[0];
        if (!l.rail_en && !enable_low) enable_low = cycle;
        if (enable_low && l.seq_state == LVR_SEQ_OFF && !off) off = cycle;
        if (off && l.hold_low) hold_after_off = true;
    }
    uint64_t enable_low = 0, off = 0;
    bool hold_after_off = false;

private:
    TestEnv& env_;
};

bool rail_driven(TestEnv& env, int rail) {
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail && env.h.pin_drive(p)) return true;
    return false;
}

// Three samples 200 codes above the reference, then `later` for every
// sample: runs until the hold of rail 0 has begun and, if `to_end`, until it
// has ended. Returns the monitor cycles of both, 0 where not seen.
struct HoldSeen {
    uint64_t from = 0, end = 0;
};

HoldSeen run_hold(TestEnv& env, ForcedStream& forced, bool to_end, uint64_t limit) {
    HoldSeen seen;
    for (uint64_t k = 0; k < limit; ++k) {
        forced.step();
        const uint64_t now = env.h.cycle - 1;
        const bool low = env.h.rail_now[0].hold_low;
        if (low && !seen.from) seen.from = now;
        if (seen.from && !low) {
            seen.end = now;
            break;
        }
        if (seen.from && !to_end) break;
    }
    return seen;
}

}  // namespace

// Starts into an output held at 0.4 V while OFF, with RAIL_CTRL.EN written at
// each of the 16 cycles of the error-sample frame. While OFF the DAC is 0, so
// every sample reads saturated negative, and the samples around prot_start
// must not be judged against the tracking reference.
LVR_TEST(prebias_enable_sweep) {
    const std::string name = "prebias_enable_sweep";
    const double level = 0.4;
    const int frame = ErrorAdc::kFrame;
    // 12,000 samples of soft-start at the reset SS_SLEW, with the PARK
    // samples of pre-bias and room to spare
    const uint64_t start_limit = 240000;
    env.h.watchdog = env.h.cycle + static_cast<uint64_t>(frame) * (start_limit + 30000);
    Checker c;
    std::vector<std::string> offsets(kRails);
    std::vector<uint32_t> covered(kRails, 0);
    int reached = 0;
    for (int k = 0; k < frame; ++k) {
        env.reset_all(level);
        ProtShadow shadow(env, std::vector<lvr::ProtConfig>(kRails));
        bool ok = true;
        if (kRails > 1) {
            uint32_t map = 0;
            for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
            ok &= env.set_phase_map(map);
        }
        for (int r = 0; r < kRails; ++r) {
            ok &= env.load_coefficients(r);
            ok &= env.configure_rail(r, 0.75, LVR_RST_REF_SS_SLEW);
        }
        c.expect(ok, "configuration refused");
        env.h.run_until([&] { return env.h.cycle % frame == 0; }, frame);
        env.h.run(static_cast<uint64_t>(k));
        for (int r = 0; r < kRails; ++r) env.enable_rail(r, true);

        std::vector<uint64_t> start(kRails, 0);
        std::vector<bool> crossed(kRails, false);
        uint32_t faults = 0;
        bool early = false;
        double min_current = 0.0;
        auto watch = [&] {
            const uint64_t now = env.h.cycle - 1;
            // a rail that tripped never gets to ON with the reset response (latch)
            bool settled = true;
            for (int r = 0; r < kRails; ++r) {
                const RailLevels& l = env.h.rail_now[r];
                faults |= l.fault_status;
                if (l.start && !start[r]) start[r] = now;
                const bool ramp = l.ref_state == lvr::REF_RAMP || l.ref_state == lvr::REF_REG;
                // the converter rounds, so a sample reads zero from half an LSB below
                const double dac_v = env.h.dac(r) * ErrorAdc::kDacLsb;
                if (ramp && dac_v >= env.h.plant.rails[r].output - ErrorAdc::kLsb / 2) crossed[r] = true;
                settled = settled && (l.seq_state == kOn || l.fault_status);
            }
            for (int p = 0; p < kPhases; ++p) {
                if (!crossed[env.h.phase_rail[p]] && env.h.pin_drive(p)) early = true;
                // forced conduction after ON may sink current
                if (env.h.rail_now[env.h.phase_rail[p]].seq_state != kOn)
                    min_current = std::min(min_current, env.h.plant.phases[p].current);
            }
            return settled;
        };
        env.h.run_until(watch, start_limit);
        // a trip is followed for a while, long enough for the hold to sink current
        if (faults) env.h.run_until([&] { watch(); return false; }, 2000);

        for (int r = 0; r < kRails; ++r) {
            // the sample nearest to prot_start, from 8 cycles before to 7 after
            int offset = 99;
            for (const EfeRecord& e : env.h.efe_log)
                if (e.rail == r && start[r] && e.cycle + 8 >= start[r] && e.cycle < start[r] + 8)
                    offset = static_cast<int>(static_cast<int64_t>(e.cycle) - static_cast<int64_t>(start[r]));
            if (offset != 99) covered[r] |= 1u << (offset + 8);
            const bool on = env.h.rail_now[r].seq_state == kOn;
            reached += on;
            offsets[r] += (offsets[r].empty() ? "" : ",") + std::to_string(offset) + (on ? "" : "x");
            const std::string at = fmt("enable at frame cycle %.0f, sample at S%+.0f, rail %.0f: ", k, offset, r);
            c.expect(on, at + "rail did not reach ON, state " + std::to_string(env.h.rail_now[r].seq_state));
        }
        const std::string at = fmt("enable at frame cycle %.0f: ", k);
        c.expect(faults == 0, at + "fault status " + hex(faults));
        c.expect(!early, at + "a phase was driven before the ramp crossed the output");
        c.expect(min_current >= 0.0, at + fmt("phase current %.3f A", min_current));
        for (const std::string& e : shadow.errors) {
            std::printf("  model: %s%s\n", at.c_str(), e.c_str());
            c.expect(false, at + e);
        }
        env.print_figure(name, fmt("enable_cycle %.0f faults %.0f min_current_a %.3f early_drive %.0f", k, faults,
                                   min_current, early));
        std::string inv;
        if (!env.invariants_ok(inv)) c.expect(false, at + inv);
    }
    for (int r = 0; r < kRails; ++r) {
        env.print_figure(name, fmt("rail %.0f", r) + " sample_at_s_plus " + offsets[r] + " (x: not ON)");
        c.expect(covered[r] == 0xFFFF, fmt("rail %.0f: the starts did not meet all 16 sample phases", r));
    }
    env.print_figure(name, fmt("starts_on %.0f of %.0f", reached, frame * kRails));
    env.report(name, c.reason.empty(), c.reason);
}

// PROT_OV_HOLD 0 and hiccup for every class. Three samples 200 codes above
// the reference trip overvoltage, then every sample is +255: the output is
// at least the converter's range below the DAC code, so the first of them
// ends the hold and the rail waits and restarts.
LVR_TEST(ov_hold_no_limit_release) {
    const std::string name = "ov_hold_no_limit_release";
    const uint64_t wait = static_cast<uint64_t>(LVR_FIELD_GET(LVR_RST_PROT_RETRY, LVR_PROT_RETRY_WAIT)) * 1024;
    env.h.watchdog = env.h.cycle + 500000 + wait;
    env.reset_all();
    Checker c;
    ProtShadow shadow(env, hold_settings(env, LVR_RESP_HICCUP, 0));
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);

    ForcedStream forced(env, 0, [](int n) { return n < 3 ? -200 : 255; });
    HoldSeen hold = run_hold(env, forced, true, 4000);
    const uint64_t trip = efe_cycle_from(env, 0, forced.sent.at(0));
    const uint64_t release = forced.sent.size() > 3 ? efe_cycle_from(env, 0, forced.sent[3]) : 0;
    c.expect(hold.from && hold.from == trip + 3, "hold did not begin in D + 1 of the first -200 sample");
    c.expect(hold.end && hold.end == release + 3, "hold did not end in D + 1 of the first +255 sample");
    const int after = env.h.rail_now[0].seq_state;
    c.expect(after == kWait, "rail 0 not in WAIT after the hold, state " + std::to_string(after));

    // +255 on until the restart, exactly the wait after the first WAIT cycle
    uint64_t restart = 0;
    for (uint64_t k = 0; k < wait + 2000 && !restart; ++k) {
        forced.step();
        if (env.h.rail_now[0].start) restart = env.h.cycle - 1;
    }
    forced.stop();
    c.expect(restart && restart == hold.end + wait, fmt("restart %.0f cycles after the first WAIT cycle, wait %.0f",
                                                       restart ? static_cast<double>(restart - hold.end) : -1.0,
                                                       static_cast<double>(wait)));
    env.h.run(4000);
    c.expect(env.h.rail_now[0].seq_state == kSoftStart, "rail 0 not in SOFTSTART after the restart");
    for (int r = 1; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "other rail left ON");
    env.print_figure(name, fmt("trip_sample %.0f hold_from %.0f release_sample %.0f hold_end %.0f",
                               static_cast<double>(trip), static_cast<double>(hold.from),
                               static_cast<double>(release), static_cast<double>(hold.end)) +
                               fmt(" restart %.0f", static_cast<double>(restart)));
    check_records(env, shadow, c, name);
    c.expect(env.rail_read(0, LVR_R_RETRY_COUNT) == 1, "RETRY_COUNT not 1 after the restart");
    finish(env, name, c);
}

// The same trip, with every later sample at -256, so no sample releases the
// hold. RAIL_CTRL.EN cleared during the hold takes the rail to OFF in the
// cycle after the enable falls, and the phases are let go.
LVR_TEST(ov_hold_disable) {
    const std::string name = "ov_hold_disable";
    env.h.watchdog = env.h.cycle + 600000;
    env.reset_all();
    Checker c;
    ProtShadow shadow(env, hold_settings(env, LVR_RESP_HICCUP, 0));
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);

    ForcedStream forced(env, 0, [](int n) { return n < 3 ? -200 : -256; });
    HoldSeen hold = run_hold(env, forced, false, 4000);
    c.expect(hold.from != 0, "overvoltage did not hold the phases low");
    bool held = true;
    for (int k = 0; k < 5000; ++k) {
        forced.step();
        held = held && env.h.rail_now[0].hold_low;
    }
    c.expect(held, "the hold ended with every sample at -256");

    RailTrace trace(env);
    forced.fill(env.h.cycle + 64);
    env.enable_rail(0, false);
    bool driven = false;
    for (int k = 0; k < 4000; ++k) {
        forced.step();
        // pwm_drive follows prot_hold_low one cycle later
        if (trace.off && env.h.cycle >= trace.off + 1 && rail_driven(env, 0)) driven = true;
    }
    forced.stop();
    env.h.run(200);
    c.expect(trace.enable_low != 0, "RAIL_CTRL.EN never fell at the unit");
    c.expect(trace.off && trace.off == trace.enable_low + 1,
             fmt("OFF %.0f cycles after the enable fell", trace.off ? static_cast<double>(trace.off - trace.enable_low) : -1.0));
    c.expect(!trace.hold_after_off, "prot_hold_low high after OFF");
    c.expect(!driven, "a phase of rail 0 driven after OFF");
    for (int r = 1; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "other rail left ON");
    env.print_figure(name, fmt("hold_from %.0f enable_low %.0f off %.0f", static_cast<double>(hold.from),
                               static_cast<double>(trace.enable_low), static_cast<double>(trace.off)) +
                               fmt(" output_v %.4f", env.h.plant.rails[0].output));
    check_records(env, shadow, c, name);
    finish(env, name, c);
}

// ---------------------------------------------------------------------------
// One committed generation per protection event

namespace {

// Restart wait 0 and three retries
constexpr uint32_t kGenerationRetry = 0x00030000u;

// A protection case decided by one forced error sample. The old settings
// are committed and the new ones sit in the shadows when COMMIT is written.
struct GenerationCase {
    int cls;
    int code;
    uint32_t vout_old, vout_new;
    uint32_t resp_old, resp_new;
    uint32_t retry_old = kGenerationRetry, retry_new = kGenerationRetry;
    uint32_t ov_hold = LVR_RST_PROT_OV_HOLD;
};

uint32_t every_class(uint32_t code) {
    uint32_t out = 0;
    for (int k = 0; k < lvr::kClasses; ++k) out |= responses(k, code);
    return out;
}

// OV_TH 20 codes committed with hiccup, 120 codes in the shadows with latch,
// and a sample 60 codes above the reference
GenerationCase overvoltage_case() {
    return {LVR_FC_OV, -60, 0x00780514u, 0x00780578u, every_class(LVR_RESP_HICCUP), every_class(LVR_RESP_LATCH)};
}

// The mirror: UV_TH 20 codes committed, 120 in the shadows, a sample 60
// codes below the reference, the overvoltage fields at their reset values
GenerationCase undervoltage_case() {
    return {LVR_FC_UV, 60, 0x00141464u, 0x00781464u, every_class(LVR_RESP_HICCUP), every_class(LVR_RESP_LATCH)};
}

// Retry for every class in both copies, with a budget of 255 restarts
// committed and 0 in the shadows. UV_TH goes from 20 to 120 codes and the
// sample reads 60 codes below the reference.
GenerationCase undervoltage_retry_case() {
    const uint32_t retry = every_class(LVR_RESP_RETRY);
    return {LVR_FC_UV, 60, 0x00140578u, 0x00780578u, retry, retry, 0x00FF0000u, 0u};
}

// The same budgets with OV_TH going from 20 to 120 codes, a sample 60 codes
// above the reference and a hold limit of 3072 cycles, which the next
// sample's release ends long before
GenerationCase overvoltage_retry_case() {
    const uint32_t retry = every_class(LVR_RESP_RETRY);
    return {LVR_FC_OV, -60, 0x00780514u, 0x00780578u, retry, retry, 0x00FF0000u, 0u, 3u};
}

// Detector rules with both held references at the DAC code, which holds
// while the rail regulates in REG
bool class_candidate(int cls, int32_t err, bool sat, uint32_t vout) {
    if (cls == LVR_FC_OV) {
        const int64_t th = LVR_FIELD_GET(vout, LVR_PROT_VOUT_OV_TH);
        return -int64_t(err) > 16 * th || (sat && err < 0 && 16 * th < 4096);
    }
    const int64_t th = LVR_FIELD_GET(vout, LVR_PROT_VOUT_UV_TH);
    return int64_t(err) - 16 * th > 0 || (sat && err >= 0 && 16 * th < 4096);
}

bool release_sample(int32_t err, bool sat, uint32_t vout) {
    const int64_t rel = LVR_FIELD_GET(vout, LVR_PROT_VOUT_OV_REL);
    return (!sat && -int64_t(err) < 16 * rel) || (sat && err > 0);
}

int class_response(uint32_t resp, int cls) {
    const int code = static_cast<int>((resp >> LVR_PROT_RESP_SHIFT(cls)) & 3u);
    return code == 3 ? LVR_RESP_LATCH : code;
}

struct RailSnap {
    uint64_t cycle;
    int state;
    bool hold, start, boundary, commit_boundary;
    uint32_t faults;
};

// Suppresses the rail's conversion that is due on the port in the placed
// cycle, so only the forced code arrives there, and records the sequencer
// in every cycle from the placement on
class GenerationWatch : public CurrentTap {
public:
    GenerationWatch(TestEnv& env, int rail) : env_(env), rail_(rail) {}
    ~GenerationWatch() override { env_.h.eadc.rails[rail_].stall = false; }
    void place(uint64_t port) {
        port_ = port;
        log.clear();
        recording_ = true;
    }
    void stop() {
        port_ = 0;
        recording_ = false;
        env_.h.eadc.rails[rail_].stall = false;
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        ErrorAdcRail& adc = env_.h.eadc.rails[rail_];
        if (port_) adc.stall = cycle + 1 + static_cast<uint64_t>(adc.latency) == port_;
        if (!recording_) return;
        const RailLevels& l = env_.h.rail_now[rail_];
        log.push_back({cycle, l.seq_state, l.hold_low, l.start, l.boundary, l.boundary && l.commit_armed,
                       l.fault_status & LVR_STATUS_FAULT_MASK});
    }
    std::vector<RailSnap> log;

private:
    TestEnv& env_;
    int rail_;
    uint64_t port_ = 0;
    bool recording_ = false;
};

// Brings the rail back to ON in REG if the last placement stopped it,
// commits the old settings, clears the fault bits and writes the new
// settings to the shadows
bool prepare_generation(TestEnv& env, int rail, const GenerationCase& g) {
    bool ok = true;
    const int state = env.h.rail_now[rail].seq_state;

    // A retry case is budgeted from RETRY_COUNT 0, and only OFF clears it
    const bool used = class_response(g.resp_old, g.cls) == LVR_RESP_RETRY &&
                      LVR_FIELD_GET(env.rail_read(rail, LVR_R_RETRY_COUNT), LVR_RETRY_COUNT_USED) != 0;
    if (state == LVR_SEQ_LATCHED || used) {
        ok &= env.enable_rail(rail, false);
        ok &= env.h.run_until([&] { return env.h.rail_now[rail].seq_state == kOff; }, used ? 1000000 : 100);
        ok &= env.enable_rail(rail, true);
    }
    if (state != kOn || used) {
        ok &= env.wait_state(rail, kOn, 1000000);
        env.h.run(40000);
    }

    ok &= env.rail_write(rail, LVR_R_PROT_VOUT, g.vout_old);
    ok &= env.rail_write(rail, LVR_R_PROT_RESP, g.resp_old);
    ok &= env.rail_write(rail, LVR_R_PROT_RETRY, g.retry_old);
    ok &= env.rail_write(rail, LVR_R_PROT_OV_HOLD, g.ov_hold);
    ok &= env.commit(rail);
    ok &= env.rail_write(rail, LVR_R_STATUS, LVR_STATUS_FAULT_MASK);
    ok &= env.rail_write(rail, LVR_R_PROT_VOUT, g.vout_new);
    ok &= env.rail_write(rail, LVR_R_PROT_RESP, g.resp_new);
    ok &= env.rail_write(rail, LVR_R_PROT_RETRY, g.retry_new);
    env.h.run(2000);
    const RailLevels& l = env.h.rail_now[rail];
    return ok && l.seq_state == kOn && (l.fault_status & LVR_STATUS_FAULT_MASK) == 0;
}

// What the specification gives for one cycle of the placement
struct RailExpect {
    bool checked = true;
    int state = kOn;
    bool hold = false, start = false;
    uint32_t faults = 0;
};

std::string outcome_text(int cls, bool fired, bool latched, bool restarted) {
    if (!fired) return latched ? "latch" : "none";
    std::string text = cls == LVR_FC_OV ? "ov" : "uv";
    return text + (latched ? "+latch" : restarted ? "+hiccup" : "+stopped");
}

// Rails at 0.75 V and 3% load in REG, with the watchdog set for the
// placements to come
void start_generation_bench(TestEnv& env, Checker& c, int placements) {
    env.h.watchdog = env.h.cycle + static_cast<uint64_t>(placements) * 400000 + 600000;
    env.reset_all();
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(20000);
}

// What one placement saw. Cycles are monitor cycles, 0 where not seen.
struct Placement {
    bool seen = false;  // prepared, placed and observed to its end
    bool new_read = false, fired = false, latched = false, waited = false, wrong = false;
    uint64_t efe_valid = 0, next_efe_valid = 0;
    uint64_t sample_boundary = 0, next_boundary = 0, applied = 0;
    uint64_t exit_cycle = 0;  // first cycle out of SHUTDOWN by the specification
    uint64_t start = 0, start_expected = 0;
    uint32_t budget = 0;  // PROT_RETRY count taken with the sample
    uint32_t used_before = 0, used_after = 0, status = 0;
    std::string seen_text;
};

// COMMIT with its access phase in cycle T + k around the port cycle T of the
// forced sample. The outcome is predicted from the cycle in which the
// commit's boundary made the new copy visible, relative to the sample's
// efe_valid, and compared cycle by cycle.
Placement place_commit(TestEnv& env, GenerationWatch& watch, const std::string& name, const GenerationCase& g,
                       int rail, int k, Checker& c) {
    Placement p;
    const uint64_t frame = ErrorAdc::kFrame;
    const std::string at = "placement T" + std::string(k < 0 ? "" : "+") + std::to_string(k) + ": ";
    if (!prepare_generation(env, rail, g)) {
        const std::string why = at + "rail not back ON under the old settings, state " +
                                std::to_string(env.h.rail_now[rail].seq_state) + " faults " +
                                hex(env.h.rail_now[rail].fault_status & LVR_STATUS_FAULT_MASK);
        env.print_figure(name, why);
        c.expect(false, why);
        return p;
    }
    p.used_before = LVR_FIELD_GET(env.rail_read(rail, LVR_R_RETRY_COUNT), LVR_RETRY_COUNT_USED);

    uint64_t port = env.h.cycle + 40;
    while (port % frame != static_cast<uint64_t>(env.h.eadc.rails[rail].arrival)) ++port;
    const uint64_t access = static_cast<uint64_t>(static_cast<int64_t>(port) + k);
    watch.place(port);
    env.h.eadc.force(port, rail, g.code);
    while (env.h.cycle + 1 < access) env.h.step();
    const uint32_t addr = LVR_RAIL_REG(rail, LVR_R_COMMIT);
    env.h.apb_setup(true, addr, LVR_COMMIT_GO_MASK, 0xF);
    env.h.step();
    const ApbResult w = env.h.apb_access();
    env.sb.apb_done(env.h.cycle, true, addr, LVR_COMMIT_GO_MASK, 0xF, w);
    c.expect(w.ok && !w.slverr && env.h.cycle == access + 1, at + "COMMIT not accepted in its access cycle");
    const uint64_t end = port + 6 * frame;
    while (env.h.cycle <= end) env.h.step();
    watch.stop();

    // The sample, the next one and the boundary that applied the commit
    const EfeRecord* sample = efe_record_from(env, rail, port);
    const EfeRecord* next = efe_record_from(env, rail, port + frame);
    const EfeRecord* before = efe_record_from(env, rail, port - frame);
    for (const RailSnap& s : watch.log)
        if (s.commit_boundary && s.cycle > access) {
            p.applied = s.cycle;
            break;
        }
    bool flagged = false;
    for (const CompRecordSeen& r : env.h.comp_log)
        if (r.rail == rail && r.commit && r.cycle == p.applied + 11) flagged = true;
    if (!sample || !next || !before || !p.applied || !flagged || sample->cycle != port + 3) {
        env.print_figure(name, at + "the forced sample, the next sample or the commit's boundary was not seen");
        c.expect(false, at + "the forced sample, the next sample or the commit's boundary was not seen");
        return p;
    }
    p.efe_valid = sample->cycle;
    p.next_efe_valid = next->cycle;
    for (const RailSnap& s : watch.log) {
        if (s.boundary && s.cycle >= p.efe_valid && !p.sample_boundary) p.sample_boundary = s.cycle;
        if (s.boundary && s.cycle >= p.next_efe_valid && !p.next_boundary) p.next_boundary = s.cycle;
    }

    // The copy read in the sample's efe_valid cycle decides it and budgets
    // its retry
    const uint64_t te = sample->cycle;
    p.new_read = p.applied + 1 <= te;
    const uint32_t vout = p.new_read ? g.vout_new : g.vout_old;
    const uint32_t resp = p.new_read ? g.resp_new : g.resp_old;
    p.budget = LVR_FIELD_GET(p.new_read ? g.retry_new : g.retry_old, LVR_PROT_RETRY_COUNT);
    const int other = g.cls == LVR_FC_OV ? LVR_FC_UV : LVR_FC_OV;
    c.expect(!class_candidate(other, sample->err, sample->sat, vout), at + "the sample is a candidate of the other class");
    const bool fires = class_candidate(g.cls, sample->err, sample->sat, vout);
    const int response = class_response(resp, g.cls);
    const bool latch = response == LVR_RESP_LATCH || (response == LVR_RESP_RETRY && p.used_before >= p.budget);

    // Expected sequencer from the placement on
    const uint64_t d = te + 2;
    const uint32_t bit = LVR_STATUS_FAULT(g.cls);
    bool released = true;
    if (fires && g.cls == LVR_FC_OV) {
        const uint32_t next_vout = p.applied + 1 <= next->cycle ? g.vout_new : g.vout_old;
        released = release_sample(next->err, next->sat, next_vout);
        p.exit_cycle = next->cycle + 3;
    } else if (fires) {
        p.exit_cycle = d + 2;
    }
    const bool restart = fires && released && !latch;
    if (restart) p.start_expected = p.exit_cycle + 1;
    auto expect_at = [&](uint64_t cycle) {
        RailExpect e;
        if (!fires || cycle <= d) return e;
        e.faults = bit;
        if (!released || cycle < p.exit_cycle) {
            e.state = kShutdown;
            e.hold = g.cls == LVR_FC_OV;
        } else if (latch) {
            e.state = LVR_SEQ_LATCHED;
        } else if (cycle == p.exit_cycle) {
            e.state = kWait;
        } else if (cycle == p.exit_cycle + 1) {
            e.state = kSoftStart;
            e.start = true;
        } else {
            e.checked = false;
        }
        return e;
    };
    std::string mismatch;
    bool restarted = false;
    for (const RailSnap& s : watch.log) {
        if (s.cycle < access) continue;
        p.fired = p.fired || (s.faults & bit);
        p.latched = p.latched || s.state == LVR_SEQ_LATCHED;
        p.waited = p.waited || s.state == kWait;
        restarted = restarted || s.start;
        if (s.start && !p.start) p.start = s.cycle;
        const RailExpect e = expect_at(s.cycle);
        if (!e.checked || !mismatch.empty()) continue;
        if (s.state != e.state || s.hold != e.hold || s.start != e.start || s.faults != e.faults) {
            char text[200];
            std::snprintf(text, sizeof text,
                          "efe_valid%+lld: state %d hold %d start %d faults 0x%X, expected %d %d %d 0x%X",
                          static_cast<long long>(s.cycle) - static_cast<long long>(te), s.state, s.hold, s.start,
                          s.faults, e.state, e.hold, e.start, e.faults);
            mismatch = text;
        }
    }

    // Capture and restart count of the event, read back after the window
    p.status = env.rail_read(rail, LVR_R_STATUS) & LVR_STATUS_FAULT_MASK;
    const uint32_t cap = env.rail_read(rail, LVR_R_CAP_VALUE(g.cls));
    const uint32_t cap_want = fires ? (LVR_CAP_VALUE_VALID_MASK | (static_cast<uint32_t>(sample->err) & 0xFFFFu)) : 0;
    p.used_after = LVR_FIELD_GET(env.rail_read(rail, LVR_R_RETRY_COUNT), LVR_RETRY_COUNT_USED);
    const uint32_t used_want = restart ? std::min(p.used_before + 1, 255u) : p.used_before;

    const std::string expected = outcome_text(g.cls, fires, fires && released && !restart, restart);
    p.seen_text = outcome_text(g.cls, p.fired, p.latched, restarted);
    char line[400];
    std::snprintf(line, sizeof line,
                  "placement T%+d commit_visible efe_valid%+lld generation %s codes %d %d %d expected %s seen %s%s", k,
                  static_cast<long long>(p.applied + 1) - static_cast<long long>(te), p.new_read ? "new" : "old",
                  before->err / 16, sample->err / 16, next->err / 16, expected.c_str(), p.seen_text.c_str(),
                  mismatch.empty() ? "" : (" (" + mismatch + ")").c_str());
    env.print_figure(name, line);
    p.wrong = !mismatch.empty() || p.status != (fires ? bit : 0u) || cap != cap_want || p.used_after != used_want;

    c.expect(sample->err == 16 * g.code && !sample->sat, at + "the forced sample was not calibrated to its code");
    c.expect(mismatch.empty(), at + "expected " + expected + ", seen " + p.seen_text + " (" + mismatch + ")");
    c.expect(p.status == (fires ? bit : 0u), at + "STATUS " + hex(p.status));
    c.expect(cap == cap_want, at + "CAP_VALUE " + hex(cap) + ", expected " + hex(cap_want));
    c.expect(p.used_after == used_want, at + "RETRY_COUNT " + std::to_string(p.used_after) + ", expected " +
                                            std::to_string(used_want));
    p.seen = true;
    return p;
}

// COMMIT placed in every cycle from T - 19 to T + 8
void generation_sweep(TestEnv& env, const std::string& name, const GenerationCase& g, int rail) {
    const int first = -19, last = 8;
    Checker c;
    if (rail >= kRails) {
        env.report(name, false, "needs the large build");
        return;
    }
    start_generation_bench(env, c, last - first + 1);
    GenerationWatch watch(env, rail);

    int old_generation = 0, new_generation = 0, latches = 0, wrong = 0, placed = 0;
    std::string summary;
    bool running = c.reason.empty();
    for (int k = first; k <= last && running; ++k) {
        const Placement p = place_commit(env, watch, name, g, rail, k, c);
        if (!p.seen) {
            running = false;
            break;
        }
        (p.new_read ? new_generation : old_generation)++;
        latches += p.latched;
        summary += (summary.empty() ? "" : " ") + std::to_string(k) + ":" + p.seen_text;
        ++placed;
        wrong += p.wrong;
    }
    env.print_figure(name, "outcomes " + summary);
    env.print_figure(name, fmt("placements %.0f new_generation %.0f old_generation %.0f latched %.0f", placed,
                               new_generation, old_generation, latches) +
                               fmt(" not_as_specified %.0f", wrong));
    c.expect(placed == last - first + 1, "the sweep ended early");
    if (c.reason.empty()) {
        c.expect(new_generation > 0 && old_generation > 0, "the sweep did not meet both generations");
        c.expect(latches == 0, "a placement latched the rail");
    }
    finish(env, name, c);
}

}  // namespace

// Overvoltage on rail 0 with OV_TH and PROT_RESP changed by a COMMIT placed
// around the sample that trips the old threshold
LVR_TEST(prot_commit_sweep_ov) { generation_sweep(env, "prot_commit_sweep_ov", overvoltage_case(), 0); }

LVR_TEST(prot_commit_sweep_ov_rail1) {
    generation_sweep(env, "prot_commit_sweep_ov_rail1", overvoltage_case(), 1);
}

// Undervoltage with UV_TH and PROT_RESP changed the same way
LVR_TEST(prot_commit_sweep_uv) { generation_sweep(env, "prot_commit_sweep_uv", undervoltage_case(), 0); }

LVR_TEST(prot_commit_sweep_uv_rail1) {
    generation_sweep(env, "prot_commit_sweep_uv_rail1", undervoltage_case(), 1);
}

// A retry that takes its budget from the commit after its event. Every
// class retries, the budget goes from 255 to 0 and RETRY_COUNT is 0, so a
// judgement with the new count would latch. The commit becomes visible
// after the sample's read cycle and before the rail leaves SHUTDOWN: at the
// undervoltage sample's own boundary, and at the boundary of the sample that
// releases an overvoltage hold. Both must restart through WAIT with
// RETRY_COUNT 1.
LVR_TEST(prot_commit_retry_budget) {
    const std::string name = "prot_commit_retry_budget";
    struct Target {
        std::string label;
        GenerationCase g;
        int k;
        bool at_release;  // the commit's boundary is the release sample's
        int rail;
    };

    // The large build puts the hold on rail 1, which is still in REG, to save
    // a second soft-start of rail 0
    const Target targets[] = {
        {"uv_sample", undervoltage_retry_case(), -4, false, 0},
        {"ov_release", overvoltage_retry_case(), 12, true, kRails - 1},
    };
    Checker c;
    start_generation_bench(env, c, 2);

    int placed = 0, restarts = 0, latches = 0;
    bool running = c.reason.empty();
    for (const Target& t : targets) {
        if (!running) break;
        GenerationWatch watch(env, t.rail);
        const Placement p = place_commit(env, watch, name, t.g, t.rail, t.k, c);
        if (!p.seen) {
            running = false;
            break;
        }
        const std::string at = t.label + ": ";
        const uint64_t boundary = t.at_release ? p.next_boundary : p.sample_boundary;
        const int64_t te = static_cast<int64_t>(p.efe_valid);
        const int64_t decision = te + 2;
        const int64_t visible = static_cast<int64_t>(p.applied) + 1;
        const int64_t exit_decision = static_cast<int64_t>(p.exit_cycle) - 1;
        auto relative = [&](uint64_t cycle) {
            return cycle ? fmt("efe_valid%+.0f", static_cast<double>(static_cast<int64_t>(cycle) - te)) : "none";
        };
        char line[400];
        std::snprintf(line, sizeof line,
                      "%s rail %d boundary %s efe_valid%+lld commit_visible D%+lld exit_decision D%+lld budget %u "
                      "retry_count %u->%u restart %s expected %s",
                      t.label.c_str(), t.rail, t.at_release ? "release" : "sample",
                      static_cast<long long>(static_cast<int64_t>(p.applied) - te),
                      static_cast<long long>(visible - decision), static_cast<long long>(exit_decision - decision),
                      p.budget, p.used_before, p.used_after, relative(p.start).c_str(),
                      relative(p.start_expected).c_str());
        env.print_figure(name, line);
        ++placed;
        restarts += p.start != 0;
        latches += p.latched;

        // The commit landed where it was aimed, after the read cycle and in
        // time for the exit from SHUTDOWN
        c.expect(boundary && p.applied == boundary, at + "the commit missed the intended boundary");
        c.expect(!p.new_read, at + "the sample read the new copy");
        c.expect(!t.at_release || visible > decision, at + "the commit was visible before the decision");
        c.expect(p.exit_cycle && visible <= exit_decision, at + "the commit was visible only after the exit");

        // Fault, wait and restart with the old budget
        c.expect(p.status == LVR_STATUS_FAULT(t.g.cls), at + "STATUS " + hex(p.status));
        c.expect(p.budget == 255 && p.used_before == 0, at + "budget or RETRY_COUNT not as set up");
        c.expect(!p.latched, at + "the rail latched");
        c.expect(p.waited, at + "the rail did not wait");
        c.expect(p.start && p.start == p.start_expected, at + "no restart in the specified cycle");
        c.expect(p.used_after == 1, at + "RETRY_COUNT " + std::to_string(p.used_after) + " after the restart");
    }
    env.print_figure(name, fmt("placements %.0f restarts %.0f latched %.0f", placed, restarts, latches));
    c.expect(placed == 2, "a placement was not seen");
    finish(env, name, c);
}
