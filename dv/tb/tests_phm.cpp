// Automatic phase count, fast add and load line on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lvr_model.h"
#include "lvr_model_nlt.h"
#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr int kOn = LVR_SEQ_ON;
constexpr double kAmpsPerLsb = 62.5e-3 / 16.0;
constexpr double kCycleSeconds = 2.5e-9;
// Target 4: every current the block reports within 0.5% of full scale
constexpr double kCurrentAccuracy = 0.005;
// Telemetry full scale per phase
constexpr double kPhaseAmpsFs = 60.0;
// Target 1: mean output within 0.5 mV, codes within -1..+1, no line above 0.25 LSB
constexpr double kTarget1Volts = 0.5e-3;
constexpr double kLimitCycleLsb = 0.25;

// Rail transient block
constexpr uint32_t kTransBase = 0x300;
constexpr uint32_t kTransStride = 0x40;
constexpr uint32_t kNltCtrl = 0x00;
constexpr uint32_t kNltUnder = 0x04;
constexpr uint32_t kNltOver = 0x08;
constexpr uint32_t kNltRpath = 0x0C;
constexpr uint32_t kLlCtrl = 0x10;
constexpr uint32_t kPhmAuto = 0x14;
constexpr uint32_t kPhmThr = 0x18;
constexpr uint32_t kPhmCap = 0x1C;
constexpr uint32_t kNltStatus = 0x20;
constexpr uint32_t kNltCout = 0x24;
constexpr uint32_t kStatusNltEvent = 1u << 15;
constexpr uint32_t kStatusPhmFast = 1u << 16;

uint32_t trans_addr(int rail, uint32_t offset) {
    return kTransBase + kTransStride * static_cast<uint32_t>(rail) + offset;
}

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0,
                double f = 0) {
    char text[320];
    std::snprintf(text, sizeof text, format, a, b, c, d, e, f);
    return text;
}

std::string hex(uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08X", v);
    return text;
}

struct Checker {
    std::string reason;
    int failures = 0;
    void expect(bool cond, const std::string& what) {
        if (cond) return;
        if (reason.empty()) reason = what;
        if (++failures <= 20) std::printf("  check: %s\n", what.c_str());
    }
};

std::vector<int> phases_of(TestEnv& env, int rail) {
    std::vector<int> list;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) list.push_back(p);
    return list;
}

// Committed PHM_AUTO, PHM_THR and PHM_CAP of one rail
struct AutoSettings {
    bool en = false;
    uint32_t min = 1, max = 16, dwell = 64;
    uint32_t add = 0x1E00, shed = 0x1400, cap = 0x3000, filt = 6;

    static AutoSettings from(uint32_t autoreg, uint32_t thr, uint32_t cap_reg) {
        AutoSettings s;
        s.en = autoreg & 1u;
        s.min = std::max(1u, (autoreg >> 4) & 0x1Fu);
        s.max = std::max(1u, (autoreg >> 12) & 0x1Fu);
        s.dwell = (autoreg >> 20) & 0xFFFu;
        s.add = thr & 0xFFFFu;
        s.shed = thr >> 16;
        s.cap = cap_reg & 0xFFFFu;
        s.filt = (cap_reg >> 16) & 0xFu;
        return s;
    }
    uint32_t auto_word() const {
        return (en ? 1u : 0u) | (min & 0x1Fu) << 4 | (max & 0x1Fu) << 12 | (dwell & 0xFFFu) << 20;
    }
    uint32_t thr_word() const { return (add & 0xFFFFu) | (shed & 0xFFFFu) << 16; }
    uint32_t cap_word() const { return (cap & 0xFFFFu) | (filt & 0xFu) << 16; }
};

// Interleave target of the j-th of n active phases (phase manager specification)
uint32_t interleave_target(uint32_t j, uint32_t n, uint32_t period) {
    static const uint32_t recip[17] = {0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                       7282, 6554,  5958,  5461,  5041,  4681,  4369,  4096};
    return static_cast<uint32_t>((static_cast<uint64_t>(j) * (static_cast<uint64_t>(period) * recip[n])) >> 16);
}

// ---------------------------------------------------------------------------
// Tap on the current-path monitor calls: every cycle it filters each rail's
// total as the phase manager specification states, applies the add and shed
// rule to it, and judges every change of the active set it sees.

class PhmTap : public CurrentTap, public TransientSink {
public:
    // The filter keeps 15 fraction bits below the current LSB
    static constexpr int kFrac = 15;
    // A decision sampled in a rail's turn in cycle c falls in c + 3; a shed
    // or fast add shows in phm_active in c + 4, an add once the targets
    // count the new phase, in c + 5 + L at the earliest
    static constexpr uint64_t kDecide = 3;
    static constexpr uint64_t kSweep = kPhases + 4;
    // A change of the other rail's sets restarts the sweep, so an add may
    // show up to this many cycles after its earliest cycle
    static constexpr uint64_t kSweepSlack = 2 * kSweep + 8;
    static constexpr uint64_t kHistory = kSweep + kSweepSlack + 16;

    struct Change {
        uint64_t cycle;     // first cycle the new active set shows
        uint64_t decided;   // cycle of the decision
        int rail;
        int from, to;
        int phase;          // the phase added or shed, -1 for a fast add
        bool fast;
        double filtered_a;  // at the sampling cycle
        double total_a;
    };

    explicit PhmTap(TestEnv& env) : env_(env) {
        next_transient_ = g_transient_sink;
        g_transient_sink = this;
        for (int r = 0; r < kRails; ++r) rails_[r] = Rail();
    }
    ~PhmTap() override {
        if (g_transient_sink == this) g_transient_sink = next_transient_;
    }

    // the settings the test committed, from the cycle the commit was taken
    AutoSettings cfg[kRails];
    std::vector<Change> changes;
    std::vector<std::string> errors;
    // ordinary adds: lowest plant current of the new phase while it ramps
    double worst_rampin_current = 0.0;
    uint64_t rampins = 0;
    uint64_t worst_respace_cycles = 0;
    std::vector<uint64_t> fast_pulse_cycles[kRails];
    bool watching = false;

    void watch(bool on) {
        watching = on;
        for (int r = 0; r < kRails; ++r) {
            rails_[r].miss_add = rails_[r].miss_shed = rails_[r].miss_fast = 0;
            rails_[r].have_decision = false;
        }
    }
    double filtered_amps(int rail) const { return static_cast<double>(rails_[rail].f) / (1 << kFrac) * kAmpsPerLsb; }
    uint32_t active_mask(int rail) const { return rails_[rail].active; }
    int active_count(int rail) const { return __builtin_popcount(rails_[rail].active); }
    size_t changes_of(int rail, size_t from = 0) const {
        size_t n = 0;
        for (size_t k = from; k < changes.size(); ++k) n += changes[k].rail == rail;
        return n;
    }

    // transient levels of the latest edge, and the range of ff_droop and of
    // the totals since the last clear
    TransientRailLevels transient[kRails];
    TransientPhaseLevels transient_phase[kPhases];
    int64_t droop_min[kRails] = {}, droop_max[kRails] = {};
    int64_t total_min[kRails] = {}, total_max[kRails] = {};
    void clear_ranges() {
        clear_droop_range();
        for (int r = 0; r < kRails; ++r) total_min[r] = total_max[r] = rails_[r].total;
    }
    void clear_droop_range() {
        for (int r = 0; r < kRails; ++r) droop_min[r] = droop_max[r] = transient[r].droop;
    }

    void on_transient_rail(int rail, const TransientRailLevels& l) override {
        if (next_transient_) next_transient_->on_transient_rail(rail, l);
        transient[rail] = l;
        if (l.phm_fast) fast_pulse_cycles[rail].push_back(g_monitor_cycle);
        droop_min[rail] = std::min(droop_min[rail], l.droop);
        droop_max[rail] = std::max(droop_max[rail], l.droop);
    }
    void on_transient_phase(int phase, const TransientPhaseLevels& l) override {
        if (next_transient_) next_transient_->on_transient_phase(phase, l);
        transient_phase[phase] = l;
    }
    void on_current_rail(int rail, const CurrentRailLevels& l) override {
        CurrentTap::on_current_rail(rail, l);
        Rail& s = rails_[rail];
        s.total_prev = s.total;
        s.total = l.total;
        s.valid_prev2 = s.valid_prev;
        s.valid_prev = s.valid_now;
        s.valid_now = l.total_valid;
        total_min[rail] = std::min(total_min[rail], l.total);
        total_max[rail] = std::max(total_max[rail], l.total);
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        for (int r = 0; r < kRails; ++r) step_rail(cycle, r);
        track_rampins();
    }

private:
    enum Verdict { kNone = 0, kAdd = 1, kShed = 2, kFast = 4 };
    struct Sampled {
        int verdict = kNone;
        int64_t f = 0, total = 0;
        int n = 0;
    };
    struct Rail {
        int64_t total = 0, total_prev = 0;
        bool valid_now = false, valid_prev = false, valid_prev2 = false;
        bool run_prev = false;
        int64_t f = 0;
        uint32_t active = 0;
        bool running = false;
        bool have_decision = false;
        uint64_t last_decision = 0;
        uint64_t miss_add = 0, miss_shed = 0, miss_fast = 0;
        // the rule on the values of the latest cycles, newest first
        std::vector<Sampled> history = std::vector<Sampled>(kHistory);
        bool respacing = false;
        uint64_t respace_from = 0;
    };

    uint32_t rail_mask(int rail) const {
        uint32_t m = 0;
        for (int p = 0; p < kPhases; ++p)
            if (env_.h.phase_rail[p] == rail) m |= 1u << p;
        return m;
    }

    void fail(uint64_t cycle, const std::string& what) {
        if (errors.size() < 20) errors.push_back(fmt("cycle %.0f: ", static_cast<double>(cycle)) + what);
    }

