// Current sense, balance and overcurrent on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOff = LVR_SEQ_OFF;
constexpr int kOn = LVR_SEQ_ON;
constexpr int kShutdown = LVR_SEQ_SHUTDOWN;
constexpr int kWait = LVR_SEQ_WAIT;
constexpr int kLatched = LVR_SEQ_LATCHED;
constexpr double kAmpsPerLsb = 62.5e-3 / 16.0;
constexpr double kCycleSeconds = 2.5e-9;
// Target 4 binds every current the block reports to the plant: 0.5% of full scale
constexpr double kCurrentAccuracy = 0.005;
// Target 3: every phase within 2% of per-phase full scale of the mean in 200 us
constexpr double kBalanceBand = 0.02;
constexpr double kBalanceTime = 200e-6;
// load ramps the linear loop follows inside the default protection window
constexpr double kLoadRamp = 1.0;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0) {
    char text[256];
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
    const CurrentCounts& n = env.sb.current.counts;
    env.print_figure(test, fmt("isn_records %.0f samples %.0f retirements %.0f trim_updates %.0f oc_events %.0f",
                               static_cast<double>(n.records_checked), static_cast<double>(n.samples),
                               static_cast<double>(n.retirements), static_cast<double>(n.trim_updates),
                               static_cast<double>(n.oc_events)));
    if (n.records_checked == 0) c.expect(false, "no current record was checked");
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    env.report(test, c.reason.empty(), c.reason);
}

std::vector<int> phases_of(TestEnv& env, int rail) {
    std::vector<int> list;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) list.push_back(p);
    return list;
}

double phase_full_scale(TestEnv& env, int rail) { return env.board[rail].full_load / env.board[rail].phases; }

// Shadow write and commit of one rail register
bool commit_rail(TestEnv& env, int rail, uint32_t offset, uint32_t value) {
    return env.rail_write(rail, offset, value) && env.commit(rail);
}

uint32_t responses(int cls, uint32_t resp) {
    return (resp << LVR_PROT_RESP_SHIFT(cls)) & LVR_PROT_RESP_MASK(cls);
}

uint32_t amps_code(double amps) { return static_cast<uint32_t>(std::lround(amps / kAmpsPerLsb)); }

// ---------------------------------------------------------------------------
// Reported currents against the plant over a window

struct Match {
    double worst_phase = 0.0;  // fraction of per-phase full scale
    double worst_rail = 0.0;   // fraction of the rail's full scale
    double total_isn[kRails] = {}, total_plant[kRails] = {};
    int stale = 0;
};

Match match_plant(TestEnv& env, const std::string& test, const std::string& label, uint64_t cycles, Checker& c) {
    Match m;
    std::vector<double> phase_sum(kPhases, 0.0);
    std::vector<double> total_sum(kRails, 0.0);
    std::vector<size_t> pulses_before(kPhases);
    for (int p = 0; p < kPhases; ++p) pulses_before[p] = env.h.pulses[p].size();
    Plant::Snapshot a = env.h.plant.snapshot();
    for (uint64_t k = 0; k < cycles; ++k) {
        env.h.step();
        for (int p = 0; p < kPhases; ++p) phase_sum[p] += static_cast<double>(env.sb.current.phase[p].phase_i);
        for (int r = 0; r < kRails; ++r) total_sum[r] += static_cast<double>(env.sb.current.rail[r].total);
    }
    Plant::Snapshot b = env.h.plant.snapshot();
    for (int r = 0; r < kRails; ++r) {
        double plant_total = 0.0;
        int switching = 0;
        for (int p : phases_of(env, r)) {
            double plant = Plant::mean_current(a, b, p);
            double isn = phase_sum[p] / static_cast<double>(cycles) * kAmpsPerLsb;
            plant_total += plant;
            bool pulsed = env.h.pulses[p].size() > pulses_before[p];
            switching += pulsed;
            m.worst_phase = std::max(m.worst_phase, std::fabs(isn - plant) / phase_full_scale(env, r));
            if (!pulsed && env.sb.current.phase[p].phase_i != 0) ++m.stale;
        }
        double isn_total = total_sum[r] / static_cast<double>(cycles) * kAmpsPerLsb;
        m.total_isn[r] = isn_total;
        m.total_plant[r] = plant_total;
        double err = std::fabs(isn_total - plant_total) / env.board[r].full_load;
        m.worst_rail = std::max(m.worst_rail, err);
        uint32_t count = env.sb.current.rail[r].count;
        env.print_figure(test, label + fmt(" rail %.0f isn_total_a %.3f plant_a %.3f error_pct_fs %.3f count %.0f", r,
                                           isn_total, plant_total, err * 100.0, count) +
                                   fmt(" switching %.0f", switching));
        c.expect(err <= kCurrentAccuracy, label + fmt(": rail %.0f total off the plant by %.3f%% of full scale", r,
                                                      err * 100.0));
        c.expect(count == static_cast<uint32_t>(switching),
                 label + fmt(": rail %.0f counts %.0f phases, %.0f switch", r, count, switching));
    }
    env.print_figure(test, label + fmt(" worst_phase_error_pct_fs %.3f stale_phases %.0f", m.worst_phase * 100.0,
                                       m.stale));
    c.expect(m.worst_phase <= kCurrentAccuracy,
             label + fmt(": a phase current off the plant by %.3f%% of its full scale", m.worst_phase * 100.0));
    c.expect(m.stale == 0, label + ": a phase that does not switch holds a current");
    return m;
}

// ---------------------------------------------------------------------------
// Target 3

// Each phase of each rail gets +10% or -10% DCR, both signs on every rail
std::vector<double> mismatch_pattern(TestEnv& env, uint32_t seed) {
    std::mt19937 rng(seed);
    std::vector<double> scale(kPhases, 1.0);
    for (int r = 0; r < kRails; ++r) {
        std::vector<int> list = phases_of(env, r);
        bool plus = false, minus = false;
        for (int p : list) {
            scale[p] = (rng() & 1) ? 1.1 : 0.9;
            plus = plus || scale[p] > 1.0;
            minus = minus || scale[p] < 1.0;
        }
        if (!plus) scale[list.front()] = 1.1;
        if (!minus) scale[list.back()] = 0.9;
    }
    return scale;
}

