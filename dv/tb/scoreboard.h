// Per-sample and per-pulse comparison of the monitored streams with the
// reference model
#pragma once
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "lvr_model.h"
#include "monitor.h"

struct ScoreCounts {
    uint64_t efe = 0, comp = 0, ff = 0, pulses = 0, apb = 0, dac = 0;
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

    // end of test: every expected record must have been seen
    void finish();

    ScoreCounts counts;
    std::vector<std::string> errors;
    bool check_dac = true;
    bool check_pulses = true;
    lvr::RegModel regs;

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
    };
    struct ExpectedFf {
        uint64_t due;
        int rail;
        std::vector<uint32_t> ton;
        bool commit, swap, run;
    };
    struct PhaseTrack {
        uint32_t acc = 0;
        bool latched = false;
        uint32_t ton_now = 0, ton_before = 0;
        uint32_t scale = 16;
        bool ramping = false;
        uint32_t length = 0;
        uint64_t start = 0;
        uint64_t prev_start = 0;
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
    std::deque<ExpectedEfe> efe_due_;
    std::deque<ExpectedComp> comp_due_;
    std::deque<ExpectedFf> ff_due_;
    std::vector<RailLevels> rail_prev_;
    std::vector<uint32_t> dac_model_, dac_model_before_;
    std::vector<uint64_t> dac_model_changed_;
    std::vector<PhaseTrack> phase_;
    std::vector<uint32_t> latest_ton_;
    std::vector<uint32_t> min_on_, dmax_;
};
