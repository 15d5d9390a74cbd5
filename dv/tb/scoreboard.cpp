#include "scoreboard.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "lvr_model_nlt.h"
#include "lvr_regs.h"

namespace {
constexpr int kEfeLatency = 3;
constexpr int kFfLatency = 3;

// A mode change reaches RAIL_STATUS within this many cycles of its record
constexpr uint64_t kDcmReadSlack = 48;
// lvr_comp_dcm visits the rails in turn, at most 295 cycles a visit. A result is
// shown from the end of its visit to the end of the rail's next one, so
// its operands are up to three visits old when the visits alternate
// between two rails. The one-rail build is given the same span because
// the specification does not say whether it skips rail 1's turn.
constexpr uint64_t kDcmVisit = 295;
constexpr uint64_t kDcmSpan = 3 * kDcmVisit + 32;
// dcm_drop_u of a cycle is computed from the operands of six cycles before
constexpr size_t kDropDepth = 6;
}  // namespace

Scoreboard::Scoreboard(Harness& harness)
    : regs(kRails, kPhases), current(harness), transient(harness, current), pulse(harness, current), h_(harness) {
    pulse.on_exact = [this](int rail, uint32_t applied, uint32_t latched) {
        ++counts.pulses_predicted;
        sum_applied[rail] += applied;
        sum_latched[rail] += latched;
        ++sum_pulses[rail];
    };
    transient.reg = [this](int rail, uint32_t offset) {
        return regs.committed(LVR_TRANS_REG(rail, offset));
    };
    transient.reg_global = [this](uint32_t addr) { return regs.shadow(addr); };
    // a handback presets the next run sample's integrator and fills the command filter
    // in discontinuous mode the hand-back command is lvr_comp_dcm's
    transient.on_fill = [this](int rail, uint32_t fill_u) {
        const uint32_t value = comp_[rail].dcm_prev ? h_.rail_now[rail].dcm_u : fill_u;
        comp_[rail].fill_pending = true;
        comp_[rail].fill_u = value;
        ff_[rail].fill(value);
    };
    droop = [this](int rail, uint64_t cycle) { return transient.droop(rail, cycle); };
    reset();
}

void Scoreboard::clear_sums() {
    sum_applied.assign(kRails, 0.0);
    sum_latched.assign(kRails, 0.0);
    sum_pulses.assign(kRails, 0);
}

void Scoreboard::reset() {
    regs.reset();
    current.reset();
    transient.reset();
    pulse.reset();
    pulse_rails_.assign(kRails, RailLevels());
    pulse_have_ = false;
    live_.clear();
    sticky_.assign(kRails, 0);
    nlt_events_.assign(kRails, 0);
    status_clear_.assign(kRails, 0);
    status_clear_cycle_ = 0;
    efe_.assign(kRails, lvr::EfeModel());
    for (auto& e : efe_) e.reset();
    comp_.assign(kRails, lvr::CompState());
    tracker_.assign(kRails, lvr::CompRunTracker());
    for (auto& t : tracker_) t.reset();
    ff_.assign(kRails, lvr::FfRail());
    for (auto& f : ff_) f.reset();
    ref_.assign(kRails, lvr::RefModel());
    for (auto& r : ref_) r.reset();
    slew_.assign(kRails, SlewTrack());
    efe_due_.clear();
    comp_due_.clear();
    ff_due_.clear();
    rail_prev_.assign(kRails, RailLevels());
    dac_model_.assign(kRails, 0);
    dac_model_before_.assign(kRails, 0);
    dac_model_changed_.assign(kRails, 0);
    phase_.assign(kPhases, PhaseTrack());
    ton_history_.assign(kRails, std::deque<TonRecord>());
    gen_period_.assign(kRails, LVR_RST_PWM_PERIOD);
    gen_latest_.assign(kRails, 0);
    gen_next_.assign(kRails, 0);
    gen_use_.assign(kRails, 0);
    clear_sums();
    ref_sample_cycle_.assign(kRails, 0);
    count_pending_.assign(kRails, 0);
    count_effective_.assign(kRails, 0);
    count_since_.assign(kRails, 0);
    min_on_.assign(kRails, 128);
    dmax_.assign(kRails, 922);
    skips.assign(kPhases, SkipCounts());
    rail_dcm.assign(kRails, false);
    model_tons.assign(kRails, std::deque<ModelTon>());
    skip_rail_.assign(kRails, lvr::SkipRail());
    starts_seen_.clear();
    skip_due_.clear();
    last_run_.assign(kRails, false);
    skip_unsure_.assign(kRails, false);
    skip_phase_prev_.assign(kPhases, PhaseLevels());
    settle_.assign(kPhases, 0);
    may_since_.assign(kRails, 0);
    level_.assign(kPhases, false);
    dcm_.assign(kRails, DcmTrack());
    dcm_changed_.assign(kRails, 0);
    floor_split.assign(kRails, FloorSplit());
    de_request_seen_.assign(kRails, 0);
}

void Scoreboard::fail(const std::string& what) {
    ++counts.mismatches;
    if (errors.size() < 40) errors.push_back("cycle " + std::to_string(h_.cycle) + ": " + what);
}

uint32_t Scoreboard::rail_reg(int rail, uint32_t offset) const {
    return regs.committed(LVR_A_RAIL_BASE + LVR_A_RAIL_STRIDE * rail + offset);
}

lvr::EfeConfig Scoreboard::efe_config(int rail) const {
    lvr::EfeConfig c;
    uint32_t cal = rail_reg(rail, LVR_R_EFE_CAL);
    c.offset = static_cast<int>(lvr::sext(LVR_FIELD_GET(cal, LVR_EFE_CAL_OFFSET), 9));
    c.gain = LVR_FIELD_GET(cal, LVR_EFE_CAL_GAIN);
    uint32_t out = rail_reg(rail, LVR_R_EFE_OUTLIER);
    c.threshold = LVR_FIELD_GET(out, LVR_EFE_OUTLIER_TH);
    c.max_replaced = LVR_FIELD_GET(out, LVR_EFE_OUTLIER_MAX);
    return c;
}

