#include "scoreboard_pwm.h"

#include <algorithm>

#include "scoreboard_current.h"

namespace {
constexpr uint32_t kSettleCycles = 6;
constexpr uint32_t kShortPeriod = 5;
constexpr uint32_t kTonMax = (1u << 20) - 1;
constexpr int kRequestLatency = 5;  // request at the guard from cycle M + 5
constexpr int kPinLatency = 6;      // earliest rise at edge M + 6
}  // namespace

PulseBoard::PulseBoard(Harness& harness, CurrentBoard& current) : h_(harness), current_(current) {
    reset();
}

void PulseBoard::reset() {
    rail_.assign(kRails, Rail());
    phase_.assign(kPhases, Phase());
    for (auto& p : phase_) {
        p.stop.assign(kRing, 0);
        p.level.assign(kRing, 0);
        p.cap.assign(kRing, 0xFFFFu);
    }
    pending_.clear();
    skipped_events.assign(kRails, 0);
    overlap_.assign(kRails, std::vector<uint8_t>(kRing, 0));
}

void PulseBoard::fail(uint64_t cycle, const std::string& what) {
    if (errors.size() < 20) errors.push_back("cycle " + std::to_string(cycle) + ": " + what);
    else errors.back() = "more pulse mismatches";
    ++mismatches;
}

void PulseBoard::record(const Record& r) { pending_.push_back(r); }

void PulseBoard::note_level(int p, bool level) { phase_[p].level_now = level; }

uint32_t PulseBoard::command(const Rail& r) const {
    for (const auto& g : r.latest)
        if (g.first == r.gen_use) return g.second;
    return 0;
}

void PulseBoard::step(uint64_t n, const std::vector<RailLevels>& rails) {
    // records of cycle n - 1 and earlier
    while (!pending_.empty() && pending_.front().cycle < n) {
        const Record& rec = pending_.front();
        Rail& r = rail_[rec.rail];
        if (rec.run && r.fill_waiting && rec.cycle >= r.fill_cycle + 4) {
            r.handbacks.push_back({rec.cycle, rec.ton});
            while (r.handbacks.size() > 16) r.handbacks.pop_front();
            r.fill_waiting = false;
        }
        if (rec.commit) {
            if (rec.period != r.taken) ++r.gen_latest;
            r.taken = rec.period;
            r.gen_taken = r.gen_latest;
            r.min_on = rec.min_on;
            r.min_off = rec.min_off;
            r.dmax = rec.dmax;
        }
        r.run_bit = rec.run;
        bool found = false;
        for (auto& g : r.latest)
            if (g.first == r.gen_latest) {
                g.second = rec.ton;
                found = true;
            }
        if (!found) r.latest.push_back({r.gen_latest, rec.ton});
        // the generations of the three periods are all that can be asked for
        while (r.latest.size() > 4) r.latest.erase(r.latest.begin());
        pending_.pop_front();
    }

    // rail counters
    std::vector<bool> wrap(kRails, false);
    std::vector<bool> permit_rail(kRails, false);
    for (int k = 0; k < kRails; ++k) {
        Rail& r = rail_[k];
        const RailLevels& l = rails[k];
        if (l.period_start) {
            r.count = 0;
            r.count_valid = true;
        } else if (r.count_valid) {
            ++r.count;
        }
        if (r.count_valid && l.period != r.use && !r.period_reported) {
            fail(n, "rail " + std::to_string(k) + " period in use " + std::to_string(l.period) + ", model " +
                        std::to_string(r.use));
            r.period_reported = true;
        }
        wrap[k] = r.count_valid && r.count + 1 == r.use;
        const TransientRailLevels& t = h_.transient.rail[k];
        permit_rail[k] = l.run && !l.prebias && !l.shutdown && !l.hold_low && r.run_bit && !l.stale && !t.blank;
        overlap_[k][n % kRing] = t.overlap;
        if (t.fill) {
            r.fill_waiting = true;
            r.fill_cycle = n;
        }
    }

    for (int p = 0; p < kPhases; ++p) {
        Phase& ph = phase_[p];
        const int k = h_.phase_rail[p];
        Rail& r = rail_[k];
        const PhaseLevels& pl = h_.phase_now[p];
        const CurrentPhaseLevels& cl = current_.phase[p];
        const bool kept = pl.active || h_.transient.phase[p].track;
        const bool settled = kept && ph.settle == kSettleCycles;
        const bool permit = permit_rail[k] && pl.active && !pl.fault;
        ph.stop[n % kRing] = !permit || cl.oc_cut;
        ph.level[n % kRing] = ph.level_now;
        // without the estimate in lvr_isn no cap limits a normal pulse
        ph.cap[n % kRing] = current_.estimate_present() ? cl.cap : 0xFFFFu;

        // period start and its request
        if (settled && r.count_valid && r.count == ph.cur) {
            ++counts.starts;
            Start s;
            s.cycle = n;
            s.length = r.use - ph.cur + ph.next;
            s.request = permit && s.length >= kShortPeriod;
            s.planned = 0;
            s.min_on = r.min_on;
            s.command = 0;
            s.duty = uint32_t((uint64_t(r.dmax) * s.length) >> 5);
            if (s.request) {
                ++counts.requests;
                const uint32_t rail_command = command(r);
                int64_t sum = int64_t(rail_command) + cl.trim;
                uint64_t t = sum < 0 ? 0 : uint64_t(sum);
                if (pl.ramping) t = (t * pl.ramp_scale) >> 4;
                t = std::min<uint64_t>(t, kTonMax);
                s.command = uint32_t(t);
                uint32_t x = uint32_t(t & 15) + ph.acc;
                ph.acc = x & 15;
                uint32_t q = uint32_t(t >> 4) + (x >= 16 ? 1 : 0);
                uint32_t duty = uint32_t((uint64_t(r.dmax) * s.length) >> 5);
                // A rail command below the minimum on-time asks for a skip
                // decision, and a granted pulse is exactly MIN_ON whatever the
                // trim; a skipped period has no pulse to compare
                if (rail_command < 16 * r.min_on) q = r.min_on;
                if (q != 0) {
                    uint32_t planned = std::min(std::max(q, r.min_on), duty);
                    if (planned >= r.min_on) s.planned = planned;
                }
            }
            ph.starts.push_back(s);
            while (ph.starts.size() > 8) ph.starts.pop_front();
        }

        if (pl.ton_valid) check_pulse(n, p, pl.ton);

        // offsets and settle count of the next cycle
        const uint32_t use_next = wrap[k] ? r.next : r.use;
        const uint32_t next_next = wrap[k] ? r.taken : r.next;
        if (!settled) {
            ph.cur = std::min(pl.offset, use_next - 1);
            ph.next = std::min(pl.offset, next_next - 1);
        } else if (wrap[k]) {
            ph.cur = ph.next;
            ph.next = std::min(pl.offset, r.taken - 1);
        }
        if (!kept) ph.settle = 0;
        else if (ph.settle < kSettleCycles && !ph.level_now) ++ph.settle;
    }

    // the period queue moves in the wrap
    for (int k = 0; k < kRails; ++k) {
        if (!wrap[k]) continue;
        Rail& r = rail_[k];
        r.use = r.next;
        r.gen_use = r.gen_next;
        r.next = r.taken;
        r.gen_next = r.gen_taken;
    }
}

