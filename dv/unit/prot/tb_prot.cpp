// lvr_prot unit testbench
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlvr_prot.h"
#include "lvr_model.h"
#include "../vl_bits.h"

using namespace lvr;

#ifndef TB_RAILS
#define TB_RAILS 1
#endif
#ifndef TB_PHASES
#define TB_PHASES 6
#endif
#ifndef TB_BUILD
#define TB_BUILD "small"
#endif

static constexpr int kRails = TB_RAILS;
static constexpr int kPhases = TB_PHASES;
static const std::string kBuild = TB_BUILD;

// Directory of the coverage data files, from +coverage_dir=
static std::string& coverage_dir() {
  static std::string dir;
  return dir;
}

// Configuration bus fields
static constexpr int kCfgW = 206;
static constexpr int kCapW = 32;
static constexpr int kSamplePeriod = 16;
static constexpr uint64_t kWatchdog = 3000000;
static const char* kClassName[kClasses] = {"phase_oc", "total_oc", "ov", "uv", "ot", "vin_uv", "lof"};

static std::mt19937_64 rng;
static int64_t rand_range(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng); }

// ---------------------------------------------------------------------------

class Tb {
 public:
  Tb() : top_(new Vlvr_prot(&context_)), model_(kRails, kPhases) {
    default_inputs();
    cfg_.assign(kRails, ProtConfig());
    for (auto& c : cfg_) {
      c.wait = 1;
      c.lof = 40;
      c.resp.fill(RESP_HICCUP);
      // one event makes a phase overcurrent, and a total can pass the
      // limit, as the class scenarios need
      c.oc_cnt = 1;
      c.toc_lim = 40000;
    }
    for (int r = 0; r < kRails; r++) offset_[r] = (r * 7) % kSamplePeriod;
  }

  void default_inputs() {
    in_ = ProtInputs();
    in_.ref_dac.assign(kRails, 3000);
    in_.ref_prebias.assign(kRails, false);
    in_.ref_abs_check.assign(kRails, false);
    in_.ref_ss_done.assign(kRails, false);
    in_.ref_stop_done.assign(kRails, false);
    in_.ff_vin.assign(kRails, 2400);
    in_.ff_vin_valid.assign(kRails, false);
    in_.rail_en.assign(kRails, false);
    in_.fault_clr.assign(kRails, 0);
    in_.isn_total.assign(kRails, 0);
    in_.isn_total_valid.assign(kRails, false);
    in_.ph_ind.assign(kPhases, 150);
    total_hold_.assign(kRails, 0);
    stream_on_.assign(kRails, true);
    err_level_.assign(kRails, 0);
    ref_auto_ = true;
  }
  ~Tb() {
    top_->final();
#if VM_COVERAGE
    // Every testbench instance writes its own data file for make coverage
    static int instance = 0;
    if (!coverage_dir().empty())
      context_.coveragep()->write((coverage_dir() + "/prot_" + kBuild + "_" + std::to_string(instance++) + ".dat").c_str());
#endif
    delete top_;
  }

  ProtInputs in_;  // inputs of the coming cycle; one-cycle pulses clear after it
  std::vector<ProtConfig> cfg_;
  std::vector<bool> stream_on_;
  std::vector<int64_t> err_level_;
  std::vector<int> total_hold_;  // cycles until an injected total returns to zero
  int offset_[kRails] = {};
  bool ref_auto_ = true;  // emulate the reference's done flags
  bool temp_stream_ = true;
  unsigned mismatches_ = 0;
  // Cover points the testbench counts itself, by name
  std::map<std::string, uint32_t> cover_;

  // Registers a cover point on first use; registration zeroes the count
  uint32_t& cover(const std::string& name) {
    auto found = cover_.find(name);
    if (found != cover_.end()) return found->second;
    uint32_t& count = cover_[name];
#if VM_COVERAGE
    VL_COVER_INSERT(context_.coveragep(), "tb_prot", &count, "page", "v_user/lvr_prot_orders", "comment", name.c_str());
#endif
    return count;
  }
  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;
  unsigned compared_ = 0;
  std::map<std::string, unsigned> mismatch_count_;
  unsigned fired_[kClasses] = {};
  unsigned multi_fired_ = 0;  // cycles where one rail fired two or more classes
  unsigned starts_ = 0;
  // Events injected by the test in this cycle, replacing stream samples
  bool sample_taken_ = false;

  const ProtModel& model() const { return model_; }

  void error(const std::string& text) {
    if (errors_.size() < 500) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  }

  void reset() {
    default_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < 3; i++) {
      drive();
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      cycle_++;
    }
    top_->rst_n = 1;
    model_.reset();
    in_since_start_.assign(kRails, 0);
  }

  // Injection helpers: each fills this cycle's inputs
  void sample(int r, int64_t err, bool sat = false) {
    in_.efe_valid = true;
    in_.efe_rail = r;
    in_.efe_err = err;
    in_.efe_sat = sat;
    sample_taken_ = true;
  }
  void vin(int r, uint32_t code) {
    in_.ff_vin_valid[r] = true;
    in_.ff_vin[r] = code;
  }
  void temp(int phase, uint32_t code) {
    in_.tadc_ok = true;
    in_.tadc_chan = phase;
    in_.tadc_data = code;
  }
  // One lvr_isn record in this cycle
  void record(int r, int phase, int64_t mid, uint32_t ton, bool retire = false) {
    in_.isn_valid = true;
    in_.isn_rail = r;
    in_.isn_phase = phase;
    in_.isn_mid = retire ? 0 : mid;
    in_.isn_ton = retire ? 0 : ton;
    in_.isn_retire = retire;
  }
  // A total pulse in this cycle; the total stays for the next cycle, when it is read
  void total(int r, int64_t value) {
    in_.isn_total_valid[r] = true;
    in_.isn_total[r] = value;
    total_hold_[r] = 2;
  }
  int first_phase(int r) const {
    for (int p = 0; p < kPhases; p++)
      if ((kRails > 1 ? int((in_.phase_map >> p) & 1) : 0) == r) return p;
    return 0;
  }

  // Fills this cycle's input so that class cls of rail r is a candidate
  void inject(int cls, int r) {
    const ProtConfig& c = cfg_[r];
    switch (cls) {
      case FC_PHASE_OC:
        record(r, first_phase(r), int64_t(c.oc_lim) + 50, 0);
        break;
      case FC_TOTAL_OC:
        total(r, int64_t(c.toc_lim) + 16);
        break;
      case FC_OV:
        sample(r, -16 * int64_t(c.ov_th) - 40);
        break;
      case FC_UV:
        sample(r, 16 * int64_t(c.uv_th) + 40);
        break;
      case FC_OT:
        temp(first_phase(r), c.ot_th + 3);
        break;
      case FC_VIN_UV:
        vin(r, c.vin_uv - 5);
        break;
      default:
        break;
    }
  }

  void tick() {
    // Regular traffic: error samples, temperature, timestamp
    const uint64_t t = cycle_;
    for (int r = 0; r < kRails; r++) {
      if (!sample_taken_ && stream_on_[r] && int(t % kSamplePeriod) == offset_[r]) {
        in_.efe_valid = true;
        in_.efe_rail = r;
        in_.efe_err = err_level_[r] + rand_range(-20, 20);
        in_.efe_sat = false;
        sample_taken_ = true;
      }
    }
    if (temp_stream_ && !in_.tadc_ok && (t % 37) == 5) temp(int((t / 37) % kPhases), 356 + uint32_t(rand_range(0, 40)));
    in_.timestamp = uint32_t(t * 3 + 11);

    // Reference done flags follow the sequencer
    if (ref_auto_) {
      for (int r = 0; r < kRails; r++) {
        const int state = model_.rail(r).state;
        in_since_start_[r] = (state == last_state_[r]) ? in_since_start_[r] + 1 : 0;
        last_state_[r] = state;
        in_.ref_ss_done[r] = (state == RAIL_SOFTSTART && in_since_start_[r] > 12) || state == RAIL_ON ||
                             (state == RAIL_SOFTSTOP && in_since_start_[r] > 0);
        in_.ref_stop_done[r] = state == RAIL_SOFTSTOP && in_since_start_[r] > 20;
      }
    }

    if (debug_) {
      std::string text;
      for (int r = 0; r < kRails; r++)
        text += " s" + std::to_string(r) + "=" + std::to_string(model_.rail(r).state) + " en=" +
                std::to_string(in_.rail_en[r]);
      if (in_.isn_valid || in_.phase_map != debug_map_ || model_.phase_fault() != debug_fault_)
        std::printf("    [%" PRIu64 "] map=%x isn=%d fault=%x%s\n", t, in_.phase_map, int(in_.isn_valid),
                    model_.phase_fault(), text.c_str());
      debug_map_ = in_.phase_map;
      debug_fault_ = model_.phase_fault();
    }
    drive();
    top_->clk = 0;
    top_->eval();
    compare();
    for (int r = 0; r < kRails; r++) model_.configure(r, cfg_[r]);
    model_.step(in_);
    for (int r = 0; r < kRails; r++) {
      const uint32_t fired = model_.rail(r).fired;
      for (int c = 0; c < kClasses; c++)
        if ((fired >> c) & 1) fired_[c]++;
      if (fired & (fired - 1)) multi_fired_++;
      if (model_.rail(r).start) starts_++;
    }
    top_->clk = 1;
    top_->eval();
    cycle_++;

    // Pulses last one cycle
    in_.efe_valid = false;
    in_.efe_sat = false;
    in_.tadc_ok = false;
    in_.isn_valid = false;
    in_.isn_retire = false;
    for (int r = 0; r < kRails; r++) {
      in_.ff_vin_valid[r] = false;
      in_.fault_clr[r] = 0;
      in_.isn_total_valid[r] = false;
      if (total_hold_[r] > 0 && --total_hold_[r] == 0) in_.isn_total[r] = 0;
    }
    sample_taken_ = false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // Runs until the model's rail reaches a state, with a bound
  bool run_until(int r, int state, int limit) {
    for (int i = 0; i < limit; i++) {
      if (model_.rail(r).state == state) return true;
      tick();
    }
    error("rail " + std::to_string(r) + " did not reach state " + std::to_string(state));
    return false;
  }

  // Outputs of the RTL in this cycle
  int state(int r) { return int(get_bits(top_->prot_state, 3 * r, 3)); }
  bool shutdown(int r) { return get_bits(top_->prot_shutdown, r, 1); }
  bool hold_low(int r) { return get_bits(top_->prot_hold_low, r, 1); }
  bool start(int r) { return get_bits(top_->prot_start, r, 1); }
  uint32_t status(int r) { return uint32_t(get_bits(top_->prot_fault_status, 7 * r, 7)); }
  uint32_t first_fault(int r) { return uint32_t(get_bits(top_->prot_first_fault, 7 * r, 7)); }
  uint32_t cap_value(int r, int c) { return uint32_t(get_bits(top_->prot_cap_value, (r * kClasses + c) * kCapW, kCapW)); }
  uint32_t cap_time(int r, int c) { return uint32_t(get_bits(top_->prot_cap_time, (r * kClasses + c) * kCapW, kCapW)); }
  uint32_t lost(int r, int c) { return uint32_t(get_bits(top_->prot_lost, 28 * r + 4 * c, 4)); }
  uint32_t retry_count(int r) { return uint32_t(get_bits(top_->prot_retry_count, 8 * r, 8)); }
  uint32_t oc_cut() { return uint32_t(get_bits(top_->prot_oc_cut, 0, kPhases)); }

  // Prints the sequence of the model's state changes since reset
  std::vector<std::pair<uint64_t, int>> transitions_[kRails];

 private:
  void drive() {
    top_->efe_valid = in_.efe_valid;
    top_->efe_rail = in_.efe_valid ? in_.efe_rail : 0;
    top_->efe_err = uint32_t(in_.efe_err) & 0x3FFFF;
    top_->efe_sat = in_.efe_sat;
    top_->tadc_ok = in_.tadc_ok;
    top_->tadc_data = in_.tadc_data & 0x3FF;
    top_->tadc_chan = in_.tadc_chan & 0x1F;
    top_->reg_phase_map = kRails > 1 ? in_.phase_map : 0;
    top_->reg_timestamp = in_.timestamp;
    top_->isn_valid = in_.isn_valid;
    top_->isn_rail = in_.isn_valid ? in_.isn_rail : 0;
    top_->isn_phase = in_.isn_valid ? in_.isn_phase : 0;
    top_->isn_retire = in_.isn_valid && in_.isn_retire;
    top_->isn_mid = uint32_t(in_.isn_mid) & 0xFFFF;
    top_->isn_ton = in_.isn_ton & 0xFFFFF;
    for (int p = 0; p < kPhases; p++) put_bits(top_->reg_ph_ind, 10 * p, 10, in_.ph_ind[p]);
    for (int r = 0; r < kRails; r++) {
      put_bits(top_->ref_dac, 13 * r, 13, in_.ref_dac[r]);
      put_bits(top_->ref_prebias, r, 1, in_.ref_prebias[r]);
      put_bits(top_->ref_abs_check, r, 1, in_.ref_abs_check[r]);
      put_bits(top_->ref_ss_done, r, 1, in_.ref_ss_done[r]);
      put_bits(top_->ref_stop_done, r, 1, in_.ref_stop_done[r]);
      put_bits(top_->ff_vin, 12 * r, 12, in_.ff_vin[r]);
      put_bits(top_->ff_vin_valid, r, 1, in_.ff_vin_valid[r]);
      put_bits(top_->reg_rail_en, r, 1, in_.rail_en[r]);
      put_bits(top_->reg_fault_clr, 7 * r, 7, in_.fault_clr[r]);
      put_bits(top_->isn_total, 20 * r, 20, uint64_t(in_.isn_total[r]) & 0xFFFFF);
      put_bits(top_->isn_total_valid, r, 1, in_.isn_total_valid[r]);
      const ProtConfig& c = cfg_[r];
      const int base = kCfgW * r;
      put_bits(top_->reg_cfg_prot, base + 0, 8, c.ov_th);
      put_bits(top_->reg_cfg_prot, base + 8, 8, c.ov_rel);
      put_bits(top_->reg_cfg_prot, base + 16, 8, c.uv_th);
      put_bits(top_->reg_cfg_prot, base + 24, 13, c.ov_abs);
      put_bits(top_->reg_cfg_prot, base + 37, 12, c.vin_uv);
      put_bits(top_->reg_cfg_prot, base + 49, 12, c.vin_rel);
      put_bits(top_->reg_cfg_prot, base + 61, 16, c.lof);
      for (int k = 0; k < kClasses; k++) put_bits(top_->reg_cfg_prot, base + 77 + 2 * k, 2, uint64_t(c.resp[k]));
      put_bits(top_->reg_cfg_prot, base + 91, 16, c.wait);
      put_bits(top_->reg_cfg_prot, base + 107, 8, c.retries);
      put_bits(top_->reg_cfg_prot, base + 115, 10, c.ot_th);
      put_bits(top_->reg_cfg_prot, base + 125, 10, c.ot_rel);
      put_bits(top_->reg_cfg_prot, base + 135, 15, c.oc_lim);
      put_bits(top_->reg_cfg_prot, base + 150, 4, c.oc_cnt);
      put_bits(top_->reg_cfg_prot, base + 154, 20, c.toc_lim);
      put_bits(top_->reg_cfg_prot, base + 174, 16, c.ov_hold);
      put_bits(top_->reg_cfg_prot, base + 190, 16, c.slew);
    }
  }

  void check(const std::string& what, uint64_t seen, uint64_t expected) {
    if (seen == expected) return;
    mismatches_++;
    unsigned& n = mismatch_count_[what];
    n++;
    if (n <= 3) {
      char text[200];
      std::snprintf(text, sizeof text, "%s is 0x%" PRIx64 ", model 0x%" PRIx64, what.c_str(), seen, expected);
      error(text);
    }
  }

  void compare() {
    compared_++;
    for (int r = 0; r < kRails; r++) {
      const ProtRail& m = model_.rail(r);
      const std::string pre = "rail " + std::to_string(r) + " ";
      if (transitions_[r].empty() || transitions_[r].back().second != m.state) transitions_[r].push_back({cycle_, m.state});
      check(pre + "prot_state", uint64_t(state(r)), uint64_t(m.state));
      check(pre + "prot_start", get_bits(top_->prot_start, r, 1), m.start);
      check(pre + "prot_run", get_bits(top_->prot_run, r, 1), m.run);
      check(pre + "prot_shutdown", shutdown(r), m.shutdown);
      check(pre + "prot_hold_low", hold_low(r), m.hold_low);
      check(pre + "prot_fault_status", status(r), m.status);
      check(pre + "prot_first_fault", first_fault(r), m.first_fault);
      check(pre + "prot_retry_count", retry_count(r), m.retry_count);
      for (int c = 0; c < kClasses; c++) {
        const std::string cls = pre + kClassName[c] + " ";
        check(cls + "CAP_VALUE", cap_value(r, c), m.cap_value[c]);
        check(cls + "CAP_TIME", cap_time(r, c), m.cap_time[c]);
        check(cls + "LOST", lost(r, c), m.lost[c]);
      }
      if (shutdown(r) && hold_low(r)) error(pre + "prot_shutdown and prot_hold_low both high");
    }
    check("prot_phase_fault", get_bits(top_->prot_phase_fault, 0, kPhases), model_.phase_fault());
    check("prot_oc_cut", get_bits(top_->prot_oc_cut, 0, kPhases), model_.oc_cut());
  }

  VerilatedContext context_;
  Vlvr_prot* top_;
  ProtModel model_;
  std::vector<uint64_t> in_since_start_ = std::vector<uint64_t>(kRails, 0);
  int last_state_[kRails] = {};
  bool debug_ = std::getenv("TB_DEBUG") != nullptr;
  uint32_t debug_map_ = 0, debug_fault_ = 0;
};

