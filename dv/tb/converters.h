// Converter models: error ADC with its reference DAC, current, Vin and
// temperature ADCs
#pragma once
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

struct PortSample {
    bool valid = false;
    uint32_t data = 0;
    uint32_t chan = 0;
};

struct ErrorAdcRail {
    int arrival = 0;       // cycle within the 16-cycle frame
    int latency = 8;       // conversion start to delivery, cycles
    int offset = 0;        // codes added to every conversion
    double noise = 0.0;    // rms, codes
    bool stall = false;
    int glitch_samples = 0;  // conversions still to be moved by glitch_codes
    int glitch_codes = 0;
};

class ErrorAdc {
public:
    static constexpr double kLsb = 0.5e-3;
    static constexpr double kDacLsb = 0.25e-3;
    static constexpr int kFrame = 16;
    std::vector<ErrorAdcRail> rails;
    int pending_bad = 0;     // out-of-range channel samples to inject
    int bad_chan = 3;
    uint64_t delivered = 0;

    void configure(int num_rails, uint32_t seed);
    void reset();
    // Starts conversions and returns what the port carries in `cycle`
    PortSample tick(uint64_t cycle, const std::vector<double>& output,
                    const std::vector<uint32_t>& dac);
    static int convert(double reference, double output, int offset);
    // one extra sample on the port in `cycle`
    void force(uint64_t cycle, int rail, int code) { queue_.push_front({cycle, rail, code}); }

private:
    struct Pending {
        uint64_t due;
        int rail;
        int code;
    };
    std::deque<Pending> queue_;
    std::mt19937 rng_;
};

// One current sample on the port, with what the converter saw
struct CurrentSample {
    uint64_t cycle = 0;         // cycle on the port
    uint64_t strobe_cycle = 0;  // cycle of the istrobe it converts
    int phase = 0;
    uint32_t code = 0;
    double amps = 0.0;          // inductor current at the strobe
    bool injected = false;      // not caused by a strobe
};

class CurrentAdc {
public:
    static constexpr double kLsb = 62.5e-3;
    static constexpr int kZero = 64;
    int latency = 4;
    int pending_bad = 0;
    int bad_chan = 31;
    uint64_t delivered = 0;
    // per-phase sensor error: code = zero + offset + gain * I / LSB
    std::vector<double> gain;
    std::vector<int> offset;
    void set_error(int phase, int codes, double scale = 1.0) {
        if (offset.size() <= static_cast<size_t>(phase)) offset.resize(phase + 1, 0);
        if (gain.size() <= static_cast<size_t>(phase)) gain.resize(phase + 1, 1.0);
        offset[phase] = codes;
        gain[phase] = scale;
    }
    void configure(int num_phases) {
        gain.assign(num_phases, 1.0);
        offset.assign(num_phases, 0);
        repeat_.assign(num_phases, -1);
    }
    void reset() { queue_.clear(); }
    void strobe(uint64_t cycle, int phase, double current);
    PortSample tick(uint64_t cycle);
    uint32_t convert(int phase, double current) const;
    static uint32_t convert(double current);
    // error cases: a sample with no strobe behind it, and a second copy of
    // a phase's next sample `gap` cycles after the first
    void inject(uint64_t cycle, int phase, uint32_t code);
    void repeat_next(int phase, int gap) {
        if (repeat_.size() <= static_cast<size_t>(phase)) repeat_.resize(phase + 1, -1);
        repeat_[phase] = gap;
    }
    // the next strobe of the phase gets no sample
    void drop_next(int phase) {
        if (drop_.size() <= static_cast<size_t>(phase)) drop_.resize(phase + 1, false);
        drop_[phase] = true;
    }
    // moves a queued sample of the phase to a later cycle, with a new code if
    // code is not negative; false when none is queued
    bool retime(int phase, uint64_t cycle, int code = -1);
    // the sample on the port in the latest tick, if any
    bool have_last = false;
    CurrentSample last;

private:
    void enqueue(const CurrentSample& s);
    std::deque<CurrentSample> queue_;
    std::vector<int> repeat_;
    std::vector<bool> drop_;
};

class VinAdc {
public:
    static constexpr double kLsb = 5e-3;
    int interval = 32;
    int pending_bad = 0;
    int bad_chan = 3;
    bool stall = false;
    std::vector<uint32_t> last_code;
    void configure(int num_rails) { num_rails_ = num_rails; last_code.assign(num_rails, 0); }
    PortSample tick(uint64_t cycle, double vin);
    static uint32_t convert(double vin);

private:
    int num_rails_ = 1;
};

class TempAdc {
public:
    int interval = 4;
    int pending_bad = 0;
    int bad_chan = 31;
    bool stall = false;
    std::vector<double> celsius;
    // per-phase error cases: no samples at all, or a fixed raw code
    std::vector<bool> missing;
    std::vector<int> forced_code;
    void configure(int num_phases) {
        celsius.assign(num_phases, 50.0);
        missing.assign(num_phases, false);
        forced_code.assign(num_phases, -1);
    }
    PortSample tick(uint64_t cycle);
    static uint32_t convert(double celsius);
};
