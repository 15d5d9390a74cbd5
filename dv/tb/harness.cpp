#include "harness.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "Vtop.h"
#include "scoreboard.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// Slice access for ports of any width
template <typename T> uint32_t slice(const T& value, int lsb, int width) {
    return static_cast<uint32_t>((static_cast<uint64_t>(value) >> lsb) & ((1ull << width) - 1));
}

template <std::size_t N> uint32_t slice(const VlWide<N>& value, int lsb, int width) {
    uint32_t out = 0;
    for (int b = 0; b < width; ++b) {
        int bit = lsb + b;
        out |= ((value[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return out;
}

StageMode mode_of(bool enable, bool drive, bool level) {
    if (!enable || !drive) return StageMode::Off;
    return level ? StageMode::High : StageMode::Low;
}

bool running_state(int s) { return s == 1 || s == 2 || s == 3; }

}  // namespace

void TransientTap::install() {
    if (installed_) return;
    next_ = g_transient_sink;
    g_transient_sink = this;
    installed_ = true;
}

TransientTap::~TransientTap() {
    if (installed_ && g_transient_sink == this) g_transient_sink = next_;
}

void TransientTap::on_transient_rail(int r, const TransientRailLevels& l) {
    seen = true;
    const TransientRailLevels& was = rail[r];
    if (trace && *trace &&
        (l.overlap != was.overlap || l.blank != was.blank || l.event || l.fill || l.phm_fast ||
         l.ref_slew != was.ref_slew)) {
        std::fprintf(*trace, "%llu nlt rail %d overlap %d blank %d event %d fill %d fill_u %u phm_fast %d slew %d\n",
                     static_cast<unsigned long long>(g_monitor_cycle), r, l.overlap, l.blank, l.event, l.fill,
                     l.fill_u, l.phm_fast, l.ref_slew);
    }
    rail[r] = l;
    if (next_) next_->on_transient_rail(r, l);
}

void TransientTap::on_transient_phase(int p, const TransientPhaseLevels& l) {
    phase[p] = l;
    if (next_) next_->on_transient_phase(p, l);
}

Harness::Harness(uint32_t seed) : context_(new VerilatedContext), top_(new Vtop(context_.get())) {
    plant.configure(kRails, kPhases);
    eadc.configure(kRails, seed);
    vadc.configure(kRails);
    tadc.configure(kPhases);
    phase_rail.assign(kPhases, 0);
    g_monitor_sink = this;
    transient.trace = &trace;
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
}

Harness::~Harness() {
    g_monitor_sink = nullptr;
    top_->final();
#if VM_COVERAGE
    if (!coverage_file.empty()) context_->coveragep()->write(coverage_file.c_str());
#endif
}

uint32_t Harness::dac(int rail) const { return slice(top_->dac_code, 13 * rail, 13); }
bool Harness::pin_drive(int p) const { return slice(top_->pwm_drive, p, 1); }
bool Harness::pin_level(int p) const { return slice(top_->pwm_level, p, 1); }
bool Harness::pin_stage_en(int p) const { return slice(top_->stage_en, p, 1); }
uint32_t Harness::pin_fine(int p) const { return slice(top_->fine_code, 5 * p, 5); }
bool Harness::pin_istrobe(int p) const { return slice(top_->istrobe, p, 1); }
bool Harness::pin_irq() const { return top_->irq; }
bool Harness::pin_pready() const { return top_->pready; }

void Harness::clear_logs() {
    efe_log.clear();
    comp_log.clear();
    ff_log.clear();
    for (int r = 0; r < kRails; ++r) {
        boundary_log[r].clear();
        swap_taken_log[r].clear();
        eadc_sent[r].clear();
        eadc_code_sent[r].clear();
    }
}

bool Harness::false_sample_at(int phase, uint64_t from, uint64_t to) const {
    for (uint64_t c : false_samples[phase])
        if (c >= from && c <= to) return true;
    return false;
}

void Harness::clear_pulse_records() {
    for (int p = 0; p < kPhases; ++p) {
        pulses[p].clear();
        phase_starts[p].clear();
    }
    rises_checked = 0;
    falls_checked = 0;
    duty_windows_checked = 0;
}

uint64_t Harness::total_pulses() const {
    uint64_t n = 0;
    for (int p = 0; p < kPhases; ++p) n += pulses[p].size();
    return n;
}

uint64_t Harness::last_rise_cycle(int rail) const { return last_rise_[rail]; }

void Harness::violation(const std::string& what) {
    if (violations.size() < 50)
        violations.push_back("cycle " + std::to_string(cycle) + ": " + what);
    else if (violations.size() == 50)
        violations.push_back("further violations suppressed");
}

void Harness::hold_reset(int cycles) {
    assert_reset_now();
    run(static_cast<uint64_t>(cycles));
    release_reset_now();
}

void Harness::assert_reset_now() {
    rst_n_ = false;
    // the reset is asynchronous, so it takes effect before the next edge
    top_->rst_n = 0;
    top_->eval();
}

void Harness::release_reset_now() { rst_n_ = true; }

void Harness::drive_inputs() {
    top_->rst_n = rst_n_;
    top_->psel = psel_;
    top_->penable = penable_;
    top_->pwrite = pwrite_;
    top_->paddr = paddr_;
    top_->pwdata = pwdata_;
    top_->pstrb = pstrb_;
    top_->pprot = 0;

    std::vector<double> outputs(kRails);
    std::vector<uint32_t> dacs(kRails);
    for (int r = 0; r < kRails; ++r) {
        outputs[r] = plant.rails[r].output;
        dacs[r] = dac(r);
    }
    PortSample e = eadc.tick(cycle, outputs, dacs);
    top_->eadc_valid = e.valid;
    top_->eadc_data = e.data;
    top_->eadc_chan = e.chan;
    if (e.valid && e.chan < static_cast<uint32_t>(kRails)) {
        eadc_sent[e.chan].push_back(cycle);
        int code = static_cast<int>(e.data);
        if (code & 0x100) code -= 0x200;
        eadc_code_sent[e.chan].push_back(code);
        if (scoreboard && rst_n_) scoreboard->eadc_sent(cycle, static_cast<int>(e.chan), code);
    }

    PortSample i = iadc.tick(cycle);
    top_->iadc_valid = i.valid;
    top_->iadc_data = i.data;
    top_->iadc_chan = i.chan;
    if (i.valid && iadc.have_last && iadc.last.phase < kPhases) {
        const CurrentSample& s = iadc.last;
        if (s.injected || s.code != CurrentAdc::convert(s.amps)) {
            auto& list = false_samples[s.phase];
            list.push_back(cycle);
            while (list.size() > 16) list.pop_front();
        }
    }

    PortSample v = vadc.tick(cycle, plant.vin);
    top_->vadc_valid = v.valid;
    top_->vadc_data = v.data;
    top_->vadc_chan = v.chan;
    if (v.valid && scoreboard && rst_n_ && v.chan < static_cast<uint32_t>(kRails))
        scoreboard->vin_sent(cycle, static_cast<int>(v.chan), v.data);

    PortSample t = tadc.tick(cycle);
    top_->tadc_valid = t.valid;
    top_->tadc_data = t.data;
    top_->tadc_chan = t.chan;
}

void Harness::sample_pre_edge() {
    pready_pre_ = top_->pready;
    pslverr_pre_ = top_->pslverr;
    prdata_pre_ = top_->prdata;
}

void Harness::step() {
    if (watchdog && cycle >= watchdog) throw WatchdogExpired("cycle watchdog expired");

    drive_inputs();
    top_->clk = 0;
    top_->eval();
    sample_pre_edge();

    plant.advance(static_cast<double>((cycle + 1) * kCycleFs) * kFsToS, events_);
    if (record_output)
        for (int r = 0; r < kRails; ++r) output_trace[r].push_back(static_cast<float>(plant.rails[r].output));

    g_monitor_cycle = cycle;
    top_->clk = 1;
    top_->eval();
    ++cycle;
    after_edge();
}

void Harness::run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) step();
}

bool Harness::phase_blocked(int p) const {
    const RailLevels& r = rail_now[phase_rail[p]];
    return !running_state(r.seq_state) || r.shutdown || r.hold_low || phase_now[p].fault;
}

void Harness::after_edge() {
    const int64_t edge_fs = static_cast<int64_t>(cycle) * kCycleFs;

    for (int p = 0; p < kPhases; ++p) {
        bool lvl = pin_level(p);
        bool drv = pin_drive(p);
        bool en = pin_stage_en(p);
        int64_t delay = lvl != level_[p] ? static_cast<int64_t>(fine_prev_[p]) * kFineFs : 0;
        StageMode first = mode_of(en, drv, delay ? level_[p] : lvl);
        StageMode second = mode_of(en, drv, lvl);
        events_.push_back({edge_fs * kFsToS, p, first});
        if (delay) events_.push_back({(edge_fs + delay) * kFsToS, p, second});

        // pin-level pulse records
        auto track = [&](StageMode m, int64_t t) {
            bool high = m == StageMode::High;
            if (high && !high_[p]) {
                rise_fs_[p] = t;
                rise_cycle_[p] = cycle;
                last_rise_[phase_rail[p]] = cycle;
                ++rises_checked;
                if (have_fall_[p] &&
                    t - last_fall_fs_[p] < static_cast<int64_t>(limits.min_off) * kFineFs)
                    violation("phase " + std::to_string(p) + " off time " +
                              std::to_string((t - last_fall_fs_[p]) / 1000) + " ps");
                // may-not-start over the three cycles before this edge
                if ((blocked_hist_[p] & 0x7) == 0x7) {
                    ++rises_blocked;
                    violation("phase " + std::to_string(p) + " started a pulse while blocked");
                }
            } else if (!high && high_[p]) {
                int64_t on = t - rise_fs_[p];
                ++falls_checked;
                if (on < static_cast<int64_t>(limits.min_on) * kFineFs)
                    violation("phase " + std::to_string(p) + " on time " +
                              std::to_string(on / 1000) + " ps");
                pulses[p].push_back({rise_fs_[p], t});
                if (trace)
                    std::fprintf(trace, "%llu pulse phase %d rise_ps %lld on_ps %lld i %.3f\n",
                                 static_cast<unsigned long long>(cycle), p,
                                 static_cast<long long>(rise_fs_[p] / 1000), static_cast<long long>(on / 1000),
                                 plant.phases[p].current);
                last_fall_fs_[p] = t;
                have_fall_[p] = true;
            }
            high_[p] = high;
        };
        track(first, edge_fs);
        if (delay) track(second, edge_fs + delay);

        level_[p] = lvl;
        drive_[p] = drv;
        enable_[p] = en;
        fine_prev_[p] = pin_fine(p);

        if (pin_istrobe(p)) iadc.strobe(cycle, p, plant.phases[p].current);
    }
}

void Harness::on_cvt(const CvtLevels& c) {
    ++monitor_calls;
    cvt_now = c;
}

void Harness::on_efe(const EfeRecord& r) {
    efe_log.push_back(r);
    if (trace)
        std::fprintf(trace, "%llu efe rail %d e %d sat %d outlier %d vout %.5f\n",
                     static_cast<unsigned long long>(r.cycle), r.rail, r.err, r.sat, r.outlier,
                     plant.rails[r.rail].output);
    if (scoreboard) scoreboard->efe_seen(r);
}

void Harness::on_comp(const CompRecordSeen& r) {
    comp_log.push_back(r);
    if (trace)
        std::fprintf(trace, "%llu comp rail %d u %u commit %d swap %d run %d\n",
                     static_cast<unsigned long long>(r.cycle), r.rail, r.u, r.commit, r.swap, r.run);
    if (scoreboard) scoreboard->comp_seen(r);
}

void Harness::on_ff(const FfRecordSeen& r) {
    ff_log.push_back(r);
    if (trace)
        std::fprintf(trace, "%llu ff rail %d ton %u run %d\n", static_cast<unsigned long long>(r.cycle),
                     r.rail, r.ton, r.run);
    if (scoreboard) scoreboard->ff_seen(r);
}

void Harness::on_rail(int rail, const RailLevels& l) {
    if (trace && (l.seq_state != rail_now[rail].seq_state || l.ref_state != rail_now[rail].ref_state ||
                  l.dac != rail_now[rail].dac || l.prebias != rail_now[rail].prebias ||
                  l.stale != rail_now[rail].stale || l.shutdown != rail_now[rail].shutdown ||
                  l.hold_low != rail_now[rail].hold_low || l.fault_status != rail_now[rail].fault_status ||
                  l.vin != rail_now[rail].vin || l.clamp_hi != rail_now[rail].clamp_hi))
        std::fprintf(trace,
                     "%llu rail %d seq %d ref %d dac %u prebias %d de %d down %d ceiling %u vin %u "
                     "stale %d shutdown %d hold_low %d faults %x clamp_hi %d\n",
                     static_cast<unsigned long long>(g_monitor_cycle), rail, l.seq_state, l.ref_state,
                     l.dac, l.prebias, l.de, l.down, l.ceiling, l.vin, l.stale, l.shutdown, l.hold_low,
                     l.fault_status, l.clamp_hi);
    rail_now[rail] = l;
    if (l.boundary) boundary_log[rail].push_back(g_monitor_cycle);
    if (l.swap_taken) swap_taken_log[rail].push_back(g_monitor_cycle);
    if (l.period_start) {
        rail_counter_[rail] = 0;
        counter_valid_[rail] = true;
    } else if (counter_valid_[rail]) {
        ++rail_counter_[rail];
    }
    if (scoreboard) scoreboard->rail_seen(g_monitor_cycle, rail, l);
}

void Harness::on_phase(int phase, const PhaseLevels& l) {
    if (trace && (l.active != phase_now[phase].active || l.de != phase_now[phase].de ||
                  l.fault != phase_now[phase].fault || l.ramping != phase_now[phase].ramping))
        std::fprintf(trace, "%llu phase %d active %d de %d fault %d ramping %d offset %u\n",
                     static_cast<unsigned long long>(g_monitor_cycle), phase, l.active, l.de, l.fault,
                     l.ramping, l.offset);
    phase_now[phase] = l;
    int r = phase_rail[phase];
    // monitor calls for rails come first in the same edge
    if (l.active && counter_valid_[r] && rail_counter_[r] == l.offset) {
        phase_starts[phase].push_back(g_monitor_cycle);
        if (scoreboard) scoreboard->phase_start(g_monitor_cycle, phase);
    }
    blocked_hist_[phase] = (blocked_hist_[phase] << 1) | (phase_blocked(phase) ? 1u : 0u);
    if (scoreboard) scoreboard->phase_seen(g_monitor_cycle, phase, l);
}

void Harness::check_duty_windows() {
    for (int p = 0; p < kPhases; ++p) {
        const auto& starts = phase_starts[p];
        const auto& list = pulses[p];
        if (starts.size() < 2 || list.empty()) continue;

        // Pin latency from the period start: the most common rise offset.
        std::map<int64_t, int> histogram;
        size_t s = 0;
        for (const Pulse& pulse : list) {
            uint64_t rise_cycle = static_cast<uint64_t>(pulse.rise_fs / kCycleFs);
            while (s + 1 < starts.size() && starts[s + 1] <= rise_cycle) ++s;
            if (starts[s] <= rise_cycle) ++histogram[static_cast<int64_t>(rise_cycle - starts[s])];
        }
        if (histogram.empty()) continue;
        int64_t latency = std::max_element(histogram.begin(), histogram.end(),
                                           [](auto& a, auto& b) { return a.second < b.second; })
                              ->first;

        size_t k = 0;
        for (size_t i = 0; i + 1 < starts.size(); ++i) {
            int64_t lo = (static_cast<int64_t>(starts[i]) + latency) * kCycleFs;
            int64_t hi = (static_cast<int64_t>(starts[i + 1]) + latency) * kCycleFs;
            int64_t length = static_cast<int64_t>(starts[i + 1] - starts[i]);
            int64_t limit = (static_cast<int64_t>(limits.max_duty) * length * 32 / 1024) * kFineFs;
            while (k < list.size() && list[k].fall_fs <= lo) ++k;
            int64_t on = 0;
            for (size_t j = k; j < list.size() && list[j].rise_fs < hi; ++j)
                on += std::min(hi, list[j].fall_fs) - std::max(lo, list[j].rise_fs);
            ++duty_windows_checked;
            if (on > limit)
                violation("phase " + std::to_string(p) + " on " + std::to_string(on / 1000) +
                          " ps in a period of " + std::to_string(length) + " cycles");
        }
    }
}

void Harness::apb_setup(bool write, uint32_t addr, uint32_t data, unsigned strb) {
    psel_ = true;
    penable_ = false;
    pwrite_ = write;
    paddr_ = addr;
    pwdata_ = data;
    pstrb_ = write ? strb : 0;
}

ApbResult Harness::apb_access() {
    ApbResult result;
    penable_ = true;
    for (int k = 0; k < 64; ++k) {
        step();
        if (pready_pre_) {
            result.ok = true;
            result.rdata = prdata_pre_;
            result.slverr = pslverr_pre_;
            break;
        }
    }
    psel_ = false;
    penable_ = false;
    return result;
}

ApbResult Harness::apb_write(uint32_t addr, uint32_t data, unsigned strb) {
    apb_setup(true, addr, data, strb);
    step();
    ApbResult r = apb_access();
    if (scoreboard && r.ok) scoreboard->apb_done(cycle, true, addr, data, strb, r);
    return r;
}

ApbResult Harness::apb_read(uint32_t addr) {
    apb_setup(false, addr, 0, 0);
    step();
    ApbResult r = apb_access();
    if (scoreboard && r.ok) scoreboard->apb_done(cycle, false, addr, 0, 0, r);
    return r;
}
