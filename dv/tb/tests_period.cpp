// PWM_PERIOD written outside 200 to 1333 while the rails regulate
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "lvr_model.h"
#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr double kVolts = 0.75;
constexpr double kDacLsb = 0.25e-3;
// a window of 30 periods of the longest taken period
constexpr uint64_t kWindow = 40000;
constexpr int kReads = 8;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0) {
    char text[320];
    std::snprintf(text, sizeof text, format, a, b, c, d, e);
    return text;
}

struct Checker {
    std::string reason;
    void expect(bool cond, const std::string& what) {
        if (cond) return;
        if (reason.empty()) reason = what;
        std::printf("  check: %s\n", what.c_str());
    }
};

// Protection window of the reset PROT_VOUT, V
double ov_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_OV_TH) * 0.5e-3; }
double uv_window() { return LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_UV_TH) * 0.5e-3; }

bool rail_dcm(TestEnv& env, int rail) {
    return LVR_FIELD_GET(env.rail_read(rail, LVR_R_RAIL_STATUS), LVR_RAIL_STATUS_DCM);
}

// LAST_TON against the model's on-times of the rail's two latest run
// records that the read can show. A read reports two cycles after the
// cycle it observes.
struct TonRead {
    uint32_t seen = 0, model = 0;
    bool match = false;
};

TonRead read_last_ton(TestEnv& env, int rail) {
    TonRead t;
    t.seen = LVR_FIELD_GET(env.rail_read(rail, LVR_R_LAST_TON), LVR_LAST_TON_VALUE);
    const uint64_t observed = env.h.cycle - 2;
    int candidates = 0;
    const auto& log = env.sb.model_tons[rail];
    for (auto it = log.rbegin(); it != log.rend() && candidates < 2; ++it) {
        if (it->cycle > observed) continue;
        if (!candidates && !it->ton.empty()) t.model = it->ton.front();
        ++candidates;
        for (uint32_t v : it->ton) t.match = t.match || v == t.seen;
    }
    return t;
}

// Inductor ripple of one phase per cycle of period in continuous conduction, A
double ripple_per_cycle(const TestEnv& env, int rail) {
    const double vin = env.h.plant.vin;
    return (vin - kVolts) * (kVolts / vin) * kCycleFs * kFsToS / env.board[rail].inductance;
}

// Rail current at the edge of discontinuous conduction, A
double critical_current(const TestEnv& env, int rail, uint32_t period) {
    return 0.5 * env.board[rail].phases * ripple_per_cycle(env, rail) * period;
}

// Output swing per cycle of period change, V. Right after a commit every
// phase keeps its offset from the old spacing, so the first period at the new
// length starts from the old valley current and each phase's mean current moves
// by half the change of its ripple. The output capacitor rings with that step
// through the rail's Z0 = sqrt(L / (n C)) until the loop takes it out.
double swing_per_cycle(const TestEnv& env, int rail) {
    const RailBoard& b = env.board[rail];
    const double z0 = std::sqrt(b.inductance / (b.phases * b.capacitance));
    return z0 * 0.5 * b.phases * ripple_per_cycle(env, rail);
}