// pwm_ph_ton in cycle E of a pulse that rose at edge R
void PulseBoard::check_pulse(uint64_t n, int p, uint32_t ton) {
    Phase& ph = phase_[p];
    const int k = h_.phase_rail[p];
    // a test that clears the pin records between the fall and this report
    // leaves nothing to compare
    if (h_.pulses[p].empty()) return;
    const Pulse& pin = h_.pulses[p].back();
    const uint64_t rise = static_cast<uint64_t>(pin.rise_fs / kCycleFs);
    const uint64_t fall = static_cast<uint64_t>(pin.fall_fs / kCycleFs);
    if (fall != n || rise >= n) {
        fail(n, "phase " + std::to_string(p) + " on-time report in a cycle that ends no pulse");
        return;
    }
    // the pin record and the sampled level must agree
    if (rise + kRing > n && (ph.level[(rise - 1) % kRing] || !ph.level[rise % kRing] || !ph.level[(n - 1) % kRing]))
        fail(n, "phase " + std::to_string(p) + " level samples disagree with the pins");

    // the request pending at the rise: the latest period start M with M + 5 <= R - 1
    const Start* s = nullptr;
    for (const Start& c : ph.starts)
        if (c.cycle + kRequestLatency <= rise - 1) s = &c;
    if (!s) return;  // the first pulses after reset or a reset of the board
    const uint64_t end = s->cycle + kPinLatency + s->length;
    // The guard of the current estimate predicts overlap pulses too; the
    // older guard's overlap periods are left to the bound check
    if (current_.estimate_present()) {
        uint32_t on = 0;
        std::string why;
        if (overlap_pulse(n, p, *s, rise, on, why)) {
            const uint32_t expect = std::min<uint32_t>(16 * on, kTonMax);
            ++counts.exact;
            ++counts.overlap;
            ph.done.push_back({rise, n, ton >> 4, true});
            while (ph.done.size() > 16) ph.done.pop_front();
            if (ton != expect)
                fail(n, "phase " + std::to_string(p) + " overlap on-time " + std::to_string(ton >> 4) +
                            " guard units, model " + std::to_string(on) + " (rise " + std::to_string(rise) + ", " +
                            why + ")");
            return;
        }
    } else {
        for (uint64_t c = s->cycle + kRequestLatency; c <= n; ++c)
            if (overlap_[k][c % kRing]) {
                ++skipped_events[k];
                return;
            }
    }
    if (!s->request || s->planned == 0 || rise >= end) {
        fail(n, "phase " + std::to_string(p) + " pulse rising at edge " + std::to_string(rise) +
                    " in the period started in cycle " + std::to_string(s->cycle) + ", which has no pulse");
        return;
    }
    // the cap of the decision cycle R - 1 is isn_cap of cycle R - 2
    const uint32_t cap = rise >= 2 && rise + kRing > n + 2 ? ph.cap[(rise - 2) % kRing] : 0xFFFFu;
    uint32_t on = std::min<uint64_t>(std::min(s->planned, cap), 32 * (end - rise));
    if (cap < s->planned) ++counts.capped;
    // the first cycle of the pulse without permission or with an overcurrent cut
    for (uint64_t c = rise; c < rise + on / 32; ++c) {
        if (!ph.stop[c % kRing]) continue;
        on = std::min<uint32_t>(on, std::max<uint32_t>(s->min_on, 32 * uint32_t(c + 2 - rise)));
        break;
    }
    const uint32_t expect = std::min<uint32_t>(16 * on, kTonMax);
    ++counts.exact;
    ph.done.push_back({rise, n, ton >> 4, false});
    while (ph.done.size() > 16) ph.done.pop_front();
    if (on_exact) on_exact(k, ton, s->command);
    if (ton != expect)
        fail(n, "phase " + std::to_string(p) + " on-time " + std::to_string(ton >> 4) + " guard units, model " +
                    std::to_string(on) + " (period start " + std::to_string(s->cycle) + " length " +
                    std::to_string(s->length) + " planned " + std::to_string(s->planned) + " rise " +
                    std::to_string(rise) + ")");
}