lvr::Bank Scoreboard::bank(int rail, int index) const {
    uint32_t base = LVR_A_BANK_BASE + LVR_A_RAIL_STRIDE * rail + LVR_A_BANK_STRIDE * index;
    lvr::Bank b;
    b.kp = lvr::sext(regs.shadow(base + LVR_B_KP), 18);
    b.ki = lvr::sext(regs.shadow(base + LVR_B_KI), 18);
    b.kd = lvr::sext(regs.shadow(base + LVR_B_KD), 18);
    b.pole = regs.shadow(base + LVR_B_POLE);
    b.int_max = lvr::sext(regs.shadow(base + LVR_B_INT_MAX), 20);
    b.int_min = lvr::sext(regs.shadow(base + LVR_B_INT_MIN), 20);
    b.u_max = regs.shadow(base + LVR_B_U_MAX);
    b.u_min = regs.shadow(base + LVR_B_U_MIN);
    for (int k = 0; k < kPhases; ++k) b.gs.push_back(regs.shadow(base + LVR_B_GS(k)));
    b.kp_dcm = lvr::sext(regs.shadow(base + LVR_B_KP_DCM), 18);
    b.ki_dcm = lvr::sext(regs.shadow(base + LVR_B_KI_DCM), 18);
    b.kd_dcm = lvr::sext(regs.shadow(base + LVR_B_KD_DCM), 18);
    return b;
}

lvr::FfConfig Scoreboard::ff_config(int rail) const {
    lvr::FfConfig c;
    c.enable = LVR_FIELD_GET(rail_reg(rail, LVR_R_FF_CTRL), LVR_FF_CTRL_EN);
    c.recip = LVR_FIELD_GET(rail_reg(rail, LVR_R_FF_RECIP), LVR_FF_RECIP_VALUE);
    c.period = LVR_FIELD_GET(rail_reg(rail, LVR_R_PWM_PERIOD), LVR_PWM_PERIOD_CYCLES);
    c.dmax = LVR_FIELD_GET(rail_reg(rail, LVR_R_PWM_MAX_DUTY), LVR_PWM_MAX_DUTY_DUTY);
    c.filt = LVR_FIELD_GET(rail_reg(rail, LVR_R_FF_CTRL), LVR_FF_CTRL_FILT);
    return c;
}

lvr::RefConfig Scoreboard::ref_config(int rail) const {
    lvr::RefConfig c;
    c.setpoint = LVR_FIELD_GET(rail_reg(rail, LVR_R_REF_SETPOINT), LVR_REF_SETPOINT_CODE);
    c.slew = LVR_FIELD_GET(rail_reg(rail, LVR_R_REF_SLEW), LVR_REF_SLEW_STEP);
    c.ss_slew = LVR_FIELD_GET(rail_reg(rail, LVR_R_REF_SS_SLEW), LVR_REF_SS_SLEW_STEP);
    uint32_t m = rail_reg(rail, LVR_R_REF_MARGIN);
    c.margin_hi = LVR_FIELD_GET(m, LVR_REF_MARGIN_HI);
    c.margin_lo = LVR_FIELD_GET(m, LVR_REF_MARGIN_LO);
    uint32_t t = rail_reg(rail, LVR_R_REF_TRIM);
    c.trim = static_cast<int>(lvr::sext(LVR_FIELD_GET(t, LVR_REF_TRIM_TRIM), 12));
    c.hyst = LVR_FIELD_GET(t, LVR_REF_TRIM_HYST);
    c.margin_sel = LVR_FIELD_GET(rail_reg(rail, LVR_R_REF_CTRL), LVR_REF_CTRL_MARGIN);
    c.ov_abs = LVR_FIELD_GET(rail_reg(rail, LVR_R_PROT_OV_ABS), LVR_PROT_OV_ABS_CODE);
    return c;
}

void Scoreboard::eadc_sent(uint64_t cycle, int rail, int code) {
    lvr::EfeSample s = efe_[rail].sample(code, efe_config(rail));
    efe_due_.push_back({cycle + kEfeLatency, rail, s});
}

void Scoreboard::vin_sent(uint64_t cycle, int rail, uint32_t code) { ff_[rail].vin(cycle, code); }

void Scoreboard::apb_done(uint64_t cycle, bool write, uint32_t addr, uint32_t data, unsigned strb,
                          const ApbResult& result) {
    (void)cycle;
    ++counts.apb;
    const lvr::RegInfo* info = regs.find(addr);
    lvr::ApbResult expect = write ? regs.write(addr, data, strb) : regs.read(addr);
    if (expect.slverr != result.slverr) {
        char text[128];
        std::snprintf(text, sizeof text, "%s 0x%03X: pslverr %d, model %d",
                      write ? "write" : "read", addr, result.slverr, expect.slverr);
        fail(text);
    }
    // W1C of STATUS event bits, in the access phase that just ended
    if (write && !result.slverr)
        for (int r = 0; r < kRails; ++r)
            if (addr == LVR_RAIL_REG(r, LVR_R_STATUS)) {
                status_clear_[r] = data & (LVR_STATUS_NLT_EVENT | LVR_STATUS_PHM_FAST);
                status_clear_cycle_ = cycle - 1;
            }
    if (!write && !result.slverr) check_live_read(addr, result.rdata);
    // only values the register model owns are compared
    if (!write && !result.slverr && info &&
        (info->access == lvr::ACC_RW || info->access == lvr::ACC_SH ||
         info->access == lvr::ACC_BK || info->access == lvr::ACC_CMD) &&
        expect.rdata != result.rdata) {
        char text[128];
        std::snprintf(text, sizeof text, "read 0x%03X (%s): 0x%08X, model 0x%08X", addr,
                      info->name.c_str(), result.rdata, expect.rdata);
        fail(text);
    }
    // the DCM bit of RAIL_STATUS follows the applied mode, and is clear in
    // forced conduction
    for (int rail = 0; rail < kRails && !write && !result.slverr; ++rail) {
        if (addr != LVR_A_RAIL_BASE + LVR_A_RAIL_STRIDE * rail + LVR_R_RAIL_STATUS) continue;
        const bool bit = (result.rdata >> LVR_RAIL_STATUS_DCM_SHIFT) & 1u;
        const bool settled = h_.cycle > dcm_changed_[rail] + kDcmReadSlack;
        const bool forced = h_.cycle > de_request_seen_[rail] + kDcmReadSlack;
        ++counts.dcm_reads;
        if (bit && forced)
            fail("rail " + std::to_string(rail) + " RAIL_STATUS shows DCM in forced conduction");
        else if (settled && bit != rail_dcm[rail])
            fail("rail " + std::to_string(rail) + " RAIL_STATUS DCM " + std::to_string(bit) +
                 ", its compensator records use the " + (rail_dcm[rail] ? "discontinuous" : "continuous") + " set");
    }
}