// Steps every rail's PWM_PERIOD towards `taken` in moves whose swing stays
// within half the protection window, so that the last move, to `taken`, is one
// of them. Each move waits for lvr_phm to re-space and the loop to settle.
void approach_period(TestEnv& env, const std::string& test, uint32_t field, uint32_t taken, Checker& c) {
    const uint32_t from = env.h.rail_now[0].period;
    double worst = 0.0;
    for (int r = 0; r < kRails; ++r) worst = std::max(worst, swing_per_cycle(env, r));
    const double window = std::min(ov_window(), uv_window());
    const int largest = static_cast<int>(0.5 * window / worst);
    const int distance = static_cast<int>(taken) - static_cast<int>(from);
    const int moves = std::max(1, (std::abs(distance) + largest - 1) / largest);
    env.print_figure(test, fmt("period_field %.0f taken %.0f from %.0f direct_swing_mv %.1f window_mv %.1f",
                               field, taken, from, std::abs(distance) * worst * 1e3, window * 1e3) +
                               fmt(" largest_move %.0f move_swing_mv %.1f moves %.0f", largest,
                                   largest * worst * 1e3, moves));

    double above = 0.0, below = 0.0;
    auto track = [&] {
        for (int r = 0; r < kRails; ++r) {
            const double dev = env.h.plant.rails[r].output - env.h.dac(r) * kDacLsb;
            above = std::max(above, dev);
            below = std::max(below, -dev);
        }
    };
    for (int k = 1; k < moves; ++k) {
        const uint32_t period = static_cast<uint32_t>(static_cast<int>(from) + distance * k / moves);
        for (int r = 0; r < kRails; ++r) c.expect(env.rail_write(r, LVR_R_PWM_PERIOD, period), "PWM_PERIOD refused");
        for (int r = 0; r < kRails; ++r) c.expect(env.commit(r), fmt("rail %.0f: commit not applied", r));
        const bool settled = env.h.run_until([&] {
            track();
            for (int r = 0; r < kRails; ++r)
                if (env.h.rail_now[r].period != period || env.sb.current.rail[r].respace) return false;
            return true;
        }, 200 * period);
        for (uint32_t n = 0; n < 16 * period; ++n) {
            env.h.step();
            track();
        }
        uint32_t faults = 0;
        bool left = false;
        for (int r = 0; r < kRails; ++r) {
            faults |= env.h.rail_now[r].fault_status;
            left = left || env.h.rail_now[r].seq_state != LVR_SEQ_ON;
        }
        c.expect(settled, fmt("PWM_PERIOD %.0f: the rails never ran re-spaced periods of that length", period));
        c.expect(faults == 0 && !left, fmt("PWM_PERIOD %.0f on the way to %.0f: fault status 0x%02.0f or a rail left ON",
                                           period, taken, faults));
    }
    env.print_figure(test, fmt("period_field %.0f approach_worst_above_ref_mv %.2f approach_worst_below_ref_mv %.2f",
                               field, above * 1e3, below * 1e3));
}