// A pulse that rose while its rail was in overlap, as the guard period's
// first overlap pulse: w = min(B, C), held to the period's end, cut by a
// loss of permission or an overcurrent cut, and ended at the handback
// command's on-time when that arrives in flight after the overlap
bool PulseBoard::overlap_pulse(uint64_t n, int p, const Start& s, uint64_t rise, uint32_t& on, std::string& why) {
    Phase& ph = phase_[p];
    const int k = h_.phase_rail[p];
    const uint64_t decide = rise - 1;
    if (!overlap_[k][decide % kRing]) return false;
    const uint64_t open = s.cycle + kRequestLatency;
    uint32_t used = 0;
    for (const Done& d : ph.done) {
        if (d.overlap && d.rise >= open + 1) return false;  // the period's overlap pulse has risen
        if (d.fall > s.cycle + kPinLatency && d.fall <= decide) used += d.on;
    }
    const uint32_t left = s.duty > used ? s.duty - used : 0;
    const uint32_t cap = rise >= 2 ? ph.cap[(rise - 2) % kRing] : 0;
    const uint64_t end = s.cycle + kPinLatency + s.length;
    on = static_cast<uint32_t>(std::min<uint64_t>(std::min(left, cap), 32 * (end - rise)));
    why = "B " + std::to_string(left) + " C " + std::to_string(cap) + " to the period end " +
          std::to_string(32 * (end - rise));

    // permission or an overcurrent cut
    for (uint64_t c = rise; c < rise + on / 32; ++c) {
        if (!ph.stop[c % kRing]) continue;
        on = std::min<uint32_t>(on, std::max<uint32_t>(s.min_on, 32 * uint32_t(c + 2 - rise)));
        why += ", cut in cycle " + std::to_string(c);
        break;
    }
    // the handback command arriving in flight, with the overlap over in the
    // cycle after its arrival
    for (const auto& hb : rail_[k].handbacks) {
        const uint64_t after = hb.first + 1;
        if (after < rise || after >= n || overlap_[k][after % kRing]) continue;
        if (after >= rise + on / 32) continue;
        const uint32_t kept = hb.second / 16;
        const uint32_t cut = std::max({kept, s.min_on, 32 * uint32_t(after + 2 - rise)});
        if (cut < on) ++counts.handback_cuts;
        why += ", handback command " + std::to_string(hb.second) + " arriving in cycle " + std::to_string(hb.first);
        on = std::min(on, cut);
        break;
    }
    return true;
}
