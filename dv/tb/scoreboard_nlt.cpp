#include "scoreboard_nlt.h"

#include <algorithm>
#include <cstdio>

#include "lvr_regs.h"
#include "scoreboard_current.h"

namespace {
// droop multiplier slot per rail
constexpr uint64_t kDroopSlot = 18;
}  // namespace

TransientBoard::TransientBoard(Harness& harness, CurrentBoard& current) : h_(harness), current_(current) {
    g_transient_sink = this;
    reset();
}

TransientBoard::~TransientBoard() {
    if (g_transient_sink == this) g_transient_sink = nullptr;
}

void TransientBoard::on_transient_rail(int r, const TransientRailLevels& l) { rail[r] = l; }

void TransientBoard::on_transient_phase(int p, const TransientPhaseLevels& l) {
    phase[p] = l;
    if (p == kPhases - 1) end_of_cycle(g_monitor_cycle);
}

void TransientBoard::reset() {
    nlt_.assign(kRails, lvr::NltModel());
    slope_.assign(kRails, lvr::NltSlopeModel());
    own_slope_.assign(kRails, false);
    load_due_.assign(kRails, {});
    dac_history_.assign(kRails, {});
    load_pending_.assign(kRails, false);
    expect_.assign(kRails, Expect());
    ll_.assign(kRails, lvr::LoadLineModel());
    droop_due_.assign(kRails, {});
    droop_now_.assign(kRails, 0);
    ll_now_.assign(kRails, LlSetting());
    ll_changes_.assign(kRails, {});
    valid_before_.assign(kRails, false);
    efe_.clear();
    cfg_.assign(kRails, lvr::NltConfig());
    fill_pipe_.assign(kRails, {});
    fast_fill_.assign(kRails, FastFill());
    first_cycle_ = 0;
    counts = TransientCounts();
    kind_count_.assign(K_COUNT, 0);
    phm_rail_.assign(kRails, PhmRail());
    phm_cfg_.assign(kRails, lvr::PhmAutoConfig());
    event_history_.assign(kRails, {});
    cap_history_.assign(kPhases, {});
    blank_before_.assign(kRails, 0);
    hold_before_.assign(kRails, 0);
    level_now_.assign(kPhases, false);
    level_before_.assign(kPhases, false);
    started_ = false;
}

// Each kind of comparison reports its first mismatch and counts the rest
void TransientBoard::fail(uint64_t cycle, Kind kind, const std::string& what) {
    ++mismatches;
    ++kind_count_[kind];
    if (kind_count_[kind] == 1) errors.push_back("cycle " + std::to_string(cycle) + ": " + what);
}

lvr::NltConfig TransientBoard::nlt_config(int r) const {
    lvr::NltConfig c;
    if (!reg) return c;
    const uint32_t ctrl = reg(r, LVR_T_NLT_CTRL);
    const uint32_t under = reg(r, LVR_T_NLT_UNDER);
    const uint32_t over = reg(r, LVR_T_NLT_OVER);
    c.en = LVR_FIELD_GET(ctrl, LVR_NLT_CTRL_EN);
    c.k = LVR_FIELD_GET(ctrl, LVR_NLT_CTRL_K);
    c.max_dur = LVR_FIELD_GET(ctrl, LVR_NLT_CTRL_MAX_DUR);
    c.exit = LVR_FIELD_GET(ctrl, LVR_NLT_CTRL_EXIT);
    c.umag = LVR_FIELD_GET(under, LVR_NLT_UNDER_MAG);
    c.uslope = LVR_FIELD_GET(under, LVR_NLT_UNDER_SLOPE);
    c.omag = LVR_FIELD_GET(over, LVR_NLT_OVER_MAG);
    c.oslope = LVR_FIELD_GET(over, LVR_NLT_OVER_SLOPE);
    c.rpath = LVR_FIELD_GET(reg(r, LVR_T_NLT_RPATH), LVR_NLT_RPATH_VALUE);
#ifdef LVR_T_NLT_COUT
    c.late = LVR_FIELD_GET(ctrl, LVR_NLT_CTRL_LATE);
    c.cout = LVR_FIELD_GET(reg(r, LVR_T_NLT_COUT), LVR_NLT_COUT_VALUE);
#endif
#ifdef LVR_NLT_COUT_TAU_MASK
    c.tau = LVR_FIELD_GET(reg(r, LVR_T_NLT_COUT), LVR_NLT_COUT_TAU);
#endif
    return c;
}

