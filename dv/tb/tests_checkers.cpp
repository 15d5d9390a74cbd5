// Short resets and rail 1 transient cases, as the bound checkers see them
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr double kVolts = 0.75;
constexpr double kLoad = 0.3;
constexpr uint64_t kRegulate = 20000;  // 50 us
constexpr int kEfeLatency = 3;
constexpr int kEstimateDelay = 6;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0) {
    char text[256];
    std::snprintf(text, sizeof text, format, a, b, c, d);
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

void finish(TestEnv& env, const std::string& test, Checker& c) {
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    env.report(test, c.reason.empty(), c.reason);
}

bool any_phase_high(const TestEnv& env) {
    for (int p = 0; p < kPhases; ++p)
        if (env.h.pin_drive(p) && env.h.pin_level(p)) return true;
    return false;
}

// Every rail stays ON with no fault and its output inside the reset
// protection window around the setpoint, while the scoreboard compares
// compensator records
void regulate(TestEnv& env, const std::string& when, Checker& c) {
    const double ov = LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_OV_TH) * 0.5e-3;
    const double uv = LVR_FIELD_GET(LVR_RST_PROT_VOUT, LVR_PROT_VOUT_UV_TH) * 0.5e-3;
    const uint64_t comp_before = env.sb.counts.comp;
    double above = 0.0, below = 0.0;
    bool left = false;
    for (uint64_t k = 0; k < kRegulate; ++k) {
        env.h.step();
        for (int r = 0; r < kRails; ++r) {
            left = left || env.h.rail_now[r].seq_state != LVR_SEQ_ON;
            const double d = env.h.plant.rails[r].output - kVolts;
            above = std::max(above, d);
            below = std::max(below, -d);
        }
    }
    uint32_t faults = 0;
    for (int r = 0; r < kRails; ++r) faults |= env.rail_read(r, LVR_R_STATUS) & LVR_STATUS_FAULT_MASK;
    c.expect(!left, when + ": a rail left ON while regulating");
    c.expect(faults == 0, when + ": fault status " + fmt("0x%02.0f", faults));
    c.expect(above < ov && below < uv,
             when + fmt(": output %.2f mV above or %.2f mV below the setpoint", above * 1e3, below * 1e3));
    c.expect(env.sb.counts.comp > comp_before, when + ": no compensator record compared");
}

// A reset of `edges` clock edges from power-up, then a start
void power_up(TestEnv& env, int edges) {
    const std::string test = "reset_short_power_up_len" + std::to_string(edges);
    env.h.watchdog = env.h.cycle + 2000000;
    Checker c;
    c.expect(env.h.cycle == 0, "the harness is past power-up");
    env.reset_all(0.0, edges);

    // the first error sample of every rail, 3 cycles later with e = 16 x code
    env.h.run(2 * ErrorAdc::kFrame + kEfeLatency);
    for (int r = 0; r < kRails; ++r) {
        const std::string rail = "rail " + std::to_string(r);
        if (env.h.eadc_sent[r].empty()) {
            c.expect(false, rail + ": no error sample sent");
            continue;
        }
        const uint64_t due = env.h.eadc_sent[r].front() + kEfeLatency;
        const int want = 16 * env.h.eadc_code_sent[r].front();
        bool seen = false;
        for (const EfeRecord& e : env.h.efe_log)
            if (e.rail == r && e.cycle == due && e.err == want) seen = true;
        c.expect(seen, rail + ": first error sample did not reach lvr_efe" +
                           fmt(" in cycle %.0f with e %.0f", static_cast<double>(due), want));
    }

    c.expect(env.start_rails(kVolts, kLoad), "rails did not reach ON");
    regulate(env, "after the start", c);
    finish(env, test, c);
}

// The specification's event rule over one rail's samples, with EFE_CAL at
// reset (e = 16 x code) and the rail steady throughout. Samples before
// `first` only fill the history.
struct RuleEvent {
    uint64_t start = 0;     // cycle of nlt_event
    uint64_t handback = 0;  // cycle of the handback's nlt_fill, 0 if none
    bool blank = false;
};

struct RuleSettings {
    uint32_t ctrl, mag, slope;
};