    // what the rule allowed for a decision sampled `back` or, with two
    // rails taking turns, back + 1 cycles before this one
    Sampled sampled(const Rail& s, uint64_t back, int kind, uint64_t slack = 0, uint64_t* found = nullptr) const {
        for (uint64_t k = back; k < back + kRails + slack && k <= s.history.size(); ++k)
            if (s.history[k - 1].verdict & kind) {
                // a late add was decided at the start of the run of cycles
                // that called for it
                while (slack && k < s.history.size() && (s.history[k].verdict & kind)) ++k;
                if (found) *found = k;
                return s.history[k - 1];
            }
        if (found) *found = back;
        return back <= s.history.size() ? s.history[back - 1] : Sampled();
    }

    void step_rail(uint64_t cycle, int r) {
        Rail& s = rails_[r];
        const AutoSettings& c = cfg[r];
        const int64_t one = int64_t(1) << kFrac;

        // filter: a total valid in C is taken with the total of C + 1 and
        // shows in C + 2; a cycle without run clears it
        bool run = env_.h.rail_now[r].run;
        if (!s.run_prev) s.f = 0;
        else if (s.valid_prev2) s.f += lvr::asr(s.total_prev * one - s.f, static_cast<int>(c.filt));
        s.run_prev = run;

        uint32_t mine = rail_mask(r);
        uint32_t active = 0, tracked = 0, ramping = 0;
        for (int p = 0; p < kPhases; ++p) {
            if (!(mine >> p & 1u)) continue;
            if (env_.h.phase_now[p].active) active |= 1u << p;
            if (transient_phase[p].track) tracked |= 1u << p;
            if (env_.h.phase_now[p].ramping) ramping |= 1u << p;
        }
        bool on = env_.h.rail_now[r].seq_state == kOn;
        int n = __builtin_popcount(active);
        int t = __builtin_popcount(tracked);
        uint64_t dwell = static_cast<uint64_t>(c.dwell) * 256;
        bool dwell_over = !s.have_decision || cycle + kDecide > s.last_decision + dwell;

        // the rule on this cycle's values, for a decision in cycle + 3
        Sampled now{kNone, s.f, s.total, n};
        if (c.en && run) {
            if ((tracked & ~(active & ~ramping)) && s.total > static_cast<int64_t>(n) * c.cap) now.verdict |= kFast;
            if (on && dwell_over && n < static_cast<int>(std::min<uint32_t>(c.max, t)) &&
                s.f > static_cast<int64_t>(n) * c.add * one)
                now.verdict |= kAdd;
            else if (on && dwell_over && n > static_cast<int>(c.min) &&
                     s.f < static_cast<int64_t>(n - 1) * c.shed * one)
                now.verdict |= kShed;
        }

        // judge a change of the active set
        if (watching && c.en && s.running && on && active != s.active) {
            uint32_t added = active & ~s.active;
            uint32_t shed = s.active & ~active;
            int from = __builtin_popcount(s.active);
            int to = n;
            Change ch{cycle, cycle - 1, r, from, to, -1, false, 0.0, s.total * kAmpsPerLsb};
            // one new phase is an add unless a fast add was due and it completes the tracked set
            bool fast_due = sampled(s, 1 + kDecide, kFast).verdict & kFast;
            bool single_add = added && !shed && __builtin_popcount(added) == 1 && !(fast_due && active == tracked);
            if (single_add) {
                int p = __builtin_ctz(added);
                ch.phase = p;
                uint64_t back = 0;
                const uint64_t slack = kRails > 1 ? kSweepSlack : 0;
                Sampled at = sampled(s, kSweep + 2 + kDecide, kAdd, slack, &back);
                ch.decided = cycle - back + kDecide;
                ch.filtered_a = static_cast<double>(at.f) / one * kAmpsPerLsb;
                uint32_t waiting = tracked & ~s.active;
                int lowest = waiting ? __builtin_ctz(waiting) : -1;
                if (!(at.verdict & kAdd))
                    fail(cycle, fmt("rail %.0f added phase %.0f at count %.0f with filtered %.4f A, threshold %.3f A",
                                    r, p, at.n, ch.filtered_a, at.n * c.add * kAmpsPerLsb));
                if (p != lowest)
                    fail(cycle, fmt("rail %.0f added phase %.0f, lowest tracked inactive phase is %.0f", r, p, lowest));
                if (to > static_cast<int>(std::min<uint32_t>(c.max, t)))
                    fail(cycle, fmt("rail %.0f added to %.0f, above min(MAX, tracked)", r, to));
                if (!env_.h.phase_now[p].ramping) fail(cycle, fmt("added phase %.0f does not ramp in", p));
                ramp_watch_.push_back({p, 0.0});
            } else if (added && !shed) {
                ch.fast = true;
                Sampled at = sampled(s, 1 + kDecide, kFast);
                ch.filtered_a = static_cast<double>(at.f) / one * kAmpsPerLsb;
                ch.total_a = at.total * kAmpsPerLsb;
                if (!(at.verdict & kFast))
                    fail(cycle, fmt("rail %.0f fast add at count %.0f with total %.3f A, capacity %.3f A", r, at.n,
                                    ch.total_a, at.n * c.cap * kAmpsPerLsb));
                if (active != tracked)
                    fail(cycle, "fast add of rail " + std::to_string(r) + " left tracked phases out (" + hex(active) +
                                    " of " + hex(tracked) + ")");
                for (int p = 0; p < kPhases; ++p)
                    if ((active >> p & 1u) && (env_.h.phase_now[p].ramping || env_.h.phase_now[p].ramp_scale != 16))
                        fail(cycle, fmt("phase %.0f ramps in after a fast add", p));
            } else if (shed && !added && __builtin_popcount(shed) == 1) {
                int p = __builtin_ctz(shed);
                ch.phase = p;
                Sampled at = sampled(s, 1 + kDecide, kShed);
                ch.filtered_a = static_cast<double>(at.f) / one * kAmpsPerLsb;
                int highest = 31 - __builtin_clz(s.active);
                if (!(at.verdict & kShed))
                    fail(cycle, fmt("rail %.0f shed phase %.0f at count %.0f with filtered %.4f A, threshold %.3f A",
                                    r, p, at.n, ch.filtered_a, (at.n - 1) * c.shed * kAmpsPerLsb));
                if (p != highest)
                    fail(cycle, fmt("rail %.0f shed phase %.0f, highest active phase is %.0f", r, p, highest));
                if (to < static_cast<int>(c.min)) fail(cycle, fmt("rail %.0f shed to %.0f, below MIN", r, to));
                if (!(tracked >> p & 1u)) fail(cycle, fmt("shed phase %.0f is no longer tracked", p));
            } else {
                fail(cycle, "rail " + std::to_string(r) + " active set went from " + hex(s.active) + " to " +
                                hex(active));
            }
            // every change restarts the dwell; only a fast add may come inside it
            if (s.have_decision && !ch.fast && ch.decided + (kRails - 1) <= s.last_decision + dwell)
                fail(cycle, fmt("rail %.0f changed %.0f cycles after the previous decision, inside the dwell of %.0f",
                                r, static_cast<double>(ch.decided - s.last_decision), static_cast<double>(dwell)));
            if (s.respacing && !ch.fast)
                fail(cycle, fmt("rail %.0f changed its count before re-spacing had converged", r));
            changes.push_back(ch);
            s.have_decision = true;
            s.last_decision = ch.decided;
            s.respacing = true;
            s.respace_from = cycle;
            s.miss_add = s.miss_shed = s.miss_fast = 0;
        } else if (watching && c.en && s.running && on) {
            // a decision the rule calls for must show
            s.miss_fast = (now.verdict & kFast) ? s.miss_fast + 1 : 0;
            s.miss_add = (now.verdict & kAdd) && s.have_decision ? s.miss_add + 1 : 0;
            s.miss_shed = (now.verdict & kShed) && s.have_decision ? s.miss_shed + 1 : 0;
            if (s.miss_fast == kDecide + 2 + kRails)
                fail(cycle, fmt("rail %.0f: total %.3f A above the capacity of %.0f phases, no fast add", r,
                                s.total * kAmpsPerLsb, n));
            if (s.miss_add == kSweep + kDecide + 3 + kRails + (kRails > 1 ? kSweepSlack : 0))
                fail(cycle, fmt("rail %.0f: filtered %.4f A above the add threshold of %.0f phases, no add", r,
                                filtered_amps(r), n));
            if (s.miss_shed == kDecide + 2 + kRails)
                fail(cycle, fmt("rail %.0f: filtered %.4f A below the shed threshold of %.0f phases, no shed", r,
                                filtered_amps(r), n));
        }

        // re-spacing: every active phase on the target of the active set
        if (s.respacing && active) {
            uint32_t period = env_.h.rail_now[r].period;
            uint32_t j = 0;
            bool done = true;
            for (int p = 0; p < kPhases; ++p) {
                if (!(active >> p & 1u)) continue;
                if (env_.h.phase_now[p].offset != interleave_target(j, n, period)) done = false;
                ++j;
            }
            if (done) {
                s.respacing = false;
                worst_respace_cycles = std::max(worst_respace_cycles, cycle - s.respace_from);
            }
        }

        s.history.insert(s.history.begin(), now);
        s.history.pop_back();
        s.active = active;
        s.running = on;
    }

    struct RampWatch {
        int phase;
        double min_current;
    };
    void track_rampins() {
        for (auto it = ramp_watch_.begin(); it != ramp_watch_.end();) {
            if (env_.h.phase_now[it->phase].ramping) {
                it->min_current = std::min(it->min_current, env_.h.plant.phases[it->phase].current);
                ++it;
                continue;
            }
            worst_rampin_current = std::min(worst_rampin_current, it->min_current);
            ++rampins;
            it = ramp_watch_.erase(it);
        }
    }

    TestEnv& env_;
    TransientSink* next_transient_ = nullptr;
    Rail rails_[kRails];
    std::vector<RampWatch> ramp_watch_;
};

// ---------------------------------------------------------------------------
// Bring-up and settings

// The tap judges with the new settings from the COMMIT write on, since the
// commit may be taken before the polling read sees it
bool commit_auto(TestEnv& env, PhmTap& tap, int rail, const AutoSettings& s) {
    bool ok = env.write(trans_addr(rail, kPhmAuto), s.auto_word());
    ok &= env.write(trans_addr(rail, kPhmThr), s.thr_word());
    ok &= env.write(trans_addr(rail, kPhmCap), s.cap_word());
    tap.cfg[rail] = s;
    ok &= env.commit(rail);
    return ok;
}