lvr::PhmAutoConfig TransientBoard::phm_config(int r) const {
    lvr::PhmAutoConfig c;
    if (!reg) return c;
    const uint32_t a = reg(r, LVR_T_PHM_AUTO);
    const uint32_t t = reg(r, LVR_T_PHM_THR);
    const uint32_t cap = reg(r, LVR_T_PHM_CAP);
    c.en = LVR_FIELD_GET(a, LVR_PHM_AUTO_EN);
    c.min = LVR_FIELD_GET(a, LVR_PHM_AUTO_MIN);
    c.max = LVR_FIELD_GET(a, LVR_PHM_AUTO_MAX);
    c.dwell = LVR_FIELD_GET(a, LVR_PHM_AUTO_DWELL);
    c.add = LVR_FIELD_GET(t, LVR_PHM_THR_ADD);
    c.shed = LVR_FIELD_GET(t, LVR_PHM_THR_SHED);
    c.cap = LVR_FIELD_GET(cap, LVR_PHM_CAP_CAP);
    c.filt = LVR_FIELD_GET(cap, LVR_PHM_CAP_FILT);
    return c;
}

uint32_t TransientBoard::ll_r(int r) const { return reg ? LVR_FIELD_GET(reg(r, LVR_T_LL_CTRL), LVR_LL_CTRL_R) : 0; }
uint32_t TransientBoard::ll_filt(int r) const { return reg ? LVR_FIELD_GET(reg(r, LVR_T_LL_CTRL), LVR_LL_CTRL_FILT) : 4; }

int64_t TransientBoard::droop(int r, uint64_t cycle) const {
    int64_t value = droop_now_[r];
    for (const auto& d : droop_due_[r])
        if (d.first <= cycle) value = d.second;
    return value;
}

void TransientBoard::efe(const EfeRecord& r) { efe_.push_back(r); }

void TransientBoard::end_of_cycle(uint64_t cycle) {
    if (h_.in_reset()) {
        reset();
        return;
    }
    // the internal reset is released two edges after rst_n rises
    if (!started_) {
        first_cycle_ = cycle + 2;
        started_ = true;
    }
    if (cycle < first_cycle_) return;
    ++counts.cycles;
    for (int r = 0; r < kRails; ++r) {
        own_slope_[r] = rail[r].load_present;
        check_nlt(cycle, r);
        check_load(cycle, r);
        check_droop(cycle, r);
        step_nlt(cycle, r);
        step_load_line(cycle, r);
        step_phm(cycle, r);
    }
    check_blank_pins(cycle);
    while (!efe_.empty() && efe_.front().cycle <= cycle) efe_.pop_front();
    // the committed fields of this cycle are those the units use in the next
    for (int r = 0; r < kRails; ++r) {
        cfg_[r] = nlt_config(r);
        phm_cfg_[r] = phm_config(r);
    }
}

// nlt outputs of this cycle against the model's expectation from the last
void TransientBoard::check_nlt(uint64_t cycle, int r) {
    const TransientRailLevels& s = rail[r];
    const Expect& e = expect_[r];
    const bool overlap = e.state == lvr::NLT_OVERLAP;
    const bool blank = e.state == lvr::NLT_BLANK;
    if (s.overlap != overlap || s.blank != blank || s.hold != e.hold || s.fast_add != e.fast_add ||
        s.event != e.event || s.fill != e.fill) {
        char text[220];
        std::snprintf(text, sizeof text,
                      "rail %d nlt overlap %d blank %d hold %d fast_add %d event %d fill %d; model %d %d %d %d %d %d",
                      r, s.overlap, s.blank, s.hold, s.fast_add, s.event, s.fill, overlap, blank, e.hold,
                      e.fast_add, e.event, e.fill);
        fail(cycle, K_NLT, text);
    }
    if (s.fill_u != e.fill_u)
        fail(cycle, K_FILL_U, "rail " + std::to_string(r) + " nlt_fill_u " + std::to_string(s.fill_u) + ", model " +
                        std::to_string(e.fill_u));
}

