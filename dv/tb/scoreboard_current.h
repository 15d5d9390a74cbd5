// Current sense, balance and overcurrent streams against the reference model
#pragma once
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "lvr_model.h"
#include "monitor.h"

struct CurrentCounts {
    uint64_t samples = 0, retirements = 0, records_checked = 0;
    uint64_t totals_checked = 0, trims_checked = 0, trim_updates = 0;
    uint64_t oc_events = 0, oc_faults = 0;
    uint64_t unexp = 0, overrun = 0, temp_err = 0;
    uint64_t estimates = 0, est_totals = 0, caps = 0;  // cycles judged
};

// Worst estimate error of a phase against the plant since the last clear
struct EstimateFigure {
    double error = 0.0, bound = 0.0;  // A, at the worst ratio
    double ratio = 0.0;               // |error| / bound
    uint64_t cycle = 0;
};

class CurrentBoard : public CurrentSink {
public:
    explicit CurrentBoard(Harness& harness);
    ~CurrentBoard() override;
    void reset();
    // end of test: every expected record must have been seen
    void finish();

    std::vector<std::string> errors;
    uint64_t mismatches = 0;
    CurrentCounts counts;

    // levels of the latest edge and every record seen, for the tests
    CurrentRailLevels rail[kRails];
    CurrentPhaseLevels phase[kPhases];
    std::vector<IsnRecordSeen> records;
    std::vector<bool> record_events;  // per record: a phase overcurrent event
    const lvr::BalModel& bal() const { return bal_; }
    // bal_trim values of the phase in effect from cycle `from` to `to`
    std::vector<int64_t> trims(int phase, uint64_t from, uint64_t to) const;
    // latest cycle with prot_oc_cut of the phase high (0 if none)
    uint64_t last_cut(int phase) const { return last_cut_[phase]; }
    // the model's totals, phase currents and total_valid pulses as shown in the latest cycle
    int64_t model_total(int r) const { return shown_total_[r]; }
    int64_t model_phase_i(int p) const { return shown_phase_[p]; }
    uint32_t model_count(int r) const { return shown_count_[r]; }
    bool model_total_valid(int r) const { return (valid_now_ >> r) & 1; }
    uint32_t phase_map() const { return phase_map_; }
    // lvr_isn has the current estimate (isn_est, isn_est_total, isn_cap)
    bool estimate_present() const { return rail[0].est_present; }
    // the estimate's bound of the specification for the phase in the latest cycle, A,
    // and whether the phase is judged there (running, after its first rise)
    double estimate_bound(int p) const { return est_[p].bound; }
    bool estimate_judged(int p) const { return est_[p].judged; }
    std::vector<EstimateFigure> estimate_worst;  // per phase
    void clear_estimate_worst() { estimate_worst.assign(kPhases, EstimateFigure()); }
    // isn_mid and isn_ton of the phase's last record, as stored for cycle `cycle`
    // (a record on isn_valid in cycle V is used from V + 1; a retirement stores 0)
    int64_t model_sample_mid(int p, uint64_t cycle) const { return sample(p, cycle).mid; }
    uint32_t model_sample_ton(int p, uint64_t cycle) const { return sample(p, cycle).ton; }

    void on_current_rail(int rail, const CurrentRailLevels& l) override;
    void on_current_phase(int phase, const CurrentPhaseLevels& l) override;
    void on_isn(const IsnRecordSeen& r) override;
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override;

private:
    struct Events {
        uint64_t due = 0;
        uint32_t unexp = 0, overrun = 0, temp = 0, temp_maybe = 0;
    };
    struct Update {
        uint64_t due;
        int index;  // phase for a phase value, rail for a total
        int64_t value;
        uint32_t count;
    };
    struct OcExpect {
        uint64_t due;
        int rail, phase;
        int64_t value;
    };

    void fail(uint64_t cycle, const std::string& what);
    void check_record(uint64_t cycle, const IsnRecordSeen* seen);
    void check_totals(uint64_t cycle);
    void check_trims(uint64_t cycle, const CurrentInputs& in);
    void check_overcurrent(uint64_t cycle);
    void check_estimates(uint64_t cycle);
    void check_caps(uint64_t cycle);

    Harness& h_;
    lvr::IsnModel isn_;
    lvr::BalModel bal_;
    std::deque<lvr::IsnEntry> due_;
    std::deque<Events> events_;
    std::vector<IsnRecordSeen> now_;  // records of the edge being processed

    // totals as lvr_isn keeps them, and as they become visible
    std::vector<int64_t> phase_value_;
    std::vector<bool> in_total_;
    std::vector<int> total_rail_;
    std::vector<int64_t> total_;
    std::vector<uint32_t> count_;
    std::vector<int64_t> shown_phase_;
    std::vector<int64_t> shown_total_;
    std::vector<uint32_t> shown_count_;
    std::deque<Update> phase_updates_, total_updates_;
    std::deque<std::pair<uint64_t, int>> total_valid_due_;

    // overcurrent
    std::vector<uint32_t> oc_count_;
    std::vector<uint64_t> last_cut_;
    std::deque<std::pair<uint64_t, int>> cut_due_;
    std::deque<OcExpect> fault_due_;
    std::vector<int> prev_state_;
    std::vector<std::deque<std::pair<uint64_t, int64_t>>> trim_history_;
    struct Sample {
        uint64_t from = 0;
        int64_t mid = 0;
        uint32_t ton = 0;
    };
    std::vector<Sample> sample_now_, sample_next_;
    const Sample& sample(int p, uint64_t cycle) const {
        return sample_next_[p].from <= cycle ? sample_next_[p] : sample_now_[p];
    }
    // current estimate against the plant, the rail totals of estimates and the caps
    static constexpr uint64_t kEstRing = 8192;
    struct Correction {
        uint64_t from = 0, strobe = 0;
        bool false_sample = false;
    };
    struct EstPhase {
        bool running = false, stopped_before = false, judged = false;
        bool false_sample = false;  // corrected to a sample the test made wrong
        uint64_t window = 0;        // start of t_w
        std::deque<uint64_t> strobes;
        std::deque<Correction> corrections;
        std::vector<float> dvin, dvout, ri, rise, below, over, scale;  // rings per cycle
        double dvin_max = 0, dvout_max = 0, ri_max = 0, j = 0, below_max = 0, over_max = 0, scale_max = 0;
        double last_i = 0.0;
        double bound = 0.0;
        // cap: the shown result, its high cycles since its refresh, and those in flight
        bool cap_valid = false;
        uint32_t cap_now = 0;
        int64_t cap_high = 0;
        std::deque<std::pair<uint64_t, uint32_t>> cap_due;  // (shown from, T)
        std::deque<int64_t> cap_due_high;
    };
    std::vector<EstPhase> est_;
    std::vector<uint32_t> temp_code_;  // latest temperature code and its valid flag, per phase
    std::vector<bool> temp_valid_;
    std::vector<std::deque<int64_t>> est_sums_;  // per rail, sums of the last cycles, newest last
    uint64_t est_fails_ = 0, total_fails_ = 0, cap_fails_ = 0, cap_bound_fails_ = 0;
    uint64_t first_cycle_ = 0;
    bool cap_synced_ = false;
    uint64_t cap_origin_ = 0;
    void est_window(EstPhase& e, uint64_t start, uint64_t now);
    double temp_factor(int p) const;
    bool started_ = false;
    uint32_t phase_map_ = 0;
    uint32_t valid_now_ = 0;
};
