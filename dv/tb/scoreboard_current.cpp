#include "scoreboard_current.h"

#include "lvr_model_isn.h"

#include <algorithm>
#include <cstdio>

namespace {
constexpr int kTotalValidLatency = 1;
constexpr int kTotalLatency = 2;
constexpr int kCutLatency = 4;
constexpr int kFaultVisible = 5;
constexpr uint64_t kCapLatency = 15;  // isn_cap shows the inputs of cycle C from C + 15
constexpr double kAdcTop = CurrentAdc::kLsb * (1023 - CurrentAdc::kZero);  // highest current the ADC reads, A
bool running(int state) { return state == lvr::RAIL_SOFTSTART || state == lvr::RAIL_ON || state == lvr::RAIL_SOFTSTOP; }
}  // namespace

CurrentBoard::CurrentBoard(Harness& harness) : h_(harness), isn_(kRails, kPhases), bal_(kRails, kPhases) {
    g_current_sink = this;
    reset();
}

CurrentBoard::~CurrentBoard() {
    if (g_current_sink == this) g_current_sink = nullptr;
}

void CurrentBoard::reset() {
    isn_.reset();
    bal_.reset();
    due_.clear();
    events_.clear();
    now_.clear();
    records.clear();
    record_events.clear();
    phase_value_.assign(kPhases, 0);
    in_total_.assign(kPhases, false);
    total_rail_.assign(kPhases, 0);
    total_.assign(kRails, 0);
    count_.assign(kRails, 0);
    shown_phase_.assign(kPhases, 0);
    shown_total_.assign(kRails, 0);
    shown_count_.assign(kRails, 0);
    sample_now_.assign(kPhases, Sample());
    sample_next_.assign(kPhases, Sample());
    phase_updates_.clear();
    total_updates_.clear();
    total_valid_due_.clear();
    oc_count_.assign(kPhases, 0);
    last_cut_.assign(kPhases, 0);
    cut_due_.clear();
    fault_due_.clear();
    prev_state_.assign(kRails, 0);
    trim_history_.assign(kPhases, std::deque<std::pair<uint64_t, int64_t>>());
    counts = CurrentCounts();
    started_ = false;
    valid_now_ = 0;
    est_.assign(kPhases, EstPhase());
    temp_code_.assign(kPhases, 0);
    temp_valid_.assign(kPhases, false);
    for (auto& e : est_) {
        e.dvin.assign(kEstRing, 0.0f);
        e.dvout.assign(kEstRing, 0.0f);
        e.ri.assign(kEstRing, 0.0f);
        e.rise.assign(kEstRing, 0.0f);
        e.below.assign(kEstRing, 0.0f);
        e.scale.assign(kEstRing, 0.0f);
        e.over.assign(kEstRing, 0.0f);
    }
    est_sums_.assign(kRails, {});
    est_fails_ = total_fails_ = cap_fails_ = cap_bound_fails_ = 0;
    first_cycle_ = 0;
    cap_synced_ = false;
    cap_origin_ = 0;
    clear_estimate_worst();
}

void CurrentBoard::fail(uint64_t cycle, const std::string& what) {
    ++mismatches;
    if (errors.size() < 40) errors.push_back("cycle " + std::to_string(cycle) + ": " + what);
}

void CurrentBoard::on_current_rail(int r, const CurrentRailLevels& l) { rail[r] = l; }

void CurrentBoard::on_current_phase(int p, const CurrentPhaseLevels& l) { phase[p] = l; }

void CurrentBoard::on_isn(const IsnRecordSeen& r) {
    now_.push_back(r);
    records.push_back(r);
    if (r.retire) ++counts.retirements;
    else ++counts.samples;
    if (h_.trace)
        std::fprintf(h_.trace, "%llu isn rail %d phase %d retire %d mid %lld avg %lld ton %u duty %u de %d\n",
                     static_cast<unsigned long long>(r.cycle), r.rail, r.phase, r.retire,
                     static_cast<long long>(r.mid), static_cast<long long>(r.avg), r.ton, r.duty, r.de);
}