// Writes PWM_PERIOD on every rail, commits it and regulates for a window at
// the period lvr_pwm takes, with LAST_TON read against the model
void period_step(TestEnv& env, const std::string& test, uint32_t field, bool dcm, Checker& c) {
    const uint32_t taken = lvr::pwm_taken_period(field);
    approach_period(env, test, field, taken, c);
    if (!c.reason.empty()) return;
    for (int r = 0; r < kRails; ++r) c.expect(env.rail_write(r, LVR_R_PWM_PERIOD, field), "PWM_PERIOD refused");
    for (int r = 0; r < kRails; ++r) c.expect(env.commit(r), fmt("rail %.0f: commit not applied", r));
    const bool in_use = env.h.run_until([&] {
        for (int r = 0; r < kRails; ++r)
            if (env.h.rail_now[r].period != taken) return false;
        return true;
    }, 8 * taken);
    c.expect(in_use, fmt("PWM_PERIOD %.0f: the rails never ran periods of %.0f cycles", field, taken));

    // let the records of the old generation drain before LAST_TON is read
    env.h.run(4 * taken);
    const uint64_t ff_before = env.sb.counts.ff;
    const uint64_t dcm_before = env.sb.counts.dcm_samples, checks_before = env.sb.counts.dcm_checks;
    double above = 0.0, below = 0.0;
    uint32_t faults = 0;
    bool left = false;
    std::vector<int> mismatches(kRails, 0);
    std::vector<TonRead> last(kRails);
    for (int k = 0; k < kReads; ++k) {
        for (uint64_t n = 0; n < kWindow / kReads; ++n) {
            env.h.step();
            for (int r = 0; r < kRails; ++r) {
                const RailLevels& l = env.h.rail_now[r];
                faults |= l.fault_status;
                left = left || l.seq_state != LVR_SEQ_ON;
                const double dev = env.h.plant.rails[r].output - env.h.dac(r) * kDacLsb;
                above = std::max(above, dev);
                below = std::max(below, -dev);
            }
        }
        for (int r = 0; r < kRails; ++r) {
            last[r] = read_last_ton(env, r);
            if (!last[r].match) {
                ++mismatches[r];
                c.expect(false, fmt("PWM_PERIOD %.0f rail %.0f: LAST_TON %.0f, model %.0f for a period of %.0f",
                                    field, r, last[r].seen, last[r].model, taken));
            }
        }
    }

    for (int r = 0; r < kRails; ++r) {
        int first = -1;
        for (int p = 0; p < kPhases && first < 0; ++p)
            if (env.h.phase_rail[p] == r && env.h.phase_now[p].active) first = p;
        const std::vector<uint64_t> none;
        const auto& starts = first < 0 ? none : env.h.phase_starts[first];
        const double spacing =
            starts.size() >= 2 ? static_cast<double>(starts.back() - starts[starts.size() - 2]) : 0.0;
        const bool dcm_now = rail_dcm(env, r);
        env.print_figure(test, fmt("period_field %.0f taken %.0f rail %.0f last_ton %.0f model_ton %.0f", field,
                                   taken, r, last[r].seen, last[r].model) +
                                   fmt(" ton_mismatches %.0f start_spacing %.0f dcm %.0f", mismatches[r], spacing,
                                       dcm_now));
        c.expect(spacing == taken, fmt("PWM_PERIOD %.0f rail %.0f: period starts %.0f cycles apart, taken %.0f",
                                       field, r, spacing, taken));
        if (dcm) c.expect(dcm_now, fmt("PWM_PERIOD %.0f rail %.0f left discontinuous conduction", field, r));
    }
    const double dcm_samples = static_cast<double>(env.sb.counts.dcm_samples - dcm_before);
    const double dcm_checks = static_cast<double>(env.sb.counts.dcm_checks - checks_before);
    env.print_figure(test, fmt("period_field %.0f worst_above_ref_mv %.2f worst_below_ref_mv %.2f faults %.0f",
                               field, above * 1e3, below * 1e3, faults) +
                               fmt(" ff_records %.0f dcm_samples %.0f dcm_checks %.0f",
                                   static_cast<double>(env.sb.counts.ff - ff_before), dcm_samples, dcm_checks));
    c.expect(env.sb.counts.ff > ff_before, "no on-time record compared");
    c.expect(faults == 0 && !left, fmt("PWM_PERIOD %.0f: fault status 0x%02.0f or a rail left ON", field, faults));
    c.expect(above < ov_window() && below < uv_window(),
             fmt("PWM_PERIOD %.0f: output %.2f mV above or %.2f mV below the reference", field, above * 1e3,
                 below * 1e3));
    if (dcm)
        c.expect(dcm_samples > 0 && dcm_checks > 0,
                 fmt("PWM_PERIOD %.0f: %.0f discontinuous samples, %.0f commands predicted", field, dcm_samples,
                     dcm_checks));
}

void finish(TestEnv& env, const std::string& test, Checker& c) {
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    env.report(test, c.reason.empty(), c.reason);
}