// ---------------------------------------------------------------------------

static void report(const std::string& name, Tb& tb, std::string figures) {
  const std::string full = "prot_" + kBuild + "_" + name;
  figures += " fired";
  for (int c = 0; c < kClasses; c++) figures += std::string(c ? "," : "=") + kClassName[c] + ":" + std::to_string(tb.fired_[c]);
  figures += " multi=" + std::to_string(tb.multi_fired_) + " starts=" + std::to_string(tb.starts_);
  if (tb.cycle_ > kWatchdog) tb.error("watchdog: " + std::to_string(tb.cycle_) + " cycles");
  if (tb.compared_ == 0) tb.error("nothing compared");
  for (size_t i = 0; i < std::min<size_t>(tb.errors_.size(), 10); i++)
    std::printf("  %s: %s\n", full.c_str(), tb.errors_[i].c_str());
  std::printf("  %s: cycles=%" PRIu64 " errors=%zu %s\n", full.c_str(), tb.cycle_, tb.errors_.size(), figures.c_str());
  if (tb.errors_.empty())
    std::printf("RESULT %s PASS\n", full.c_str());
  else
    std::printf("RESULT %s FAIL %s\n", full.c_str(), tb.errors_[0].c_str());
  std::fflush(stdout);
}

// Enables every rail and waits until it is ON
static void bring_up(Tb& tb) {
  for (int r = 0; r < kRails; r++) tb.in_.rail_en[r] = true;
  for (int r = 0; r < kRails; r++) tb.run_until(r, RAIL_ON, 400);
  tb.run(20);
}

// Phase map with phases alternating between the rails
static uint32_t split_map() {
  uint32_t map = 0;
  for (int p = 0; p < kPhases; p++)
    if (kRails > 1 && (p % 2)) map |= 1u << p;
  return map;
}

// Schedules class events: each (class, rail, decision offset). LOF is placed
// by stopping the rail's samples so that it fires at its decision cycle.
struct Event {
  int cls;
  int rail;
  int at;  // decision cycle relative to the scenario start
};

static void play(Tb& tb, const std::vector<Event>& events, int tail) {
  int last = 0;
  for (const auto& e : events) last = std::max(last, e.at);
  const uint64_t base = tb.cycle_ + 60;
  std::vector<uint64_t> lof_at(kRails, 0);
  for (const auto& e : events)
    if (e.cls == FC_LOF) lof_at[e.rail] = base + uint64_t(e.at);
  for (uint64_t t = tb.cycle_; t < base + uint64_t(last) + uint64_t(tail); t = tb.cycle_) {
    for (int r = 0; r < kRails; r++) {
      // With the last sample in cycle s, loss of feedback fires in s + 1 + LOF
      if (lof_at[r]) {
        const uint64_t last_sample = lof_at[r] - 1 - tb.cfg_[r].lof;
        tb.stream_on_[r] = !(t > last_sample && t <= lof_at[r] + 40);
        if (t == last_sample) tb.sample(r, tb.err_level_[r]);
      }
    }
    for (const auto& e : events) {
      const uint64_t lead = e.cls == FC_PHASE_OC ? 4 : 2;
      if (e.cls != FC_LOF && t + lead == base + uint64_t(e.at)) tb.inject(e.cls, e.rail);
    }
    // Bring Vin back some cycles after an input undervoltage
    for (const auto& e : events)
      if (e.cls == FC_VIN_UV && t == base + uint64_t(e.at) + 30) tb.vin(e.rail, 2400);
    tb.tick();
  }
  for (int r = 0; r < kRails; r++) tb.stream_on_[r] = true;
}

// ---------------------------------------------------------------------------
// Tests

static void test_start_stop() {
  Tb tb;
  tb.reset();
  tb.in_.phase_map = split_map();
  // Vin below release blocks the start
  for (int r = 0; r < kRails; r++) tb.vin(r, 1700);
  tb.run(2);
  for (int r = 0; r < kRails; r++) tb.in_.rail_en[r] = true;
  tb.run(50);
  for (int r = 0; r < kRails; r++)
    if (tb.state(r) != RAIL_OFF) tb.error("rail started with Vin below its release");
  for (int r = 0; r < kRails; r++) tb.vin(r, 2400);
  tb.run(3);
  // A hot phase blocks the start as well
  tb.in_.rail_en.assign(kRails, false);
  tb.run(200);
  tb.temp(0, tb.cfg_[0].ot_rel + 1);
  tb.run(2);
  tb.in_.rail_en.assign(kRails, true);
  tb.run(60);
  if (tb.state(0) != RAIL_OFF) tb.error("rail 0 started with a hot phase");
  tb.temp(0, 300);
  tb.run(2);
  for (int r = 0; r < kRails; r++) tb.run_until(r, RAIL_ON, 400);
  tb.run(100);
  tb.in_.rail_en.assign(kRails, false);
  for (int r = 0; r < kRails; r++) tb.run_until(r, RAIL_OFF, 400);
  tb.run(20);
  report("start_stop", tb, "");
}

// A temperature exactly at the release still counts as hot, so the start waits
static void test_ot_release_edge() {
  Tb tb;
  tb.reset();
  tb.in_.phase_map = split_map();
  for (int r = 0; r < kRails; r++) tb.vin(r, 2400);
  tb.run(200);
  // Phase 0 reports every cycle, so the background temperature stream stays out
  for (int i = 0; i < 62; i++) {
    if (i == 2) tb.in_.rail_en[0] = true;
    tb.temp(0, tb.cfg_[0].ot_rel);
    tb.tick();
  }
  if (tb.state(0) != RAIL_OFF) tb.error("rail 0 started with a phase at its release temperature");
  tb.temp(0, tb.cfg_[0].ot_rel - 1);
  tb.tick();
  tb.run(2);
  tb.run_until(0, RAIL_ON, 400);
  if (tb.state(0) != RAIL_ON) tb.error("rail 0 did not start one code below the release");
  tb.run(20);
  report("ot_release_edge", tb, "");
}

// The first example of the specification, checked by its own numbers
static void test_uv_hiccup() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].wait = 3;
  bring_up(tb);
  while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[0])) tb.tick();
  const uint64_t t = tb.cycle_;
  tb.inject(FC_UV, 0);
  tb.tick();
  tb.run(1);
  const bool early = tb.status(0) != 0;
  tb.run(1);
  // Cycle T + 3
  if (early) tb.error("UV visible before T + 3");
  if (tb.status(0) != (1u << FC_UV)) tb.error("STATUS not UV at T + 3");
  if (tb.first_fault(0) != 0x08) tb.error("FIRST_FAULT not 0x08 at T + 3");
  if (!tb.shutdown(0) || tb.state(0) != RAIL_SHUTDOWN) tb.error("not SHUTDOWN with prot_shutdown at T + 3");
  if (!(tb.cap_value(0, FC_UV) >> 31)) tb.error("UV capture not valid at T + 3");
  tb.tick();
  if (tb.state(0) != RAIL_WAIT) tb.error("not WAIT at T + 4");
  const uint64_t wait_start = tb.cycle_;
  uint64_t start_at = 0;
  for (int i = 0; i < 4000 && !start_at; i++) {
    tb.tick();
    if (tb.state(0) == RAIL_SOFTSTART) start_at = tb.cycle_;
  }
  if (start_at != wait_start + 3072)
    tb.error("restart " + std::to_string(start_at - wait_start) + " cycles after WAIT, expected 3072");
  if (tb.retry_count(0) != 1) tb.error("RETRY_COUNT not 1 at the restart");
  tb.run(50);
  report("uv_hiccup", tb, "T=" + std::to_string(t) + " restart_after_wait=" + std::to_string(start_at - wait_start));
}

// Undervoltage is judged only after soft-start: the same sample is ignored in
// SOFTSTART, including its last cycle, and fires in ON
static void test_uv_softstart_blanked() {
  Tb tb;
  int runs = 0;
  for (int r = 0; r < kRails; r++) {
    tb.reset();
    tb.in_.phase_map = split_map();
    tb.cfg_[r].resp.fill(RESP_HICCUP);
    tb.ref_auto_ = false;
    tb.in_.rail_en[r] = true;
    tb.run_until(r, RAIL_SOFTSTART, 50);
    tb.run(5);

    // One sample beyond the threshold, three cycles to its decision and after
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[r])) tb.tick();
    tb.inject(FC_UV, r);
    for (int k = 0; k < 6; k++) {
      tb.tick();
      if (tb.state(r) != RAIL_SOFTSTART || tb.shutdown(r)) tb.error("undervoltage sample acted in SOFTSTART");
    }

    // An output lagging the ramp for a while
    tb.err_level_[r] = 16 * int64_t(tb.cfg_[r].uv_th) + 100;
    tb.run(20 * kSamplePeriod);
    tb.err_level_[r] = 0;
    tb.run(kSamplePeriod);

    // The last SOFTSTART cycle, decided in ON
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[r])) tb.tick();
    tb.in_.ref_ss_done[r] = true;
    tb.inject(FC_UV, r);
    tb.tick();
    tb.in_.ref_ss_done[r] = false;
    if (tb.state(r) != RAIL_ON) tb.error("rail did not go on to ON after soft-start");
    tb.run(20);
    if (tb.state(r) != RAIL_ON) tb.error("rail left ON after a sample taken in SOFTSTART");
    if (tb.status(r) != 0 || tb.first_fault(r) != 0 || tb.cap_value(r, FC_UV) != 0)
      tb.error("undervoltage recorded from a SOFTSTART sample");

    // The same sample in ON fires and shuts the rail down at T + 3
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[r])) tb.tick();
    tb.inject(FC_UV, r);
    tb.run(3);
    if (tb.status(r) != (1u << FC_UV)) tb.error("STATUS not UV at T + 3 of a sample in ON");
    if (tb.first_fault(r) != (1u << FC_UV)) tb.error("FIRST_FAULT not UV at T + 3 of a sample in ON");
    if (!tb.shutdown(r) || tb.state(r) != RAIL_SHUTDOWN) tb.error("not SHUTDOWN at T + 3 of a sample in ON");
    if (!(tb.cap_value(r, FC_UV) >> 31)) tb.error("UV capture not valid at T + 3 of a sample in ON");
    tb.ref_auto_ = true;
    tb.run(100);
    runs++;
  }
  if (tb.fired_[FC_UV] != unsigned(runs))
    tb.error("undervoltage fired " + std::to_string(tb.fired_[FC_UV]) + " times, expected " + std::to_string(runs));
  report("uv_softstart_blanked", tb, "rails=" + std::to_string(runs));
}

static void test_retry_latch() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_RETRY);
  tb.cfg_[0].retries = 3;
  tb.cfg_[0].wait = 0;
  bring_up(tb);
  int restarts = 0;
  for (int round = 0; round < 5; round++) {
    tb.run_until(0, RAIL_ON, 2000);
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[0])) tb.tick();
    tb.inject(FC_UV, 0);
    tb.run(10);
    if (tb.state(0) == RAIL_LATCHED) break;
    restarts++;
  }
  tb.run(30);
  if (tb.state(0) != RAIL_LATCHED) tb.error("rail not latched after its retries");
  if (tb.retry_count(0) != 3) tb.error("RETRY_COUNT " + std::to_string(tb.retry_count(0)) + ", expected 3");
  tb.in_.rail_en[0] = false;
  tb.run(5);
  if (tb.retry_count(0) != 0) tb.error("RETRY_COUNT not cleared in OFF");
  // Wait timer with a hiccup response
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].wait = 2;
  tb.in_.rail_en[0] = true;
  tb.run_until(0, RAIL_ON, 400);
  for (int k = 0; k < 4; k++) {
    tb.run_until(0, RAIL_ON, 4000);
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[0])) tb.tick();
    tb.inject(FC_UV, 0);
    tb.run(20);
  }
  tb.run_until(0, RAIL_ON, 4000);
  if (tb.retry_count(0) != 4) tb.error("hiccup RETRY_COUNT " + std::to_string(tb.retry_count(0)) + ", expected 4");
  report("retry_hiccup", tb, "retries_before_latch=" + std::to_string(restarts));
}

static const int kAllClasses[] = {FC_PHASE_OC, FC_TOTAL_OC, FC_OV, FC_UV, FC_OT, FC_VIN_UV, FC_LOF};

// One input port each for OV and UV (efe) and for OT (tadc)
static bool share_port(int a, int b) {
  // A loss of feedback needs a quiet error stream, so it never meets OV or UV
  auto port = [](int c) { return c == FC_OV || c == FC_UV || c == FC_LOF ? 0 : c == FC_OT ? 1 : 2 + c; };
  return port(a) == port(b);
}

static void random_responses(Tb& tb) {
  for (int r = 0; r < kRails; r++)
    for (int c = 0; c < kClasses; c++) tb.cfg_[r].resp[c] = int(rand_range(0, 3));
}

