// lvr_ff on-time, scale, commit and ceiling tests
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vlvr_ff.h"
#include "ff_ref.h"
#include "verilated.h"

namespace {

const int kRails = 2;
const int kCfgW = 68;
const int kRecordLatency = 3;
const int kVinDelay = 16;
const int kCommitDelay = 10;
const unsigned kCeilingDelay = 9;  // a new Vin or DMAX reaches the ceiling within 9 cycles
const int kDroopDelay = 18 * (kRails + 1);  // a filter change reaches ff_droop within this
const unsigned kSeed = 1;
const long kWatchdog = 200000;

struct Cfg {
  unsigned en = 1;
  uint64_t recip = 0x6D3A0;
  unsigned period = 400;
  unsigned dmax = 922;
  unsigned filt = 4;
  unsigned ll_r = 0;
  unsigned ll_filt = 4;
};

struct Expect {
  long issued;
  long due;
  unsigned rail, commit, swap, run;
  // t_on may be either value while a new Vin settles
  uint64_t ton_a, ton_b;
};

class Bench {
 public:
  Bench() : rng_(kSeed) {
    dut_.clk = 0;
    dut_.rst_n = 0;
    idle_inputs();
    apply_cfg();
    dut_.eval();
    step_clock();
    dut_.rst_n = 1;
    dut_.eval();
    for (int r = 0; r < kRails; r++) {
      filter_[r].reset(bus_[r].filt);
      act_[r] = bus_[r];
    }
  }

  ~Bench() { dut_.final(); }

  std::mt19937& rng() { return rng_; }
  uint32_t draw() { return rng_(); }
  long cycle() const { return cycle_; }

  void begin(const std::string& name) {
    name_ = name;
    fail_.clear();
    start_ = cycle_;
  }

  void fail(const std::string& why) {
    if (fail_.empty()) fail_ = why;
  }

  void end() {
    drain();
    if (fail_.empty())
      std::printf("RESULT %s PASS\n", name_.c_str());
    else
      std::printf("RESULT %s FAIL %s\n", name_.c_str(), fail_.c_str());
  }

  // Reset in mid-traffic: whatever is in flight is dropped
  void reset() {
    dut_.rst_n = 0;
    dut_.eval();
    apply_cfg();
    step_clock();
    cycle_++;
    dut_.rst_n = 1;
    dut_.eval();
    expect_.clear();
    for (int r = 0; r < kRails; r++) {
      act_[r] = bus_[r];
      filter_[r].reset(bus_[r].filt);
      vin_code_[r] = 0;
      vin_old_[r] = 0;
      vin_cycle_[r] = -100;
      vin_seen_[r] = false;
      ll_[r].clear();
      ll_run_[r] = false;
      total_[r] = 0;
    }
  }

  bool valid_out() const { return dut_.ff_valid; }
  uint64_t vin_out(int rail) const { return wide_bits(dut_.ff_vin, rail * 12, 12); }

  // Bus values change at the next tick
  void set_cfg(int rail, const Cfg& cfg) { bus_[rail] = cfg; }
  const Cfg& active(int rail) const { return act_[rail]; }

  void vin(int rail, unsigned code) {
    dut_.vadc_ok = 1;
    dut_.vadc_chan = rail;
    dut_.vadc_data = code;
    vin_next_rail_ = rail;
    vin_next_code_ = code;
    vin_pending_ = true;
  }

  // Fill port pulse for this cycle
  void fill(int rail, unsigned value) {
    dut_.nlt_fill |= 1u << rail;
    put_u(rail, value);
    fill_pending_[rail] = true;
    fill_value_[rail] = value;
  }

  // Rail total from lvr_isn: the pulse is in this cycle and the value shows
  // from the next one, when the filter takes it
  void total(int rail, int64_t value) {
    dut_.isn_total_valid |= 1u << rail;
    total_next_[rail] = value;
    total_pending_[rail] = true;
  }

