// Directed tests that reach what the feature tests leave out
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "lvr_lid.h"
#include "lvr_model.h"
#include "lvr_regs.h"
#include "testenv.h"

namespace {

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0) {
    char text[320];
    std::snprintf(text, sizeof text, format, a, b, c, d, e);
    return text;
}

std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%X", value);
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

// Loop identification replayed on the measured rail's error samples. The
// model gives the injection that the scoreboard adds at each boundary and
// the sums that the registers must hold at the end.
class LidTap : public CurrentTap {
public:
    explicit LidTap(TestEnv& env) : env_(env) {
        seen_ = env_.h.efe_log.size();
        env_.sb.injection = [this](int rail, uint64_t) { return rail == rail_ ? injection_ : 0; };
    }
    ~LidTap() override { env_.sb.injection = nullptr; }

    // LID_START written now; sample 0 is the rail's first at least 9 cycles
    // after the access phase, which was the cycle before this one
    void start(int rail, uint32_t cfg, uint32_t freq, uint32_t amp) {
        rail_ = rail;
        cfg_ = cfg;
        freq_ = freq;
        amp_ = amp;
        arm_after_ = env_.h.cycle + 8;
        armed_ = true;
    }

    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        for (; seen_ < env_.h.efe_log.size(); ++seen_) {
            const EfeRecord& e = env_.h.efe_log[seen_];
            if (e.rail != rail_) continue;
            if (armed_ && e.cycle >= arm_after_) {
                model.start(cfg_, freq_, amp_);
                phase_ = 0;
                armed_ = false;
            }
            if (!model.running) continue;

            // rows of the quarter-wave table that this sample's sine and cosine read
            if (!model.closing()) {
                uint32_t k = phase_ >> 14;
                rows_sine.insert(row_of(k));
                rows_cosine.insert(row_of((k + 256) & 0x3FF));
            }
            injection_ = model.sample(e.err);
            phase_ = (phase_ + freq_) & 0xFFFFFF;
        }
    }

    lvr::LidModel model;
    std::set<uint32_t> rows_sine, rows_cosine;

private:
    static uint32_t row_of(uint32_t k) { return (k & 0x100) ? 255 - (k & 0xFF) : (k & 0xFF); }

    TestEnv& env_;
    size_t seen_ = 0;
    int rail_ = 0;
    uint32_t cfg_ = 0, freq_ = 0, amp_ = 0, phase_ = 0;
    uint64_t arm_after_ = 0;
    bool armed_ = false;
    int64_t injection_ = 0;
};

const char* const kStateName[] = {"OFF", "SOFTSTART", "ON", "SOFTSTOP", "SHUTDOWN", "WAIT", "LATCHED", "7"};

// States each rail passes through, one entry per change, recorded in every
// cycle, so a change during a register access is not missed
class StatePaths : public CurrentTap {
public:
    explicit StatePaths(TestEnv& env) : env_(env) { restart(); }

    void restart() {
        for (int r = 0; r < kRails; ++r) path[r].assign(1, env_.h.rail_now[r].seq_state);
    }

    bool all_in(int state) const {
        for (int r = 0; r < kRails; ++r)
            if (env_.h.rail_now[r].seq_state != state) return false;
        return true;
    }

    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        for (int r = 0; r < kRails; ++r) {
            int state = env_.h.rail_now[r].seq_state;
            if (state != path[r].back()) path[r].push_back(state);
        }
    }

    std::vector<int> path[kRails];

private:
    TestEnv& env_;
};

std::string path_text(const std::vector<int>& states) {
    std::string text;
    for (int s : states) text += (text.empty() ? "" : " ") + std::string(kStateName[s & 7]);
    return text;
}

uint32_t response_of(int cls, uint32_t response) {
    return (response << LVR_PROT_RESP_SHIFT(cls)) & LVR_PROT_RESP_MASK(cls);
}