void CurrentBoard::on_current_cycle(uint64_t cycle, const CurrentInputs& in) {
    // The model starts with the first edge after reset
    if (h_.in_reset()) {
        reset();
        return;
    }
    if (!started_) first_cycle_ = cycle + 2;
    started_ = true;
    phase_map_ = in.phase_map;

    lvr::IsnInputs x;
    x.iadc_ok = in.iadc_ok;
    x.iadc_data = in.iadc_data;
    x.iadc_chan = static_cast<int>(in.iadc_chan);
    x.tadc_ok = in.tadc_ok;
    x.tadc_data = in.tadc_data;
    x.tadc_chan = static_cast<int>(in.tadc_chan);
    x.phase_map = in.phase_map;
    x.strobe_ton.assign(kPhases, 0);
    x.cal_offset.assign(kPhases, 0);
    x.cal_gain.assign(kPhases, 0);
    for (int p = 0; p < kPhases; ++p) {
        if (phase[p].istrobe) x.istrobe |= 1u << p;
        if (phase[p].strobe_de) x.strobe_de |= 1u << p;
        if (phase[p].skip) x.skip |= 1u << p;
        if (h_.phase_now[p].active) x.active |= 1u << p;
        if (h_.phase_now[p].fault) x.phase_fault |= 1u << p;
        x.strobe_ton[p] = phase[p].strobe_ton;
        x.cal_offset[p] = phase[p].cal_offset;
        x.cal_gain[p] = phase[p].cal_gain;
    }
    for (int r = 0; r < kRails; ++r) {
        x.run.push_back(h_.rail_now[r].run);
        x.period_start.push_back(h_.rail_now[r].period_start);
        x.period.push_back(h_.rail_now[r].period);
        x.ff_vin.push_back(h_.rail_now[r].vin);
        x.ref_dac.push_back(h_.rail_now[r].dac);
        lvr::IsnRailConfig c;
        c.vf = rail[r].vf;
        c.retire = rail[r].retire;
        c.tc = rail[r].tc;
        c.tref = rail[r].tref;
        x.cfg.push_back(c);
    }

    // events of this edge, predicted one edge earlier
    while (!events_.empty() && events_.front().due < cycle) events_.pop_front();
    Events expect;
    if (!events_.empty() && events_.front().due == cycle) {
        expect = events_.front();
        events_.pop_front();
    }
    for (int r = 0; r < kRails; ++r) {
        uint32_t bit = 1u << r;
        counts.unexp += rail[r].unexp;
        counts.overrun += rail[r].overrun;
        counts.temp_err += rail[r].temp_err;
        if (rail[r].unexp != bool(expect.unexp & bit))
            fail(cycle, "rail " + std::to_string(r) + " isn_unexp " + std::to_string(rail[r].unexp) + ", model " +
                            std::to_string(bool(expect.unexp & bit)));
        if (rail[r].overrun != bool(expect.overrun & bit))
            fail(cycle, "rail " + std::to_string(r) + " isn_overrun " + std::to_string(rail[r].overrun) +
                            ", model " + std::to_string(bool(expect.overrun & bit)));
        if (!(expect.temp_maybe & bit) && rail[r].temp_err != bool(expect.temp & bit))
            fail(cycle, "rail " + std::to_string(r) + " isn_temp_err " + std::to_string(rail[r].temp_err) +
                            ", model " + std::to_string(bool(expect.temp & bit)));
    }

    // temperature code and flag of each phase for the estimate's bound
    if (in.tadc_ok && in.tadc_chan < static_cast<uint32_t>(kPhases)) {
        const bool in_range = in.tadc_data >= 1 && in.tadc_data <= 1022;
        if (in_range) temp_code_[in.tadc_chan] = in.tadc_data;
        temp_valid_[in.tadc_chan] = in_range;
    }

    lvr::IsnEntry entry;
    if (isn_.step(cycle, x, entry)) due_.push_back(entry);
    Events next;
    next.due = cycle + 1;
    next.unexp = isn_.unexp();
    next.overrun = isn_.overrun();
    next.temp = isn_.temp_err();
    next.temp_maybe = isn_.temp_err_maybe();
    events_.push_back(next);

    for (int p = 0; p < kPhases; ++p) {
        auto& list = trim_history_[p];
        if (list.empty() || list.back().second != phase[p].trim) list.push_back({cycle, phase[p].trim});
        while (list.size() > 64) list.pop_front();
    }

    // records and what they do to the totals
    if (now_.size() > 1) fail(cycle, "more than one isn record in one cycle");
    check_record(cycle, now_.empty() ? nullptr : &now_.front());
    check_totals(cycle);
    check_trims(cycle, in);
    check_overcurrent(cycle);
    if (estimate_present() && cycle >= first_cycle_) {
        check_estimates(cycle);
        check_caps(cycle);
    }
    for (int r = 0; r < kRails; ++r) prev_state_[r] = h_.rail_now[r].seq_state;
    now_.clear();
}