// Worst distance of a phase from its rail's mean over one window, in
// per-phase full scale
double imbalance(TestEnv& env, int rail, const Plant::Snapshot& a, const Plant::Snapshot& b) {
    std::vector<int> list = phases_of(env, rail);
    double mean = 0.0;
    for (int p : list) mean += Plant::mean_current(a, b, p);
    mean /= static_cast<double>(list.size());
    double worst = 0.0;
    for (int p : list) worst = std::max(worst, std::fabs(Plant::mean_current(a, b, p) - mean));
    return worst / phase_full_scale(env, rail);
}

void target3(TestEnv& env, const std::string& name, uint32_t seed, double load) {
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    // balance off while the mismatch settles, so the start of balancing is known
    for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_BAL_CTRL, LVR_RST_BAL_CTRL & ~LVR_BAL_CTRL_EN_MASK);
    c.expect(env.start_rails(0.75, load, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    std::vector<double> scale = mismatch_pattern(env, seed);
    std::string pattern;
    for (int p = 0; p < kPhases; ++p) {
        env.h.plant.phases[p].dcr = env.board[env.h.phase_rail[p]].dcr * scale[p];
        pattern += scale[p] > 1.0 ? '+' : '-';
    }
    env.h.run(120000);
    std::vector<double> before(kRails);
    {
        Plant::Snapshot a = env.h.plant.snapshot();
        env.h.run(8000);
        Plant::Snapshot b = env.h.plant.snapshot();
        for (int r = 0; r < kRails; ++r) before[r] = imbalance(env, r, a, b);
    }

    std::vector<uint64_t> start(kRails);
    for (int r = 0; r < kRails; ++r) {
        c.expect(commit_rail(env, r, LVR_R_BAL_CTRL, LVR_RST_BAL_CTRL), "BAL_CTRL commit refused");
        start[r] = env.h.cycle;
    }

    // one switching period per window, for 300 us
    const uint64_t window = env.h.rail_now[0].period ? env.h.rail_now[0].period : 400;
    std::vector<double> last_bad(kRails, 0.0), worst_after(kRails, 0.0);
    std::vector<int64_t> trim_min(kPhases, 0), trim_max(kPhases, 0);
    const uint64_t end = env.h.cycle + 120000;
    while (env.h.cycle < end) {
        Plant::Snapshot a = env.h.plant.snapshot();
        env.h.run(window);
        Plant::Snapshot b = env.h.plant.snapshot();
        for (int r = 0; r < kRails; ++r) {
            double t = static_cast<double>(env.h.cycle - start[r]) * kCycleSeconds;
            double w = imbalance(env, r, a, b);
            if (w > kBalanceBand) last_bad[r] = t;
            if (t > kBalanceTime) worst_after[r] = std::max(worst_after[r], w);
        }
        for (int p = 0; p < kPhases; ++p) {
            trim_min[p] = std::min(trim_min[p], env.sb.current.phase[p].trim);
            trim_max[p] = std::max(trim_max[p], env.sb.current.phase[p].trim);
        }
    }
    for (int r = 0; r < kRails; ++r) {
        int64_t lo = 0, hi = 0;
        for (int p : phases_of(env, r)) {
            lo = std::min(lo, trim_min[p]);
            hi = std::max(hi, trim_max[p]);
        }
        env.print_figure(name, "pattern " + pattern +
                                   fmt(" rail %.0f load_pct %.0f imbalance_before_pct_fs %.3f settle_us %.1f", r,
                                       load * 100.0, before[r] * 100.0, last_bad[r] * 1e6) +
                                   fmt(" worst_after_200us_pct_fs %.3f trim_min %.0f trim_max %.0f", worst_after[r] * 100.0,
                                       static_cast<double>(lo), static_cast<double>(hi)));
        c.expect(last_bad[r] <= kBalanceTime,
                 fmt("rail %.0f outside 2%% of full scale until %.1f us after balancing started", r, last_bad[r] * 1e6));
        c.expect(env.h.rail_now[r].seq_state == kOn, "rail left ON");
    }
    finish(env, name, c);
}

struct Target3Registrar {
    Target3Registrar() {
        const uint32_t seeds[] = {11, 12, 13};
        const int loads[] = {10, 100};
        for (uint32_t s : seeds)
            for (int l : loads) {
                char name[64];
                std::snprintf(name, sizeof name, "target3_p%u_l%03d", s, l);
                std::string n = name;
                test_registry()[n] = [n, s, l](TestEnv& env) { target3(env, n, s, l / 100.0); };
            }
    }
} target3_registrar;

// Delays the error samples of every rail by `delay` cycles, each rail from
// its next conversion on, so that the rails keep their distance. Each
// change is made in the cycle before that rail's conversion would start, so
// no sample comes early.
void delay_error_samples(TestEnv& env, int delay, const std::function<void()>& step) {
    const int frame = ErrorAdc::kFrame;
    std::vector<bool> moved(kRails, false);
    for (int done = 0; done < kRails;) {
        for (int r = 0; r < kRails; ++r) {
            ErrorAdcRail& adc = env.h.eadc.rails[r];
            const int start = ((adc.arrival - adc.latency) % frame + frame) % frame;
            if (!moved[r] && static_cast<int>(env.h.cycle % frame) == (start + frame - 1) % frame) {
                adc.arrival = (adc.arrival + delay) % frame;
                moved[r] = true;
                ++done;
            }
        }
        if (done < kRails) step();
    }
}

// Balancing is switched on by one commit that also takes KP from 255 to 16
// and BAL_LIMIT from 2047 to 16. On each rail the commit lands 1 to 10
// cycles after a record chosen in advance, so the landings from 3 to 8
// fall between the record's reads of the gains and of EN.
LVR_TEST(bal_commit_generation) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    const uint32_t wide = (LVR_RST_BAL_CTRL & ~(LVR_BAL_CTRL_EN_MASK | LVR_BAL_CTRL_KP_MASK)) |
                          LVR_FIELD_SET(LVR_BAL_CTRL_KP, 255u);
    const uint32_t wide_limit = 2047, narrow_limit = 16;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_BAL_CTRL, wide);
        env.rail_write(r, LVR_R_BAL_LIMIT, wide_limit);
    }
    c.expect(env.start_rails(0.75, 0.5, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    std::vector<double> scale = mismatch_pattern(env, 11);
    for (int p = 0; p < kPhases; ++p) env.h.plant.phases[p].dcr = env.board[env.h.phase_rail[p]].dcr * scale[p];

    // every bal_trim, every cycle
    int64_t worst = 0, largest_on = 0, largest_round = 0;
    uint64_t worst_at = 0;
    int worst_phase = 0;
    bool on = false;
    auto step = [&] {
        env.h.step();
        for (int p = 0; p < kPhases; ++p) {
            const int64_t t = std::abs(env.sb.current.phase[p].trim);
            if (t > worst) {
                worst = t;
                worst_at = env.h.cycle - 1;
                worst_phase = p;
            }
            if (on) largest_on = std::max(largest_on, t);
            largest_round = std::max(largest_round, t);
        }
    };
    auto run = [&](uint64_t cycles) {
        for (uint64_t k = 0; k < cycles; ++k) step();
    };
    // COMMIT, then steps until the rail has taken it
    auto commit = [&](int rail) {
        bool ok = env.rail_write(rail, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
        bool armed = env.h.rail_now[rail].commit_armed;
        for (int k = 0; k < 200 && ok; ++k) {
            if (armed && !env.h.rail_now[rail].commit_armed) return true;
            armed = armed || env.h.rail_now[rail].commit_armed;
            step();
        }
        return false;
    };
    run(40000);

    const int kLandings = 10;
    for (int r = 0; r < kRails; ++r) {
        const std::vector<int> list = phases_of(env, r);
        const uint64_t period = env.h.rail_now[r].period;
        int straddled = 0, aimed = 0;
        std::string landed;
        for (int d = 1; d <= kLandings; ++d) {
            // the wide generation, balancing off, until every trim is cleared
            bool ok = env.rail_write(r, LVR_R_BAL_CTRL, wide) && env.rail_write(r, LVR_R_BAL_LIMIT, wide_limit);
            ok = ok && commit(r);
            on = false;
            run(2 * period);
            ok = ok && env.rail_write(r, LVR_R_BAL_CTRL, LVR_RST_BAL_CTRL) &&
                 env.rail_write(r, LVR_R_BAL_LIMIT, narrow_limit);
            c.expect(ok, "BAL_CTRL, BAL_LIMIT or COMMIT write refused");

            // a record of the next period but one, and the boundary the commit must take
            const int phase = list[static_cast<size_t>(d - 1) % list.size()];
            uint64_t record = 0;
            for (auto it = env.sb.current.records.rbegin(); it != env.sb.current.records.rend(); ++it)
                if (it->rail == r && it->phase == phase && !it->retire) {
                    record = it->cycle;
                    break;
                }
            c.expect(record != 0, "no current record of the chosen phase");
            while (record < env.h.cycle + 2 * period) record += period;
            const uint64_t target = record + static_cast<uint64_t>(d) - 1;
            const int delay = static_cast<int>((target - env.h.boundary_log[r].back()) % ErrorAdc::kFrame);
            if (delay) delay_error_samples(env, delay, step);
            while (env.h.cycle + 4 < target) step();
            const uint64_t access = env.h.cycle + 1;
            on = true;
            largest_round = 0;
            c.expect(commit(r), "commit not applied");
            run(3 * period);

            // where it landed against every record of the rail
            uint64_t boundary = 0;
            for (uint64_t b : env.h.boundary_log[r])
                if (b > access) {
                    boundary = b;
                    break;
                }
            const uint64_t landing = boundary + 1;
            bool straddle = false;
            for (const IsnRecordSeen& rec : env.sb.current.records)
                if (rec.rail == r && !rec.retire && rec.cycle + 2 < landing && landing <= rec.cycle + 8) straddle = true;
            straddled += straddle;
            bool on_target = false;
            for (const IsnRecordSeen& rec : env.sb.current.records)
                if (rec.rail == r && rec.phase == phase && landing == rec.cycle + static_cast<uint64_t>(d))
                    on_target = true;
            aimed += on_target;
            landed += " " + std::to_string(static_cast<long long>(landing) - static_cast<long long>(record)) + ":" +
                      std::to_string(static_cast<long long>(largest_round));
            c.expect(env.h.rail_now[r].seq_state == kOn, fmt("rail %.0f left ON", r));
        }
        env.print_figure("bal_commit_generation",
                         fmt("rail %.0f landings %.0f on_target %.0f straddling %.0f", r, kLandings, aimed, straddled) +
                             " landing_minus_record:largest_trim" + landed);
        // landings 3 to 8 each straddle the record they aim at
        c.expect(straddled >= 6, fmt("rail %.0f: only %.0f of the landings fell inside a record", r, straddled));
    }
    env.print_figure("bal_commit_generation", fmt("largest_trim %.0f phase %.0f cycle %.0f largest_trim_on %.0f",
                                                  static_cast<double>(worst), worst_phase,
                                                  static_cast<double>(worst_at), static_cast<double>(largest_on)));
    c.expect(worst <= static_cast<int64_t>(narrow_limit),
             fmt("bal_trim[%.0f] reached %.0f in cycle %.0f, above BAL_LIMIT 16", worst_phase,
                 static_cast<double>(worst), static_cast<double>(worst_at)));
    c.expect(largest_on > 0, "balancing wrote no trim");
    finish(env, "bal_commit_generation", c);
}

// ---------------------------------------------------------------------------
// Diode emulation: every sample's period average against the plant

struct Arrival {
    uint64_t strobe = 0;
    int phase = 0;
};

void diode_emulation(TestEnv& env, const std::string& name, bool synchronous) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    env.h.plant.synchronous_de = synchronous;
    for (int r = 0; r < kRails; ++r) {
        env.rail_write(r, LVR_R_PWM_CTRL, LVR_RST_PWM_CTRL | LVR_PWM_CTRL_DE_MASK);
        if (synchronous) env.rail_write(r, LVR_R_ISN_CTRL, LVR_RST_ISN_CTRL & ~LVR_ISN_CTRL_VF_MASK);
    }
    c.expect(env.start_rails(0.75, 0.02, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(40000);

    std::map<uint64_t, Arrival> arrivals;
    size_t first = env.sb.current.records.size();
    for (int k = 0; k < 80000; ++k) {
        env.h.step();
        if (env.h.iadc.have_last && !env.h.iadc.last.injected)
            arrivals[env.h.iadc.last.cycle] = {env.h.iadc.last.strobe_cycle, env.h.iadc.last.phase};
    }
    env.h.run(2000);  // the plant's next rise closes the last periods

    double worst = 0.0, worst_plain = 0.0, sum_err = 0.0;
    int n = 0, skipped = 0;
    for (size_t k = first; k < env.sb.current.records.size(); ++k) {
        const IsnRecordSeen& rec = env.sb.current.records[k];
        if (rec.retire || !rec.de) continue;
        auto it = arrivals.find(rec.cycle - lvr::kIsnRecordLatency);
        if (it == arrivals.end() || it->second.phase != rec.phase) {
            ++skipped;
            continue;
        }
        double plant = 0.0;
        if (!env.h.plant.period_average(rec.phase, static_cast<double>(it->second.strobe) * kCycleSeconds, plant)) {
            ++skipped;
            continue;
        }
        int r = env.h.phase_rail[rec.phase];
        double fs = phase_full_scale(env, r);
        double err = (static_cast<double>(rec.avg) * kAmpsPerLsb - plant) / fs;
        // the same sample scaled by d Vin / Vout alone, for comparison
        double vin = env.h.rail_now[r].vin * 5e-3;
        double vout = env.h.rail_now[r].dac * 0.25e-3;
        double plain = std::min(1.0, rec.duty / 65536.0 * vin / vout) * rec.mid * kAmpsPerLsb;
        worst = std::max(worst, std::fabs(err));
        worst_plain = std::max(worst_plain, std::fabs(plain - plant) / fs);
        sum_err += err;
        ++n;
    }
    env.print_figure(name, fmt("de_samples %.0f unmatched %.0f worst_error_pct_fs %.3f mean_error_pct_fs %.4f", n,
                               skipped, worst * 100.0, n ? sum_err / n * 100.0 : 0.0) +
                               fmt(" without_vf_worst_pct_fs %.3f", worst_plain * 100.0));
    c.expect(n >= 100, "fewer than 100 diode-emulation samples");
    c.expect(worst <= kCurrentAccuracy, fmt("a diode-emulation sample off the plant by %.3f%% of full scale", worst * 100.0));
    finish(env, name, c);
}

}  // namespace

LVR_TEST(isn_de_body_diode) { diode_emulation(env, "isn_de_body_diode", false); }
LVR_TEST(isn_de_synchronous) { diode_emulation(env, "isn_de_synchronous", true); }

// ---------------------------------------------------------------------------
// Shed, fault and re-add across load steps

namespace {

// The phase that each rail sheds, and the phase that the fault is injected on
int shed_phase(TestEnv& env, int rail) { return phases_of(env, rail).back(); }

bool wait_rail(TestEnv& env, int rail, int state, uint64_t limit) { return env.wait_state(rail, state, limit); }

}  // namespace

LVR_TEST(isn_shed_fault_readd) {
    const std::string name = "isn_shed_fault_readd";
    env.h.watchdog = env.h.cycle + 4000000;
    env.reset_all();
    Checker c;
    // The fault's response and wait are the settings this test is about
    env.rail_write(0, LVR_R_PROT_RESP, responses(LVR_FC_PHASE_OC, LVR_RESP_HICCUP));
    env.rail_write(0, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 1) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    c.expect(env.start_rails(0.75, 0.5, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(20000);
    match_plant(env, name, "all_phases_50pct", 8000, c);

    // shed one phase per rail, then step the load down
    uint32_t enabled = LVR_RST_PHASE_EN;
    for (int r = 0; r < kRails; ++r) enabled &= ~(1u << shed_phase(env, r));
    c.expect(env.write(LVR_A_PHASE_EN, enabled), "PHASE_EN write refused");
    env.h.run(20000);
    match_plant(env, name, "shed_50pct", 8000, c);
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.2, kLoadRamp);
    env.wait_load();
    env.h.run(40000);
    match_plant(env, name, "shed_20pct", 8000, c);

    // a power stage reporting overcurrent on rail 0's first phase
    const int victim = phases_of(env, 0).front();
    env.h.iadc.set_error(victim, 1023);
    bool tripped = env.h.run_until([&] { return env.h.rail_now[0].seq_state != kOn; }, 20000);
    c.expect(tripped, "injected overcurrent did not stop rail 0");
    env.h.iadc.set_error(victim, 0);
    c.expect(wait_rail(env, 0, kWait, 2000), "rail 0 did not wait after the phase fault");
    env.h.run(200);
    {
        uint32_t status = env.rail_read(0, LVR_R_STATUS);
        uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_PHASE_OC));
        env.print_figure(name, fmt("fault phase %.0f capture_phase %.0f capture_a %.3f total_in_wait %.0f count_in_wait %.0f",
                                   victim, LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE),
                                   static_cast<int16_t>(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE)) * kAmpsPerLsb,
                                   static_cast<double>(env.sb.current.rail[0].total), env.sb.current.rail[0].count));
        c.expect(status & LVR_STATUS_FAULT(LVR_FC_PHASE_OC), "phase overcurrent not in STATUS");
        c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE) == static_cast<uint32_t>(victim), "capture names another phase");
        c.expect(env.sb.current.rail[0].total == 0 && env.sb.current.rail[0].count == 0,
                 "rail 0 total holds a current while the rail waits");
        for (int p : phases_of(env, 0))
            c.expect(env.sb.current.phase[p].phase_i == 0, "a phase of the stopped rail holds a current");
    }
    c.expect(wait_rail(env, 0, kOn, 600000), "rail 0 did not restart after the fault");
    env.rail_write(0, LVR_R_STATUS, LVR_STATUS_FAULT(LVR_FC_PHASE_OC));
    env.h.run(40000);
    match_plant(env, name, "after_fault_20pct", 8000, c);

    // re-add every phase and step the load up
    c.expect(env.write(LVR_A_PHASE_EN, LVR_RST_PHASE_EN), "PHASE_EN write refused");
    env.h.run(20000);
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.8, kLoadRamp);
    env.wait_load();
    env.h.run(40000);
    match_plant(env, name, "readd_80pct", 8000, c);
    for (int r = 0; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "a rail left ON");
    finish(env, name, c);
}