static void scenario(Tb& tb, const std::vector<Event>& events) {
  tb.reset();
  tb.in_.phase_map = split_map();
  for (int r = 0; r < kRails; r++) {
    tb.cfg_[r].wait = 0;
    tb.cfg_[r].retries = 1;
  }
  random_responses(tb);
  bring_up(tb);
  play(tb, events, 120);
  // Clear everything, then switch off
  for (int r = 0; r < kRails; r++) tb.in_.fault_clr[r] = 0x7F;
  tb.tick();
  tb.in_.rail_en.assign(kRails, false);
  tb.run(80);
}

// Pairs of classes on the two rails, one cycle and a few cycles apart
static void test_orders_across() {
  Tb tb;
  int runs = 0;
  const int gaps[] = {1, 2, 3, 6};
  for (int a : kAllClasses) {
    for (int b : kAllClasses) {
      for (int gap : gaps) {
        scenario(tb, {{a, 0, 0}, {b, kRails - 1, gap}});
        runs++;
      }
      if (!share_port(a, b)) {
        scenario(tb, {{a, 0, 0}, {b, kRails - 1, 0}});
        runs++;
      }
    }
  }
  for (int c = 0; c < kClasses; c++)
    if (tb.fired_[c] < 10) tb.error(std::string(kClassName[c]) + " fired only " + std::to_string(tb.fired_[c]) + " times");
  report("orders_across_rails", tb, "scenarios=" + std::to_string(runs));
}

// ---------------------------------------------------------------------------
// Directed orders of two and three classes

enum GapKind { GAP_SAME = 0, GAP_ONE, GAP_SEVERAL, kGapKinds };
static const char* kGapName[kGapKinds] = {"same", "one", "several"};
static const char* kStateName[] = {"off", "softstart", "on", "softstop", "shutdown", "wait", "latched"};
static const int kStartStates[] = {RAIL_SOFTSTART, RAIL_ON, RAIL_SOFTSTOP, RAIL_SHUTDOWN, RAIL_WAIT, RAIL_LATCHED};

// States from which a case starts: the detector table of the specification
static bool fires_in(int cls, int state) {
  const bool runs = state == RAIL_SOFTSTART || state == RAIL_ON || state == RAIL_SOFTSTOP;
  switch (cls) {
    case FC_UV:
      return state == RAIL_ON || state == RAIL_SOFTSTOP;
    case FC_OV:
      return runs || state == RAIL_SHUTDOWN || state == RAIL_WAIT;
    case FC_OT:
    case FC_VIN_UV:
      return state != RAIL_OFF;
    default:
      return runs;
  }
}

static std::string order_name(const std::vector<int>& classes, int gap_kind) {
  std::string name;
  for (size_t i = 0; i < classes.size(); i++)
    name += std::string(i ? (gap_kind == GAP_SAME ? "+" : "-") : "") + kClassName[classes[i]];
  return name + "_" + kGapName[gap_kind];
}

struct OrderCase {
  std::vector<int> classes;  // in order of decision; sorted for one cycle
  int gap_kind = GAP_ONE;
  int state = RAIL_ON;
  int rail = 0;
  int gap = 1;
  std::array<int, kClasses> resp{};
  uint32_t retries = 3;
  int setup = -1;  // class that brings the rail to SHUTDOWN, WAIT or LATCHED
};

// Verdict of one group of cases
struct OrderGroup {
  std::string name;
  std::vector<std::string> errors;
  unsigned cases = 0, complete = 0;
  std::string figures;
};

class OrderBench {
 public:
  explicit OrderBench(uint64_t seed) : rotation_(seed) {
    for (int n : {2, 3})
      for (int kind = 0; kind < kGapKinds; kind++)
        for_each_order(n, kind, [&](const std::vector<int>& classes) { tb_.cover("cp_order_" + order_name(classes, kind)); });
    for (int c = 0; c < kClasses; c++)
      for (int state : kStartStates)
        if (fires_in(c, state))
          for (int kind = 0; kind < kGapKinds; kind++)
            tb_.cover(std::string("cp_first_") + kClassName[c] + "_" + kStateName[state] + "_" + kGapName[kind]);
  }

  // Every ordered tuple of n distinct classes, or every set for one cycle
  static void for_each_order(int n, int kind, const std::function<void(const std::vector<int>&)>& visit) {
    for (int a = 0; a < kClasses; a++)
      for (int b = 0; b < kClasses; b++) {
        if (b == a || (kind == GAP_SAME && b < a)) continue;
        if (n == 2) {
          visit({a, b});
          continue;
        }
        for (int c = 0; c < kClasses; c++) {
          if (c == a || c == b || (kind == GAP_SAME && c < b)) continue;
          visit({a, b, c});
        }
      }
  }

  void run_kind(int kind, OrderGroup& group, OrderGroup& vin_group) {
    for (int n : {2, 3})
      for_each_order(n, kind, [&](const std::vector<int>& classes) {
        for (int state : kStartStates) {
          bool playable = false;
          for (size_t i = 0; i < (kind == GAP_SAME ? classes.size() : 1); i++) playable |= fires_in(classes[i], state);
          if (!playable) continue;
          for (int r = 0; r < kRails; r++) play(make_case(classes, kind, state, r), group, vin_group);
        }
      });
  }

  // Every order that is not listed as impossible completed at least once,
  // and no listed order ever did
  void closure(OrderGroup& group, const std::string& path) {
    std::map<std::string, std::string> impossible;
    std::FILE* file = std::fopen(path.c_str(), "r");
    if (!file) {
      group.errors.push_back("cannot read " + path);
      return;
    }
    char line[512];
    while (std::fgets(line, sizeof line, file)) {
      std::string text = line;
      text = text.substr(0, text.find('#'));
      const size_t first = text.find_first_not_of(" \t\r\n");
      if (first == std::string::npos) continue;
      const size_t group_end = text.find_first_of(" \t\r\n", first);
      const std::string group_name = text.substr(first, group_end - first);
      const size_t start = text.find_first_not_of(" \t\r\n", group_end);
      const size_t end = text.find_first_of(" \t\r\n", start);
      const std::string name = start == std::string::npos ? "" : text.substr(start, end - start);
      const size_t reason = text.find_first_not_of(" \t\r\n", end);
      if (group_name != "lvr_prot_orders") group.errors.push_back(group_name + " is not the group lvr_prot_orders");
      if (reason == std::string::npos) group.errors.push_back(name + " is listed without its rule");
      if (!tb_.cover_.count(name)) group.errors.push_back(name + " is listed but is no order of the testbench");
      impossible[name] = reason == std::string::npos ? "" : text.substr(reason);
    }
    std::fclose(file);
    unsigned points = 0;
    for (const auto& point : tb_.cover_) {
      if (point.first.rfind("cp_", 0) != 0) continue;
      const bool listed = impossible.count(point.first) != 0;
      points++;
      if (listed && point.second) group.errors.push_back(point.first + " is listed as impossible but completed");
      if (!listed && !point.second) group.errors.push_back(point.first + " never completed");
    }
    group.cases = points;
    group.figures = "points=" + std::to_string(points) + " impossible=" + std::to_string(impossible.size());
  }

  Tb tb_;

 private:
  std::mt19937_64 rotation_;
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rotation_); }

  OrderCase make_case(const std::vector<int>& classes, int kind, int state, int rail) {
    OrderCase oc;
    oc.classes = classes;
    oc.gap_kind = kind;
    oc.state = state;
    oc.rail = rail;
    for (int c = 0; c < kClasses; c++) oc.resp[c] = pick(0, 3);
    oc.retries = uint32_t(pick(0, 3));
    oc.gap = kind == GAP_SAME ? 0 : kind == GAP_ONE ? 1 : pick(2, 6);
    // From ON every earlier class restarts the rail, so the later ones can
    // find it switching again
    if (state == RAIL_ON) {
      for (size_t i = 0; i + 1 < classes.size(); i++) oc.resp[classes[i]] = pick(RESP_HICCUP, RESP_RETRY);
      oc.retries = 3;
      if (kind == GAP_SEVERAL) oc.gap = 6;
    }
    if (state == RAIL_SHUTDOWN || state == RAIL_WAIT || state == RAIL_LATCHED) {
      std::vector<int> free;
      for (int c : {FC_TOTAL_OC, FC_PHASE_OC, FC_VIN_UV, FC_OT})
        if (std::find(classes.begin(), classes.end(), c) == classes.end()) free.push_back(c);
      oc.setup = free[size_t(pick(0, int(free.size()) - 1))];
      if (state == RAIL_WAIT) oc.resp[oc.setup] = oc.retries ? pick(RESP_HICCUP, RESP_RETRY) : RESP_HICCUP;
      if (state == RAIL_LATCHED) oc.resp[oc.setup] = pick(0, 1) ? 3 : RESP_LATCH;
    }
    return oc;
  }

  // Inputs of one class decided in cycle d, keyed by their cycle
  enum Kind { EVENT, AFTER, QUIET };
  struct Input {
    uint64_t at;
    int cls;
    Kind kind;
  };
  static void schedule(std::vector<Input>& inputs, int cls, uint64_t d) {
    if (cls == FC_LOF) {
      inputs.push_back({d - 1, cls, QUIET});
      return;
    }
    inputs.push_back({d - (cls == FC_PHASE_OC ? 4 : 2), cls, EVENT});
    if (cls == FC_OT || cls == FC_VIN_UV) inputs.push_back({d - 1, cls, AFTER});
  }

  void drive(const OrderCase& oc, const std::vector<Input>& inputs) {
    const int r = oc.rail;
    const ProtConfig& c = tb_.cfg_[r];
    const uint64_t now = tb_.cycle_;
    bool ov = false, uv = false, quiet = false;
    for (const Input& in : inputs) {
      if (in.at != now) continue;
      if (in.kind == QUIET) quiet = true;
      if (in.kind == EVENT) switch (in.cls) {
          case FC_PHASE_OC:
            tb_.record(r, tb_.first_phase(r), int64_t(c.oc_lim) + 50, 0);
            break;
          case FC_TOTAL_OC:
            tb_.total(r, int64_t(c.toc_lim) + 16);
            break;
          case FC_OV:
            ov = true;
            break;
          case FC_UV:
            uv = true;
            break;
          case FC_OT:
            tb_.temp(tb_.first_phase(r), c.ot_th + 3);
            break;
          case FC_VIN_UV:
            tb_.vin(r, c.vin_uv - 5);
            break;
          default:
            break;
        }
      // The input comes back at once, so that a restart is allowed
      if (in.kind == AFTER && in.cls == FC_OT) tb_.temp(tb_.first_phase(r), c.ot_rel - 50);
      if (in.kind == AFTER && in.cls == FC_VIN_UV) tb_.vin(r, 2400);
    }

    // One sample of the rail in every cycle but the quiet one. A sample of
    // zero error saturated at the absolute check is beyond both the
    // overvoltage and the undervoltage threshold, the only way both fire.
    tb_.in_.ref_abs_check[r] = false;
    if (ov && uv) {
      tb_.sample(r, 0, true);
      tb_.in_.ref_abs_check[r] = true;
    } else if (ov) {
      tb_.sample(r, -16 * int64_t(c.ov_th) - 40);
    } else if (uv) {
      tb_.sample(r, 16 * int64_t(c.uv_th) + 40);
    } else if (!quiet) {
      tb_.sample(r, 0);
    }
    if (quiet && (ov || uv)) lof_blocked_ = true;

    for (int k = 0; k < kRails; k++) {
      const int state = tb_.model().rail(k).state;
      tb_.in_.ref_ss_done[k] = state == RAIL_SOFTSTART && (k != r || now >= ss_free_);
    }
  }

  void play(const OrderCase& oc, OrderGroup& group, OrderGroup& vin_group) {
    Tb& tb = tb_;
    const int r = oc.rail;
    tb.reset();
    tb.in_.phase_map = split_map();
    tb.ref_auto_ = false;
    tb.temp_stream_ = false;
    for (int k = 0; k < kRails; k++) {
      tb.stream_on_[k] = false;
      ProtConfig& c = tb.cfg_[k];
      c.resp.fill(RESP_HICCUP);
      c.wait = 0;
      c.lof = 0;
      c.oc_cnt = 1;
    }
    ProtConfig& cfg = tb.cfg_[r];
    for (int c = 0; c < kClasses; c++) cfg.resp[c] = oc.resp[c];
    cfg.retries = oc.retries;
    cfg.lof = 1;
    cfg.wait = oc.state == RAIL_WAIT ? 1 : 0;
    const size_t errors_before = tb.errors_.size();
    const unsigned mismatches_before = tb.mismatches_;
    std::vector<Input> inputs;
    std::vector<int> states;  // model state in each cycle from the case start
    std::vector<uint32_t> fired;
    const uint64_t start = tb.cycle_;
    auto cycle = [&] {
      drive(oc, inputs);
      states.push_back(tb.model().rail(r).state);
      tb.tick();
      fired.push_back(tb.model().rail(r).fired);
    };
    auto until = [&](int state, int limit) {
      for (int i = 0; i < limit && tb.model().rail(r).state != state; i++) cycle();
      return tb.model().rail(r).state == state;
    };

    // Bring the rail to the starting state
    ss_free_ = oc.state == RAIL_SOFTSTART ? UINT64_MAX : 0;
    lof_blocked_ = false;
    for (int k = 0; k < kRails; k++) tb.in_.rail_en[k] = true;
    bool reached = oc.state == RAIL_SOFTSTART ? until(RAIL_SOFTSTART, 20) : until(RAIL_ON, 20);
    if (oc.state != RAIL_SOFTSTART)
      for (int i = 0; i < 4; i++) cycle();
    if (oc.state == RAIL_SOFTSTOP) {
      tb.in_.rail_en[r] = false;
      cycle();
      tb.in_.rail_en[r] = true;
      reached = reached && tb.model().rail(r).state == RAIL_SOFTSTOP;
    }
    uint64_t d = tb.cycle_ + 6;
    if (oc.state == RAIL_SHUTDOWN) {
      d = tb.cycle_ + 8;
      schedule(inputs, oc.setup, d - 1);
    }
    if (oc.state == RAIL_WAIT || oc.state == RAIL_LATCHED) {
      schedule(inputs, oc.setup, tb.cycle_ + 6);
      reached = reached && until(oc.state, 20);
      d = tb.cycle_ + 6;
    }
    if (oc.state == RAIL_SOFTSTART) ss_free_ = d;
    if (!reached) tb.error(std::string("rail did not reach ") + kStateName[oc.state]);

    // The classes, decided gap cycles apart
    std::vector<uint64_t> at;
    for (size_t i = 0; i < oc.classes.size(); i++) {
      at.push_back(d + uint64_t(oc.gap) * i);
      schedule(inputs, oc.classes[i], at.back());
    }
    while (tb.cycle_ < at.back() + 30) cycle();

    // What the model decided, and whether the RTL agreed throughout
    auto fired_at = [&](int cls, uint64_t when) { return (fired[size_t(when - start)] >> cls) & 1; };
    auto state_at = [&](uint64_t when) { return states[size_t(when - start)]; };
    bool complete = true;
    bool vin_stopped = false;
    for (size_t i = 0; i < oc.classes.size(); i++) {
      complete = complete && fired_at(oc.classes[i], at[i]);
      const int s = state_at(at[i]);
      if (oc.classes[i] == FC_VIN_UV && (s == RAIL_SHUTDOWN || s == RAIL_WAIT || s == RAIL_LATCHED)) vin_stopped = true;
    }
    if (state_at(d) != oc.state) tb.error(std::string("case not in ") + kStateName[oc.state] + " at its first decision");
    bool first_fired = false;
    for (size_t i = 0; i < (oc.gap_kind == GAP_SAME ? oc.classes.size() : 1); i++)
      first_fired = first_fired || (fires_in(oc.classes[i], oc.state) && fired_at(oc.classes[i], d));
    if (!first_fired && !lof_blocked_) tb.error(std::string("first class did not fire from ") + kStateName[oc.state]);
    const bool passed = tb.errors_.size() == errors_before && tb.mismatches_ == mismatches_before;

    OrderGroup& target = vin_stopped ? vin_group : group;
    target.cases++;
    std::string label = order_name(oc.classes, oc.gap_kind) + " from " + kStateName[oc.state] + " rail " +
                        std::to_string(r) + " gap " + std::to_string(oc.gap);
    if (!passed) {
      std::string trace = label + ":";
      for (uint64_t t = d - 2; t < at.back() + 4; t++)
        trace += " " + std::string(kStateName[state_at(t)]) + (fired[t - start] ? "*" : "");
      if (tb.mismatches_ != mismatches_before && tb.errors_.size() == errors_before)
        tb.errors_.push_back("RTL differs from the model");
      for (size_t i = errors_before; i < tb.errors_.size(); i++) target.errors.push_back(trace + " " + tb.errors_[i]);
      tb.errors_.resize(errors_before);
      return;
    }
    if (complete) target.complete++;

    // Cover points of the cases that ran with their expected outcome
    if (complete) tb.cover("cp_order_" + order_name(oc.classes, oc.gap_kind))++;
    if (complete) tb.cover("from_" + std::string(kStateName[oc.state]) + "_" + order_name(oc.classes, oc.gap_kind))++;
    for (size_t i = 0; i < (oc.gap_kind == GAP_SAME ? oc.classes.size() : 1); i++)
      if (fired_at(oc.classes[i], d))
        tb.cover(std::string("cp_first_") + kClassName[oc.classes[i]] + "_" + kStateName[oc.state] + "_" +
                 kGapName[oc.gap_kind])++;
  }

  uint64_t ss_free_ = 0;
  bool lof_blocked_ = false;  // a sample took the quiet cycle of loss of feedback
};