// Starts the rails at 2% load with DE_EN clear, then commits DE_EN and waits
// until every rail runs in discontinuous conduction
void enter_dcm(TestEnv& env, double load, Checker& c) {
    env.start_load = load;
    c.expect(env.start_rails(kVolts, load), "rails did not reach ON");
    env.start_load = -1.0;
    const uint32_t ctrl = LVR_RST_PWM_CTRL | LVR_PWM_CTRL_DE_MASK;
    for (int r = 0; r < kRails; ++r) c.expect(env.rail_write(r, LVR_R_PWM_CTRL, ctrl), "PWM_CTRL refused");
    for (int r = 0; r < kRails; ++r) c.expect(env.commit(r), fmt("rail %.0f: DE_EN not committed", r));
    const bool light = env.h.run_until([&] {
        for (int r = 0; r < kRails; ++r)
            if (!env.sb.rail_dcm[r]) return false;
        return true;
    }, 100000);
    env.h.run(20000);
    for (int r = 0; r < kRails; ++r)
        c.expect(light && rail_dcm(env, r), fmt("rail %.0f not in discontinuous conduction at %.0f%% load", r, load * 100.0));
}

// Fault status, sequencer state and the output against the reference over
// a stretch of cycles
struct Watch {
    double above = 0.0, below = 0.0;
    uint32_t faults = 0;
    uint64_t first_fault = 0;
    bool left = false;
    void cycle(TestEnv& env) {
        for (int r = 0; r < kRails; ++r) {
            const RailLevels& l = env.h.rail_now[r];
            if (l.fault_status && !faults) first_fault = env.h.cycle;
            faults |= l.fault_status;
            left = left || l.seq_state != LVR_SEQ_ON;
            const double dev = env.h.plant.rails[r].output - env.h.dac(r) * kDacLsb;
            above = std::max(above, dev);
            below = std::max(below, -dev);
        }
    }
    void run(TestEnv& env, uint64_t cycles) {
        for (uint64_t n = 0; n < cycles; ++n) {
            env.h.step();
            cycle(env);
        }
    }
    void expect(Checker& c, const std::string& what) const {
        c.expect(faults == 0 && !left, what + fmt(": fault status 0x%02.0f or a rail left ON", faults));
        c.expect(above < ov_window() && below < uv_window(),
                 what + fmt(": output %.2f mV above or %.2f mV below the reference", above * 1e3, below * 1e3));
    }
};

}  // namespace

// PWM_PERIOD 2000 and then 100 committed while the rails regulate at 30%
// load: lvr_ff scales the on-time for the taken period (1333, then 200)
LVR_TEST(ff_period_out_of_range) {
    const std::string test = "ff_period_out_of_range";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(kVolts, 0.3), "rails did not reach ON");
    env.h.run(20000);
    for (uint32_t field : {2000u, 100u}) {
        if (!c.reason.empty()) break;
        period_step(env, test, field, false, c);
    }
    finish(env, test, c);
}

// The same period writes at 1% load in diode emulation: the rails start in
// forced conduction, take DE_EN with a commit and run in discontinuous
// conduction, whose command takes the period as lvr_pwm does
LVR_TEST(dcm_period_out_of_range) {
    const std::string test = "dcm_period_out_of_range";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    // The rails must stay discontinuous at the shortest period, whose
    // critical current is lowest, so the load sits below half of it.
    constexpr double kLight = 0.01;
    for (int r = 0; r < kRails; ++r) {
        const double load = kLight * env.board[r].full_load;
        const double critical = critical_current(env, r, lvr::kPeriodMin);
        env.print_figure(test, fmt("rail %.0f load_a %.2f critical_a_at_200 %.2f ratio %.2f", r, load, critical,
                                   load / critical));
    }
    enter_dcm(env, kLight, c);
    for (uint32_t field : {2000u, 100u}) {
        if (!c.reason.empty()) break;
        period_step(env, test, field, true, c);
    }
    finish(env, test, c);
}

// Share of half the ripple that a rail in discontinuous conduction carries
// at `period`, which lvr_comp_dcm compares with 1/2 and 13/16. The on-time
// and the fall last Ipk L K with K = (Vin + VF) / ((Vin - Vout) (Vout + VF)),
// so (ton + tf) / T = sqrt(2 (I / n) L K / T).
double light_ratio(const TestEnv& env, int rail, double amps, uint32_t period) {
    const RailBoard& b = env.board[rail];
    const double vin = env.h.plant.vin, vf = env.h.plant.diode_drop;
    const double k = (vin + vf) / ((vin - kVolts) * (kVolts + vf));
    return std::sqrt(2.0 * amps / b.phases * b.inductance * k / (period * kCycleFs * kFsToS));
}