  uint64_t droop(int rail) const { return wide_bits(dut_.ff_droop, rail * 18, 18); }
  int64_t expected_droop(int rail) const { return ffref::LoadLine::droop(ll_[rail].current(), act_[rail].ll_r); }
  int64_t filtered_current(int rail) const { return ll_[rail].current(); }

  // Queue a compensator record for this cycle with the expected on-time
  void record(int rail, unsigned u, bool commit, bool swap, bool run, bool start = false, unsigned preset = 0) {
    dut_.comp_valid = 1;
    dut_.comp_rail = rail;
    dut_.comp_u = u;
    dut_.comp_commit = commit;
    dut_.comp_swap = swap;
    dut_.comp_run = run;
    dut_.comp_start = start;
    // a conduction-mode fill is lvr_comp's, which this bench does not model
    dut_.comp_fill = 0;
    dut_.comp_preset = preset;
    // lvr_comp sends one rail's records at least 12 cycles apart; the
    // command filter needs two
    if (cycle_ - last_record_[rail] < 2) fail("bench error: records of one rail in consecutive cycles");
    last_record_[rail] = cycle_;
    if (commit) act_[rail] = bus_[rail];
    ll_run_next_[rail] = run;
    ll_hit_[rail] = true;
    const uint64_t uf = filter_[rail].step(u, run, commit, act_[rail].filt, start, preset);
    last_filt_u_ = uf;
    const uint64_t a = expected_ton(rail, uf, vin_code_[rail]);
    uint64_t b = a;
    if (cycle_ - vin_cycle_[rail] < kVinDelay) b = expected_ton(rail, uf, vin_old_[rail]);
    expect_.push_back({cycle_, cycle_ + kRecordLatency - 1, unsigned(rail), commit, swap, run, a, b});
  }

  uint64_t expected_ton(int rail, unsigned u, unsigned code) const {
    const Cfg& c = act_[rail];
    const uint64_t r = c.en ? (vin_seen_[rail] ? ffref::recip(code) : 0) : c.recip;
    return ffref::ton(u, ffref::scale(c.period, r));
  }

  void tick() {
    apply_cfg();
    dut_.eval();
    if (dut_.comp_valid && dut_.ff_filt_u != last_filt_u_) {
      char buf[120];
      std::snprintf(buf, sizeof buf, "ff_filt_u %u, expected %llu at cycle %ld", unsigned(dut_.ff_filt_u),
                    (unsigned long long)last_filt_u_, cycle_);
      fail(buf);
    }
    step_clock();
    for (int r = 0; r < kRails; r++) {
      // Filter step at the edge that ends the cycle after the pulse
      if (ll_take_[r] && ll_run_[r]) ll_[r].take(total_[r], ll_filt_[r]);
      if (!ll_run_[r]) ll_[r].clear();
      ll_take_[r] = false;
      if (total_pending_[r]) {
        ll_take_[r] = true;
        total_[r] = total_next_[r];
        total_pending_[r] = false;
      }
      ll_filt_[r] = act_[r].ll_filt;
      if (ll_hit_[r]) ll_run_[r] = ll_run_next_[r];
      ll_hit_[r] = false;
    }
    for (int r = 0; r < kRails; r++)
      if (fill_pending_[r]) {
        filter_[r].fill(fill_value_[r]);
        fill_pending_[r] = false;
      }
    if (vin_pending_) {
      vin_old_[vin_next_rail_] = vin_code_[vin_next_rail_];
      vin_code_[vin_next_rail_] = vin_next_code_;
      vin_cycle_[vin_next_rail_] = cycle_;
      vin_seen_[vin_next_rail_] = true;
      vin_pending_ = false;
    }
    cycle_++;
    idle_inputs();
    check_outputs();
  }

  void ticks(int n) {
    for (int i = 0; i < n; i++) tick();
  }

  uint64_t ceiling(int rail) const { return (wide_bits(dut_.ff_ceiling, rail * 18, 18)); }

  void drain() {
    long limit = cycle_ + 16;
    while (!expect_.empty() && cycle_ < limit) tick();
    if (!expect_.empty()) fail("watchdog: on-time record missing");
    expect_.clear();
    if (cycle_ - start_ > kWatchdog) fail("watchdog: test ran too long");
  }

