// Loire-VRC reference model: load line, transient response and phase count
#include "lvr_model_nlt.h"

#include <algorithm>

namespace lvr {

// ---------------------------------------------------------------------------
// Load line

int64_t ll_droop(int64_t i_ll, uint32_t r) {
  const int64_t d = asr(i_ll * int64_t(r & 0xFFFF) + (int64_t(1) << 15), 16);
  return std::min<int64_t>(std::max<int64_t>(d, 0), 131071);
}

void LoadLineModel::total(int64_t x, uint32_t filt) { a_ += asr((x << 16) - a_, int(filt & 0xF)); }

int64_t LoadLineModel::current() const { return asr(a_ + (int64_t(1) << 15), 16); }

// ---------------------------------------------------------------------------
// Transient response

int64_t nlt_drop(int64_t total, uint32_t rpath, uint32_t count) {
  const int64_t recip = bal_recip(std::max<uint32_t>(count, 1));
  return asr(total * int64_t(rpath & 0xFFFF) * recip + (int64_t(1) << 31), 32);
}

uint32_t nlt_fill_command(uint32_t dac, int64_t total, uint32_t rpath, uint32_t count) {
  const int64_t u = ((int64_t(dac & 0x1FFF) * kPresetPerCode + 2048) >> 12) + nlt_drop(total, rpath, count);
  return uint32_t(sat_u(u, 18));
}

void NltModel::reset() { *this = NltModel(); }

NltStep NltModel::step(const NltLevels& l, const NltConfig& cfg, bool sample, int64_t err, bool sat) {
  NltStep out;
  bool tail_next = tail_;
  const bool allowed = cfg.en && l.run && l.on && !l.shutdown && !l.hold_low;
  const bool steady = allowed && l.reg && !l.prebias && !l.slew && !l.down && !tail_;

  // an abort comes first and hands nothing back
  if (!allowed && state_ != NLT_NONE) {
    state_ = NLT_NONE;
    counted_ = 0;
    out.abort = true;
  }

  int64_t e = err;
  if (sat) e = err >= 0 ? std::max<int64_t>(err, 4096) : std::min<int64_t>(err, -4096);
  const uint32_t k = std::max<uint32_t>(cfg.k & 7, 1);
  const int64_t slope = e - (sample ? history_[k - 1] : 0);
  const uint32_t quiet_before = quiet_;

  if (!steady) quiet_ = 0;

  const bool in_up = e >= int64_t(cfg.umag & 0x1FF) * 16;
  const bool in_dn = e <= -int64_t(cfg.omag & 0x1FF) * 16;
  // a slew's lag: over at a sample inside both magnitudes and both slopes
  const bool settled = e <= int64_t(cfg.umag & 0x1FF) * 16 && e >= -int64_t(cfg.omag & 0x1FF) * 16 &&
                       slope <= int64_t(cfg.uslope & 0x1FF) * 16 && slope >= -int64_t(cfg.oslope & 0x1FF) * 16;
  if (l.slew || l.down)
    tail_next = true;
  else if (sample && settled)
    tail_next = false;
  bool turn = false;
  int turned_from = NLT_NONE;

  if (sample) {
    if (state_ == NLT_NONE) {
      const bool armed = quiet_before == kQuiet;
      const bool under = (armed && in_up && slope >= int64_t(cfg.uslope & 0x1FF) * 16) || (level_up_ && e > level_);
      const bool over = (armed && in_dn && slope <= -int64_t(cfg.oslope & 0x1FF) * 16) || (level_dn_ && e < level_);
      if (steady && (under || over)) {
        state_ = under ? NLT_OVERLAP : NLT_BLANK;
        out.event = true;
        out.fast_add = under;
        counted_ = 0;
        quiet_ = 0;
      } else if (steady) {
        quiet_ = std::min(quiet_ + 1, kQuiet);
      }
    } else {
      ++counted_;
      const int64_t band = int64_t(cfg.exit & 0xFF) * 16;
      const int64_t before = history_[k - 1];
      const bool back = state_ == NLT_OVERLAP ? (e <= band && e <= before) : (e >= -band && e >= before);
      const uint32_t longest = std::max<uint32_t>(cfg.max_dur & 0xFF, 1);
      if (back || counted_ >= longest) {
        turn = counted_ < longest;
        turned_from = state_;
        state_ = NLT_NONE;
        counted_ = 0;
        out.fill = true;
        if (steady) quiet_ = 15 - k;
      }
    }
    for (int j = kHistory - 1; j > 0; --j) history_[j] = history_[j - 1];
    history_[0] = e;
  }

  // handback level, cleared out of steady, by a start or once the error crosses zero
  if (!steady || out.event) {
    level_up_ = level_dn_ = false;
  } else if (turn) {
    level_up_ = turned_from == NLT_OVERLAP && e > 0;
    level_dn_ = turned_from == NLT_BLANK && e < 0;
    level_ = e;
  } else if (sample) {
    if (e <= 0) level_up_ = false;
    if (e >= 0) level_dn_ = false;
  }
  tail_ = tail_next;
  return out;
}

// Event machine on the output's own slope

int64_t nlt_load_estimate(int64_t s, int64_t total_now, int64_t total_then, uint32_t k, uint32_t cout,
                          uint32_t tau) {
  static const int64_t rk[8] = {65536, 65536, 32768, 21845, 16384, 13107, 10923, 9362};
  // RT[K] = round(2^22 / (40 K))
  static const int64_t rt[8] = {104858, 104858, 52429, 34953, 26214, 20972, 17476, 14980};
  const uint32_t kk = std::max<uint32_t>(k & 7, 1);
  const int64_t m = asr(total_now + total_then, 1);
  const int64_t v = asr(s * rk[kk] + (int64_t(1) << 15), 16);
  const int64_t g = (int64_t(tau & 0xFFFF) * rt[kk] + (int64_t(1) << 14)) >> 15;
  const int64_t q = asr((total_now - total_then) * g + (int64_t(1) << 6), 7);
  return sat_s(m + 2 * int64_t(cout & 0xFFFF) * v + q, 20);
}

// The estimate takes K of the cycle after the sample for its slope too, so a
// commit at the sample's boundary changes both ends of the pair together.
int64_t NltSlopeModel::load(const NltConfig& cfg) const {
  const uint32_t k = std::max<uint32_t>(cfg.k & 7, 1);
  return nlt_load_estimate(w_[0] - w_[k], t_now_, total_[k], k, cfg.cout, cfg.tau);
}

NltStep NltSlopeModel::step(const NltLevels& l, const NltConfig& cfg, bool sample, int64_t err, bool sat,
                            uint32_t dac, int64_t total) {
  NltStep out;
  const bool allowed = cfg.en && l.run && l.on && !l.shutdown && !l.hold_low;
  const bool steady = allowed && l.reg && !l.prebias;

  // an abort comes first and hands nothing back
  if (!allowed && state_ != NLT_NONE) {
    state_ = NLT_NONE;
    out.abort = true;
  }
  if (!sample) return out;

  int64_t e = err;
  if (sat) e = err >= 0 ? std::max<int64_t>(err, 4096) : std::min<int64_t>(err, -4096);
  const uint32_t k = std::max<uint32_t>(cfg.k & 7, 1);
  const int64_t w = e - 8 * int64_t(dac & 0x1FFF);
  const int64_t s = w - w_[k - 1];

  if (state_ == NLT_NONE) {
    const bool under = e >= int64_t(cfg.umag & 0x1FF) * 16 && s >= int64_t(cfg.uslope & 0x1FF) * 16;
    const bool over = e <= -int64_t(cfg.omag & 0x1FF) * 16 && s <= -int64_t(cfg.oslope & 0x1FF) * 16;
    if (steady && (under || over)) {
      state_ = under ? NLT_OVERLAP : NLT_BLANK;
      out.event = true;
      out.fast_add = under;
      counted_ = 0;
      since_turn_ = 0;
      turned_ = false;
    }
  } else {
    ++counted_;
    const int64_t band = int64_t(cfg.exit & 0xFF) * 16;
    const bool back = state_ == NLT_OVERLAP ? (e <= band && s <= 0) : (e >= -band && s >= 0);
    if (turned_)
      ++since_turn_;
    else if (back) {
      turned_ = true;
      since_turn_ = 0;
    }
    const uint32_t longest = std::max<uint32_t>(cfg.max_dur & 0xFF, 1);
    if ((turned_ && since_turn_ >= (cfg.late & 0xF)) || counted_ >= longest) {
      state_ = NLT_NONE;
      out.fill = true;
    }
  }
  for (int j = kHistory - 1; j > 0; --j) {
    w_[j] = w_[j - 1];
    total_[j] = total_[j - 1];
  }
  w_[0] = w;
  total_[0] = total;
  t_now_ = total;
  return out;
}

// ---------------------------------------------------------------------------
// Automatic phase count

bool phm_turn_stands(const PhmTurn& turn, const PhmDecisionLevels& d) {
  return turn.count == d.count && !d.changed && turn.cfg == d.cfg;
}

PhmDecision phm_decide(const PhmTurn* turn, const PhmDecisionLevels& d) {
  const bool stands = turn && phm_turn_stands(*turn, d);
  const bool over_capacity = stands && turn->total > int64_t(turn->count) * turn->cfg.cap;
  if (d.cfg.en && d.run && d.room && (d.fast_add || over_capacity)) return PHM_FAST;
  if (!stands || !d.cfg.en || !d.on || d.dwell || d.joining) return PHM_NONE;

  // MIN and MAX of 0 act as 1; f keeps its 15 fraction bits
  const uint32_t n = turn->count;
  const uint32_t top = std::min(std::max<uint32_t>(turn->cfg.max, 1), turn->tracked);
  const uint32_t bottom = std::max<uint32_t>(turn->cfg.min, 1);
  if (n < top && turn->filtered > int64_t(n) * turn->cfg.add * 32768) return PHM_ADD;
  if (n > bottom && turn->filtered < int64_t(n - 1) * turn->cfg.shed * 32768) return PHM_SHED;
  return PHM_NONE;
}

}  // namespace lvr