// Every tap of cycle n has reported: keep the model's live registers of n,
// then move the event bits on to n + 1. An event wins over a clear in the
// same cycle, and an NLT event that meets the clear restarts the count at one.
void Scoreboard::live_cycle(uint64_t n) {
    LiveCycle v;
    v.cycle = n;
    for (int r = 0; r < kRails; ++r) {
        const TransientRailLevels& t = h_.transient.rail[r];
        uint32_t state = t.blank ? LVR_NLT_BLANK : t.overlap ? LVR_NLT_OVERLAP : LVR_NLT_NONE;
        v.status.push_back(sticky_[r]);
        v.nlt_status.push_back(LVR_FIELD_SET(LVR_NLT_STATUS_STATE, state) |
                               LVR_FIELD_SET(LVR_NLT_STATUS_EVENTS, nlt_events_[r]) |
                               LVR_FIELD_SET(LVR_NLT_STATUS_COUNT, pulse_rails_[r].count));
        v.isn_total.push_back(LVR_FIELD_SET(LVR_ISN_TOTAL_CURRENT, uint32_t(current.model_total(r)) & 0xFFFFFu) |
                              LVR_FIELD_SET(LVR_ISN_TOTAL_PHASES, current.model_count(r)));
        const uint32_t clear = status_clear_cycle_ == n ? status_clear_[r] : 0;
        const uint32_t set = (t.event ? LVR_STATUS_NLT_EVENT : 0) | (t.phm_fast ? LVR_STATUS_PHM_FAST : 0);
        sticky_[r] = (sticky_[r] & ~clear) | set;
        if (clear & LVR_STATUS_NLT_EVENT) nlt_events_[r] = t.event ? 1 : 0;
        else if (t.event && nlt_events_[r] < 255) ++nlt_events_[r];
    }
    for (int p = 0; p < kPhases; ++p)
        v.ph_current.push_back(LVR_FIELD_SET(LVR_CURRENT_AVG, uint32_t(current.model_phase_i(p)) & 0xFFFFu) |
                               LVR_FIELD_SET(LVR_CURRENT_MID, uint32_t(current.model_sample_mid(p, n)) & 0xFFFFu));
    live_.push_back(v);
    while (live_.size() > 4) live_.pop_front();
}

// A read observes the cycle before its access phase, two cycles before the
// cycle in which the harness reports it
void Scoreboard::check_live_read(uint32_t addr, uint32_t rdata) {
    const uint64_t seen = h_.cycle - 2;
    const LiveCycle* v = nullptr;
    for (const LiveCycle& c : live_)
        if (c.cycle == seen) v = &c;
    if (!v) return;  // reset or the first cycles of the test
    auto compare = [&](const char* name, int index, uint32_t mask, uint32_t expect) {
        ++counts.live_reads;
        if ((rdata & mask) == (expect & mask)) return;
        char text[160];
        std::snprintf(text, sizeof text, "read 0x%03X (%s %d): 0x%08X, model 0x%08X", addr, name, index,
                      rdata & mask, expect & mask);
        fail(text);
    };
    for (int r = 0; r < kRails; ++r) {
        if (addr == LVR_RAIL_REG(r, LVR_R_STATUS))
            compare("STATUS", r, LVR_STATUS_NLT_EVENT | LVR_STATUS_PHM_FAST, v->status[r]);
        if (addr == LVR_TRANS_REG(r, LVR_T_NLT_STATUS)) compare("NLT_STATUS", r, 0xFFFFFFFFu, v->nlt_status[r]);
        if (addr == LVR_RAIL_REG(r, LVR_R_ISN_TOTAL)) compare("ISN_TOTAL", r, 0xFFFFFFFFu, v->isn_total[r]);
    }
    for (int p = 0; p < kPhases; ++p)
        if (addr == LVR_PHCFG_REG(p, LVR_Q_CURRENT)) compare("PH_CURRENT", p, 0xFFFFFFFFu, v->ph_current[p]);
}

void Scoreboard::note_dac(int rail, uint64_t cycle) {
    uint32_t now = ref_[rail].out().dac;
    if (now != dac_model_[rail]) {
        dac_model_before_[rail] = dac_model_[rail];
        dac_model_[rail] = now;
        dac_model_changed_[rail] = cycle;
    }
}

void Scoreboard::efe_seen(const EfeRecord& r) {
    ++counts.efe;
    if (efe_due_.empty()) {
        fail("efe record with no error ADC sample");
    } else {
        ExpectedEfe e = efe_due_.front();
        efe_due_.pop_front();
        if (e.due != r.cycle || e.rail != r.rail || e.sample.e != r.err ||
            e.sample.sat != r.sat || e.sample.outlier != r.outlier) {
            char text[200];
            std::snprintf(text, sizeof text,
                          "efe cycle %llu rail %d e %d sat %d out %d; model cycle %llu rail %d e "
                          "%lld sat %d out %d",
                          static_cast<unsigned long long>(r.cycle), r.rail, r.err, r.sat,
                          r.outlier, static_cast<unsigned long long>(e.due), e.rail,
                          static_cast<long long>(e.sample.e), e.sample.sat, e.sample.outlier);
            fail(text);
        }
    }
    tracker_[r.rail].sample(r.cycle, r.err);
    transient.efe(r);

    // The DAC must hold the code that the reference chose before this sample.
    // A model change within the last two cycles may not have reached the pin.
    if (check_dac) {
        ++counts.dac;
        uint32_t seen = h_.rail_now[r.rail].dac;
        bool recent = r.cycle <= dac_model_changed_[r.rail] + 2;
        if (seen != dac_model_[r.rail] && !(recent && seen == dac_model_before_[r.rail])) {
            fail("rail " + std::to_string(r.rail) + " DAC " + std::to_string(seen) + ", model " +
                 std::to_string(dac_model_[r.rail]));
        }
    }
    // ref_ramp_end: the cycle after a sample that ends soft-start or an
    // up-slew, two cycles after one that clears the down-slew hold
    const lvr::RefOut before = ref_[r.rail].out();
    const uint32_t ramp_before = ref_[r.rail].ramp();
    const int64_t target = lvr::ref_target_of(ref_config(r.rail));
    ref_[r.rail].sample(r.err, r.sat, h_.rail_now[r.rail].seq_state, ref_config(r.rail));
    const lvr::RefOut& after = ref_[r.rail].out();
    const bool up_end = before.state == lvr::REF_REG && after.state == lvr::REF_REG && ramp_before < target &&
                        ref_[r.rail].ramp() == target;
    if ((before.state == lvr::REF_RAMP && after.state == lvr::REF_REG) || up_end) dcm_[r.rail].ramp_end = r.cycle + 1;
    if (before.state == lvr::REF_REG && after.state == lvr::REF_REG && before.down_hold && !after.down_hold &&
        ref_[r.rail].ramp() <= target)
        dcm_[r.rail].ramp_end = r.cycle + 2;
    ref_sample_cycle_[r.rail] = r.cycle;
    slew_[r.rail].sample = true;
    slew_[r.rail].err = r.err;
    slew_[r.rail].sat = r.sat;
}

