#include "testenv.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <fstream>
#include <sstream>

#include "lvr_regs.h"

// PWM_PERIOD of 400 cycles over the 16-cycle sample period
constexpr size_t kSamplesPerPeriod = 25;

std::map<std::string, TestFunction>& test_registry() {
    static std::map<std::string, TestFunction> registry;
    return registry;
}

TestEnv::TestEnv(const std::string& build_name, uint32_t seed_value, const std::string& coef_file)
    : h(seed_value), sb(h), build(build_name), seed(seed_value) {
    h.scoreboard = &sb;
    // after the scoreboard, which may install its own transient sink
    h.transient.install();

    // boards: a memory rail on the small build, core and auxiliary rails on the large one
    if (kRails == 1) {
        board[0] = {6, 150e-9, 0.5e-3, 1.5e-3, 0.05e-3, 150.0, "small0"};
    } else {
        board[0] = {12, 120e-9, 0.3e-3, 6.0e-3, 0.03e-3, 600.0, "large0"};
        board[1] = {4, 150e-9, 0.5e-3, 3.0e-3, 0.03e-3, 160.0, "large1"};
    }

    std::ifstream in(coef_file);
    std::string line;
    while (std::getline(in, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        std::string name;
        fields >> name;
        // "<rail>.dcm" lines carry the discontinuous set of that rail
        const std::string dcm_suffix = ".dcm";
        if (name.size() > dcm_suffix.size() &&
            name.compare(name.size() - dcm_suffix.size(), dcm_suffix.size(), dcm_suffix) == 0) {
            Coefficients& c = coef_sets[name.substr(0, name.size() - dcm_suffix.size())];
            fields >> c.kp_dcm >> c.ki_dcm >> c.kd_dcm;
        } else {
            Coefficients& c = coef_sets[name];
            fields >> c.kp >> c.ki >> c.kd >> c.pole >> c.crossover_hz;
        }
    }
    for (int r = 0; r < kRails; ++r) {
        auto found = coef_sets.find(board[r].coef_name);
        if (found != coef_sets.end()) coef[r] = found->second;
    }
}

RailBoard TestEnv::core_board() {
    if (kRails == 1) return {6, 150e-9, 0.5e-3, 8.0e-3, 0.03e-3, 150.0, "core_small"};
    return {12, 120e-9, 0.3e-3, 40.0e-3, 0.01e-3, 600.0, "core_large"};
}

bool TestEnv::use_core_board(int rail) {
    RailBoard b = core_board();
    auto found = coef_sets.find(b.coef_name);
    if (found == coef_sets.end()) return false;
    board[rail] = b;
    coef[rail] = found->second;
    return true;
}

uint32_t TestEnv::rail_addr(int rail, uint32_t offset) {
    return LVR_A_RAIL_BASE + LVR_A_RAIL_STRIDE * static_cast<uint32_t>(rail) + offset;
}

uint32_t TestEnv::bank_addr(int rail, int bank, uint32_t offset) {
    return LVR_A_BANK_BASE + LVR_A_RAIL_STRIDE * static_cast<uint32_t>(rail) +
           LVR_A_BANK_STRIDE * static_cast<uint32_t>(bank) + offset;
}

uint32_t TestEnv::phase_addr(int phase, uint32_t offset) {
    return LVR_A_PHASE_BASE + LVR_A_PHASE_STRIDE * static_cast<uint32_t>(phase) + offset;
}

uint32_t TestEnv::read(uint32_t addr) { return h.apb_read(addr).rdata; }

bool TestEnv::write(uint32_t addr, uint32_t data) {
    ApbResult r = h.apb_write(addr, data);
    return r.ok && !r.slverr;
}

ApbResult TestEnv::write_raw(uint32_t addr, uint32_t data, unsigned strb) {
    return h.apb_write(addr, data, strb);
}

uint32_t TestEnv::setpoint_code(double volts) const {
    return static_cast<uint32_t>(std::lround(volts / 0.25e-3));
}

void TestEnv::reset_all(double initial_output, int reset_edges) {
    h.assert_reset_now();
    h.plant.vin = 12.0;
    for (int r = 0; r < kRails; ++r) {
        PlantRail& pr = h.plant.rails[r];
        pr.capacitance = board[r].capacitance;
        pr.esr = board[r].esr;
        pr.load_current = 0.0;
        pr.load_target = 0.0;
        pr.load_slew = 0.0;
    }
    map_phases();
    h.plant.reset_state(initial_output);
    h.eadc.reset();
    for (auto& e : h.eadc.rails) {
        e.stall = false;
        e.offset = 0;
        e.noise = 0.0;
    }
    h.iadc.reset();
    h.vadc.stall = false;
    sb.reset();
    h.limits = GuardLimits();
    h.run(static_cast<uint64_t>(reset_edges));
    h.release_reset_now();
    h.run(4);
    h.clear_logs();
    h.clear_pulse_records();
    h.violations.clear();
    reset_cycle = h.cycle;
}

void TestEnv::map_phases() {
    int p = 0;
    for (int r = 0; r < kRails; ++r) {
        for (int k = 0; k < board[r].phases && p < kPhases; ++k, ++p) {
            h.phase_rail[p] = r;
            h.plant.phases[p].rail = r;
            h.plant.phases[p].inductance = board[r].inductance;
            h.plant.phases[p].dcr = board[r].dcr;
        }
    }
}

bool TestEnv::set_phase_map(uint32_t map) {
    if (!write(LVR_A_PHASE_MAP, map)) return false;
    for (int p = 0; p < kPhases; ++p) {
        int r = static_cast<int>((map >> p) & 1u);
        h.phase_rail[p] = r;
        h.plant.phases[p].rail = r;
        h.plant.phases[p].inductance = board[r].inductance;
        h.plant.phases[p].dcr = board[r].dcr;
    }
    return true;
}

bool TestEnv::load_coefficients(int rail) {
    // bank 0 is active after reset, so the set goes into bank 1 and is swapped in
    int active = static_cast<int>(LVR_FIELD_GET(rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_ACTIVE_BANK));
    int target = active ^ 1;
    const Coefficients& c = coef[rail];
    bool ok = true;
    ok &= write(bank_addr(rail, target, LVR_B_KP), static_cast<uint32_t>(c.kp) & LVR_COEF_MASK);
    ok &= write(bank_addr(rail, target, LVR_B_KI), static_cast<uint32_t>(c.ki) & LVR_COEF_MASK);
    ok &= write(bank_addr(rail, target, LVR_B_KD), static_cast<uint32_t>(c.kd) & LVR_COEF_MASK);
    ok &= write(bank_addr(rail, target, LVR_B_POLE), c.pole);
    ok &= write(bank_addr(rail, target, LVR_B_KP_DCM), static_cast<uint32_t>(c.kp_dcm) & LVR_COEF_MASK);
    ok &= write(bank_addr(rail, target, LVR_B_KI_DCM), static_cast<uint32_t>(c.ki_dcm) & LVR_COEF_MASK);
    ok &= write(bank_addr(rail, target, LVR_B_KD_DCM), static_cast<uint32_t>(c.kd_dcm) & LVR_COEF_MASK);
    ok &= write(rail_addr(rail, LVR_R_BANK_CTRL), LVR_BANK_CTRL_SWAP_MASK);
    uint64_t limit = h.cycle + 4000;
    while (h.cycle < limit) {
        uint32_t status = rail_read(rail, LVR_R_RAIL_STATUS);
        if (!LVR_FIELD_GET(status, LVR_RAIL_STATUS_SWAP_PENDING) &&
            LVR_FIELD_GET(status, LVR_RAIL_STATUS_ACTIVE_BANK) == static_cast<uint32_t>(target))
            return ok;
    }
    return false;
}

bool TestEnv::commit(int rail, uint64_t limit) {
    if (!rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK)) return false;
    uint64_t end = h.cycle + limit;
    while (h.cycle < end)
        if (!LVR_FIELD_GET(rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_COMMIT_PENDING)) return true;
    return false;
}