// The same ratio as a visit of lvr_comp_dcm reads it, W / H
double light_compare(const lvr::DcmOperands& o) {
    const double a2 = 20.0 * o.vin - o.dac;
    const double t = std::max(o.ton, o.min_on);
    return a2 > 0 && t > 0 ? 6400.0 * o.inductance * o.current / (o.count * a2 * t) : 0.0;
}

// PWM_PERIOD committed 600 and 400 in turn in discontinuous conduction. A
// commit takes effect at a boundary, but lvr_ff takes the period with its
// scale only at the flagged record 11 cycles later, so a visit of
// lvr_comp_dcm that starts in between must still use the old P with the old
// S. A rail is visited every 295 cycles on the small build and every 590 on
// the large one, so 400 commits at random spacing start about 15 (small) or
// 7.5 (large, per rail) visits inside such a window. Each commit is followed
// by more than two visits of every rail.
LVR_TEST(dcm_period_commit_generation) {
    const std::string test = "dcm_period_commit_generation";
    const int commits = 400;
    const uint32_t low = 400, high = 600;
    const uint64_t visit = 295, settle = 1200, revisit = visit * kRails;
    env.h.watchdog = env.h.cycle + 2500000;
    env.reset_all();
    Checker c;

    // The light compare and the command take l from PH_IND. At the reset
    // 150 nH the 120 nH phases of large rail 0 read 1.25 times their share
    // of the ripple, and the first step down to 400 then takes the rail out
    // of discontinuous conduction.
    for (int p = 0; p < kPhases; ++p) {
        const uint32_t nh = static_cast<uint32_t>(std::lround(env.board[env.h.phase_rail[p]].inductance * 1e9));
        c.expect(env.write(LVR_PHCFG_REG(p, LVR_Q_IND), nh), "PH_IND refused");
    }

    // board figures: the ratio at each period, its reading right after a
    // step down, and the open-loop move of a step at a fixed command over
    // the longest spacing
    const double longest = (settle + 2 * visit - 1) * kCycleFs * kFsToS;
    for (int r = 0; r < kRails; ++r) {
        const RailBoard& b = env.board[r];
        const double amps = 0.02 * b.full_load;
        const double at_low = light_ratio(env, r, amps, low), at_high = light_ratio(env, r, amps, high);
        const double stepped = at_high * high / low;
        const double bound = std::pow(13.0 / 16.0 / at_low, 2.0);
        env.print_figure(test, fmt("rail %.0f load_a %.2f critical_a_at_%.0f %.2f ratio_at_low %.3f", r, amps, low,
                                   critical_current(env, r, low), at_low) +
                                   fmt(" ratio_at_high %.3f read_after_step_down %.3f leave_at %.4f "
                                       "largest_period_ratio_ideal_filter %.2f",
                                       at_high, stepped, 13.0 / 16.0, bound) +
                                   fmt(" open_loop_up_mv %.2f open_loop_down_mv %.2f",
                                       amps * (double(high) / low - 1.0) * longest / b.capacitance * 1e3,
                                       amps * (double(low) / high - 1.0) * longest / b.capacitance * 1e3));
    }
    enter_dcm(env, 0.02, c);

    std::mt19937 random(env.seed);
    Watch watch;
    const uint64_t checks_before = env.sb.counts.dcm_checks, dcm_before = env.sb.counts.dcm_samples;
    uint32_t field = LVR_RST_PWM_PERIOD;
    int done = 0, fault_commit = -1;

    // A visit that paired the new P with the old S would give a command off
    // by the square root of the period ratio. For each commit that command
    // is compared with every operand set the scoreboard accepts while such
    // a visit's result is shown.
    struct Pending {
        int rail;
        uint64_t record;
        uint32_t from, to;
        std::vector<lvr::DcmOperands> sets;
        int looks;
    };
    std::vector<Pending> pending;
    size_t comp_seen = env.h.comp_log.size();
    std::vector<double> worst_read(kRails, 0.0);
    std::vector<uint64_t> shown(kRails, 0);
    std::vector<uint32_t> shown_u(kRails, 0);
    std::vector<std::vector<uint64_t>> records(kRails);
    int mixed = 0, distinct = 0;
    uint32_t nearest = ~0u;
    double effect_up = 0.0, effect_down = 0.0, typical_u = 0.0;
    int ups = 0, downs = 0;
    auto judge = [&](Pending& w) {
        const lvr::DcmOperands* old = nullptr;
        for (const lvr::DcmOperands& o : w.sets)
            if (o.period == w.from) old = &o;
        if (!old) return;
        lvr::DcmOperands wrong = *old;
        wrong.period = w.to;
        const uint32_t before = lvr::dcm_visit(*old, true).command;
        const uint32_t command = lvr::dcm_visit(wrong, true).command;
        uint32_t gap = ~0u;
        for (const lvr::DcmOperands& o : w.sets) {
            const uint32_t u = lvr::dcm_visit(o, true).command;
            gap = std::min(gap, u > command ? u - command : command - u);
        }
        ++mixed;
        if (gap > 0) ++distinct;
        nearest = std::min(nearest, gap);
        typical_u += before;
        const double effect = before ? double(command) / before - 1.0 : 0.0;
        if (w.to > w.from) {
            effect_up += effect;
            ++ups;
        } else {
            effect_down += effect;
            ++downs;
        }
    };
    auto step = [&] {
        env.h.step();
        watch.cycle(env);
        for (int r = 0; r < kRails; ++r) {
            if (env.h.rail_now[r].dcm_u != shown_u[r]) {
                shown_u[r] = env.h.rail_now[r].dcm_u;
                shown[r] = env.h.cycle;
            }
        }
        for (; comp_seen < env.h.comp_log.size(); ++comp_seen) {
            const CompRecordSeen& rec = env.h.comp_log[comp_seen];
            if (!rec.commit) continue;
            records[rec.rail].push_back(rec.cycle);
            pending.push_back({rec.rail, rec.cycle, field == low ? high : low, field, {}, 0});
        }
        for (auto it = pending.begin(); it != pending.end();) {
            const uint64_t age = env.h.cycle - it->record;
            if (age >= (it->looks ? 3 : 1) * visit + 5) {
                for (const lvr::DcmOperands& o : env.sb.dcm_operands(it->rail)) it->sets.push_back(o);
                ++it->looks;
            }
            if (it->looks < 2) {
                ++it;
                continue;
            }
            judge(*it);
            it = pending.erase(it);
        }
        for (int r = 0; r < kRails; ++r)
            if (env.h.rail_now[r].dcm_light)
                for (const lvr::DcmOperands& o : env.sb.dcm_operands(r))
                    worst_read[r] = std::max(worst_read[r], light_compare(o));
    };

    for (; done < commits && c.reason.empty(); ++done) {
        field = field == low ? high : low;
        for (int r = 0; r < kRails; ++r) c.expect(env.rail_write(r, LVR_R_PWM_PERIOD, field), "PWM_PERIOD refused");
        for (int r = 0; r < kRails; ++r) c.expect(env.commit(r), fmt("rail %.0f: commit not applied", r));
        const uint64_t spacing = settle + random() % (2 * visit);
        for (uint64_t n = 0; n < spacing; ++n) step();
        if (watch.faults && fault_commit < 0) fault_commit = done;
    }
    for (uint64_t n = 0; n < 8 * field; ++n) step();

    // Visits that started inside a window. The command of a visit is shown
    // when the visit ends, and the rail's visits repeat every revisit
    // cycles, so the start of each is the show cycle less one visit.
    int in_window = 0;
    std::vector<int> in_window_rail(kRails, 0);
    for (int r = 0; r < kRails; ++r) {
        if (!shown[r]) continue;
        const uint64_t phase = (shown[r] + revisit - visit % revisit) % revisit;
        for (uint64_t record : records[r]) {
            const uint64_t boundary = record - lvr::kCompLatency;
            for (uint64_t cycle = boundary; cycle < record; ++cycle)
                if (cycle % revisit == phase) ++in_window_rail[r];
        }
        in_window += in_window_rail[r];
    }

    const double window = lvr::kCompLatency;
    const double expected = done * window / static_cast<double>(revisit);
    const double checks = static_cast<double>(env.sb.counts.dcm_checks - checks_before);
    const double dcm_samples = static_cast<double>(env.sb.counts.dcm_samples - dcm_before);
    env.print_figure(test, fmt("commits %.0f window_cycles %.0f visit_cycles %.0f revisit_cycles %.0f "
                               "expected_visits_in_window_per_rail %.1f",
                               done, window, static_cast<double>(visit), static_cast<double>(revisit), expected) +
                               fmt(" dcm_checks %.0f dcm_samples %.0f worst_above_ref_mv %.2f worst_below_ref_mv %.2f",
                                   checks, dcm_samples, watch.above * 1e3, watch.below * 1e3) +
                               fmt(" fault_status 0x%02.0f first_fault_cycle %.0f after_commit %.0f", watch.faults,
                                   static_cast<double>(watch.first_fault), fault_commit));
    // The reading right after a step down grows with the square root of
    // the period ratio, and with PH_IND in proportion.
    for (int r = 0; r < kRails; ++r) {
        const double leave = 13.0 / 16.0;
        const double ratio = double(high) / low;
        const double at_reset = worst_read[r] * LVR_RST_IND / (env.board[r].inductance * 1e9);
        env.print_figure(test, fmt("rail %.0f visits_started_in_window %.0f worst_light_read %.3f leave_at %.4f", r,
                                   in_window_rail[r], worst_read[r], leave) +
                                   fmt(" largest_period_ratio_read %.2f read_at_reset_ph_ind %.3f "
                                       "largest_period_ratio_at_reset_ph_ind %.2f",
                                       worst_read[r] > 0 ? ratio * std::pow(leave / worst_read[r], 2.0) : 0.0,
                                       at_reset, at_reset > 0 ? ratio * std::pow(leave / at_reset, 2.0) : 0.0));
    }
    env.print_figure(test, fmt("old_rule commits_judged %.0f typical_dcm_u %.0f new_p_old_s_effect_up_pct %.1f "
                               "effect_down_pct %.1f",
                               mixed, mixed ? typical_u / mixed : 0.0, ups ? 100.0 * effect_up / ups : 0.0,
                               downs ? 100.0 * effect_down / downs : 0.0) +
                               fmt(" outside_every_candidate %.0f nearest_candidate_lsb %.0f", distinct,
                                   nearest == ~0u ? -1.0 : static_cast<double>(nearest)));
    for (int r = 0; r < kRails; ++r) {
        c.expect(env.h.rail_now[r].period == field,
                 fmt("rail %.0f runs periods of %.0f after PWM_PERIOD %.0f", r, env.h.rail_now[r].period, field));
        c.expect(rail_dcm(env, r), fmt("rail %.0f left discontinuous conduction", r));
    }
    c.expect(done == commits, fmt("only %.0f of %.0f commits", done, commits));
    c.expect(checks > 0 && dcm_samples > 0,
             fmt("%.0f discontinuous samples, %.0f light flags and commands predicted", dcm_samples, checks));
    c.expect(in_window > 0, "no visit started between a commit boundary and its record");
    c.expect(distinct > 0, "no command of a new P with an old S differs from the candidates");
    watch.expect(c, "PWM_PERIOD 400 and 600");
    finish(env, test, c);
}