void Scoreboard::comp_seen(const CompRecordSeen& r) {
    ++counts.comp;
    // the start bit and preset command that lvr_ff takes from the record
    bool start = false;
    uint32_t preset = 0;
    if (comp_due_.empty()) {
        fail("comp record with no boundary");
    } else {
        ExpectedComp e = comp_due_.front();
        start = e.record.start || e.record.fill;
        preset = e.record.preset_u;
        comp_due_.pop_front();
        auto same = [&](const lvr::CompRecord& m) {
            return m.u == r.u && m.run == r.run && m.commit == r.commit && m.swap == r.swap;
        };
        for (const auto& alt : e.ramp_ends)
            if (!same(e.record) && same(alt.first)) {
                e.record = alt.first;
                comp_[r.rail] = alt.second;
                preset = alt.first.preset_u;
            }
        if (e.due != r.cycle || e.rail != r.rail ||
            !(same(e.record) || (e.have_alternate && same(e.alternate)))) {
            char text[240];
            std::snprintf(text, sizeof text,
                          "comp cycle %llu rail %d u %u run %d commit %d swap %d; model cycle "
                          "%llu rail %d u %u run %d commit %d swap %d%s",
                          static_cast<unsigned long long>(r.cycle), r.rail, r.u, r.run, r.commit,
                          r.swap, static_cast<unsigned long long>(e.due), e.rail, e.record.u,
                          e.record.run, e.record.commit, e.record.swap, e.dcm ? " (discontinuous set)" : "");
            fail(text);
        } else if (r.run) {
            if (e.dcm && e.forced) fail("rail " + std::to_string(r.rail) + " discontinuous set in forced conduction");
            if (e.dcm != rail_dcm[r.rail]) dcm_changed_[r.rail] = r.cycle;
            rail_dcm[r.rail] = e.dcm;
            if (e.dcm) ++counts.dcm_samples;
        }
    }

    // the record reaches lvr_ff in this cycle
    if (r.commit) ff_[r.rail].commit(ff_config(r.rail));
    transient.comp_record(r.rail, r.cycle, r.run, r.commit);
    ExpectedFf f;
    f.due = r.cycle + kFfLatency;
    f.rail = r.rail;
    f.ton = ff_[r.rail].ton(r.cycle, r.u, r.run, start, preset);
    f.commit = r.commit;
    f.swap = r.swap;
    f.run = r.run;
    ff_due_.push_back(f);
}

void Scoreboard::ff_seen(const FfRecordSeen& r) {
    ++counts.ff;
    if (ff_due_.empty()) {
        fail("on-time record with no compensator record");
        return;
    }
    ExpectedFf e = ff_due_.front();
    ff_due_.pop_front();
    if (e.run) {
        model_tons[e.rail].push_back({e.due, e.ton});
        if (model_tons[e.rail].size() > 4) model_tons[e.rail].pop_front();
    }
    bool ton_ok = false;
    for (uint32_t t : e.ton) ton_ok = ton_ok || t == r.ton;
    if (e.due != r.cycle || e.rail != r.rail || !ton_ok || e.commit != r.commit ||
        e.swap != r.swap || e.run != r.run) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "ff cycle %llu rail %d ton %u; model cycle %llu rail %d ton %u",
                      static_cast<unsigned long long>(r.cycle), r.rail, r.ton,
                      static_cast<unsigned long long>(e.due), e.rail, e.ton.empty() ? 0 : e.ton[0]);
        fail(text);
    }
    if (r.commit) {
        min_on_[r.rail] =
            lvr::pwm_taken_min_on(LVR_FIELD_GET(rail_reg(r.rail, LVR_R_PWM_MIN_ON), LVR_PWM_MIN_ON_TIME));
        dmax_[r.rail] = LVR_FIELD_GET(rail_reg(r.rail, LVR_R_PWM_MAX_DUTY), LVR_PWM_MAX_DUTY_DUTY);
        uint32_t period =
            lvr::pwm_taken_period(LVR_FIELD_GET(rail_reg(r.rail, LVR_R_PWM_PERIOD), LVR_PWM_PERIOD_CYCLES));
        if (period != gen_period_[r.rail]) ++gen_latest_[r.rail];
        gen_period_[r.rail] = period;
    }
    PulseBoard::Record record;
    record.cycle = r.cycle;
    record.rail = r.rail;
    record.ton = r.ton;
    record.run = r.run;
    record.commit = r.commit;
    record.period = gen_period_[r.rail];
    record.min_on = min_on_[r.rail];
    record.min_off = LVR_FIELD_GET(rail_reg(r.rail, LVR_R_PWM_MIN_OFF), LVR_PWM_MIN_OFF_TIME);
    record.dmax = dmax_[r.rail];
    pulse.record(record);
    dcm_[r.rail].last_ton = r.run ? r.ton : 0;
    last_run_[r.rail] = r.run;
    auto& history = ton_history_[r.rail];
    history.push_back({r.cycle, r.ton, gen_latest_[r.rail]});
    // long enough for a pulse that ends a whole 1333-cycle period later,
    // after two more periods on the command of the previous generation
    if (history.size() > 512) history.pop_front();
}