static void report_group(const OrderGroup& group, uint64_t cycles) {
  const std::string full = "prot_" + kBuild + "_" + group.name;
  for (size_t i = 0; i < std::min<size_t>(group.errors.size(), 10); i++)
    std::printf("  %s: %s\n", full.c_str(), group.errors[i].c_str());
  const std::string figures = group.figures.empty() ? "cases=" + std::to_string(group.cases) +
                                                          " complete=" + std::to_string(group.complete)
                                                    : group.figures;
  std::printf("  %s: cycles=%" PRIu64 " errors=%zu %s\n", full.c_str(), cycles, group.errors.size(), figures.c_str());
  if (group.cases == 0)
    std::printf("RESULT %s FAIL no cases\n", full.c_str());
  else if (group.errors.empty())
    std::printf("RESULT %s PASS\n", full.c_str());
  else
    std::printf("RESULT %s FAIL %s\n", full.c_str(), group.errors[0].c_str());
  std::fflush(stdout);
}

// Cases whose input undervoltage is decided in SHUTDOWN, WAIT or LATCHED
// are reported apart, as are the cover points against the impossible list
static void test_directed_orders(uint64_t seed, const std::string& impossible) {
  OrderBench bench(seed);
  OrderGroup vin_group{"orders_vin_uv_stopped"};
  const char* names[kGapKinds] = {"orders_same_cycle", "orders_one_cycle", "orders_several_cycles"};
  for (int kind = 0; kind < kGapKinds; kind++) {
    OrderGroup group{names[kind]};
    bench.run_kind(kind, group, vin_group);
    report_group(group, bench.tb_.cycle_);
  }
  report_group(vin_group, bench.tb_.cycle_);
  OrderGroup closure{"orders_closure"};
  bench.closure(closure, impossible);
  report_group(closure, bench.tb_.cycle_);
}

// A W1C clear at every offset around a new event of a class whose capture is full
static void test_w1c_race() {
  Tb tb;
  int runs = 0;
  unsigned set_wins = 0;
  for (int cls : {FC_OT, FC_OV}) {
    for (int offset = -2; offset <= 4; offset++) {
      tb.reset();
      tb.cfg_[0].resp.fill(RESP_LATCH);
      bring_up(tb);
      // First event fills the capture; the rail latches
      tb.inject(FC_UV, 0);
      tb.run(30);
      // Overtemperature still records in LATCHED; OV does not, so use WAIT
      if (cls == FC_OV) {
        tb.in_.fault_clr[0] = 0x7F;
        tb.in_.rail_en[0] = false;
        tb.run(5);
        tb.cfg_[0].resp.fill(RESP_HICCUP);
        tb.cfg_[0].wait = 8;
        tb.in_.rail_en[0] = true;
        tb.run_until(0, RAIL_ON, 400);
        tb.run(20);
        tb.inject(FC_UV, 0);
        tb.run(6);
      }
      tb.inject(cls, 0);
      tb.run(40);
      tb.inject(cls, 0);  // second event: capture full, so LOST counts
      tb.run(40);
      // Race: clear in decision cycle D = T + 2 + offset - 2
      const uint64_t t = tb.cycle_;
      for (int i = -3; i <= 6; i++) {
        const uint64_t now = tb.cycle_;
        if (now == t + 3) tb.inject(cls, 0);
        if (int64_t(now) == int64_t(t) + 3 + 2 + offset) tb.in_.fault_clr[0] = 1u << cls;
        tb.tick();
      }
      tb.run(6);
      const bool bit = (tb.status(0) >> cls) & 1;
      if (offset <= 0 && !bit) tb.error(std::string(kClassName[cls]) + " bit clear after a clear before or with the event");
      if (offset == 0 && bit && tb.lost(0, cls) == 0 && (tb.cap_value(0, cls) >> 31)) set_wins++;
      if (offset > 0 && bit) tb.error(std::string(kClassName[cls]) + " bit set after a clear following the event");
      runs++;
    }
  }
  if (set_wins != 2) tb.error("set-wins case seen " + std::to_string(set_wins) + " times of 2");
  report("w1c_race", tb, "runs=" + std::to_string(runs));
}

static void test_lost_and_captures() {
  Tb tb;
  tb.reset();
  tb.in_.phase_map = split_map();
  tb.cfg_[0].resp.fill(RESP_LATCH);
  bring_up(tb);
  tb.inject(FC_OT, 0);
  tb.run(20);
  // Overtemperature keeps recording while latched
  for (int i = 0; i < 20; i++) {
    tb.temp(tb.first_phase(0), tb.cfg_[0].ot_th + uint32_t(i));
    tb.run(3);
  }
  tb.run(5);
  const uint32_t lost = tb.lost(0, FC_OT);
  if (lost != 15) tb.error("OT LOST " + std::to_string(lost) + ", expected 15");
  const uint32_t cap = tb.cap_value(0, FC_OT);
  if ((cap & 0xFFFF) != tb.cfg_[0].ot_th + 3 || ((cap >> 16) & 0x1F) != uint32_t(tb.first_phase(0)))
    tb.error("OT capture does not hold the first event");
  tb.in_.fault_clr[0] = 1u << FC_OT;
  tb.run(4);
  if (tb.lost(0, FC_OT) || tb.cap_value(0, FC_OT) || tb.status(0)) tb.error("clear left OT state behind");
  if (tb.first_fault(0)) tb.error("FIRST_FAULT not zero with every bit clear");
  char fig[80];
  std::snprintf(fig, sizeof fig, "lost=%u cap=0x%08x", lost, cap);
  report("lost_and_captures", tb, fig);
}

static void test_ov_hold() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].wait = 0;
  bring_up(tb);
  tb.err_level_[0] = -16 * int64_t(tb.cfg_[0].ov_th) - 200;  // output stays high
  unsigned hold_cycles = 0;
  for (int i = 0; i < 300; i++) {
    tb.tick();
    if (tb.hold_low(0)) hold_cycles++;
  }
  if (hold_cycles < 250) tb.error("overvoltage hold did not stay on");
  if (tb.lost(0, FC_OV) != 0) tb.error("overvoltage refired during the hold");
  // Output falls below the release level
  tb.err_level_[0] = -16 * int64_t(tb.cfg_[0].ov_rel) + 60;
  tb.run(60);
  if (tb.hold_low(0)) tb.error("hold did not release");
  tb.err_level_[0] = 0;
  tb.run_until(0, RAIL_ON, 400);
  // Down-slew: the DAC steps down and the output follows one sample later
  for (int i = 0; i < 40; i++) {
    tb.in_.ref_dac[0] -= 20;
    tb.err_level_[0] = -8 * 20 + 20;
    tb.run(kSamplePeriod);
  }
  tb.err_level_[0] = 0;
  tb.run(100);
  report("ov_hold_release", tb, "hold_cycles=" + std::to_string(hold_cycles));
}

// Overvoltage hold with the error stream stopped: the hold ends at its limit
// (PROT_OV_HOLD = 2, 2048 cycles) and the rail latches; with a limit of 0 it
// holds until a sample releases it
static void test_ov_hold_limit() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_LATCH);
  tb.cfg_[0].ov_hold = 2;
  bring_up(tb);
  tb.inject(FC_OV, 0);
  tb.stream_on_[0] = false;
  tb.tick();
  unsigned hold_cycles = 0;
  for (int i = 0; i < 3000; i++) {
    tb.tick();
    if (tb.hold_low(0)) hold_cycles++;
  }
  if (hold_cycles != 2048) tb.error("hold lasted " + std::to_string(hold_cycles) + " cycles, limit 2048");
  if (tb.state(0) != RAIL_LATCHED) tb.error("rail not LATCHED after the hold limit");
  if ((tb.status(0) >> FC_LOF) & 1) tb.error("loss of feedback fired during the hold");

  // no limit: the hold stays until a release sample
  tb.in_.rail_en[0] = false;
  tb.run(4);
  tb.stream_on_[0] = true;
  tb.cfg_[0].ov_hold = 0;
  tb.in_.fault_clr[0] = 0x7F;
  tb.run(4);
  bring_up(tb);
  tb.inject(FC_OV, 0);
  tb.stream_on_[0] = false;
  tb.tick();
  unsigned unlimited = 0;
  for (int i = 0; i < 5000; i++) {
    tb.tick();
    if (tb.hold_low(0)) unlimited++;
  }
  if (!tb.hold_low(0)) tb.error("hold without a limit ended after " + std::to_string(unlimited) + " cycles");
  tb.stream_on_[0] = true;
  tb.err_level_[0] = 0;
  tb.run(100);
  if (tb.hold_low(0)) tb.error("release sample did not end the hold");
  report("ov_hold_limit", tb, "hold_cycles=" + std::to_string(hold_cycles));
}

// Undervoltage must not fire while switching is not permitted
static void test_no_uv() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].wait = 1;
  // OFF
  tb.err_level_[0] = 16 * int64_t(tb.cfg_[0].uv_th) + 100;
  tb.run(100);
  tb.err_level_[0] = 0;
  // Pre-bias
  tb.in_.ref_prebias[0] = true;
  tb.in_.rail_en[0] = true;
  tb.ref_auto_ = false;
  tb.run(10);
  tb.err_level_[0] = 16 * int64_t(tb.cfg_[0].uv_th) + 100;
  tb.run(100);
  tb.err_level_[0] = 0;
  tb.in_.ref_prebias[0] = false;
  tb.ref_auto_ = true;
  tb.run_until(0, RAIL_ON, 400);
  tb.run(20);
  // After another class shut the rail down
  tb.inject(FC_OT, 0);
  tb.run(3);
  tb.err_level_[0] = 16 * int64_t(tb.cfg_[0].uv_th) + 100;
  tb.run(600);
  tb.err_level_[0] = 0;
  tb.run(800);
  if ((tb.status(0) >> FC_UV) & 1) tb.error("undervoltage recorded while switching was not permitted");
  report("no_uv_when_off", tb, "");
}

// One slew of rail 0's reference by `step` DAC codes per sample to `to`,
// with the output following at `follow` codes per sample, or falling to
// `collapse` codes after `collapse_after` samples when that is not negative.
// Samples carry the ADC's saturation. Returns the samples driven.
struct Slew {
  int64_t to = 0, step = 0, follow = 0;
  int collapse_after = -1;
  int64_t collapse = 0;
  int settle = 200;  // samples after the slew
};

static int drive_slew(Tb& tb, const Slew& s, std::function<bool()> stop = [] { return false; }) {
  int64_t ref = tb.in_.ref_dac[0];
  int64_t out = ref;
  int samples = 0;
  const int64_t dir = s.to > ref ? 1 : -1;
  int after = 0;
  while (after < s.settle && !stop()) {
    if (int(tb.cycle_ % kSamplePeriod) == tb.offset_[0]) {
      if (ref != s.to) ref = dir > 0 ? std::min(ref + s.step, s.to) : std::max(ref - s.step, s.to);
      if (s.collapse_after >= 0 && samples >= s.collapse_after)
        out = s.collapse;
      else if (out != ref)
        out = dir > 0 ? std::min(out + s.follow, ref) : std::max(out - s.follow, ref);
      tb.in_.ref_dac[0] = uint32_t(ref);
      // The error sample sees the DAC code of this cycle, 16 error units per code
      int64_t err = (ref - out) * 8;
      bool sat = false;
      if (err > 4095) err = 4095, sat = true;
      if (err < -4096) err = -4096, sat = true;
      tb.sample(0, err, sat);
      samples++;
      if (ref == s.to) after++;
    }
    tb.tick();
  }
  return samples;
}

// Held thresholds of the specification's example: a fast up-slew that the
// output follows at half the rate and a down-slew that saturates the error
// trip nothing, a collapse inside the ADC's range trips at once, and a
// saturated collapse trips when the allowance covers the gap
static void test_slew_hold() {
  std::string figures;
  {
    Tb tb;
    tb.reset();
    tb.in_.ref_dac[0] = 3000;
    bring_up(tb);
    drive_slew(tb, Slew{4200, 64, 32});
    drive_slew(tb, Slew{3000, 64, 32});
    if (tb.status(0)) tb.error("a slew the output follows at half its rate fired " + std::to_string(tb.status(0)));
    if (tb.state(0) != RAIL_ON) tb.error("rail left ON during the slews");
    report("slew_hold", tb, "");
  }
  {
    Tb tb;
    tb.reset();
    tb.in_.ref_dac[0] = 3000;
    bring_up(tb);
    const uint64_t start = tb.cycle_;
    drive_slew(tb, Slew{3400, 64, 32, 3, 2700}, [&] { return tb.status(0) != 0; });
    const uint64_t samples = (tb.cycle_ - start) / kSamplePeriod;
    if (tb.status(0) != (1u << FC_UV)) tb.error("collapse inside the range not caught as undervoltage");
    if (samples > 8) tb.error("collapse inside the range caught after " + std::to_string(samples) + " samples");
    figures += "inside_samples=" + std::to_string(samples);
    report("slew_collapse", tb, figures);
  }
  {
    Tb tb;
    tb.reset();
    tb.in_.ref_dac[0] = 3000;
    bring_up(tb);
    const uint64_t start = tb.cycle_;
    // The output leaves the window at the 7th sample, and by the 12th the
    // held bound is beyond the ADC's range, so the saturated samples wait
    // for the allowance to cover the gap of at most 1200 codes
    Slew s{4200, 64, 32, 12, 0};
    s.settle = 2000;
    drive_slew(tb, s, [&] { return tb.status(0) != 0; });
    const uint64_t samples = (tb.cycle_ - start) / kSamplePeriod;
    if (tb.status(0) != (1u << FC_UV)) tb.error("saturated collapse during a slew not caught");
    if (samples <= 20 || samples > 1200 + 10)
      tb.error("saturated collapse caught after " + std::to_string(samples) + " samples");
    figures = "saturated_samples=" + std::to_string(samples);
    report("slew_collapse_saturated", tb, figures);
  }
}

