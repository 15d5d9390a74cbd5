// Per-sample and per-pulse comparison of the monitored streams with the
// reference model
#pragma once
#include <cstdint>
#include <functional>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "lvr_model.h"
#include "monitor.h"
#include "scoreboard_current.h"
#include "scoreboard_nlt.h"
#include "scoreboard_pwm.h"

struct ScoreCounts {
    uint64_t efe = 0, comp = 0, ff = 0, pulses = 0, apb = 0, dac = 0;
    uint64_t pulses_predicted = 0;
    uint64_t pulses_rules = 0;  // pulses of periods in overlap or blank, checked against the guard's rules
    uint64_t slew = 0;          // cycles of ref_slew compared
    uint64_t live_reads = 0;    // reads of live status and current registers compared
    uint64_t dcm_samples = 0;   // compensator records that used the discontinuous set
    uint64_t mode_presets = 0;  // discontinuous presets and fills
    uint64_t dcm_reads = 0;     // RAIL_STATUS reads whose DCM bit was compared
    uint64_t dcm_checks = 0;    // boundaries whose light flag and command were predicted
    uint64_t dcm_age = 0;       // oldest operands that a light flag and command needed, cycles
    uint64_t dcm_floor = 0;     // checked flags that no visit gives with M unfloored
    uint64_t skip_decisions = 0;  // skip decisions predicted
    uint64_t skip_flags = 0;      // of them, skips whose pwm_ph_skip was compared
    uint64_t skip_unsure = 0;     // decisions not compared after a re-spacing
    uint64_t ramp_ends = 0;       // ramp-end presets checked
    uint64_t mismatches = 0;
};

class Scoreboard {
public:
    explicit Scoreboard(Harness& harness);
    void reset();

    // stimulus seen at the ports
    void eadc_sent(uint64_t cycle, int rail, int code);
    void vin_sent(uint64_t cycle, int rail, uint32_t code);
    void apb_done(uint64_t cycle, bool write, uint32_t addr, uint32_t data, unsigned strb,
                  const ApbResult& result);

    // monitored streams
    void efe_seen(const EfeRecord& r);
    void comp_seen(const CompRecordSeen& r);
    void ff_seen(const FfRecordSeen& r);
    void rail_seen(uint64_t cycle, int rail, const RailLevels& l);
    void phase_seen(uint64_t cycle, int phase, const PhaseLevels& l);
    void phase_start(uint64_t cycle, int phase);

    // end of test: every expected record must have been seen
    void finish();

    ScoreCounts counts;
    // per rail, over the predicted pulses: applied on-time and latched command, 1/512 cycle
    std::vector<double> sum_applied, sum_latched;
    std::vector<uint64_t> sum_pulses;
    void clear_sums();
    std::vector<std::string> errors;
    bool check_dac = true;
    // the reference model's DAC code of the rail after the latest cycle
    uint32_t model_dac(int rail) const { return dac_model_[rail]; }
    bool check_pulses = true;
    // loop-identification injection of the rail at a boundary, zero if unset
    std::function<int64_t(int rail, uint64_t boundary)> injection;
    // model droop of the rail in a cycle, zero if unset
    std::function<int64_t(int rail, uint64_t cycle)> droop;
    lvr::RegModel regs;
    CurrentBoard current;  // current sense, balance and overcurrent
    TransientBoard transient;  // load line, transient response, cap and phase count
    PulseBoard pulse;          // per-pulse prediction of lvr_pwm

    // Light load: per phase, periods whose command was below the minimum
    // on-time, and the pulses the skip model and the pins gave in them
    struct SkipCounts {
        uint64_t periods = 0, predicted = 0, seen = 0;
        double command = 0.0, applied = 0.0;  // sums, 1/512 cycle
    };
    std::vector<SkipCounts> skips;
    // applied mode of the latest compensator record per rail
    std::vector<bool> rail_dcm;
    // Per rail, the boundaries whose light flag the scoreboard accepts but
    // would reject with M = PWM_MIN_ON x 16 below lvr_pwm's floor, and the I
    // and t_rec of the visits that give their flags
    struct FloorSplit {
        uint64_t boundaries = 0, first = 0, last = 0;
        uint32_t current_min = 0, current_max = 0, ton_min = 0, ton_max = 0;
        lvr::DcmOperands operands;  // of the first boundary's visit
    };
    std::vector<FloorSplit> floor_split;
    // per rail, the model's on-times of the latest run records, newest last
    struct ModelTon {
        uint64_t cycle;
        std::vector<uint32_t> ton;
    };
    std::vector<std::deque<ModelTon>> model_tons;
    // lvr_comp_dcm operand sets that a visit of the rail may still show,
    // oldest first
    std::vector<lvr::DcmOperands> dcm_operands(int rail) const;

private:
    struct ExpectedEfe {
        uint64_t due;
        int rail;
        lvr::EfeSample sample;
    };
    struct ExpectedComp {
        uint64_t due;
        int rail;
        lvr::CompRecord record;
        lvr::CompRecord alternate;
        bool have_alternate;
        // Light load: the sample's mode, and whether diode emulation was off
        bool dcm = false;
        bool forced = false;
        // a ramp-end preset from any load command of the recent visits,
        // with the state each leaves
        std::vector<std::pair<lvr::CompRecord, lvr::CompState>> ramp_ends;
    };
    struct ExpectedFf {
        uint64_t due;
        int rail;
        std::vector<uint32_t> ton;
        bool commit, swap, run;
    };
    struct PhaseTrack {
        uint64_t start_cycle = 0;
        uint64_t prev_start = 0;  // the period start before
        uint32_t gen = 0;  // command generation of the period in use at the start
        uint64_t inactive_from = 0;  // first cycle of the latest run with phm_active low
        bool skip_period = false;  // the period start asked for a skip decision
    };

