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
         clamp_lo = false, overrun = false, dsat = false;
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