void TransientBoard::step_nlt(uint64_t cycle, int r) {
    Expect& e = expect_[r];
    // the handback presets the next run sample and fills the command filter
    if (e.fill && on_fill) on_fill(r, e.fill_u);

    // fill command of this cycle, loaded by a pulse seven cycles later
    auto& pipe = fill_pipe_[r];
    const int64_t load = own_slope_[r] ? rail[r].load_est : current_.model_total(r);
    pipe.push_back(lvr::nlt_fill_command(h_.rail_now[r].dac, load, cfg_[r].rpath, h_.rail_now[r].count));
    while (pipe.size() > kFillDepth) pipe.pop_front();

    // a fast add of this cycle outside an event arms a fill
    FastFill& fast = fast_fill_[r];
    const bool holding = own_slope_[r] ? slope_[r].hold() : nlt_[r].hold();
    if (phm_rail_[r].expect_fast && !holding) fast = {true, cycle + 7, pipe.back()};

    const RailLevels& l = h_.rail_now[r];
    lvr::NltLevels x;
    x.run = l.run;
    x.on = l.seq_state == lvr::RAIL_ON;
    x.shutdown = l.shutdown;
    x.hold_low = l.hold_low;
    x.reg = l.ref_state == lvr::REF_REG;
    x.prebias = l.prebias;
    x.slew = rail[r].ref_slew;
    x.down = l.down;
    bool sample = false;
    int64_t err = 0;
    bool sat = false;
    for (const EfeRecord& q : efe_)
        if (q.cycle == cycle && q.rail == r) {
            sample = true;
            err = q.err;
            sat = q.sat;
        }
    auto& dacs = dac_history_[r];
    dacs.push_back(l.dac);
    while (dacs.size() > 3) dacs.pop_front();
    // the load estimate of a sample takes K and NLT_COUT of the next cycle
    if (load_pending_[r]) {
        load_due_[r].push_back({cycle + 5, slope_[r].load(cfg_[r])});
        load_pending_[r] = false;
    }
    lvr::NltStep st;
    if (own_slope_[r]) {
        const uint32_t dac_before = dacs.size() == 3 ? dacs.front() : 0;
        st = slope_[r].step(x, cfg_[r], sample, err, sat, dac_before, current_.rail[r].est_total);
        load_pending_[r] = sample;
    } else {
        st = nlt_[r].step(x, cfg_[r], sample, err, sat);
    }
    e.fast_add = st.fast_add;
    e.event = st.event;
    e.fill = st.fill;
    // the pulse comes in the next cycle P and loads the command of cycle P - 7
    if (st.fill) e.fill_u = pipe.size() >= kFillDepth ? pipe[pipe.size() - kFillDepth] : 0;

    // an event that starts before the fast-add fill cancels it; the fill
    // needs the rail running in the cycle before its pulse
    if (st.event) fast.pending = false;
    if (fast.pending && fast.due == cycle + 1) {
        fast.pending = false;
        if (l.run && !l.shutdown && !l.hold_low) {
            e.fill = true;
            e.fill_u = fast.command;
            ++counts.fast_fills;
        }
    }
    e.state = own_slope_[r] ? slope_[r].state() : nlt_[r].state();
    e.hold = own_slope_[r] ? slope_[r].hold() : nlt_[r].hold();
    if (st.event) {
        ++counts.events;
        if (st.fast_add) ++counts.overlaps;
        else ++counts.blanks;
    }
    if (st.fill) ++counts.fills;
    if (st.abort) ++counts.aborts;

}