// Temperature factor k / 65536 that lvr_isn applies to the phase's samples
double CurrentBoard::temp_factor(int p) const {
    if (!temp_valid_[p]) return 1.0;
    const int r = h_.phase_rail[p];
    const int64_t k = 65536 - int64_t(rail[r].tc) * (int64_t(temp_code_[p]) - int64_t(rail[r].tref));
    return static_cast<double>(std::clamp<int64_t>(k, 0, 131071)) / 65536.0;
}

// Maxima and the sum of the current's moves over the window from `start`
void CurrentBoard::est_window(EstPhase& e, uint64_t start, uint64_t now) {
    e.window = start;
    e.dvin_max = e.dvout_max = e.ri_max = e.j = e.below_max = e.over_max = e.scale_max = 0.0;
    const uint64_t from = now - start >= kEstRing ? now - kEstRing + 1 : start;
    for (uint64_t c = from; c <= now; ++c) {
        const size_t k = c % kEstRing;
        e.dvin_max = std::max<double>(e.dvin_max, e.dvin[k]);
        e.dvout_max = std::max<double>(e.dvout_max, e.dvout[k]);
        e.ri_max = std::max<double>(e.ri_max, e.ri[k]);
        e.below_max = std::max<double>(e.below_max, e.below[k]);
        e.over_max = std::max<double>(e.over_max, e.over[k]);
        e.scale_max = std::max<double>(e.scale_max, e.scale[k]);
        e.j += e.rise[k];
    }
}