// ---------------------------------------------------------------------------
// Phase overcurrent at the pins

namespace {

struct CutSeen {
    uint64_t cycle;
    int phase;
    bool in_flight;
};

// One phase's current monitor reads full scale, which is over the reset
// limit with the predicted ripple. Every cut is followed to the delay line's
// edges until the fault stops the rail. The other phases carry the load, so
// the output stays inside the protection window.
void phase_oc(TestEnv& env, const std::string& name, uint32_t period, double volts, double load) {
    env.h.watchdog = env.h.cycle + 2500000;
    env.reset_all();
    Checker c;
    for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_PWM_PERIOD, period);
    c.expect(env.start_rails(volts, load, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(20000);

    const uint32_t limit = LVR_FIELD_GET(LVR_RST_PROT_OC, LVR_PROT_OC_LIMIT);
    const uint32_t count = LVR_FIELD_GET(LVR_RST_PROT_OC, LVR_PROT_OC_COUNT);
    const int victim = phases_of(env, 0).front();
    env.h.clear_pulse_records();
    env.h.iadc.set_error(victim, 1023);

    std::vector<CutSeen> cuts;
    struct Reported {
        uint64_t cycle;
        int phase;
        uint32_t ton;
    };
    std::vector<Reported> reported;
    size_t first_record = env.sb.current.records.size();
    uint64_t left_on = 0;
    bool done = env.h.run_until([&] {
        if (!left_on && env.h.rail_now[0].seq_state != kOn) left_on = env.h.cycle - 1;
        for (int p = 0; p < kPhases; ++p) {
            if (env.sb.current.phase[p].oc_cut) cuts.push_back({env.h.cycle - 1, p, false});
            if (env.h.phase_now[p].ton_valid) reported.push_back({env.h.cycle - 1, p, env.h.phase_now[p].ton});
        }
        return env.h.rail_now[0].seq_state == kLatched;
    }, 200000);
    c.expect(done, "phase overcurrent did not latch rail 0");
    env.h.run(2000);

    // Each cut on the edges: a pulse high in the cut cycle falls by edge K + 2
    // or at its minimum on-time; otherwise the phase's next pulse is skipped.
    int landed_cut = 0, landed_skip = 0, misplaced = 0, wrong_ton = 0;
    const int64_t min_on = static_cast<int64_t>(LVR_RST_PWM_MIN_ON) * kFineFs;
    for (const CutSeen& k : cuts) {
        const int64_t at = static_cast<int64_t>(k.cycle) * kCycleFs;
        const Pulse* active = nullptr;
        const Pulse* next = nullptr;
        for (const Pulse& pulse : env.h.pulses[k.phase]) {
            if (pulse.rise_fs <= at && pulse.fall_fs > at) active = &pulse;
            if (pulse.rise_fs > at && !next) next = &pulse;
        }
        if (active) {
            int64_t bound = std::max(at + 2 * kCycleFs, active->rise_fs + min_on);
            if (active->fall_fs <= bound) ++landed_cut;
            else ++misplaced;
            // PH_TON and pwm_ph_ton show the pulse as the delay line placed it
            const int64_t fall_cycle = active->fall_fs / kCycleFs;
            const uint32_t pins = static_cast<uint32_t>((active->fall_fs - active->rise_fs) / kFineFs * 16);
            for (const Reported& rep : reported)
                if (rep.phase == k.phase && static_cast<int64_t>(rep.cycle) >= fall_cycle &&
                    static_cast<int64_t>(rep.cycle) <= fall_cycle + 1 && rep.ton != pins) {
                    ++wrong_ton;
                    if (wrong_ton == 1)
                        env.print_figure(name, fmt("cut_pulse phase %.0f reported_ton %.0f pins_ton %.0f", k.phase,
                                                   rep.ton, pins));
                }
        } else {
            // no rise of the phase within one period of the cut
            bool skipped = !next || next->rise_fs >= at + static_cast<int64_t>(period) * kCycleFs;
            if (skipped) ++landed_skip;
            else ++misplaced;
        }
    }
    // The phase that faulted had `count` event records in a row
    int fault_phase = -1;
    uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_PHASE_OC));
    if (LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALID)) fault_phase = static_cast<int>(LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE));
    // events of the faulting phase in a row up to the record decided when
    // the rail left ON
    int run = 0;
    for (size_t k = first_record; k < env.sb.current.records.size() && k < env.sb.current.record_events.size(); ++k) {
        const IsnRecordSeen& rec = env.sb.current.records[k];
        if (rec.phase != fault_phase || rec.cycle + 5 > left_on) continue;
        run = env.sb.current.record_events[k] ? run + 1 : 0;
    }
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    uint32_t first_fault = env.rail_read(0, LVR_R_FIRST_FAULT);
    env.print_figure(name, fmt("period %.0f vout %.2f limit_a %.3f cuts %.0f in_flight_cut %.0f", period, volts,
                               limit * kAmpsPerLsb, static_cast<double>(cuts.size()), landed_cut) +
                               fmt(" skipped %.0f misplaced %.0f fault_phase %.0f events_to_fault %.0f", landed_skip,
                                   misplaced, fault_phase, run));
    c.expect(!cuts.empty(), "no overcurrent cut");
    c.expect(misplaced == 0, fmt("%.0f cuts did not land on the edges", misplaced));
    c.expect(wrong_ton == 0, fmt("%.0f cut pulses reported with another on-time than the pins", wrong_ton));
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_PHASE_OC), "phase overcurrent not in STATUS");
    c.expect(first_fault == LVR_FIRST_FAULT_CLASS(LVR_FC_PHASE_OC), "FIRST_FAULT is not phase overcurrent alone");
    c.expect(run == static_cast<int>(count), fmt("fault after %.0f events, count %.0f", run, count));
    c.expect(fault_phase == victim, "the fault names another phase");
    c.expect(env.sb.current.counts.oc_faults >= 1, "the scoreboard saw no phase overcurrent fire");
    finish(env, name, c);
}

}  // namespace