// The load-line filter takes the new total in the cycle after each
// isn_total_valid and is held at zero while the latest compensator record
// of the rail did not run. One multiplier snapshots the rails in turn, every
// 18 cycles, and shows the droop 18 cycles after its snapshot.
void TransientBoard::step_load_line(uint64_t cycle, int r) {
    while (!ll_changes_[r].empty() && ll_changes_[r].front().from <= cycle) {
        ll_now_[r] = ll_changes_[r].front();
        ll_changes_[r].pop_front();
    }
    const uint64_t age = cycle - first_cycle_;
    if (age % kDroopSlot == 0 && static_cast<int>((age / kDroopSlot) % kRails) == r) {
        const int64_t d = lvr::ll_droop(ll_[r].current(), ll_now_[r].r);
        droop_due_[r].push_back({cycle + kDroopSlot, d});
    }
    if (!ll_now_[r].run)
        ll_[r].clear();
    else if (valid_before_[r])
        ll_[r].total(current_.model_total(r), ll_now_[r].filt);
    valid_before_[r] = current_.model_total_valid(r);
}

void TransientBoard::comp_record(int r, uint64_t cycle, bool run, bool commit) {
    LlSetting s = ll_changes_[r].empty() ? ll_now_[r] : ll_changes_[r].back();
    s.from = cycle + 1;
    s.run = run;
    if (commit) {
        s.r = ll_r(r);
        s.filt = ll_filt(r);
    }
    ll_changes_[r].push_back(s);
}

// nlt_load_est takes a sample's estimate in cycle V + 6, with
// nlt_load_valid high there only
void TransientBoard::check_load(uint64_t cycle, int r) {
    if (!own_slope_[r]) return;
    auto& due = load_due_[r];
    const bool valid = !due.empty() && due.front().due == cycle;
    if (rail[r].load_valid != valid)
        fail(cycle, K_LOAD, "rail " + std::to_string(r) + " nlt_load_valid " + std::to_string(rail[r].load_valid) +
                                ", model " + std::to_string(valid));
    if (valid) {
        if (rail[r].load_est != due.front().value)
            fail(cycle, K_LOAD, "rail " + std::to_string(r) + " nlt_load_est " + std::to_string(rail[r].load_est) +
                                    ", model " + std::to_string(due.front().value));
        ++counts.loads;
        due.pop_front();
    }
    while (!due.empty() && due.front().due < cycle) due.pop_front();
}

void TransientBoard::check_droop(uint64_t cycle, int r) {
    while (!droop_due_[r].empty() && droop_due_[r].front().first <= cycle) {
        droop_now_[r] = droop_due_[r].front().second;
        droop_due_[r].pop_front();
    }
    ++counts.droop;
    const int64_t model = droop(r, cycle);
    if (rail[r].droop != model)
        fail(cycle, K_DROOP, "rail " + std::to_string(r) + " ff_droop " + std::to_string(rail[r].droop) + ", model " +
                        std::to_string(model));
}