std::vector<RuleEvent> rule_events(const std::vector<uint64_t>& port, const std::vector<int>& codes, size_t first,
                                   const std::map<uint64_t, uint32_t>& dac, const RuleSettings& set) {
    const uint32_t k_field = LVR_FIELD_GET(set.ctrl, LVR_NLT_CTRL_K);
    const size_t k = k_field ? k_field : 1;
    const uint32_t dur_field = LVR_FIELD_GET(set.ctrl, LVR_NLT_CTRL_MAX_DUR);
    const int64_t dur = dur_field ? dur_field : 1;
    const int64_t late = LVR_FIELD_GET(set.ctrl, LVR_NLT_CTRL_LATE);
    const int64_t band = 16 * static_cast<int64_t>(LVR_FIELD_GET(set.ctrl, LVR_NLT_CTRL_EXIT));
    const int64_t mag = 16 * static_cast<int64_t>(set.mag);
    const int64_t slope_th = 16 * static_cast<int64_t>(set.slope);

    std::vector<RuleEvent> events;
    std::vector<int64_t> w;
    bool running = false, blank = false, turned = false;
    int64_t count = 0, since = 0;
    for (size_t n = 0; n < port.size(); ++n) {
        const uint64_t v = port[n] + kEfeLatency;
        const int64_t e = 16 * static_cast<int64_t>(codes[n]);
        auto d = dac.find(v - 2);
        w.push_back(e - 8 * static_cast<int64_t>(d == dac.end() ? 0 : d->second));
        if (n < first || n < k) continue;
        const int64_t s = w[n] - w[n - k];
        if (!running) {
            const bool under = e >= mag && s >= slope_th;
            const bool over = e <= -mag && s <= -slope_th;
            if (under || over) {
                events.push_back({v + 1, 0, !under});
                running = true;
                blank = !under;
                turned = false;
                count = 0;
                since = 0;
            }
            continue;
        }
        ++count;
        bool end = count >= dur;
        if (turned) {
            ++since;
            end = end || since >= late;
        } else if (blank ? (e >= -band && s >= 0) : (e <= band && s <= 0)) {
            turned = true;
            end = end || late == 0;
        }
        if (end) {
            events.back().handback = v + 1;
            running = false;
        }
    }
    return events;
}

// NLT_CTRL and equal undershoot and overshoot thresholds of one rail, committed
bool set_transient(TestEnv& env, int rail, const RuleSettings& set) {
    const uint32_t under =
        LVR_FIELD_SET(LVR_NLT_UNDER_MAG, set.mag) | LVR_FIELD_SET(LVR_NLT_UNDER_SLOPE, set.slope);
    const uint32_t over = LVR_FIELD_SET(LVR_NLT_OVER_MAG, set.mag) | LVR_FIELD_SET(LVR_NLT_OVER_SLOPE, set.slope);
    bool ok = env.write(LVR_TRANS_REG(rail, LVR_T_NLT_CTRL), set.ctrl);
    ok &= env.write(LVR_TRANS_REG(rail, LVR_T_NLT_UNDER), under);
    ok &= env.write(LVR_TRANS_REG(rail, LVR_T_NLT_OVER), over);
    return ok && env.commit(rail);
}

// What rail 1 showed around a run of forced error codes
struct ForcedRun {
    std::vector<uint64_t> port;  // port cycles of the rail's samples, forced ones from `first`
    std::vector<int> codes;
    size_t first = 0;
    std::map<uint64_t, uint32_t> dac;
    std::vector<uint64_t> event, fill, blank;  // cycles of nlt_event, nlt_fill and nlt_blank
    bool overlap = false;
    bool steady = true;
    uint64_t model_events = 0, model_blanks = 0, model_fills = 0;
};

