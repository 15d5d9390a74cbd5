// lvr_pwm unit testbench
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlvr_pwm.h"
#include "../vl_bits.h"

#ifndef TB_RAILS
#define TB_RAILS 1
#endif
#ifndef TB_PHASES
#define TB_PHASES 6
#endif
#ifndef TB_BUILD
#define TB_BUILD "small"
#endif

namespace {

constexpr int kRails = TB_RAILS;
constexpr int kPhases = TB_PHASES;
constexpr int kTonW = 20;
constexpr int kPerW = 11;
constexpr int kFineW = 5;
constexpr int kTrimW = 12;
constexpr int kRampW = 5;
constexpr int kCapW = 16;
constexpr int kCfgW = 50;
constexpr int kPipe = 6;  // period start at the pins, cycles after the match
constexpr int kSettle = 6;  // active cycles with the level low before the first period start
constexpr double kFinePs = 78.125;

// Field positions of the PWM configuration bus
constexpr int kCfgPeriod = 0;
constexpr int kCfgMinOn = 11;
constexpr int kCfgMinOff = 23;
constexpr int kCfgDmax = 35;
constexpr int kCfgStale = 45;
constexpr int kCfgDeEn = 49;

struct Config {
  int period = 400;
  int min_on = 128;
  int min_off = 128;
  int dmax = 922;
  int stale = 4;
  int de_en = 0;
};

uint64_t pack_cfg(const Config& c) {
  uint64_t v = 0;
  v |= static_cast<uint64_t>(c.period & 0x7FF) << kCfgPeriod;
  v |= static_cast<uint64_t>(c.min_on & 0xFFF) << kCfgMinOn;
  v |= static_cast<uint64_t>(c.min_off & 0xFFF) << kCfgMinOff;
  v |= static_cast<uint64_t>(c.dmax & 0x3FF) << kCfgDmax;
  v |= static_cast<uint64_t>(c.stale & 0xF) << kCfgStale;
  v |= static_cast<uint64_t>(c.de_en & 1) << kCfgDeEn;
  return v;
}

// Inputs of one cycle
struct Inputs {
  bool rec_valid = false;
  int rec_rail = 0;
  uint32_t rec_ton = 0;
  bool rec_commit = false;
  bool rec_run = true;
  Config cfg[kRails];
  int map[kPhases] = {};
  int trim[kPhases] = {};
  bool active[kPhases] = {};
  int offset[kPhases] = {};
  bool ramping[kPhases] = {};
  int scale[kPhases] = {};
  bool de[kRails] = {};
  bool down[kRails] = {};
  bool prebias[kRails] = {};
  bool run[kRails] = {};
  bool shutdown[kRails] = {};
  bool hold[kRails] = {};
  bool fault[kPhases] = {};
  bool oc_cut[kPhases] = {};
  bool track[kPhases] = {};
  bool overlap[kRails] = {};
  bool blank[kRails] = {};
  bool fill[kRails] = {};  // nlt_fill: the handback
  int cap[kPhases];  // cycle-by-cycle cap, 1/32 cycle; 65535 is no cap

  Inputs() {
    for (int& c : cap) c = 65535;
  }
};

// Pins of one cycle
struct Pins {
  bool level, drive, stage, strobe, tonv;
  int code;
  uint32_t ton;
  uint32_t strobe_ton;
  bool strobe_de;
};

// Specification model of the rail counters and the phase period starts
struct SpecRail {
  int count = 0, per_cur = 400, per_next = 400, per_taken = 400;
  Config taken;
  uint32_t ton = 0;  // command latched by a period start: newest of the generation in use
  // Generation of each queued period and the newest command of each
  // generation. A commit with a different period opens a generation.
  int gen_cur = 0, gen_next = 0, gen_latest = 0;
  std::map<int, uint32_t> newest;
  bool rec_run = false;
  int stale_count = 0x7FFF;
  bool stale = true;
  int last_rec = -1;
};

int clamp_period(int p) { return std::min(std::max(p, 200), 1333); }

// Strobe cycle after the rise: the cycle nearest the middle of the pulse,
// and the rise cycle for pulses shorter than two cycles
int strobe_offset(int64_t on) { return on < 64 ? 0 : static_cast<int>((on + 32) / 64); }

struct Request {
  int match;       // cycle of the period start at the counter
  uint32_t t;      // latched on-time, 1/512 cycle, after trim, scale and limits
  bool permitted;  // latched at the match
  int min_on, min_off, dmax;
  int period;  // rail period in use at the match
  int len;     // length of the phase's own period
  bool skip_mode = false;  // asked the rail's skip decision
  bool granted = false;    // the decision was a pulse at the minimum on-time
};

// A period start waiting for its rail's skip decision
struct SkipAsk {
  int phase;
  size_t req;    // index into the phase's requests
  int deadline;  // last cycle in which it can be decided
};

struct PhaseLog {
  std::vector<Pins> pins;
  std::vector<Request> reqs;
  std::vector<uint8_t> permit;  // permission per cycle, from the inputs
  std::vector<uint8_t> hold;
  std::vector<uint8_t> oc_cut;  // overcurrent event per cycle
  std::vector<uint8_t> de;      // diode emulation per cycle, from the inputs
  std::vector<uint8_t> ready;    // settled and active
  std::vector<uint8_t> settled;  // active or tracked, and settled
  std::vector<uint8_t> ovl;      // rail in overlap
  std::vector<uint8_t> blank;    // rail blanked
  std::vector<int> cap;          // cycle-by-cycle cap, 1/32 cycle
  std::vector<uint8_t> hand;     // handback command seen by the guard
  std::vector<int64_t> hand_on;  // its on-time, 1/32 cycle
  std::vector<uint8_t> rail;     // rail of the phase
  std::vector<uint8_t> capped;   // capped in the cycle, from the model
};

struct Pulse {
  int64_t rise, fall;  // guard units
  int rise_cycle, fall_edge;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {}

  Vlvr_pwm dut;
  std::mt19937 rng_;
  SpecRail rail[kRails];
  int off_cur[kPhases] = {}, off_next[kPhases] = {};
  int settle[kPhases] = {};
  PhaseLog log[kPhases];
  std::vector<uint8_t> period_start_seen[kRails];
  int cycle = 0;
  std::vector<std::string> errors;
  int open_rise_[kPhases] = {};  // rise cycle of a pulse still high at the end
  int64_t skip_acc[kRails] = {};  // deficit accumulator per rail
  std::vector<SkipAsk> skip_wait[kRails];
  std::vector<int> skip_model[kPhases];  // cycles in which pwm_ph_skip is due
  std::vector<int> skip_seen[kPhases];
  std::vector<uint8_t> capped_seen[kRails];  // pwm_capped per cycle
  // Handback command: the first run record four or more cycles after the
  // rail's nlt_fill, seen by the guards one cycle after it arrives
  bool hand_armed[kRails] = {};
  int hand_age[kRails] = {};
  bool hand_next[kRails] = {};
  uint32_t hand_ton[kRails] = {};
  int hands_seen = 0;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (errors.size() >= 8) return;
    char buf[256];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    errors.push_back(buf);
  }

  void apply(const Inputs& in) {
    dut.ff_valid = in.rec_valid;
    dut.ff_rail = in.rec_rail;
    dut.ff_ton = in.rec_ton;
    dut.ff_commit = in.rec_commit;
    dut.ff_run = in.rec_run;
    for (int r = 0; r < kRails; ++r) {
      uint64_t c = pack_cfg(in.cfg[r]);
      put_bits(dut.reg_cfg_pwm, r * kCfgW, kCfgW, c);
      put_bits(dut.ref_de, r, 1, in.de[r]);
      put_bits(dut.ref_down, r, 1, in.down[r]);
      put_bits(dut.ref_prebias, r, 1, in.prebias[r]);
      put_bits(dut.prot_run, r, 1, in.run[r]);
      put_bits(dut.prot_shutdown, r, 1, in.shutdown[r]);
      put_bits(dut.prot_hold_low, r, 1, in.hold[r]);
      put_bits(dut.nlt_overlap, r, 1, in.overlap[r]);
      put_bits(dut.nlt_blank, r, 1, in.blank[r]);
      put_bits(dut.nlt_fill, r, 1, in.fill[r]);
    }
    for (int p = 0; p < kPhases; ++p) {
      put_bits(dut.reg_phase_map, p, 1, kRails > 1 ? in.map[p] : 0);
      put_bits(dut.bal_trim, p * kTrimW, kTrimW, static_cast<uint64_t>(in.trim[p]) & 0xFFF);
      put_bits(dut.phm_active, p, 1, in.active[p]);
      put_bits(dut.phm_offset, p * kPerW, kPerW, in.offset[p]);
      put_bits(dut.phm_ramping, p, 1, in.ramping[p]);
      put_bits(dut.phm_ramp_scale, p * kRampW, kRampW, in.scale[p]);
      put_bits(dut.prot_phase_fault, p, 1, in.fault[p]);
      put_bits(dut.prot_oc_cut, p, 1, in.oc_cut[p]);
      put_bits(dut.phm_track, p, 1, in.track[p]);
      put_bits(dut.isn_cap, p * kCapW, kCapW, static_cast<uint64_t>(in.cap[p]));
    }
  }

  void reset() {
    dut.clk = 0;
    dut.rst_n = 0;
    Inputs idle;
    apply(idle);
    dut.eval();
    for (int i = 0; i < 3; ++i) {
      dut.clk = 1;
      dut.eval();
      dut.clk = 0;
      dut.eval();
    }
    for (int p = 0; p < kPhases; ++p) {
      if (get_bits(dut.pwm_drive, p, 1) || get_bits(dut.stage_en, p, 1) ||
          get_bits(dut.istrobe, p, 1) || get_bits(dut.fine_code, p * kFineW, kFineW))
        fail("phase %d outputs not idle in reset", p);
    }
    dut.rst_n = 1;
    dut.eval();
  }

  // Reset in mid-traffic: the pins go idle at once, and the model and logs
  // start again from the first cycle after the release
  void reset_mid(const Inputs& in) {
    dut.rst_n = 0;
    dut.eval();
    for (int i = 0; i < 3; ++i) {
      for (int p = 0; p < kPhases; ++p) {
        if (get_bits(dut.pwm_level, p, 1) || get_bits(dut.pwm_drive, p, 1) ||
            get_bits(dut.stage_en, p, 1) || get_bits(dut.istrobe, p, 1) ||
            get_bits(dut.pwm_ph_ton_valid, p, 1) || get_bits(dut.fine_code, p * kFineW, kFineW))
          fail("phase %d outputs not idle in reset", p);
      }
      apply(in);
      dut.clk = 1;
      dut.eval();
      dut.clk = 0;
      dut.eval();
    }
    dut.rst_n = 1;
    dut.eval();
    for (int r = 0; r < kRails; ++r) {
      rail[r] = SpecRail();
      skip_acc[r] = 0;
      skip_wait[r].clear();
      hand_armed[r] = hand_next[r] = false;
      hand_age[r] = 0;
      hand_ton[r] = 0;
    }
    for (int p = 0; p < kPhases; ++p) {
      skip_model[p].clear();
      skip_seen[p].clear();
      if (p < kRails) capped_seen[p].clear();
      off_cur[p] = off_next[p] = 0;
      settle[p] = 0;
      log[p] = PhaseLog();
    }
    cycle = 0;
  }

  int rail_of(const Inputs& in, int p) const { return kRails > 1 ? in.map[p] : 0; }

  bool settled(const Inputs& in, int p) const { return (in.active[p] || in.track[p]) && settle[p] == kSettle; }
  bool ready(const Inputs& in, int p) const { return in.active[p] && settled(in, p); }

  bool permitted(const Inputs& in, int p) const {
    int r = rail_of(in, p);
    const SpecRail& s = rail[r];
    return in.run[r] && !in.prebias[r] && in.active[p] && !in.shutdown[r] && !in.hold[r] &&
           !in.fault[p] && s.rec_run && !s.stale && !in.blank[r];
  }