// Every phase's estimate against the plant's inductor current, limited
// below at zero, within the specification's bound from the phase's first
// rise after it starts; zero while stopped; the rail totals exactly
void CurrentBoard::check_estimates(uint64_t cycle) {
    const Plant& plant = h_.plant;
    for (int p = 0; p < kPhases; ++p) {
        EstPhase& e = est_[p];
        const int r = h_.phase_rail[p];
        const PlantPhase& pp = plant.phases[p];
        const RailLevels& rl = h_.rail_now[r];
        const bool stopped = !h_.phase_now[p].active || h_.phase_now[p].fault || !rl.run;
        const double i = pp.current;
        const bool off = pp.mode == StageMode::Off;

        // this cycle's terms
        const size_t k = cycle % kEstRing;
        const double real_drop = plant.synchronous_de ? plant.switch_resistance * std::fabs(i) : plant.diode_drop;
        e.dvin[k] = static_cast<float>(std::fabs(plant.vin - 20.0 * rl.vin * 0.25e-3));
        e.dvout[k] = static_cast<float>(std::fabs(plant.rails[r].output - rl.dac * 0.25e-3) +
                                        (off ? std::fabs(rail[r].vf * 0.25e-3 - real_drop) : 0.0));
        e.ri[k] = static_cast<float>((pp.dcr + plant.switch_resistance) * std::fabs(i));
        e.rise[k] = static_cast<float>(std::fabs(i - e.last_i));
        e.below[k] = static_cast<float>(std::max(0.0, -i));
        e.over[k] = static_cast<float>(std::max(0.0, i - kAdcTop));
        e.scale[k] = static_cast<float>(std::fabs(temp_factor(p) - 1.0) * std::fabs(i));
        e.last_i = i;

        if (phase[p].istrobe) {
            e.strobes.push_back(cycle);
            while (e.strobes.size() > 8) e.strobes.pop_front();
        }
        // a sample record on isn_valid in V arrived in V - 10 and corrects
        // from V + 3, back to the strobe before its arrival
        for (const IsnRecordSeen& rec : now_) {
            if (rec.phase != p || rec.retire) continue;
            uint64_t strobe = 0;
            for (uint64_t s : e.strobes)
                if (s + 11 <= cycle) strobe = s;
            const bool wrong = cycle >= 13 && h_.false_sample_at(p, cycle - 13, cycle - 7);
            if (strobe) e.corrections.push_back({cycle + 3, strobe, wrong});
        }

        if (stopped) {
            // e_p is zero from the cycle after a stopped one
            if (e.stopped_before && phase[p].est != 0) {
                if (est_fails_++ == 0)
                    fail(cycle, "phase " + std::to_string(p) + " isn_est " + std::to_string(phase[p].est) +
                                    " while stopped");
            }
            e.running = false;
            e.judged = false;
            e.false_sample = false;
            e.corrections.clear();
            e.stopped_before = true;
            continue;
        }
        e.stopped_before = false;
        if (!e.running) {
            e.running = true;
            e.judged = false;
        }
        if (!e.judged && h_.pin_level(p)) {
            e.judged = true;
            est_window(e, cycle, cycle);
        }
        if (!e.judged) continue;
        // The bound holds for true samples only, so a correction to a sample
        // the test made wrong suspends the check until the next true one.
        while (!e.corrections.empty() && e.corrections.front().from <= cycle) {
            const Correction& x = e.corrections.front();
            if (x.false_sample) {
                e.false_sample = true;
            } else {
                e.false_sample = false;
                if (x.strobe > e.window) est_window(e, x.strobe, cycle);
            }
            e.corrections.pop_front();
        }
        if (e.window < cycle) {
            e.dvin_max = std::max<double>(e.dvin_max, e.dvin[k]);
            e.dvout_max = std::max<double>(e.dvout_max, e.dvout[k]);
            e.ri_max = std::max<double>(e.ri_max, e.ri[k]);
            e.below_max = std::max<double>(e.below_max, e.below[k]);
            e.over_max = std::max<double>(e.over_max, e.over[k]);
            e.scale_max = std::max<double>(e.scale_max, e.scale[k]);
            e.j += e.rise[k];
        }
        if (e.false_sample) continue;
        // The estimate stops at zero while the inductor current goes
        // negative, so after the valley it leads the plant by the valley's
        // depth until the next correction, and a sample above the current
        // ADC's top code corrects it to that code. The stated bound leaves
        // both out. A PH_IND other than the plant's inductance moves every
        // slope by the difference of the reciprocals, and a temperature
        // factor k other than 1 scales the samples of a sense that does not
        // drift.
        const double tw = static_cast<double>(cycle - e.window) * 2.5e-9;
        const double henries = std::max<uint32_t>(phase[p].ind, 1u) * 1e-9;
        const double mislead = tw * plant.vin * std::fabs(1.0 / henries - 1.0 / pp.inductance);
        e.bound = 0.25 + 3.0 * 2.5e-9 * plant.vin / pp.inductance +
                  tw / pp.inductance * (e.dvin_max + e.dvout_max + e.ri_max) + 0.001 * e.j + e.below_max +
                  e.over_max + mislead + e.scale_max;
        const double error = phase[p].est * 3.90625e-3 - std::max(i, 0.0);
        ++counts.estimates;
        EstimateFigure& w = estimate_worst[p];
        const double ratio = std::fabs(error) / e.bound;
        if (ratio > w.ratio) w = {error, e.bound, ratio, cycle};
        if (ratio > 1.0 && est_fails_++ == 0) {
            char text[200];
            std::snprintf(text, sizeof text,
                          "phase %d isn_est %.3f A against the plant's %.3f A, bound %.3f A (t_w %.0f cycles)", p,
                          phase[p].est * 3.90625e-3, i, e.bound, tw / 2.5e-9);
            fail(cycle, text);
        }
    }

    // isn_est_total: the sum of the rail's isn_est T cycles earlier
    const size_t delay = kRails == 1 ? 3 : 4;
    for (int r = 0; r < kRails; ++r) {
        auto& sums = est_sums_[r];
        if (sums.size() == delay) {
            ++counts.est_totals;
            if (rail[r].est_total != sums.front() && total_fails_++ == 0)
                fail(cycle, "rail " + std::to_string(r) + " isn_est_total " + std::to_string(rail[r].est_total) +
                                ", sum of isn_est " + std::to_string(sums.front()));
        }
        int64_t sum = 0;
        for (int p = 0; p < kPhases; ++p) {
            const int pr = kRails > 1 ? static_cast<int>((phase_map_ >> p) & 1) : 0;
            if (pr == r) sum += phase[p].est;
        }
        sums.push_back(sum);
        while (sums.size() > delay) sums.pop_front();
    }
}