// Rail 1's converter is stalled and `codes` go out in its arrival slots
// instead. The first slot is far enough ahead that no conversion is in
// flight for it, so no sample is lost or doubled.
ForcedRun force_rail1(TestEnv& env, const std::vector<int>& codes) {
    const int rail = 1;
    ForcedRun run;
    auto record = [&] {
        const uint64_t now = env.h.cycle - 1;
        const RailLevels& l = env.h.rail_now[rail];
        const TransientRailLevels& t = env.h.trans_now[rail];
        run.dac[now] = l.dac;
        run.steady = run.steady && l.seq_state == LVR_SEQ_ON && l.ref_state == lvr::REF_REG && !l.prebias &&
                     !l.shutdown && !l.hold_low;
        if (t.event) run.event.push_back(now);
        if (t.fill) run.fill.push_back(now);
        if (t.blank) run.blank.push_back(now);
        run.overlap = run.overlap || t.overlap;
    };
    const size_t history = env.h.eadc_sent[rail].size();
    // the DAC behind the samples that the slope looks back to
    for (int k = 0; k < 4 * ErrorAdc::kFrame; ++k) {
        env.h.step();
        record();
    }

    ErrorAdcRail& adc = env.h.eadc.rails[rail];
    uint64_t slot = env.h.cycle + static_cast<uint64_t>(adc.latency);
    while (slot % ErrorAdc::kFrame != static_cast<uint64_t>(adc.arrival)) ++slot;
    adc.stall = true;
    std::vector<uint64_t> forced;
    for (int code : codes) {
        env.h.eadc.force(slot, rail, code);
        forced.push_back(slot);
        slot += ErrorAdc::kFrame;
    }
    const uint64_t before = env.sb.transient.counts.events;
    const uint64_t blanks = env.sb.transient.counts.blanks;
    const uint64_t fills = env.sb.transient.counts.fills;
    // resume once the last forced slot's own conversion would have started
    while (env.h.cycle + static_cast<uint64_t>(adc.latency) < forced.back() + 1) {
        env.h.step();
        record();
    }
    adc.stall = false;
    for (int k = 0; k < 4 * ErrorAdc::kFrame; ++k) {
        env.h.step();
        record();
    }
    run.model_events = env.sb.transient.counts.events - before;
    run.model_blanks = env.sb.transient.counts.blanks - blanks;
    run.model_fills = env.sb.transient.counts.fills - fills;

    // samples from two before the forced ones, as the port carried them
    const auto& sent = env.h.eadc_sent[rail];
    const auto& sent_codes = env.h.eadc_code_sent[rail];
    const size_t from = history >= 2 ? history - 2 : 0;
    for (size_t n = from; n < sent.size(); ++n) {
        if (sent[n] == forced.front()) run.first = run.port.size();
        run.port.push_back(sent[n]);
        run.codes.push_back(sent_codes[n]);
    }
    return run;
}

// The forced codes on the port exactly as asked, in consecutive slots
void check_forced(const ForcedRun& run, const std::vector<int>& codes, Checker& c) {
    bool same = run.port.size() >= run.first + codes.size();
    for (size_t n = 0; same && n < codes.size(); ++n) {
        same = run.codes[run.first + n] == codes[n];
        if (n) same = same && run.port[run.first + n] == run.port[run.first + n - 1] + ErrorAdc::kFrame;
    }
    c.expect(same && run.first >= 2, "rail 1's forced codes did not go out in consecutive slots");
    c.expect(run.steady, "rail 1 was not steady (ON, REG, no prebias, shutdown or hold) around the forced codes");
}

constexpr RuleSettings kResetTransient = {LVR_RST_NLT_CTRL, LVR_FIELD_GET(LVR_RST_NLT_UNDER, LVR_NLT_UNDER_MAG),
                                          LVR_FIELD_GET(LVR_RST_NLT_UNDER, LVR_NLT_UNDER_SLOPE)};
constexpr RuleSettings kRail1Transient = {LVR_RST_NLT_CTRL | LVR_NLT_CTRL_EN_MASK, 60, 10};

// Events the rail shows in NLT_STATUS and STATUS, after a clear of NLT_EVENT
// before the run
uint32_t event_count(TestEnv& env, int rail, bool& status_bit) {
    status_bit = (env.rail_read(rail, LVR_R_STATUS) & LVR_STATUS_NLT_EVENT) != 0;
    return LVR_FIELD_GET(env.read(LVR_TRANS_REG(rail, LVR_T_NLT_STATUS)), LVR_NLT_STATUS_EVENTS);
}

}  // namespace