  // One cycle: record the pins of this cycle, apply the inputs, clock
  void step(const Inputs& in) {
    for (int p = 0; p < kPhases; ++p) {
      Pins pin;
      pin.level = get_bits(dut.pwm_level, p, 1);
      pin.drive = get_bits(dut.pwm_drive, p, 1);
      pin.stage = get_bits(dut.stage_en, p, 1);
      pin.strobe = get_bits(dut.istrobe, p, 1);
      pin.code = static_cast<int>(get_bits(dut.fine_code, p * kFineW, kFineW));
      pin.tonv = get_bits(dut.pwm_ph_ton_valid, p, 1);
      pin.ton = static_cast<uint32_t>(get_bits(dut.pwm_ph_ton, p * kTonW, kTonW));
      pin.strobe_ton = static_cast<uint32_t>(get_bits(dut.pwm_strobe_ton, p * kTonW, kTonW));
      pin.strobe_de = get_bits(dut.pwm_strobe_de, p, 1);
      log[p].pins.push_back(pin);
      if (get_bits(dut.pwm_ph_skip, p, 1)) skip_seen[p].push_back(cycle);
      if (p < kRails) capped_seen[p].push_back(get_bits(dut.pwm_capped, p, 1));
      log[p].permit.push_back(permitted(in, p));
      log[p].hold.push_back(in.hold[rail_of(in, p)] && !in.fault[p]);
      log[p].oc_cut.push_back(in.oc_cut[p]);
      int r = rail_of(in, p);
      log[p].de.push_back(!in.overlap[r] && (in.de[r] || in.ramping[p] || (rail[r].taken.de_en && !in.down[r])));
      log[p].ready.push_back(ready(in, p));
      log[p].settled.push_back(settled(in, p));
      log[p].ovl.push_back(in.overlap[r]);
      log[p].blank.push_back(in.blank[r]);
      log[p].hand.push_back(hand_next[r]);
      log[p].hand_on.push_back(static_cast<int64_t>(rail[r].ton >> 4));
      log[p].rail.push_back(static_cast<uint8_t>(r));
      log[p].cap.push_back(in.cap[p]);
    }

    // Model: period starts and latched requests in this cycle
    for (int r = 0; r < kRails; ++r) {
      bool start = get_bits(dut.pwm_period_start, r, 1);
      if (start != (rail[r].count == 0))
        fail("cycle %d rail %d period start %d, model counter %d", cycle, r, start, rail[r].count);
      if (static_cast<int>(get_bits(dut.pwm_period, r * kPerW, kPerW)) != rail[r].per_cur)
        fail("cycle %d rail %d period %d, model %d", cycle, r,
             static_cast<int>(get_bits(dut.pwm_period, r * kPerW, kPerW)), rail[r].per_cur);
      if (static_cast<bool>(get_bits(dut.pwm_stale, r, 1)) != rail[r].stale)
        fail("cycle %d rail %d stale %d, model %d", cycle, r,
             static_cast<int>(get_bits(dut.pwm_stale, r, 1)), rail[r].stale);
    }
    for (int p = 0; p < kPhases; ++p) {
      int r = rail_of(in, p);
      const SpecRail& s = rail[r];
      if (settled(in, p) && s.count == off_cur[p]) {
        int64_t t = static_cast<int64_t>(s.ton) + in.trim[p];
        if (t < 0) t = 0;
        if (in.ramping[p]) t = (t * in.scale[p]) >> 4;
        if (t > (1 << kTonW) - 1) t = (1 << kTonW) - 1;
        // A period shorter than five cycles latches no request
        int len = s.per_cur - off_cur[p] + off_next[p];
        Request q{cycle, static_cast<uint32_t>(t), permitted(in, p) && len >= 5, s.taken.min_on,
                  s.taken.min_off, s.taken.dmax, s.per_cur, len};
        q.skip_mode = q.permitted && static_cast<int64_t>(s.ton) < 16LL * s.taken.min_on;
        log[p].reqs.push_back(q);
        if (q.skip_mode) skip_wait[r].push_back({p, log[p].reqs.size() - 1, cycle + 3});
      }
    }

    // Model: one skip decision per rail and cycle, lowest phase first
    for (int r = 0; r < kRails; ++r) {
      const SpecRail& s = rail[r];
      const int64_t min_cmd = 16LL * s.taken.min_on;
      const bool rail_ok = in.run[r] && !in.prebias[r] && !in.shutdown[r] && !in.hold[r] && s.rec_run &&
                           !s.stale && !in.blank[r];
      std::vector<SkipAsk>& w = skip_wait[r];
      if (!rail_ok) {
        skip_acc[r] = 8LL * s.taken.min_on;
      } else if (!w.empty()) {
        size_t best = 0;
        for (size_t i = 1; i < w.size(); ++i)
          if (w[i].phase < w[best].phase) best = i;
        const int64_t add = static_cast<int64_t>(s.ton) < min_cmd ? s.ton : min_cmd;
        const int64_t sum = skip_acc[r] + add;
        const bool ok = sum >= min_cmd;
        skip_acc[r] = ok ? sum - min_cmd : sum;
        log[w[best].phase].reqs[w[best].req].granted = ok;
        if (!ok) skip_model[w[best].phase].push_back(cycle + 2);
        w.erase(w.begin() + static_cast<long>(best));
      }
      // undecided by the dither step: no pulse
      for (size_t i = 0; i < w.size();) {
        if (w[i].deadline <= cycle) {
          skip_model[w[i].phase].push_back(cycle + 2);
          w.erase(w.begin() + static_cast<long>(i));
        } else {
          ++i;
        }
      }
    }

    apply(in);
    dut.eval();
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();

    // Model: advance to the next cycle
    bool settled_before[kPhases];
    for (int p = 0; p < kPhases; ++p) {
      settled_before[p] = settled(in, p);
      bool low = !log[p].pins.back().level;
      if (!in.active[p] && !in.track[p]) settle[p] = 0;
      else if (settle[p] < kSettle && low) settle[p]++;
    }
    for (int r = 0; r < kRails; ++r) {
      SpecRail& s = rail[r];
      bool wrap = s.count == s.per_cur - 1;
      int taken_before = s.per_taken;
      int per_before = s.per_cur;
      int next_before = s.per_next;
      if (wrap) {
        s.count = 0;
        s.per_cur = s.per_next;
        s.per_next = s.per_taken;
        s.gen_cur = s.gen_next;
        s.gen_next = s.gen_latest;
      } else {
        s.count++;
      }
      for (int p = 0; p < kPhases; ++p) {
        if (rail_of(in, p) != r) continue;
        if (!settled_before[p]) {
          // A settling phase follows the offset, bounded by the periods it will be used with
          off_cur[p] = std::min(in.offset[p], (wrap ? next_before : per_before) - 1);
          off_next[p] = std::min(in.offset[p], (wrap ? taken_before : next_before) - 1);
        } else if (wrap) {
          off_cur[p] = off_next[p];
          off_next[p] = std::min(in.offset[p], taken_before - 1);
        }
      }
      bool rec = in.rec_valid && in.rec_rail == r;
      int bound = s.taken.stale ? s.taken.stale * 16 : per_before * 16;
      if (rec) {
        s.rec_run = in.rec_run;
        s.last_rec = cycle;
        if (in.rec_commit) {
          s.taken = in.cfg[r];
          s.taken.period = clamp_period(in.cfg[r].period);
          s.taken.min_on = std::max(in.cfg[r].min_on, 32);
          if (s.taken.period != s.per_taken) s.gen_latest++;
          s.per_taken = s.taken.period;
        }
        s.newest[s.gen_latest] = in.rec_ton;
        // generations no period of which can come back
        while (!s.newest.empty() && s.newest.begin()->first < s.gen_cur) s.newest.erase(s.newest.begin());
      }
      s.ton = s.newest.count(s.gen_cur) ? s.newest[s.gen_cur] : 0;
      s.stale_count = rec ? 0 : std::min(s.stale_count + 1, 0x7FFF);
      s.stale = s.stale_count >= bound;

      const bool hand = rec && in.rec_run && hand_armed[r] && hand_age[r] >= 4;
      hand_next[r] = hand;
      if (hand) {
        hand_ton[r] = in.rec_ton;
        hands_seen++;
      }
      if (in.fill[r]) {
        hand_age[r] = 1;
        hand_armed[r] = true;
      } else {
        hand_age[r] = std::min(hand_age[r] + 1, 4);
        if (hand) hand_armed[r] = false;
      }
    }
    cycle++;
  }

  // Delay-line model: high-side conduction intervals of one phase
  std::vector<Pulse> pulses(int p) {
    std::vector<Pulse> out;
    const std::vector<Pins>& v = log[p].pins;
    bool level = false, drive = false, on = false;
    Pulse cur{};
    for (size_t n = 1; n < v.size(); ++n) {
      int64_t edge = 32 * static_cast<int64_t>(n);
      // A drive change is not delayed; a level change lands code(n-1) later
      struct Ev { int64_t t; int kind; bool val; } ev[2];
      int ne = 0;
      if (v[n].drive != drive) ev[ne++] = {edge, 0, v[n].drive};
      if (v[n].level != level) ev[ne++] = {edge + v[n - 1].code, 1, v[n].level};
      if (ne == 2 && ev[1].t < ev[0].t) std::swap(ev[0], ev[1]);
      for (int i = 0; i < ne; ++i) {
        if (ev[i].kind == 0) drive = ev[i].val; else level = ev[i].val;
        if (i + 1 < ne && ev[i + 1].t == ev[i].t) continue;
        bool now = level && drive;
        if (now && !on) {
          cur.rise = ev[i].t;
          cur.rise_cycle = static_cast<int>(n);
          if (ev[i].t != edge) fail("phase %d rise off the clock grid at cycle %zu", p, n);
          if (v[n - 1].code != 0) fail("phase %d fine code %d before rise at cycle %zu", p, v[n - 1].code, n);
        } else if (!now && on) {
          cur.fall = ev[i].t;
          cur.fall_edge = static_cast<int>(n);
          out.push_back(cur);
        }
        on = now;
      }
      level = v[n].level;
      drive = v[n].drive;
    }
    open_rise_[p] = on ? cur.rise_cycle : -1;
    return out;
  }

  // Pulses of one phase as the specification places them, from the logged
  // period starts and inputs: dither, limits, pending request, off-time,
  // cap, cuts, skips, overlap pulses, handback ends and blanking
  std::vector<Pulse> model_pulses(int p) {
    const PhaseLog& lg = log[p];
    const int cycles = static_cast<int>(lg.pins.size());
    std::vector<Pulse> out;
    std::map<int, const Request*> starts;  // guard cycle of each period start with L >= 5
    for (const Request& q : lg.reqs)
      if (q.len >= 5) starts[q.match + kPipe - 1] = &q;
    int acc = 0;
    bool level = false, skip = false, ov_used = false, ov_pulse = false;
    int64_t on = 0, pend = 0, budget = 0, tf = -1;
    int rise = 0, left = 0, min_on = 0, min_off = 0, pulse_min_on = 0;
    // Cap of the cycle: the input of the cycle before
    int64_t cap_now = 0;
    bool pulse_capped = false;
    log[p].capped.assign(cycles, 0);
    for (int n = 0; n < cycles; ++n) {
      bool start = starts.count(n) > 0;
      int64_t normal = pend, duty_left = budget;
      if (start) {
        const Request& q = *starts[n];
        int64_t raised = 0;
        if (q.permitted) {
          int x = static_cast<int>(q.t & 15) + acc;
          acc = x & 15;
          int64_t qq = (q.t >> 4) + (x >= 16 ? 1 : 0);
          if (qq) raised = std::max<int64_t>(qq, q.min_on);
          if (q.skip_mode) raised = q.granted ? q.min_on : 0;
        }
        int64_t d = (static_cast<int64_t>(q.dmax) * q.len) >> 5;
        normal = std::min(raised, d);
        duty_left = d;
        left = q.len;
        min_on = q.min_on;
        min_off = q.min_off;
      } else {
        left = std::max(left - 1, 0);
      }
      const int64_t room = 32LL * left;
      const int64_t cap = cap_now;
      cap_now = lg.cap[n];
      const bool ready_n = lg.ready[n], permit = lg.permit[n], oc = lg.oc_cut[n];
      const bool ov_now = lg.ovl[n] && (start || !ov_used);
      // every pulse is capped; capped: a pulse in flight that the cap set,
      // or a rise the cap keeps below the minimum on-time
      const int64_t free_on = ov_now ? duty_left : normal;
      const int64_t want = std::min(free_on, cap);
      const bool cap_wait = !level && lg.permit[n] && lg.ready[n] && free_on >= min_on && want < min_on;
      log[p].capped[n] = (level && pulse_capped) || cap_wait;
      const int64_t rise_on = std::min(want, room);
      const bool off_ok = tf < 0 || 32LL * (n + 1) - tf >= min_off;
      const bool rise_ok = permit && ready_n && !level && want != 0 && off_ok && rise_on >= min_on;
      const bool skip_now = skip || (oc && !level);
      const bool rises = rise_ok && !skip_now;

      bool fall = false;
      if (level) {
        fall = (on >> 5) == (n - rise) + 1;
        const bool hard = !permit || oc;
        const bool hand = lg.hand[n] && ov_pulse && !lg.ovl[n];
        if (hard || hand) {
          int64_t cut_to = std::max<int64_t>(32LL * (n + 2 - rise), pulse_min_on);
          if (!hard) cut_to = std::max(cut_to, lg.hand_on[n]);
          if (cut_to < on) on = cut_to;
        }
      }
      if (fall) {
        Pulse u;
        u.rise = 32LL * rise;
        u.fall = 32LL * (n + 1) + (on & 31);
        u.rise_cycle = rise;
        u.fall_edge = n + 1;
        out.push_back(u);
        tf = u.fall;
        level = false;
      }

      // State for the next cycle
      if (!lg.settled[n]) budget = 0;
      else if (start) budget = duty_left;
      else if (fall) budget -= on;
      ov_used = (ov_used && !start) || (ov_now && rise_ok);
      pend = (rise_ok || left <= 1 || !ready_n || lg.blank[n]) ? 0 : normal;
      skip = skip_now && ready_n && !rise_ok;
      if (rises) {
        level = true;
        rise = n + 1;
        on = rise_on;
        pulse_capped = want < free_on && want <= room;
        ov_pulse = ov_now;
        pulse_min_on = min_on;
      }
    }
    return out;
  }

  // Inputs and pins of one phase around a cycle
  void trace(int p, int at) {
    const PhaseLog& lg = log[p];
    for (const Request& q : lg.reqs)
      if (q.match > at - 3000 && q.match < at + 50)
        std::printf("    req match %d len %d t %u permitted %d\n", q.match, q.len, q.t, q.permitted);
    for (int n = std::max(0, at - 40); n < at + 5 && n < static_cast<int>(lg.pins.size()); ++n)
      std::printf("    %d ready %d settled %d permit %d ovl %d blank %d cap %d oc %d level %d drive %d\n", n, lg.ready[n],
                  lg.settled[n], lg.permit[n], lg.ovl[n], lg.blank[n], lg.cap[n], lg.oc_cut[n], lg.pins[n].level,
                  lg.pins[n].drive);
  }

  // pwm_capped of each rail: some phase of the rail capped in one of the
  // cycles m - 17 to m - 2
  void compare_capped() {
    for (int r = 0; r < kRails; ++r) {
      const std::vector<uint8_t>& seen = capped_seen[r];
      int high = 0;
      for (int m = 0; m < static_cast<int>(seen.size()); ++m) {
        bool want = false;
        for (int p = 0; p < kPhases && !want; ++p) {
          const PhaseLog& lg = log[p];
          for (int k = std::max(0, m - 17); k <= m - 2 && !want; ++k)
            if (k < static_cast<int>(lg.capped.size()) && lg.rail[k] == r && lg.capped[k]) want = true;
        }
        if (want) high++;
        if (static_cast<bool>(seen[m]) != want) {
          fail("rail %d pwm_capped %d in cycle %d, model %d", r, seen[m], m, want);
          return;
        }
      }
      capped_high_ += high;
    }
  }

  int capped_high_ = 0;