// Gain table for a rail that runs fewer than its N phases. Above the output
// filter's resonance the plant's gain is proportional to the phase count, so
// we scale the gains by N / n to keep the designed crossover. The table's
// Q2.10 format caps the scale at 4.
bool load_gain_schedule(TestEnv& env, int rail) {
    uint32_t status = env.rail_read(rail, LVR_R_RAIL_STATUS);
    int target = static_cast<int>(LVR_FIELD_GET(status, LVR_RAIL_STATUS_ACTIVE_BANK)) ^ 1;
    const Coefficients& k = env.coef[rail];
    bool ok = true;
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_KP), static_cast<uint32_t>(k.kp) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_KI), static_cast<uint32_t>(k.ki) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_KD), static_cast<uint32_t>(k.kd) & LVR_COEF_MASK);
    ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_POLE), k.pole);
    const double phases = static_cast<double>(phases_of(env, rail).size());
    for (int e = 0; e < kPhases; ++e) {
        double scale = e + 1 <= phases ? phases / (e + 1) : 1.0;
        uint32_t gs = static_cast<uint32_t>(std::min<long>(LVR_GS_MASK, std::lround(scale * LVR_RST_GS)));
        ok &= env.write(LVR_BANK_REG(rail, target, LVR_B_GS(e)), gs);
    }
    ok &= env.rail_write(rail, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
    bool swapped = env.h.run_until([&] {
        uint32_t now = env.rail_read(rail, LVR_R_RAIL_STATUS);
        return !LVR_FIELD_GET(now, LVR_RAIL_STATUS_SWAP_PENDING) &&
               static_cast<int>(LVR_FIELD_GET(now, LVR_RAIL_STATUS_ACTIVE_BANK)) == target;
    }, 4000);
    return ok && swapped;
}

// Rails ON at a light load with the gain table for fewer phases
bool start_for_auto(TestEnv& env, double volts) {
    bool ok = env.start_rails(volts, 0.03);
    for (int r = 0; r < kRails; ++r) ok &= load_gain_schedule(env, r);
    return ok;
}

AutoSettings reset_auto() {
    return AutoSettings::from(0x04010010u, 0x14001E00u, 0x63000u);
}

// The count the rule settles at for a steady current, coming from `from`
int settled_count(const AutoSettings& s, int enabled, double amps, int from) {
    int n = from;
    const double add = s.add * kAmpsPerLsb, shed = s.shed * kAmpsPerLsb;
    int top = static_cast<int>(std::min<uint32_t>(s.max, enabled));
    for (int guard = 0; guard < 64; ++guard) {
        if (n < top && amps > n * add) ++n;
        else if (n > static_cast<int>(s.min) && amps < (n - 1) * shed) --n;
        else break;
    }
    return n;
}

// Steps until the count of every rail has been still for `quiet` cycles
bool settle_counts(TestEnv& env, PhmTap& tap, uint64_t quiet, uint64_t limit) {
    uint64_t end = env.h.cycle + limit;
    while (env.h.cycle < end) {
        size_t before = tap.changes.size();
        env.h.run(quiet);
        if (tap.changes.size() == before) return true;
    }
    return false;
}

// Ramps each rail's load to `amps` at a rate that scales with its count,
// so that the filtered total trails the load by well under the gap between
// the add threshold and the capacity.
// A per-phase rate of 0 stands for 1 A/us over the rail's phases, which is
// the rate the linear loop follows with every phase active.
void ramp_loads(TestEnv& env, PhmTap& tap, const std::vector<double>& amps, double amps_per_us_per_phase) {
    for (int r = 0; r < kRails; ++r) env.h.plant.rails[r].load_target = amps[r];
    for (;;) {
        bool done = true;
        for (int r = 0; r < kRails; ++r) {
            int n = std::max(1, tap.active_count(r));
            double rate = amps_per_us_per_phase > 0.0 ? amps_per_us_per_phase
                                                      : 1.0 / static_cast<double>(phases_of(env, r).size());
            env.h.plant.rails[r].load_slew = rate * n * 1e6;
            done = done && env.h.plant.rails[r].load_current == amps[r];
        }
        if (done) break;
        env.h.run(400);
    }
}

void finish(TestEnv& env, PhmTap* tap, const std::string& test, Checker& c) {
    if (tap) {
        for (const auto& e : tap->errors) std::printf("  phase count: %s\n", e.c_str());
        if (!tap->errors.empty())
            c.expect(false, "phase count: " + tap->errors.front() + " (" + std::to_string(tap->errors.size()) +
                                " in all)");
    }
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    env.report(test, c.reason.empty(), c.reason);
}

}  // namespace

namespace {

// Loads in amps that sit 5 A from every add and shed threshold of the reset
// settings (multiples of 30 A and 20 A)
double clear_level(double amps) { return (std::floor(amps / 10.0) + 0.5) * 10.0; }

std::vector<double> rail_levels(TestEnv& env, double fraction) {
    std::vector<double> amps(kRails);
    for (int r = 0; r < kRails; ++r) amps[r] = clear_level(fraction * env.board[r].full_load);
    return amps;
}

uint32_t nlt_status_count(TestEnv& env, int rail) { return (env.read(trans_addr(rail, kNltStatus)) >> 16) & 0x1Fu; }

// Count, NLT_STATUS, re-spacing and retired currents of every rail against
// the count the rule settles at
void check_plateau(TestEnv& env, PhmTap& tap, const std::string& test, const std::string& label,
                   const std::vector<int>& expected, Checker& c) {
    for (int r = 0; r < kRails; ++r) {
        int count = tap.active_count(r);
        uint32_t phm_count = env.h.rail_now[r].count;
        uint32_t status = nlt_status_count(env, r);
        int retired_held = 0;
        for (int p : phases_of(env, r))
            if (!env.h.phase_now[p].active && env.sb.current.phase[p].phase_i != 0) ++retired_held;
        env.print_figure(test, label + fmt(" rail %.0f load_a %.1f filtered_a %.2f count %.0f expected %.0f", r,
                                           env.h.plant.rails[r].load_current, tap.filtered_amps(r), count,
                                           expected[r]) +
                                   fmt(" phm_count %.0f nlt_status_count %.0f", phm_count, status));
        c.expect(env.h.rail_now[r].seq_state == kOn,
                 label + fmt(": rail %.0f not ON (state %.0f, first fault %.0f), STATUS ", r,
                             env.h.rail_now[r].seq_state, env.h.rail_now[r].first_fault) +
                     hex(env.rail_read(r, LVR_R_STATUS)));
        c.expect(count == expected[r], label + fmt(": rail %.0f runs %.0f phases, the rule gives %.0f", r, count,
                                                   expected[r]));
        c.expect(static_cast<int>(phm_count) == count, label + fmt(": rail %.0f phm_count %.0f, %.0f active", r,
                                                                   phm_count, count));
        c.expect(static_cast<int>(status) == count, label + fmt(": rail %.0f NLT_STATUS count %.0f, %.0f active", r,
                                                                status, count));
        c.expect(retired_held == 0, label + fmt(": rail %.0f has %.0f inactive phases holding a current", r,
                                                retired_held));
    }
}

}  // namespace

// Slow load ramps up and down with PHM_AUTO.EN: the count follows the add
// and shed rule one phase at a time, inside the dwell and MIN..MAX, added
// phases ramp in without negative current and the offsets re-space evenly
LVR_TEST(phm_auto_count) {
    const std::string name = "phm_auto_count";
    env.h.watchdog = env.h.cycle + 12000000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    c.expect(start_for_auto(env, 0.75), "rails did not reach ON with the gain table");
    const AutoSettings s = [] {
        AutoSettings a = reset_auto();
        a.en = true;
        return a;
    }();
    const double rate = 0.2;  // A/us per active phase
    const uint64_t quiet = 3ull * s.dwell * 256;

    std::vector<double> light(kRails, 0.5 * s.shed * kAmpsPerLsb);
    ramp_loads(env, tap, light, rate);
    env.h.run(20000);
    tap.watch(true);
    for (int r = 0; r < kRails; ++r) c.expect(commit_auto(env, tap, r, s), "PHM_AUTO commit refused");

    std::vector<int> count(kRails);
    for (int r = 0; r < kRails; ++r) count[r] = static_cast<int>(phases_of(env, r).size());
    struct Level {
        const char* label;
        int k;          // 0: MIN side, -1: every phase, else k phases
        bool up;
    };
    const Level plan[] = {{"light", 0, false}, {"up_half", 1, true}, {"up_full", -1, true},
                          {"down_half", 1, false}, {"down_light", 0, false}};
    for (const Level& level : plan) {
        if (!c.reason.empty()) break;
        std::vector<double> amps(kRails);
        std::vector<int> expected(kRails);
        for (int r = 0; r < kRails; ++r) {
            int n = static_cast<int>(phases_of(env, r).size());
            int k = level.k < 0 ? n : level.k == 0 ? 1 : (n + 1) / 2;
            double step = (level.up ? s.add : s.shed) * kAmpsPerLsb;
            amps[r] = level.k == 0 ? 0.5 * s.shed * kAmpsPerLsb : (k - 0.5) * step;
            expected[r] = settled_count(s, n, amps[r], count[r]);
        }
        ramp_loads(env, tap, amps, rate);
        c.expect(settle_counts(env, tap, quiet, 30 * quiet), std::string(level.label) + ": count never settled");
        check_plateau(env, tap, name, level.label, expected, c);
        for (int r = 0; r < kRails; ++r) count[r] = tap.active_count(r);
    }

    size_t adds = 0, sheds = 0, fast = 0;
    for (const auto& ch : tap.changes) {
        if (ch.fast) ++fast;
        else if (ch.to > ch.from) ++adds;
        else ++sheds;
    }
    env.print_figure(name, fmt("adds %.0f sheds %.0f fast_adds %.0f rampins %.0f worst_rampin_current_a %.3f",
                               adds, sheds, fast, tap.rampins, tap.worst_rampin_current) +
                               fmt(" worst_respace_us %.2f", tap.worst_respace_cycles * kCycleSeconds * 1e6));
    c.expect(adds > 0 && sheds > 0, "the ramps gave no add or no shed");
    c.expect(fast == 0, "a slow ramp gave a fast add");
    for (int r = 0; r < kRails; ++r) c.expect(tap.fast_pulse_cycles[r].empty(), "phm_fast pulsed without a fast add");
    c.expect(tap.rampins == adds, fmt("%.0f adds, %.0f ramp-ins ended", adds, tap.rampins));
    c.expect(tap.worst_rampin_current >= 0.0,
             fmt("an added phase went to %.3f A during its ramp-in", tap.worst_rampin_current));
    finish(env, &tap, name, c);
}