// Same bring-up as start_rails up to the enable, so a test can act during soft-start
bool configure_rails(TestEnv& env, double setpoint) {
    bool ok = true;
    if (kRails > 1) {
        uint32_t map = 0;
        for (int p = 0; p < kPhases; ++p) map |= static_cast<uint32_t>(env.h.phase_rail[p]) << p;
        ok &= env.set_phase_map(map);
    }
    for (int r = 0; r < kRails; ++r) {
        ok &= env.load_coefficients(r);
        ok &= env.configure_rail(r, setpoint, LVR_RST_REF_SS_SLEW);
        env.set_load(r, env.default_start_load(setpoint));
    }
    return ok;
}

}  // namespace

// One measurement at 1024 samples per injection period, so the NCO's top ten
// bits take every value and the sine and cosine read all 256 table rows. The
// sums and the count must equal the model's exactly.
LVR_TEST(cov_lid_every_row) {
    const std::string test = "cov_lid_every_row";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    LidTap tap(env);
    c.expect(env.start_rails(0.75, 0.5), "rails did not reach ON");
    env.h.run(20000);

    const int rail = 0;
    const uint32_t inc = 0x4000;
    const uint32_t cfg = (1u << LVR_LID_CFG_PERIODS_SHIFT) | (0u << LVR_LID_CFG_SETTLE_SHIFT) |
                         (static_cast<uint32_t>(rail) << LVR_LID_CFG_RAIL_SHIFT);
    c.expect(env.write(LVR_A_LID_CFG, cfg), "LID_CFG write refused");
    c.expect(env.write(LVR_A_LID_FREQ, inc), "LID_FREQ write refused");
    c.expect(env.write(LVR_A_TEL_CMD, LVR_TEL_CMD_LID_START_MASK), "LID_START refused");
    tap.start(rail, cfg, inc, LVR_RST_LID_AMP);

    // 1024 samples of 16 cycles and the closing one
    uint32_t status = 0;
    uint64_t limit = env.h.cycle + 16 * 1026 + 2000;
    while (env.h.cycle < limit) {
        env.h.run(500);
        status = env.read(LVR_A_TEL_STATUS);
        if (status & (LVR_TEL_STATUS_LID_DONE | LVR_TEL_STATUS_LID_ABORT)) break;
    }
    c.expect(status == LVR_TEL_STATUS_LID_DONE, fmt("TEL_STATUS %.0f at the end of the measurement", status));
    c.expect(tap.model.done, "the model did not finish the measurement");

    lvr_lid_sums_t sums;
    sums.c_sin = lvr_lid_sum40(env.read(LVR_A_LID_CS_LO), env.read(LVR_A_LID_CS_HI));
    sums.c_cos = lvr_lid_sum40(env.read(LVR_A_LID_CC_LO), env.read(LVR_A_LID_CC_HI));
    sums.e_sin = lvr_lid_sum40(env.read(LVR_A_LID_ES_LO), env.read(LVR_A_LID_ES_HI));
    sums.e_cos = lvr_lid_sum40(env.read(LVR_A_LID_EC_LO), env.read(LVR_A_LID_EC_HI));
    sums.count = env.read(LVR_A_LID_COUNT) & LVR_LID_COUNT_VALUE_MASK;
    const lvr::LidSums& m = tap.model.sums;
    env.print_figure(test, fmt("lid_sums cs %.0f cc %.0f es %.0f ec %.0f count %.0f", static_cast<double>(sums.c_sin),
                               static_cast<double>(sums.c_cos), static_cast<double>(sums.e_sin),
                               static_cast<double>(sums.e_cos), sums.count) +
                               fmt(" model cs %.0f cc %.0f es %.0f ec %.0f count %.0f", static_cast<double>(m.cs),
                                   static_cast<double>(m.cc), static_cast<double>(m.es), static_cast<double>(m.ec),
                                   m.count));
    env.print_figure(test, fmt("table_rows sine %.0f cosine %.0f of 256", tap.rows_sine.size(),
                               tap.rows_cosine.size()));
    c.expect(sums.count == 1024, fmt("LID_COUNT %.0f, expected 1024", sums.count));
    c.expect(sums.c_sin == m.cs && sums.c_cos == m.cc && sums.e_sin == m.es && sums.e_cos == m.ec &&
                 sums.count == m.count,
             "loop identification sums or count differ from the model");
    c.expect(tap.rows_sine.size() == 256 && tap.rows_cosine.size() == 256, "not every table row was read");
    c.expect(env.h.rail_now[rail].seq_state == LVR_SEQ_ON, "rail left ON");
    env.write(LVR_A_TEL_STATUS, status);
    finish(env, test, c);
}