// rst_n low for one cycle, one cycle after an error sample of the last
// rail, so the internal reset ends inside that sample's load estimate
LVR_TEST(reset_short_mid_traffic) {
    const std::string test = "reset_short_mid_traffic";
    env.h.watchdog = env.h.cycle + 3000000;
    env.reset_all();
    Checker c;
    c.expect(env.start_rails(kVolts, kLoad), "rails did not reach ON");
    env.h.run(20000);

    // an error sample of the last rail with every phase low at the pins
    const int last = kRails - 1;
    const bool found = env.h.run_until([&] {
        if (env.h.efe_log.empty() || any_phase_high(env)) return false;
        const EfeRecord& e = env.h.efe_log.back();
        return e.rail == last && e.cycle + 1 == env.h.cycle;
    }, 20000);
    c.expect(found, "no error sample of the last rail between pulses");
    const uint64_t sample = env.h.cycle - 1;

    // The pulses so far are judged now, because the reset starts the pin
    // records and the scoreboard over
    env.h.check_duty_windows();
    env.h.clear_pulse_records();
    env.h.assert_reset_now();
    env.sb.reset();
    env.h.step();
    env.h.release_reset_now();

    uint64_t live = 0;
    bool estimate = env.h.trans_now[last].load_valid;
    for (uint64_t k = 0; k < 2 * kEstimateDelay; ++k) {
        env.h.step();
        if (!live && env.h.pin_pready()) live = env.h.cycle;
        for (int r = 0; r < kRails; ++r) estimate = estimate || env.h.trans_now[r].load_valid;
    }
    env.print_figure(test, fmt("sample_cycle %.0f reset_cycle %.0f first_live_cycle %.0f",
                               static_cast<double>(sample), static_cast<double>(sample + 1),
                               static_cast<double>(live)));
    // released two edges after rst_n rises, inside the estimate's six cycles
    c.expect(live == sample + 4, fmt("internal reset ended in cycle %.0f, not %.0f", static_cast<double>(live),
                                     static_cast<double>(sample + 4)));
    for (int r = 0; r < kRails; ++r)
        for (uint64_t cycle : env.h.eadc_sent[r])
            c.expect(cycle < sample + 1 || cycle >= live,
                     fmt("rail %.0f error sample in reset cycle %.0f", r, static_cast<double>(cycle)));
    c.expect(!estimate, "a load estimate followed the reset");
    for (int r = 0; r < kRails; ++r) {
        c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_OFF, fmt("rail %.0f not OFF after the reset", r));
        c.expect(env.h.dac(r) == 0, fmt("rail %.0f DAC not zero after the reset", r));
    }
    c.expect(env.rail_read(0, LVR_R_RAIL_CTRL) == 0, "RAIL_CTRL not back at its reset value");

    // outputs discharged through the load, then a fresh start
    const bool discharged = env.h.run_until([&] {
        for (int r = 0; r < kRails; ++r)
            if (env.h.plant.rails[r].output > 1e-3) return false;
        return true;
    }, 400000);
    c.expect(discharged, "outputs did not discharge below 1 mV");
    for (int r = 0; r < kRails; ++r) c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_OFF, fmt("rail %.0f left OFF", r));
    c.expect(env.start_rails(kVolts, kLoad), "rails did not reach ON after the reset");
    regulate(env, "after the reset", c);
    finish(env, test, c);
}

LVR_TEST(reset_short_power_up_len1) { power_up(env, 1); }
LVR_TEST(reset_short_power_up_len2) { power_up(env, 2); }
LVR_TEST(reset_short_power_up_len3) { power_up(env, 3); }
LVR_TEST(reset_short_power_up_len4) { power_up(env, 4); }
LVR_TEST(reset_short_power_up_len5) { power_up(env, 5); }
LVR_TEST(reset_short_power_up_len6) { power_up(env, 6); }