  // Observed pulses against the model's, both lists in full
  void compare_model(int p, const std::vector<Pulse>& got) {
    std::vector<Pulse> want = model_pulses(p);
    size_t n = std::min(got.size(), want.size());
    for (size_t i = 0; i < n; ++i) {
      if (got[i].rise != want[i].rise || got[i].fall != want[i].fall) {
        fail("phase %d pulse %zu: rise %" PRId64 " fall %" PRId64 ", model rise %" PRId64 " fall %" PRId64, p, i,
             got[i].rise, got[i].fall, want[i].rise, want[i].fall);
        if (std::getenv("PWM_TB_TRACE")) trace(p, static_cast<int>(std::min(got[i].rise, want[i].rise) / 32));
        return;
      }
    }
    // A pulse still high at the end is in neither list
    if (got.size() != want.size())
      fail("phase %d: %zu pulses, model %zu", p, got.size(), want.size());
    // Skipped periods, two cycles after their decision
    std::vector<int> due;
    for (int c : skip_model[p])
      if (c < cycle) due.push_back(c);
    if (due != skip_seen[p])
      fail("phase %d: %zu skipped periods reported, model %zu (first %d, model %d)", p, skip_seen[p].size(),
           due.size(), skip_seen[p].empty() ? -1 : skip_seen[p][0], due.empty() ? -1 : due[0]);
  }

  // A cut in cycle n of a pulse: the permission is lost, or an overcurrent
  // event arrives while the level is high
  static bool cuts(const PhaseLog& lg, int n, const Pulse& u) {
    return !lg.permit[n] || (lg.oc_cut[n] && n >= u.rise_cycle);
  }

  int strobes_checked_ = 0;
  int strobes_de_ = 0;

  // Invariants on the pins. Returns the pulses for further checks.
  std::vector<Pulse> check_phase(int p) {
    std::vector<Pulse> ps = pulses(p);
    const PhaseLog& lg = log[p];
    const std::vector<Request>& rq = lg.reqs;

    // Limits in use: the latest request's, or the previous one's for a late rise
    auto req_before = [&](int cyc) -> const Request* {
      const Request* best = nullptr;
      for (const Request& q : rq)
        if (q.match + kPipe <= cyc) best = &q; else break;
      return best;
    };

    int64_t prev_fall = -1000000;
    for (size_t i = 0; i < ps.size(); ++i) {
      const Pulse& u = ps[i];
      int64_t on = u.fall - u.rise;
      const Request* q = req_before(u.rise_cycle);
      if (!q) { fail("phase %d pulse at cycle %d without a period start", p, u.rise_cycle); continue; }
      int min_on = q->min_on, min_off = q->min_off;
      if (on < min_on) fail("phase %d pulse at cycle %d on %.1f ps < min %.1f ps", p, u.rise_cycle, on * kFinePs, min_on * kFinePs);
      if (u.rise - prev_fall < min_off)
        fail("phase %d rise at cycle %d off %.1f ps < min %.1f ps", p, u.rise_cycle, (u.rise - prev_fall) * kFinePs, min_off * kFinePs);
      // A late rise takes the first edge that meets the minimum off-time,
      // unless the cap held it below the minimum on-time. An overlap may add
      // a pulse anywhere in the period.
      int start = q->match + kPipe;
      bool overlap_seen = false;
      for (int n = std::max(0, start - 1); n < u.fall_edge && n < static_cast<int>(lg.ovl.size()); ++n)
        if (lg.ovl[n]) overlap_seen = true;
      if (u.rise_cycle > start && i > 0 && !overlap_seen) {
        bool held = true;
        for (int n = start - 1; n < u.rise_cycle; ++n)
          if (!lg.permit[n] || (n >= 1 && lg.cap[n - 1] < min_on)) held = false;
        if (held && u.rise - prev_fall - 32 >= min_off)
          fail("phase %d rise at cycle %d waited past the minimum off-time", p, u.rise_cycle);
      }
      prev_fall = u.fall;
      if (!lg.permit[u.rise_cycle - 1]) fail("phase %d pulse started at cycle %d without permission", p, u.rise_cycle);

      // Strobes inside the pulse
      int strobes = 0, at = -1;
      for (int n = u.rise_cycle; n < u.fall_edge + 1 && n < static_cast<int>(lg.pins.size()); ++n)
        if (lg.pins[n].strobe) { strobes++; at = n; }
      if (strobes != 1) fail("phase %d pulse at cycle %d has %d strobes", p, u.rise_cycle, strobes);
      // The end of an overlap cuts an overlap pulse in flight
      bool cut = false;
      for (int n = u.rise_cycle - 1; n < u.fall_edge; ++n) if (cuts(lg, n, u)) cut = true;
      for (int n = u.rise_cycle; n < u.fall_edge && n < static_cast<int>(lg.ovl.size()); ++n)
        if (lg.ovl[n - 1] && !lg.ovl[n]) cut = true;
      const int64_t on_at_rise = on;
      if (!cut && strobes == 1 && at != u.rise_cycle + strobe_offset(on_at_rise))
        fail("phase %d pulse at cycle %d strobe at %d, expected %d", p, u.rise_cycle, at, u.rise_cycle + strobe_offset(on_at_rise));
      if (strobes == 1 && at >= u.fall_edge) fail("phase %d strobe at %d after the fall edge %d", p, at, u.fall_edge);

      // On-time at the rise and mode, shown from the strobe. Without a cut the
      // on-time at the rise is the pulse's own.
      if (strobes == 1) {
        const Pins& sp = lg.pins[at];
        uint32_t want = static_cast<uint32_t>(std::min<int64_t>(on_at_rise * 16, (1 << kTonW) - 1));
        if (!cut && sp.strobe_ton != want)
          fail("phase %d pulse at cycle %d strobe on-time %u, expected %u", p, u.rise_cycle, sp.strobe_ton, want);
        if (sp.strobe_de != static_cast<bool>(lg.de[at - 1]))
          fail("phase %d pulse at cycle %d strobe mode %d, expected %d", p, u.rise_cycle, sp.strobe_de, lg.de[at - 1]);
        strobes_checked_++;
        if (sp.strobe_de) strobes_de_++;
      }

      // Applied on-time report in the cycle of the fall edge
      if (u.fall_edge < static_cast<int>(lg.pins.size())) {
        const Pins& f = lg.pins[u.fall_edge];
        uint32_t want = static_cast<uint32_t>(std::min<int64_t>(on * 16, (1 << kTonW) - 1));
        if (!f.tonv || f.ton != want)
          fail("phase %d pulse at cycle %d ton report %d/%u, expected %u", p, u.rise_cycle, f.tonv, f.ton, want);
      }

      // A lost permission or an overcurrent event in flight ends the pulse
      // at the first moment min-on allows
      for (int n = u.rise_cycle - 1; n < u.fall_edge; ++n) {
        if (cuts(lg, n, u)) {
          int64_t latest = std::max<int64_t>(32 * static_cast<int64_t>(n + 2), u.rise + min_on);
          if (u.fall > latest) fail("phase %d permission lost at cycle %d, fall %.1f ps late", p, n, (u.fall - latest) * kFinePs);
          break;
        }
      }
    }

    // Strobe outputs change only in strobe cycles
    for (int n = 1; n < static_cast<int>(lg.pins.size()); ++n) {
      const Pins& a = lg.pins[n - 1];
      const Pins& c = lg.pins[n];
      if (!c.strobe && (c.strobe_ton != a.strobe_ton || c.strobe_de != a.strobe_de))
        fail("phase %d strobe outputs changed at cycle %d without a strobe", p, n);
    }

    // An overcurrent event with no pulse in flight: no rise up to and
    // including the next period start at the guard
    for (int n = 0; n < static_cast<int>(lg.pins.size()); ++n) {
      if (!lg.oc_cut[n] || lg.pins[n].level) continue;
      int until = -1;
      for (const Request& q : rq)
        if (q.match + kPipe - 1 >= n + 1) { until = q.match + kPipe - 1; break; }
      if (until < 0) until = static_cast<int>(lg.pins.size()) - 1;
      // A cycle in which the phase is not ready clears the skip
      for (int c = n; c < until; ++c)
        if (!lg.ready[c]) { until = c; break; }
      for (const Pulse& u : ps)
        if (u.rise_cycle >= n + 1 && u.rise_cycle <= until)
          fail("phase %d rose at cycle %d after an overcurrent skip at cycle %d", p, u.rise_cycle, n);
    }

    // Strobes and reports outside pulses
    size_t k = 0;
    for (int n = 0; n < static_cast<int>(lg.pins.size()); ++n) {
      while (k < ps.size() && ps[k].fall_edge < n) k++;
      bool inside = (k < ps.size() && n >= ps[k].rise_cycle && n < ps[k].fall_edge) ||
                    (open_rise_[p] >= 0 && n >= open_rise_[p]);
      if (lg.pins[n].strobe && !inside) fail("phase %d strobe outside a pulse at cycle %d", p, n);
      bool at_fall = k < ps.size() && n == ps[k].fall_edge;
      if (lg.pins[n].tonv && !at_fall) fail("phase %d on-time report without a fall at cycle %d", p, n);
    }

    // Maximum duty within every period of the phase
    for (size_t i = 0; i + 1 < rq.size(); ++i) {
      int64_t a = 32 * static_cast<int64_t>(rq[i].match + kPipe);
      int64_t b = 32 * static_cast<int64_t>(rq[i + 1].match + kPipe);
      int len = rq[i + 1].match - rq[i].match;
      int64_t limit = (static_cast<int64_t>(rq[i].dmax) * len) >> 5;
      int64_t sum = 0;
      for (const Pulse& u : ps) sum += std::max<int64_t>(0, std::min(u.fall, b) - std::max(u.rise, a));
      if (sum > limit)
        fail("phase %d period at cycle %d (%d cycles) on %.1f ps > limit %.1f ps", p, rq[i].match + kPipe, len, sum * kFinePs, limit * kFinePs);
    }

    // Drive off while not permitted and not held, once any pulse has ended
    for (int n = 2; n < static_cast<int>(lg.pins.size()); ++n) {
      if (lg.permit[n - 1] || lg.hold[n - 1] || lg.permit[n - 2] || lg.hold[n - 2]) continue;
      if (lg.pins[n].drive && !lg.pins[n].level && !lg.pins[n - 1].level)
        fail("phase %d driven at cycle %d while not permitted", p, n);
      if (lg.pins[n].level && !lg.pins[n - 1].level) fail("phase %d rose at cycle %d while not permitted", p, n);
    }
    return ps;
  }
};

// Test stimulus
struct Scenario {
  Config cfg;
  int cycles = 60000;
  int ton_lo = 0, ton_hi = 0;   // on-time command range, 1/512 cycle
  int trim_range = 0;
  bool respace = false;
  int step = 8;
  bool faults = false;
  bool shutdowns = false;
  bool holds = false;
  bool ramp = false;
  int single_phase = -1;
  bool de_toggle = false;
  bool model = false;  // compare every pulse with the guard model
};

struct Result {
  std::vector<std::string> errors;
  std::vector<std::vector<Pulse>> pulses;
  std::vector<std::vector<Request>> reqs;
  int64_t dither_err_num = 0;
  double mean_err = 0;
  int pulses_total = 0;
  int short_periods = 0;
  int sva_errors = 0;
  int strobes_checked = 0;
  int strobes_de = 0;
  int capped_cycles = 0;  // cycles with pwm_capped high, checked against the model
  std::vector<Pins> pins0;  // pins of phase 0 per cycle
  std::vector<PhaseLog> logs;
};

Inputs base_inputs(const Scenario& sc) {
  Inputs in;
  for (int r = 0; r < kRails; ++r) {
    in.cfg[r] = sc.cfg;
    in.run[r] = true;
  }
  for (int p = 0; p < kPhases; ++p) {
    in.map[p] = kRails > 1 ? (p % 3 == 2 ? 1 : 0) : 0;
    in.active[p] = sc.single_phase < 0 || sc.single_phase == p;
    in.scale[p] = 16;
  }
  return in;
}

int even_target(const Inputs& in, int p, int period) {
  int r = kRails > 1 ? in.map[p] : 0;
  int n = 0, j = 0;
  for (int q = 0; q < kPhases; ++q) {
    if (!in.active[q] || (kRails > 1 ? in.map[q] : 0) != r) continue;
    if (q < p) j++;
    n++;
  }
  if (n == 0) return 0;
  return static_cast<int>((static_cast<int64_t>(j) * period) / n);
}