LVR_TEST(oc_phase_2mhz_0v5) { phase_oc(env, "oc_phase_2mhz_0v5", 200, 0.5, 0.5); }
LVR_TEST(oc_phase_300khz) { phase_oc(env, "oc_phase_300khz", 1333, 0.75, 0.5); }

// ---------------------------------------------------------------------------
// Total overcurrent with each response

namespace {

void total_oc(TestEnv& env, const std::string& name, uint32_t response) {
    env.h.watchdog = env.h.cycle + 4000000;
    env.reset_all();
    Checker c;
    env.rail_write(0, LVR_R_PROT_RESP, responses(LVR_FC_TOTAL_OC, response));
    env.rail_write(0, LVR_R_PROT_RETRY, LVR_FIELD_SET(LVR_PROT_RETRY_WAIT, 1) | LVR_FIELD_SET(LVR_PROT_RETRY_COUNT, 3));
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(20000);

    // limit at half of rail 0's full load, then the load steps to 70%
    uint32_t limit = amps_code(0.5 * env.board[0].full_load);
    c.expect(commit_rail(env, 0, LVR_R_PROT_TOC, limit), "PROT_TOC commit refused");
    env.h.run(4000);
    c.expect(env.h.rail_now[0].seq_state == kOn, "total overcurrent below the limit");
    env.set_load(0, 0.7, kLoadRamp);
    bool tripped = env.h.run_until([&] { return env.h.rail_now[0].seq_state != kOn; }, 100000);
    c.expect(tripped, "total overcurrent did not stop rail 0");
    double total_at_trip = env.sb.current.rail[0].total * kAmpsPerLsb;

    uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_TOTAL_OC));
    uint32_t first_fault = env.rail_read(0, LVR_R_FIRST_FAULT);
    double cap_amps = static_cast<int16_t>(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE)) * 62.5e-3;
    c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALID) == 1, "no total overcurrent capture");
    c.expect(static_cast<int16_t>(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE)) >= static_cast<int32_t>(limit >> 4),
             "captured total not above the limit");
    c.expect(first_fault == LVR_FIRST_FAULT_CLASS(LVR_FC_TOTAL_OC), "FIRST_FAULT is not total overcurrent alone");

    int restarts = 0;
    int last_state = env.h.rail_now[0].seq_state;
    bool latched = false;
    env.h.run_until([&] {
        int s = env.h.rail_now[0].seq_state;
        if (s != last_state && s == LVR_SEQ_SOFTSTART) ++restarts;
        last_state = s;
        latched = s == kLatched;
        return latched || restarts >= 4;
    }, 1500000);
    uint32_t retries = env.rail_read(0, LVR_R_RETRY_COUNT);
    env.print_figure(name, fmt("limit_a %.3f total_at_trip_a %.3f capture_a %.3f restarts %.0f retry_count %.0f",
                               limit * kAmpsPerLsb, total_at_trip, cap_amps, restarts, retries) +
                               " state " + std::to_string(env.h.rail_now[0].seq_state));
    if (response == LVR_RESP_LATCH) {
        c.expect(latched && restarts == 0, "latch response restarted");
    } else if (response == LVR_RESP_RETRY) {
        c.expect(latched && restarts == 3 && retries == 3, "retry response did not latch after 3 restarts");
    } else {
        c.expect(!latched && restarts >= 4, "hiccup response did not keep restarting");
        // with the load back under the limit the rail stays up
        env.set_load(0, 0.3, 0.0);
        env.rail_write(0, LVR_R_STATUS, LVR_STATUS_FAULT(LVR_FC_TOTAL_OC));
        c.expect(env.wait_state(0, kOn, 800000), "hiccup did not return to ON with the load under the limit");
        env.h.run(40000);
        c.expect(env.h.rail_now[0].seq_state == kOn, "rail left ON under the limit");
    }
    for (int r = 1; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "rail 1 left ON");
    finish(env, name, c);
}

}  // namespace

