// Loire-VRC reference model: protection and rail sequencing
#include <algorithm>

#include "lvr_model.h"

namespace lvr {

static constexpr uint32_t kLostMax = 15;
static constexpr uint32_t kRetryMax = 255;
static constexpr uint32_t kCapValid = 1u << 31;
static constexpr int kWaitUnitLog2 = 10;

static bool switching(int state) { return state == RAIL_SOFTSTART || state == RAIL_ON || state == RAIL_SOFTSTOP; }

ProtModel::ProtModel(int rails, int phases)
    : rails_n_(rails), phases_n_(phases), cfg_(rails), rails_(rails), temp_(phases, 0) {}

void ProtModel::reset() {
  rails_.assign(rails_n_, ProtRail());
  temp_.assign(phases_n_, 0);
  phase_fault_ = 0;
}

struct Firing {
  uint32_t value[kClasses] = {};
  uint32_t where[kClasses] = {};
};

void ProtModel::step(const ProtInputs& in) {
  std::vector<Firing> firing(rails_n_);
  auto rail_of = [&](int phase) { return rails_n_ > 1 ? int((in.phase_map >> phase) & 1) : 0; };
  auto fire = [&](int r, int cls, uint32_t value, uint32_t where) {
    rails_[r].fired |= 1u << cls;
    firing[r].value[cls] = value;
    firing[r].where[cls] = where;
  };

  for (auto& st : rails_) {
    st.start = false;
    st.fired = 0;
  }

  // Temperature
  if (in.tadc_ok && in.tadc_chan < phases_n_) {
    temp_[in.tadc_chan] = in.tadc_data;
    const int r = rail_of(in.tadc_chan);
    if (in.tadc_data >= cfg_[r].ot_th && rails_[r].state != RAIL_OFF)
      fire(r, FC_OT, in.tadc_data & 0x3FF, uint32_t(in.tadc_chan));
  }

  // Phase overcurrent
  for (int p = 0; p < phases_n_; p++) {
    if (!((in.phase_oc >> p) & 1)) continue;
    const int r = rail_of(p);
    if (rails_[r].state == RAIL_OFF) continue;
    fire(r, FC_PHASE_OC, 0, uint32_t(p));
    phase_fault_ |= 1u << p;
  }

  for (int r = 0; r < rails_n_; r++) {
    ProtRail& st = rails_[r];
    const ProtConfig& cfg = cfg_[r];
    const uint32_t dac = in.ref_dac[r];
    const bool tracking = st.state != RAIL_OFF && st.state != RAIL_LATCHED;

    if (dac > st.ov_ref) st.ov_ref = dac;

    if (in.efe_valid && in.efe_rail == r) {
      const int64_t err = in.efe_err;
      const bool sat_neg = in.efe_sat && err < 0;
      const bool sat_pos = in.efe_sat && err > 0;
      const int64_t over = (int64_t(dac) - int64_t(st.ov_ref)) * 8 - err;
      const uint32_t captured = uint32_t(sat_s(err, 16)) & 0xFFFF;

      // Overvoltage, tracking and absolute
      bool ov = false;
      if (tracking && !in.ref_prebias[r] && (over > 16 * int64_t(cfg.ov_th) || sat_neg)) ov = true;
      if (tracking && in.ref_abs_check[r] && (err <= 0 || sat_neg)) ov = true;
      if (ov) fire(r, FC_OV, captured, 0);
      if (dac < st.ov_ref && !in.efe_sat && -err <= 16 * int64_t(cfg.ov_th)) st.ov_ref = dac;

      // Undervoltage
      if (switching(st.state) && !in.ref_prebias[r] && (err > 16 * int64_t(cfg.uv_th) || sat_pos))
        fire(r, FC_UV, captured, 0);

      // Overvoltage hold release
      if (st.ov_hold && !ov && !in.efe_sat && over < 16 * int64_t(cfg.ov_rel)) st.ov_hold = false;

      st.lof_count = 0;
    } else if (switching(st.state)) {
      st.lof_count++;
      if (st.lof_count == cfg.lof) fire(r, FC_LOF, dac & 0x1FFF, 0);
    } else {
      st.lof_count = 0;
    }

    // Input undervoltage
    if (in.ff_vin_valid[r] && in.ff_vin[r] < cfg.vin_uv && switching(st.state))
      fire(r, FC_VIN_UV, in.ff_vin[r] & 0xFFF, 0);

    // Total overcurrent
    if (in.total_oc[r] && st.state != RAIL_OFF) fire(r, FC_TOTAL_OC, 0, 0);
  }

  for (int r = 0; r < rails_n_; r++) {
    ProtRail& st = rails_[r];
    const ProtConfig& cfg = cfg_[r];
    const uint32_t clear = in.fault_clr[r];

    // Status, capture and loss count; a clear meeting a new event loses
    for (int c = 0; c < kClasses; c++) {
      if ((clear >> c) & 1) {
        st.status &= ~(1u << c);
        st.cap_value[c] = 0;
        st.cap_time[c] = 0;
        st.lost[c] = 0;
      }
      if ((st.fired >> c) & 1) {
        st.status |= 1u << c;
        if (!(st.cap_value[c] & kCapValid)) {
          st.cap_value[c] = kCapValid | (firing[r].where[c] & 0x1F) << 16 | (firing[r].value[c] & 0xFFFF);
          st.cap_time[c] = in.timestamp;
        } else {
          st.lost[c] = std::min(st.lost[c] + 1, kLostMax);
        }
      }
    }
    if (st.first_fault == 0 && st.fired) st.first_fault = st.fired;
    if ((st.status & 0x7F) == 0) st.first_fault = 0;

    // Strongest response among the classes that fired
    auto strongest = [&](uint32_t classes) {
      int resp = -1;
      for (int c = 0; c < kClasses; c++) {
        if (!((classes >> c) & 1)) continue;
        const int rc = cfg.resp[c];
        const int rank = rc == RESP_LATCH ? 2 : (rc == RESP_RETRY ? 1 : 0);
        const int best = resp < 0 ? -1 : (resp == RESP_LATCH ? 2 : (resp == RESP_RETRY ? 1 : 0));
        if (rank > best) resp = rc;
      }
      return resp;
    };

    const bool en = in.rail_en[r];
    bool temps_ok = true;
    for (int p = 0; p < phases_n_; p++)
      if (rail_of(p) == r && temp_[p] >= cfg.ot_rel) temps_ok = false;
    const bool can_start = in.ff_vin[r] >= cfg.vin_rel && temps_ok;

    switch (st.state) {
      case RAIL_OFF:
        st.retry_count = 0;
        st.ov_hold = false;
        if (en && can_start) {
          st.start = true;
          st.state = RAIL_SOFTSTART;
        }
        break;
      case RAIL_SOFTSTART:
      case RAIL_ON:
      case RAIL_SOFTSTOP:
        if (st.fired) {
          st.state = RAIL_SHUTDOWN;
          st.response = strongest(st.fired);
          st.ov_hold = (st.fired >> FC_OV) & 1;
        } else if (st.state == RAIL_SOFTSTART) {
          if (!en)
            st.state = RAIL_SOFTSTOP;
          else if (in.ref_ss_done[r])
            st.state = RAIL_ON;
        } else if (st.state == RAIL_ON) {
          if (!en) st.state = RAIL_SOFTSTOP;
        } else if (in.ref_stop_done[r]) {
          st.state = RAIL_OFF;
        }
        break;
      case RAIL_SHUTDOWN:
        if (st.fired) {
          const int resp = strongest(st.fired);
          const int mine = st.response;
          auto rank = [](int x) { return x == RESP_LATCH ? 2 : (x == RESP_RETRY ? 1 : 0); };
          if (rank(resp) > rank(mine)) st.response = resp;
          if ((st.fired >> FC_OV) & 1) st.ov_hold = true;
        }
        if (st.ov_hold) break;
        if (!en) {
          st.state = RAIL_OFF;
        } else if (st.response == RESP_LATCH || (st.response == RESP_RETRY && st.retry_count >= cfg.retries)) {
          st.state = RAIL_LATCHED;
        } else {
          st.state = RAIL_WAIT;
          st.wait_left = uint64_t(cfg.wait) << kWaitUnitLog2;
        }
        break;
      case RAIL_WAIT:
        if (!en) {
          st.state = RAIL_OFF;
        } else if (st.wait_left > 1) {
          st.wait_left--;
        } else if (can_start) {
          st.start = true;
          st.state = RAIL_SOFTSTART;
          st.retry_count = std::min(st.retry_count + 1, kRetryMax);
        }
        break;
      case RAIL_LATCHED:
        if (!en) st.state = RAIL_OFF;
        break;
      default:
        break;
    }

    st.run = switching(st.state);
    st.hold_low = st.state == RAIL_SHUTDOWN && st.ov_hold;
    st.shutdown = (st.state == RAIL_SHUTDOWN && !st.ov_hold) || st.state == RAIL_WAIT || st.state == RAIL_LATCHED;
    if (st.state == RAIL_OFF) {
      for (int p = 0; p < phases_n_; p++)
        if (rail_of(p) == r) phase_fault_ &= ~(1u << p);
    }
  }
}

}  // namespace lvr
