#include "converters.h"

#include <algorithm>
#include <cmath>
#include <iterator>

void ErrorAdc::configure(int num_rails, uint32_t seed) {
    rails.assign(num_rails, ErrorAdcRail());
    for (int r = 0; r < num_rails; ++r) rails[r].arrival = (5 + 8 * r) % kFrame;
    rng_.seed(seed);
    reset();
}

void ErrorAdc::reset() {
    queue_.clear();
    pending_bad = 0;
    delivered = 0;
}

int ErrorAdc::convert(double reference, double output, int offset) {
    double codes = std::floor((reference - output) / kLsb + 0.5);
    long code = static_cast<long>(codes) + offset;
    return static_cast<int>(std::clamp(code, -256L, 255L));
}

PortSample ErrorAdc::tick(uint64_t cycle, const std::vector<double>& output,
                          const std::vector<uint32_t>& dac) {
    // conversions that start now
    for (size_t r = 0; r < rails.size(); ++r) {
        ErrorAdcRail& cfg = rails[r];
        int start_slot = ((cfg.arrival - cfg.latency) % kFrame + kFrame) % kFrame;
        if (static_cast<int>(cycle % kFrame) != start_slot || cfg.stall) continue;
        double ref = dac[r] * kDacLsb;
        double v = output[r];
        if (cfg.noise > 0.0) v += std::normal_distribution<double>(0.0, cfg.noise * kLsb)(rng_);
        int offset = cfg.offset;
        if (cfg.glitch_samples > 0) {
            --cfg.glitch_samples;
            offset += cfg.glitch_codes;
        }
        queue_.push_back({cycle + static_cast<uint64_t>(cfg.latency), static_cast<int>(r),
                          convert(ref, v, offset)});
    }

    PortSample out;
    for (auto it = queue_.begin(); it != queue_.end(); ++it) {
        if (it->due == cycle) {
            out.valid = true;
            out.data = static_cast<uint32_t>(it->code) & 0x1FF;
            out.chan = static_cast<uint32_t>(it->rail);
            queue_.erase(it);
            ++delivered;
            return out;
        }
    }
    if (pending_bad > 0) {
        --pending_bad;
        out.valid = true;
        out.data = 0;
        out.chan = static_cast<uint32_t>(bad_chan);
    }
    return out;
}

uint32_t CurrentAdc::convert(double current) {
    double code = std::floor(current / kLsb + 0.5) + kZero;
    return static_cast<uint32_t>(std::clamp(code, 0.0, 1023.0));
}

uint32_t CurrentAdc::convert(int phase, double current) const {
    double g = phase < static_cast<int>(gain.size()) ? gain[phase] : 1.0;
    int o = phase < static_cast<int>(offset.size()) ? offset[phase] : 0;
    double code = std::floor(g * current / kLsb + 0.5) + kZero + o;
    return static_cast<uint32_t>(std::clamp(code, 0.0, 1023.0));
}

void CurrentAdc::enqueue(const CurrentSample& s) {
    // kept in order of delivery; equal cycles keep their arrival order
    auto it = queue_.end();
    while (it != queue_.begin() && std::prev(it)->cycle > s.cycle) --it;
    queue_.insert(it, s);
}

void CurrentAdc::strobe(uint64_t cycle, int phase, double current) {
    CurrentSample s;
    s.cycle = cycle + static_cast<uint64_t>(latency);
    s.strobe_cycle = cycle;
    s.phase = phase;
    s.code = convert(phase, current);
    s.amps = current;
    if (phase < static_cast<int>(drop_.size()) && drop_[phase]) {
        drop_[phase] = false;
        return;
    }
    enqueue(s);
    if (phase < static_cast<int>(repeat_.size()) && repeat_[phase] >= 0) {
        s.cycle += static_cast<uint64_t>(repeat_[phase]);
        s.injected = true;
        enqueue(s);
        repeat_[phase] = -1;
    }
}

bool CurrentAdc::retime(int phase, uint64_t cycle, int code) {
    for (auto it = queue_.begin(); it != queue_.end(); ++it) {
        if (it->phase != phase || it->injected) continue;
        CurrentSample s = *it;
        queue_.erase(it);
        s.cycle = cycle;
        if (code >= 0) s.code = static_cast<uint32_t>(code) & 0x3FF;
        // ahead of samples due in the same cycle, so it is delivered exactly then
        auto at = queue_.begin();
        while (at != queue_.end() && at->cycle < cycle) ++at;
        queue_.insert(at, s);
        return true;
    }
    return false;
}

void CurrentAdc::inject(uint64_t cycle, int phase, uint32_t code) {
    CurrentSample s;
    s.cycle = cycle;
    s.strobe_cycle = cycle;
    s.phase = phase;
    s.code = code & 0x3FF;
    s.injected = true;
    enqueue(s);
}

PortSample CurrentAdc::tick(uint64_t cycle) {
    PortSample out;
    have_last = false;
    // one sample per cycle; strobes that meet queue up
    if (!queue_.empty() && queue_.front().cycle <= cycle) {
        last = queue_.front();
        last.cycle = cycle;
        have_last = true;
        out.valid = true;
        out.data = last.code;
        out.chan = static_cast<uint32_t>(last.phase);
        queue_.pop_front();
        ++delivered;
        return out;
    }
    if (pending_bad > 0) {
        --pending_bad;
        out.valid = true;
        out.data = kZero;
        out.chan = static_cast<uint32_t>(bad_chan);
    }
    return out;
}

uint32_t VinAdc::convert(double vin) {
    double code = std::floor(vin / kLsb + 0.5);
    return static_cast<uint32_t>(std::clamp(code, 0.0, 4095.0));
}

PortSample VinAdc::tick(uint64_t cycle, double vin) {
    PortSample out;
    int slot = static_cast<int>(cycle % static_cast<uint64_t>(interval));
    for (int r = 0; r < num_rails_; ++r) {
        if (!stall && slot == 3 + 8 * r) {
            out.valid = true;
            out.data = convert(vin);
            out.chan = static_cast<uint32_t>(r);
            last_code[r] = out.data;
            return out;
        }
    }
    if (pending_bad > 0 && slot == interval - 1) {
        --pending_bad;
        out.valid = true;
        out.data = convert(vin);
        out.chan = static_cast<uint32_t>(bad_chan);
    }
    return out;
}

uint32_t TempAdc::convert(double c) {
    double code = std::floor((c + 64.0) * 4.0 + 0.5);
    return static_cast<uint32_t>(std::clamp(code, 0.0, 1023.0));
}

PortSample TempAdc::tick(uint64_t cycle) {
    PortSample out;
    if (stall || cycle % static_cast<uint64_t>(interval) != 1) return out;
    uint64_t slot = cycle / static_cast<uint64_t>(interval);
    size_t n = celsius.size();
    if (pending_bad > 0 && slot % (n + 1) == n) {
        --pending_bad;
        out.valid = true;
        out.data = convert(25.0);
        out.chan = static_cast<uint32_t>(bad_chan);
        return out;
    }
    size_t phase = slot % (n + 1);
    if (phase >= n) return out;
    if (phase < missing.size() && missing[phase]) return out;
    out.valid = true;
    out.data = convert(celsius[phase]);
    if (phase < forced_code.size() && forced_code[phase] >= 0)
        out.data = static_cast<uint32_t>(forced_code[phase]) & 0x3FF;
    out.chan = static_cast<uint32_t>(phase);
    return out;
}