LVR_TEST(toc_latch) { total_oc(env, "toc_latch", LVR_RESP_LATCH); }
LVR_TEST(toc_hiccup) { total_oc(env, "toc_hiccup", LVR_RESP_HICCUP); }
LVR_TEST(toc_retry) { total_oc(env, "toc_retry", LVR_RESP_RETRY); }

// ---------------------------------------------------------------------------
// Overtemperature

LVR_TEST(ot_top) {
    const std::string name = "ot_top";
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(20000);
    const int hot = phases_of(env, 0)[kPhases > 6 ? 5 : 2];
    const uint32_t th = LVR_FIELD_GET(LVR_RST_PROT_OT, LVR_PROT_OT_TH);
    const uint32_t rel = LVR_FIELD_GET(LVR_RST_PROT_OT, LVR_PROT_OT_REL);
    // one code over the threshold: (th + 1) / 4 - 64 degrees C
    env.h.tadc.celsius[hot] = (th + 1) / 4.0 - 64.0;
    bool tripped = env.h.run_until([&] { return env.h.rail_now[0].seq_state == kLatched; }, 4000);
    c.expect(tripped, "overtemperature did not latch rail 0");
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_OT));
    uint32_t first_fault = env.rail_read(0, LVR_R_FIRST_FAULT);
    env.h.run(200);
    env.print_figure(name, fmt("sensor %.0f capture_code %.0f capture_sensor %.0f count_latched %.0f total_latched %.0f", hot,
                               LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE), LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE),
                               env.sb.current.rail[0].count, static_cast<double>(env.sb.current.rail[0].total)));
    c.expect(status & LVR_STATUS_FAULT(LVR_FC_OT), "OT not in STATUS");
    c.expect(first_fault == LVR_FIRST_FAULT_CLASS(LVR_FC_OT), "FIRST_FAULT is not OT alone");
    c.expect(LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE) == th + 1 &&
                 LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE) == static_cast<uint32_t>(hot),
             "OT capture is not the sensor's code");
    c.expect(env.sb.current.rail[0].count == 0, "a latched rail keeps phases in its total");

    // at the release code the phase is still hot and blocks a start
    env.enable_rail(0, false);
    env.h.tadc.celsius[hot] = rel / 4.0 - 64.0;
    env.h.run(400);
    env.rail_write(0, LVR_R_STATUS, LVR_STATUS_FAULT(LVR_FC_OT));
    env.enable_rail(0, true);
    env.h.run(4000);
    c.expect(env.h.rail_now[0].seq_state == kOff, "rail started with a phase at its release temperature");
    env.h.tadc.celsius[hot] = (rel - 1) / 4.0 - 64.0;
    c.expect(env.wait_state(0, kOn, 800000), "rail did not start once the phase cooled");
    for (int r = 1; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == kOn, "rail 1 left ON");
    finish(env, name, c);
}