// The latest on-time command of generation `gen` of the rail as of
// `cycle`, inclusive
uint32_t Scoreboard::ton_at(int rail, uint64_t cycle, uint32_t gen) const {
    uint32_t ton = 0;
    for (const TonRecord& t : ton_history_[rail])
        if (t.cycle <= cycle && t.gen == gen) ton = t.ton;
    return ton;
}

// Generation of the rail's latest record before `cycle`
uint32_t Scoreboard::gen_before(int rail, uint64_t cycle) const {
    uint32_t gen = 0;
    for (const TonRecord& t : ton_history_[rail])
        if (t.cycle < cycle) gen = t.gen;
    return gen;
}

void Scoreboard::phase_start(uint64_t cycle, int phase) {
    PhaseTrack& t = phase_[phase];
    int rail = h_.phase_rail[phase];
    // The period start is rebuilt from pwm_period_start and phm_offset, so
    // the bound of an overlap period allows two cycles either way for the
    // record that the phase latched
    t.prev_start = t.start_cycle;
    t.start_cycle = cycle;
    t.gen = gen_use_[rail];

    starts_seen_.push_back({cycle, phase});
}

// Skip decisions of cycle n, once every level of n is known, and every
// pwm_ph_skip of n against the decisions of n - 2. The period starts are
// the harness's, which run one rail period ahead of lvr_pwm's after a
// re-spacing, so a change of a phase's offset or activity leaves its rail's
// decisions uncompared until the rail may not switch, which resets the
// accumulator on both sides.
void Scoreboard::skip_cycle(uint64_t n) {
    for (int p = 0; p < kPhases; ++p) {
        const PhaseLevels& now = h_.phase_now[p];
        if (now.offset != skip_phase_prev_[p].offset || now.active != skip_phase_prev_[p].active)
            skip_unsure_[h_.phase_rail[p]] = true;
        skip_phase_prev_[p] = now;
    }
    for (int k = 0; k < kRails; ++k) {
        const RailLevels& l = pulse_rails_[k];
        const uint32_t command = ton_at(k, n - 1, gen_use_[k]);
        const uint32_t m = min_on_[k] * 16;
        const bool below = command < m;
        const bool may = l.run && last_run_[k] && !l.prebias && !l.shutdown && !l.hold_low && !l.stale &&
                         !transient.rail[k].blank;
        for (const auto& start : starts_seen_) {
            const int p = start.second;
            if (start.first != n || h_.phase_rail[p] != k) continue;
            const PhaseLevels& pl = h_.phase_now[p];
            const bool settled = (pl.active || h_.transient.phase[p].track) && settle_[p] == 6;
            phase_[p].skip_period = settled && may && pl.active && !pl.fault && below;
            if (!phase_[p].skip_period) continue;
            skip_rail_[k].ask(p, n);
            ++skips[p].periods;
            skips[p].command += command;
        }
        if (!may) {
            skip_unsure_[k] = false;
            may_since_[k] = n + 1;
        }
        for (const lvr::SkipRail::Decision& d : skip_rail_[k].step(n, may, below, command, m)) {
            ++counts.skip_decisions;
            if (skip_unsure_[k]) ++counts.skip_unsure;
            if (d.pulse) ++skips[d.phase].predicted;
            else {
                if (!skip_unsure_[k]) ++counts.skip_flags;
                skip_due_.push_back({n + 2, d.phase});
            }
        }
    }
    starts_seen_.clear();

    // settle counts of the next cycle: a phase that was not kept starts
    // again, and a kept one counts its cycles at a low level up to six
    for (int p = 0; p < kPhases; ++p) {
        const bool kept = h_.phase_now[p].active || h_.transient.phase[p].track;
        if (!kept) settle_[p] = 0;
        else if (settle_[p] < 6 && !level_[p]) ++settle_[p];
    }

    // The harness rebuilds the period starts from the rail's first
    // pwm_period_start, and on the large build the first rail period after
    // a start showed a skip two cycles off, so that period is not compared
    for (int p = 0; p < kPhases; ++p) {
        const int k = h_.phase_rail[p];
        if (skip_unsure_[k] || n < may_since_[k] + gen_period_[k]) continue;
        bool expected = false;
        for (const auto& due : skip_due_) expected = expected || (due.first == n && due.second == p);
        if (current.phase[p].skip != expected)
            fail("phase " + std::to_string(p) + " pwm_ph_skip " + std::to_string(current.phase[p].skip) +
                 ", model " + std::to_string(expected) + " (accumulator " +
                 std::to_string(skip_rail_[h_.phase_rail[p]].accumulator()) + ")");
    }
    while (!skip_due_.empty() && skip_due_.front().first <= n) skip_due_.pop_front();
}