bool TestEnv::configure_rail(int rail, double setpoint, uint32_t ss_slew) {
    bool ok = true;
    ok &= rail_write(rail, LVR_R_REF_SETPOINT, setpoint_code(setpoint));
    ok &= rail_write(rail, LVR_R_REF_SS_SLEW, ss_slew);
    return ok && commit(rail);
}

bool TestEnv::set_output_capacitance(int rail) {
    const RailBoard& b = board[rail];
    uint32_t value = LVR_FIELD_SET(LVR_NLT_COUT_VALUE, static_cast<uint32_t>(std::lround(b.capacitance / 10e-6)));
    value |= LVR_FIELD_SET(LVR_NLT_COUT_TAU, static_cast<uint32_t>(std::lround(b.capacitance * b.esr * 1e9)));
    return write(LVR_TRANS_REG(rail, LVR_T_NLT_COUT), value);
}

bool TestEnv::enable_rail(int rail, bool on) { return rail_write(rail, LVR_R_RAIL_CTRL, on ? LVR_RAIL_CTRL_EN_MASK : 0u); }

bool TestEnv::wait_state(int rail, int state, uint64_t limit) {
    // a latched rail never gets there by itself
    h.run_until([&] {
        return h.rail_now[rail].seq_state == state ||
               (state != LVR_SEQ_LATCHED && h.rail_now[rail].seq_state == LVR_SEQ_LATCHED);
    }, limit);
    return h.rail_now[rail].seq_state == state;
}