// ---------------------------------------------------------------------------
// A current class and a voltage class in one decision cycle

namespace {

// Decided in D: a current sample arriving in D - 14 (record D - 4) and an
// error sample delivered in D - 5 (efe_valid D - 2)
void two_classes(TestEnv& env, const std::string& name, bool overvoltage) {
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    const int voltage = overvoltage ? LVR_FC_OV : LVR_FC_UV;
    env.rail_write(0, LVR_R_PROT_RESP, responses(voltage, LVR_RESP_HICCUP));
    env.rail_write(0, LVR_R_PROT_OC, (LVR_RST_PROT_OC & LVR_PROT_OC_LIMIT_MASK) | LVR_FIELD_SET(LVR_PROT_OC_COUNT, 1));
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(20000);

    const int phase = phases_of(env, 0).front();
    const int arrival = env.h.eadc.rails[0].arrival;
    // wait for a strobe of the phase, then move its sample to a cycle A with
    // A + 9 an arrival of rail 0's error samples, with a full-scale code
    bool seen = env.h.run_until([&] { return env.h.pin_istrobe(phase); }, 4000);
    c.expect(seen, "no strobe");
    uint64_t a = env.h.cycle + 4;
    while ((a + 9) % ErrorAdc::kFrame != static_cast<uint64_t>(arrival)) ++a;
    c.expect(env.h.iadc.retime(phase, a, 1023), "no current sample to move");
    // the error sample of cycle a + 9 starts its conversion in a + 1
    const uint64_t conversion = a + 9 - static_cast<uint64_t>(env.h.eadc.rails[0].latency);
    env.h.run_until([&] { return env.h.cycle == conversion; }, 100);
    env.h.eadc.rails[0].glitch_samples = 1;
    env.h.eadc.rails[0].glitch_codes = overvoltage ? -400 : 400;
    const uint64_t decision = a + 14;
    env.h.run_until([&] { return env.h.cycle > decision + 2; }, 100);
    uint32_t fired = env.h.rail_now[0].fault_status;
    uint32_t first = env.h.rail_now[0].first_fault;
    env.h.run_until([&] { return env.h.rail_now[0].seq_state == kLatched; }, 20000);
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    uint32_t first_fault = env.rail_read(0, LVR_R_FIRST_FAULT);
    uint32_t cap_oc = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_PHASE_OC));
    uint32_t cap_v = env.rail_read(0, LVR_R_CAP_VALUE(voltage));
    const uint32_t both = LVR_FIRST_FAULT_CLASS(LVR_FC_PHASE_OC) | LVR_FIRST_FAULT_CLASS(voltage);
    env.print_figure(name, fmt("decision %.0f status_after %.0f first_fault %.0f final_state %.0f capture_phase %.0f",
                               static_cast<double>(decision), fired, first_fault, env.h.rail_now[0].seq_state,
                               LVR_FIELD_GET(cap_oc, LVR_CAP_VALUE_SOURCE)));
    c.expect((fired & both) == both && first == both, "the two classes did not fire in one cycle");
    c.expect((status & both) == both, "STATUS does not show both classes");
    c.expect(first_fault == both, "FIRST_FAULT does not show both classes");
    c.expect(LVR_FIELD_GET(cap_oc, LVR_CAP_VALUE_VALID) && LVR_FIELD_GET(cap_v, LVR_CAP_VALUE_VALID),
             "a capture is missing");
    // latch (phase overcurrent, reset response) wins over hiccup
    c.expect(env.h.rail_now[0].seq_state == kLatched, "latch did not win over hiccup");
    finish(env, name, c);
}

}  // namespace