// MIN and MAX of PHM_AUTO bound the count from both sides
LVR_TEST(phm_auto_limits) {
    const std::string name = "phm_auto_limits";
    env.h.watchdog = env.h.cycle + 6000000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    c.expect(start_for_auto(env, 0.75), "rails did not reach ON with the gain table");
    AutoSettings s = reset_auto();
    s.en = true;
    s.min = 2;
    s.max = 3;
    const double rate = 0.2;
    const uint64_t quiet = 3ull * s.dwell * 256;
    std::vector<double> light(kRails, 0.5 * s.shed * kAmpsPerLsb);
    ramp_loads(env, tap, light, rate);
    env.h.run(20000);
    tap.watch(true);
    for (int r = 0; r < kRails; ++r) c.expect(commit_auto(env, tap, r, s), "PHM_AUTO commit refused");
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled at light load");
    check_plateau(env, tap, name, "light_min2", std::vector<int>(kRails, 2), c);

    // above the add threshold of MAX phases and below their capacity
    std::vector<double> heavy(kRails, (s.max + 0.5) * s.add * kAmpsPerLsb);
    ramp_loads(env, tap, heavy, rate);
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled at heavy load");
    check_plateau(env, tap, name, "heavy_max3", std::vector<int>(kRails, 3), c);

    ramp_loads(env, tap, light, rate);
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled back at light load");
    check_plateau(env, tap, name, "light_again", std::vector<int>(kRails, 2), c);
    size_t fast = 0;
    for (const auto& ch : tap.changes) fast += ch.fast;
    env.print_figure(name, fmt("changes %.0f fast_adds %.0f heavy_a %.1f", static_cast<double>(tap.changes.size()),
                               fast, heavy[0]));
    c.expect(fast == 0, "fast add below the capacity");
    finish(env, &tap, name, c);
}

namespace {

// The phase manager's sweep length and its delay from an add's decision to
// the join: the wanted set changes in d + 1 and the targets that count the
// new phase show L cycles later
constexpr uint64_t kSweepLength = kPhases + 4;
constexpr uint64_t kAddToJoin = kSweepLength + 2;

// Every change of rail 0's count, with the cycle it first shows
class CountLog : public CurrentTap {
public:
    struct Change {
        uint64_t cycle;
        uint32_t from, to;
    };
    explicit CountLog(TestEnv& env) : env_(env) {}
    std::vector<Change> changes;
    uint32_t count() const { return last_; }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        const uint32_t now = env_.h.rail_now[0].count;
        if (have_ && now != last_) changes.push_back({cycle, last_, now});
        last_ = now;
        have_ = true;
    }

private:
    TestEnv& env_;
    uint32_t last_ = 0;
    bool have_ = false;
};

// Committed settings of rail 0 from the cycle after the boundary that took them
struct SetFrom {
    uint64_t from;
    AutoSettings s;
};

const AutoSettings& set_in(const std::vector<SetFrom>& sets, uint64_t cycle) {
    const AutoSettings* s = &sets.front().s;
    for (const SetFrom& x : sets)
        if (x.from <= cycle) s = &x.s;
    return *s;
}

// A shed shows in the cycle after its decision and an add kAddToJoin cycles
// after it, so each change is judged on the set in force at its decision.
// With EN clear every tracked phase joins by itself.
void judge_counts(const CountLog& log, const std::vector<SetFrom>& sets, uint32_t tracked, size_t from,
                  const std::string& label, Checker& c) {
    for (size_t k = from; k < log.changes.size(); ++k) {
        const CountLog::Change& ch = log.changes[k];
        const double at = static_cast<double>(ch.cycle);
        if (ch.to < ch.from) {
            const AutoSettings& s = set_in(sets, ch.cycle - 1);
            const uint32_t bottom = std::max(1u, s.min);
            c.expect(s.en,
                     label + fmt(": count fell from %.0f to %.0f in cycle %.0f with EN clear", ch.from, ch.to, at));
            c.expect(!s.en || (ch.to >= bottom && ch.from == ch.to + 1),
                     label + fmt(": shed from %.0f to %.0f in cycle %.0f against MIN %.0f", ch.from, ch.to, at,
                                 bottom));
        } else {
            const AutoSettings& s = set_in(sets, ch.cycle - kAddToJoin);
            const uint32_t top = std::min(std::max(1u, s.max), tracked);
            c.expect(!s.en || (ch.to <= top && ch.to == ch.from + 1),
                     label + fmt(": add from %.0f to %.0f in cycle %.0f against min(MAX, T) %.0f", ch.from, ch.to,
                                 at, top));
        }
    }
}

// Moves rail 0's error ADC arrival `delta` cycles later in the frame, in the
// cycle before its next conversion would start, so one sample comes 16 +
// delta cycles after the one before. Rail 1's slot is skipped, because the
// port carries one sample per cycle.
void delay_arrival(TestEnv& env, int delta) {
    ErrorAdcRail& adc = env.h.eadc.rails[0];
    const int frame = ErrorAdc::kFrame;
    int target = (adc.arrival + delta) % frame;
    if (kRails > 1 && target == env.h.eadc.rails[1].arrival) target = (target + 1) % frame;
    const int start = ((adc.arrival - adc.latency) % frame + frame) % frame;
    while (static_cast<int>(env.h.cycle % frame) != (start + frame - 1) % frame) env.h.step();
    adc.arrival = target;
}

void write_set(TestEnv& env, const AutoSettings& s, Checker& c) {
    bool ok = env.write(trans_addr(0, kPhmAuto), s.auto_word());
    ok &= env.write(trans_addr(0, kPhmThr), s.thr_word());
    ok &= env.write(trans_addr(0, kPhmCap), s.cap_word());
    c.expect(ok, "PHM_AUTO, PHM_THR or PHM_CAP refused");
}

// COMMIT of rail 0, and the boundary that took it, whose compensator record
// carries the commit flag
bool commit_at(TestEnv& env, uint64_t& boundary) {
    const uint64_t written = env.h.cycle;
    if (!env.commit(0)) return false;
    return env.h.run_until([&] {
        for (auto it = env.h.comp_log.rbegin(); it != env.h.comp_log.rend() && it->cycle > written; ++it)
            if (it->rail == 0 && it->commit) {
                boundary = it->cycle - lvr::kCompLatency;
                return true;
            }
        return false;
    }, 64);
}

// Rail 0 alone at 0.75 V and 10 A per phase; on the large build it runs 14
// phases and rail 1, which stays off, holds the other two
bool start_rail_zero(TestEnv& env, uint32_t tracked) {
    bool ok = true;
    if (kRails > 1) ok &= env.set_phase_map(((1u << kPhases) - 1) & ~((1u << tracked) - 1));
    ok &= env.load_coefficients(0);
    ok &= env.set_output_capacitance(0);
    ok &= env.configure_rail(0, 0.75, LVR_RST_REF_SS_SLEW);
    env.set_load(0, env.default_start_load(0.75));
    ok &= env.enable_rail(0, true);
    ok &= env.wait_state(0, kOn, 1000000);
    env.h.run(40000);
    env.h.plant.rails[0].load_target = 10.0 * tracked;
    env.h.plant.rails[0].load_slew = 1e6;
    ok &= env.wait_load();
    // the filtered current settles on the total
    env.h.run(20000);
    return ok && env.h.rail_now[0].seq_state == kOn;
}

}  // namespace