void Scoreboard::rail_seen(uint64_t cycle, int rail, const RailLevels& l) {
    // every tap of the cycle before has reported by now
    if (h_.in_reset()) {
        if (pulse_have_) pulse.reset();
        pulse_have_ = false;
        live_.clear();
        sticky_.assign(kRails, 0);
        nlt_events_.assign(kRails, 0);
    } else if (rail == 0 && pulse_have_ && pulse_cycle_ + 1 == cycle) {
        if (check_pulses) pulse.step(pulse_cycle_, pulse_rails_);
        live_cycle(pulse_cycle_);
        skip_cycle(pulse_cycle_);
    }
    pulse_rails_[rail] = l;
    pulse_cycle_ = cycle;
    pulse_have_ = !h_.in_reset();
    regs.set_rail_off(rail, l.seq_state == lvr::RAIL_OFF);
    // The wrap was the cycle before, and a record in the wrap cycle joins
    // the queue after the move
    if (l.period_start) {
        gen_use_[rail] = gen_next_[rail];
        gen_next_[rail] = gen_before(rail, cycle - 1);
    }
    // a sample's DAC update takes TRIM, the hysteresis and the droop of the next
    // cycle, and a return to PARK takes PROT_OV_ABS one cycle after that
    if (ref_[rail].dac_pending() && ref_sample_cycle_[rail] < cycle) {
        lvr::RefConfig c = ref_config(rail);
        c.droop = droop ? droop(rail, cycle) : 0;
        ref_[rail].apply_dac(c);
        note_dac(rail, cycle);
    }
    tracker_[rail].level(cycle, l.run && !l.prebias);
    if (l.start) comp_[rail] = lvr::CompState();
    const bool event = ref_[rail].sequencer(l.seq_state, l.start, ref_config(rail));
    if (event) note_dac(rail, cycle);
    step_slew(cycle, rail, event);
    if (!(l.run && !l.prebias)) {
        comp_[rail] = lvr::CompState();
        rail_dcm[rail] = false;
    }
    regs.swap_ready(rail, l.swap_ready);

    // a phase count first seen in cycle C sets the coefficients of boundaries from C + 9
    if (l.count != count_pending_[rail]) {
        count_pending_[rail] = l.count;
        count_since_[rail] = cycle;
    }
    if (cycle >= count_since_[rail] + 9) count_effective_[rail] = count_pending_[rail];
    if (!h_.in_reset()) dcm_cycle(cycle, rail, l);

    if (l.boundary) {
        lvr::CompRunTracker::Taken taken = tracker_[rail].take(cycle);
        int active = regs.active_bank(rail);
        bool swap = l.swap_taken;
        int index = swap ? active ^ 1 : active;
        lvr::CompContext ctx;
        ctx.rail = rail;
        ctx.boundary = cycle;
        ctx.e = taken.e;
        ctx.inj = injection ? injection(rail, cycle) : 0;
        const bool de_request = lvr::comp_de_request(l.de, l.down, l.de_en);
        if (de_request) de_request_seen_[rail] = cycle;
        const lvr::DcmResult light = dcm_predict(cycle, rail, l);
        ctx.set = lvr::effective_set(bank(rail, index), static_cast<int>(count_effective_[rail]), index);
        ctx.hold = transient.hold(rail);
        ctx.run = taken.run;
        ctx.start = taken.start;
        ctx.dac = l.dac;
        ctx.de_request = lvr::comp_de_request(l.de, l.down, l.de_en);
        ctx.dcm = ctx.de_request && l.de_en && light.light;
        ctx.dcm_u = light.command;
        ctx.dcm_drop_u = dcm_[rail].drops.size() > kDropDepth ? dcm_[rail].drops.front() : 0;
        // the end of a ramp pulsed before this boundary, taken by this sample if it runs
        DcmTrack& track = dcm_[rail];
        ctx.ramp_end = track.end_pending && track.end_at < cycle;
        std::vector<uint32_t> load_commands;
        if (ctx.ramp_end) {
            load_commands = dcm_load_commands(rail, l.dcm_light);
            ctx.dcm_load_u = load_commands.front();
        }
        if (taken.run && ctx.ramp_end) track.end_pending = false;
        ctx.capped = l.capped;
        if (ctx.dcm)
            ctx.set = lvr::dcm_set(bank(rail, index), static_cast<int>(count_effective_[rail]), index);
        ctx.ceiling = l.ceiling;
        ctx.swap = swap;
        bool commit = regs.boundary(rail);
        ctx.commit = commit;
        if (swap) regs.swap_taken(rail);

        lvr::CompState before = comp_[rail];
        ExpectedComp e;
        e.due = cycle + lvr::kCompLatency;
        e.rail = rail;
        e.record = lvr::comp_step(comp_[rail], ctx);
        // a ramp-end preset may take the load command of any recent visit
        if (ctx.ramp_end && ctx.dcm && e.record.fill && load_commands.size() > 1) {
            e.ramp_ends.push_back({e.record, comp_[rail]});
            for (size_t k = 1; k < load_commands.size(); ++k) {
                lvr::CompState alt = before;
                lvr::CompContext c2 = ctx;
                c2.dcm_load_u = load_commands[k];
                const lvr::CompRecord rec = lvr::comp_step(alt, c2);
                e.ramp_ends.push_back({rec, alt});
            }
        }
        // a ceiling that moves inside the pipeline may be taken late
        e.have_alternate = false;
        if (rail_prev_[rail].ceiling != l.ceiling) {
            lvr::CompState alt = before;
            lvr::CompContext c2 = ctx;
            c2.ceiling = rail_prev_[rail].ceiling;
            e.alternate = lvr::comp_step(alt, c2);
            e.have_alternate = true;
        }

        e.dcm = ctx.dcm;
        e.forced = !de_request;
        if (ctx.run && ctx.dcm && (e.record.start || e.record.fill)) ++counts.mode_presets;
        if (ctx.run && ctx.dcm && ctx.ramp_end && e.record.fill) ++counts.ramp_ends;
        comp_due_.push_back(e);
    }
    rail_prev_[rail] = l;
}

// Every dcm_load_u that a visit of the recent operands gives, newest first.
// The second pass reads L later in the visit than the first pass's
// operands, so every recent L is paired with every recent operand set.
std::vector<uint32_t> Scoreboard::dcm_load_commands(int rail, bool light) const {
    std::vector<uint32_t> out, loads;
    const DcmTrack& t = dcm_[rail];
    for (size_t k = t.operands.size(); k-- > 0;)
        if (std::find(loads.begin(), loads.end(), t.operands[k].second.load) == loads.end())
            loads.push_back(t.operands[k].second.load);
    for (size_t k = t.operands.size(); k-- > 0;)
        for (uint32_t load : loads) {
            lvr::DcmOperands o = t.operands[k].second;
            o.load = load;
            const uint32_t u = lvr::dcm_visit(o, light).load_command;
            if (std::find(out.begin(), out.end(), u) == out.end()) out.push_back(u);
        }
    if (out.empty()) out.push_back(0);
    return out;
}

std::vector<lvr::DcmOperands> Scoreboard::dcm_operands(int rail) const {
    std::vector<lvr::DcmOperands> out;
    for (const auto& held : dcm_[rail].operands) out.push_back(held.second);
    return out;
}