Result run(const Scenario& sc, uint32_t seed,
           void (*hook)(Bench&, Inputs&, int) = nullptr) {
  const int sva_before = Verilated::threadContextp()->errorCount();
  Bench b(seed);
  std::mt19937& rng = b.rng_;
  b.reset();
  Inputs in = base_inputs(sc);
  int offsets[kPhases];
  for (int p = 0; p < kPhases; ++p) offsets[p] = even_target(in, p, sc.cfg.period);
  int rec_phase[kRails];
  for (int r = 0; r < kRails; ++r) rec_phase[r] = static_cast<int>(rng() % 16);
  bool committed[kRails] = {};
  int respace_mode = 0;
  std::uniform_int_distribution<int> ton_d(sc.ton_lo, sc.ton_hi);
  std::uniform_int_distribution<int> trim_d(-sc.trim_range, sc.trim_range);

  for (int n = 0; n < sc.cycles; ++n) {
    in.rec_valid = false;
    in.rec_commit = false;
    // One on-time record per rail every 16 cycles
    for (int r = 0; r < kRails; ++r) {
      if (n % 16 == rec_phase[r]) {
        in.rec_valid = true;
        in.rec_rail = r;
        in.rec_ton = static_cast<uint32_t>(ton_d(rng));
        in.rec_commit = !committed[r];
        in.rec_run = true;
        committed[r] = true;
        break;
      }
    }
    if (sc.trim_range && n % 997 == 0)
      for (int p = 0; p < kPhases; ++p) in.trim[p] = trim_d(rng);

    // Offsets move as the phase manager moves them, one step per period
    for (int r = 0; r < kRails; ++r) {
      if (!(n > 0 && b.rail[r].count == 1)) continue;
      if (sc.respace && rng() % 4 == 0) respace_mode = static_cast<int>(rng() % 3);
      for (int p = 0; p < kPhases; ++p) {
        if ((kRails > 1 ? in.map[p] : 0) != r) continue;
        int per = b.rail[r].per_cur;
        int tgt = even_target(in, p, per);
        if (sc.respace) {
          if (respace_mode == 1) tgt = (tgt + per / 3) % per;
          if (respace_mode == 2) tgt = per - 1 - tgt;
        }
        int d = tgt - offsets[p];
        if (d > sc.step) d = sc.step;
        if (d < -sc.step) d = -sc.step;
        offsets[p] = std::max(0, std::min(offsets[p] + d, per - 1));
      }
    }
    for (int p = 0; p < kPhases; ++p) in.offset[p] = offsets[p];

    // Protection and mode streams
    if (sc.shutdowns) {
      for (int r = 0; r < kRails; ++r) {
        if (!in.shutdown[r] && rng() % 3000 == 0) in.shutdown[r] = true;
        else if (in.shutdown[r] && rng() % 200 == 0) in.shutdown[r] = false;
      }
    }
    if (sc.holds) {
      for (int r = 0; r < kRails; ++r) {
        if (!in.hold[r] && rng() % 5000 == 0) in.hold[r] = true;
        else if (in.hold[r] && rng() % 300 == 0) in.hold[r] = false;
      }
    }
    if (sc.faults) {
      for (int p = 0; p < kPhases; ++p) {
        if (!in.fault[p] && rng() % 8000 == 0) in.fault[p] = true;
        else if (in.fault[p] && rng() % 2000 == 0) in.fault[p] = false;
      }
    }
    if (sc.ramp && n % 4000 == 0) {
      for (int p = 0; p < kPhases; ++p) {
        in.ramping[p] = rng() % 3 == 0;
        in.scale[p] = in.ramping[p] ? 1 + static_cast<int>(rng() % 16) : 16;
      }
    }
    if (sc.de_toggle && n % 1500 == 0) {
      for (int r = 0; r < kRails; ++r) {
        in.de[r] = rng() % 2;
        in.down[r] = rng() % 2;
      }
    }
    if (hook) hook(b, in, n);
    b.step(in);
  }

  Result res;
  for (int p = 0; p < kPhases; ++p) {
    res.pulses.push_back(b.check_phase(p));
    if (sc.model) b.compare_model(p, res.pulses.back());
  }
  if (sc.model) b.compare_capped();
  res.capped_cycles = b.capped_high_;
  for (int p = 0; p < kPhases; ++p) {
    res.reqs.push_back(b.log[p].reqs);
    res.pulses_total += static_cast<int>(res.pulses[p].size());
    const std::vector<Request>& rq = b.log[p].reqs;
    for (size_t i = 0; i + 1 < rq.size(); ++i)
      if (rq[i + 1].match - rq[i].match < b.rail[0].per_cur) res.short_periods++;
  }
  res.errors = b.errors;
  res.strobes_checked = b.strobes_checked_;
  res.pins0 = b.log[0].pins;
  res.logs.assign(b.log, b.log + kPhases);
  res.strobes_de = b.strobes_de_;
  res.sva_errors = Verilated::threadContextp()->errorCount() - sva_before;
  if (res.sva_errors) res.errors.insert(res.errors.begin(), "bound checker reported " + std::to_string(res.sva_errors) + " assertion failures");
  return res;
}

bool g_all_pass = true;

void report(const std::string& name, const Result& r, const std::string& extra_fail, const std::string& figures) {
  std::printf("  %s: %d pulses, %s\n", name.c_str(), r.pulses_total, figures.c_str());
  for (const std::string& e : r.errors) std::printf("  %s: %s\n", name.c_str(), e.c_str());
  if (!r.errors.empty()) {
    std::printf("RESULT %s FAIL %s\n", name.c_str(), r.errors[0].c_str());
    g_all_pass = false;
  } else if (!extra_fail.empty()) {
    std::printf("RESULT %s FAIL %s\n", name.c_str(), extra_fail.c_str());
    g_all_pass = false;
  } else {
    std::printf("RESULT %s PASS\n", name.c_str());
  }
}

std::string test_name(const char* base) { return std::string("pwm_") + TB_BUILD + "_" + base; }

// Sum of applied on-time against the sum of latched requests, per phase
std::string dither_check(const Result& r, double& worst) {
  worst = 0;
  for (int p = 0; p < kPhases; ++p) {
    const std::vector<Pulse>& ps = r.pulses[p];
    const std::vector<Request>& rq = r.reqs[p];
    int64_t applied = 0, cmd = 0;
    size_t k = 0;
    int used = 0;
    for (const Request& q : rq) {
      // a zero command has no pulse
      if (!q.permitted || q.t == 0) continue;
      int rise = q.match + kPipe;
      while (k < ps.size() && ps[k].rise_cycle < rise) k++;
      if (k >= ps.size()) break;
      if (ps[k].rise_cycle != rise) return "phase " + std::to_string(p) + " request at " + std::to_string(q.match) + " did not rise on time";
      applied += (ps[k].fall - ps[k].rise) * 16;
      cmd += q.t;
      used++;
      double err = static_cast<double>(applied - cmd) / 16.0;
      if (std::abs(err) >= 1.0)
        return "phase " + std::to_string(p) + " dither error " + std::to_string(err) + " fine steps after " + std::to_string(used) + " pulses";
    }
    if (used > 0) worst = std::max(worst, std::abs(static_cast<double>(applied - cmd) / 16.0 / used));
    if (used < 20) return "phase " + std::to_string(p) + " too few pulses (" + std::to_string(used) + ")";
  }
  return "";
}


void add_sva_errors(Result& r, int before) {
  r.sva_errors = Verilated::threadContextp()->errorCount() - before;
  if (r.sva_errors) r.errors.insert(r.errors.begin(), "bound checker reported " + std::to_string(r.sva_errors) + " assertion failures");
}

// Target offset as the phase manager gives it, (j x (P x RECIP[n])) >> 16,
// with j the number of enabled phases below p on its rail. A phase that is
// not enabled yet gets the same formula, limited to P - 1.
int phm_target(const bool* enabled, const int* map, int p, int period) {
  int r = kRails > 1 ? map[p] : 0;
  int n = 0, j = 0;
  for (int q = 0; q < kPhases; ++q) {
    if (!enabled[q] || (kRails > 1 ? map[q] : 0) != r) continue;
    if (q < p) j++;
    n++;
  }
  if (n == 0) return 0;
  int64_t recip = std::lround(65536.0 / n);
  int64_t t = (j * (static_cast<int64_t>(period) * recip)) >> 16;
  return static_cast<int>(std::min<int64_t>(t, period - 1));
}

// Directed stimulus with the phase manager's timing played by the test
struct Directed {
  Bench b;
  Inputs in;
  std::vector<int> count[kRails];
  std::vector<uint8_t> de[kPhases];

  explicit Directed(uint32_t seed) : b(seed) {
    b.reset();
    Scenario sc;
    in = base_inputs(sc);
    for (int r = 0; r < kRails; ++r) in.run[r] = false;
    for (int p = 0; p < kPhases; ++p) in.active[p] = false;
  }

  int now() const { return b.cycle; }

  void cycle() {
    int n = b.cycle;
    in.rec_valid = false;
    in.rec_commit = false;
    for (int r = 0; r < kRails; ++r) {
      if (n % 16 == 5 + 4 * r) {
        in.rec_valid = true;
        in.rec_rail = r;
        in.rec_ton = 100 * 512;
        in.rec_commit = n < 16;
        in.rec_run = true;
      }
    }
    for (int r = 0; r < kRails; ++r) count[r].push_back(b.rail[r].count);
    for (int p = 0; p < kPhases; ++p) de[p].push_back(static_cast<uint8_t>(get_bits(b.dut.pwm_de, p, 1)));
    b.step(in);
  }

  // First cycle from `from` in which the rail's counter shows `offset`
  int first_match(int r, int from, int offset) const {
    for (int n = from; n < static_cast<int>(count[r].size()); ++n)
      if (count[r][n] == offset) return n;
    return -1;
  }
};

// First rise of a phase at or after cycle `from`, or -1
int first_rise(const std::vector<Pulse>& ps, int from) {
  for (const Pulse& u : ps)
    if (u.rise_cycle >= from) return u.rise_cycle;
  return -1;
}

// Rail start, stop, and a start with a new enabled set written with it
void test_start_interleave(uint32_t seed) {
  const int sva_before = Verilated::threadContextp()->errorCount();
  Directed d(seed);
  bool en1[kPhases], en2[kPhases];
  int tgt1[kPhases], tgt2[kPhases];
  const int period = 400;
  int dropped[kRails];
  for (int r = 0; r < kRails; ++r) {
    dropped[r] = -1;
    for (int p = 0; p < kPhases && dropped[r] < 0; ++p)
      if ((kRails > 1 ? d.in.map[p] : 0) == r && (p > 1 || (kRails > 1 && p > 0))) dropped[r] = p;
  }
  for (int p = 0; p < kPhases; ++p) {
    en1[p] = true;
    en2[p] = true;
    for (int r = 0; r < kRails; ++r) if (p == dropped[r]) en2[p] = false;
  }
  for (int p = 0; p < kPhases; ++p) {
    tgt1[p] = phm_target(en1, d.in.map, p, period);
    tgt2[p] = phm_target(en2, d.in.map, p, period);
  }

  // Offsets are 0 while inactive and the target from activation on. The
  // second set is written with the second start, so the targets of the
  // first set are shown for five cycles before those of the second.
  // Both starts are placed so that a counter match of a phase falls inside
  // the settling cycles, at its new target in the first start and at the
  // target of the old set in the second.
  int last0 = 0;
  for (int p = 0; p < kPhases; ++p) if ((kRails > 1 ? d.in.map[p] : 0) == 0 && en2[p]) last0 = p;
  const int start1 = 2 * period + tgt1[1] - 3;
  const int stop = 3000, end = 5500;
  const int start2 = 4000 + (((tgt1[last0] - 3 - 4000) % period) + period) % period;
  while (d.now() < end) {
    int n = d.now();
    for (int r = 0; r < kRails; ++r) d.in.run[r] = (n >= start1 && n < stop) || n >= start2;
    for (int p = 0; p < kPhases; ++p) {
      d.in.active[p] = (n > start1 && n <= stop && en1[p]) || (n > start2 && en2[p]);
      if (!d.in.active[p]) d.in.offset[p] = 0;
      else if (n <= stop) d.in.offset[p] = tgt1[p];
      else d.in.offset[p] = n >= start2 + 1 + 5 ? tgt2[p] : tgt1[p];
    }
    d.cycle();
  }

  std::vector<std::string> err = d.b.errors;
  std::string fig = "starts at " + std::to_string(start1) + " and " + std::to_string(start2) + ", offsets";
  int together = 0;
  for (int pass = 0; pass < 2; ++pass) {
    const bool* en = pass ? en2 : en1;
    const int* tgt = pass ? tgt2 : tgt1;
    int act = (pass ? start2 : start1) + 1;
    std::vector<int> rises[kRails];
    for (int p = 0; p < kPhases; ++p) {
      if (pass == 0) fig += " " + std::to_string(tgt[p]);
      std::vector<Pulse> ps = d.b.pulses(p);
      int r = kRails > 1 ? d.in.map[p] : 0;
      int got = first_rise(ps, act);
      if (pass == 0 && got >= stop) got = -1;
      if (!en[p]) {
        if (got >= 0) err.push_back("phase " + std::to_string(p) + " pulsed at cycle " + std::to_string(got) + " while not enabled");
        continue;
      }
      int m = d.first_match(r, act + kSettle, tgt[p]);
      int want = m < 0 ? -1 : m + kPipe;
      if (got != want)
        err.push_back("start " + std::to_string(pass + 1) + " phase " + std::to_string(p) + " first rise at cycle " +
                      std::to_string(got) + ", expected " + std::to_string(want) + " (offset " + std::to_string(tgt[p]) + ")");
      rises[r].push_back(got);
    }
    for (int r = 0; r < kRails; ++r) {
      std::sort(rises[r].begin(), rises[r].end());
      for (size_t i = 1; i < rises[r].size(); ++i) if (rises[r][i] == rises[r][i - 1]) together++;
    }
  }
  if (together) err.push_back(std::to_string(together) + " first pulses rose together with another phase");
  size_t before = d.b.errors.size();
  for (int p = 0; p < kPhases; ++p) d.b.check_phase(p);
  for (size_t i = before; i < d.b.errors.size(); ++i) err.push_back(d.b.errors[i]);
  fig += ", first pulses together " + std::to_string(together);

  Result r;
  r.errors = err;
  add_sva_errors(r, sva_before);
  for (int p = 0; p < kPhases; ++p) r.pulses_total += static_cast<int>(d.b.pulses(p).size());
  report(test_name("start_interleave"), r, "", fig);
}