  long measured_latency() const { return measured_latency_; }

 private:
  static uint64_t wide_bits(const uint32_t* words, int lsb, int width) {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      v |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return v;
  }
  static uint64_t wide_bits(const VlWide<3>& w, int lsb, int width) { return wide_bits(w.data(), lsb, width); }
  static uint64_t wide_bits(uint64_t w, int lsb, int width) {
    return (w >> lsb) & ((uint64_t(1) << width) - 1);
  }

  void set_bits(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      uint32_t& word = dut_.reg_cfg_ff[bit / 32];
      const uint32_t mask = uint32_t(1) << (bit % 32);
      word = ((value >> i) & 1) ? (word | mask) : (word & ~mask);
    }
  }

  void apply_cfg() {
    for (int r = 0; r < kRails; r++) {
      const int base = r * kCfgW;
      set_bits(base + 0, 1, bus_[r].en);
      set_bits(base + 1, 23, bus_[r].recip);
      set_bits(base + 24, 11, bus_[r].period);
      set_bits(base + 35, 10, bus_[r].dmax);
      set_bits(base + 45, 3, bus_[r].filt);
      set_bits(base + 48, 16, bus_[r].ll_r);
      set_bits(base + 64, 4, bus_[r].ll_filt);
    }
    uint64_t totals = 0;
    for (int r = 0; r < kRails; r++) totals |= (uint64_t(total_[r]) & 0xFFFFF) << (20 * r);
    dut_.isn_total = totals;
  }

  void put_u(int rail, unsigned value) {
    for (int i = 0; i < 18; i++) {
      const int bit = rail * 18 + i;
      const uint64_t mask = uint64_t(1) << bit;
      dut_.nlt_fill_u = ((value >> i) & 1) ? (dut_.nlt_fill_u | mask) : (dut_.nlt_fill_u & ~mask);
    }
  }

  void idle_inputs() {
    dut_.vadc_ok = 0;
    dut_.comp_valid = 0;
    dut_.comp_commit = 0;
    dut_.comp_swap = 0;
    dut_.comp_run = 0;
    dut_.comp_u = 0;
    dut_.comp_start = 0;
    dut_.comp_fill = 0;
    dut_.comp_preset = 0;
    dut_.nlt_fill = 0;
    dut_.nlt_fill_u = 0;
    dut_.isn_total_valid = 0;
  }

  void step_clock() {
    dut_.clk = 1;
    dut_.eval();
    dut_.clk = 0;
    dut_.eval();
  }

  void check_outputs() {
    const long now = cycle_ - 1;
    const bool want = !expect_.empty() && expect_.front().due == now;
    if (dut_.ff_valid != want) {
      fail("ff_valid " + std::to_string(dut_.ff_valid) + " at cycle " + std::to_string(now));
      if (!want) return;
    }
    if (!want) return;
    const Expect e = expect_.front();
    expect_.pop_front();
    measured_latency_ = now + 1 - e.issued;
    const uint64_t got = dut_.ff_ton;
    if (dut_.ff_rail != e.rail || dut_.ff_commit != e.commit || dut_.ff_swap != e.swap || dut_.ff_run != e.run) {
      fail("record flags changed at cycle " + std::to_string(now));
    }
    if (got != e.ton_a && got != e.ton_b) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "rail %u t_on %llu, expected %llu (or %llu) at cycle %ld", e.rail,
                    (unsigned long long)got, (unsigned long long)e.ton_a, (unsigned long long)e.ton_b, now);
      fail(buf);
    }
  }

  Vlvr_ff dut_;
  std::mt19937 rng_;
  long cycle_ = 0;
  long start_ = 0;
  std::string name_;
  std::string fail_;
  Cfg bus_[kRails];
  Cfg act_[kRails];
  unsigned vin_code_[kRails] = {0, 0};
  unsigned vin_old_[kRails] = {0, 0};
  long vin_cycle_[kRails] = {-100, -100};
  bool vin_seen_[kRails] = {false, false};
  bool vin_pending_ = false;
  int vin_next_rail_ = 0;
  unsigned vin_next_code_ = 0;
  std::deque<Expect> expect_;
  long measured_latency_ = -1;
  ffref::Filter filter_[kRails];
  bool fill_pending_[kRails] = {false, false};
  unsigned fill_value_[kRails] = {0, 0};
  uint64_t last_filt_u_ = 0;
  long last_record_[kRails] = {-10, -10};
  ffref::LoadLine ll_[kRails];
  bool ll_run_[kRails] = {false, false};
  bool ll_run_next_[kRails] = {false, false};
  bool ll_hit_[kRails] = {false, false};
  bool ll_take_[kRails] = {false, false};
  unsigned ll_filt_[kRails] = {4, 4};
  int64_t total_[kRails] = {0, 0};
  int64_t total_next_[kRails] = {0, 0};
  bool total_pending_[kRails] = {false, false};
};

