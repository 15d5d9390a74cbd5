// Per-pulse prediction of lvr_pwm from its rail counters, offsets and requests
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "monitor.h"

class CurrentBoard;

class PulseBoard {
public:
    PulseBoard(Harness& harness, CurrentBoard& current);
    void reset();

    // an on-time record and, if flagged, the committed values it takes
    struct Record {
        uint64_t cycle;
        int rail;
        uint32_t ton;
        bool run, commit;
        uint32_t period, min_on, min_off, dmax;
    };
    void record(const Record& r);
    // every level of cycle n is known: rails, phases, current and transient taps
    void step(uint64_t n, const std::vector<RailLevels>& rails);
    // pwm_level of a phase in the cycle whose levels are being reported
    void note_level(int p, bool level);

    struct Counts {
        uint64_t starts = 0, requests = 0, exact = 0, capped = 0, overlap = 0, handback_cuts = 0;
    } counts;
    std::vector<std::string> errors;
    uint64_t mismatches = 0;
    // every exactly predicted pulse: rail, applied on-time and latched request, 1/512 cycle
    std::function<void(int, uint32_t, uint32_t)> on_exact;
    // pulses of a period that met an overlap or a blank are left to the bound check
    std::vector<uint64_t> skipped_events;

private:
    struct Rail {
        uint32_t count = 0;
        bool count_valid = false;
        uint32_t use = 400, next = 400, taken = 400;
        uint32_t gen_use = 0, gen_next = 0, gen_taken = 0, gen_latest = 0;
        uint32_t min_on = 128, min_off = 128, dmax = 922;
        bool run_bit = false;
        std::vector<std::pair<uint32_t, uint32_t>> latest;  // generation, newest command
        bool period_reported = false;
        // handback commands: the first run record in F + 4 or later after an nlt_fill in F
        bool fill_waiting = false;
        uint64_t fill_cycle = 0;
        std::deque<std::pair<uint64_t, uint32_t>> handbacks;  // (arrival cycle, on-time)
    };
    struct Start {
        uint64_t cycle;
        uint32_t length;
        bool request;
        uint32_t planned;  // 0: no pulse
        uint32_t min_on;
        uint32_t command;  // ton + trim after the ramp scale, 1/512 cycle
        bool disturbed;    // overlap or blank of the rail near the period
        uint32_t duty;     // D of the period, guard units
    };
    // a pulse that fell: its rise, fall edge, on-time and whether it rose as an overlap pulse
    struct Done {
        uint64_t rise, fall;
        uint32_t on;
        bool overlap;
    };
    struct Phase {
        uint32_t cur = 0, next = 0;
        uint32_t settle = 0;
        uint32_t acc = 0;
        std::deque<Start> starts;
        std::vector<uint8_t> stop;  // ring of "may not switch or oc cut" per cycle
        std::vector<uint8_t> level;  // ring of pwm_level per cycle
        std::vector<uint32_t> cap;   // ring of isn_cap per cycle
        std::deque<Done> done;
        bool level_now = false;
    };
    static constexpr uint64_t kRing = 4096;

    void fail(uint64_t cycle, const std::string& what);
    uint32_t command(const Rail& r) const;
    void check_pulse(uint64_t n, int p, uint32_t ton);
    bool overlap_pulse(uint64_t n, int p, const Start& s, uint64_t rise, uint32_t& on, std::string& why);

    Harness& h_;
    CurrentBoard& current_;
    std::vector<Rail> rail_;
    std::vector<std::vector<uint8_t>> overlap_;  // ring of nlt_overlap per rail
    std::vector<Phase> phase_;
    std::deque<Record> pending_;
};