// A phase joins a running rail, ramps in diode emulation at its own target
void test_join_ramp(uint32_t seed) {
  const int sva_before = Verilated::threadContextp()->errorCount();
  Directed d(seed);
  const int period = 400, step = 8, join_at = 4000, end = 9000;
  bool en[kPhases], en_all[kPhases];
  int joiner[kRails];
  for (int r = 0; r < kRails; ++r) joiner[r] = -1;
  for (int p = 0; p < kPhases; ++p) {
    int r = kRails > 1 ? d.in.map[p] : 0;
    joiner[r] = p;
    en_all[p] = true;
  }
  for (int p = 0; p < kPhases; ++p) {
    en[p] = true;
    for (int r = 0; r < kRails; ++r) if (p == joiner[r]) en[p] = false;
  }
  int offsets[kPhases], tgt_old[kPhases], tgt_new[kPhases];
  for (int p = 0; p < kPhases; ++p) {
    tgt_old[p] = phm_target(en, d.in.map, p, period);
    tgt_new[p] = phm_target(en_all, d.in.map, p, period);
    offsets[p] = 0;
  }

  const int act = join_at + 1;

  // Phase 0 drops out for two cycles right after a period start of its own
  // and comes back, so its pending request belongs to the earlier activation
  int drop_at = -1;
  while (d.now() < end) {
    int n = d.now();
    if (drop_at < 0 && n >= 7000 && d.b.ready(d.in, 0) && d.b.rail[kRails > 1 ? d.in.map[0] : 0].count == d.b.off_cur[0] + 1)
      drop_at = n;
    for (int r = 0; r < kRails; ++r) d.in.run[r] = true;
    for (int p = 0; p < kPhases; ++p) {
      int r = kRails > 1 ? d.in.map[p] : 0;
      bool joins = p == joiner[r];
      d.in.active[p] = n >= 1 && (!joins || n >= act);
      if (p == 0 && drop_at >= 0 && n >= drop_at && n < drop_at + 2) d.in.active[p] = false;
      d.in.ramping[p] = joins && n >= act;
      d.in.scale[p] = d.in.ramping[p] ? 1 : 16;
      // Targets at the rail start, the joiner's own five cycles after it joins
      if (n == 1 && !joins) offsets[p] = tgt_old[p];
      if (joins) {
        if (n >= act + 5) offsets[p] = tgt_new[p];
      } else if (n >= act + 5 && d.count[r][n - 1] == 0) {
        int dlt = std::max(-step, std::min(step, tgt_new[p] - offsets[p]));
        offsets[p] += dlt;
      }
      d.in.offset[p] = offsets[p];
    }
    d.cycle();
  }

  std::vector<std::string> err = d.b.errors;
  std::string fig;
  for (int r = 0; r < kRails; ++r) {
    int p = joiner[r];
    std::vector<Pulse> ps = d.b.pulses(p);
    int got = first_rise(ps, 0);
    int m = d.first_match(r, act + kSettle, tgt_new[p]);
    int want = m < 0 ? -1 : m + kPipe;
    if (got != want)
      err.push_back("phase " + std::to_string(p) + " first rise at cycle " + std::to_string(got) + ", expected " +
                    std::to_string(want) + " (offset " + std::to_string(tgt_new[p]) + ")");
    int rises = 0;
    for (const Pulse& u : ps) {
      rises++;
      if (u.rise_cycle < 1 || !d.de[p][u.rise_cycle - 1]) {
        err.push_back("phase " + std::to_string(p) + " pulse at cycle " + std::to_string(u.rise_cycle) + " not in diode emulation");
        break;
      }
      int c = d.count[r][u.rise_cycle - kPipe];
      if (c != tgt_new[p]) {
        err.push_back("phase " + std::to_string(p) + " pulse at counter " + std::to_string(c) + ", offset " + std::to_string(tgt_new[p]));
        break;
      }
    }
    // Diode emulation: off between pulses, low only in the cycle after a fall
    const std::vector<Pins>& v = d.b.log[p].pins;
    for (int n = act + 2; n < static_cast<int>(v.size()); ++n)
      if (v[n].drive && !v[n].level && !v[n - 1].level) {
        err.push_back("phase " + std::to_string(p) + " driven low at cycle " + std::to_string(n) + " while ramping");
        break;
      }
    if (rises < 5) err.push_back("phase " + std::to_string(p) + " only " + std::to_string(rises) + " pulses after joining");
    char buf[160];
    std::snprintf(buf, sizeof buf, "%sphase %d offset %d, first rise %d cycles after activation, %d pulses", fig.empty() ? "" : "; ", p,
                  tgt_new[p], got - act, rises);
    fig += buf;
  }
  if (drop_at < 0) {
    err.push_back("phase 0 was not dropped");
  } else {
    int r0 = kRails > 1 ? d.in.map[0] : 0;
    int m = d.first_match(r0, drop_at + 2 + kSettle, tgt_new[0]);
    int want = m < 0 ? -1 : m + kPipe;
    int got = first_rise(d.b.pulses(0), drop_at);
    if (got != want)
      err.push_back("phase 0 first rise after coming back at cycle " + std::to_string(got) + ", expected " + std::to_string(want));
    fig += "; phase 0 dropped at cycle " + std::to_string(drop_at) + ", next rise " + std::to_string(got);
  }
  size_t before = d.b.errors.size();
  for (int p = 0; p < kPhases; ++p) d.b.check_phase(p);
  for (size_t i = before; i < d.b.errors.size(); ++i) err.push_back(d.b.errors[i]);

  Result r;
  r.errors = err;
  add_sva_errors(r, sva_before);
  for (int p = 0; p < kPhases; ++p) r.pulses_total += static_cast<int>(d.b.pulses(p).size());
  report(test_name("join_ramp"), r, "", fig);
}


// Rises of one phase, in order
std::vector<int> rises(const std::vector<Pulse>& ps) {
  std::vector<int> v;
  for (const Pulse& u : ps) v.push_back(u.rise_cycle);
  return v;
}

// Overcurrent event in flight: cut like a lost permission, once after the
// minimum on-time and once inside it
void test_oc_cut(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.cfg.min_on = 40 * 32;
  sc.ton_lo = sc.ton_hi = 200 * 512 + 16 * 9;  // 6409 fine steps, no sub-step fraction
  sc.single_phase = 0;
  sc.cycles = 8000;
  static int cut_at[2];
  static int rise_at[2];
  static int seen;
  seen = 0;
  cut_at[0] = cut_at[1] = rise_at[0] = rise_at[1] = -1;
  auto hook = [](Bench& b, Inputs& in, int n) {
    in.oc_cut[0] = false;
    const std::vector<Pins>& v = b.log[0].pins;
    // The pins of cycle n - 1 show the first high cycle of a pulse
    if (seen < 2 && n > 3000 && v.size() > 1 && v.back().level && !v[v.size() - 2].level) {
      rise_at[seen] = n - 1;
      cut_at[seen] = n - 1 + (seen == 0 ? 50 : 2);
      seen++;
    }
    for (int i = 0; i < 2; ++i)
      if (n == cut_at[i]) in.oc_cut[0] = true;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  const int64_t uncut = 6409;
  const int64_t min_on = 40 * 32;
  char fig[200] = "";
  for (int i = 0; i < 2 && e.empty(); ++i) {
    const Pulse* u = nullptr;
    for (const Pulse& q : r.pulses[0]) if (q.rise_cycle == rise_at[i]) u = &q;
    if (!u) { e = "no pulse at the cut"; break; }
    int64_t want = std::max<int64_t>(32LL * (cut_at[i] + 2), u->rise + min_on);
    if (u->fall != want)
      e = "cut " + std::to_string(i) + ": fall at " + std::to_string(u->fall) + ", expected " + std::to_string(want);
    std::snprintf(fig + std::strlen(fig), sizeof fig - std::strlen(fig), "%scut %d cycles into the pulse: on %.1f ps",
                  i ? ", " : "", cut_at[i] - rise_at[i], (u->fall - u->rise) * kFinePs);
  }
  // The pulses after the cuts are whole
  int whole = 0;
  for (const Pulse& q : r.pulses[0]) {
    if (q.rise_cycle <= rise_at[1]) continue;
    whole++;
    if (q.fall - q.rise != uncut && e.empty()) e = "pulse after the cuts of " + std::to_string(q.fall - q.rise) + " fine steps";
  }
  if (whole < 3 && e.empty()) e = "too few pulses after the cuts";
  // Strobe of each cut pulse: at the last high cycle, with the on-time at the rise
  for (int i = 0; i < 2 && e.empty(); ++i) {
    const Pulse* u = nullptr;
    for (const Pulse& q : r.pulses[0]) if (q.rise_cycle == rise_at[i]) u = &q;
    if (!u) break;
    int at = -1;
    for (int n = u->rise_cycle; n < u->fall_edge; ++n)
      if (r.pins0[n].strobe) at = n;
    int want_at = std::min(u->rise_cycle + strobe_offset(uncut), u->fall_edge - 1);
    if (at != want_at) e = "cut " + std::to_string(i) + ": strobe at " + std::to_string(at) + ", expected " + std::to_string(want_at);
    else if (r.pins0[at].strobe_ton != uncut * 16)
      e = "cut " + std::to_string(i) + ": strobe on-time " + std::to_string(r.pins0[at].strobe_ton) + ", expected " +
          std::to_string(uncut * 16);
  }
  report(test_name("oc_cut"), r, e, fig);
}

// Overcurrent event with no pulse in flight: the phase's next pulse is
// dropped, and every other pulse and period start is as without the event.
// The command has a sub-step fraction, so equal pulses after the skip show
// that the dither advanced for the dropped request.
void test_oc_skip(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 60 * 512 + 16 * 3 + 7;
  sc.cycles = 9000;
  static int ev_at[2];
  ev_at[0] = ev_at[1] = -1;
  auto hook = [](Bench&, Inputs& in, int n) {
    in.oc_cut[0] = n == ev_at[0];
    in.oc_cut[1] = n == ev_at[1];
  };
  Result a = run(sc, seed, hook);
  // Phase 0: 20 cycles after a fall. Phase 1: in the cycle that decides a rise.
  int drop0 = -1, drop1 = -1;
  for (const Pulse& u : a.pulses[0])
    if (u.rise_cycle > 4000) {
      for (const Pulse& w : a.pulses[0])
        if (w.rise_cycle > u.rise_cycle) { drop0 = w.rise_cycle; break; }
      ev_at[0] = u.fall_edge + 20;
      break;
    }
  for (const Pulse& u : a.pulses[1])
    if (u.rise_cycle > 5000) { drop1 = u.rise_cycle; ev_at[1] = u.rise_cycle - 1; break; }
  Result b = run(sc, seed, hook);
  std::string e;
  if (drop0 < 0 || drop1 < 0 || ev_at[0] >= drop0) e = "no pulse to skip";
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    std::vector<int> want = rises(a.pulses[p]);
    if (p == 0) want.erase(std::find(want.begin(), want.end(), drop0));
    if (p == 1) want.erase(std::find(want.begin(), want.end(), drop1));
    std::vector<int> got = rises(b.pulses[p]);
    if (got != want) { e = "phase " + std::to_string(p) + " rises differ from the run without the event"; break; }
    // Every remaining pulse is the same pulse
    size_t k = 0;
    for (const Pulse& u : a.pulses[p]) {
      if ((p == 0 && u.rise_cycle == drop0) || (p == 1 && u.rise_cycle == drop1)) continue;
      const Pulse& w = b.pulses[p][k++];
      if (w.fall != u.fall) { e = "phase " + std::to_string(p) + " pulse at " + std::to_string(u.rise_cycle) + " differs"; break; }
    }
    if (a.reqs[p].size() != b.reqs[p].size()) e = "period starts differ";
    for (size_t i = 0; i < a.reqs[p].size() && e.empty(); ++i)
      if (a.reqs[p][i].match != b.reqs[p][i].match) e = "period starts differ";
  }
  if (e.empty() && !a.errors.empty()) e = "run without the event: " + a.errors[0];
  char fig[160];
  std::snprintf(fig, sizeof fig, "phase 0 skipped the pulse at cycle %d, phase 1 the pulse at cycle %d", drop0, drop1);
  report(test_name("oc_skip"), b, e, fig);
}

// Overcurrent event while a rise waits for the minimum off-time: the waiting
// request is dropped, and the next period's pulse rises at its start
void test_oc_skip_min_off(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 200;
  sc.cfg.dmax = 1023;
  sc.cfg.min_off = 400;
  sc.ton_lo = sc.ton_hi = (196 * 32 + 31) * 16;
  sc.single_phase = 0;
  sc.cycles = 8000;
  static int ev_at;
  ev_at = -1;
  auto hook = [](Bench&, Inputs& in, int n) { in.oc_cut[0] = n == ev_at; };
  Result a = run(sc, seed, hook);
  // A late rise: its period started at the guard before it
  int late = -1, start = -1, next_start = -1;
  for (const Pulse& u : a.pulses[0]) {
    if (u.rise_cycle < 4000) continue;
    for (size_t i = 0; i + 1 < a.reqs[0].size(); ++i) {
      int s0 = a.reqs[0][i].match + kPipe, s1 = a.reqs[0][i + 1].match + kPipe;
      if (u.rise_cycle > s0 + 1 && u.rise_cycle < s1) { late = u.rise_cycle; start = s0; next_start = s1; }
    }
    if (late >= 0) break;
  }
  std::string e;
  if (late < 0) e = "no rise waiting for the minimum off-time";
  else ev_at = start + 1;
  Result b = run(sc, seed, hook);
  if (e.empty()) {
    int got = -1;
    for (const Pulse& u : b.pulses[0])
      if (u.rise_cycle > ev_at) { got = u.rise_cycle; break; }
    if (got != next_start)
      e = "first rise after the event at cycle " + std::to_string(got) + ", expected the next period start " +
          std::to_string(next_start);
  }
  char fig[160];
  std::snprintf(fig, sizeof fig, "rise waiting at cycle %d dropped by an event at cycle %d, next rise at %d", late,
                ev_at, next_start);
  report(test_name("oc_skip_min_off"), b, e, fig);
}

// Ramp scale over its whole range: the applied on-time of every request
// against the model's (T x s) >> 4 and the dither
void test_ramp_scale(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = 60 * 512;
  sc.ton_hi = 180 * 512;
  sc.trim_range = 2047;
  sc.cycles = 80000;
  auto hook = [](Bench& b, Inputs& in, int n) {
    if (n % 2000 != 0) return;
    for (int p = 0; p < kPhases; ++p) {
      in.ramping[p] = b.rng_() % 4 != 0;
      in.scale[p] = in.ramping[p] ? 8 + static_cast<int>(b.rng_() % 24) : 16;
    }
  };
  Result r = run(sc, seed, hook);
  double worst = 0;
  std::string e = dither_check(r, worst);
  char fig[160];
  std::snprintf(fig, sizeof fig, "scales 8 to 31, mean dither error %.5f fine steps per pulse", worst);
  report(test_name("ramp_scale"), r, e, fig);
}

// On-time at the rise and mode of every strobed pulse, with ramp-in, trim,
// modes and re-spacing
void test_strobe_outputs(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 300;
  sc.ton_lo = 10 * 512;
  sc.ton_hi = 280 * 512;
  sc.trim_range = 2047;
  sc.respace = true;
  sc.step = 20;
  sc.ramp = sc.de_toggle = true;
  sc.cycles = 60000;
  Result r = run(sc, seed);
  std::string e;
  if (r.strobes_checked < 500) e = "only " + std::to_string(r.strobes_checked) + " strobes checked";
  else if (r.strobes_de == 0 || r.strobes_de == r.strobes_checked) e = "strobes seen in one mode only";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d strobes checked, %d in diode emulation", r.strobes_checked, r.strobes_de);
  report(test_name("strobe_outputs"), r, e, fig);
}