std::vector<unsigned> u_values(std::mt19937& rng) {
  std::vector<unsigned> u = {0, 1, 2, 3, 255, 4096, 1u << 17, (1u << 18) - 1};
  for (int i = 0; i < 24; i++) u.push_back(rng() & 0x3FFFF);
  return u;
}

// Commit new values the way lvr_comp does: bus first, flagged record later
void commit(Bench& b, int rail, const Cfg& cfg, unsigned u) {
  b.set_cfg(rail, cfg);
  b.ticks(kCommitDelay);
  b.record(rail, u, true, false, true);
  b.ticks(2);
}

void test_ceiling_before_vin(Bench& b) {
  b.begin("ff_ceiling_before_vin");
  for (int i = 0; i < 64; i++) {
    b.tick();
    for (int r = 0; r < kRails; r++)
      if (b.ceiling(r) != 0) b.fail("ceiling nonzero before the first Vin sample");
  }
  b.end();
}

void test_ton_sweep(Bench& b) {
  b.begin("ff_ton_sweep");
  const unsigned vins[] = {0, 100, 255, 256, 257, 511, 1000, 2047, 2048, 2400, 3000, 4095};
  const unsigned periods[] = {0, 100, 200, 333, 400, 1000, 1333, 2047};
  int records = 0;
  for (unsigned v : vins) {
    for (int r = 0; r < kRails; r++) b.vin(r, (v + 37 * r) & 0xFFF), b.tick();
    b.ticks(kVinDelay);
    for (unsigned p : periods) {
      for (int r = 0; r < kRails; r++) {
        Cfg c;
        c.period = r ? (p > 200 ? p - 1 : p) : p;
        commit(b, r, c, b.draw() & 0x3FFFF);
        records++;
      }
      // Back to back, rails interleaved
      for (unsigned u : u_values(b.rng())) {
        for (int r = 0; r < kRails; r++) {
          b.record(r, u, false, b.draw() & 1, b.draw() & 1);
          b.tick();
          records++;
        }
      }
    }
  }
  b.end();
  std::printf("ff_ton_sweep: %d records, %zu Vin codes x %zu periods, record latency %ld cycles\n", records,
              sizeof vins / sizeof vins[0], sizeof periods / sizeof periods[0], b.measured_latency());
}

void test_ton_disabled(Bench& b) {
  b.begin("ff_ton_disabled");
  const uint64_t recips[] = {0, 1, 0x6D3A0, 0x100000, 0x3FFFFF, 0x7FFFFF};
  const unsigned periods[] = {100, 200, 400, 1333, 2047};
  for (uint64_t rv : recips) {
    for (unsigned p : periods) {
      Cfg c;
      c.en = 0;
      c.recip = rv;
      c.period = p;
      commit(b, 0, c, b.draw() & 0x3FFFF);
      for (unsigned u : u_values(b.rng())) {
        b.record(0, u, false, false, true);
        b.ticks(2);
      }
    }
  }
  Cfg on;
  commit(b, 0, on, 0);
  b.end();
}