static void test_single_classes() {
  Tb tb;
  int runs = 0;
  for (int cls : kAllClasses) {
    scenario(tb, {{cls, 0, 0}});
    runs++;
    if (kRails > 1) {
      scenario(tb, {{cls, 1, 0}});
      runs++;
    }
  }
  report("each_class", tb, "scenarios=" + std::to_string(runs));
}

// Absolute overvoltage in PARK with pre-bias set
static void test_park_abs() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_LATCH);
  tb.ref_auto_ = false;
  tb.in_.rail_en[0] = true;
  tb.in_.ref_prebias[0] = true;
  tb.run(10);
  tb.in_.ref_dac[0] = tb.cfg_[0].ov_abs;
  tb.run(kSamplePeriod);
  tb.in_.ref_abs_check[0] = true;
  tb.err_level_[0] = 0;
  tb.stream_on_[0] = false;
  tb.run(3);
  tb.sample(0, 200);  // below the limit: no fault
  tb.run(kSamplePeriod);
  if (tb.status(0)) tb.error("absolute check fired below the limit");
  tb.sample(0, -5);  // at or above the limit
  tb.tick();
  tb.run(2);
  const bool held = tb.hold_low(0);
  tb.in_.ref_abs_check[0] = false;
  tb.stream_on_[0] = true;
  tb.run(40);
  if (!((tb.status(0) >> FC_OV) & 1)) tb.error("absolute check did not raise overvoltage");
  if (!held) tb.error("no overvoltage hold 3 cycles after the sample");
  report("park_absolute_ov", tb, "");
}

// Saturated codes of the error ADC, in efe_err units (1/16 code)
static constexpr int64_t kSatLow = -4096;
static constexpr int64_t kSatHigh = 4080;

// True in the cycles where rail r's sample slot falls
static bool sample_slot(const Tb& tb, int r) { return int(tb.cycle_ % kSamplePeriod) == tb.offset_[r]; }

// A start into a pre-biased output. While OFF the DAC is 0, so ov_ref is 0
// and every sample reads saturated negative. The enable is placed so that
// one of these samples has its efe_valid in S + k, k from -2 to 1, with S
// the prot_start cycle. ref_prebias and the PROT_OV_ABS code follow in
// S + 1, as lvr_ref gives them. None of these samples may fire.
static void test_prebias_start_sweep() {
  Tb tb;
  int runs = 0;
  std::string seen;
  for (int r = 0; r < kRails; r++) {
    for (int k = -2; k <= 1; k++) {
      tb.reset();
      tb.in_.phase_map = split_map();
      tb.ref_auto_ = false;
      tb.stream_on_.assign(kRails, false);
      tb.in_.ref_dac.assign(kRails, 0);
      tb.run(40);
      while (!sample_slot(tb, r)) tb.tick();
      // the slot in T = S + k, with S = E + 1 for the enable in E
      const uint64_t t = tb.cycle_ + 3 * kSamplePeriod;
      const uint64_t enable = t - uint64_t(k) - 1;
      bool started = false;
      uint64_t start_at = 0;
      bool fault = false;
      while (tb.cycle_ <= t + 12) {
        if (tb.cycle_ == enable) tb.in_.rail_en[r] = true;
        if (started) {
          tb.in_.ref_prebias[r] = true;
          tb.in_.ref_dac[r] = tb.cfg_[r].ov_abs;
        }
        if (sample_slot(tb, r)) tb.sample(r, kSatLow, true);
        started = started || tb.model().rail(r).start;
        if (tb.model().rail(r).start) start_at = tb.cycle_;
        tb.tick();
        fault = fault || tb.status(r) != 0 || tb.hold_low(r) || tb.shutdown(r);
      }
      const int offset = int(int64_t(t) - int64_t(start_at));
      seen += std::string(seen.empty() ? "" : ",") + std::to_string(offset) + (fault ? ":trip" : ":clean");
      if (start_at != enable + 1) tb.error("prot_start not in the cycle after the enable");
      if (offset != k) tb.error("sample placed at S" + std::to_string(offset) + ", wanted S" + std::to_string(k));
      if (fault) tb.error("sample at S" + std::to_string(k) + " raised overvoltage");
      if (tb.state(r) != RAIL_SOFTSTART) tb.error("rail left SOFTSTART after the sample at S" + std::to_string(k));
      runs++;
    }
  }
  if (tb.fired_[FC_OV] != 0) tb.error("the model fired overvoltage");
  report("prebias_start_sweep", tb, "starts=" + std::to_string(runs) + " sample_at_s_plus=" + seen);
}

// Three samples 200 codes above the reference, then the output below it by
// the converter's whole range. Overvoltage fires on the first and holds
// without a limit; the first saturated positive sample is a release sample.
struct HoldRun {
  std::vector<uint64_t> decided;  // decision cycles of the driven samples
  uint64_t hold_from = 0, hold_to = 0;
};

static HoldRun drive_hold(Tb& tb, int r, int high_samples, int64_t later, bool later_sat, int cycles,
                          const std::function<void()>& each = [] {}) {
  HoldRun run;
  tb.stream_on_[r] = false;
  while (!sample_slot(tb, r)) tb.tick();
  int n = 0;
  bool held = false;
  for (int i = 0; i < cycles; i++) {
    each();
    if (sample_slot(tb, r)) {
      if (n < high_samples)
        tb.sample(r, -16 * 200);
      else
        tb.sample(r, later, later_sat);
      run.decided.push_back(tb.cycle_ + 2);
      n++;
    }
    tb.tick();
    if (tb.hold_low(r) && !held) run.hold_from = tb.cycle_;
    if (tb.hold_low(r)) run.hold_to = tb.cycle_;
    held = held || tb.hold_low(r);
  }
  return run;
}

static void test_ov_hold_saturated_release() {
  Tb tb;
  std::string figures;
  for (int r = 0; r < kRails; r++) {
    tb.reset();
    tb.in_.phase_map = split_map();
    for (auto& c : tb.cfg_) c.ov_hold = 0;
    bring_up(tb);
    const uint64_t lost_before = tb.lost(r, FC_OV);
    HoldRun run = drive_hold(tb, r, 3, kSatHigh, true, 4 * kSamplePeriod + 4);
    const uint64_t release = run.decided[3];
    if (run.hold_from != run.decided[0] + 1) tb.error("hold did not begin in D + 1 of the first sample");
    if (run.hold_to != release) tb.error("hold did not end at the decision of the first saturated positive sample");
    if (tb.state(r) != RAIL_WAIT) tb.error("rail not in WAIT after the hold ended");
    if (tb.lost(r, FC_OV) != lost_before) tb.error("overvoltage fired again during the hold");

    // saturated positive samples go on through the wait; the restart comes
    // wait x 1024 cycles after the first WAIT cycle
    uint64_t start_at = 0;
    for (int i = 0; i < 1200 && !start_at; i++) {
      if (sample_slot(tb, r)) tb.sample(r, kSatHigh, true);
      tb.tick();
      if (tb.start(r)) start_at = tb.cycle_;
    }
    if (start_at != release + 1 + 1024 * uint64_t(tb.cfg_[r].wait)) tb.error("restart not wait x 1024 cycles after WAIT");
    if (tb.retry_count(r) != 1) tb.error("RETRY_COUNT not 1 at the restart");
    tb.stream_on_[r] = true;
    tb.run_until(r, RAIL_ON, 400);
    tb.run(40);
    figures += " rail" + std::to_string(r) + "_hold=" + std::to_string(run.hold_to + 1 - run.hold_from) +
               "_restart_after=" + std::to_string(start_at - release);
  }
  report("ov_hold_saturated_release", tb, figures);
}

// The same hold, but the output stays above the reference's range and
// software clears RAIL_CTRL.EN during the hold: OFF in the next cycle
static void test_ov_hold_disable() {
  Tb tb;
  std::string figures;
  for (int r = 0; r < kRails; r++) {
    tb.reset();
    tb.in_.phase_map = split_map();
    for (auto& c : tb.cfg_) c.ov_hold = 0;
    bring_up(tb);
    HoldRun run = drive_hold(tb, r, 3, kSatLow, true, 2000);
    if (!tb.hold_low(r)) tb.error("hold did not run until the enable was cleared");
    const uint64_t clear_at = tb.cycle_;
    tb.in_.rail_en[r] = false;
    bool late = false;
    for (int i = 0; i < 400; i++) {
      if (sample_slot(tb, r)) tb.sample(r, kSatLow, true);
      tb.tick();
      if (tb.state(r) != RAIL_OFF || tb.hold_low(r) || tb.shutdown(r)) late = true;
    }
    if (late) tb.error("rail not OFF from the cycle after the enable was cleared");
    if (!((tb.status(r) >> FC_OV) & 1)) tb.error("OV status lost on the way to OFF");
    figures += " rail" + std::to_string(r) + "_hold_from=" + std::to_string(run.hold_from) +
               "_cleared=" + std::to_string(clear_at);
    tb.stream_on_[r] = true;
    tb.run(40);
  }
  report("ov_hold_disable", tb, figures);
}

// The absolute check trips in PARK, so the DAC sits at PROT_OV_ABS during
// the hold, and the output below it reads saturated positive. The first
// such sample ends the hold, well before the reset limit of 102,400 cycles.
static void test_abs_hold_release() {
  Tb tb;
  std::string figures;
  for (int r = 0; r < kRails; r++) {
    tb.reset();
    tb.in_.phase_map = split_map();
    tb.cfg_[r].resp.fill(RESP_LATCH);
    tb.ref_auto_ = false;
    tb.stream_on_.assign(kRails, false);
    tb.in_.rail_en[r] = true;
    tb.run_until(r, RAIL_SOFTSTART, 20);
    tb.in_.ref_prebias[r] = true;
    tb.in_.ref_dac[r] = tb.cfg_[r].ov_abs;
    tb.run(kSamplePeriod);
    tb.in_.ref_abs_check[r] = true;
    while (!sample_slot(tb, r)) tb.tick();
    tb.sample(r, -5);
    tb.tick();
    tb.in_.ref_abs_check[r] = false;
    tb.run(4);
    if (!tb.hold_low(r)) tb.error("absolute check did not start the hold");
    uint64_t first = 0, ended = 0;
    for (int i = 0; i < 20 * kSamplePeriod && !ended; i++) {
      if (sample_slot(tb, r)) {
        tb.sample(r, kSatHigh, true);
        if (!first) first = tb.cycle_;
      }
      tb.tick();
      if (!tb.hold_low(r)) ended = tb.cycle_;
    }
    if (!ended || ended != first + 3) tb.error("hold did not end in D + 1 of the first saturated positive sample");
    tb.run(4);
    if (tb.state(r) != RAIL_LATCHED) tb.error("rail not LATCHED after the hold (response latch)");
    figures += " rail" + std::to_string(r) + "_ended_after=" + std::to_string(ended ? ended - first : 0);
    tb.in_.rail_en[r] = false;
    tb.run(10);
  }
  report("abs_hold_saturated_release", tb, figures);
}

// prot_shutdown or prot_hold_low exactly 3 cycles after the faulting input
static void test_response_time() {
  Tb tb;
  int runs = 0;
  for (int cls : kAllClasses) {
    if (cls == FC_LOF) continue;
    tb.reset();
    tb.in_.phase_map = split_map();
    tb.cfg_[0].resp.fill(RESP_HICCUP);
    bring_up(tb);
    while ((tb.cycle_ % kSamplePeriod) == uint64_t(tb.offset_[0])) tb.tick();
    tb.inject(cls, 0);
    // a current record is decided in T + 4, every other input in T + 2
    const int delay = cls == FC_PHASE_OC ? 5 : 3;
    bool seen[6] = {};
    for (int k = 0; k <= delay; k++) {
      seen[k] = tb.shutdown(0) || tb.hold_low(0);
      tb.tick();
    }
    bool exact = seen[delay];
    for (int k = 0; k < delay; k++) exact = exact && !seen[k];
    if (!exact)
      tb.error(std::string(kClassName[cls]) + ": response not exactly " + std::to_string(delay) +
               " cycles after the input");
    tb.run(50);
    runs++;
  }
  report("response_3_cycles", tb, "classes=" + std::to_string(runs));
}

// Predicted-peak phase overcurrent at and around the limit: the cut of
// every event comes exactly 4 cycles after its record
static void test_oc_predicted_peak() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].oc_cnt = 15;  // cuts only, no fault
  bring_up(tb);
  const int p = tb.first_phase(0);
  struct Case {
    uint32_t ind, vin, dac, ton, lim;
    int64_t i;
    bool retire, event;
    const char* what;
  };
  // Half ripple of the first cases: 45,000 x 12,800 / (6,400 x 150) = 600 LSB
  const Case cases[] = {
      {150, 2400, 3000, 12800, 0x3C00, 14720, false, false, "spec example below"},
      {150, 2400, 3000, 12800, 0x3C00, 14800, false, true, "spec example above"},
      {150, 2400, 3000, 12800, 0x3C00, 14760, false, false, "peak exactly at the limit"},
      {150, 2400, 3000, 12800, 0x3C00, 14761, false, true, "peak one LSB above"},
      {0, 2400, 3000, 12800, 0x3C00, 0x3C00, false, false, "no inductance, at the limit"},
      {0, 2400, 3000, 12800, 0x3C00, 0x3C01, false, true, "no inductance, above"},
      {150, 140, 3000, 12800, 0x3C00, 0x3C00, false, false, "Vin below Vout, at the limit"},
      {150, 140, 3000, 12800, 0x3C00, 0x3C01, false, true, "Vin below Vout, above"},
      {150, 150, 3000, 400000, 0x3C00, 0x3C00, false, false, "Vin equal to Vout"},
      {150, 2400, 3000, 12800, 0, 0, true, false, "retirement"},
      {150, 2400, 3000, 12800, 0, -4, false, true, "negative sample, limit 0"},
      {1023, 4095, 0, 0xFFFFF, 0x7FFF, -32768, false, false, "widest products"},
      {1, 4095, 0, 0xFFFFF, 0x7FFF, 0x7FFF, false, true, "at the limit with the widest ripple"},
      {1023, 4095, 0, 0, 0x7FFF, 32767, false, false, "largest sample, no on-time"},
  };
  int runs = 0, events = 0;
  for (const Case& c : cases) {
    tb.in_.ff_vin[0] = c.vin;
    tb.in_.ref_dac[0] = c.dac;
    tb.in_.ph_ind[p] = c.ind;
    tb.cfg_[0].oc_lim = c.lim;
    tb.run(3);
    const bool model_event = oc_event(c.i, c.ton, c.vin, c.dac, c.ind, c.lim) && !c.retire;
    if (model_event != c.event) tb.error(std::string("model disagrees with the worked case: ") + c.what);
    tb.record(0, p, c.i, c.ton, false);
    tb.in_.isn_retire = c.retire;
    bool cut[6] = {};
    for (int k = 0; k < 6; k++) {
      tb.tick();
      cut[k] = (tb.oc_cut() >> p) & 1;
    }
    // cut[k] is the value in cycle T + 1 + k
    bool ok = true;
    for (int k = 0; k < 6; k++) ok = ok && cut[k] == (c.event && k == 3);
    if (!ok) tb.error(std::string("prot_oc_cut not as the rule gives: ") + c.what);
    events += c.event;
    runs++;
    tb.run(20);
  }
  if (tb.fired_[FC_PHASE_OC] != 0) tb.error("phase overcurrent fired below its count");
  report("oc_predicted_peak", tb, "cases=" + std::to_string(runs) + " events=" + std::to_string(events));
}