LVR_TEST(two_classes_oc_uv) { two_classes(env, "two_classes_oc_uv", false); }
LVR_TEST(two_classes_oc_ov) { two_classes(env, "two_classes_oc_ov", true); }

// ---------------------------------------------------------------------------
// Error cases of lvr_isn

namespace {

// Runs until phase `phase` has just delivered a real sample
bool after_sample(TestEnv& env, int phase) {
    return env.h.run_until([&] {
        return env.h.iadc.have_last && env.h.iadc.last.phase == phase && !env.h.iadc.last.injected;
    }, 4000);
}

void expect_event(TestEnv& env, Checker& c, const std::string& name, uint32_t bit, const char* what) {
    uint32_t status = env.rail_read(0, LVR_R_STATUS);
    char text[64];
    std::snprintf(text, sizeof text, "status 0x%04X %s set %d", status, what, (status & bit) != 0);
    env.print_figure(name, text);
    c.expect(status & bit, std::string(what) + " not in STATUS");
    env.rail_write(0, LVR_R_STATUS, bit);
    env.h.run(20);
    c.expect(!(env.rail_read(0, LVR_R_STATUS) & bit), std::string(what) + " did not clear");
}

}  // namespace

LVR_TEST(isn_err_unexpected) {
    const std::string name = "isn_err_unexpected";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(10000);
    const int phase = 1;
    c.expect(!(env.rail_read(0, LVR_R_STATUS) & LVR_STATUS_ISN_UNEXP), "ISN_UNEXP set before the case");
    c.expect(after_sample(env, phase), "no sample of the phase");
    env.h.iadc.inject(env.h.cycle + 3, phase, 500);
    env.h.run(40);
    c.expect(env.sb.current.counts.unexp == 1, "ISN_UNEXP did not pulse once");
    expect_event(env, c, name, LVR_STATUS_ISN_UNEXP, "ISN_UNEXP");
    // a second copy of a real sample is a sample without a pulse as well
    env.h.iadc.repeat_next(phase, 2);
    env.h.run(2000);
    c.expect(env.sb.current.counts.unexp == 2, "a repeated sample did not raise ISN_UNEXP");
    expect_event(env, c, name, LVR_STATUS_ISN_UNEXP, "ISN_UNEXP");
    finish(env, name, c);
}