// isn_cap: phase p is taken in every cycle C with C mod N = p, and from
// C + 15 shows max(0, T - 32 (1 + h)), h its high cycles from C to the cycle
// before, until its next result. The pointer's first cycle is taken from
// the first result that shows, which is never zero because the slopes and
// the Vin code are zero after reset (T = 65535).
void CurrentBoard::check_caps(uint64_t cycle) {
    if (!cap_synced_) {
        for (int p = 0; p < kPhases; ++p)
            if (phase[p].cap != 0 && cycle >= kCapLatency + static_cast<uint64_t>(p)) {
                cap_origin_ = cycle - kCapLatency - static_cast<uint64_t>(p);
                cap_synced_ = true;
                break;
            }
        if (!cap_synced_) return;
    }
    const int taken = cycle >= cap_origin_ ? static_cast<int>((cycle - cap_origin_) % kPhases) : -1;
    for (int p = 0; p < kPhases; ++p) {
        EstPhase& e = est_[p];
        while (!e.cap_due.empty() && e.cap_due.front().first <= cycle) {
            e.cap_now = e.cap_due.front().second;
            e.cap_high = e.cap_due_high.front();
            e.cap_valid = true;
            e.cap_due.pop_front();
            e.cap_due_high.pop_front();
        }
        const uint32_t expect =
            static_cast<uint32_t>(std::max<int64_t>(0, int64_t(e.cap_now) - 32 * (1 + e.cap_high)));
        if (e.cap_valid) ++counts.caps;
        if (e.cap_valid && phase[p].cap != expect && cap_fails_++ == 0)
            fail(cycle, "phase " + std::to_string(p) + " isn_cap " + std::to_string(phase[p].cap) + ", model " +
                            std::to_string(expect));

        // results in flight and the shown one count this cycle's high level
        const bool high = h_.pin_level(p);
        if (high) {
            ++e.cap_high;
            for (auto& h : e.cap_due_high) ++h;
        }
        if (p == taken) {
            const int r = kRails > 1 ? static_cast<int>((phase_map_ >> p) & 1) : 0;
            lvr::IsnCapInputs in;
            in.limit = rail[r].oc_lim;
            in.i = phase[p].est;
            in.ind = phase[p].ind;
            in.vin = h_.rail_now[r].vin;
            in.dac = h_.rail_now[r].dac;
            const uint32_t t = lvr::isn_cap(in);

            // the model's own steps against the stated error bound
            if ((t > lvr::isn_cap_exact(in) || t < lvr::isn_cap_lowest(in)) && cap_bound_fails_++ == 0) {
                char text[160];
                std::snprintf(text, sizeof text, "model cap %u of phase %d outside its bound [%u, %u]", t, p,
                              lvr::isn_cap_lowest(in), lvr::isn_cap_exact(in));
                fail(cycle, text);
            }
            e.cap_due.push_back({cycle + kCapLatency, t});
            e.cap_due_high.push_back(high ? 1 : 0);
        }
    }
}