// lvr_phm's automatic count: the filter, one decision turn per rail and
// cycle, fast add, add and shed. phm_fast is compared in every cycle; a shed
// must take exactly the highest-index active phase in the next cycle, a fast
// add must make every tracked phase active, and no active phase of a running
// rail may leave without a shed while it stays enabled and tracked.
void TransientBoard::step_phm(uint64_t cycle, int r) {
    PhmRail& m = phm_rail_[r];
    const RailLevels& l = h_.rail_now[r];
    const lvr::PhmAutoConfig& cfg = phm_cfg_[r];
    uint32_t tracked = 0, active = 0, ramping = 0, enabled = 0;
    const uint32_t phase_en = reg_global ? reg_global(LVR_A_PHASE_EN) : 0;
    for (int p = 0; p < kPhases; ++p) {
        if (h_.phase_rail[p] != r) continue;
        if (phase[p].track) tracked |= 1u << p;
        if (h_.phase_now[p].active) active |= 1u << p;
        if (h_.phase_now[p].ramping) ramping |= 1u << p;
        if ((phase_en >> p) & 1) enabled |= 1u << p;
    }
    const uint32_t count = l.count;

    // outcomes of the last cycle's decision
    ++counts.phm_checked;
    if (rail[r].phm_fast != m.expect_fast)
        fail(cycle, K_PHM_FAST, "rail " + std::to_string(r) + " phm_fast " + std::to_string(rail[r].phm_fast) +
                                    ", model " + std::to_string(m.expect_fast));
    if (m.expect_fast && (active & tracked) != tracked)
        fail(cycle, K_PHM_COUNT, "rail " + std::to_string(r) + " fast add left tracked phases inactive");
    if (m.expect_shed >= 0 && ((active >> m.expect_shed) & 1))
        fail(cycle, K_PHM_COUNT, "rail " + std::to_string(r) + " shed of phase " + std::to_string(m.expect_shed) +
                                     " did not happen");
    const uint32_t left = m.active_before & ~active & tracked & enabled;
    if (l.run && left && m.expect_shed < 0)
        fail(cycle, K_PHM_COUNT, "rail " + std::to_string(r) + " phases 0x" + std::to_string(left) +
                                     " left the active set without a shed");
    m.expect_fast = false;
    m.expect_shed = -1;
    m.picked &= ~active;

    // decision of this cycle
    const bool run = l.run;
    const bool on = l.seq_state == lvr::RAIL_ON;
    if (!run) m.dwell_until = 0;
    const lvr::PhmTurn* turn = nullptr;
    while (!m.turns.empty() && m.turns.front().due < cycle) m.turns.pop_front();
    if (!m.turns.empty() && m.turns.front().due == cycle) turn = &m.turns.front().sampled;
    lvr::PhmDecisionLevels d;
    d.count = count;
    d.cfg = cfg;
    d.run = run;
    d.on = on;
    d.dwell = run && cycle <= m.dwell_until && m.changed;
    d.joining = (m.picked & tracked & ~active) != 0;
    d.room = ((tracked & ~active) | (ramping & tracked)) != 0;
    d.fast_add = rail[r].fast_add;
    d.changed = m.changed && m.last_change + 3 >= cycle;
    const lvr::PhmDecision decision = lvr::phm_decide(turn, d);
    if (turn && turn->count == count && !d.changed && turn->cfg != d.cfg) {
        lvr::PhmTurn mixed = *turn;
        mixed.cfg.en = d.cfg.en;
        mixed.cfg.dwell = d.cfg.dwell;
        lvr::PhmDecisionLevels same = d;
        same.cfg = mixed.cfg;
        const lvr::PhmDecision called = lvr::phm_decide(&mixed, same);
        if (called == lvr::PHM_ADD || called == lvr::PHM_SHED) ++counts.phm_cancelled;
    }
    const bool fast = decision == lvr::PHM_FAST;
    const bool add = decision == lvr::PHM_ADD;
    const bool shed = decision == lvr::PHM_SHED;
    if (fast) {
        ++counts.phm_fast;
        m.expect_fast = true;
        m.picked = 0;
    } else if (add) {
        ++counts.phm_adds;
        for (int p = 0; p < kPhases; ++p)
            if (((tracked & ~active & ~m.picked) >> p) & 1) {
                m.picked |= 1u << p;
                break;
            }
    } else if (shed) {
        ++counts.phm_sheds;
        for (int p = kPhases - 1; p >= 0; --p)
            if ((active >> p) & 1) {
                m.expect_shed = p;
                break;
            }
    }
    if (fast || add || shed) {
        m.changed = true;
        m.last_change = cycle;
        m.dwell_until = cycle + uint64_t(cfg.dwell) * 256;
    }
    m.active_before = active;

    // the turn of this cycle
    const uint64_t age = cycle - first_cycle_;
    if (static_cast<int>(age % kRails) == r) {
        PhmTurn t;
        t.due = cycle + 3;
        t.sampled.count = count;
        t.sampled.tracked = static_cast<uint32_t>(__builtin_popcount(tracked));
        t.sampled.filtered = m.f;
        t.sampled.total = current_.model_total(r);
        t.sampled.cfg = cfg;
        m.turns.push_back(t);
    }

    // filter: the total of the cycle after isn_total_valid, zero after a cycle without prot_run
    if (!run)
        m.f = 0;
    else if (m.valid_before)
        m.f += lvr::asr(current_.model_total(r) * 32768 - m.f, int(cfg.filt & 0xF));
    m.valid_before = current_.model_total_valid(r);
}