// Period commits while the phases run, 200 to 600 cycles and back. The
// commands are 20% to 30% duty of the period they are scaled for, so a
// command latched in a period of the other length shows up as a pulse of
// the wrong size. Some commits land in a wrap cycle.
constexpr int kChangeAt[] = {12000, 24000, 36000, 48000};

bool change_in_wrap(int i) { return i % 2 == 1; }

void test_period_change(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 200;
  sc.ton_lo = 40 * 512;
  sc.ton_hi = 60 * 512;
  sc.cycles = 60000;
  static int changes[kRails];
  static int period_now[kRails];
  for (int r = 0; r < kRails; ++r) {
    changes[r] = 0;
    period_now[r] = 200;
  }
  auto hook = [](Bench& b, Inputs& in, int n) {
    // Commands of the latest taken period
    if (in.rec_valid) {
      int r = in.rec_rail;
      uint32_t frac = (in.rec_ton - 40 * 512) % (20 * 512);
      in.rec_ton = static_cast<uint32_t>(period_now[r] / 5 * 512) + frac * static_cast<uint32_t>(period_now[r]) / 200;
    }
    for (int r = 0; r < kRails; ++r) {
      if (changes[r] >= 4 || n < kChangeAt[changes[r]] + 1000 * r) continue;
      const SpecRail& s = b.rail[r];
      if (change_in_wrap(changes[r]) && s.count != s.per_cur - 1) continue;
      if (in.rec_valid && in.rec_rail != r) continue;
      period_now[r] = period_now[r] == 200 ? 600 : 200;
      in.cfg[r].period = period_now[r];
      in.rec_valid = true;
      in.rec_rail = r;
      in.rec_commit = true;
      in.rec_run = true;
      in.rec_ton = static_cast<uint32_t>(period_now[r] / 4 * 512);
      changes[r]++;
    }
  };
  Result r = run(sc, seed, hook);
  double worst = 0;
  std::string e = dither_check(r, worst);

  // Every pulse against the duty range of its own period
  int checked = 0, near_change = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const std::vector<Request>& rq = r.reqs[p];
    size_t k = 0;
    for (const Pulse& u : r.pulses[p]) {
      while (k + 1 < rq.size() && rq[k + 1].match + kPipe <= u.rise_cycle) k++;
      if (k >= rq.size() || rq[k].match + kPipe > u.rise_cycle) continue;
      int per = rq[k].period;
      int64_t on = u.fall - u.rise;
      int64_t lo = 32LL * per / 5, hi = 32LL * per * 3 / 10 + 1;
      if (on < lo || on > hi) {
        e = "phase " + std::to_string(p) + " pulse at cycle " + std::to_string(u.rise_cycle) + " of " +
            std::to_string(on) + " fine steps in a period of " + std::to_string(per) + " cycles, expected " +
            std::to_string(lo) + " to " + std::to_string(hi);
        break;
      }
      checked++;
      for (int i = 0; i < 4; ++i)
        if (rq[k].match >= kChangeAt[i] && rq[k].match < kChangeAt[i] + 1000 * kRails + 2400) near_change++;
    }
  }
  for (int q = 0; q < kRails; ++q)
    if (e.empty() && changes[q] != 4) e = "rail " + std::to_string(q) + " saw " + std::to_string(changes[q]) + " of 4 changes";
  if (e.empty() && near_change < 8 * kPhases) e = "only " + std::to_string(near_change) + " pulses near the changes";
  char fig[200];
  std::snprintf(fig, sizeof fig, "%d pulses in the range of their period, %d near a change", checked, near_change);
  report(test_name("period_change"), r, e, fig);
}


// Transient overlap and blanking. Every test compares each pulse with the
// guard model, and most also check the figures of the specification's
// rules by hand.

// Guard period of a phase that contains guard cycle n: its period start
const Request* guard_period(const std::vector<Request>& rq, int n) {
  const Request* best = nullptr;
  for (const Request& q : rq)
    if (q.len >= 5 && q.match + kPipe - 1 <= n) best = &q;
  return best;
}

int64_t duty_of(const Request& q) { return (static_cast<int64_t>(q.dmax) * q.len) >> 5; }

const Pulse* pulse_rising(const std::vector<Pulse>& ps, int edge) {
  for (const Pulse& u : ps)
    if (u.rise_cycle == edge) return &u;
  return nullptr;
}

// The example of the specification: an overlap after a normal pulse adds one
// pulse of the cap, which ends at the handback command's on-time or at once
// if it is past it; a normal pulse in flight when an overlap starts keeps its
// on-time and the overlap pulse follows it
void test_overlap_example(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 100 * 512;
  sc.single_phase = 0;
  sc.cycles = 8000;
  sc.model = true;
  static int s1, s2;
  s1 = s2 = -1;
  auto hook = [](Bench& b, Inputs& in, int n) {
    const std::vector<Pins>& v = b.log[0].pins;
    bool rose = v.size() > 1 && v.back().level && !v[v.size() - 2].level;
    if (rose && n - 1 > 3000 && s1 < 0) s1 = n - 1;
    if (rose && s1 >= 0 && n - 1 > s1 + 1000 && s2 < 0) s2 = n - 1;
    in.overlap[0] = (s1 >= 0 && n >= s1 + 150 && n < s1 + 190) || (s2 >= 0 && n >= s2 + 40 && n < s2 + 140);
    in.cap[0] = 4000;
    // Handback at S + 190, and the command of 2400 arrives in S + 199
    in.fill[0] = s1 >= 0 && n == s1 + 190;
    if (s1 >= 0 && n >= s1 + 190 && n < s1 + 199) in.rec_valid = false;
    if (s1 >= 0 && n == s1 + 199) {
      in.rec_valid = true;
      in.rec_rail = 0;
      in.rec_ton = 2400;
      in.rec_commit = false;
      in.rec_run = true;
    }
  };
  Result r = run(sc, seed, hook);
  std::string e;
  const std::vector<Pulse>& ps = r.pulses[0];
  const Pulse* a = pulse_rising(ps, s1);
  const Pulse* extra = pulse_rising(ps, s1 + 151);
  const Pulse* b2 = pulse_rising(ps, s2);
  const Pulse* extra2 = pulse_rising(ps, s2 + 104);
  if (!a || a->fall != 32LL * (s1 + 100)) e = "normal pulse before the overlap is not 3200";
  else if (!extra) e = "no overlap pulse at edge S + 151";
  else if (extra->fall_edge != s1 + 202 || extra->fall - extra->rise != 1632)
    e = "overlap pulse of " + std::to_string(extra->fall - extra->rise) + " falling at S + " +
        std::to_string(extra->fall_edge - s1) + ", expected 1632 at S + 202";
  else if (!b2 || b2->fall - b2->rise != 3200) e = "normal pulse in flight at the overlap start is not 3200";
  else if (!extra2 || extra2->fall - extra2->rise != 4000) e = "no overlap pulse of 4000 after the normal pulse";
  for (const Pulse& u : ps)
    if (e.empty() && u.rise_cycle > s1 + 151 && u.rise_cycle < s1 + 400)
      e = "second overlap pulse at cycle " + std::to_string(u.rise_cycle);
  char fig[160];
  std::snprintf(fig, sizeof fig, "overlap pulse ended at %" PRId64 ", overlap pulse after a normal one %" PRId64
                " guard units", extra ? extra->fall - extra->rise : -1, extra2 ? extra2->fall - extra2->rise : -1);
  report(test_name("overlap_example"), r, e, fig);
}

// A long overlap with an open cap: every period carries exactly its duty
// limit, as one pulse at the period start, and nothing rises after it
void test_overlap_duty_limit(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 300;
  sc.ton_lo = 80 * 512;
  sc.ton_hi = 100 * 512;
  sc.cycles = 16000;
  sc.model = true;
  auto hook = [](Bench&, Inputs& in, int n) {
    for (int r = 0; r < kRails; ++r) in.overlap[r] = n >= 8000 && n < 12000;
    for (int p = 0; p < kPhases; ++p) in.cap[p] = 65535;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  int full = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const std::vector<Request>& rq = r.reqs[p];
    for (size_t i = 1; i + 1 < rq.size() && e.empty(); ++i) {
      int g0 = rq[i].match + kPipe, g1 = rq[i + 1].match + kPipe;
      // The period before may end with an overlap pulse late in it
      if (rq[i - 1].match + kPipe - 1 < 8000 || g1 > 12000) continue;
      int64_t sum = 0;
      for (const Pulse& u : r.pulses[p]) {
        if (u.rise_cycle < g0 || u.rise_cycle >= g1) continue;
        if (u.rise_cycle != g0) e = "phase " + std::to_string(p) + " rose at cycle " + std::to_string(u.rise_cycle) + " after its period start " + std::to_string(g0);
        sum += u.fall - u.rise;
      }
      if (e.empty() && sum != duty_of(rq[i]))
        e = "phase " + std::to_string(p) + " period at " + std::to_string(g0) + " on " + std::to_string(sum) + ", limit " + std::to_string(duty_of(rq[i]));
      full++;
    }
  }
  if (e.empty() && full < 10 * kPhases) e = "only " + std::to_string(full) + " periods inside the overlap";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d periods at exactly the duty limit", full);
  report(test_name("overlap_duty_limit"), r, e, fig);
}

// A cap below the duty limit: one pulse per period of the cap in the
// overlap. Phase 1 has a cap below its normal on-time, which holds its
// normal pulses outside the overlap too.
void test_overlap_cap(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 80 * 512;
  sc.cycles = 16000;
  sc.model = true;
  auto hook = [](Bench&, Inputs& in, int n) {
    for (int r = 0; r < kRails; ++r) in.overlap[r] = n >= 8000 && n < 12000;
    for (int p = 0; p < kPhases; ++p) in.cap[p] = p == 1 ? 1000 : 3000 + 97 * p;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  int checked = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const std::vector<Request>& rq = r.reqs[p];
    for (size_t i = 1; i + 1 < rq.size() && e.empty(); ++i) {
      int g0 = rq[i].match + kPipe, g1 = rq[i + 1].match + kPipe;
      const bool inside = rq[i - 1].match + kPipe - 1 >= 8000 && g1 <= 12000;
      const bool before = g0 > 2000 && g1 < 7900;
      if (!inside && !(before && p == 1)) continue;
      int64_t want = inside ? (p == 1 ? 1000 : 3000 + 97 * p) : 1000;
      int count = 0;
      for (const Pulse& u : r.pulses[p]) {
        if (u.rise_cycle < g0 || u.rise_cycle >= g1) continue;
        count++;
        if (u.rise_cycle != g0 || u.fall - u.rise != want)
          e = "phase " + std::to_string(p) + " pulse at cycle " + std::to_string(u.rise_cycle) + " of " + std::to_string(u.fall - u.rise) + ", expected " + std::to_string(want) + " at " + std::to_string(g0);
      }
      if (e.empty() && count != 1) e = "phase " + std::to_string(p) + " has " + std::to_string(count) + " pulses in the period at " + std::to_string(g0);
      checked++;
    }
  }
  if (e.empty() && checked < 8 * kPhases) e = "only " + std::to_string(checked) + " periods checked";
  if (e.empty() && r.capped_cycles == 0) e = "pwm_capped never high";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d periods with one pulse of the cap, pwm_capped high in %d cycles", checked,
                r.capped_cycles);
  report(test_name("overlap_cap"), r, e, fig);
}

// Overlaps that hand back with pulses in flight: each overlap pulse ends at
// the handback command's on-time from its rise, or at once if it is past
// it, and never before its minimum on-time
void test_overlap_handback(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = 20 * 512;
  sc.ton_hi = 120 * 512;
  sc.cycles = 40000;
  sc.model = true;
  auto hook = [](Bench&, Inputs& in, int n) {
    const int at = n % 4000;
    for (int r = 0; r < kRails; ++r) {
      in.overlap[r] = at >= 2000 && at < 2000 + 60 + 23 * (n / 4000);
      in.fill[r] = at == 2000 + 60 + 23 * (n / 4000);
    }
    for (int p = 0; p < kPhases; ++p) in.cap[p] = 5000 + 13 * p;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  int ended = 0, past = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const PhaseLog& lg = r.logs[p];
    for (const Pulse& u : r.pulses[p]) {
      if (!lg.ovl[u.rise_cycle - 1]) continue;
      for (int n = u.rise_cycle; n < u.fall_edge; ++n) {
        if (!lg.hand[n] || lg.ovl[n]) continue;
        const int64_t soonest = std::max<int64_t>(32LL * (n + 2 - u.rise_cycle), sc.cfg.min_on);
        const int64_t want = std::max(soonest, lg.hand_on[n]);
        if (u.fall - u.rise > want)
          e = "phase " + std::to_string(p) + " overlap pulse at cycle " + std::to_string(u.rise_cycle) + " of " +
              std::to_string(u.fall - u.rise) + " after the handback command of " + std::to_string(lg.hand_on[n]);
        if (u.fall - u.rise == soonest && soonest > lg.hand_on[n]) past++;
        ended++;
        break;
      }
    }
  }
  if (e.empty() && (ended < 5 || past < 1)) e = "too few overlap pulses ended at the handback";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d overlap pulses ended at the handback command, %d of them at once", ended, past);
  report(test_name("overlap_handback"), r, e, fig);
}

