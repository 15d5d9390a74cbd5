// Directed tests that reach what the feature tests leave out
#include <cstdio>
#include <set>
#include <string>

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
