// Load line, transient response, overlap cap and automatic phase count
// against the reference model
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "lvr_model.h"
#include "lvr_model_nlt.h"
#include "monitor.h"

class CurrentBoard;

struct TransientCounts {
    uint64_t cycles = 0, droop = 0, events = 0, overlaps = 0, blanks = 0, fills = 0, aborts = 0, fast_fills = 0;
    uint64_t phm_adds = 0, phm_sheds = 0, phm_fast = 0, phm_checked = 0;
    // turns whose decision a commit cancelled, where the sampled limits and
    // thresholds with the decision cycle's EN called for an add or a shed
    uint64_t phm_cancelled = 0;
    uint64_t blank_checks = 0;  // phase cycles checked for no rise and no drive while blanked
    uint64_t loads = 0;         // load estimates compared
};

class TransientBoard : public TransientSink {
public:
    TransientBoard(Harness& harness, CurrentBoard& current);
    ~TransientBoard() override;
    void reset();
    void finish();

    // taps of the latest edge; the last phase call of an edge ends it
    TransientRailLevels rail[kRails];
    TransientPhaseLevels phase[kPhases];
    void on_transient_rail(int rail, const TransientRailLevels& l) override;
    void on_transient_phase(int phase, const TransientPhaseLevels& l) override;

    void efe(const EfeRecord& r);
    // a compensator record reaches lvr_ff: its run bit and commit flag
    void comp_record(int rail, uint64_t cycle, bool run, bool commit);
    void end_of_cycle(uint64_t cycle);

    // committed registers of the rail transient block (from the register model)
    std::function<uint32_t(int rail, uint32_t offset)> reg;
    // a global register's value
    std::function<uint32_t(uint32_t addr)> reg_global;
    // the scoreboard's compensator and command filter take each handback
    std::function<void(int rail, uint32_t fill_u)> on_fill;

    // model values for the scoreboard
    bool hold(int r) const { return expect_[r].hold; }
    // events seen on the rail from cycle `from` to `to`: bit 0 overlap, bit 1 blank
    unsigned events_in(int r, uint64_t from, uint64_t to) const;
    // largest isn_cap that held the phase's overlap pulses from cycle `from` to `to`
    uint32_t cap_max(int p, uint64_t from, uint64_t to) const;
    uint32_t cap_min(int p, uint64_t from, uint64_t to) const;
    int64_t droop(int r, uint64_t cycle) const;

    std::vector<std::string> errors;
    uint64_t mismatches = 0;
    TransientCounts counts;

private:
    struct Expect {
        int state = 0;
        bool hold = false, fast_add = false, event = false, fill = false;
        uint32_t fill_u = 0;  // held between handbacks
    };
    static constexpr size_t kFillDepth = 7;
    // fill after a fast add outside an event: phm_fast in cycle F gives the
    // pulse in F + 7 with the command of cycle F
    struct FastFill {
        bool pending = false;
        uint64_t due = 0;
        uint32_t command = 0;
    };
    std::vector<FastFill> fast_fill_;
    struct LlSetting {
        uint64_t from = 0;
        bool run = false;
        uint32_t r = 0, filt = 4;
    };
    enum Kind { K_NLT, K_FILL_U, K_DROOP, K_PHM_FAST, K_PHM_COUNT, K_PULSE, K_LOAD, K_COUNT };
    void fail(uint64_t cycle, Kind kind, const std::string& what);
    std::vector<uint64_t> kind_count_;
    lvr::NltConfig nlt_config(int r) const;
    lvr::PhmAutoConfig phm_config(int r) const;
    uint32_t ll_r(int r) const;
    uint32_t ll_filt(int r) const;
    void check_nlt(uint64_t cycle, int r);
    void step_nlt(uint64_t cycle, int r);
    void check_droop(uint64_t cycle, int r);
    void step_load_line(uint64_t cycle, int r);
    void check_blank_pins(uint64_t cycle);
    void step_phm(uint64_t cycle, int r);

    Harness& h_;
    CurrentBoard& current_;
    std::vector<lvr::NltModel> nlt_;
    // The unit with a load estimate detects on the output's own slope; an
    // older lvr_top without nlt_load_est runs the quiet-count rules above
    std::vector<lvr::NltSlopeModel> slope_;
    std::vector<bool> own_slope_;
    struct LoadDue {
        uint64_t due;
        int64_t value;
    };
    std::vector<std::deque<LoadDue>> load_due_;
    std::vector<std::deque<uint32_t>> dac_history_;  // ref_dac of the last cycles, newest last
    std::vector<bool> load_pending_;
    void check_load(uint64_t cycle, int r);
    std::vector<Expect> expect_;
    std::vector<lvr::LoadLineModel> ll_;
    std::vector<std::deque<std::pair<uint64_t, int64_t>>> droop_due_;  // (from cycle, value)
    std::vector<int64_t> droop_now_;
    std::vector<LlSetting> ll_now_;
    std::vector<std::deque<LlSetting>> ll_changes_;
    std::vector<bool> valid_before_;
    std::deque<EfeRecord> efe_;
    std::vector<lvr::NltConfig> cfg_;  // committed fields in use this cycle
    std::vector<std::deque<uint32_t>> fill_pipe_;  // handback command per cycle, newest last
    uint64_t first_cycle_ = 0;
    bool started_ = false;
    // automatic phase count
    struct PhmTurn {
        uint64_t due = 0;
        lvr::PhmTurn sampled;
    };
    struct PhmRail {
        int64_t f = 0;  // 15 fraction bits
        bool valid_before = false;
        std::deque<PhmTurn> turns;
        uint64_t last_change = 0;
        bool changed = false;
        uint64_t dwell_until = 0;
        bool expect_fast = false;
        int expect_shed = -1;      // phase the last cycle's shed picked
        uint32_t expect_count = 0;
        uint32_t wanted = 0;       // phases the model holds wanted
        uint32_t picked = 0;       // added phases that have not joined yet
        uint32_t active_before = 0;
        uint32_t shed_before = 0;  // shed picked in the cycle before
    };
    std::vector<PhmRail> phm_rail_;
    std::vector<lvr::PhmAutoConfig> phm_cfg_;
    // seen levels by cycle, newest last
    std::vector<std::deque<std::pair<uint64_t, unsigned>>> event_history_;  // (from, bits)
    std::vector<std::deque<std::pair<uint64_t, uint32_t>>> cap_history_;
    std::vector<unsigned> blank_before_, hold_before_;
    std::vector<bool> level_now_, level_before_;
};