// Blanking during pulses: cut as a lost permission, drive off, stage
// enabled, normal pulses back from the first period start after the blank
void test_blank(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.cfg.min_on = 40 * 32;
  sc.ton_lo = sc.ton_hi = 150 * 512 + 16 * 9;
  sc.cycles = 9000;
  sc.model = true;
  static const int kFrom = 6000, kTo = 6300;
  auto hook = [](Bench&, Inputs& in, int n) {
    for (int r = 0; r < kRails; ++r) in.blank[r] = n >= kFrom && n < kTo;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  int cuts = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const std::vector<Pulse>& ps = r.pulses[p];
    for (const Pulse& u : ps) {
      if (u.rise_cycle <= kFrom && u.fall_edge > kFrom + 1) {
        int64_t want = std::min<int64_t>(u.rise + 4809, std::max<int64_t>(32LL * (kFrom + 2), u.rise + 40 * 32));
        if (u.fall != want)
          e = "phase " + std::to_string(p) + " cut pulse falls at " + std::to_string(u.fall) + ", expected " + std::to_string(want);
        cuts++;
      }
      if (u.rise_cycle > kFrom && u.rise_cycle <= kTo)
        e = "phase " + std::to_string(p) + " rose at cycle " + std::to_string(u.rise_cycle) + " while blanked";
    }
    // First rise after the blank: the first period start from kTo, plus the pipeline
    int want_rise = -1;
    for (const Request& q : r.reqs[p])
      if (q.match >= kTo) { want_rise = q.match + kPipe; break; }
    int got = first_rise(ps, kTo);
    if (e.empty() && got != want_rise)
      e = "phase " + std::to_string(p) + " first rise after the blank at " + std::to_string(got) + ", expected " + std::to_string(want_rise);
    const PhaseLog& lg = r.logs[p];
    for (int n = kFrom + 2; n <= kTo && e.empty(); ++n) {
      if (!lg.pins[n].stage) e = "phase " + std::to_string(p) + " stage disabled in cycle " + std::to_string(n);
      if (lg.pins[n].drive && !lg.pins[n].level && !lg.pins[n - 1].level)
        e = "phase " + std::to_string(p) + " driven in cycle " + std::to_string(n) + " while blanked";
    }
  }
  if (e.empty() && !cuts) e = "no pulse in flight at the blank";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d pulses cut by the blank", cuts);
  report(test_name("blank"), r, e, fig);
}

// Blanking with the hold: the hold keeps every enabled phase driven low
void test_blank_hold(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 120 * 512;
  sc.cycles = 8000;
  sc.model = true;
  static const int kFrom = 5000, kTo = 5600;
  auto hook = [](Bench&, Inputs& in, int n) {
    for (int r = 0; r < kRails; ++r) {
      in.blank[r] = n >= kFrom && n < kTo;
      in.hold[r] = n >= kFrom + 100 && n < kTo - 100;
    }
  };
  Result r = run(sc, seed, hook);
  std::string e;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    const PhaseLog& lg = r.logs[p];
    for (int n = kFrom + 101; n <= kTo - 100 && e.empty(); ++n)
      if (!lg.pins[n].drive || lg.pins[n].level || !lg.pins[n].stage)
        e = "phase " + std::to_string(p) + " not held low in cycle " + std::to_string(n);
    for (int n = kFrom + 2; n <= kFrom + 100 && e.empty(); ++n)
      if (lg.pins[n].drive && !lg.pins[n].level && !lg.pins[n - 1].level)
        e = "phase " + std::to_string(p) + " driven in cycle " + std::to_string(n) + " while blanked without the hold";
  }
  report(test_name("blank_hold"), r, e, "hold over blanking on every phase");
}

// A phase fault during an overlap: the phase never rises while faulted,
// the others keep their overlap pulses
void test_overlap_fault(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 300;
  sc.ton_lo = sc.ton_hi = 70 * 512;
  sc.cycles = 10000;
  sc.model = true;
  static const int kFrom = 6000, kTo = 7500, kFault = 6400;
  auto hook = [](Bench&, Inputs& in, int n) {
    for (int r = 0; r < kRails; ++r) in.overlap[r] = n >= kFrom && n < kTo;
    for (int p = 0; p < kPhases; ++p) in.cap[p] = 9000;
    in.fault[1] = n >= kFault;
  };
  Result r = run(sc, seed, hook);
  std::string e;
  for (const Pulse& u : r.pulses[1])
    if (u.rise_cycle > kFault) e = "faulted phase 1 rose at cycle " + std::to_string(u.rise_cycle);
  int others = 0;
  for (const Pulse& u : r.pulses[0])
    if (u.rise_cycle > kFault && u.rise_cycle < kTo) others++;
  if (e.empty() && others < 3) e = "phase 0 had only " + std::to_string(others) + " pulses in the overlap";
  char fig[160];
  std::snprintf(fig, sizeof fig, "phase 0 pulsed %d times in the overlap after the fault", others);
  report(test_name("overlap_fault"), r, e, fig);
}

// Tracking and fast add. The last phase of each rail is tracked and
// inactive: it keeps its period starts at its offset without a pulse. It is
// made active in an overlap and rises at the next edge. Phase 0 is shed and
// added back outside an overlap, and pulses at its first period start from
// the add, without a settle.
void test_track_fast_add(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 60 * 512;
  sc.cycles = 12000;
  sc.model = true;
  static int last[kRails];
  static int add_at, shed0, back0;
  for (int r = 0; r < kRails; ++r) last[r] = -1;
  for (int p = 0; p < kPhases; ++p) last[kRails > 1 ? (p % 3 == 2 ? 1 : 0) : 0] = p;
  add_at = 7013;
  shed0 = 5000;
  back0 = -1;
  auto hook = [](Bench& b, Inputs& in, int n) {
    for (int p = 0; p < kPhases; ++p) {
      in.track[p] = true;
      in.cap[p] = 3000;
      for (int r = 0; r < kRails; ++r)
        if (p == last[r]) in.active[p] = n >= add_at;
    }
    for (int r = 0; r < kRails; ++r) in.overlap[r] = n >= add_at - 3 && n < add_at + 200;
    // Phase 0 back in a cycle two before one of its period starts
    int r0 = kRails > 1 ? in.map[0] : 0;
    const SpecRail& s0 = b.rail[r0];
    if (back0 < 0 && n > shed0 + 500 && (s0.count + 2) % s0.per_cur == b.off_cur[0]) back0 = n;
    in.active[0] = n < shed0 || (back0 >= 0 && n >= back0);
  };
  Result r = run(sc, seed, hook);
  std::string e;
  int rose_fast = 0;
  for (int rr = 0; rr < kRails && e.empty(); ++rr) {
    int p = last[rr];
    const std::vector<Pulse>& ps = r.pulses[p];
    for (const Pulse& u : ps)
      if (u.rise_cycle <= add_at) e = "tracked inactive phase " + std::to_string(p) + " rose at cycle " + std::to_string(u.rise_cycle);
    int starts = 0;
    for (const Request& q : r.reqs[p]) if (q.match < add_at) starts++;
    if (e.empty() && starts < 10) e = "tracked phase " + std::to_string(p) + " has only " + std::to_string(starts) + " period starts";
    const Request* q = guard_period(r.reqs[p], add_at);
    if (e.empty() && q) {
      int64_t room = 32LL * (q->match + kPipe + q->len - (add_at + 1));
      int64_t want = std::min<int64_t>(3000, std::min(duty_of(*q), room));
      const Pulse* u = pulse_rising(ps, add_at + 1);
      if (!u) e = "phase " + std::to_string(p) + " did not rise at edge " + std::to_string(add_at + 1);
      else if (u->fall - u->rise != want)
        e = "phase " + std::to_string(p) + " fast-add pulse of " + std::to_string(u->fall - u->rise) + ", expected " + std::to_string(want);
      else rose_fast++;
    }
  }
  if (e.empty()) {
    int want = -1;
    for (const Request& q : r.reqs[0]) if (q.match >= back0) { want = q.match + kPipe; break; }
    int got = first_rise(r.pulses[0], back0);
    if (back0 < 0 || got != want || want - kPipe != back0 + 2)
      e = "phase 0 back at cycle " + std::to_string(back0) + " first rise " + std::to_string(got) + ", expected " + std::to_string(want);
    for (const Pulse& u : r.pulses[0])
      if (e.empty() && u.rise_cycle > shed0 + 2 && u.rise_cycle < back0)
        e = "shed phase 0 rose at cycle " + std::to_string(u.rise_cycle);
  }
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d tracked phases rose one edge after the add, phase 0 back at %d", rose_fast, back0);
  report(test_name("track_fast_add"), r, e, fig);
}

// Random overlap, blanking, caps, tracking and activity on top of the
// random protection stream, every pulse against the model
void test_overlap_random(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 300;
  sc.cfg.min_on = 100;
  sc.cfg.min_off = 150;
  sc.ton_lo = 0;
  sc.ton_hi = 250 * 512;
  sc.trim_range = 2047;
  sc.respace = true;
  sc.step = 40;
  sc.faults = sc.shutdowns = sc.holds = sc.ramp = sc.de_toggle = true;
  sc.cycles = 120000;
  sc.model = true;
  static int events;
  events = 0;
  auto hook = [](Bench& b, Inputs& in, int n) {
    std::mt19937& g = b.rng_;
    for (int r = 0; r < kRails; ++r) {
      in.fill[r] = false;
      if (!in.overlap[r] && !in.blank[r]) {
        if (g() % 900 == 0) { in.overlap[r] = true; events++; }
        else if (g() % 1500 == 0) { in.blank[r] = true; events++; }
      } else if (g() % 120 == 0) {
        in.fill[r] = g() % 4 != 0;
        in.overlap[r] = in.blank[r] = false;
      }
    }
    for (int p = 0; p < kPhases; ++p) {
      if (g() % 50 == 0) in.cap[p] = static_cast<int>(g() % 12000);
      in.track[p] = p % 2 == 0 || (n / 7000) % 2 == 1;
      if (g() % 3000 == 0) in.active[p] = !in.active[p];
      if (g() % 4000 == 0) in.oc_cut[p] = true; else in.oc_cut[p] = false;
    }
  };
  Result r = run(sc, seed, hook);
  // Overlap rises, and overlap pulses in flight at a handback command
  int ov_rises = 0, handed = 0;
  for (int p = 0; p < kPhases; ++p) {
    const PhaseLog& lg = r.logs[p];
    for (const Pulse& u : r.pulses[p]) {
      if (!lg.ovl[u.rise_cycle - 1]) continue;
      ov_rises++;
      for (int n = u.rise_cycle; n < u.fall_edge; ++n)
        if (lg.hand[n] && !lg.ovl[n]) {
          handed++;
          break;
        }
    }
  }
  std::string e;
  if (events < 50 || ov_rises < 50 || handed < 5) e = "too few events, overlap rises or handbacks in flight";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d overlap and blanking events, %d overlap rises, %d pulses at a handback",
                events, ov_rises, handed);
  report(test_name("overlap_random"), r, e, fig);
}
}  // namespace

// A constant command below the minimum on-time: every pulse is exactly the
// minimum, the rail's decisions follow the deficit accumulator, and the
// pulses over the decisions carry the command. Trims do not enter.
void test_skip(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = sc.ton_hi = 757;  // 0.37 of the minimum on-time of 128
  sc.trim_range = 300;
  sc.cycles = 40000;
  sc.model = true;
  Result r = run(sc, seed);
  std::string e;
  const int64_t min_on = 128, min_cmd = 16 * min_on, ton = 757;
  int pulses = 0;
  for (int p = 0; p < kPhases && e.empty(); ++p) {
    for (const Pulse& u : r.pulses[p]) {
      pulses++;
      if (u.fall - u.rise != min_on)
        e = "phase " + std::to_string(p) + " pulse at cycle " + std::to_string(u.rise_cycle) + " of " +
            std::to_string(u.fall - u.rise) + " guard units, not the minimum on-time";
    }
    if (e.empty() && r.pulses[p].empty()) e = "phase " + std::to_string(p) + " never pulses";
  }
  // Decisions of each rail in the order they were taken (period start, then
  // phase index), with the pulses that rose from them
  int decisions_all = 0;
  for (int rail = 0; rail < kRails && e.empty(); ++rail) {
    struct Decision { int match, phase; bool rose; };
    std::vector<Decision> d;
    for (int p = 0; p < kPhases; ++p) {
      if ((kRails > 1 ? (p % 3 == 2 ? 1 : 0) : 0) != rail) continue;
      for (const Request& q : r.reqs[p]) {
        if (!q.skip_mode || q.match + kPipe + 2 >= sc.cycles) continue;
        bool rose = false;
        for (const Pulse& u : r.pulses[p])
          if (u.rise_cycle == q.match + kPipe) rose = true;
        d.push_back({q.match, p, rose});
      }
    }
    std::sort(d.begin(), d.end(), [](const Decision& a, const Decision& b) {
      return a.match != b.match ? a.match < b.match : a.phase < b.phase;
    });
    // The first decision after the start adds to half the minimum
    int64_t granted = 0;
    int last = -1;
    for (size_t i = 0; i < d.size() && e.empty(); ++i) {
      if (!d[i].rose) continue;
      granted++;
      const int64_t gap = static_cast<int64_t>(i) - last;
      if (last >= 0 && gap != min_cmd / ton && gap != min_cmd / ton + 1)
        e = "rail " + std::to_string(rail) + " pulses " + std::to_string(gap) + " decisions apart at cycle " +
            std::to_string(d[i].match);
      last = static_cast<int>(i);
    }
    const int64_t excess = granted * min_cmd - static_cast<int64_t>(d.size()) * ton;
    if (e.empty() && (excess <= 8 * min_on - min_cmd || excess > 8 * min_on))
      e = "rail " + std::to_string(rail) + " applied minus commanded " + std::to_string(excess) +
          " over " + std::to_string(d.size()) + " decisions";
    if (e.empty() && d.size() < 100) e = "only " + std::to_string(d.size()) + " decisions";
    decisions_all += static_cast<int>(d.size());
  }
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d decisions, %d pulses at the minimum on-time", decisions_all, pulses);
  report(test_name("skip"), r, e, fig);
}

