// Loire-VRC reference model: protection and rail sequencing
#include <algorithm>

#include "lvr_model.h"

namespace lvr {

static constexpr uint32_t kLostMax = 15;
static constexpr uint32_t kRetryMax = 255;
static constexpr uint32_t kLofMax = 0xFFFF;
static constexpr uint32_t kCapValid = 1u << 31;
static constexpr int kWaitUnitLog2 = 10;
static constexpr uint32_t kDacMask = 0x1FFF;
static constexpr int kHoldUnitLog2 = 10;
static constexpr uint64_t kHoldTimerMax = uint64_t(1) << 26;

static bool switching(int state) { return state == RAIL_SOFTSTART || state == RAIL_ON || state == RAIL_SOFTSTOP; }

// Undervoltage is judged only once soft-start has ended
static bool uv_judged(int state) { return state == RAIL_ON || state == RAIL_SOFTSTOP; }

// Response codes as a set, with 3 treated as latch
static uint32_t response_bit(int code) { return 1u << (code == RESP_HICCUP ? 0 : code == RESP_RETRY ? 1 : 2); }

bool oc_event(int64_t i, uint32_t ton, uint32_t vin_code, uint32_t ref_dac, uint32_t ind, uint32_t limit) {
  if (ind == 0) return i > int64_t(limit);
  const int64_t v = std::max<int64_t>(20 * int64_t(vin_code) - int64_t(ref_dac), 0);
  return 6400 * int64_t(ind) * (int64_t(limit) - i) < v * int64_t(ton);
}

ProtModel::ProtModel(int rails, int phases)
    : rails_n_(rails),
      phases_n_(phases),
      cfg_(rails),
      rails_(rails),
      hot_(phases, false),
      pipe_(rails),
      oc_count_(phases, 0),
      toc_pending_(rails, false) {}

void ProtModel::reset() {
  rails_.assign(rails_n_, ProtRail());
  hot_.assign(phases_n_, false);
  phase_fault_ = 0;
  pipe_.assign(rails_n_, std::array<Candidate, kPipe>());
  oc_pipe_ = std::array<OcRecord, kOcPipe>();
  oc_count_.assign(phases_n_, 0);
  oc_cut_ = 0;
  toc_pending_.assign(rails_n_, false);
}

void ProtModel::step(const ProtInputs& in) {
  auto rail_of = [&](int phase) { return rails_n_ > 1 ? int((in.phase_map >> phase) & 1) : 0; };

  // Candidates of the events in this cycle, decided two cycles later
  std::vector<Candidate> fresh(rails_n_);
  for (int r = 0; r < rails_n_; r++) {
    const ProtRail& st = rails_[r];
    const ProtConfig& cfg = cfg_[r];
    Candidate& cand = fresh[r];
    cand.uv_ok = uv_judged(st.state) && !in.ref_prebias[r];

    if (in.efe_valid && in.efe_rail == r) {
      const int64_t err = in.efe_err;
      const int64_t d = in.ref_dac[r];
      const int64_t m = std::min<int64_t>(d - int64_t(st.ov_ref), 0) * 8 - err;
      const uint32_t captured = uint32_t(sat_s(err, 16)) & 0xFFFF;
      // held thresholds: gaps to the tracking references in DAC codes
      const int64_t go = std::max<int64_t>(int64_t(st.ov_ref) - d, 0);
      const int64_t gu = std::max<int64_t>(d - int64_t(st.uv_ref), 0);
      const bool ov_fits = go * 8 + 16 * int64_t(cfg.ov_th) < 4096;
      const bool uv_fits = gu * 8 + 16 * int64_t(cfg.uv_th) < 4096;
      // The tracking part is blanked for a sample that straddles a start:
      // pre-bias in T or prot_start in T, T + 1 or D (the last two added later)
      cand.ov_track = m > 16 * int64_t(cfg.ov_th) || (in.efe_sat && err < 0 && ov_fits);
      cand.ov_abs = in.ref_abs_check[r] && err <= 0;
      cand.ov_blank = in.ref_prebias[r] || st.start;
      const bool uv = err - 16 * int64_t(cfg.uv_th) > gu * 8 || (in.efe_sat && err >= 0 && uv_fits);
      cand.sample = true;
      cand.slew = cfg.slew;
      cand.resp[FC_OV] = cfg.resp[FC_OV];
      cand.resp[FC_UV] = cfg.resp[FC_UV];
      cand.retries[FC_OV] = cfg.retries;
      cand.retries[FC_UV] = cfg.retries;
      cand.ov_allow = st.ov_allow;
      cand.uv_allow = st.uv_allow;
      cand.ov_expire = int64_t(st.ov_allow) >= go * 256;
      cand.uv_expire = int64_t(st.uv_allow) >= gu * 256;
      cand.uv_follow = !in.efe_sat && err <= 16 * int64_t(cfg.uv_th);
      cand.value[FC_OV] = captured;
      if (uv) {
        cand.classes |= 1u << FC_UV;
        cand.value[FC_UV] = captured;
      }
      // A sample saturated positive has the output below any overvoltage bound
      cand.release = (!in.efe_sat && m < 16 * int64_t(cfg.ov_rel)) || (in.efe_sat && err > 0);
      cand.follow = !in.efe_sat && err >= -16 * int64_t(cfg.ov_th);
      cand.follow_dac = uint32_t(d) & kDacMask;
    }

    if (in.ff_vin_valid[r] && in.ff_vin[r] < cfg.vin_uv) {
      cand.classes |= 1u << FC_VIN_UV;
      cand.value[FC_VIN_UV] = in.ff_vin[r] & 0xFFF;
      cand.resp[FC_VIN_UV] = cfg.resp[FC_VIN_UV];
      cand.retries[FC_VIN_UV] = cfg.retries;
    }
  }

  // Total overcurrent: the total, limit and response of the cycle after the
  // pulse, decided one cycle later
  for (int r = 0; r < rails_n_; r++) {
    if (toc_pending_[r] && in.isn_total[r] > int64_t(cfg_[r].toc_lim)) {
      Candidate& next = pipe_[r][1];
      next.classes |= 1u << FC_TOTAL_OC;
      next.value[FC_TOTAL_OC] = uint32_t(in.isn_total[r] >> 4) & 0xFFFF;
      next.where[FC_TOTAL_OC] = 0;
      next.resp[FC_TOTAL_OC] = cfg_[r].resp[FC_TOTAL_OC];
      next.retries[FC_TOTAL_OC] = cfg_[r].retries;
    }
    toc_pending_[r] = in.isn_total_valid[r];
  }

  // Phase overcurrent: a record of cycle T sets the count and the cut in
  // T + 3 (visible in T + 4) and is decided in T + 4
  OcRecord fresh_oc;
  if (in.isn_valid) {
    fresh_oc.valid = true;
    fresh_oc.rail = in.isn_rail;
    fresh_oc.phase = in.isn_phase;
    fresh_oc.retire = in.isn_retire;
    const ProtConfig& c = cfg_[in.isn_rail];
    fresh_oc.event = !in.isn_retire && oc_event(in.isn_mid, in.isn_ton, in.ff_vin[in.isn_rail],
                                                in.ref_dac[in.isn_rail], in.ph_ind[in.isn_phase], c.oc_lim);
    fresh_oc.threshold = std::max<uint32_t>(c.oc_cnt, 1);
    fresh_oc.value = uint32_t(in.isn_mid) & 0xFFFF;
    fresh_oc.resp = c.resp[FC_PHASE_OC];
    fresh_oc.retries = c.retries;
  }
  oc_cut_ = 0;
  {
    OcRecord& rec = oc_pipe_[2];
    if (rec.valid) {
      uint32_t& count = oc_count_[rec.phase];
      count = rec.event ? std::min<uint32_t>(count + 1, 15) : 0;
      rec.candidate = rec.event && count >= rec.threshold;
      if (rec.event) oc_cut_ |= 1u << rec.phase;
    }
  }
  {
    const OcRecord& rec = oc_pipe_[3];
    if (rec.valid && rec.candidate) {
      Candidate& now = pipe_[rec.rail][0];
      now.classes |= 1u << FC_PHASE_OC;
      now.oc_phases = 1u << rec.phase;
      now.value[FC_PHASE_OC] = rec.value;
      now.where[FC_PHASE_OC] = uint32_t(rec.phase);
      now.resp[FC_PHASE_OC] = rec.resp;
      now.retries[FC_PHASE_OC] = rec.retries;
    }
  }

  if (in.tadc_ok && in.tadc_chan < phases_n_) {
    const int r = rail_of(in.tadc_chan);
    if (in.tadc_data >= cfg_[r].ot_th) {
      fresh[r].classes |= 1u << FC_OT;
      fresh[r].value[FC_OT] = in.tadc_data & 0x3FF;
      fresh[r].where[FC_OT] = uint32_t(in.tadc_chan);
      fresh[r].resp[FC_OT] = cfg_[r].resp[FC_OT];
      fresh[r].retries[FC_OT] = cfg_[r].retries;
    }
  }


  // The middle stage also needs the undervoltage gating and the start blank of its T + 1
  for (int r = 0; r < rails_n_; r++) {
    pipe_[r][1].uv_ok = pipe_[r][1].uv_ok && uv_judged(rails_[r].state) && !in.ref_prebias[r];
    pipe_[r][1].ov_blank = pipe_[r][1].ov_blank || rails_[r].start;
  }

  uint32_t fault_set = 0;
  uint32_t fault_clear = 0;

  for (int r = 0; r < rails_n_; r++) {
    ProtRail& st = rails_[r];
    const ProtConfig& cfg = cfg_[r];
    Candidate& dec = pipe_[r][0];
    const int state = st.state;
    const bool runs = switching(state);

    // Overvoltage candidate with the start blank of D
    if (dec.ov_abs || (dec.ov_track && !(dec.ov_blank || st.start))) dec.classes |= 1u << FC_OV;

    // Classes that fire in this decision cycle
    uint32_t fired = 0;
    const uint32_t run_classes = (1u << FC_PHASE_OC) | (1u << FC_TOTAL_OC);
    if (runs) fired |= dec.classes & run_classes;
    const bool ov_allowed = runs || state == RAIL_WAIT || (state == RAIL_SHUTDOWN && !st.hold);
    if (ov_allowed) fired |= dec.classes & (1u << FC_OV);
    if (uv_judged(state) && dec.uv_ok && !in.ref_prebias[r]) fired |= dec.classes & (1u << FC_UV);
    // Board conditions are recorded in every state but OFF, also after a latch
    const uint32_t board_classes = (1u << FC_OT) | (1u << FC_VIN_UV);
    if (state != RAIL_OFF) fired |= dec.classes & board_classes;

    uint32_t value[kClasses];
    uint32_t where[kClasses];
    int resp[kClasses];
    uint32_t retries[kClasses];
    std::copy(dec.value, dec.value + kClasses, value);
    std::copy(dec.where, dec.where + kClasses, where);
    std::copy(dec.resp, dec.resp + kClasses, resp);
    std::copy(dec.retries, dec.retries + kClasses, retries);

    // Loss of feedback, decided in this cycle
    const bool sample_now = in.efe_valid && in.efe_rail == r;
    if (runs && cfg.lof != 0 && st.lof_count == cfg.lof) {
      fired |= 1u << FC_LOF;
      value[FC_LOF] = in.ref_dac[r] & kDacMask;
      where[FC_LOF] = 0;
      resp[FC_LOF] = cfg.resp[FC_LOF];
      retries[FC_LOF] = cfg.retries;
    }
    st.lof_count = (sample_now || !runs) ? 0 : std::min(st.lof_count + 1, kLofMax);

    // Status, capture and loss count
    const uint32_t clear = in.fault_clr[r];
    for (int c = 0; c < kClasses; c++) {
      const bool f = (fired >> c) & 1;
      const bool k = (clear >> c) & 1;
      const bool full = st.cap_value[c] & kCapValid;
      const bool bit = (st.status >> c) & 1;
      if (f && (!full || k)) {
        st.cap_value[c] = kCapValid | (where[c] & 0x1F) << 16 | (value[c] & 0xFFFF);
        st.cap_time[c] = in.timestamp;
      } else if (k && !f) {
        st.cap_value[c] = 0;
        st.cap_time[c] = 0;
      }
      if (k)
        st.lost[c] = 0;
      else if (f && full)
        st.lost[c] = std::min(st.lost[c] + 1, kLostMax);
      if (f || (bit && !k))
        st.status |= 1u << c;
      else
        st.status &= ~(1u << c);
    }
    if (st.first_fault == 0)
      st.first_fault = fired;
    else if ((st.status & 0x7F) == 0)
      st.first_fault = 0;
    st.fired = fired;

    // Responses since the last start, each taken with its class's thresholds.
    // Retries of two committed generations are judged by the smaller count.
    for (int c = 0; c < kClasses; c++) {
      if (!((fired >> c) & 1)) continue;
      st.responses |= response_bit(resp[c]);
      if (resp[c] == RESP_RETRY) st.retry_budget = std::min(st.retry_budget, retries[c]);
    }

    // Overvoltage hold, ended by a release sample or by its time limit. At
    // the limit the state stays SHUTDOWN for one more cycle without the hold.
    const bool ov_fires = (fired >> FC_OV) & 1;
    const bool holding = st.hold;
    bool hold_expired = false;
    if (ov_fires) {
      st.hold = true;
    } else if (st.hold && dec.release) {
      st.hold = false;
    } else if (st.hold && cfg.ov_hold != 0 && st.hold_timer >= (uint64_t(cfg.ov_hold) << kHoldUnitLog2)) {
      st.hold = false;
      hold_expired = true;
    }

    // Sequencer
    const bool en = in.rail_en[r];
    bool hot = false;
    for (int p = 0; p < phases_n_; p++)
      if (rail_of(p) == r && hot_[p]) hot = true;
    const bool start_allowed = en && in.ff_vin[r] >= cfg.vin_rel && !hot;
    int next = state;
    bool start = false;
    switch (state) {
      case RAIL_OFF:
        if (start_allowed) {
          next = RAIL_SOFTSTART;
          start = true;
        }
        break;
      case RAIL_SOFTSTART:
        if (fired)
          next = RAIL_SHUTDOWN;
        else if (!en)
          next = RAIL_SOFTSTOP;
        else if (in.ref_ss_done[r])
          next = RAIL_ON;
        break;
      case RAIL_ON:
        if (fired)
          next = RAIL_SHUTDOWN;
        else if (!en)
          next = RAIL_SOFTSTOP;
        break;
      case RAIL_SOFTSTOP:
        if (fired)
          next = RAIL_SHUTDOWN;
        else if (in.ref_stop_done[r])
          next = RAIL_OFF;
        break;
      case RAIL_SHUTDOWN:
        // a disabled rail leaves whatever the hold
        if (!en)
          next = RAIL_OFF;
        else if (ov_fires || st.hold || hold_expired)
          next = RAIL_SHUTDOWN;
        else if (st.responses & response_bit(RESP_LATCH))
          next = RAIL_LATCHED;
        else if ((st.responses & response_bit(RESP_RETRY)) && st.retry_count >= st.retry_budget)
          next = RAIL_LATCHED;
        else
          next = RAIL_WAIT;
        break;
      case RAIL_WAIT:
        if (fired)
          next = RAIL_SHUTDOWN;
        else if (!en)
          next = RAIL_OFF;
        else if (st.wait_timer >= (uint64_t(cfg.wait) << kWaitUnitLog2) && start_allowed) {
          next = RAIL_SOFTSTART;
          start = true;
          st.retry_count = std::min(st.retry_count + 1, kRetryMax);
        }
        break;
      case RAIL_LATCHED:
        if (!en) next = RAIL_OFF;
        break;
      default:
        break;
    }

    if (next == RAIL_WAIT)
      st.wait_timer = (state == RAIL_WAIT) ? st.wait_timer + 1 : 1;
    else
      st.wait_timer = 0;
    if (start || next == RAIL_OFF) {
      st.responses = 0;
      st.retry_budget = kRetryMax;
    }
    if (next == RAIL_OFF) {
      st.retry_count = 0;
      st.hold = false;
    }

    // Phase faults: a set wins over the clear of a start or OFF
    for (int p = 0; p < phases_n_; p++) {
      if (rail_of(p) != r) continue;
      if (start || (next == RAIL_OFF && state != RAIL_OFF)) fault_clear |= 1u << p;
      // overcurrent counts clear when a start is decided or the rail goes to OFF
      if (start || (next == RAIL_OFF && state != RAIL_OFF)) oc_count_[p] = 0;
    }
    if ((fired >> FC_PHASE_OC) & 1) fault_set |= dec.oc_phases;


    const bool hold_next = next == RAIL_SHUTDOWN && st.hold;
    st.hold_timer = hold_next ? (holding ? std::min(st.hold_timer + 1, kHoldTimerMax) : 1) : 0;

    st.state = next;
    st.start = start;
    st.run = switching(next);
    st.hold_low = next == RAIL_SHUTDOWN && st.hold;
    st.shutdown = (next == RAIL_SHUTDOWN && !st.hold) || next == RAIL_WAIT || next == RAIL_LATCHED;

    // Tracking references and their slew allowances
    const uint32_t dac_now = in.ref_dac[r] & kDacMask;
    const bool ov_let = dec.follow || dec.ov_expire;
    uint32_t base = st.ov_ref;
    if (ov_let) base = dec.follow_dac;
    st.ov_ref = std::max(base, dac_now);
    if (ov_let)
      st.ov_allow = 0;
    else if (dec.sample)
      st.ov_allow = dec.ov_allow + dec.slew;
    const bool uv_free = !uv_judged(state) || in.ref_prebias[r];
    const bool uv_let = dec.uv_follow || dec.uv_expire;
    if (uv_free) {
      st.uv_ref = dac_now;
    } else {
      base = uv_let ? dec.follow_dac : st.uv_ref;
      st.uv_ref = std::min(base, dac_now);
    }
    if (uv_free || uv_let)
      st.uv_allow = 0;
    else if (dec.sample)
      st.uv_allow = dec.uv_allow + dec.slew;
  }

  phase_fault_ = (phase_fault_ & ~fault_clear) | fault_set;

  // Hot flags are visible from the next cycle
  if (in.tadc_ok && in.tadc_chan < phases_n_) {
    const int r = rail_of(in.tadc_chan);
    hot_[in.tadc_chan] = in.tadc_data >= cfg_[r].ot_rel;
  }

  // Advance the pipelines
  for (int k = kOcPipe - 1; k > 0; k--) oc_pipe_[k] = oc_pipe_[k - 1];
  oc_pipe_[0] = fresh_oc;
  for (int r = 0; r < rails_n_; r++) {
    pipe_[r][0] = pipe_[r][1];
    pipe_[r][1] = fresh[r];
  }
}

}  // namespace lvr