// The enable cleared during soft-start: the rail goes to SOFTSTOP and then
// OFF, and no class fires
LVR_TEST(cov_prot_stop_in_softstart) {
    const std::string test = "cov_prot_stop_in_softstart";
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    Checker c;
    StatePaths states(env);
    c.expect(configure_rails(env, 0.75), "rails not configured");
    for (int r = 0; r < kRails; ++r) c.expect(env.enable_rail(r, true), "RAIL_CTRL write refused");
    c.expect(env.h.run_until([&] { return states.all_in(LVR_SEQ_SOFTSTART); }, 20000), "rails did not start");

    // part of the way up the ramp
    env.h.run(4000);
    c.expect(states.all_in(LVR_SEQ_SOFTSTART), "a rail left SOFTSTART early");
    states.restart();
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, false);
    env.h.run_until([&] { return states.all_in(LVR_SEQ_OFF); }, 600000);

    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        env.print_figure(test, fmt("rail %.0f status ", r) + hex(status) + " states " + path_text(states.path[r]));
        c.expect(states.path[r] == std::vector<int>({LVR_SEQ_SOFTSTART, LVR_SEQ_SOFTSTOP, LVR_SEQ_OFF}),
                 fmt("rail %.0f went ", r) + path_text(states.path[r]) + " after the enable was cleared in soft-start");
        c.expect((status & LVR_STATUS_FAULT_MASK) == 0, fmt("rail %.0f STATUS ", r) + hex(status) + " after a clean stop");
    }
    finish(env, test, c);
}

// Input undervoltage with the hiccup response holds the rail in WAIT while
// Vin stays low; the enable cleared there sends it to OFF
LVR_TEST(cov_prot_stop_in_wait) {
    const std::string test = "cov_prot_stop_in_wait";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    StatePaths states(env);
    for (int r = 0; r < kRails; ++r)
        env.rail_write(r, LVR_R_PROT_RESP, response_of(LVR_FC_VIN_UV, LVR_RESP_HICCUP));
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(4000);
    states.restart();
    env.h.plant.vin = 6.0;
    env.h.run_until([&] { return states.all_in(LVR_SEQ_WAIT); }, 40000);
    for (int r = 0; r < kRails; ++r) {
        env.print_figure(test, fmt("rail %.0f states to the wait ", r) + path_text(states.path[r]));
        c.expect(states.path[r] == std::vector<int>({LVR_SEQ_ON, LVR_SEQ_SHUTDOWN, LVR_SEQ_WAIT}),
                 fmt("rail %.0f went ", r) + path_text(states.path[r]) + " on input undervoltage with hiccup");
    }

    env.h.run(8000);
    c.expect(states.all_in(LVR_SEQ_WAIT), "a rail left WAIT with Vin low");
    states.restart();
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, false);
    env.h.run_until([&] { return states.all_in(LVR_SEQ_OFF); }, 200);
    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        env.print_figure(test, fmt("rail %.0f status ", r) + hex(status) + " states after the enable " +
                                   path_text(states.path[r]));
        c.expect(states.path[r] == std::vector<int>({LVR_SEQ_WAIT, LVR_SEQ_OFF}),
                 fmt("rail %.0f went ", r) + path_text(states.path[r]) + " after the enable was cleared in WAIT");
        c.expect(status & LVR_STATUS_FAULT(LVR_FC_VIN_UV), fmt("rail %.0f VIN_UV not in STATUS", r));
    }
    env.h.plant.vin = 12.0;
    finish(env, test, c);
}