void TestEnv::set_load(int rail, double fraction, double amps_per_us) {
    h.plant.rails[rail].load_target = fraction * board[rail].full_load;
    h.plant.rails[rail].load_slew = amps_per_us * 1e6;
}

bool TestEnv::wait_load() {
    return h.run_until([&] {
        for (int r = 0; r < kRails; ++r)
            if (h.plant.rails[r].load_current != h.plant.rails[r].load_target) return false;
        return true;
    }, 2000000);
}

// The diode-emulation hand-over at the end of soft-start is gentlest at a
// light load that depends on the board and the setpoint. These values were
// found by running the target 1 points of each build.
double TestEnv::default_start_load(double setpoint) const {
    if (kRails == 1) return setpoint > 0.8 ? 0.10 : 0.03;
    return setpoint < 0.6 ? 0.01 : 0.03;
}

bool TestEnv::start_rails(double setpoint, double load_fraction, uint32_t ss_slew,
                          double amps_per_us) {
    bool ok = true;
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(h.phase_rail[p]) << p;
        ok &= set_phase_map(map);
    }
    for (int r = 0; r < kRails; ++r) {
        ok &= load_coefficients(r);
        ok &= set_output_capacitance(r);
        ok &= configure_rail(r, setpoint, ss_slew);
        set_load(r, start_load >= 0.0 ? start_load : default_start_load(setpoint));
    }
    for (int r = 0; r < kRails; ++r) ok &= enable_rail(r, true);
    for (int r = 0; r < kRails; ++r) ok &= wait_state(r, 2, 1000000);
    // let the hand-over at the end of soft-start settle before loading
    h.run(40000);
    for (int r = 0; r < kRails; ++r) set_load(r, load_fraction, amps_per_us);
    ok &= wait_load();
    for (int r = 0; r < kRails; ++r) ok &= h.rail_now[r].seq_state == 2;
    return ok;
}

TestEnv::Window TestEnv::measure(int rail, uint64_t cycles) {
    Window w;
    h.plant.clear_averages();
    size_t first_code = h.eadc_code_sent[rail].size();
    size_t first_comp = h.comp_log.size();
    sb.clear_sums();
    w.dac_min = w.dac_max = h.dac(rail);
    double vmin = 1e9, vmax = -1e9;
    for (uint64_t k = 0; k < cycles; ++k) {
        h.step();
        uint32_t d = h.dac(rail);
        w.dac_min = std::min(w.dac_min, d);
        w.dac_max = std::max(w.dac_max, d);
        vmin = std::min(vmin, h.plant.rails[rail].output);
        vmax = std::max(vmax, h.plant.rails[rail].output);
    }
    w.mean = h.plant.average_output(rail);
    w.min = vmin;
    w.max = vmax;

    std::vector<double> codes;
    for (size_t k = first_code; k < h.eadc_code_sent[rail].size(); ++k)
        codes.push_back(h.eadc_code_sent[rail][k]);
    w.samples = codes.size();
    if (!codes.empty()) {
        w.code_min = static_cast<int>(*std::min_element(codes.begin(), codes.end()));
        w.code_max = static_cast<int>(*std::max_element(codes.begin(), codes.end()));
        // Whole switching periods only, so the ripple's harmonics fall on
        // exact bins and can be told apart from a loop oscillation.
        const size_t per_period = kSamplesPerPeriod;
        size_t n = codes.size() / per_period * per_period;
        codes.erase(codes.begin(), codes.end() - static_cast<long>(n));
        size_t periods = n / per_period;
        double mean = 0.0;
        for (double c : codes) mean += c;
        mean /= static_cast<double>(n);
        for (size_t f = 1; f <= n / 2; ++f) {
            std::complex<double> sum = 0.0;
            for (size_t k = 0; k < n; ++k)
                sum += (codes[k] - mean) *
                       std::polar(1.0, -2.0 * M_PI * static_cast<double>(f * k) / static_cast<double>(n));
            double amplitude = 2.0 * std::abs(sum) / static_cast<double>(n);
            if (f % periods == 0)
                w.ripple_peak = std::max(w.ripple_peak, amplitude);
            else
                w.spectrum_peak = std::max(w.spectrum_peak, amplitude);
        }
    }
    uint32_t umin = 0xFFFFFFFF, umax = 0;
    for (size_t k = first_comp; k < h.comp_log.size(); ++k) {
        const CompRecordSeen& c = h.comp_log[k];
        if (c.rail != rail || !c.run) continue;
        umin = std::min(umin, c.u);
        umax = std::max(umax, c.u);
    }
    if (umax >= umin) w.u_span = static_cast<double>(umax - umin);

    if (sb.sum_pulses[rail]) {
        double n = static_cast<double>(sb.sum_pulses[rail]);
        w.mean_command = sb.sum_latched[rail] / n;
        w.mean_applied = sb.sum_applied[rail] / n;
    }
    return w;
}