void test_commit_switch(Bench& b) {
  b.begin("ff_commit_switch");
  b.vin(0, 2400);
  b.tick();
  b.vin(1, 2300);
  b.tick();
  b.ticks(kVinDelay);
  Cfg old0, old1;
  old0.period = 400;
  old1.period = 500;
  commit(b, 0, old0, 1000);
  commit(b, 1, old1, 1000);
  b.ticks(4);

  // New period and enable on the bus, records of both rails in between
  for (int round = 0; round < 4; round++) {
    Cfg next;
    next.period = round & 1 ? 400 : 1200;
    next.en = round < 2;
    next.recip = 0x50000 + round;
    b.set_cfg(0, next);
    for (int i = 0; i < kCommitDelay; i++) {
      const int rail = i & 1;
      b.record(rail, 100000 + i, false, false, true);
      b.tick();
    }
    b.record(0, 123456, true, true, true);
    b.ticks(2);
    // Scales still in flight for the old values must not land after the switch
    for (int i = 0; i < 4; i++) {
      b.record(0, 123456, false, false, true);
      b.ticks(2);
    }
    b.record(1, 123456, false, false, true);
    b.tick();
    b.ticks(8);
  }

  // Two commits of different rails one cycle apart
  Cfg a0, a1;
  a0.period = 700;
  a1.period = 900;
  b.set_cfg(0, a0);
  b.tick();
  b.set_cfg(1, a1);
  b.ticks(kCommitDelay - 1);
  b.record(0, 200000, true, false, true);
  b.tick();
  b.record(1, 200000, true, false, true);
  b.tick();
  b.record(0, 200000, false, false, true);
  b.tick();
  b.record(1, 200000, false, false, true);
  b.tick();
  b.end();
}

void test_vin_update(Bench& b) {
  b.begin("ff_vin_update");
  Cfg c;
  commit(b, 0, c, 0);
  commit(b, 1, c, 0);
  const unsigned codes[] = {2400, 800, 4095, 300, 0, 2400};
  for (unsigned v : codes) {
    b.vin(0, v);
    b.tick();
    // Records in the settling window may see either value; later ones the new
    for (int i = 1; i < kVinDelay + 8; i++) {
      b.record(0, 150000, false, false, true);
      b.ticks(2);
    }
  }
  // Vin samples every cycle for one rail, then a settled record
  for (int i = 0; i < 32; i++) {
    b.vin(1, 256 + 97 * i);
    b.tick();
  }
  b.ticks(kVinDelay);
  b.record(1, 200000, false, false, true);
  b.tick();
  b.end();
}

void test_reset_mid_traffic(Bench& b) {
  b.begin("ff_reset_mid_traffic");
  b.vin(0, 2400);
  b.tick();
  b.vin(1, 1800);
  b.tick();
  b.ticks(kVinDelay);
  for (int i = 0; i < 2; i++) {
    b.record(i, 100000, false, false, true);
    b.tick();
  }
  b.reset();
  if (b.valid_out()) b.fail("record in flight came out after reset");
  for (int r = 0; r < kRails; r++)
    if (b.ceiling(r) != 0 || b.vin_out(r) != 0) b.fail("ceiling or Vin not cleared by reset");
  for (int i = 0; i < 4; i++) {
    b.tick();
    if (b.valid_out()) b.fail("record in flight came out after reset");
  }

  // A Vin sample in the first cycle after reset is taken
  b.reset();
  b.vin(1, 3000);
  b.tick();
  if (b.vin_out(1) != 3000) b.fail("Vin sample in the first cycle after reset was lost");
  b.ticks(kVinDelay);
  for (unsigned u : {1000u, 100000u, 262143u}) {
    b.record(1, u, false, false, true);
    b.ticks(2);
  }
  b.end();
}