unsigned TransientBoard::events_in(int r, uint64_t from, uint64_t to) const {
    unsigned bits_seen = 0;
    unsigned before = 0;
    for (const auto& e : event_history_[r]) {
        if (e.first <= from) before = e.second;
        else if (e.first <= to) bits_seen |= e.second;
    }
    return bits_seen | before;
}

uint32_t TransientBoard::cap_max(int p, uint64_t from, uint64_t to) const {
    uint32_t most = 0;
    uint32_t before = 0;
    for (const auto& c : cap_history_[p]) {
        if (c.first <= from) before = c.second;
        else if (c.first <= to) most = std::max(most, c.second);
    }
    return std::max(most, before);
}

uint32_t TransientBoard::cap_min(int p, uint64_t from, uint64_t to) const {
    uint32_t least = 0xFFFFFFFFu;
    uint32_t before = 0;
    for (const auto& c : cap_history_[p]) {
        if (c.first <= from) before = c.second;
        else if (c.first <= to) least = std::min(least, c.second);
    }
    return std::min(least, before);
}

// While a rail is blanked no phase rises, and a phase that is low stays off
// unless the hold applies. Pins read after the edge are those of the next cycle.
void TransientBoard::check_blank_pins(uint64_t cycle) {
    for (int r = 0; r < kRails; ++r) {
        const unsigned bits_now = (rail[r].overlap ? 1u : 0u) | (rail[r].blank ? 2u : 0u);
        auto& history = event_history_[r];
        if (history.empty() || history.back().second != bits_now) history.push_back({cycle, bits_now});
        while (history.size() > 256) history.pop_front();
    }
    for (int p = 0; p < kPhases; ++p) {
        const uint32_t applied = current_.phase[p].cap;
        auto& history = cap_history_[p];
        if (history.empty() || history.back().second != applied) history.push_back({cycle, applied});
        while (history.size() > 2048) history.pop_front();

        // The pins read here still hold the level of this cycle, so a rise
        // that shows now came at edge `cycle` and was decided in the cycle
        // before, which must not have been blanked.
        const int r = h_.phase_rail[p];
        const bool next = h_.pin_level(p);
        if (rail[r].blank) ++counts.blank_checks;
        if (blank_before_[r] && !level_now_[p] && next) {
            fail(cycle, K_PULSE, "phase " + std::to_string(p) + " rose at edge " + std::to_string(cycle) +
                                     " after a blanked cycle");
        }
        const bool low_throughout = !level_before_[p] && !level_now_[p] && !next;
        const bool hold = h_.rail_now[r].hold_low || hold_before_[r];
        if (rail[r].blank && blank_before_[r] && low_throughout && !hold && h_.pin_drive(p))
            fail(cycle, K_PULSE, "phase " + std::to_string(p) + " driven in cycle " + std::to_string(cycle + 1) +
                                     " while its rail was blanked");
        level_before_[p] = level_now_[p];
        level_now_[p] = next;
    }
    for (int r = 0; r < kRails; ++r) {
        blank_before_[r] = rail[r].blank;
        hold_before_[r] = h_.rail_now[r].hold_low;
    }
}

void TransientBoard::finish() {
    static const char* const names[K_COUNT] = {"nlt state and pulses", "nlt_fill_u", "ff_droop", "phm_fast",
                                               "phm_count",            "overlap and blank pulses", "nlt_load_est"};
    for (int k = 0; k < K_COUNT; ++k)
        if (kind_count_[k] > 1)
            errors.push_back(std::to_string(kind_count_[k]) + " mismatches of " + names[k] + " in all");
}