void CurrentBoard::check_record(uint64_t cycle, const IsnRecordSeen* seen) {
    while (!due_.empty() && due_.front().cycle + lvr::kIsnRecordLatency < cycle) {
        const lvr::IsnEntry& e = due_.front();
        fail(cycle, "isn record of phase " + std::to_string(e.phase) + " entering in cycle " + std::to_string(e.cycle) +
                        " never seen");
        due_.pop_front();
    }
    const lvr::IsnEntry* e = nullptr;
    if (!due_.empty() && due_.front().cycle + lvr::kIsnRecordLatency == cycle) e = &due_.front();
    if (!seen && !e) return;
    if (seen && !e) {
        char text[160];
        std::snprintf(text, sizeof text, "isn record rail %d phase %d retire %d mid %lld with none expected", seen->rail,
                      seen->phase, seen->retire, static_cast<long long>(seen->mid));
        fail(cycle, text);
        return;
    }
    if (!seen) {
        char text[160];
        std::snprintf(text, sizeof text, "isn record of phase %d (retire %d) missing", e->phase, e->retire);
        fail(cycle, text);
        due_.pop_front();
        return;
    }

    ++counts.records_checked;
    int64_t value = 0;
    bool ok = seen->rail == e->rail && seen->phase == e->phase && seen->retire == e->retire;
    if (e->retire) {
        ok = ok && seen->mid == 0 && seen->avg == 0 && seen->ton == 0 && seen->duty == 0 && !seen->de;
    } else {
        ok = ok && seen->mid == e->mid && seen->ton == e->ton && seen->de == e->de;
        bool pair_ok = false;
        for (const auto& pair : e->allowed)
            if (pair.first == seen->duty && pair.second == seen->avg) pair_ok = true;
        ok = ok && pair_ok;
        value = pair_ok ? seen->avg : (e->allowed.empty() ? 0 : e->allowed.front().second);
    }
    if (!ok) {
        char text[300];
        std::snprintf(text, sizeof text,
                      "isn record rail %d phase %d retire %d mid %lld avg %lld ton %u duty %u de %d; model rail %d "
                      "phase %d retire %d mid %lld avg %lld ton %u duty %u de %d",
                      seen->rail, seen->phase, seen->retire, static_cast<long long>(seen->mid),
                      static_cast<long long>(seen->avg), seen->ton, seen->duty, seen->de, e->rail, e->phase,
                      e->retire, static_cast<long long>(e->mid),
                      static_cast<long long>(e->allowed.empty() ? 0 : e->allowed.front().second), e->ton,
                      e->allowed.empty() ? 0 : e->allowed.front().first, e->de);
        fail(cycle, text);
    }

    // total += new - old, by the model's phase and rail
    const int p = e->phase;
    const int r = e->rail;

    // the overlap cap keeps the record's mid-on current and on-time
    sample_now_[p] = sample(p, cycle);
    sample_next_[p] = {cycle + 1, e->retire ? 0 : e->mid, e->retire ? 0u : e->ton};
    const int64_t delta = value - phase_value_[p];
    phase_value_[p] = value;
    const bool was_in = in_total_[p];
    in_total_[p] = !e->retire;
    total_[r] += delta;
    count_[r] = count_[r] + (in_total_[p] ? 1 : 0) - (was_in ? 1 : 0);
    if (was_in && total_rail_[p] != r)
        fail(cycle, "phase " + std::to_string(p) + " leaves a total of rail " + std::to_string(r) +
                        " but counts for rail " + std::to_string(total_rail_[p]));
    total_rail_[p] = r;
    phase_updates_.push_back({cycle + kTotalValidLatency, p, value, 0});
    total_updates_.push_back({cycle + kTotalLatency, r, total_[r], count_[r]});
    total_valid_due_.push_back({cycle + kTotalValidLatency, r});
    due_.pop_front();
}