// The consecutive count of the specification's example: events of phase 4
// 400 cycles apart, the third fires; a non-event restarts the count; a
// start clears it
static void test_oc_count() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].oc_cnt = 3;
  tb.cfg_[0].wait = 1;
  bring_up(tb);
  const int p = 4;
  const int64_t hot = 0x3C00 + 100, cool = 1000;
  tb.in_.ff_vin[0] = 2400;
  auto send = [&](int64_t i) {
    tb.record(0, p, i, 12800);
    tb.tick();
  };
  uint64_t fire_record = 0;
  for (int n = 0; n < 3; n++) {
    if (n) tb.run(399);
    fire_record = tb.cycle_;
    send(hot);
  }
  tb.run(3);  // now in cycle T + 4
  if (tb.status(0) & 1) tb.error("phase OC visible in the decision cycle");
  if (!((tb.oc_cut() >> p) & 1)) tb.error("no cut in T + 4 of the third event");
  tb.tick();  // T + 5
  const uint32_t cap = tb.cap_value(0, FC_PHASE_OC);
  if (!(tb.status(0) & 1)) tb.error("phase OC not set in T + 5 of the third event");
  if (cap != (0x80000000u | uint32_t(p) << 16 | uint32_t(hot))) tb.error("capture is not the third record");
  if (!((tb.model().phase_fault() >> p) & 1) || !tb.shutdown(0)) tb.error("no phase fault or shutdown in T + 5");
  const uint64_t fired_at = tb.cycle_;

  // Restart; a non-event between events restarts the count
  tb.in_.fault_clr[0] = 0x7F;
  tb.run_until(0, RAIL_ON, 5000);
  tb.run(20);
  const unsigned before = tb.fired_[FC_PHASE_OC];
  for (int64_t i : {hot, hot, cool, hot, hot}) {
    send(i);
    tb.run(399);
  }
  if (tb.fired_[FC_PHASE_OC] != before) tb.error("fired without three events in a row");
  send(hot);
  tb.run(10);
  if (tb.fired_[FC_PHASE_OC] != before + 1) tb.error("did not fire on the third event in a row");

  // A start clears the count
  tb.in_.fault_clr[0] = 0x7F;
  tb.run_until(0, RAIL_ON, 5000);
  tb.run(20);
  send(hot);
  tb.run(399);
  send(hot);
  tb.run(50);
  tb.in_.rail_en[0] = false;
  tb.run_until(0, RAIL_OFF, 400);
  tb.in_.rail_en[0] = true;
  tb.run_until(0, RAIL_ON, 400);
  tb.run(20);
  send(hot);
  tb.run(20);
  if (tb.fired_[FC_PHASE_OC] != before + 1) tb.error("the count survived the rail going off");
  if (tb.model().oc_count(p) != 1) tb.error("count after the restart is not 1");
  report("oc_count", tb, "record=" + std::to_string(fire_record) + " fired_visible=" + std::to_string(fired_at));
}

// Total overcurrent against PROT_TOC, with the total and the limit of T + 1
static void test_total_oc() {
  Tb tb;
  tb.reset();
  tb.cfg_[0].resp.fill(RESP_HICCUP);
  tb.cfg_[0].wait = 1;
  tb.cfg_[0].toc_lim = 1000;
  bring_up(tb);
  auto pulse = [&](int64_t total, uint32_t limit_now, uint32_t limit_next) {
    tb.cfg_[0].toc_lim = limit_now;
    tb.total(0, total);
    tb.tick();
    tb.cfg_[0].toc_lim = limit_next;
    tb.run(3);
    return (tb.status(0) >> FC_TOTAL_OC) & 1;
  };
  bool s1 = pulse(1000, 1000, 1000);
  bool s2 = pulse(-5000, 1000, 1000);
  bool s3 = pulse(1500, 1000, 2000);
  if (s1 || s2 || s3) tb.error("total overcurrent at or below the limit of T + 1");
  bool s4 = pulse(1500, 2000, 1000);
  if (!s4) tb.error("total above the limit of T + 1 did not fire");
  const uint32_t cap = tb.cap_value(0, FC_TOTAL_OC);
  if (cap != (0x80000000u | (1500u >> 4))) tb.error("total overcurrent capture is not total >> 4");
  tb.in_.fault_clr[0] = 0x7F;
  tb.run_until(0, RAIL_ON, 5000);
  tb.run(20);
  bool s5 = pulse(0x7FFFF, 0x7FFFF, 0x7FFFF);
  if (s5) tb.error("total overcurrent fired with the reset limit");
  report("total_oc", tb, "");
}

// Random current records around the limit, with random counts, limits,
// inductances, retirements, totals, enables and clears
static void test_oc_random() {
  Tb tb;
  tb.reset();
  tb.in_.phase_map = split_map();
  random_responses(tb);
  for (int r = 0; r < kRails; r++) {
    tb.cfg_[r].wait = uint32_t(rand_range(0, 1));
    tb.cfg_[r].retries = uint32_t(rand_range(0, 4));
    tb.cfg_[r].oc_cnt = uint32_t(rand_range(0, 4));
    tb.cfg_[r].toc_lim = uint32_t(rand_range(20000, 60000));
  }
  for (int p = 0; p < kPhases; p++) tb.in_.ph_ind[p] = uint32_t(rand_range(0, 3) ? rand_range(80, 200) : 0);
  bring_up(tb);
  for (int step = 0; step < 60000; step++) {
    const int r = int(rand_range(0, kRails - 1));
    if (rand_range(0, 3000) == 0) tb.in_.rail_en[r] = !tb.in_.rail_en[r];
    if (rand_range(0, 40) == 0) {
      std::vector<int> list;
      for (int p = 0; p < kPhases; p++)
        if ((kRails > 1 ? int((tb.in_.phase_map >> p) & 1) : 0) == r) list.push_back(p);
      if (!list.empty()) {
        const int p = list[size_t(rand_range(0, int64_t(list.size()) - 1))];
        const int64_t mid = int64_t(tb.cfg_[r].oc_lim) + rand_range(-1200, 200);
        tb.record(r, p, mid, uint32_t(rand_range(0, 40000)), rand_range(0, 15) == 0);
      }
    }
    if (rand_range(0, 300) == 0) tb.total(r, rand_range(-1000, 70000));
    if (rand_range(0, 800) == 0) tb.in_.fault_clr[r] = uint32_t(rand_range(1, 127));
    if (rand_range(0, 2000) == 0) tb.cfg_[r].oc_cnt = uint32_t(rand_range(0, 4));
    if (rand_range(0, 2000) == 0) tb.cfg_[r].oc_lim = uint32_t(rand_range(0x2000, 0x7FFF));
    if (rand_range(0, 500) == 0) tb.in_.ff_vin[r] = uint32_t(rand_range(1800, 2600));
    if (rand_range(0, 300) == 0) tb.in_.ref_dac[r] = uint32_t(rand_range(2000, 4000));
    tb.tick();
  }
  if (tb.fired_[FC_PHASE_OC] < 5) tb.error("phase overcurrent fired only " + std::to_string(tb.fired_[FC_PHASE_OC]) + " times");
  report("oc_random", tb, "");
}

static void test_random(uint64_t seed) {
  Tb tb;
  tb.reset();
  tb.in_.phase_map = split_map();
  random_responses(tb);
  for (int r = 0; r < kRails; r++) {
    tb.cfg_[r].wait = uint32_t(rand_range(0, 2));
    tb.cfg_[r].retries = uint32_t(rand_range(0, 4));
    tb.cfg_[r].lof = uint32_t(rand_range(17, 60));
  }
  for (int step = 0; step < 60000; step++) {
    const int r = int(rand_range(0, kRails - 1));
    if (rand_range(0, 400) == 0) tb.in_.rail_en[r] = !tb.in_.rail_en[r];
    if (rand_range(0, 150) == 0) tb.inject(int(rand_range(0, 5)), r);
    if (rand_range(0, 200) == 0) tb.in_.fault_clr[r] = uint32_t(rand_range(1, 127));
    if (rand_range(0, 300) == 0) tb.stream_on_[r] = !tb.stream_on_[r];
    if (rand_range(0, 500) == 0) tb.vin(r, uint32_t(rand_range(1500, 2500)));
    if (rand_range(0, 300) == 0) tb.in_.ref_dac[r] = uint32_t(rand_range(2000, 4000));
    if (rand_range(0, 600) == 0) tb.in_.ref_prebias[r] = !tb.in_.ref_prebias[r];
    if (rand_range(0, 500) == 0) tb.err_level_[r] = rand_range(0, 3) ? 0 : rand_range(-3000, 3000);
    if (rand_range(0, 2000) == 0 && kRails > 1) tb.in_.phase_map = uint32_t(rand_range(0, (1 << kPhases) - 1));
    tb.tick();
  }
  report("random_seed" + std::to_string(seed), tb, "");
}

// ---------------------------------------------------------------------------
// One committed generation per event. Each placement moves the commit that
// replaces a rail's settings to another cycle around one event, and the
// expected outcome follows from the class's read cycle alone.

// Register reset values
static ProtConfig reset_settings() { return ProtConfig(); }

// Settings that no stimulus below reaches, for the rail not under test. A
// rail judged with them would neither fire nor answer as expected.
static ProtConfig quiet_settings() {
  ProtConfig c = reset_settings();
  c.lof = 0;
  c.ov_th = 255;
  c.uv_th = 255;
  c.ot_th = 1023;
  c.ot_rel = 1023;
  c.vin_uv = 0;
  c.oc_lim = 0x7FFF;
  c.oc_cnt = 15;
  c.toc_lim = 0x7FFFF;
  c.slew = 0;
  c.resp.fill(RESP_RETRY);
  return c;
}

// Reset with the phases split between the rails, rail r on its own settings
// and every other rail on the quiet ones
static void isolate_rail(Tb& tb, int r, const ProtConfig& c) {
  tb.reset();
  tb.in_.phase_map = split_map();
  tb.cfg_.assign(kRails, quiet_settings());
  tb.cfg_[r] = c;
}

// Collapsed state sequence of one rail as the RTL and the model show it, with
// the first cycle in which each state is visible
struct StateTrace {
  int rail = 0;
  std::vector<int> rtl, model;
  uint64_t rtl_first[7] = {}, model_first[7] = {};

  explicit StateTrace(int r) : rail(r) {}
  void record(Tb& tb) {
    const int seen = tb.state(rail);
    const int expected = tb.model().rail(rail).state;
    if (rtl.empty() || rtl.back() != seen) rtl.push_back(seen);
    if (model.empty() || model.back() != expected) model.push_back(expected);
    if (seen >= 0 && seen < 7 && !rtl_first[seen]) rtl_first[seen] = tb.cycle_;
    if (!model_first[expected]) model_first[expected] = tb.cycle_;
  }
  char letter() const {
    if (std::find(rtl.begin(), rtl.end(), RAIL_LATCHED) != rtl.end()) return 'L';
    if (std::find(rtl.begin(), rtl.end(), RAIL_WAIT) != rtl.end()) return 'W';
    if (std::find(rtl.begin(), rtl.end(), RAIL_SHUTDOWN) != rtl.end()) return 'S';
    return '-';
  }
};

static std::string sequence_text(const std::vector<int>& states) {
  std::string text;
  for (int s : states) text += (text.empty() ? "" : ">") + std::string(s >= 0 && s < 7 ? kStateName[s] : "?");
  return text;
}

// Hiccup, and retry with its budget left, wait; latch and code 3 latch
static int exit_state(int resp) { return resp == RESP_HICCUP || resp == RESP_RETRY ? RAIL_WAIT : RAIL_LATCHED; }

struct GenerationExpect {
  bool fires = false;
  int resp = RESP_HICCUP;
  uint64_t fired_at = 0;  // decision cycle
  uint64_t exit_at = 0;   // first cycle of WAIT or LATCHED, 0 when SHUTDOWN lasts one cycle
  bool restart = false;   // SOFTSTART and ON follow a wait of 0
  int retry_count = -1;   // RETRY_COUNT at the end, -1 when not checked
};

// State sequence, the cycle that SHUTDOWN begins and ends, and STATUS, for
// the RTL and the model alike
static void check_outcome(Tb& tb, const std::string& label, const StateTrace& trace, int cls,
                          const GenerationExpect& e) {
  const int r = trace.rail;
  std::vector<int> expected{RAIL_ON};
  if (e.fires) expected.insert(expected.end(), {RAIL_SHUTDOWN, exit_state(e.resp)});
  if (e.fires && e.restart) expected.insert(expected.end(), {RAIL_SOFTSTART, RAIL_ON});
  const uint64_t exit_at = e.exit_at ? e.exit_at : e.fired_at + 2;
  if (trace.rtl != expected)
    tb.error(label + ": RTL " + sequence_text(trace.rtl) + ", expected " + sequence_text(expected));
  if (trace.model != expected)
    tb.error(label + ": model " + sequence_text(trace.model) + ", expected " + sequence_text(expected));
  if (e.fires) {
    const int last = exit_state(e.resp);
    if (trace.rtl_first[RAIL_SHUTDOWN] != e.fired_at + 1 || trace.rtl_first[last] != exit_at)
      tb.error(label + ": RTL SHUTDOWN from " + std::to_string(trace.rtl_first[RAIL_SHUTDOWN]) + " and " +
               kStateName[last] + " from " + std::to_string(trace.rtl_first[last]) + ", expected " +
               std::to_string(e.fired_at + 1) + " and " + std::to_string(exit_at));
    if (trace.model_first[RAIL_SHUTDOWN] != e.fired_at + 1 || trace.model_first[last] != exit_at)
      tb.error(label + ": model SHUTDOWN from " + std::to_string(trace.model_first[RAIL_SHUTDOWN]) + " and " +
               kStateName[last] + " from " + std::to_string(trace.model_first[last]) + ", expected " +
               std::to_string(e.fired_at + 1) + " and " + std::to_string(exit_at));
  }
  if (e.fires && e.restart) {
    if (trace.rtl_first[RAIL_SOFTSTART] != exit_at + 1)
      tb.error(label + ": RTL SOFTSTART from " + std::to_string(trace.rtl_first[RAIL_SOFTSTART]) + ", expected " +
               std::to_string(exit_at + 1));
    if (trace.model_first[RAIL_SOFTSTART] != exit_at + 1)
      tb.error(label + ": model SOFTSTART from " + std::to_string(trace.model_first[RAIL_SOFTSTART]) + ", expected " +
               std::to_string(exit_at + 1));
  }
  if (e.retry_count >= 0) {
    if (tb.retry_count(r) != uint32_t(e.retry_count))
      tb.error(label + ": RTL RETRY_COUNT " + std::to_string(tb.retry_count(r)) + ", expected " +
               std::to_string(e.retry_count));
    if (tb.model().rail(r).retry_count != uint32_t(e.retry_count))
      tb.error(label + ": model RETRY_COUNT " + std::to_string(tb.model().rail(r).retry_count) + ", expected " +
               std::to_string(e.retry_count));
  }
  const uint32_t status = e.fires ? 1u << cls : 0;
  if (tb.status(r) != status)
    tb.error(label + ": RTL STATUS " + std::to_string(tb.status(r)) + ", expected " + std::to_string(status));
  if (tb.model().rail(r).status != status)
    tb.error(label + ": model STATUS " + std::to_string(tb.model().rail(r).status) + ", expected " +
             std::to_string(status));
}