// Input undervoltage during soft-stop: the rail goes to SHUTDOWN, and since
// the enable is already low it leaves SHUTDOWN for OFF, not for the response
LVR_TEST(cov_prot_fault_in_softstop) {
    const std::string test = "cov_prot_fault_in_softstop";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    StatePaths states(env);
    c.expect(env.start_rails(0.75, 0.03), "rails did not reach ON");
    env.h.run(4000);
    for (int r = 0; r < kRails; ++r) env.enable_rail(r, false);
    c.expect(env.h.run_until([&] { return states.all_in(LVR_SEQ_SOFTSTOP); }, 200), "rails did not enter SOFTSTOP");
    states.restart();
    env.h.plant.vin = 6.0;
    env.h.run_until([&] { return states.all_in(LVR_SEQ_OFF); }, 400000);

    for (int r = 0; r < kRails; ++r) {
        uint32_t status = env.rail_read(r, LVR_R_STATUS);
        uint32_t first = env.rail_read(r, LVR_R_FIRST_FAULT);
        env.print_figure(test, fmt("rail %.0f status ", r) + hex(status) + " first_fault " + hex(first) + " states " +
                                   path_text(states.path[r]));
        c.expect(states.path[r] == std::vector<int>({LVR_SEQ_SOFTSTOP, LVR_SEQ_SHUTDOWN, LVR_SEQ_OFF}),
                 fmt("rail %.0f went ", r) + path_text(states.path[r]) + " on input undervoltage in soft-stop");
        c.expect(first == LVR_STATUS_FAULT(LVR_FC_VIN_UV), fmt("rail %.0f FIRST_FAULT ", r) + hex(first));
    }
    env.h.plant.vin = 12.0;
    finish(env, test, c);
}

// A load release starts a blank on rail 0, and the enable is cleared while it
// runs. Leaving ON aborts the event, so the blank must end by the cycle after
// the state change, with no fill.
LVR_TEST(cov_nlt_blank_abort) {
    const std::string test = "cov_nlt_blank_abort";
    env.h.watchdog = env.h.cycle + 2000000;
    env.reset_all();
    Checker c;
    const int rail = 0;
    c.expect(env.write(LVR_TRANS_REG(rail, LVR_T_NLT_CTRL), LVR_RST_NLT_CTRL | LVR_NLT_CTRL_EN_MASK),
             "NLT_CTRL write refused");
    c.expect(env.start_rails(0.75, 0.5), "rails did not reach ON");
    env.h.run(4000);

    env.set_load(rail, 0.05, 200.0);
    bool blank = env.h.run_until([&] { return env.h.trans_now[rail].blank; }, 20000);
    c.expect(blank, "the release started no blank");
    env.enable_rail(rail, false);

    // cycle of the state change and of the blank's end
    uint64_t left_on = 0, blank_end = 0;
    bool fill = false;
    env.h.run_until([&] {
        if (!left_on && env.h.rail_now[rail].seq_state != LVR_SEQ_ON) left_on = env.h.cycle;
        if (!blank_end && !env.h.trans_now[rail].blank) blank_end = env.h.cycle;
        fill |= env.h.trans_now[rail].fill;
        return left_on && blank_end;
    }, 2000);
    int state = env.h.rail_now[rail].seq_state;
    env.print_figure(test, fmt("blank %.0f left_on_cycle %.0f blank_end_cycle %.0f fill %.0f state %.0f", blank,
                               static_cast<double>(left_on), static_cast<double>(blank_end), fill, state));
    c.expect(left_on != 0, "the rail did not leave ON after the enable was cleared");
    c.expect(blank_end != 0 && blank_end <= left_on + 1, "the blank outlasted the cycle after the rail left ON");
    c.expect(!fill, "an aborted blank filled");
    c.expect(state == LVR_SEQ_SOFTSTOP || state == LVR_SEQ_OFF, fmt("state %.0f after the enable was cleared", state));
    finish(env, test, c);
}