// A commit of the automatic-count settings lands between a turn and its
// decision: the decision that the turn sampled with the old set is dropped.
// MIN above the count with EN now set must shed nothing, and MAX lowered
// below the count must stop the adds that the old MAX still allowed.
LVR_TEST(phm_commit_generation) {
    const std::string name = "phm_commit_generation";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    CountLog log(env);
    Checker c;
    const uint32_t tracked = kRails > 1 ? 14 : kPhases;
    const double amps = 10.0 * tracked;
    c.expect(start_rail_zero(env, tracked), "rail 0 did not reach ON at 10 A per phase");
    c.expect(load_gain_schedule(env, 0), "gain table not swapped in");
    c.expect(env.h.rail_now[0].count == tracked, fmt("%.0f phases active, %.0f tracked", env.h.rail_now[0].count,
                                                     tracked));
    const AutoSettings at_reset = reset_auto();
    std::vector<SetFrom> sets{{0, at_reset}};

    // MIN one above the tracked phases with EN set: the model holds the count
    AutoSettings high_min = at_reset;
    high_min.en = true;
    high_min.min = tracked + 1;
    high_min.dwell = 2;
    lvr::PhmTurn turn;
    turn.count = turn.tracked = tracked;
    turn.filtered = static_cast<int64_t>(std::lround(amps / kAmpsPerLsb)) << PhmTap::kFrac;
    turn.total = static_cast<int64_t>(std::lround(amps / kAmpsPerLsb));
    turn.cfg = lvr::PhmAutoConfig{true, high_min.min, high_min.max, high_min.dwell, high_min.add, high_min.shed,
                                  high_min.cap, high_min.filt};
    lvr::PhmDecisionLevels held;
    held.count = tracked;
    held.cfg = turn.cfg;
    held.run = held.on = true;
    c.expect(lvr::phm_decide(&turn, held) == lvr::PHM_NONE, "the model changes the count under the high MIN");

    const uint64_t cancelled_start = env.sb.transient.counts.phm_cancelled;
    const int min_landings = 16;
    std::string landings;
    for (int k = 0; k < min_landings && c.reason.empty(); ++k) {
        delay_arrival(env, 1);
        env.h.run(40);
        const size_t first = log.changes.size();
        uint64_t boundary = 0;
        write_set(env, high_min, c);
        c.expect(commit_at(env, boundary), "high MIN not committed");
        sets.push_back({boundary + 1, high_min});
        landings += " " + std::to_string(boundary % ErrorAdc::kFrame);
        env.h.run_until([&] { return env.h.cycle > boundary + 3 * kSweepLength + 600; }, 2000);
        c.expect(log.changes.size() == first && log.count() == tracked,
                 fmt("landing %.0f: the count moved from %.0f with MIN %.0f", k, tracked, high_min.min));
        write_set(env, at_reset, c);
        c.expect(commit_at(env, boundary), "reset settings not committed");
        sets.push_back({boundary + 1, at_reset});
        env.h.run(100);
    }
    judge_counts(log, sets, tracked, 0, "high MIN", c);
    const uint64_t cancelled_min = env.sb.transient.counts.phm_cancelled - cancelled_start;
    env.print_figure(name, fmt("high_min tracked %.0f min %.0f landings %.0f cancelled %.0f count_changes %.0f",
                               tracked, high_min.min, min_landings, static_cast<double>(cancelled_min),
                               static_cast<double>(log.changes.size())) +
                               " boundary_slots" + landings);
    c.expect(cancelled_min > 0, "no commit landed between a turn and a decision that would have shed");

    // Lowered MAX: the count first drops to half the phases, then adds one
    // phase at a time without a dwell, and MAX = `low` lands while the adds
    // run. Each shed is a load step for the loop, so this part runs at 3 A
    // per phase with a dwell of 1024 cycles between sheds.
    env.h.plant.rails[0].load_target = 3.0 * tracked;
    c.expect(env.wait_load(), "the load did not reach 3 A per phase");
    env.h.run(20000);
    const uint32_t low = tracked / 2;
    AutoSettings shed_to_low = at_reset;
    shed_to_low.en = true;
    shed_to_low.min = shed_to_low.max = low;
    shed_to_low.dwell = 4;
    shed_to_low.add = shed_to_low.shed = 0xFFFF;
    AutoSettings climb = at_reset;
    climb.en = true;
    climb.min = 1;
    climb.max = 16;
    climb.dwell = 0;
    climb.add = static_cast<uint32_t>(std::lround(1.0 / kAmpsPerLsb));
    climb.shed = 0;
    AutoSettings lowered = climb;
    lowered.max = low;

    uint64_t cancelled_max = 0;
    const size_t max_first = log.changes.size();
    std::string offsets;
    int iterations = 0;
    for (int boundaries = 2; boundaries <= 4 && c.reason.empty(); ++boundaries) {
        for (int delta = 0; delta < 8 && c.reason.empty(); ++delta) {
            ++iterations;
            uint64_t boundary = 0;
            write_set(env, shed_to_low, c);
            c.expect(commit_at(env, boundary), "MIN = MAX settings not committed");
            sets.push_back({boundary + 1, shed_to_low});
            c.expect(env.h.run_until([&] { return log.count() == low; }, 20000),
                     fmt("the count never fell to %.0f", low));
            // the dwell of the last shed runs on under the next settings
            env.h.run(256 * shed_to_low.dwell + 100);

            uint64_t climb_at = 0, lowered_at = 0;
            write_set(env, climb, c);
            c.expect(commit_at(env, climb_at), "climbing settings not committed");
            sets.push_back({climb_at + 1, climb});
            write_set(env, lowered, c);
            if (delta) delay_arrival(env, delta);
            env.h.run_until([&] {
                const auto& seen = env.h.boundary_log[0];
                return std::count_if(seen.begin(), seen.end(), [&](uint64_t b) { return b > climb_at; }) >=
                       boundaries - 1;
            }, 200);
            const uint64_t cancelled_before = env.sb.transient.counts.phm_cancelled;
            c.expect(commit_at(env, lowered_at), "lowered MAX not committed");
            sets.push_back({lowered_at + 1, lowered});
            const uint32_t at_landing = log.count();
            env.h.run_until([&] { return env.h.cycle > lowered_at + kAddToJoin + 400; }, 2000);
            const uint64_t cancelled = env.sb.transient.counts.phm_cancelled - cancelled_before;
            cancelled_max += cancelled;
            offsets += " " + std::to_string(lowered_at - climb_at);
            env.print_figure(name, fmt("lowered_max boundaries %.0f delta %.0f offset %.0f count_at_landing %.0f"
                                       " count_after %.0f",
                                       boundaries, delta, static_cast<double>(lowered_at - climb_at), at_landing,
                                       log.count()) +
                                       fmt(" cancelled %.0f", static_cast<double>(cancelled)));

            write_set(env, at_reset, c);
            c.expect(commit_at(env, boundary), "reset settings not committed");
            sets.push_back({boundary + 1, at_reset});
            c.expect(env.h.run_until([&] { return log.count() == tracked; }, 20000),
                     "the tracked phases did not join with EN clear");
            c.expect(env.h.run_until([&] {
                for (int p = 0; p < kPhases; ++p)
                    if (env.h.phase_now[p].ramping) return false;
                return true;
            }, 40000), "the joined phases never finished their ramp-in");
        }
    }
    judge_counts(log, sets, tracked, max_first, "lowered MAX", c);
    env.print_figure(name, fmt("lowered_max low %.0f iterations %.0f cancelled %.0f", low, iterations,
                               static_cast<double>(cancelled_max)) +
                               " offsets" + offsets);
    c.expect(cancelled_max > 0, "no lowered MAX landed between a turn and a decision that would have added");
    c.expect(env.h.rail_now[0].seq_state == kOn && env.h.rail_now[0].fault_status == 0,
             fmt("rail 0 left ON (state %.0f, faults 0x%02.0f)", env.h.rail_now[0].seq_state,
                 env.h.rail_now[0].fault_status));
    finish(env, nullptr, name, c);
}

namespace {

// Totals, ISN_TOTAL and the telemetry Iout of every rail against the plant
void match_totals(TestEnv& env, PhmTap& tap, const std::string& test, const std::string& label, Checker& c) {
    const uint64_t cycles = 8000;
    std::vector<double> total_sum(kRails, 0.0);
    Plant::Snapshot a = env.h.plant.snapshot();
    for (uint64_t k = 0; k < cycles; ++k) {
        env.h.step();
        for (int r = 0; r < kRails; ++r) total_sum[r] += static_cast<double>(env.sb.current.rail[r].total);
    }
    Plant::Snapshot b = env.h.plant.snapshot();
    for (int r = 0; r < kRails; ++r) {
        double plant = 0.0;
        for (int p : phases_of(env, r)) plant += Plant::mean_current(a, b, p);
        double fs = env.board[r].full_load;
        double mean_total = total_sum[r] / static_cast<double>(cycles) * kAmpsPerLsb;
        uint32_t word = env.rail_read(r, LVR_R_ISN_TOTAL);
        double reg = static_cast<double>(lvr::sext(LVR_FIELD_GET(word, LVR_ISN_TOTAL_CURRENT), 20)) * kAmpsPerLsb;
        uint32_t in_total = LVR_FIELD_GET(word, LVR_ISN_TOTAL_PHASES);
        int switching = tap.active_count(r);
        env.print_figure(test, label + fmt(" rail %.0f plant_a %.3f isn_total_a %.3f isn_total_reg_a %.3f count %.0f",
                                           r, plant, mean_total, reg, switching) +
                                   fmt(" phases_in_total %.0f", in_total));
        c.expect(std::fabs(mean_total - plant) <= kCurrentAccuracy * fs,
                 label + fmt(": rail %.0f total %.3f A, plant %.3f A", r, mean_total, plant));
        c.expect(std::fabs(reg - plant) <= kCurrentAccuracy * fs,
                 label + fmt(": rail %.0f ISN_TOTAL %.3f A, plant %.3f A", r, reg, plant));
        c.expect(static_cast<int>(in_total) == switching,
                 label + fmt(": rail %.0f ISN_TOTAL counts %.0f phases, %.0f switch", r, in_total, switching));
    }

    // telemetry: a snapshot after two whole default windows at this load
    const uint64_t window = 128ull << LVR_RST_TEL_CTRL;
    Plant::Snapshot w0 = env.h.plant.snapshot();
    env.h.run(2 * window);
    c.expect(env.write(LVR_A_TEL_CMD, LVR_TEL_CMD_SNAPSHOT_MASK), "TEL_CMD write refused");
    env.h.run(2 * 128 + 16);
    Plant::Snapshot w1 = env.h.plant.snapshot();
    for (int r = 0; r < kRails; ++r) {
        double plant = 0.0;
        std::vector<int> list = phases_of(env, r);
        for (int p : list) plant += Plant::mean_current(w0, w1, p);
        double fs = kPhaseAmpsFs * static_cast<double>(list.size());
        double iout = static_cast<int32_t>(env.read(LVR_TEL_RAIL_REG(r, LVR_T_AVG(LVR_TQ_IOUT)))) * kAmpsPerLsb;
        env.print_figure(test, label + fmt(" rail %.0f iout_avg_a %.3f plant_a %.3f error_pct_fs %.3f", r, iout,
                                           plant, std::fabs(iout - plant) / fs * 100.0));
        c.expect(std::fabs(iout - plant) <= kCurrentAccuracy * fs,
                 label + fmt(": rail %.0f IOUT_AVG %.3f A, plant %.3f A", r, iout, plant));
    }
}

}  // namespace

