// Loire-VRC reference model: load line, transient response and phase count
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "lvr_model.h"

namespace lvr {

// ---------------------------------------------------------------------------
// Load line (lvr_ff)

struct LlConfig {
  uint32_t r = 0;     // LL_CTRL.R_LL, 2^-16 x 4 mOhm
  uint32_t filt = 4;  // LL_CTRL.FILT
};

// Droop in 1/16 DAC LSB from the filtered current
int64_t ll_droop(int64_t i_ll, uint32_t r);

// Per rail filter: a in 2^-16 current LSB
class LoadLineModel {
 public:
  void reset() { a_ = 0; }
  void clear() { a_ = 0; }
  void total(int64_t x, uint32_t filt);
  int64_t current() const;  // I_ll, current LSB
  int64_t state() const { return a_; }

 private:
  int64_t a_ = 0;
};

// ---------------------------------------------------------------------------
// Nonlinear transient response (lvr_nlt)

enum NltState { NLT_NONE = 0, NLT_OVERLAP = 1, NLT_BLANK = 2 };

struct NltConfig {
  bool en = false;
  uint32_t k = 2, max_dur = 0xFF, exit = 0xFF, late = 0;
  uint32_t cout = 150;  // NLT_COUT.VALUE, 10 uF
  uint32_t tau = 0;     // NLT_COUT.TAU, C x ESR in ns
  uint32_t umag = 0x28, uslope = 0x05;
  uint32_t omag = 0x28, oslope = 0x05;
  uint32_t rpath = 0x1893;
};

// Path drop in u LSB over `count` active phases (0 acts as 1), and the fill command
int64_t nlt_drop(int64_t total, uint32_t rpath, uint32_t count);
uint32_t nlt_fill_command(uint32_t dac, int64_t total, uint32_t rpath, uint32_t count);

// Levels of one cycle that decide whether a rail is steady
struct NltLevels {
  bool run = false, on = false, shutdown = false, hold_low = false;
  bool reg = false, prebias = false, slew = false, down = false;
};

struct NltStep {
  bool event = false, fast_add = false, fill = false, abort = false;
};

// One rail's event machine, stepped once per cycle. state() after step()
// is the state the unit shows in the next cycle.
class NltModel {
 public:
  static constexpr int kHistory = 7;
  static constexpr uint32_t kQuiet = 16;
  void reset();
  // sample: a calibrated error sample of the rail in this cycle
  NltStep step(const NltLevels& l, const NltConfig& cfg, bool sample, int64_t err, bool sat);
  int state() const { return state_; }
  bool hold() const { return state_ != NLT_NONE; }
  uint32_t quiet() const { return quiet_; }
  uint32_t counted() const { return counted_; }

 private:
  int state_ = NLT_NONE;
  uint32_t counted_ = 0;  // samples since the starting one
  uint32_t quiet_ = 0;
  // handback level: the error of the last turn, armed while beyond MAG
  bool level_up_ = false, level_dn_ = false;
  bool tail_ = false;  // a slew's lag still runs out
  int64_t level_ = 0;
  int64_t history_[kHistory] = {};  // newest first
};

// Event machine on the output's own slope, with the handback at the turn
// (LATE samples after it) and the load estimate of every sample
class NltSlopeModel {
 public:
  // the newest sample and the seven before it, so K = 7 reaches its pair
  // after the newest has entered
  static constexpr int kHistory = 8;
  void reset() { *this = NltSlopeModel(); }
  // sample: an error sample in this cycle, with `dac` the ref_dac of two
  // cycles before and `total` the isn_est_total of this cycle
  NltStep step(const NltLevels& l, const NltConfig& cfg, bool sample, int64_t err, bool sat, uint32_t dac,
               int64_t total);
  int state() const { return state_; }
  bool hold() const { return state_ != NLT_NONE; }
  // load estimate of the latest sample, with the config of the cycle after it
  int64_t load(const NltConfig& cfg) const;
  bool turned() const { return turned_; }

 private:
  int state_ = NLT_NONE;
  uint32_t counted_ = 0, since_turn_ = 0;
  bool turned_ = false;
  int64_t w_[kHistory] = {};      // newest first
  int64_t total_[kHistory] = {};  // newest first
  int64_t t_now_ = 0;
};

// Load estimate from the output's fall s over K samples and the two totals,
// with the ESR term from their difference
int64_t nlt_load_estimate(int64_t s, int64_t total_now, int64_t total_then, uint32_t k, uint32_t cout,
                          uint32_t tau);

// ---------------------------------------------------------------------------
// Automatic phase count (lvr_phm)

struct PhmAutoConfig {
  bool en = false;
  uint32_t min = 1, max = 16, dwell = 0x040;
  uint32_t add = 0x1E00, shed = 0x1400, cap = 0x3000, filt = 6;
  bool operator==(const PhmAutoConfig& o) const {
    return en == o.en && min == o.min && max == o.max && dwell == o.dwell && add == o.add && shed == o.shed &&
           cap == o.cap && filt == o.filt;
  }
  bool operator!=(const PhmAutoConfig& o) const { return !(*this == o); }
};

// What a rail's turn in cycle c samples for the decision in c + 3
struct PhmTurn {
  uint32_t count = 0;    // phm_count, n
  uint32_t tracked = 0;  // tracked phases, T
  int64_t filtered = 0;  // F, 15 fraction bits
  int64_t total = 0;     // isn_total, I
  PhmAutoConfig cfg;     // committed PHM_AUTO, PHM_THR and PHM_CAP
};

// The rail in the decision cycle d
struct PhmDecisionLevels {
  uint32_t count = 0;
  PhmAutoConfig cfg;     // committed in cycle d
  bool run = false;      // prot_run
  bool on = false;       // prot_state is ON
  bool dwell = false;
  bool joining = false;  // a phase is wanted and tracked but not yet active
  bool room = false;     // a tracked phase is inactive or ramping
  bool fast_add = false; // nlt_fast_add
  bool changed = false;  // an add, shed or fast add of the rail in cycles c to c + 2
};

enum PhmDecision { PHM_NONE = 0, PHM_FAST, PHM_ADD, PHM_SHED };

// A turn's decision stands only if the count and the committed settings are
// those it sampled and nothing changed the rail in between. A commit that
// lands between turn and decision therefore cancels it.
bool phm_turn_stands(const PhmTurn& turn, const PhmDecisionLevels& d);

// Decision of cycle d from the turn of cycle d - 3, if the rail had one. An
// nlt_fast_add needs no turn and is judged on the values of cycle d.
PhmDecision phm_decide(const PhmTurn* turn, const PhmDecisionLevels& d);

}  // namespace lvr