// PWM_MIN_ON 8 (0.25 cycle), below lvr_pwm's floor of 32, through a
// soft-start with synchronous diode emulation. Early in the ramp the inductor
// current freewheels against an output of a few millivolts, so it builds up
// while the on-time records are still below one cycle. lvr_comp_dcm then
// keeps dcm_light up to W = 2 H with t = 512, whereas an unfloored M of 128
// would clear it from 16 W = 13 H with t = t_rec (above 128 there), at a
// fraction of that current. The scoreboard counts the boundaries whose flag
// no recent visit gives with the unfloored M.
LVR_TEST(dcm_min_on_floor) {
    const std::string test = "dcm_min_on_floor";
    const uint32_t min_on = 8;
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    const uint32_t isn = LVR_RST_ISN_CTRL & ~LVR_ISN_CTRL_VF_MASK;
    for (int r = 0; r < kRails; ++r) {
        c.expect(env.rail_write(r, LVR_R_PWM_MIN_ON, min_on), "PWM_MIN_ON refused");
        c.expect(env.rail_write(r, LVR_R_ISN_CTRL, isn), "ISN_CTRL refused");
    }
    env.h.plant.synchronous_de = true;
    env.h.limits.min_on = lvr::pwm_taken_min_on(min_on);

    const uint64_t checks_before = env.sb.counts.dcm_checks, split_before = env.sb.counts.dcm_floor;
    c.expect(env.start_rails(kVolts, env.default_start_load(kVolts)), "rails did not reach ON");
    uint32_t faults = 0;
    for (int r = 0; r < kRails; ++r) faults |= env.h.rail_now[r].fault_status;

    // I above which each M clears the flag, at the first split boundary's visit
    auto leave_current = [](const lvr::DcmOperands& o, uint32_t m) {
        const double h =
            static_cast<double>(o.count) * (20.0 * o.vin - o.dac) / (6400.0 * std::max<uint32_t>(o.inductance, 1));
        return o.ton < m ? 2.0 * h * m : 13.0 / 16.0 * h * o.ton;
    };
    for (int r = 0; r < kRails; ++r) {
        const Scoreboard::FloorSplit& f = env.sb.floor_split[r];
        const double first = f.boundaries ? static_cast<double>(f.first - env.reset_cycle) : 0.0;
        const double last = f.boundaries ? static_cast<double>(f.last - env.reset_cycle) : 0.0;
        env.print_figure(test, fmt("rail %.0f split_boundaries %.0f first_cycle %.0f last_cycle %.0f", r,
                                   static_cast<double>(f.boundaries), first, last) +
                                   fmt(" current %.0f to %.0f t_rec %.0f to %.0f n %.0f", f.current_min,
                                       f.current_max, f.ton_min, f.ton_max, f.operands.count) +
                                   fmt(" leave_current_floored %.0f leave_current_unfloored %.0f",
                                       leave_current(f.operands, 16 * lvr::pwm_taken_min_on(min_on)),
                                       leave_current(f.operands, 16 * min_on)));
    }
    const double checks = static_cast<double>(env.sb.counts.dcm_checks - checks_before);
    const double split = static_cast<double>(env.sb.counts.dcm_floor - split_before);
    env.print_figure(test, fmt("dcm_checks %.0f split_boundaries %.0f fault_status 0x%02.0f", checks, split, faults));
    c.expect(faults == 0, fmt("fault status 0x%02.0f after the start", faults));
    c.expect(checks > 0, "no light flag compared");
    c.expect(split > 0, "no boundary whose light flag depends on the MIN_ON floor");
    finish(env, test, c);
}