// Shed and re-add by the phase manager across load steps: totals, ISN_TOTAL
// and telemetry follow the plant after every change, and the count moves
// only one way on each plateau, with no add and shed in a loop
LVR_TEST(phm_shed_readd_steps) {
    const std::string name = "phm_shed_readd_steps";
    env.h.watchdog = env.h.cycle + 12000000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    AutoSettings s = reset_auto();
    s.en = true;
    const uint64_t quiet = 3ull * s.dwell * 256;
    c.expect(env.start_rails(0.75, 0.45), "rails did not reach ON");
    for (int r = 0; r < kRails; ++r) c.expect(load_gain_schedule(env, r), "gain table not swapped in");
    ramp_loads(env, tap, rail_levels(env, 0.45), 0.0);
    env.h.run(20000);
    tap.watch(true);
    for (int r = 0; r < kRails; ++r) c.expect(commit_auto(env, tap, r, s), "PHM_AUTO commit refused");

    struct Step {
        const char* label;
        double fraction;
    };
    const Step steps[] = {{"at_45pct", 0.45}, {"down_8pct", 0.08}, {"up_85pct", 0.85}, {"down_45pct", 0.45}};
    size_t plateaus_with_reversal = 0;
    for (const Step& st : steps) {
        if (!c.reason.empty()) break;
        std::vector<double> amps = rail_levels(env, st.fraction);
        size_t first = tap.changes.size();
        ramp_loads(env, tap, amps, 0.0);
        std::vector<int> from(kRails), expected(kRails);
        for (int r = 0; r < kRails; ++r) {
            from[r] = tap.active_count(r);
            expected[r] = settled_count(s, static_cast<int>(phases_of(env, r).size()), amps[r], from[r]);
        }
        c.expect(settle_counts(env, tap, quiet, 30 * quiet), std::string(st.label) + ": count never settled");
        check_plateau(env, tap, name, st.label, expected, c);
        for (int r = 0; r < kRails; ++r) {
            int ups = 0, downs = 0;
            for (size_t k = first; k < tap.changes.size(); ++k) {
                if (tap.changes[k].rail != r) continue;
                (tap.changes[k].to > tap.changes[k].from ? ups : downs)++;
            }
            env.print_figure(name, std::string(st.label) + fmt(" rail %.0f adds %.0f sheds %.0f", r, ups, downs));
            if (ups && downs) {
                ++plateaus_with_reversal;
                // a fast add followed by sheds to the steady count is the rule
                bool fast_then_sheds = false;
                for (size_t k = first; k < tap.changes.size(); ++k)
                    if (tap.changes[k].rail == r && tap.changes[k].fast) fast_then_sheds = ups == 1;
                c.expect(fast_then_sheds, std::string(st.label) + fmt(": rail %.0f added and shed on one plateau", r));
            }
        }
        match_totals(env, tap, name, st.label, c);
        // nothing moves while the load holds
        size_t held = tap.changes.size();
        env.h.run(quiet);
        c.expect(tap.changes.size() == held, std::string(st.label) + ": the count moved while the load held");
    }
    env.print_figure(name, fmt("changes %.0f plateaus_with_both_directions %.0f",
                               static_cast<double>(tap.changes.size()), static_cast<double>(plateaus_with_reversal)));
    finish(env, &tap, name, c);
}

namespace {

// A load ramp past the capacity of the active phases adds every tracked
// phase of the rail at once, without ramp-in, and sets STATUS.PHM_FAST
void fast_add(TestEnv& env, const std::string& name, double amps_per_us, uint32_t min_count, uint32_t max_count) {
    env.h.watchdog = env.h.cycle + 6000000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    AutoSettings s = reset_auto();
    s.en = true;
    s.min = min_count;
    s.max = max_count;
    const uint64_t quiet = 3ull * s.dwell * 256;
    c.expect(start_for_auto(env, 0.75), "rails did not reach ON with the gain table");
    std::vector<double> light(kRails, (s.min - 0.5) * s.shed * kAmpsPerLsb);
    ramp_loads(env, tap, light, 0.2);
    env.h.run(20000);
    tap.watch(true);
    for (int r = 0; r < kRails; ++r) {
        c.expect(commit_auto(env, tap, r, s), "PHM_AUTO commit refused");
        c.expect(env.rail_write(r, LVR_R_IRQ_MASK, kStatusPhmFast), "IRQ_MASK write refused");
    }
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled at light load");
    check_plateau(env, tap, name, "light", std::vector<int>(kRails, static_cast<int>(s.min)), c);
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        c.expect(!(status & kStatusPhmFast), fmt("rail %.0f PHM_FAST set before any fast add", r));
    }
    c.expect(!env.h.pin_irq(), "irq high before any fast add");
    for (int r = 0; r < kRails; ++r)
        for (int p : phases_of(env, r))
            c.expect(tap.transient_phase[p].track, fmt("phase %.0f not tracked while its rail runs", p));

    // a ramp to 10 A past the capacity of the active phases
    const double target = s.min * s.cap * kAmpsPerLsb + 10.0;
    size_t first = tap.changes.size();
    for (int r = 0; r < kRails; ++r) {
        env.h.plant.rails[r].load_target = target;
        env.h.plant.rails[r].load_slew = amps_per_us * 1e6;
        env.h.plant.rails[r].min_output = env.h.plant.rails[r].output;
        env.h.plant.rails[r].max_output = env.h.plant.rails[r].output;
    }
    env.h.clear_pulse_records();
    std::vector<double> sag(kRails), overshoot(kRails);
    std::vector<bool> seen(kRails, false);
    // NLT_STATUS is read as each rail adds, inside the dwell that the fast
    // add starts: once the dwell is over the rail may shed again
    std::vector<uint32_t> status_count(kRails);
    std::vector<uint64_t> read_after(kRails, 0);
    const uint64_t give_up = env.h.cycle + 1000000;
    bool added = true;
    for (int done = 0; done < kRails && added;) {
        std::vector<int> fresh;
        added = env.h.run_until([&] {
            for (int r = 0; r < kRails; ++r) {
                if (!seen[r] && tap.changes_of(r, first) > 0) {
                    // the sag up to this rail's add, then its rise from there
                    seen[r] = true;
                    sag[r] = (0.75 - env.h.plant.rails[r].min_output) * 1e3;
                    env.h.plant.rails[r].max_output = env.h.plant.rails[r].output;
                    fresh.push_back(r);
                }
            }
            return !fresh.empty();
        }, give_up > env.h.cycle ? give_up - env.h.cycle : 0);
        for (int r : fresh) {
            status_count[r] = nlt_status_count(env, r);
            for (size_t k = first; k < tap.changes.size(); ++k)
                if (tap.changes[k].rail == r) {
                    read_after[r] = env.h.cycle - tap.changes[k].cycle;
                    break;
                }
            ++done;
        }
    }
    c.expect(added, "no fast add on every rail");
    // the output's rise after the add, before any protection acts
    env.h.run_until([&] {
        for (int r = 0; r < kRails; ++r)
            if (env.h.rail_now[r].seq_state != kOn) return true;
        return false;
    }, 40000);
    for (int r = 0; r < kRails; ++r) overshoot[r] = (env.h.plant.rails[r].max_output - 0.75) * 1e3;
    env.wait_load();
    env.h.run(20000);

    for (int r = 0; r < kRails; ++r) {
        const PhmTap::Change* fast = nullptr;
        for (size_t k = first; k < tap.changes.size() && !fast; ++k)
            if (tap.changes[k].rail == r) fast = &tap.changes[k];
        std::vector<int> list = phases_of(env, r);
        c.expect(fast && fast->fast, fmt("rail %.0f: the first change after the step is not a fast add", r));
        c.expect(env.h.rail_now[r].seq_state == kOn,
                 fmt("rail %.0f left ON after the fast add (state %.0f, first fault %.0f): sag %.2f mV before it, rise %.2f mV after",
                     r, env.h.rail_now[r].seq_state, env.h.rail_now[r].first_fault, sag[r], overshoot[r]));
        if (!fast) continue;
        // every added phase rises within one of its periods
        uint64_t period = env.h.rail_now[r].period;
        int late = 0;
        double worst_first_rise = 0.0;
        for (int p : list) {
            double first_rise = -1.0;
            for (const Pulse& pulse : env.h.pulses[p]) {
                double cycle = static_cast<double>(pulse.rise_fs) / kCycleFs;
                if (cycle >= static_cast<double>(fast->cycle)) {
                    first_rise = cycle - static_cast<double>(fast->cycle);
                    break;
                }
            }
            if (first_rise < 0.0 || first_rise > static_cast<double>(period) + 8.0) ++late;
            worst_first_rise = std::max(worst_first_rise, first_rise);
        }
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        env.print_figure(name, fmt("rail %.0f fast_add_at_total_a %.3f capacity_a %.3f from %.0f to %.0f", r,
                                   fast->total_a, fast->from * s.cap * kAmpsPerLsb, fast->from, fast->to) +
                                   fmt(" worst_first_rise_cycles %.0f period %.0f sag_before_mv %.2f rise_after_mv %.2f",
                                       worst_first_rise, static_cast<double>(period), sag[r], overshoot[r]) +
                                   fmt(" nlt_status_count %.0f read_after_cycles %.0f", status_count[r],
                                       static_cast<double>(read_after[r])));
        c.expect(fast->to == static_cast<int>(list.size()), fmt("rail %.0f fast add to %.0f of %.0f phases", r,
                                                                fast->to, list.size()));
        c.expect(late == 0, fmt("rail %.0f: %.0f phases did not pulse within a period of the fast add", r, late));
        c.expect(status & kStatusPhmFast, fmt("rail %.0f PHM_FAST not set after the fast add", r));
        size_t fast_changes = 0;
        for (const auto& ch : tap.changes) fast_changes += ch.rail == r && ch.fast;
        c.expect(tap.fast_pulse_cycles[r].size() == fast_changes,
                 fmt("rail %.0f: %.0f phm_fast pulses for %.0f fast adds", r,
                     static_cast<double>(tap.fast_pulse_cycles[r].size()), static_cast<double>(fast_changes)));
        c.expect(std::find(tap.fast_pulse_cycles[r].begin(), tap.fast_pulse_cycles[r].end(), fast->cycle) !=
                     tap.fast_pulse_cycles[r].end(),
                 fmt("rail %.0f: phm_fast not high in the cycle the phases became active", r));
        c.expect(status_count[r] == list.size(), fmt("rail %.0f NLT_STATUS count %.0f after the fast add", r,
                                                     status_count[r]));
    }
    c.expect(env.h.pin_irq(), "irq low with PHM_FAST set and unmasked");