// Commands around the minimum on-time with trims, ramp-in, re-spacing,
// faults and shutdowns, every pulse and skip report against the model
void test_skip_random(uint32_t seed) {
  Scenario sc;
  sc.cfg.period = 400;
  sc.ton_lo = 0;
  sc.ton_hi = 5000;
  sc.trim_range = 400;
  sc.respace = true;
  sc.ramp = true;
  sc.faults = true;
  sc.shutdowns = true;
  sc.cycles = 60000;
  sc.model = true;
  Result r = run(sc, seed);
  std::string e;
  int skip_mode = 0, granted = 0;
  for (int p = 0; p < kPhases; ++p)
    for (const Request& q : r.reqs[p]) {
      if (q.skip_mode) skip_mode++;
      if (q.skip_mode && q.granted) granted++;
    }
  if (skip_mode < 200 || granted < 50) e = "only " + std::to_string(skip_mode) + " skip decisions";
  char fig[160];
  std::snprintf(fig, sizeof fig, "%d periods below the minimum, %d of them pulsed", skip_mode, granted);
  report(test_name("skip_random"), r, e, fig);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // Checker failures are counted per test instead of stopping the run
  Verilated::threadContextp()->errorLimit(1 << 30);
  uint32_t seed = 20261220;
  for (int i = 1; i < argc; ++i)
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = static_cast<uint32_t>(std::strtoul(argv[i] + 7, nullptr, 0));
  std::printf("lvr_pwm testbench, %s build (%d rails, %d phases), seed %u\n", TB_BUILD, kRails, kPhases, seed);

  // Random on-time and trim with re-spacing: invariants and the dither sum
  {
    Scenario sc;
    sc.cfg.period = 400;
    sc.ton_lo = 8 * 512;
    sc.ton_hi = 300 * 512;
    sc.trim_range = 2047;
    sc.respace = false;
    sc.cycles = 80000;
    Result r = run(sc, seed + 1);
    double worst = 0;
    std::string e = dither_check(r, worst);
    char fig[160];
    std::snprintf(fig, sizeof fig, "mean dither error %.5f fine steps per pulse", worst);
    report(test_name("random_dither"), r, e, fig);
  }

  // Constant fractional command: mean applied on-time against the command
  {
    Scenario sc;
    sc.cfg.period = 200;
    sc.ton_lo = sc.ton_hi = 60 * 512 + 16 * 7 + 5;  // 60 cycles + 7/32 + 5/512
    sc.cycles = 60000;
    Result r = run(sc, seed + 2);
    std::string e;
    double worst = 0;
    double want = sc.ton_lo / 16.0;  // guard units
    for (int p = 0; p < kPhases; ++p) {
      const std::vector<Pulse>& ps = r.pulses[p];
      if (ps.size() < 256) { e = "too few pulses"; break; }
      int64_t sum = 0;
      for (const Pulse& u : ps) sum += u.fall - u.rise;
      double mean = static_cast<double>(sum) / ps.size();
      double err = std::abs(mean - want);
      worst = std::max(worst, err);
      // First-order dither: the running sum stays within one fine step
      if (err >= 1.0 / ps.size()) e = "phase " + std::to_string(p) + " mean " + std::to_string(mean) + " against " + std::to_string(want);
    }
    char fig[160];
    std::snprintf(fig, sizeof fig, "mean applied on-time error %.3f ps (tolerance 1/N fine step)", worst * kFinePs);
    report(test_name("dither_mean"), r, e, fig);
  }

  // Random stream with re-spacing, shutdown, hold, faults, ramp and modes
  {
    Scenario sc;
    sc.cfg.period = 300;
    sc.cfg.min_on = 100;
    sc.cfg.min_off = 150;
    sc.ton_lo = 0;
    sc.ton_hi = 290 * 512;
    sc.trim_range = 2047;
    sc.respace = true;
    sc.step = 40;
    sc.faults = sc.shutdowns = sc.holds = sc.ramp = sc.de_toggle = true;
    sc.cycles = 120000;
    Result r = run(sc, seed + 3);
    char fig[160];
    std::snprintf(fig, sizeof fig, "%d shortened periods", r.short_periods);
    report(test_name("random_guard"), r, r.short_periods ? "" : "no shortened period was produced", fig);
  }

  // A command above maximum duty is cut to the period's limit
  {
    Scenario sc;
    sc.cfg.period = 250;
    sc.cfg.dmax = 900;
    sc.ton_lo = sc.ton_hi = 249 * 512;
    sc.cycles = 20000;
    Result r = run(sc, seed + 4);
    std::string e;
    int64_t limit = (900LL * 250) >> 5;
    int checked = 0;
    for (int p = 0; p < kPhases && e.empty(); ++p)
      for (const Pulse& u : r.pulses[p]) {
        if (u.rise_cycle < 2000) continue;
        checked++;
        if (u.fall - u.rise != limit) { e = "pulse of " + std::to_string(u.fall - u.rise) + " against limit " + std::to_string(limit); break; }
      }
    if (!checked) e = "no pulse checked";
    char fig[160];
    std::snprintf(fig, sizeof fig, "limit %" PRId64 " fine steps (%.1f ps) on %d pulses", limit, limit * kFinePs, checked);
    report(test_name("max_duty"), r, e, fig);
  }

  // Re-spacing that shortens periods, with commands near maximum duty
  {
    Scenario sc;
    sc.cfg.period = 200;
    sc.cfg.dmax = 922;
    sc.ton_lo = 170 * 512;
    sc.ton_hi = 199 * 512;
    sc.respace = true;
    sc.step = 60;
    sc.cycles = 60000;
    Result r = run(sc, seed + 5);
    // Count pulses cut below the full-period limit in shortened periods
    int cut = 0;
    for (int p = 0; p < kPhases; ++p) {
      const std::vector<Request>& rq = r.reqs[p];
      for (size_t i = 0; i + 1 < rq.size(); ++i) {
        int len = rq[i + 1].match - rq[i].match;
        if (len >= 200) continue;
        int64_t a = 32LL * (rq[i].match + kPipe), b2 = 32LL * (rq[i + 1].match + kPipe);
        for (const Pulse& u : r.pulses[p])
          if (u.rise >= a && u.rise < b2 && u.fall - u.rise <= ((922LL * len) >> 5)) cut++;
      }
    }
    char fig[160];
    std::snprintf(fig, sizeof fig, "%d shortened periods, %d pulses inside their shortened limit", r.short_periods, cut);
    report(test_name("respace_short"), r, (r.short_periods && cut) ? "" : "no shortened period with a pulse", fig);
  }

  // Shutdown two cycles into a pulse shorter than the minimum on-time
  {
    Scenario sc;
    sc.cfg.period = 400;
    sc.cfg.min_on = 40 * 32;
    sc.ton_lo = sc.ton_hi = 60 * 512;
    sc.single_phase = 0;
    sc.cycles = 6000;
    static int rise_seen;
    static int shut_at;
    rise_seen = -1;
    shut_at = -1;
    auto hook = [](Bench& b, Inputs& in, int n) {
      const std::vector<Pins>& v = b.log[0].pins;
      if (shut_at < 0 && n > 3000 && !v.empty() && v.back().level && v.size() > 1 && !v[v.size() - 2].level)
        rise_seen = n;
      if (shut_at < 0 && rise_seen >= 0 && n == rise_seen + 2) shut_at = n;
      if (shut_at >= 0) in.shutdown[0] = true;
    };
    Result r = run(sc, seed + 6, hook);
    std::string e;
    int64_t on_cut = -1;
    const Pulse* last = nullptr;
    for (const Pulse& u : r.pulses[0]) if (u.rise_cycle <= rise_seen + 1 && u.rise_cycle >= rise_seen - 1) last = &u;
    if (!last) e = "no pulse at the shutdown";
    else {
      on_cut = last->fall - last->rise;
      if (on_cut != 40 * 32) e = "pulse of " + std::to_string(on_cut) + " fine steps, expected the minimum 1280";
      for (const Pulse& u : r.pulses[0]) if (u.rise > last->rise) e = "pulse after shutdown";
    }
    char fig[160];
    std::snprintf(fig, sizeof fig, "shutdown at cycle %d, cut pulse %.1f ps", shut_at, on_cut * kFinePs);
    report(test_name("shutdown_min_on"), r, e, fig);
  }

  // Shutdown in a long pulse: the level falls two edges later
  {
    Scenario sc;
    sc.cfg.period = 400;
    sc.ton_lo = sc.ton_hi = 200 * 512 + 16 * 9;
    sc.single_phase = 0;
    sc.cycles = 6000;
    static int rise_seen;
    static int shut_at;
    rise_seen = -1;
    shut_at = -1;
    auto hook = [](Bench& b, Inputs& in, int n) {
      const std::vector<Pins>& v = b.log[0].pins;
      if (shut_at < 0 && n > 3000 && v.size() > 1 && v.back().level && !v[v.size() - 2].level) rise_seen = n;
      if (shut_at < 0 && rise_seen >= 0 && n == rise_seen + 50) shut_at = n;
      if (shut_at >= 0) in.shutdown[0] = true;
    };
    Result r = run(sc, seed + 7, hook);
    std::string e;
    int64_t fall = -1;
    for (const Pulse& u : r.pulses[0]) if (u.rise_cycle <= shut_at && u.fall_edge >= shut_at) fall = u.fall;
    if (fall != 32LL * (shut_at + 2)) e = "fall at " + std::to_string(fall) + ", expected " + std::to_string(32LL * (shut_at + 2));
    char fig[160];
    std::snprintf(fig, sizeof fig, "shutdown in cycle %d, high side off %.1f ps after the edge ending it", shut_at,
                  (fall - 32.0 * (shut_at + 1)) * kFinePs);
    report(test_name("shutdown_latency"), r, e, fig);
  }

  // New period and limits by commit, then a stall of the on-time records
  {
    Scenario sc;
    sc.cfg.period = 400;
    sc.ton_lo = 20 * 512;
    sc.ton_hi = 300 * 512;
    sc.trim_range = 500;
    sc.cycles = 60000;
    static int stale_cycles;
    stale_cycles = 0;
    auto hook = [](Bench& b, Inputs& in, int n) {
      if (n >= 20000 && n < 20016) {
        for (int r = 0; r < kRails; ++r) {
          in.cfg[r].period = 250;
          in.cfg[r].min_on = 200;
          in.cfg[r].min_off = 64;
          in.cfg[r].dmax = 800;
          in.cfg[r].stale = 2;
        }
        in.rec_commit = in.rec_valid;
      }
      if (n >= 40000 && n < 40600) in.rec_valid = false;
      if (get_bits(b.dut.pwm_stale, 0, 1)) stale_cycles++;
    };
    Result r = run(sc, seed + 9, hook);
    std::string e;
    int late = 0;
    for (int p = 0; p < kPhases; ++p)
      for (const Pulse& u : r.pulses[p])
        if (u.rise_cycle > 40000 + 34 && u.rise_cycle < 40600) late++;
    if (stale_cycles < 500) e = "rail 0 stale for only " + std::to_string(stale_cycles) + " cycles";
    if (late) e = std::to_string(late) + " pulses started on a stale command";
    char fig[160];
    std::snprintf(fig, sizeof fig, "rail 0 stale for %d cycles", stale_cycles);
    report(test_name("commit_stall"), r, e, fig);
  }

  // Reset in mid-traffic, with a flagged record in the first cycle after it
  {
    Scenario sc;
    sc.cfg.period = 300;
    sc.ton_lo = 20 * 512;
    sc.ton_hi = 250 * 512;
    sc.cycles = 40000;
    static int resets;
    resets = 0;
    auto hook = [](Bench& b, Inputs& in, int n) {
      if (n == 15007 || n == 27301) {
        b.reset_mid(in);
        resets++;
        in.rec_valid = true;
        in.rec_rail = 0;
        in.rec_commit = true;
        in.rec_ton = 100 * 512;
      }
    };
    Result r = run(sc, seed + 10, hook);
    char fig[160];
    std::snprintf(fig, sizeof fig, "%d resets, %d pulses after the last", resets, r.pulses_total);
    report(test_name("reset_mid"), r, resets == 2 && r.pulses_total > 0 ? "" : "resets not applied", fig);
  }

  // Minimum off-time after a fall with fine code 31
  {
    Scenario sc;
    sc.cfg.period = 200;
    sc.cfg.dmax = 1023;
    sc.cfg.min_off = 128;
    sc.ton_lo = sc.ton_hi = (196 * 32 + 31) * 16;
    sc.cycles = 30000;
    // Drop the command for a while every 3000 cycles, so that the wait
    // after a code-31 fall is seen again and again
    auto hook = [](Bench&, Inputs& in, int n) {
      if (in.rec_valid && n % 3000 > 2400) in.rec_ton = 50 * 512;
    };
    Result r = run(sc, seed + 8, hook);
    std::string e;
    int64_t worst = 1 << 30;
    int code31 = 0;
    for (int p = 0; p < kPhases; ++p) {
      const std::vector<Pulse>& ps = r.pulses[p];
      for (size_t i = 1; i < ps.size(); ++i) {
        worst = std::min(worst, ps[i].rise - ps[i - 1].fall);
        if ((ps[i - 1].fall & 31) == 31 && ps[i].rise - ps[i - 1].fall < 160) code31++;
      }
    }
    if (!code31) e = "no fall with fine code 31 followed by a waiting rise";
    char fig[160];
    std::snprintf(fig, sizeof fig, "%d falls at code 31, shortest off-time %.1f ps (minimum %.1f ps)", code31,
                  worst * kFinePs, 128 * kFinePs);
    report(test_name("min_off_fine31"), r, e, fig);
  }

  // First pulses of a start and of a join at the phase manager's offsets
  test_start_interleave(seed + 11);
  test_join_ramp(seed + 12);

  // Overcurrent cut and skip, strobe outputs
  test_oc_cut(seed + 13);
  test_oc_skip(seed + 14);
  test_oc_skip_min_off(seed + 15);
  test_strobe_outputs(seed + 16);
  test_ramp_scale(seed + 17);
  test_period_change(seed + 18);

  // Transient overlap and blanking, tracking and fast add
  test_overlap_example(seed + 19);
  test_overlap_duty_limit(seed + 20);
  test_overlap_cap(seed + 21);
  test_overlap_handback(seed + 22);
  test_blank(seed + 23);
  test_blank_hold(seed + 24);
  test_overlap_fault(seed + 25);
  test_track_fast_add(seed + 26);
  test_overlap_random(seed + 27);

  // Pulse skipping below the minimum on-time
  test_skip(seed + 28);
  test_skip_random(seed + 29);

  return 0;
}