void test_ceiling(Bench& b) {
  b.begin("ff_ceiling");
  const unsigned vins[] = {0, 1, 256, 1000, 2400, 4095};
  const unsigned dmaxes[] = {0, 1, 512, 922, 1023};
  unsigned worst_wait = 0;
  for (unsigned v : vins) {
    for (unsigned d : dmaxes) {
      for (int r = 0; r < kRails; r++) {
        Cfg c = b.active(r);
        c.dmax = d;
        b.set_cfg(r, c);
        b.vin(r, (v + r) & 0xFFF);
        b.tick();
      }
      unsigned wait = 0;
      bool ok = false;
      while (wait < kCeilingDelay && !ok) {
        b.tick();
        wait++;
        ok = true;
        for (int r = 0; r < kRails; r++)
          if (b.ceiling(r) != ffref::ceiling((v + r) & 0xFFF, d)) ok = false;
      }
      if (!ok) {
        char buf[120];
        std::snprintf(buf, sizeof buf, "vin %u dmax %u: ceiling %llu, expected %llu", v, d,
                      (unsigned long long)b.ceiling(0), (unsigned long long)ffref::ceiling(v, d));
        b.fail(buf);
      }
      if (wait > worst_wait) worst_wait = wait;
    }
  }
  b.end();
  std::printf("ff_ceiling: settled within %u cycles of the last Vin sample\n", worst_wait);
}

// Every length, with records of both rails interleaved and some that did
// not run; the reserved codes 5 to 7 act as 16
void test_filter_lengths(Bench& b) {
  b.begin("ff_filter_lengths");
  b.vin(0, 2400);
  b.tick();
  b.vin(1, 2300);
  b.tick();
  b.ticks(kVinDelay);
  int records = 0;
  for (unsigned filt = 0; filt < 8; filt++) {
    for (int r = 0; r < kRails; r++) {
      Cfg c;
      c.filt = (filt + 3 * r) & 7;
      commit(b, r, c, b.draw() & 0x3FFFF);
    }
    for (int i = 0; i < 40; i++) {
      for (int r = 0; r < kRails; r++) {
        const bool run = (b.draw() % 8) != 0;
        unsigned u = 120000 + (b.draw() % 2000);
        if (i % 13 == 0) u = b.draw() & 0x3FFFF;
        b.record(r, u, false, false, run);
        b.ticks(2);
        records++;
      }
    }
  }
  b.end();
  std::printf("ff_filter_lengths: %d records\n", records);
}

// A start record fills the history with the preset command; records that
// did not run before it never enter
void test_filter_start(Bench& b) {
  b.begin("ff_filter_start");
  Cfg c;
  commit(b, 0, c, 50000);
  commit(b, 1, c, 50000);
  for (int round = 0; round < 6; round++) {
    const int r = round % kRails;
    for (int i = 0; i < 20; i++) {
      b.record(r, 0, false, false, false);
      b.ticks(2);
    }
    const unsigned preset = b.draw() % 33000;
    b.record(r, preset + (b.draw() % 600), round == 3, false, true, true, preset);
    b.ticks(2);
    for (int i = 0; i < 20; i++) {
      b.record(r, preset + (b.draw() % 900), false, false, true);
      b.ticks(2);
    }
  }
  b.end();
}

// The fill port: a pulse in the cycle of a record fills from the next one
// on, a later pulse replaces the value, and a start wins over it
void test_filter_fill_port(Bench& b) {
  b.begin("ff_filter_fill_port");
  for (int r = 0; r < kRails; r++) {
    for (int i = 0; i < 20; i++) {
      b.record(r, 80000 + (b.draw() % 500), false, false, true);
      b.ticks(2);
    }
    b.fill(r, 150000);
    b.tick();
    b.record(r, 151000, false, false, true);
    b.ticks(2);
    b.fill(r, 40000);
    b.record(r, 41000, false, false, true);
    b.ticks(2);
    b.record(r, 41000, false, false, true);
    b.ticks(2);
    b.fill(r, 10000);
    b.tick();
    b.fill(r, 20000);
    b.tick();
    b.record(r, 0, false, false, false);
    b.ticks(2);
    b.record(r, 21000, false, false, true);
    b.ticks(2);
    b.fill(r, 99999);
    b.tick();
    b.record(r, 30000, false, false, true, true, 30001);
    b.ticks(2);
    b.record(r, 30000, false, false, true);
    b.ticks(2);
  }
  b.end();
}