    // W1C clears it, and irq with it
    for (int r = 0; r < kRails; ++r) env.rail_write(r, LVR_R_STATUS, kStatusPhmFast);
    env.h.run(4);
    for (int r = 0; r < kRails; ++r)
        c.expect(!(env.rail_read(r, LVR_R_STATUS) & kStatusPhmFast), fmt("rail %.0f PHM_FAST survived W1C", r));
    c.expect(!env.h.pin_irq(), "irq high after PHM_FAST was cleared");
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled after the step");
    finish(env, &tap, name, c);
}

}  // namespace

// MAX = 1 keeps the ordinary add out, and a slow ramp of 0.1 A/us takes the
// one active phase past its capacity of 48 A
LVR_TEST(phm_fast_add_capacity) { fast_add(env, "phm_fast_add_capacity", 0.1, 1, 1); }

// The same from three active phases (MIN = MAX = 3), so fewer phases join
LVR_TEST(phm_fast_add_from_three) { fast_add(env, "phm_fast_add_from_three", 0.1, 3, 3); }

// Reset MAX and 1 A/us, the rate the linear loop follows with every phase
// active: one phase carries the ramp until the total passes 48 A, before the
// filtered current reaches the add threshold
LVR_TEST(phm_fast_add_after_sag) { fast_add(env, "phm_fast_add_after_sag", 1.0, 1, 16); }

// The requirements' corner case: a setpoint ramp while the phase manager
// adds a phase by itself
LVR_TEST(phm_ramp_during_auto_add) {
    const std::string name = "phm_ramp_during_auto_add";
    env.h.watchdog = env.h.cycle + 6000000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    AutoSettings s = reset_auto();
    s.en = true;
    const uint64_t quiet = 3ull * s.dwell * 256;
    const double from_volts = 0.75, to_volts = 0.90;
    c.expect(start_for_auto(env, from_volts), "rails did not reach ON with the gain table");
    std::vector<double> light(kRails, 0.5 * s.shed * kAmpsPerLsb);
    ramp_loads(env, tap, light, 0.2);
    env.h.run(20000);
    tap.watch(true);
    for (int r = 0; r < kRails; ++r) c.expect(commit_auto(env, tap, r, s), "PHM_AUTO commit refused");
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled at light load");

    // just under the add threshold of one phase
    const double add = s.add * kAmpsPerLsb;
    ramp_loads(env, tap, std::vector<double>(kRails, s.min * add - 4.0), 0.2);
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count moved under the add threshold");
    check_plateau(env, tap, name, "before", std::vector<int>(kRails, static_cast<int>(s.min)), c);

    // The ramp starts, then the load crosses the threshold. The output
    // capacitor's charging current C dV/dt adds to the total that the fast
    // add compares with one phase's capacity, so the slew is chosen to keep
    // that current under 2.5 A: REF_SLEW counts 1/256 DAC LSB per sample,
    // 24.4 V/s per step.
    size_t first = tap.changes.size();
    uint64_t ramp_start = env.h.cycle;
    std::vector<uint32_t> slew(kRails);
    for (int r = 0; r < kRails; ++r) {
        const double volts_per_step = 0.25e-3 / 256.0 / 40e-9;
        slew[r] = std::min<uint32_t>(0x40, static_cast<uint32_t>(2.5 / (env.board[r].capacitance * volts_per_step)));
        env.rail_write(r, LVR_R_REF_SLEW, slew[r]);
        env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(to_volts));
    }
    for (int r = 0; r < kRails; ++r) env.commit(r);
    // The load rises at 0.1 A/us. With one phase on large rail 0's 6 mF,
    // 1 A/us lets that phase's current overshoot the load by about 10 A,
    // past one phase's capacity, and the specification then calls for a
    // fast add instead of the ordinary add this test is about.
    for (int r = 0; r < kRails; ++r) {
        env.h.plant.rails[r].load_target = s.min * add + 6.0;
        env.h.plant.rails[r].load_slew = 0.1e6;
    }
    const uint32_t code = env.setpoint_code(to_volts);
    std::vector<uint64_t> landed(kRails, 0);
    env.h.run_until([&] {
        bool all = true;
        for (int r = 0; r < kRails; ++r) {
            if (!landed[r] && env.h.dac(r) == code) landed[r] = env.h.cycle;
            all = all && landed[r];
        }
        return all;
    }, 400000);
    c.expect(settle_counts(env, tap, quiet, 30 * quiet), "count never settled after the ramp");
    env.h.run(60000);
    for (int r = 0; r < kRails; ++r) {
        const PhmTap::Change* add_seen = nullptr;
        for (size_t k = first; k < tap.changes.size() && !add_seen; ++k)
            if (tap.changes[k].rail == r) add_seen = &tap.changes[k];
        TestEnv::Window w = env.measure(r, 8000);
        double at = add_seen ? static_cast<double>(add_seen->cycle - ramp_start) : -1.0;
        env.print_figure(name, fmt("rail %.0f add_after_cycles %.0f ramp_cycles %.0f count %.0f mean_error_mv %.3f", r,
                                   at, landed[r] ? static_cast<double>(landed[r] - ramp_start) : -1.0,
                                   tap.active_count(r), (w.mean - to_volts) * 1e3) +
                                   fmt(" worst_rampin_current_a %.3f slew %.0f", tap.worst_rampin_current,
                                       static_cast<double>(slew[r])) +
                                   (add_seen ? fmt(" first_change %.0f to %.0f fast %.0f total_a %.3f", add_seen->from,
                                                   add_seen->to, add_seen->fast, add_seen->total_a)
                                             : std::string(" no change")));
        c.expect(landed[r] != 0 && w.dac_min == code && w.dac_max == code,
                 fmt("rail %.0f DAC did not land on the setpoint", r));
        c.expect(add_seen && !add_seen->fast && add_seen->to == add_seen->from + 1,
                 fmt("rail %.0f: no ordinary add after the threshold", r));
        c.expect(add_seen && landed[r] && add_seen->cycle < landed[r],
                 fmt("rail %.0f: the add did not fall inside the ramp", r));
        c.expect(std::fabs(w.mean - to_volts) <= kTarget1Volts,
                 fmt("rail %.0f mean %.3f mV off the setpoint after the ramp", r, (w.mean - to_volts) * 1e3));
        c.expect(env.h.rail_now[r].seq_state == kOn, fmt("rail %.0f left ON (state %.0f, first fault %.0f)", r,
                                                         env.h.rail_now[r].seq_state, env.h.rail_now[r].first_fault));
    }
    c.expect(tap.rampins > 0, "no ramp-in ended");
    c.expect(tap.worst_rampin_current >= 0.0,
             fmt("an added phase went to %.3f A during its ramp-in", tap.worst_rampin_current));
    finish(env, &tap, name, c);
}

namespace {

// LL_CTRL.R_LL in 2^-16 x 4 mOhm
double ll_ohms(uint32_t r_ll) { return static_cast<double>(r_ll) * 4e-3 / 65536.0; }

// A load line that droops a few tens of mV at full load, 0.183 mOhm on the
// memory and auxiliary rails and 0.092 mOhm on the core rail. These values
// put the droop of most points between two DAC codes.
uint32_t default_r_ll(TestEnv& env, int rail) { return env.board[rail].full_load > 200.0 ? 1500u : 3000u; }

// Target 1 with the load line: the mean output against the setpoint minus
// R_LL times the plant's current, the code within -1..+1 with no limit
// cycle and a still DAC code, measured as the target 1 points measure it
void ll_target1(TestEnv& env, const std::string& name, double volts, const std::vector<double>& amps,
                const std::vector<uint32_t>& r_ll) {
    env.h.watchdog = env.h.cycle + 2500000;
    env.reset_all();
    PhmTap tap(env);
    Checker c;
    const uint32_t ll_filt = (0x40000u >> 16) & 0xFu;
    for (int r = 0; r < kRails; ++r)
        c.expect(env.write(trans_addr(r, kLlCtrl), r_ll[r] | ll_filt << 16), "LL_CTRL write refused");
    bool ok = env.start_rails(volts, 0.1);
    c.expect(ok, "rails did not reach ON");
    if (ok) {
        for (int r = 0; r < kRails; ++r) {
            env.h.plant.rails[r].load_target = amps[r];
            env.h.plant.rails[r].load_slew = 1.0e6;
        }
        c.expect(env.wait_load(), "load did not reach its point");
        env.h.run(80000);
    }
    for (int r = 0; ok && r < kRails; ++r) {
        // the totals from five filter time constants before the window on
        tap.clear_ranges();
        env.h.run(8000);
        tap.clear_droop_range();
        Plant::Snapshot a = env.h.plant.snapshot();
        TestEnv::Window w = env.measure(r, 16400);
        Plant::Snapshot b = env.h.plant.snapshot();
        // ff_droop from the load-line rule over the totals of the window
        auto rule = [&](int64_t x) { return std::max<int64_t>(0, (x * r_ll[r] + (1 << 15)) >> 16); };
        int64_t droop_low = rule(tap.total_min[r] - 1), droop_high = rule(tap.total_max[r] + 1);
        double current = 0.0;
        for (int p : phases_of(env, r)) current += Plant::mean_current(a, b, p);
        double droop = ll_ohms(r_ll[r]) * current;
        double expected = volts - droop;
        double error_mv = (w.mean - expected) * 1e3;
        double dac_mv = w.dac_min * 0.25 - expected * 1e3;
        env.print_figure(name, fmt("rail %.0f r_ll %.0f current_a %.3f droop_mv %.3f droop_mod_half_lsb_mv %.3f", r,
                                   r_ll[r], current, droop * 1e3, std::fmod(droop * 1e3, 0.5)) +
                                   fmt(" mean_error_mv %.3f dac %.0f dac_from_expected_mv %.3f", error_mv, w.dac_min,
                                       dac_mv) +
                                   fmt(" code_min %.0f code_max %.0f line_lsb %.3f dac_span %.0f", w.code_min,
                                       w.code_max, w.spectrum_peak, static_cast<double>(w.dac_max - w.dac_min)));
        env.print_figure(name, fmt("rail %.0f ff_droop %.0f..%.0f rule %.0f..%.0f plant_droop_16th %.1f", r,
                                   static_cast<double>(tap.droop_min[r]), static_cast<double>(tap.droop_max[r]),
                                   static_cast<double>(droop_low), static_cast<double>(droop_high),
                                   droop / 15.625e-6));
        c.expect(tap.droop_min[r] >= droop_low && tap.droop_max[r] <= droop_high,
                 fmt("rail %.0f ff_droop %.0f..%.0f outside the rule's %.0f..%.0f from the totals", r,
                     static_cast<double>(tap.droop_min[r]), static_cast<double>(tap.droop_max[r]),
                     static_cast<double>(droop_low), static_cast<double>(droop_high)));
        c.expect(std::fabs(error_mv) <= kTarget1Volts * 1e3,
                 fmt("rail %.0f mean %.3f mV from the setpoint minus the load line", r, error_mv));
        c.expect(w.code_min >= -1 && w.code_max <= 1,
                 fmt("rail %.0f error code left -1..+1 (%.0f..%.0f)", r, w.code_min, w.code_max));
        c.expect(w.dac_max == w.dac_min, fmt("rail %.0f DAC code moved while regulating", r));
        c.expect(w.spectrum_peak <= kLimitCycleLsb, fmt("rail %.0f limit cycle: spectral line %.3f LSB", r,
                                                        w.spectrum_peak));
        c.expect(w.samples >= 1000, "too few error samples");
        c.expect(env.h.rail_now[r].seq_state == kOn, fmt("rail %.0f not ON", r));
    }
    finish(env, &tap, name, c);
}

struct LlTarget1Registrar {
    LlTarget1Registrar() {
        const double volts[] = {0.5, 0.75, 1.0, 1.2};
        const int loads[] = {10, 50, 100};
        for (double v : volts)
            for (int l : loads) {
                char text[64];
                std::snprintf(text, sizeof text, "ll_target1_v%04d_l%03d", static_cast<int>(std::lround(v * 1000)), l);
                std::string n = text;
                test_registry()[n] = [n, v, l](TestEnv& env) {
                    std::vector<double> amps(kRails);
                    std::vector<uint32_t> r_ll(kRails);
                    for (int r = 0; r < kRails; ++r) {
                        amps[r] = env.board[r].full_load * l / 100.0;
                        r_ll[r] = default_r_ll(env, r);
                    }
                    ll_target1(env, n, v, amps, r_ll);
                };
            }
    }
} ll_target1_registrar;

}  // namespace