LVR_TEST(isn_err_overrun) {
    const std::string name = "isn_err_overrun";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(10000);
    const int phase = 2;
    c.expect(after_sample(env, phase), "no sample of the phase");
    env.h.iadc.drop_next(phase);
    env.h.run(2000);
    c.expect(env.sb.current.counts.overrun == 1, "two strobes without a sample did not raise one ISN_OVERRUN");
    expect_event(env, c, name, LVR_STATUS_ISN_OVERRUN, "ISN_OVERRUN");
    env.h.run(4000);
    c.expect(env.sb.current.counts.overrun == 1, "ISN_OVERRUN after the samples resumed");
    finish(env, name, c);
}

LVR_TEST(isn_err_temp_missing) {
    const std::string name = "isn_err_temp_missing";
    env.h.watchdog = env.h.cycle + 1500000;
    const int phase = 3;
    env.h.tadc.missing[phase] = true;
    env.reset_all();
    Checker c;
    // compensation on, so the phase without a temperature shows k = 65536
    for (int r = 0; r < kRails; ++r)
        env.rail_write(r, LVR_R_ISN_TEMP, (LVR_RST_ISN_TEMP & ~LVR_ISN_TEMP_TC_MASK) | LVR_FIELD_SET(LVR_ISN_TEMP_TC, 64));
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(10000);
    uint64_t before = env.sb.current.counts.temp_err;
    env.h.run(4000);
    uint64_t events = env.sb.current.counts.temp_err - before;
    env.print_figure(name, fmt("temp_events_in_10_periods %.0f", static_cast<double>(events)));
    c.expect(events >= 9, "ISN_TEMP not raised by every sample of the phase");
    // the event must be set, and clear once the sensor reports again
    env.h.tadc.missing[phase] = false;
    env.h.run(2000);
    expect_event(env, c, name, LVR_STATUS_ISN_TEMP, "ISN_TEMP");
    before = env.sb.current.counts.temp_err;
    env.h.run(4000);
    c.expect(env.sb.current.counts.temp_err == before, "ISN_TEMP after the temperature arrived");
    finish(env, name, c);
}

LVR_TEST(isn_err_temp_range) {
    const std::string name = "isn_err_temp_range";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(0.75, 0.3, LVR_RST_REF_SS_SLEW, kLoadRamp), "rails did not reach ON");
    env.h.run(10000);
    const int phase = 4;
    c.expect(env.sb.current.counts.temp_err == 0, "ISN_TEMP with every sensor in range");

    // a shorted sensor (code 0)
    env.h.tadc.forced_code[phase] = 0;
    env.h.run(4000);
    uint64_t before = env.sb.current.counts.temp_err;
    env.h.run(4000);
    uint64_t events = env.sb.current.counts.temp_err - before;
    env.print_figure(name, fmt("code 0 temp_events_in_10_periods %.0f", static_cast<double>(events)));
    c.expect(events >= 9, "code 0 did not raise ISN_TEMP on every sample");
    env.h.tadc.forced_code[phase] = -1;
    env.h.run(2000);
    expect_event(env, c, name, LVR_STATUS_ISN_TEMP, "ISN_TEMP");
    before = env.sb.current.counts.temp_err;
    env.h.run(4000);
    c.expect(env.sb.current.counts.temp_err == before, "ISN_TEMP after the sensor returned to range");

    // An open sensor (code 1023) is also at or above the overtemperature
    // threshold, so lvr_prot latches the rail before the phase samples again.
    env.h.tadc.forced_code[phase] = 1023;
    bool latched = env.wait_state(0, kLatched, 4000);
    uint32_t cap = env.rail_read(0, LVR_R_CAP_VALUE(LVR_FC_OT));
    env.print_figure(name, fmt("code 1023 latched %.0f ot_capture_code %.0f sensor %.0f", latched,
                               LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE), LVR_FIELD_GET(cap, LVR_CAP_VALUE_SOURCE)));
    c.expect(latched && LVR_FIELD_GET(cap, LVR_CAP_VALUE_VALUE) == 1023, "an open sensor did not latch the rail by OT");
    finish(env, name, c);
}