void CurrentBoard::check_totals(uint64_t cycle) {
    while (!phase_updates_.empty() && phase_updates_.front().due <= cycle) {
        shown_phase_[phase_updates_.front().index] = phase_updates_.front().value;
        phase_updates_.pop_front();
    }
    while (!total_updates_.empty() && total_updates_.front().due <= cycle) {
        shown_total_[total_updates_.front().index] = total_updates_.front().value;
        shown_count_[total_updates_.front().index] = total_updates_.front().count;
        total_updates_.pop_front();
    }
    uint32_t valid = 0;
    while (!total_valid_due_.empty() && total_valid_due_.front().first <= cycle) {
        if (total_valid_due_.front().first == cycle) valid |= 1u << total_valid_due_.front().second;
        total_valid_due_.pop_front();
    }
    valid_now_ = valid;
    for (int p = 0; p < kPhases; ++p)
        if (phase[p].phase_i != shown_phase_[p])
            fail(cycle, "isn_phase_i[" + std::to_string(p) + "] " + std::to_string(phase[p].phase_i) + ", model " +
                            std::to_string(shown_phase_[p]));
    for (int r = 0; r < kRails; ++r) {
        ++counts.totals_checked;
        if (rail[r].total != shown_total_[r] || rail[r].count != shown_count_[r])
            fail(cycle, "rail " + std::to_string(r) + " isn_total " + std::to_string(rail[r].total) + " count " +
                            std::to_string(rail[r].count) + ", model " + std::to_string(shown_total_[r]) + " count " +
                            std::to_string(shown_count_[r]));
        if (rail[r].total_valid != bool((valid >> r) & 1))
            fail(cycle, "rail " + std::to_string(r) + " isn_total_valid " + std::to_string(rail[r].total_valid) +
                            ", model " + std::to_string((valid >> r) & 1));
    }
}

void CurrentBoard::check_trims(uint64_t cycle, const CurrentInputs& in) {
    // bal_trim of this edge against the model after the previous edge
    for (int p = 0; p < kPhases; ++p) {
        ++counts.trims_checked;
        if (phase[p].trim != bal_.trim(p))
            fail(cycle, "bal_trim[" + std::to_string(p) + "] " + std::to_string(phase[p].trim) + ", model " +
                            std::to_string(bal_.trim(p)));
    }
    lvr::BalInputs b;
    if (!now_.empty()) {
        b.isn_valid = true;
        b.isn_rail = now_.front().rail;
        b.isn_phase = now_.front().phase;
        b.isn_retire = now_.front().retire;
        b.isn_avg = now_.front().avg;
    }
    for (int r = 0; r < kRails; ++r) {
        b.total.push_back(rail[r].total);
        b.count.push_back(rail[r].count);
        lvr::BalRailConfig c;
        c.en = rail[r].bal_en;
        c.kp = rail[r].kp;
        c.ki = rail[r].ki;
        c.limit = rail[r].bal_limit;
        b.cfg.push_back(c);
        b.run.push_back(h_.rail_now[r].run);
        b.nlt_hold.push_back(rail[r].nlt_hold);
        b.respace.push_back(rail[r].respace);
        b.skipping.push_back(rail[r].skipping);
    }
    for (int p = 0; p < kPhases; ++p) {
        if (h_.phase_now[p].active) b.active |= 1u << p;
        if (h_.phase_now[p].ramping) b.ramping |= 1u << p;
    }
    b.phase_map = in.phase_map;
    uint64_t before = bal_.updates;
    bal_.step(cycle, b);
    counts.trim_updates += bal_.updates - before;
}