// The review's case: 0.1 mOhm of load line at a current whose droop is
// 0.37 mV modulo the 0.5 mV error ADC LSB (313.7 A on the core rail, 113.7 A
// on the memory rail); the DAC holds and the mean is within 0.5 mV
LVR_TEST(ll_review_case) {
    std::vector<double> amps(kRails);
    std::vector<uint32_t> r_ll(kRails, 0);
    amps[0] = kRails > 1 ? 313.7 : 113.7;
    r_ll[0] = 1638;
    if (kRails > 1) amps[1] = 0.5 * env.board[1].full_load;
    ll_target1(env, "ll_review_case", 0.75, amps, r_ll);
}

namespace {

struct TransReg {
    const char* name;
    uint32_t offset;
    uint32_t reset;
    uint32_t wmask;  // 0 for read-only
};

// The rail transient block as the register specification gives it
const TransReg kTransRegs[] = {
    {"NLT_CTRL", kNltCtrl, 0x00FFFF04u, 0x0FFFFF0Fu},
    {"NLT_UNDER", kNltUnder, 0x00050028u, 0x01FF01FFu},
    {"NLT_OVER", kNltOver, 0x00050028u, 0x01FF01FFu},
    {"NLT_RPATH", kNltRpath, 0x00001893u, 0x0000FFFFu},
    {"LL_CTRL", kLlCtrl, 0x00040000u, 0x000FFFFFu},
    {"PHM_AUTO", kPhmAuto, 0x04010010u, 0xFFF1F1F1u},
    {"PHM_THR", kPhmThr, 0x14001E00u, 0xFFFFFFFFu},
    {"PHM_CAP", kPhmCap, 0x00063000u, 0x000FFFFFu},
    {"NLT_STATUS", kNltStatus, 0x00000000u, 0u},
    {"NLT_COUT", kNltCout, 0x00000096u, 0xFFFFFFFFu},
};

}  // namespace

// Reset values, write masks and refusals of the rail transient block, and
// the NLT_EVENT and PHM_FAST bits of STATUS and IRQ_MASK
LVR_TEST(reg_transient_block) {
    const std::string name = "reg_transient_block";
    env.h.watchdog = env.h.cycle + 400000;
    env.h.vadc.stall = true;
    env.h.tadc.stall = true;
    env.reset_all();
    env.h.vadc.stall = true;
    env.h.tadc.stall = true;
    Checker c;
    int checked = 0, refused = 0;
    const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au};

    // the header software uses agrees with the specification
    c.expect(LVR_TABLE_LEN(lvr_trans_regs) == sizeof kTransRegs / sizeof kTransRegs[0],
             "header lists another number of transient registers");
    for (size_t k = 0; k < LVR_TABLE_LEN(lvr_trans_regs); ++k) {
        const lvr_reg_desc_t& d = lvr_trans_regs[k];
        const TransReg* spec = nullptr;
        for (const TransReg& reg : kTransRegs)
            if (reg.offset == d.offset) spec = &reg;
        c.expect(spec != nullptr, std::string("header register ") + d.name + " is not in the specification");
        if (!spec) continue;
        c.expect(d.reset == spec->reset && d.wmask == spec->wmask &&
                     d.access == (spec->wmask ? LVR_ACC_SH : LVR_ACC_RO),
                 std::string("header entry of ") + d.name + " differs from the specification");
    }
    for (int r = 0; r < kRails; ++r)
        c.expect(LVR_TRANS_REG(r, LVR_T_PHM_AUTO) == trans_addr(r, kPhmAuto), "header places the block elsewhere");
    c.expect(LVR_STATUS_NLT_EVENT == kStatusNltEvent && LVR_STATUS_PHM_FAST == kStatusPhmFast,
             "header places NLT_EVENT or PHM_FAST elsewhere");

    for (int r = 0; r < kRails; ++r) {
        for (const TransReg& reg : kTransRegs) {
            std::string label = "RAIL" + std::to_string(r) + "." + reg.name;
            uint32_t addr = trans_addr(r, reg.offset);
            ApbResult rd = env.h.apb_read(addr);
            ++checked;
            c.expect(rd.ok && !rd.slverr, label + " read refused");
            c.expect(rd.rdata == reg.reset, label + " reads " + hex(rd.rdata) + ", reset " + hex(reg.reset));
            if (reg.wmask == 0) {
                ApbResult wr = env.write_raw(addr, 0xFFFFFFFFu);
                ++refused;
                c.expect(wr.ok && wr.slverr, label + " write not refused");
                c.expect(env.read(addr) == reg.reset, label + " changed by a refused write");
                continue;
            }
            for (uint32_t pattern : patterns) {
                c.expect(env.write(addr, pattern), label + " write refused");
                uint32_t back = env.read(addr);
                c.expect(back == (pattern & reg.wmask),
                         label + " wrote " + hex(pattern) + ", reads " + hex(back) + ", mask " + hex(reg.wmask));
            }
            // partial strobes are refused without effect
            c.expect(env.write(addr, reg.reset), label + " write refused");
            for (unsigned strb : {0x1u, 0x3u, 0x7u, 0xEu, 0x8u}) {
                ApbResult wr = env.write_raw(addr, ~reg.reset, strb);
                ++refused;
                c.expect(wr.ok && wr.slverr, label + " partial strobe not refused");
            }
            c.expect(env.read(addr) == reg.reset, label + " changed by a partial strobe");
        }
        // words of the block past NLT_STATUS
        for (uint32_t offset = kNltCout + 4; offset < kTransStride; offset += 4) {
            uint32_t addr = trans_addr(r, offset);
            ApbResult rd = env.h.apb_read(addr);
            ApbResult wr = env.write_raw(addr, 0xFFFFFFFFu);
            refused += 2;
            c.expect(rd.ok && rd.slverr && rd.rdata == 0, "unmapped read at " + hex(addr) + " not refused");
            c.expect(wr.ok && wr.slverr, "unmapped write at " + hex(addr) + " not refused");
        }
    }
    // blocks of rails the build does not have, up to the bank space
    for (uint32_t addr = trans_addr(kRails, 0); addr < LVR_A_BANK_BASE; addr += 4) {
        ApbResult rd = env.h.apb_read(addr);
        ApbResult wr = env.write_raw(addr, 0xFFFFFFFFu);
        refused += 2;
        c.expect(rd.ok && rd.slverr && rd.rdata == 0, "unmapped read at " + hex(addr) + " not refused");
        c.expect(wr.ok && wr.slverr, "unmapped write at " + hex(addr) + " not refused");
    }

    // STATUS bits 15 and 16 are clear and W1C; IRQ_MASK keeps them
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        c.expect(!(status & (kStatusNltEvent | kStatusPhmFast)), fmt("rail %.0f NLT_EVENT or PHM_FAST set at reset", r));
        ApbResult wr = env.write_raw(env.rail_addr(r, LVR_R_STATUS), kStatusNltEvent | kStatusPhmFast);
        c.expect(wr.ok && !wr.slverr, fmt("rail %.0f W1C of STATUS bits 15 and 16 refused", r));
        c.expect(!(env.rail_read(r, LVR_R_STATUS) & (kStatusNltEvent | kStatusPhmFast)),
                 fmt("rail %.0f a write of one set STATUS bits 15 or 16", r));
        c.expect(env.rail_write(r, LVR_R_IRQ_MASK, kStatusNltEvent | kStatusPhmFast), "IRQ_MASK write refused");
        uint32_t mask = env.rail_read(r, LVR_R_IRQ_MASK);
        c.expect(mask == (kStatusNltEvent | kStatusPhmFast), fmt("rail %.0f IRQ_MASK reads ", r) + hex(mask));
        c.expect(!env.h.pin_irq(), "irq high with nothing set");
        env.rail_write(r, LVR_R_IRQ_MASK, 0);
    }
    env.print_figure(name, fmt("registers %.0f refusals %.0f rails %.0f", checked, refused, kRails));
    finish(env, nullptr, name, c);
}