// Operands of lvr_comp_dcm's engine as they stand in this cycle. The
// boundary's total reaches the filter one cycle late, because the current
// tap reports after this one.
void Scoreboard::dcm_cycle(uint64_t cycle, int rail, const RailLevels& l) {
    DcmTrack& t = dcm_[rail];
    if (t.ramp_end && t.ramp_end + 1 == cycle) t.filtered = int64_t(t.load) << 8;
    else if (t.filter_due) t.filtered = lvr::dcm_filter_step(t.filtered, lvr::dcm_average_value(t.input_average));
    if (t.filter_due)
        t.input_average = lvr::dcm_average_step(t.input_average, current.rail[rail].est_total, lvr::kDcmInputShift);
    t.filter_due = l.boundary;

    // averaged load estimate
    const TransientRailLevels& trans = transient.rail[rail];
    t.load = lvr::dcm_average_value(t.load_average);
    if (trans.load_present && trans.load_valid)
        t.load_average = lvr::dcm_average_step(t.load_average, trans.load_est, lvr::kDcmLoadShift);

    // path drop, six cycles through its pipeline
    const uint32_t rpath = LVR_FIELD_GET(regs.committed(LVR_TRANS_REG(rail, LVR_T_NLT_RPATH)), LVR_NLT_RPATH_VALUE);
    t.drops.push_back(static_cast<uint32_t>(std::max<int64_t>(lvr::nlt_drop(t.load, rpath, l.count), 0)));
    while (t.drops.size() > kDropDepth + 1) t.drops.pop_front();
    if (t.ramp_end == cycle) {
        t.end_pending = true;
        t.end_at = cycle;
    }
    if (!(l.run && !l.prebias)) t.end_pending = false;

    lvr::DcmOperands o;
    o.current = static_cast<uint32_t>(t.filtered >> 8);
    o.count = std::max<uint32_t>(l.count, 1);
    for (int p = 0; p < kPhases; ++p) {
        const int owner = kRails > 1 ? static_cast<int>((current.phase_map() >> p) & 1u) : 0;
        if (owner != rail) continue;
        o.inductance = LVR_FIELD_GET(regs.shadow(LVR_PHCFG_REG(p, LVR_Q_IND)), LVR_IND_NH);
        break;
    }
    o.vin = l.vin;
    o.dac = l.dac;
    o.vf = LVR_FIELD_GET(rail_reg(rail, LVR_R_ISN_CTRL), LVR_ISN_CTRL_VF);
    o.ton = t.last_ton;
    o.min_on = 16 * lvr::pwm_taken_min_on(LVR_FIELD_GET(rail_reg(rail, LVR_R_PWM_MIN_ON), LVR_PWM_MIN_ON_TIME));
    o.load = t.load;

    // P and S both come from lvr_ff's config of the latest commit record,
    // so no operand set pairs a new period with the scale of the old one
    const lvr::FfConfig& f = ff_[rail].config();
    o.period = f.period;
    o.scale = lvr::ff_scale(f.period, f.enable ? lvr::ff_recip(ff_[rail].latest_vin()) : f.recip);

    // For 16 cycles after a Vin sample lvr_ff may still apply the scale of
    // the Vin before, while ff_vin already holds the new code, so a visit
    // may take the new v with the old S. Both sets are kept, the old S first.
    std::vector<lvr::DcmOperands> now(1, o);
    if (f.enable && ff_[rail].vin_settling(cycle)) {
        lvr::DcmOperands before = o;
        before.scale = lvr::ff_scale(f.period, lvr::ff_recip(ff_[rail].previous_vin()));
        if (!(before == o)) now.insert(now.begin(), before);
    }
    for (const lvr::DcmOperands& x : now) {
        const size_t size = t.operands.size();
        const bool held =
            (size > 0 && t.operands[size - 1].second == x) || (size > 1 && t.operands[size - 2].second == x);
        if (!held) t.operands.push_back({cycle, x});
    }
    while (t.operands.size() > 1 && t.operands[1].first + kDcmSpan <= cycle) t.operands.pop_front();
}

// The light flag and the command of a boundary must each be a visit's
// result for operands that held within the last visits of the rail. The
// engine shows a visit's flag about 80 cycles before its command, so the
// two are judged apart. After a mismatch the scoreboard goes on with the
// values seen, so that one wrong visit gives one error rather than a wrong
// compensator record in every sample.
lvr::DcmResult Scoreboard::dcm_predict(uint64_t cycle, int rail, const RailLevels& l) {
    const DcmTrack& t = dcm_[rail];
    ++counts.dcm_checks;
    bool light_ok = false, command_ok = false;
    size_t light_visit = 0;
    lvr::DcmResult newest;
    for (size_t k = t.operands.size(); k-- > 0;) {
        const lvr::DcmResult r = lvr::dcm_visit(t.operands[k].second, l.dcm_light);
        if (k + 1 == t.operands.size()) newest = r;
        const uint64_t held_until = k + 1 < t.operands.size() ? t.operands[k + 1].first : cycle;
        if (!light_ok && r.light == l.dcm_light) {
            light_ok = true;
            light_visit = k;
            counts.dcm_age = std::max(counts.dcm_age, cycle - held_until);
        }
        if (!command_ok && r.command == l.dcm_u) {
            command_ok = true;
            counts.dcm_age = std::max(counts.dcm_age, cycle - held_until);
        }
        if (light_ok && command_ok) break;
    }
    if (light_ok) floor_check(cycle, rail, l, t.operands[light_visit].second);
    lvr::DcmResult seen;
    seen.light = l.dcm_light;
    seen.command = l.dcm_u;
    if (light_ok && command_ok) return seen;
    const lvr::DcmOperands o = t.operands.empty() ? lvr::DcmOperands() : t.operands.back().second;
    char text[320];
    std::snprintf(text, sizeof text,
                  "rail %d dcm_light %d dcm_u %u, no visit of the last %llu cycles gives the %s; newest %d %u "
                  "(I %u n %u l %u v %u d %u VF %u P %u t %u S %u)",
                  rail, l.dcm_light, l.dcm_u, static_cast<unsigned long long>(kDcmSpan),
                  light_ok ? "command" : command_ok ? "flag" : "flag or the command", newest.light, newest.command,
                  o.current, o.count, o.inductance, o.vin, o.dac, o.vf, o.period, o.ton, o.scale);
    fail(text);
    return seen;
}