static std::string placement_label(int r, const char* name, const char* from, int k) {
  return "rail " + std::to_string(r) + " " + name + " commit visible from " + from + (k < 0 ? "" : "+") +
         std::to_string(k);
}

// A class judged by one event. Thresholds, responses, the overcurrent count
// and PH_IND before and after the commit, the event's input, and whether the
// class's rule fires on it with each copy.
struct GenerationCase {
  const char* name;
  uint32_t threshold[2];
  int resp[2];
  int64_t value;
  bool fires[2];
  uint32_t count[2];
  uint32_t ind[2];
  uint32_t ton;
};

struct GenerationClass {
  int cls;
  int read;    // cycle of the thresholds and the response, from T
  int decide;  // D, from T
};

static void set_threshold(ProtConfig& c, int cls, uint32_t value) {
  switch (cls) {
    case FC_OV:
      c.ov_th = value;
      break;
    case FC_UV:
      c.uv_th = value;
      break;
    case FC_OT:
      c.ot_th = value;
      break;
    case FC_VIN_UV:
      c.vin_uv = value;
      break;
    case FC_PHASE_OC:
      c.oc_lim = value;
      break;
    case FC_TOTAL_OC:
      c.toc_lim = value;
      break;
    default:
      break;
  }
}

static void generation_event(Tb& tb, int cls, int r, const GenerationCase& g) {
  switch (cls) {
    case FC_OV:
    case FC_UV:
      tb.sample(r, g.value);
      break;
    case FC_OT:
      tb.temp(tb.first_phase(r), uint32_t(g.value));
      break;
    case FC_VIN_UV:
      tb.vin(r, uint32_t(g.value));
      break;
    case FC_PHASE_OC:
      tb.record(r, tb.first_phase(r), g.value, g.ton);
      break;
    case FC_TOTAL_OC:
      tb.total(r, g.value);
      break;
    default:
      break;
  }
}

// One placement: the new copy is visible from cycle T + k
static char generation_placement(Tb& tb, const GenerationClass& gc, int r, const GenerationCase& g, int k) {
  auto copy = [&](int i) {
    ProtConfig c = reset_settings();
    set_threshold(c, gc.cls, g.threshold[i]);
    c.resp.fill(g.resp[i]);
    if (gc.cls == FC_PHASE_OC) c.oc_cnt = g.count[i];
    return c;
  };
  isolate_rail(tb, r, copy(0));
  const int phase = tb.first_phase(r);
  tb.in_.ph_ind[phase] = g.ind[0];
  bring_up(tb);

  // T on the rail's own sample slot, so the stream's sample makes way
  while (!sample_slot(tb, r)) tb.tick();
  const uint64_t t = tb.cycle_ + 2 * kSamplePeriod;
  StateTrace trace(r);
  while (tb.cycle_ < t + uint64_t(gc.decide) + 40) {
    const int64_t rel = int64_t(tb.cycle_) - int64_t(t);
    if (rel == k) {
      tb.cfg_[r] = copy(1);
      tb.in_.ph_ind[phase] = g.ind[1];
    }
    if (rel == 0) generation_event(tb, gc.cls, r, g);
    if (gc.cls == FC_VIN_UV && rel == gc.decide + 30) tb.vin(r, 2400);
    tb.tick();
    trace.record(tb);
  }

  const int i = k <= gc.read ? 1 : 0;
  GenerationExpect e;
  e.fires = g.fires[i];
  e.resp = g.resp[i];
  e.fired_at = t + uint64_t(gc.decide);
  // The overvoltage hold ends with the stream's next sample, decided in T + 18
  if (gc.cls == FC_OV) e.exit_at = t + kSamplePeriod + 3;
  check_outcome(tb, placement_label(r, g.name, "T", k), trace, gc.cls, e);
  return trace.letter();
}

// The release sample of an overvoltage hold reads OV_REL in its own T: a
// sample 10 codes above the reference releases with OV_REL 20 and not with
// OV_REL 5, when the next sample of zero error does. The hold's response is
// the hiccup of the overvoltage, whatever the commit brings.
static char generation_release(Tb& tb, int r, int k) {
  auto copy = [&](int i) {
    ProtConfig c = reset_settings();
    c.ov_th = 20;
    c.ov_rel = i ? 5 : 20;
    c.ov_hold = 0;
    c.resp.fill(i ? RESP_LATCH : RESP_HICCUP);
    return c;
  };
  isolate_rail(tb, r, copy(0));
  bring_up(tb);
  tb.stream_on_[r] = false;
  while (!sample_slot(tb, r)) tb.tick();
  const uint64_t t0 = tb.cycle_ + 2 * kSamplePeriod;
  const uint64_t t1 = t0 + kSamplePeriod;
  StateTrace trace(r);
  while (tb.cycle_ < t1 + 3 * kSamplePeriod) {
    const int64_t rel = int64_t(tb.cycle_) - int64_t(t1);
    if (rel == k) tb.cfg_[r] = copy(1);
    if (sample_slot(tb, r)) tb.sample(r, tb.cycle_ == t0 ? -1600 : tb.cycle_ == t1 ? -160 : 0);
    tb.tick();
    trace.record(tb);
  }
  tb.stream_on_[r] = true;

  GenerationExpect e;
  e.fires = true;
  e.resp = RESP_HICCUP;
  e.fired_at = t0 + 2;
  e.exit_at = (k <= 0 ? t1 + kSamplePeriod : t1) + 3;
  check_outcome(tb, placement_label(r, "release", "T", k), trace, FC_OV, e);
  // the sample whose decision ended the hold
  if (trace.rtl_first[RAIL_WAIT] == t1 + 3) return '1';
  if (trace.rtl_first[RAIL_WAIT] == t1 + kSamplePeriod + 3) return '2';
  return trace.letter();
}

static void test_commit_generation(const GenerationClass& gc, const std::vector<GenerationCase>& cases) {
  Tb tb;
  std::string figures;
  int placements = 0;
  for (int r = 0; r < kRails; r++) {
    for (const GenerationCase& g : cases) {
      std::string letters;
      for (int k = -2; k <= gc.decide + 2; k++) {
        letters += generation_placement(tb, gc, r, g, k);
        placements++;
      }
      figures += " rail" + std::to_string(r) + "_" + g.name + "=" + letters;
    }
    if (gc.cls == FC_OV) {
      std::string letters;
      for (int k = -2; k <= 4; k++) {
        letters += generation_release(tb, r, k);
        placements++;
      }
      figures += " rail" + std::to_string(r) + "_release=" + letters;
    }
  }
  if (tb.fired_[gc.cls] == 0) tb.error(std::string(kClassName[gc.cls]) + " never fired");
  report(std::string("commit_generation_") + kClassName[gc.cls], tb,
         "placements=" + std::to_string(placements) + " from_T-2" + figures);
}

static void test_commit_generation_classes() {
  const int H = RESP_HICCUP, L = RESP_LATCH;

  // efe_err in 1/16 error code, thresholds in error codes
  const std::vector<GenerationCase> ov = {
      {"old_fires", {20, 120}, {H, L}, -960, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {20, 40}, {H, L}, -1600, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {20, 40}, {L, H}, -1600, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {120, 20}, {H, L}, -960, {false, true}, {1, 1}, {150, 150}, 0},
  };
  const std::vector<GenerationCase> uv = {
      {"old_fires", {20, 120}, {H, L}, 960, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {20, 40}, {H, L}, 1600, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {20, 40}, {L, H}, 1600, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {120, 20}, {H, L}, 960, {false, true}, {1, 1}, {150, 150}, 0},
  };
  const std::vector<GenerationCase> ot = {
      {"old_fires", {756, 800}, {H, L}, 780, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {756, 770}, {H, L}, 790, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {756, 770}, {L, H}, 790, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {800, 756}, {H, L}, 780, {false, true}, {1, 1}, {150, 150}, 0},
  };
  const std::vector<GenerationCase> vin = {
      {"old_fires", {1600, 1536}, {H, L}, 1580, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {1600, 1560}, {H, L}, 1500, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {1600, 1560}, {L, H}, 1500, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {1536, 1600}, {H, L}, 1580, {false, true}, {1, 1}, {150, 150}, 0},
  };

  // With no on-time the record alone is compared with the limit. In the
  // inductance case the half ripple is 600 LSB at 150 nH and 90 LSB at
  // 1000 nH, against a record 360 LSB under the limit.
  const std::vector<GenerationCase> phase_oc = {
      {"old_fires", {0x3C00, 0x3E00}, {H, L}, 0x3D00, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {0x3C00, 0x3E00}, {H, L}, 0x3F00, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {0x3C00, 0x3E00}, {L, H}, 0x3F00, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {0x3E00, 0x3C00}, {H, L}, 0x3D00, {false, true}, {1, 1}, {150, 150}, 0},
      {"count", {0x3C00, 0x3C00}, {H, L}, 0x3D00, {true, false}, {1, 2}, {150, 150}, 0},
      {"inductance", {0x3C00, 0x3C00}, {H, L}, 15000, {true, false}, {1, 1}, {150, 1000}, 12800},
  };
  const std::vector<GenerationCase> total_oc = {
      {"old_fires", {1000, 2000}, {H, L}, 1500, {true, false}, {1, 1}, {150, 150}, 0},
      {"both_fire", {1000, 1200}, {H, L}, 2500, {true, true}, {1, 1}, {150, 150}, 0},
      {"both_fire_reversed", {1000, 1200}, {L, H}, 2500, {true, true}, {1, 1}, {150, 150}, 0},
      {"new_fires", {2000, 1000}, {H, L}, 1500, {false, true}, {1, 1}, {150, 150}, 0},
  };

  test_commit_generation({FC_OV, 0, 2}, ov);
  test_commit_generation({FC_UV, 0, 2}, uv);
  test_commit_generation({FC_OT, 0, 2}, ot);
  test_commit_generation({FC_VIN_UV, 0, 2}, vin);
  test_commit_generation({FC_PHASE_OC, 0, 4}, phase_oc);
  test_commit_generation({FC_TOTAL_OC, 1, 2}, total_oc);
}

// Loss of feedback reads PROT_LOF and its response in the cycle it fires.
// The rail's last sample is in s, so with the old copy the class fires in
// D = s + 1 + 40; the commit is placed from D - 3 to D + 3.
static void test_commit_generation_lof() {
  Tb tb;
  struct LofCase {
    const char* name;
    uint32_t lof[2];
    int resp[2];
  };
  const LofCase cases[] = {
      {"response", {40, 40}, {RESP_HICCUP, RESP_LATCH}},
      {"response_reversed", {40, 40}, {RESP_LATCH, RESP_HICCUP}},
      {"longer", {40, 50}, {RESP_HICCUP, RESP_LATCH}},
      {"shorter", {40, 30}, {RESP_HICCUP, RESP_LATCH}},
  };
  std::string figures;
  int placements = 0;
  for (int r = 0; r < kRails; r++) {
    for (const LofCase& g : cases) {
      std::string letters;
      for (int k = -3; k <= 3; k++) {
        auto copy = [&](int i) {
          ProtConfig c = reset_settings();
          c.lof = g.lof[i];
          c.resp.fill(g.resp[i]);
          return c;
        };
        isolate_rail(tb, r, copy(0));
        bring_up(tb);
        while (!sample_slot(tb, r)) tb.tick();
        const uint64_t s = tb.cycle_ + 2 * kSamplePeriod;
        const uint64_t d = s + 1 + g.lof[0];
        const uint64_t change = uint64_t(int64_t(d) + k);
        StateTrace trace(r);
        while (tb.cycle_ < s + 150) {
          if (tb.cycle_ == change) tb.cfg_[r] = copy(1);
          if (tb.cycle_ == s + 1) tb.stream_on_[r] = false;
          tb.tick();
          trace.record(tb);
        }
        tb.stream_on_[r] = true;

        // The counter is c - s - 1 in cycle c, compared with PROT_LOF of c
        GenerationExpect e;
        for (uint64_t c = s + 1; c < s + 150 && !e.fires; c++) {
          const int i = c >= change ? 1 : 0;
          if (g.lof[i] != 0 && c - s - 1 == g.lof[i]) {
            e.fires = true;
            e.resp = g.resp[i];
            e.fired_at = c;
          }
        }
        check_outcome(tb, placement_label(r, g.name, "D", k), trace, FC_LOF, e);
        letters += trace.letter();
        placements++;
      }
      figures += " rail" + std::to_string(r) + "_" + g.name + "=" + letters;
    }
  }
  if (tb.fired_[FC_LOF] == 0) tb.error("loss of feedback never fired");
  report("commit_generation_lof", tb, "placements=" + std::to_string(placements) + " from_D-3" + figures);
}