void CurrentBoard::check_overcurrent(uint64_t cycle) {
    // counts clear when a start is decided or the rail goes to OFF
    for (int r = 0; r < kRails; ++r) {
        int s = h_.rail_now[r].seq_state;
        bool clear = h_.rail_now[r].start || (s == lvr::RAIL_OFF && prev_state_[r] != lvr::RAIL_OFF);
        if (!clear) continue;
        for (int p = 0; p < kPhases; ++p)
            if ((kRails > 1 ? int((phase_map_ >> p) & 1) : 0) == r) oc_count_[p] = 0;
    }

    if (!now_.empty()) {
        const IsnRecordSeen& s = now_.front();
        const CurrentRailLevels& l = rail[s.rail];
        bool event = !s.retire && lvr::oc_event(s.mid, s.ton, h_.rail_now[s.rail].vin, h_.rail_now[s.rail].dac,
                                                phase[s.phase].ind, l.oc_lim);
        oc_count_[s.phase] = event ? std::min<uint32_t>(oc_count_[s.phase] + 1, 15) : 0;
        record_events.push_back(event);
        if (event) {
            ++counts.oc_events;
            cut_due_.push_back({cycle + kCutLatency, s.phase});
            if (oc_count_[s.phase] >= std::max<uint32_t>(l.oc_cnt, 1))
                fault_due_.push_back({cycle + kFaultVisible, s.rail, s.phase, s.mid});
        }
    }

    uint32_t cut = 0;
    while (!cut_due_.empty() && cut_due_.front().first <= cycle) {
        if (cut_due_.front().first == cycle) cut |= 1u << cut_due_.front().second;
        cut_due_.pop_front();
    }
    for (int p = 0; p < kPhases; ++p) {
        if (phase[p].oc_cut) last_cut_[p] = cycle;
    }
    for (int p = 0; p < kPhases; ++p)
        if (phase[p].oc_cut != bool((cut >> p) & 1))
            fail(cycle, "prot_oc_cut[" + std::to_string(p) + "] " + std::to_string(phase[p].oc_cut) + ", model " +
                            std::to_string((cut >> p) & 1));

    // A candidate fires when the rail runs in its decision cycle
    while (!fault_due_.empty() && fault_due_.front().due <= cycle) {
        const OcExpect f = fault_due_.front();
        fault_due_.pop_front();
        if (f.due != cycle || !running(prev_state_[f.rail])) continue;
        ++counts.oc_faults;
        if (!(h_.rail_now[f.rail].fault_status & 1) || !h_.phase_now[f.phase].fault)
            fail(cycle, "phase overcurrent of phase " + std::to_string(f.phase) + " not recorded");
    }
}

std::vector<int64_t> CurrentBoard::trims(int p, uint64_t from, uint64_t to) const {
    std::vector<int64_t> out;
    const auto& list = trim_history_[p];
    int64_t before = 0;
    for (const auto& t : list) {
        if (t.first <= from) before = t.second;
        else if (t.first <= to) out.push_back(t.second);
    }
    out.push_back(before);
    return out;
}

void CurrentBoard::finish() {
    uint64_t now = h_.cycle;
    for (const auto& e : due_)
        if (e.cycle + lvr::kIsnRecordLatency + 2 < now) {
            fail(now, "isn record entering in cycle " + std::to_string(e.cycle) + " never seen");
            break;
        }
}