// With PWM_MIN_ON below lvr_pwm's floor, the same search for the flag with
// the committed field unfloored as M. A boundary that no visit explains then
// is one that only the floor explains. `o` holds the operands of the newest
// visit that gives the flag with the floor.
void Scoreboard::floor_check(uint64_t cycle, int rail, const RailLevels& l, const lvr::DcmOperands& o) {
    const DcmTrack& t = dcm_[rail];
    const uint32_t field = LVR_FIELD_GET(rail_reg(rail, LVR_R_PWM_MIN_ON), LVR_PWM_MIN_ON_TIME);
    if (field >= lvr::kMinOnFloor || t.operands.empty()) return;
    for (size_t k = t.operands.size(); k-- > 0;) {
        lvr::DcmOperands bare = t.operands[k].second;
        bare.min_on = 16 * field;
        if (lvr::dcm_visit(bare, l.dcm_light).light == l.dcm_light) return;
    }
    ++counts.dcm_floor;
    FloorSplit& f = floor_split[rail];
    if (!f.boundaries) {
        f.first = cycle;
        f.operands = o;
        f.current_min = f.current_max = o.current;
        f.ton_min = f.ton_max = o.ton;
    }
    ++f.boundaries;
    f.last = cycle;
    f.current_min = std::min(f.current_min, o.current);
    f.current_max = std::max(f.current_max, o.current);
    f.ton_min = std::min(f.ton_min, o.ton);
    f.ton_max = std::max(f.ton_max, o.ton);
}

// ref_slew of the cycle before, which the transient tap still holds, against
// the model; then the model's value for the next cycle
void Scoreboard::step_slew(uint64_t cycle, int rail, bool event) {
    SlewTrack& s = slew_[rail];
    if (s.expect_now >= 0) {
        ++counts.slew;
        if (transient.rail[rail].ref_slew != (s.expect_now != 0)) {
            char text[120];
            std::snprintf(text, sizeof text, "rail %d ref_slew %d in cycle %llu, model %d", rail,
                          transient.rail[rail].ref_slew, static_cast<unsigned long long>(cycle - 1), s.expect_now);
            fail(text + s.why_now);
        }
    }
    s.expect_now = s.expect_next;
    s.why_now = s.why_next;
    const lvr::RefConfig c = ref_config(rail);
    const int next_state = ref_[rail].out().state;
    s.why_next = " (cycle " + std::to_string(cycle) + ": state " + std::to_string(s.state) + " ramp " +
                 std::to_string(s.ramp) + " target " + std::to_string(s.target) + " hold " +
                 std::to_string(s.model.hold()) + " sample " + std::to_string(s.sample) + ")";
    s.expect_next = s.model.step(s.state, s.ramp, s.target, c.trim, s.sample, s.err, s.sat, event,
                                 next_state) ? 1 : 0;
    // the reference specification holds the target in a register that
    // follows the committed registers one cycle later
    s.target = lvr::ref_target_of(c);
    s.state = next_state;
    s.ramp = ref_[rail].ramp();
    s.sample = false;
}

void Scoreboard::phase_seen(uint64_t cycle, int phase, const PhaseLevels& l) {
    (void)cycle;
    pulse.note_level(phase, h_.pin_level(phase));
    level_[phase] = h_.pin_level(phase);
    if (!check_pulses || !l.ton_valid) return;
    ++counts.pulses;
    PhaseTrack& t = phase_[phase];
    // applied on-time within the guard's limits
    int rail = h_.phase_rail[phase];
    uint32_t on = l.ton >> 4;
    if (t.skip_period) {
        skips[phase].seen += on ? 1 : 0;
        skips[phase].applied += on * 16.0;
        t.skip_period = false;
    }

    // The pulse board predicts every pulse outside an overlap exactly.
    // A pulse of a period that met an overlap or a blank of its rail is held
    // to the rules of the pulse guard instead: no longer than the latched
    // request allows, or in an overlap than min(D, cap), and never past D.
    // a pulse may rise in the period before and fall up to six cycles into this one
    const uint64_t window = t.prev_start > 2 ? t.prev_start - 2 : 0;
    const unsigned events = transient.events_in(rail, window, cycle);
    if (events) {
        uint32_t length = h_.rail_now[rail].period;
        uint32_t duty = lvr::pwm_max_on(dmax_[rail], length);
        uint32_t normal = 0;
        std::vector<int64_t> trims = current.trims(phase, window, t.start_cycle + 2);
        for (uint64_t start : {t.prev_start, t.start_cycle})
            for (int k = 0; k < 5; ++k) {
                uint32_t command = ton_at(rail, start + static_cast<uint64_t>(k) - 2, t.gen);
                for (int64_t trim : trims) {
                    int64_t sum = std::min<int64_t>(std::max<int64_t>(int64_t(command) + trim, 0), 0xFFFFF);
                    uint32_t target = static_cast<uint32_t>(sum);
                    uint32_t request = target == 0 ? 0 : (target >> 4) + 1;
                    normal = std::max(normal, lvr::pwm_guard_on(request, min_on_[rail], dmax_[rail], length));
                }
            }
        uint32_t bound = normal;
        if (events & 1) bound = std::max(bound, std::min(duty, transient.cap_max(phase, window, cycle)));
        ++counts.pulses_rules;
        if (on > bound || on > duty)
            fail("phase " + std::to_string(phase) + " on-time " + std::to_string(on) + " in a period with " +
                 ((events & 1) ? "overlap" : "blank") + " above its bound " + std::to_string(std::min(bound, duty)));
    }
    if ((l.ton & 0xF) != 0) fail("phase " + std::to_string(phase) + " applied on-time has a fraction");
    if (on != 0 && on < min_on_[rail])
        fail("phase " + std::to_string(phase) + " applied on-time " + std::to_string(on) +
             " below the minimum");
}

void Scoreboard::finish() {
    uint64_t now = h_.cycle;
    current.finish();
    for (const auto& e : current.errors) {
        ++counts.mismatches;
        if (errors.size() < 40) errors.push_back(e);
    }
    current.errors.clear();
    transient.finish();
    // one line per kind of comparison, so they are never crowded out
    for (const auto& e : transient.errors) {
        ++counts.mismatches;
        errors.push_back(e);
    }
    transient.errors.clear();
    for (const auto& e : pulse.errors) errors.push_back(e);
    counts.mismatches += pulse.mismatches;
    pulse.errors.clear();
    pulse.mismatches = 0;
    auto late = [&](uint64_t due) { return due + 2 < now; };
    for (const auto& e : efe_due_)
        if (late(e.due)) {
            fail("efe record due at cycle " + std::to_string(e.due) + " never seen");
            break;
        }
    for (const auto& e : comp_due_)
        if (late(e.due)) {
            fail("comp record due at cycle " + std::to_string(e.due) + " never seen");
            break;
        }
    for (const auto& e : ff_due_)
        if (late(e.due)) {
            fail("on-time record due at cycle " + std::to_string(e.due) + " never seen");
            break;
        }
}