// The slew allowance of a held threshold grows in the decision cycle of each
// sample by PROT_SLEW of the sample's cycle T. The DAC steps 100 codes away
// from an output that stays behind, so the held bound sits 100 codes from the
// DAC code and the allowance has to reach 25,600. PROT_SLEW 0x100 would take
// 100 samples; the commit brings 0x6400 (and latch) around sample 3, so the
// first sample judged with the new PROT_SLEW ends the hold at the next one
// and the sample after that fires. Up, undervoltage fires; down, overvoltage.
static void test_commit_generation_slew() {
  Tb tb;
  const uint32_t slew[2] = {0x100, 0x6400};
  const int64_t gap = 100;
  const int j = 3;
  std::string figures;
  int placements = 0;
  for (int r = 0; r < kRails; r++) {
    for (int dir : {1, -1}) {
      const int cls = dir > 0 ? FC_UV : FC_OV;
      std::string letters;
      for (int k = -2; k <= 4; k++) {
        auto copy = [&](int i) {
          ProtConfig c = reset_settings();
          c.ov_th = 20;
          c.uv_th = 20;
          c.slew = slew[i];
          c.resp.fill(i ? RESP_LATCH : RESP_HICCUP);
          return c;
        };
        isolate_rail(tb, r, copy(0));
        bring_up(tb);
        tb.stream_on_[r] = false;
        while (!sample_slot(tb, r)) tb.tick();
        const uint64_t t0 = tb.cycle_ + 2 * kSamplePeriod;
        const uint64_t change = uint64_t(int64_t(t0) + j * kSamplePeriod + k);
        const int64_t out = tb.in_.ref_dac[r];
        StateTrace trace(r);
        while (tb.cycle_ < t0 + uint64_t(j + 4) * kSamplePeriod + 20) {
          if (tb.cycle_ == t0 - 8) tb.in_.ref_dac[r] = uint32_t(out + dir * gap);
          if (tb.cycle_ == change) tb.cfg_[r] = copy(1);
          // Once the model has fired the output is back at the DAC code
          const bool tripped = tb.model().rail(r).status != 0;
          if (sample_slot(tb, r)) tb.sample(r, tripped ? 0 : (int64_t(tb.in_.ref_dac[r]) - out) * 8);
          tb.tick();
          trace.record(tb);
        }
        tb.stream_on_[r] = true;

        // Allowance in T of sample n, from PROT_SLEW of each earlier sample's T
        int expire = -1;
        uint64_t allowance = 0;
        for (int n = 0; n < 200 && expire < 0; n++) {
          if (allowance >= uint64_t(256 * gap)) expire = n;
          const uint64_t tn = t0 + uint64_t(n) * kSamplePeriod;
          allowance += slew[tn >= change ? 1 : 0];
        }
        GenerationExpect e;
        e.fires = true;
        e.resp = RESP_LATCH;
        e.fired_at = t0 + uint64_t(expire + 1) * kSamplePeriod + 2;
        // The overvoltage hold ends with the sample after the trip
        if (cls == FC_OV) e.exit_at = e.fired_at + kSamplePeriod + 1;
        check_outcome(tb, placement_label(r, dir > 0 ? "up" : "down", "T", k) + " of sample 3", trace, cls, e);
        // the sample that fired, as the RTL shows it
        const uint64_t shut = trace.rtl_first[RAIL_SHUTDOWN];
        letters += shut ? char('0' + (shut - t0 - 3) / kSamplePeriod) : '-';
        placements++;
      }
      figures += " rail" + std::to_string(r) + (dir > 0 ? "_up" : "_down") + "=" + letters;
    }
  }
  report("commit_generation_slew", tb, "placements=" + std::to_string(placements) + " from_T-2 fired_sample" + figures);
}

// ---------------------------------------------------------------------------
// The retry budget travels with the response. The committed copy answers
// every class with retry and a count of 255, and the shadow brings a count of
// 0 with a threshold that the event does not reach. The old copy restarts the
// rail and the new one leaves it ON, so a latch would take the response of
// one copy with the count of the other. Both copies wait 0.

struct RetryCase {
  const char* name;
  int cls;                      // FC_UV or FC_OV
  uint32_t threshold[2];        // UV_TH or OV_TH before and after the commit, codes
  uint32_t hold;                // PROT_OV_HOLD of both copies
  int64_t value;                // the event's sample, 1/16 code
  bool stream;                  // the rail's samples go on during a hold
  int exit;                     // first WAIT cycle with the old copy, from T
  std::vector<int> placements;  // first cycle of the new copy, from T
};

// Reset settings with retry for every class and the given count and wait
static ProtConfig retry_settings(uint32_t count, uint32_t wait) {
  ProtConfig c = reset_settings();
  c.resp.fill(RESP_RETRY);
  c.retries = count;
  c.wait = wait;
  return c;
}

static char retry_placement(Tb& tb, int r, const RetryCase& g, int k) {
  auto copy = [&](int i) {
    ProtConfig c = retry_settings(i ? 0 : 255, 0);
    set_threshold(c, g.cls, g.threshold[i]);
    c.ov_hold = g.hold;
    return c;
  };
  isolate_rail(tb, r, copy(0));
  bring_up(tb);

  while (!sample_slot(tb, r)) tb.tick();
  const uint64_t t = tb.cycle_ + 2 * kSamplePeriod;
  StateTrace trace(r);
  while (tb.cycle_ < t + uint64_t(g.exit) + 40) {
    const int64_t rel = int64_t(tb.cycle_) - int64_t(t);
    if (rel == k) tb.cfg_[r] = copy(1);
    // No sample comes while the hold runs, so it ends at its limit
    if (!g.stream) tb.stream_on_[r] = !tb.model().rail(r).hold_low;
    if (rel == 0) tb.sample(r, g.value);
    tb.tick();
    trace.record(tb);
  }
  tb.stream_on_[r] = true;

  const bool old = k > 0;
  GenerationExpect e;
  e.fires = old;
  e.resp = RESP_RETRY;
  e.fired_at = t + 2;
  e.exit_at = t + uint64_t(g.exit);
  e.restart = true;
  e.retry_count = old ? 1 : 0;
  check_outcome(tb, placement_label(r, g.name, "T", k), trace, g.cls, e);
  return trace.rtl_first[RAIL_SOFTSTART] ? 'R' : trace.letter();
}

static void test_retry_generation(const std::string& name, const std::vector<RetryCase>& cases) {
  Tb tb;
  std::string figures;
  int placements = 0;
  int old_copy = 0, new_copy = 0;
  for (int r = 0; r < kRails; r++) {
    for (const RetryCase& g : cases) {
      std::string letters;
      for (int k : g.placements) {
        letters += retry_placement(tb, r, g, k);
        (k > 0 ? old_copy : new_copy)++;
        placements++;
      }
      figures += " rail" + std::to_string(r) + "_" + g.name + "=" + letters;
    }
  }
  if (old_copy == 0 || new_copy == 0) tb.error("the placements do not meet both copies");
  if (tb.fired_[cases.front().cls] == 0) tb.error(std::string(kClassName[cases.front().cls]) + " never fired");
  report(name, tb,
         "placements=" + std::to_string(placements) + " old=" + std::to_string(old_copy) +
             " new=" + std::to_string(new_copy) + figures);
}

static std::vector<int> cycles_between(int first, int last) {
  std::vector<int> cycles;
  for (int k = first; k <= last; k++) cycles.push_back(k);
  return cycles;
}

static void test_retry_generation_cases() {
  // The commit lands from T - 2 to D + 2
  const std::vector<RetryCase> uv = {
      {"uv", FC_UV, {20, 120}, 100, 960, true, 4, cycles_between(-2, 4)},
  };

  // The stream's next sample releases the hold in T + 18, so the commit also
  // lands in the hold and around the release sample's T + 16. With PROT_OV_HOLD
  // 1 and no samples the hold ends by its limit in T + 1026 and the rail
  // leaves SHUTDOWN in T + 1027.
  std::vector<int> limit = cycles_between(-1, 3);
  for (int k : cycles_between(1024, 1029)) limit.push_back(k);
  const std::vector<RetryCase> hold = {
      {"release", FC_OV, {20, 120}, 100, -960, true, kSamplePeriod + 3, cycles_between(-2, kSamplePeriod + 4)},
      {"limit", FC_OV, {20, 120}, 1, -960, false, 1028, limit},
  };

  test_retry_generation("commit_generation_retry", uv);
  test_retry_generation("commit_generation_retry_hold", hold);
}

// State sequence, the first LATCHED cycle, STATUS and RETRY_COUNT of a run
// that ends latched, for the RTL and the model alike
static void check_latched(Tb& tb, const std::string& label, const StateTrace& trace, const std::vector<int>& expected,
                          uint64_t latched_at, uint32_t status, uint32_t retries) {
  const int r = trace.rail;
  if (trace.rtl != expected)
    tb.error(label + ": RTL " + sequence_text(trace.rtl) + ", expected " + sequence_text(expected));
  if (trace.model != expected)
    tb.error(label + ": model " + sequence_text(trace.model) + ", expected " + sequence_text(expected));
  if (trace.rtl_first[RAIL_LATCHED] != latched_at || trace.model_first[RAIL_LATCHED] != latched_at)
    tb.error(label + ": LATCHED from " + std::to_string(trace.rtl_first[RAIL_LATCHED]) + " (model " +
             std::to_string(trace.model_first[RAIL_LATCHED]) + "), expected " + std::to_string(latched_at));
  if (tb.status(r) != status || tb.model().rail(r).status != status)
    tb.error(label + ": STATUS " + std::to_string(tb.status(r)) + " (model " +
             std::to_string(tb.model().rail(r).status) + "), expected " + std::to_string(status));
  if (tb.retry_count(r) != retries || tb.model().rail(r).retry_count != retries)
    tb.error(label + ": RETRY_COUNT " + std::to_string(tb.retry_count(r)) + " (model " +
             std::to_string(tb.model().rail(r).retry_count) + "), expected " + std::to_string(retries));
}

// An undervoltage read with count 255 waits (PROT_RETRY wait 1), a commit in
// T + 40 brings count 0, and an overtemperature read with it in T + 100 fires
// in the wait and latches at the exit. With restore nonzero a second commit
// brings 255 back from T + 100 + restore, after the overtemperature's read
// cycle, which must not change the outcome.
static char two_generations_forward(Tb& tb, int r, int restore) {
  auto copy = [](uint32_t count) {
    ProtConfig c = retry_settings(count, 1);
    c.uv_th = 20;
    return c;
  };
  isolate_rail(tb, r, copy(255));
  bring_up(tb);

  while (!sample_slot(tb, r)) tb.tick();
  const uint64_t t = tb.cycle_ + 2 * kSamplePeriod;
  const int64_t hot = 100;
  StateTrace trace(r);
  while (tb.cycle_ < t + uint64_t(hot) + 40) {
    const int64_t rel = int64_t(tb.cycle_) - int64_t(t);
    if (rel == 0) tb.sample(r, 960);
    if (rel == 40) tb.cfg_[r] = copy(0);
    if (restore && rel == hot + restore) tb.cfg_[r] = copy(255);
    if (rel == hot) tb.temp(tb.first_phase(r), tb.cfg_[r].ot_th + 3);
    tb.tick();
    trace.record(tb);
  }

  const std::string label = "rail " + std::to_string(r) + " forward" +
                            (restore ? " count 255 again from T+" + std::to_string(hot + restore) : "");
  check_latched(tb, label, trace, {RAIL_ON, RAIL_SHUTDOWN, RAIL_WAIT, RAIL_SHUTDOWN, RAIL_LATCHED},
                t + uint64_t(hot) + 4, (1u << FC_UV) | (1u << FC_OT), 0);
  return trace.letter();
}

// Two undervoltage restarts with count 2 bring RETRY_COUNT to 2. An
// overvoltage read with count 2 in T holds the phases low, a commit from
// T + k brings count 255, and an overtemperature read in T + 8 joins the set
// with it during the hold. The stream's sample releases the hold in T + 18,
// where the count of 2 latches the rail.
static char two_generations_reverse(Tb& tb, int r, int k) {
  auto copy = [](uint32_t count) {
    ProtConfig c = retry_settings(count, 0);
    c.uv_th = 20;
    c.ov_th = 20;
    return c;
  };
  isolate_rail(tb, r, copy(2));
  bring_up(tb);
  const std::string label = "rail " + std::to_string(r) + " reverse commit visible from T+" + std::to_string(k);

  for (int n = 0; n < 2; n++) {
    while (!sample_slot(tb, r)) tb.tick();
    tb.sample(r, 960);
    tb.run(8);
    tb.run_until(r, RAIL_ON, 400);
    tb.run(20);
  }
  if (tb.retry_count(r) != 2 || tb.model().rail(r).retry_count != 2)
    tb.error(label + ": RETRY_COUNT " + std::to_string(tb.retry_count(r)) + " after two restarts");

  while (!sample_slot(tb, r)) tb.tick();
  const uint64_t t = tb.cycle_ + 2 * kSamplePeriod;
  StateTrace trace(r);
  while (tb.cycle_ < t + 3 * kSamplePeriod) {
    const int64_t rel = int64_t(tb.cycle_) - int64_t(t);
    if (rel == 0) tb.sample(r, -960);
    if (rel == k) tb.cfg_[r] = copy(255);
    if (rel == 8) tb.temp(tb.first_phase(r), tb.cfg_[r].ot_th + 3);
    tb.tick();
    trace.record(tb);
  }

  check_latched(tb, label, trace, {RAIL_ON, RAIL_SHUTDOWN, RAIL_LATCHED}, t + kSamplePeriod + 3,
                (1u << FC_UV) | (1u << FC_OV) | (1u << FC_OT), 2);
  return trace.letter();
}

static void test_retry_two_generations() {
  Tb tb;
  std::string figures;
  int runs = 0;
  for (int r = 0; r < kRails; r++) {
    std::string forward, reverse;
    for (int restore = 0; restore <= 4; restore++, runs++) forward += two_generations_forward(tb, r, restore);
    for (int k = 1; k <= 8; k++, runs++) reverse += two_generations_reverse(tb, r, k);
    figures += " rail" + std::to_string(r) + "_forward=" + forward + " rail" + std::to_string(r) + "_reverse=" + reverse;
  }
  if (tb.fired_[FC_OT] == 0) tb.error("overtemperature never fired");
  report("retry_two_generations", tb, "runs=" + std::to_string(runs) + figures);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 20260202;
  std::string only;
  std::string impossible = "dv/coverage/impossible_orders.txt";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("--only=", 0) == 0) only = arg.substr(7);
    if (arg.rfind("+coverage_dir=", 0) == 0) coverage_dir() = arg.substr(14);
    if (arg.rfind("--impossible=", 0) == 0) impossible = arg.substr(13);
  }
  auto want = [&](const char* name) { return only.empty() || only == name; };
  std::printf("lvr_prot unit testbench, build %s (rails %d, phases %d), seed %" PRIu64 "\n", kBuild.c_str(), kRails,
              kPhases, seed);
  rng.seed(seed);
  if (want("start")) test_start_stop();
  if (want("otedge")) test_ot_release_edge();
  if (want("uv")) test_uv_hiccup();
  if (want("uvss")) test_uv_softstart_blanked();
  if (want("retry")) test_retry_latch();
  if (want("single")) test_single_classes();
  if (want("orders")) test_directed_orders(seed, impossible);
  if (want("across") && kRails > 1) test_orders_across();
  if (want("w1c")) test_w1c_race();
  if (want("lost")) test_lost_and_captures();
  if (want("ov")) test_ov_hold();
  if (want("ovlimit")) test_ov_hold_limit();
  if (want("nouv")) test_no_uv();
  if (want("slew")) test_slew_hold();
  if (want("park")) test_park_abs();
  if (want("prebias")) test_prebias_start_sweep();
  if (want("satrelease")) test_ov_hold_saturated_release();
  if (want("disable")) test_ov_hold_disable();
  if (want("absrelease")) test_abs_hold_release();
  if (want("response")) test_response_time();
  if (want("ocpeak")) test_oc_predicted_peak();
  if (want("occount")) test_oc_count();
  if (want("toc")) test_total_oc();
  rng.seed(seed + 200);
  if (want("ocrandom")) test_oc_random();
  for (uint64_t k = 0; k < 2; k++) {
    rng.seed(seed + 100 + k);
    if (want("random")) test_random(k);
  }
  rng.seed(seed + 300);
  if (want("generation")) test_commit_generation_classes();
  if (want("generation_lof")) test_commit_generation_lof();
  if (want("generation_slew")) test_commit_generation_slew();
  rng.seed(seed + 400);
  if (want("generation_retry")) test_retry_generation_cases();
  if (want("retry_generations")) test_retry_two_generations();
  return 0;
}