// Rail 0 at the reset transient settings, rail 1 at 60 codes and slope 10
// with EN, and rail 1's codes forced to -5, -20, -45, -50, -48. Rail 0's
// thresholds would start a blank at -45; rail 1's start none.
LVR_TEST(nlt_rail1_own_settings) {
    const std::string test = "nlt_rail1_own_settings";
    env.h.watchdog = env.h.cycle + 2000000;
    Checker c;
    if (kRails == 1) {
        env.report(test, false, "needs the large build");
        return;
    }
    env.reset_all();
    c.expect(env.start_rails(kVolts, kLoad), "rails did not reach ON");
    c.expect(set_transient(env, 1, kRail1Transient), "rail 1 transient settings refused");
    env.h.run(40000);
    env.rail_write(1, LVR_R_STATUS, LVR_STATUS_NLT_EVENT);

    const std::vector<int> codes = {-5, -20, -45, -50, -48};
    ForcedRun run = force_rail1(env, codes);
    check_forced(run, codes, c);
    const auto want = rule_events(run.port, run.codes, run.first, run.dac, kRail1Transient);
    const auto rail0_rule = rule_events(run.port, run.codes, run.first, run.dac, kResetTransient);
    bool status_bit = false;
    const uint32_t count = event_count(env, 1, status_bit);
    env.print_figure(test, fmt("rule_events %.0f rail0_rule_events %.0f design_events %.0f model_events %.0f",
                               static_cast<double>(want.size()), static_cast<double>(rail0_rule.size()),
                               static_cast<double>(run.event.size()), static_cast<double>(run.model_events)));

    c.expect(!rail0_rule.empty() && rail0_rule.front().blank,
             "the codes would not start a blank by rail 0's settings, so the case proves nothing");
    c.expect(want.empty(), "rail 1's settings start an event on the forced codes");
    c.expect(run.event.empty() && run.blank.empty() && !run.overlap, "rail 1 started an event");
    c.expect(count == 0 && !status_bit, fmt("NLT_STATUS shows %.0f events, STATUS.NLT_EVENT %.0f", count, status_bit));
    c.expect(run.model_events == 0, "the model started an event");
    c.expect(!env.h.trans_now[0].hold, "rail 0 holds an event");
    finish(env, test, c);
}

// Both rails at 60 codes and slope 10 with EN, rail 1 forced to -5, -20,
// -70, -60, -40: a blank from the cycle after -70, handed back in the cycle
// after -40, where the output turns (LATE 0)
LVR_TEST(nlt_rail1_equal_handback) {
    const std::string test = "nlt_rail1_equal_handback";
    env.h.watchdog = env.h.cycle + 2000000;
    Checker c;
    if (kRails == 1) {
        env.report(test, false, "needs the large build");
        return;
    }
    env.reset_all();
    c.expect(env.start_rails(kVolts, kLoad), "rails did not reach ON");
    for (int r = 0; r < kRails; ++r)
        c.expect(set_transient(env, r, kRail1Transient), fmt("rail %.0f transient settings refused", r));
    env.h.run(40000);
    env.rail_write(1, LVR_R_STATUS, LVR_STATUS_NLT_EVENT);

    const std::vector<int> codes = {-5, -20, -70, -60, -40};
    ForcedRun run = force_rail1(env, codes);
    check_forced(run, codes, c);
    const auto want = rule_events(run.port, run.codes, run.first, run.dac, kRail1Transient);
    bool status_bit = false;
    const uint32_t count = event_count(env, 1, status_bit);

    const size_t f = run.first;
    const uint64_t start = run.port.size() > f + 4 ? run.port[f + 2] + kEfeLatency + 1 : 0;
    const uint64_t handback = run.port.size() > f + 4 ? run.port[f + 4] + kEfeLatency + 1 : 0;
    env.print_figure(test, fmt("blank_start %.0f handback %.0f design_event %.0f design_fill %.0f",
                               static_cast<double>(start), static_cast<double>(handback),
                               run.event.empty() ? 0.0 : static_cast<double>(run.event.front()),
                               run.fill.empty() ? 0.0 : static_cast<double>(run.fill.front())));

    c.expect(want.size() == 1 && want.front().blank && want.front().start == start &&
                 want.front().handback == handback,
             "the rule does not give one blank from the -70 sample to the -40 sample");
    c.expect(run.event.size() == 1 && run.event.front() == start, "rail 1's event did not start after the -70 sample");
    c.expect(!run.overlap, "rail 1 overlapped");
    c.expect(!run.blank.empty() && run.blank.front() == start && run.blank.back() + 1 == handback &&
                 run.blank.size() == handback - start,
             "rail 1's blank did not run from the -70 sample to the -40 sample");
    c.expect(run.fill.size() == 1 && run.fill.front() == handback, "rail 1 did not hand back after the -40 sample");
    c.expect(count == 1 && status_bit, fmt("NLT_STATUS shows %.0f events, STATUS.NLT_EVENT %.0f", count, status_bit));
    c.expect(run.model_events == 1 && run.model_blanks == 1 && run.model_fills == 1,
             fmt("the model gave %.0f events, %.0f blanks and %.0f fills", static_cast<double>(run.model_events),
                 static_cast<double>(run.model_blanks), static_cast<double>(run.model_fills)));
    c.expect(!env.h.trans_now[0].hold, "rail 0 holds an event");
    finish(env, test, c);
}