// A length change on a record that did not run refills at the next run
// record, and a change back before it still refills
void test_filter_length_change(Bench& b) {
  b.begin("ff_filter_length_change");
  for (int r = 0; r < kRails; r++) {
    Cfg c;
    c.filt = 4;
    commit(b, r, c, 100000);
    for (int i = 0; i < 20; i++) {
      b.record(r, 100000 + (b.draw() % 3000), false, false, true);
      b.ticks(2);
    }
    c.filt = 2;
    b.set_cfg(r, c);
    b.ticks(kCommitDelay);
    b.record(r, 0, true, false, false);
    b.ticks(2);
    b.record(r, 90000, false, false, true);
    b.ticks(2);
    for (int i = 0; i < 6; i++) {
      b.record(r, 90000 + (b.draw() % 3000), false, false, true);
      b.ticks(2);
    }
    c.filt = 3;
    b.set_cfg(r, c);
    b.ticks(kCommitDelay);
    b.record(r, 0, true, false, false);
    b.ticks(2);
    c.filt = 2;
    b.set_cfg(r, c);
    b.ticks(kCommitDelay);
    b.record(r, 0, true, false, false);
    b.ticks(2);
    b.record(r, 70000, false, false, true);
    b.ticks(2);
    b.record(r, 72000, false, false, true);
    b.ticks(2);
  }
  b.end();
}

// Load line: check every rail's droop once the filter has had time to reach
// ff_droop
void check_droop(Bench& b, const char* where) {
  b.ticks(kDroopDelay);
  for (int r = 0; r < kRails; r++) {
    const int64_t want = b.expected_droop(r);
    if (int64_t(b.droop(r)) != want) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "%s: rail %d droop %llu, expected %lld (I_ll %lld) at cycle %ld", where, r,
                    (unsigned long long)b.droop(r), (long long)want, (long long)b.filtered_current(r), b.cycle());
      b.fail(buf);
    }
  }
}

void commit_load_line(Bench& b, int rail, unsigned r_ll, unsigned filt) {
  Cfg c = b.active(rail);
  c.ll_r = r_ll;
  c.ll_filt = filt;
  commit(b, rail, c, 100000);
}

// Bursts of totals, some in consecutive cycles, at several filter shifts
// and resistances; the droop must match after every burst
void test_load_line_filter(Bench& b) {
  b.begin("ff_load_line_filter");
  const unsigned filts[] = {0, 1, 4, 7, 15};
  const unsigned resistances[] = {1, 1638, 3000, 40000, 65535};
  int bursts = 0;
  for (unsigned f : filts)
    for (unsigned rl : resistances) {
      for (int r = 0; r < kRails; r++) commit_load_line(b, r, rl > 60000 ? rl - 7 * r : rl + 7 * r, (f + r) & 15);
      for (int burst = 0; burst < 6; burst++) {
        const int64_t level = int64_t(b.draw() % 120000) - 8000;
        for (int i = 0; i < 24; i++) {
          const int r = b.draw() % kRails;
          b.total(r, level + int64_t(b.draw() % 4000) - 2000);
          if (b.draw() % 3) b.tick();
          else b.ticks(1 + b.draw() % 20);
        }
        check_droop(b, "burst");
        bursts++;
      }
      // A steady total is reached exactly
      for (int i = 0; i < 400; i++) {
        b.total(i % kRails, 51200 + 100 * (i % kRails));
        b.tick();
      }
      check_droop(b, "steady");
    }
  b.end();
  std::printf("ff_load_line_filter: %d bursts, droop checked %d cycles after the last total\n", bursts,
              kDroopDelay);
}

