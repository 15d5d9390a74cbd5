// Closed-loop testbench: DUT, plant, converters, delay line and pin checks
#pragma once
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "converters.h"
#include "monitor.h"
#include "plant.h"

class Vtop;
class VerilatedContext;
class Scoreboard;

#ifndef LVR_NUM_RAILS
#define LVR_NUM_RAILS 1
#endif
#ifndef LVR_NUM_PHASES
#define LVR_NUM_PHASES 6
#endif

constexpr int kRails = LVR_NUM_RAILS;
constexpr int kPhases = LVR_NUM_PHASES;
constexpr int64_t kCycleFs = 2500000;  // 2.5 ns
constexpr int64_t kFineFs = 78125;     // 78.125 ps
constexpr double kFsToS = 1e-15;

struct WatchdogExpired : std::runtime_error {
    using std::runtime_error::runtime_error;
};

struct ApbResult {
    uint32_t rdata = 0;
    bool slverr = false;
    bool ok = false;  // completed before the watchdog
};

struct Pulse {
    int64_t rise_fs;
    int64_t fall_fs;
};

// Limits the pin checker applies; tests keep them equal to what they commit
struct GuardLimits {
    uint32_t min_on = 128;
    uint32_t min_off = 128;
    uint32_t max_duty = 922;
};

// Keeps the transient levels of the latest edge and passes every call on to
// the sink that was installed before it
class TransientTap : public TransientSink {
public:
    TransientRailLevels rail[LVR_NUM_RAILS];
    TransientPhaseLevels phase[LVR_NUM_PHASES];
    bool seen = false;
    std::FILE* const* trace = nullptr;   // the harness's record trace
    void install();
    ~TransientTap() override;
    void on_transient_rail(int r, const TransientRailLevels& l) override;
    void on_transient_phase(int p, const TransientPhaseLevels& l) override;

private:
    TransientSink* next_ = nullptr;
    bool installed_ = false;
};

class Harness : public MonitorSink {
public:
    explicit Harness(uint32_t seed);
    ~Harness() override;

    // clocking
    uint64_t cycle = 0;
    uint64_t watchdog = 0;  // absolute cycle limit of the running test
    void step();
    void run(uint64_t cycles);
    template <typename F> bool run_until(F done, uint64_t limit) {
        for (uint64_t k = 0; k < limit; ++k) {
            if (done()) return true;
            step();
        }
        return done();
    }
    void hold_reset(int cycles);      // rst_n low for `cycles`, then released
    void assert_reset_now();          // rst_n low from this cycle on
    void release_reset_now();
    bool in_reset() const { return !rst_n_; }

    // APB
    ApbResult apb_write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
    ApbResult apb_read(uint32_t addr);
    void apb_setup(bool write, uint32_t addr, uint32_t data, unsigned strb);
    ApbResult apb_access();
    bool pready_seen() const { return pready_pre_; }

    // models
    Plant plant;
    ErrorAdc eadc;
    CurrentAdc iadc;
    VinAdc vadc;
    TempAdc tadc;
    std::vector<int> phase_rail;
    GuardLimits limits;

    // pins after the latest edge
    uint32_t dac(int rail) const;
    bool pin_drive(int phase) const;
    bool pin_level(int phase) const;
    bool pin_stage_en(int phase) const;
    uint32_t pin_fine(int phase) const;
    bool pin_istrobe(int phase) const;
    bool pin_irq() const;
    bool pin_pready() const;

    // monitor state
    RailLevels rail_now[kRails];
    PhaseLevels phase_now[kPhases];
    CvtLevels cvt_now;
    std::vector<EfeRecord> efe_log;
    std::vector<CompRecordSeen> comp_log;
    std::vector<FfRecordSeen> ff_log;
    std::vector<uint64_t> boundary_log[kRails];
    std::vector<uint64_t> swap_taken_log[kRails];
    std::vector<uint64_t> eadc_sent[kRails];   // cycles of eadc_valid per rail
    std::vector<int> eadc_code_sent[kRails];
    // cycles in which a current sample went out that does not convert the
    // plant's current at its strobe (a sensor error or injection of the test)
    std::deque<uint64_t> false_samples[kPhases];
    bool false_sample_at(int phase, uint64_t from, uint64_t to) const;
    uint64_t monitor_calls = 0;
    void clear_logs();

    // pin-level records and invariant checks
    std::vector<Pulse> pulses[kPhases];
    std::vector<uint64_t> phase_starts[kPhases];
    std::vector<std::string> violations;
    uint64_t rises_blocked = 0;   // rises on a phase that may not start
    // how many edges and duty windows the pin checks judged
    uint64_t rises_checked = 0;
    uint64_t falls_checked = 0;
    uint64_t duty_windows_checked = 0;
    // transient response levels after the latest edge
    TransientTap transient;
    const TransientRailLevels* trans_now = transient.rail;
    // plant output of every rail, one value per cycle while enabled
    bool record_output = false;
    std::vector<float> output_trace[kRails];
    uint64_t pulse_count(int phase) const { return pulses[phase].size(); }
    uint64_t total_pulses() const;
    uint64_t last_rise_cycle(int rail) const;
    void check_duty_windows();
    void clear_pulse_records();
    void violation(const std::string& what);

    Scoreboard* scoreboard = nullptr;
    std::FILE* trace = nullptr;  // optional record trace
    std::string coverage_file;   // written at the end of the test when set

    // MonitorSink
    void on_cvt(const CvtLevels& c) override;
    void on_efe(const EfeRecord& r) override;
    void on_comp(const CompRecordSeen& r) override;
    void on_ff(const FfRecordSeen& r) override;
    void on_rail(int rail, const RailLevels& l) override;
    void on_phase(int phase, const PhaseLevels& l) override;

    Vtop* top() { return top_.get(); }

private:
    void drive_inputs();
    void sample_pre_edge();
    void after_edge();
    bool phase_blocked(int phase) const;

    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vtop> top_;
    bool rst_n_ = false;
    std::vector<PlantEvent> events_;

    // APB pins this cycle
    bool psel_ = false, penable_ = false, pwrite_ = false;
    uint32_t paddr_ = 0, pwdata_ = 0;
    unsigned pstrb_ = 0;
    bool pready_pre_ = false, pslverr_pre_ = false;
    uint32_t prdata_pre_ = 0;

    // delay line state per phase
    bool level_[kPhases] = {};
    bool drive_[kPhases] = {};
    bool enable_[kPhases] = {};
    uint32_t fine_prev_[kPhases] = {};
    bool high_[kPhases] = {};
    int64_t rise_fs_[kPhases] = {};
    int64_t last_fall_fs_[kPhases] = {};
    bool have_fall_[kPhases] = {};
    uint64_t rise_cycle_[kPhases] = {};
    // phase may-not-start history, one bit per cycle
    uint32_t blocked_hist_[kPhases] = {};
    uint64_t rail_counter_[kRails] = {};
    bool counter_valid_[kRails] = {};
    uint64_t last_rise_[kRails] = {};
};
