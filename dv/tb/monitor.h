// Internal streams seen through the bound monitor
#pragma once
#include <cstdint>
#include <vector>

struct RailLevels {
    int seq_state = 0;
    uint32_t dac = 0;
    int ref_state = 0;
    bool prebias = false, de = false, down = false, ss_done = false, stop_done = false,
         abs_check = false, de_en = false;
    bool boundary = false, swap_ready = false, swap_taken = false, clamp_hi = false,
         clamp_lo = false, overrun = false, dsat = false, dcm_light = false, capped = false;
    uint32_t dcm_u = 0;
    bool start = false, run = false, shutdown = false, hold_low = false, period_start = false,
         stale = false, active_bank = false, swap_pending = false, commit_armed = false,
         rail_en = false;
    uint32_t period = 0;
    uint32_t ceiling = 0;
    uint32_t vin = 0;
    bool vin_valid = false;
    uint32_t count = 0;
    uint32_t fault_status = 0;
    uint32_t first_fault = 0;
};

struct PhaseLevels {
    bool active = false, ramping = false, fault = false, de = false, ton_valid = false;
    uint32_t offset = 0;
    uint32_t ramp_scale = 0;
    uint32_t ton = 0;
};

struct EfeRecord {
    uint64_t cycle;
    int rail;
    int32_t err;
    bool sat, outlier;
};

struct CompRecordSeen {
    uint64_t cycle;
    int rail;
    uint32_t u;
    bool commit, swap, run;
};

struct FfRecordSeen {
    uint64_t cycle;
    int rail;
    uint32_t ton;
    bool commit, swap, run;
};

struct CvtLevels {
    bool eadc_ok = false, iadc_ok = false, vadc_ok = false, tadc_ok = false;
    uint32_t drop = 0;
};

class MonitorSink {
public:
    virtual ~MonitorSink() = default;
    virtual void on_cvt(const CvtLevels& c) = 0;
    virtual void on_efe(const EfeRecord& r) = 0;
    virtual void on_comp(const CompRecordSeen& r) = 0;
    virtual void on_ff(const FfRecordSeen& r) = 0;
    virtual void on_rail(int rail, const RailLevels& l) = 0;
    virtual void on_phase(int phase, const PhaseLevels& l) = 0;
};

// The harness points this at itself; the monitor's DPI calls land here.
extern MonitorSink* g_monitor_sink;
extern uint64_t g_monitor_cycle;

// Current path: per-rail and per-phase levels, the isn record stream and
// the converter inputs of lvr_isn
struct CurrentRailLevels {
    int64_t total = 0;
    int64_t est_total = 0;       // isn_est_total
    bool est_present = false;    // lvr_top has the current estimate
    uint32_t count = 0;
    bool total_valid = false, unexp = false, overrun = false, temp_err = false;
    bool respace = false, nlt_hold = false, skipping = false;
    uint32_t vf = 0, retire = 0, tc = 0, tref = 0;   // reg_cfg_isn
    bool bal_en = false;
    uint32_t kp = 0, ki = 0, bal_limit = 0;          // reg_cfg_bal
    uint32_t oc_lim = 0, oc_cnt = 0, toc_lim = 0;     // reg_cfg_prot
};

struct CurrentPhaseLevels {
    bool istrobe = false, strobe_de = false, oc_cut = false, skip = false;
    uint32_t strobe_ton = 0;
    int64_t phase_i = 0;
    int64_t est = 0;   // isn_est, current LSB
    uint32_t cap = 0;  // isn_cap, guard units
    int64_t trim = 0;
    uint32_t cal_offset = 0, cal_gain = 0;
    uint32_t ind = 0;
};

struct IsnRecordSeen {
    uint64_t cycle;
    int rail, phase;
    bool retire;
    int64_t mid, avg;
    uint32_t ton, duty;
    bool de;
};

struct CurrentInputs {
    bool iadc_ok = false;
    uint32_t iadc_data = 0, iadc_chan = 0;
    bool tadc_ok = false;
    uint32_t tadc_data = 0, tadc_chan = 0;
    uint32_t phase_map = 0;
};

// The current-path monitor calls come after the rail and phase levels of
// the same edge; on_current_cycle is the last call of each edge.
class CurrentSink {
public:
    virtual ~CurrentSink() = default;
    virtual void on_current_rail(int rail, const CurrentRailLevels& l) = 0;
    virtual void on_current_phase(int phase, const CurrentPhaseLevels& l) = 0;
    virtual void on_isn(const IsnRecordSeen& r) = 0;
    virtual void on_current_cycle(uint64_t cycle, const CurrentInputs& in) = 0;
};

extern CurrentSink* g_current_sink;

// A test's own tap of the current path. It puts itself in front of the sink
// installed when it is made, passes every call on before its own work and
// puts the chain back when it goes.
class CurrentTap : public CurrentSink {
public:
    CurrentTap() : next_(g_current_sink) { g_current_sink = this; }
    ~CurrentTap() override { g_current_sink = next_; }
    CurrentTap(const CurrentTap&) = delete;
    CurrentTap& operator=(const CurrentTap&) = delete;

    void on_current_rail(int rail, const CurrentRailLevels& l) override {
        if (next_) next_->on_current_rail(rail, l);
    }
    void on_current_phase(int phase, const CurrentPhaseLevels& l) override {
        if (next_) next_->on_current_phase(phase, l);
    }
    void on_isn(const IsnRecordSeen& r) override {
        if (next_) next_->on_isn(r);
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        if (next_) next_->on_current_cycle(cycle, in);
    }

private:
    CurrentSink* next_;
};

// Transient response, phase tracking and load line: per-rail and per-phase
// levels, called after the current path of the same edge
struct TransientRailLevels {
    bool overlap = false, blank = false, hold = false, fast_add = false, event = false,
         fill = false, ref_slew = false, phm_fast = false;
    uint32_t fill_u = 0;
    int64_t droop = 0;   // ff_droop, 1/16 DAC LSB, signed
    bool load_valid = false, load_present = false;
    int64_t load_est = 0;   // nlt_load_est, current LSB
};

struct TransientPhaseLevels {
    bool track = false;
};

class TransientSink {
public:
    virtual ~TransientSink() = default;
    virtual void on_transient_rail(int rail, const TransientRailLevels& l) = 0;
    virtual void on_transient_phase(int phase, const TransientPhaseLevels& l) = 0;
};

extern TransientSink* g_transient_sink;