// R_LL = 0 is exactly no droop, a negative filtered current gives none, and
// a large one saturates at the top of the 18-bit signed range
void test_load_line_limits(Bench& b) {
  b.begin("ff_load_line_limits");
  for (int r = 0; r < kRails; r++) commit_load_line(b, r, 0, 0);
  for (int64_t t : {int64_t(524287), int64_t(-524288), int64_t(80307), int64_t(1)}) {
    for (int r = 0; r < kRails; r++) b.total(r, t), b.tick();
    check_droop(b, "R_LL zero");
    for (int r = 0; r < kRails; r++)
      if (b.droop(r) != 0) b.fail("droop with R_LL = 0");
  }
  for (int r = 0; r < kRails; r++) commit_load_line(b, r, 65535, 0);
  for (int64_t t : {int64_t(524287), int64_t(-524288), int64_t(-1), int64_t(130000), int64_t(131073)}) {
    for (int r = 0; r < kRails; r++) b.total(r, t), b.tick();
    check_droop(b, "limits");
  }
  b.end();
}

// A record that did not run clears the filter, and it stays at zero until a
// run record; a start builds up again from zero
void test_load_line_run(Bench& b) {
  b.begin("ff_load_line_run");
  for (int r = 0; r < kRails; r++) commit_load_line(b, r, 1638, 3);
  for (int i = 0; i < 64; i++) b.total(i % kRails, 70000), b.tick();
  check_droop(b, "running");
  b.record(0, 0, false, false, false);
  b.ticks(2);
  for (int i = 0; i < 16; i++) b.total(0, 70000), b.ticks(2);
  check_droop(b, "stopped");
  if (b.droop(0) != 0) b.fail("droop of a stopped rail");
  b.record(0, 30000, false, false, true, true, 30000);
  b.ticks(2);
  for (int i = 0; i < 5; i++) b.total(0, 70000), b.ticks(3);
  check_droop(b, "restarted");
  b.end();
}

// New load-line fields on the bus take effect only with the commit record
void test_load_line_commit(Bench& b) {
  b.begin("ff_load_line_commit");
  for (int r = 0; r < kRails; r++) commit_load_line(b, r, 2000, 2);
  for (int i = 0; i < 64; i++) b.total(i % kRails, 40000 + 1000 * (i % kRails)), b.tick();
  check_droop(b, "before");
  Cfg c = b.active(0);
  c.ll_r = 9000;
  c.ll_filt = 9;
  b.set_cfg(0, c);
  check_droop(b, "bus only");
  b.record(0, 100000, true, false, true);
  b.ticks(2);
  check_droop(b, "committed");
  for (int i = 0; i < 8; i++) b.total(0, 90000), b.ticks(2);
  check_droop(b, "new shift");
  b.end();
}

// The design review's case: 313.7 A at 0.1 mOhm (R_LL 1638) is 31.37 mV
void test_load_line_review(Bench& b) {
  b.begin("ff_load_line_review");
  const int64_t total = 80307;  // 313.7 A in 3.90625 mA steps
  for (int r = 0; r < kRails; r++) commit_load_line(b, r, 1638, 4);
  for (int i = 0; i < 600; i++) b.total(i % kRails, total), b.tick();
  check_droop(b, "review");
  const int64_t expected = (total * 1638 + 32768) >> 16;
  for (int r = 0; r < kRails; r++)
    if (int64_t(b.droop(r)) != expected) b.fail("review case droop differs from (I x R_LL + 2^15) >> 16");
  b.end();
  std::printf("ff_load_line_review: droop %llu / 16 DAC LSB = %.4f mV, %.4f mV past a 0.5 mV step\n",
              (unsigned long long)b.droop(0), b.droop(0) * 0.015625,
              b.droop(0) * 0.015625 - 0.5 * int(b.droop(0) * 0.015625 / 0.5));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("verilator+seed+");
  std::printf("seed %u, initial state %s\n", kSeed, seed_arg[0] ? seed_arg : "zero");
  Bench bench;
  test_ceiling_before_vin(bench);
  test_ton_sweep(bench);
  test_ton_disabled(bench);
  test_commit_switch(bench);
  test_vin_update(bench);
  test_reset_mid_traffic(bench);
  test_ceiling(bench);
  test_filter_lengths(bench);
  test_filter_start(bench);
  test_filter_fill_port(bench);
  test_filter_length_change(bench);
  test_load_line_filter(bench);
  test_load_line_limits(bench);
  test_load_line_run(bench);
  test_load_line_commit(bench);
  test_load_line_review(bench);
  return 0;
}