TestEnv::StepFigures TestEnv::step_figures(const std::vector<float>& trace, size_t step,
                                           size_t before_cycles, size_t final_cycles,
                                           const std::vector<size_t>& handbacks) {
    StepFigures f;
    if (trace.size() < step + final_cycles || step < before_cycles || final_cycles == 0) {
        f.bumpless = false;
        return f;
    }
    double sum = 0.0;
    for (size_t k = step - before_cycles; k < step; ++k) sum += trace[k];
    f.before = before_cycles ? sum / static_cast<double>(before_cycles) : trace[step];
    sum = 0.0;
    for (size_t k = trace.size() - final_cycles; k < trace.size(); ++k) sum += trace[k];
    f.final = sum / static_cast<double>(final_cycles);

    size_t last_out = step;
    for (size_t k = step; k < trace.size(); ++k) {
        f.peak_deviation = std::max(f.peak_deviation, std::fabs(trace[k] - f.before));
        if (std::fabs(trace[k] - f.final) > 1e-3) last_out = k;
    }
    f.recovery_us = static_cast<double>(last_out - step) * 2.5e-3;

    // suffix maximum of the distance from the final value
    std::vector<float> suffix(trace.size() + 1, 0.0f);
    for (size_t k = trace.size(); k-- > step;)
        suffix[k] = std::max(suffix[k + 1], static_cast<float>(std::fabs(trace[k] - f.final)));
    f.margin_mv = 1e9;
    for (size_t h : handbacks) {
        if (h < step || h >= trace.size()) continue;
        ++f.handbacks;
        double at = std::fabs(trace[h] - f.final);
        double after = suffix[h];
        double margin = (at + 1e-3 - after) * 1e3;
        if (margin < f.margin_mv) {
            f.margin_mv = margin;
            f.handback_mv = at * 1e3;
            f.after_mv = after * 1e3;
        }
        if (after > at + 1e-3) f.bumpless = false;
    }
    if (!f.handbacks) f.margin_mv = 0.0;
    return f;
}

bool TestEnv::invariants_ok(std::string& reason) {
    h.check_duty_windows();
    sb.finish();
    if (!h.violations.empty()) {
        reason = "pin check: " + h.violations.front() + " (" + std::to_string(h.violations.size()) +
                 " in all)";
        return false;
    }
    if (!sb.errors.empty()) {
        reason = "scoreboard: " + sb.errors.front() + " (" + std::to_string(sb.counts.mismatches) +
                 " in all)";
        return false;
    }
    return true;
}

void TestEnv::print_figure(const std::string& test, const std::string& text) {
    std::printf("FIGURE %s%s %s\n", prefix.c_str(), test.c_str(), text.c_str());
}

void TestEnv::report(const std::string& test, bool pass, const std::string& reason) {
    for (const auto& v : h.violations) std::printf("  violation: %s\n", v.c_str());
    for (const auto& e : sb.errors) std::printf("  mismatch: %s\n", e.c_str());
    std::printf("  checked: %llu efe, %llu comp, %llu ff, %llu dac, %llu pulse (%llu predicted), %llu apb records\n",
                static_cast<unsigned long long>(sb.counts.efe),
                static_cast<unsigned long long>(sb.counts.comp),
                static_cast<unsigned long long>(sb.counts.ff),
                static_cast<unsigned long long>(sb.counts.dac),
                static_cast<unsigned long long>(sb.counts.pulses),
                static_cast<unsigned long long>(sb.counts.pulses_predicted),
                static_cast<unsigned long long>(sb.counts.apb));
    if (pass)
        std::printf("RESULT %s%s PASS\n", prefix.c_str(), test.c_str());
    else
        std::printf("RESULT %s%s FAIL %s\n", prefix.c_str(), test.c_str(), reason.c_str());
    std::fflush(stdout);
}