    void fail(const std::string& what);
    void note_dac(int rail, uint64_t cycle);
    lvr::EfeConfig efe_config(int rail) const;
    lvr::Bank bank(int rail, int index) const;
    lvr::FfConfig ff_config(int rail) const;
    lvr::RefConfig ref_config(int rail) const;
    uint32_t rail_reg(int rail, uint32_t offset) const;

    Harness& h_;
    std::vector<lvr::EfeModel> efe_;
    std::vector<lvr::CompState> comp_;
    std::vector<lvr::CompRunTracker> tracker_;
    std::vector<lvr::FfRail> ff_;
    std::vector<lvr::RefModel> ref_;
    // ref_slew from the model, with the state and ramp of the cycle
    struct SlewTrack {
        lvr::RefSlewModel model;
        int state = lvr::REF_IDLE;
        uint32_t ramp = 0;
        int64_t target = 0;  // the target register, one cycle behind the commit
        bool sample = false, sat = false;
        int64_t err = 0;
        int expect_now = -1, expect_next = -1;  // -1: not predicted
        std::string why_now, why_next;           // the model's inputs behind each
    };
    std::vector<SlewTrack> slew_;
    void step_slew(uint64_t cycle, int rail, bool event);
    std::deque<ExpectedEfe> efe_due_;
    std::deque<ExpectedComp> comp_due_;
    std::deque<ExpectedFf> ff_due_;
    std::vector<RailLevels> rail_prev_;
    std::vector<uint32_t> dac_model_, dac_model_before_;
    std::vector<uint64_t> dac_model_changed_;
    std::vector<PhaseTrack> phase_;
    struct TonRecord {
        uint64_t cycle;
        uint32_t ton;
        uint32_t gen;
    };
    std::vector<std::deque<TonRecord>> ton_history_;
    // A commit with a new period opens a command generation, which the
    // periods carry through taken, next and in use
    std::vector<uint32_t> gen_period_, gen_latest_, gen_next_, gen_use_;
    uint32_t gen_before(int rail, uint64_t cycle) const;
    uint32_t ton_at(int rail, uint64_t cycle, uint32_t gen) const;
    std::vector<uint32_t> min_on_, dmax_;
    std::vector<uint64_t> ref_sample_cycle_;
    std::vector<uint32_t> count_pending_, count_effective_;
    std::vector<uint64_t> count_since_;
    // Live registers as the model has them in one cycle. A read shows the
    // cycle of its setup phase.
    struct LiveCycle {
        uint64_t cycle = 0;
        std::vector<uint32_t> status;  // STATUS.NLT_EVENT and PHM_FAST in place
        std::vector<uint32_t> nlt_status;
        std::vector<uint32_t> isn_total;
        std::vector<uint32_t> ph_current;
    };
    std::deque<LiveCycle> live_;
    std::vector<uint32_t> sticky_, nlt_events_;
    std::vector<uint32_t> status_clear_;  // W1C bits of a write whose access phase is the next cycle
    uint64_t status_clear_cycle_ = 0;
    void live_cycle(uint64_t cycle);
    void check_live_read(uint32_t addr, uint32_t rdata);
    // levels of the cycle before, handed to the pulse board once every tap has them
    std::vector<RailLevels> pulse_rails_;
    uint64_t pulse_cycle_ = 0;
    bool pulse_have_ = false;

    // light load
    std::vector<lvr::SkipRail> skip_rail_;
    std::vector<std::pair<uint64_t, int>> starts_seen_;  // period starts of the cycle being reported
    std::deque<std::pair<uint64_t, int>> skip_due_;       // pwm_ph_skip expected: cycle, phase
    std::vector<bool> last_run_;
    // a rail whose offsets or active phases changed, until it may not switch
    std::vector<bool> skip_unsure_;
    std::vector<PhaseLevels> skip_phase_prev_;
    std::vector<uint32_t> settle_;  // lvr_pwm's settle count per phase
    std::vector<uint64_t> may_since_;  // first cycle of the rail's latest run of switching
    std::vector<bool> level_;       // pwm_level of the cycle being reported
    void skip_cycle(uint64_t n);
    std::vector<uint64_t> dcm_changed_, de_request_seen_;
    // lvr_comp_dcm: the filtered current and every operand set of the
    // recent visits, each from the cycle it first held
    struct DcmTrack {
        int64_t filtered = 0;
        bool filter_due = false;
        int64_t input_average = 0;  // E, of isn_est_total
        int64_t load_average = 0;   // A, of nlt_load_est
        uint32_t load = 0;          // L, A of the cycle before
        std::deque<uint32_t> drops;  // dcm_drop_u of the last cycles, newest last
        std::deque<std::pair<uint64_t, lvr::DcmOperands>> operands;
        uint32_t last_ton = 0;
        uint64_t ramp_end = 0;  // cycle of the latest ref_ramp_end pulse
        bool end_pending = false;
        uint64_t end_at = 0;
    };
    std::vector<DcmTrack> dcm_;
    void dcm_cycle(uint64_t cycle, int rail, const RailLevels& l);
    lvr::DcmResult dcm_predict(uint64_t cycle, int rail, const RailLevels& l);
    void floor_check(uint64_t cycle, int rail, const RailLevels& l, const lvr::DcmOperands& o);
    std::vector<uint32_t> dcm_load_commands(int rail, bool light) const;
};
