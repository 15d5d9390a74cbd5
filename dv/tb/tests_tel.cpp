// Telemetry and loop identification on the closed loop
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include <unistd.h>

#include "Vtop.h"
#include "Vtop___024root.h"
#include "lvr_lid.h"
#include "lvr_model.h"
#include "lvr_regs.h"
#include "testenv.h"

namespace {

constexpr double kAmpsPerLsb = 62.5e-3 / 16.0;
constexpr double kVoutPerLsb = 31.25e-6;
constexpr double kVinPerLsb = 0.25e-3;
constexpr double kWattsPerLsb = 0.5e-3;
constexpr double kJoulesPerLsb = 160e-12;
constexpr double kCycleSeconds = 2.5e-9;
constexpr double kLoadRamp = 1.0;
// Target 4: current and power telemetry within 0.5% of full scale
constexpr double kAccuracy = 0.005;
// Full scale per phase: the current ADC's 60 A and 1.2 V x 60 A
constexpr double kPhaseAmpsFs = 60.0;
constexpr double kPhaseWattsFs = 72.0;
// The internal reset ends two edges after rst_n rises, and frame cycle 0
// is the first cycle after it
constexpr int64_t kResetSync = 2;

std::string fmt(const char* format, double a, double b = 0, double c = 0, double d = 0, double e = 0,
                double f = 0) {
    char text[320];
    std::snprintf(text, sizeof text, format, a, b, c, d, e, f);
    return text;
}

struct Checker {
    std::string reason;
    void expect(bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    }
};

// tel_energy of a rail's lvr_tel_rail, made writable by public.vlt
#if LVR_NUM_RAILS > 1
#define LVR_TEL_ENERGY(r) lvr_large__DOT__u_top__DOT__u_tel__DOT__g_rail__BRA__##r##__KET____DOT__u_rail__DOT__tel_energy
#else
#define LVR_TEL_ENERGY(r) lvr_small__DOT__u_top__DOT__u_tel__DOT__g_rail__BRA__##r##__KET____DOT__u_rail__DOT__tel_energy
#endif

uint64_t& energy_register(TestEnv& env, int rail) {
    Vtop___024root* root = env.h.top()->rootp;
#if LVR_NUM_RAILS > 1
    if (rail == 1) return root->LVR_TEL_ENERGY(1);
#endif
    (void)rail;
    return root->LVR_TEL_ENERGY(0);
}

// ---------------------------------------------------------------------------
// Tap on the current-path monitor calls: lvr_tel's sequencer replayed cycle
// by cycle, each operation reading its inputs in its own issue cycle, and
// the loop-identification model fed with the measured rail's samples

class TelTap : public CurrentTap {
public:
    explicit TelTap(TestEnv& env) : env_(env), model(kRails, kPhases) {
        env_.sb.injection = [this](int rail, uint64_t) { return rail_inj_[rail]; };
        restart(0);
    }
    ~TelTap() override { env_.sb.injection = nullptr; }

    // frames count from the first cycle after the internal reset
    void restart(uint64_t reset_release) {
        t0_ = static_cast<int64_t>(reset_release) + kResetSync;
        model.reset();
        frame_ = Frame();
        frame_index_ = -1;
        commands_.clear();
        lid_work_.clear();
        energy_load_.clear();
        efe_seen_ = env_.h.efe_log.size();
        for (int r = 0; r < kRails; ++r) {
            dac_[r] = 0;
            err_[r] = 0;
            rail_inj_[r] = 0;
        }
        for (int p = 0; p < kPhases; ++p) {
            mid_[p] = 0;
            duty_[p] = 0;
            ph_rail_[p] = 0;
        }
        lid = lvr::LidModel();
        lid_state_ = LidIdle;
        delayed_ops = 0;
    }

    int64_t position() const { return static_cast<int64_t>(env_.h.cycle) - t0_; }

    // step until the frame position is `offset`
    void align(int64_t offset) {
        while (((position() % lvr::kTelFrame) + lvr::kTelFrame) % lvr::kTelFrame != offset) env_.h.step();
    }

    // window boundary of 2^w frames from the reset release
    void align_window(int w) {
        int64_t len = lvr::kTelFrame << w;
        while (position() % len != 0) env_.h.step();
    }

    // TEL_CMD, TEL_CTRL and TEL_CLEAR writes, placed well inside a frame
    bool command(uint32_t addr, uint32_t value, bool aligned = false) {
        if (!aligned) align(40);
        bool ok = env_.write(addr, value);
        int64_t access = position() - 1;
        int64_t frame = access / lvr::kTelFrame + 1;
        commands_.push_back({frame, addr, value});
        if (addr == LVR_A_TEL_CMD && (value & LVR_TEL_CMD_LID_START_MASK)) start_lid(access);
        if (addr == LVR_A_TEL_CMD && (value & LVR_TEL_CMD_LID_ABORT_MASK)) abort_lid();
        return ok;
    }

    // The energy register loaded late in a frame, after the frame's two
    // energy operations, and the model from the same frame's addition on
    void load_energy(int rail, int64_t value) {
        align(100);
        energy_register(env_, rail) = static_cast<uint64_t>(value);
        energy_load_.push_back({rail, value});
    }

    // a new snapshot taken and copied into the model's view
    bool snapshot() {
        bool ok = command(LVR_A_TEL_CMD, LVR_TEL_CMD_SNAPSHOT_MASK);
        env_.h.run(2 * lvr::kTelFrame + 8);
        return ok;
    }

    lvr::TelModel model;
    lvr::LidModel lid;
    uint32_t lid_cfg = LVR_RST_LID_CFG, lid_freq = LVR_RST_LID_FREQ, lid_amp = LVR_RST_LID_AMP;
    uint64_t lid_samples = 0;
    bool lid_aborted = false;
    uint64_t delayed_ops = 0;  // list operations that loop identification delayed

    void on_isn(const IsnRecordSeen& r) override {
        CurrentTap::on_isn(r);
        pending_isn_.push_back(r);
    }
    void on_current_cycle(uint64_t cycle, const CurrentInputs& in) override {
        CurrentTap::on_current_cycle(cycle, in);
        sample(static_cast<int64_t>(cycle));
    }

private:
    enum LidPhase { LidIdle, LidArm, LidRun, LidStop };
    struct Command {
        int64_t frame;
        uint32_t addr, value;
    };
    // one frame's samples, in the order of the list
    struct Frame {
        int next = 0;  // operation of the list that issues next
        int64_t vout[kRails] = {}, iout[kRails] = {}, vin[kRails] = {}, pout[kRails] = {}, pin[kRails] = {};
        int64_t s[kRails] = {};
        int64_t iph[kPhases] = {};
        int rail_of[kPhases] = {};
    };
    static constexpr int kListLength = 2 * kPhases + 7 * kRails;

    void start_lid(int64_t access) {
        lid_arm_after_ = t0_ + access + 9;
        lid_rail_ = static_cast<int>((lid_cfg & LVR_LID_CFG_RAIL_MASK) >> LVR_LID_CFG_RAIL_SHIFT);
        lid_state_ = LidArm;
        lid_samples = 0;
        lid_aborted = false;
        lid_work_.push_back(t0_ + access + 2);
    }
    void abort_lid() {
        if (lid_state_ == LidArm) lid_state_ = LidIdle;
        else if (lid_state_ == LidRun) lid_state_ = LidStop;
        else return;
        lid_aborted = true;
    }

    // Operation i of the list in this cycle
    void issue(int i) {
        const Harness& h = env_.h;
        const CurrentBoard& cb = env_.sb.current;
        Frame& f = frame_;
        if (i < kPhases) {
            f.rail_of[i] = ph_rail_[i];
            f.s[ph_rail_[i]] += lvr::tel_prod(mid_[i], duty_[i]);
            return;
        }
        if (i < 2 * kPhases) {
            f.iph[i - kPhases] = cb.phase[i - kPhases].phase_i;
            return;
        }
        const int r = (i - 2 * kPhases) / 7;
        const int64_t vout = lvr::tel_vout(dac_[r], err_[r]);
        switch ((i - 2 * kPhases) % 7) {
            case 0: f.vout[r] = vout; break;
            case 1: f.iout[r] = cb.rail[r].total; break;
            case 2: f.vin[r] = 20 * static_cast<int64_t>(h.rail_now[r].vin); break;
            case 3: f.pout[r] = lvr::tel_pout(vout, cb.rail[r].total); break;
            case 4: f.pin[r] = lvr::tel_pin(h.rail_now[r].vin * 20, f.s[r]); break;
            default: break;
        }
    }

    void sample(int64_t cycle) {
        const Harness& h = env_.h;
        const int64_t pos = cycle - t0_;

        // this cycle's operation, from the records of earlier cycles
        if (pos >= 0) {
            const int64_t index = pos / lvr::kTelFrame;
            const int64_t at = pos % lvr::kTelFrame;
            if (index != frame_index_) {
                if (frame_index_ >= 0) close(frame_index_);
                frame_index_ = index;
                frame_ = Frame();
                for (int r = 0; r < kRails; ++r) frame_.s[r] = 32;
            }
            while (!lid_work_.empty() && lid_work_.front() < cycle) lid_work_.pop_front();
            const bool lid_busy = !lid_work_.empty() && lid_work_.front() == cycle;
            if (lid_busy) lid_work_.pop_front();
            if (at >= 1 && frame_.next < kListLength) {
                if (lid_busy) ++delayed_ops;
                else issue(frame_.next++);
            }
        }

        for (const IsnRecordSeen& r : pending_isn_) {
            mid_[r.phase] = r.retire ? 0 : r.mid;
            duty_[r.phase] = r.retire ? 0 : r.duty;
            ph_rail_[r.phase] = kRails == 1 ? 0 : r.rail;
        }
        pending_isn_.clear();

        // loop identification: abort conditions first, then this cycle's samples
        if (lid_state_ == LidArm || lid_state_ == LidRun) {
            if (lid_rail_ >= kRails) {
                abort_lid();
            } else {
                const RailLevels& l = h.rail_now[lid_rail_];
                if (l.fault_status != 0 || !l.run || l.swap_taken) abort_lid();
            }
        }
        for (; efe_seen_ < h.efe_log.size(); ++efe_seen_) {
            const EfeRecord& e = h.efe_log[efe_seen_];
            dac_[e.rail] = h.rail_now[e.rail].dac;
            err_[e.rail] = e.err;
            if (e.rail != lid_rail_) continue;
            if (lid_state_ == LidArm && static_cast<int64_t>(e.cycle) >= lid_arm_after_) {
                lid.start(lid_cfg, lid_freq, lid_amp);
                lid_state_ = LidRun;
            }
            if (lid_state_ == LidRun) {
                const uint64_t correlated = lid.sums.count;
                rail_inj_[e.rail] = lid.sample(e.err);
                ++lid_samples;
                if (!lid.running) {
                    lid_state_ = LidIdle;
                    continue;
                }
                // the next injection, then four correlator passes
                int64_t from = static_cast<int64_t>(e.cycle) + 1;
                if (!lid.closing()) lid_work_.push_back(from++);
                if (lid.sums.count != correlated)
                    for (int k = 0; k < 4; ++k) lid_work_.push_back(from++);
            } else if (lid_state_ == LidStop) {
                rail_inj_[e.rail] = 0;
                lid_state_ = LidIdle;
            }
        }
        // work queued for the same cycles runs one cycle after the other
        std::sort(lid_work_.begin(), lid_work_.end());
        for (size_t k = 1; k < lid_work_.size(); ++k)
            lid_work_[k] = std::max(lid_work_[k], lid_work_[k - 1] + 1);
    }

    void close(int64_t frame) {
        for (auto it = commands_.begin(); it != commands_.end();) {
            if (it->frame != frame) {
                ++it;
                continue;
            }
            apply(*it);
            it = commands_.erase(it);
        }
        const Frame& f = frame_;
        std::vector<std::array<lvr::TelRange, lvr::kTelQuantities>> q(kRails);
        for (int r = 0; r < kRails; ++r) {
            q[r][lvr::kTelVout] = {f.vout[r], f.vout[r]};
            q[r][lvr::kTelIout] = {f.iout[r], f.iout[r]};
            q[r][lvr::kTelVin] = {f.vin[r], f.vin[r]};
            q[r][lvr::kTelPout] = {f.pout[r], f.pout[r]};
            q[r][lvr::kTelPin] = {f.pin[r], f.pin[r]};
        }
        std::vector<lvr::TelRange> iph(kPhases);
        for (int p = 0; p < kPhases; ++p) iph[p] = {f.iph[p], f.iph[p]};
        model.frame(q, iph, std::vector<int>(f.rail_of, f.rail_of + kPhases));
        for (const auto& load : energy_load_) model.load_energy(load.first, load.second);
        energy_load_.clear();
    }

    void apply(const Command& c) {
        if (c.addr == LVR_A_TEL_CMD && (c.value & LVR_TEL_CMD_SNAPSHOT_MASK)) model.request_snapshot();
        for (int r = 0; r < kRails; ++r) {
            if (c.addr == LVR_TEL_RAIL_REG(r, LVR_T_CTRL)) model.write_ctrl(r, c.value);
            if (c.addr == LVR_TEL_RAIL_REG(r, LVR_T_CLEAR))
                model.request_clear(r, c.value & LVR_TEL_CLEAR_MINMAX_MASK, c.value & LVR_TEL_CLEAR_ENERGY_MASK);
        }
    }

    TestEnv& env_;
    int64_t t0_ = 0;
    Frame frame_;
    int64_t frame_index_ = -1;
    std::vector<Command> commands_;
    std::deque<int64_t> lid_work_;  // cycles that loop identification takes from the list
    std::vector<IsnRecordSeen> pending_isn_;
    std::vector<std::pair<int, int64_t>> energy_load_;
    size_t efe_seen_ = 0;
    uint32_t dac_[kRails] = {};
    int64_t err_[kRails] = {};
    int64_t rail_inj_[kRails] = {};
    int64_t mid_[kPhases] = {};
    uint32_t duty_[kPhases] = {};
    int ph_rail_[kPhases] = {};
    LidPhase lid_state_ = LidIdle;
    int lid_rail_ = 0;
    int64_t lid_arm_after_ = 0;
};

// ---------------------------------------------------------------------------
// Register reads of one rail's snapshot

struct TelRead {
    int64_t avg[lvr::kTelQuantities] = {}, min[lvr::kTelQuantities] = {}, max[lvr::kTelQuantities] = {};
    int64_t energy = 0;
    uint32_t windows = 0;
    std::vector<int64_t> phase_avg;
};

int64_t value_of(uint32_t word, int q) {
    return q == lvr::kTelVin ? static_cast<int64_t>(word) : static_cast<int64_t>(static_cast<int32_t>(word));
}

TelRead read_rail(TestEnv& env, int rail) {
    TelRead t;
    t.windows = env.read(LVR_TEL_RAIL_REG(rail, LVR_T_WINDOWS));
    for (int q = 0; q < lvr::kTelQuantities; ++q) {
        t.avg[q] = value_of(env.read(LVR_TEL_RAIL_REG(rail, LVR_T_AVG(q))), q);
        t.min[q] = value_of(env.read(LVR_TEL_RAIL_REG(rail, LVR_T_MIN(q))), q);
        t.max[q] = value_of(env.read(LVR_TEL_RAIL_REG(rail, LVR_T_MAX(q))), q);
    }
    uint32_t lo = env.read(LVR_TEL_RAIL_REG(rail, LVR_T_ENERGY_LO));
    uint32_t hi = env.read(LVR_TEL_RAIL_REG(rail, LVR_T_ENERGY_HI));
    t.energy = static_cast<int64_t>((static_cast<uint64_t>(hi) << 32) | lo);
    t.phase_avg.assign(kPhases, 0);
    for (int p = 0; p < kPhases; ++p)
        t.phase_avg[p] = static_cast<int32_t>(env.read(LVR_TEL_PHASE_REG(p, LVR_TP_IAVG)));
    return t;
}

const char* kQuantityName[lvr::kTelQuantities] = {"VOUT", "IOUT", "VIN", "POUT", "PIN"};

// Every snapshot register of the rail inside the model's range
int compare_model(TestEnv& env, TelTap& tap, const std::string& test, int rail, const TelRead& t, Checker& c) {
    const lvr::TelView& v = tap.model.snapshot();
    const lvr::TelRailView& m = v.rail[rail];
    int checked = 0;
    auto one = [&](const std::string& name, int64_t seen, const lvr::TelRange& range) {
        ++checked;
        if (!range.holds(seen))
            c.expect(false, fmt("rail %.0f ", rail) + name + fmt(" reads %.0f, model %.0f to %.0f",
                                                                  static_cast<double>(seen),
                                                                  static_cast<double>(range.lo),
                                                                  static_cast<double>(range.hi)));
    };
    c.expect(t.windows == m.windows, fmt("rail %.0f TEL_WINDOWS reads %.0f, model %.0f", rail, t.windows, m.windows));
    ++checked;
    for (int q = 0; q < lvr::kTelQuantities; ++q) {
        one(std::string(kQuantityName[q]) + "_AVG", t.avg[q], m.avg[q]);
        one(std::string(kQuantityName[q]) + "_MIN", t.min[q], m.min[q]);
        one(std::string(kQuantityName[q]) + "_MAX", t.max[q], m.max[q]);
    }
    one("ENERGY", t.energy, m.energy);
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) one(fmt("PH_IAVG %.0f", p), t.phase_avg[p], v.phase_avg[p]);
    env.print_figure(test, fmt("model rail %.0f registers_checked %.0f iout_range %.0f pin_range %.0f energy_range %.0f",
                               rail, checked, static_cast<double>(m.avg[1].hi - m.avg[1].lo),
                               static_cast<double>(m.avg[4].hi - m.avg[4].lo),
                               static_cast<double>(m.energy.hi - m.energy.lo)));
    return checked;
}

void finish(TestEnv& env, const std::string& test, Checker& c) {
    std::string inv;
    if (!env.invariants_ok(inv) && c.reason.empty()) c.reason = inv;
    env.report(test, c.reason.empty(), c.reason);
}

std::vector<int> phases_of(TestEnv& env, int rail) {
    std::vector<int> list;
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail) list.push_back(p);
    return list;
}

// ---------------------------------------------------------------------------
// Target 4: one window's averages against the plant over the same window

struct PointSetup {
    double setpoint = 0.75;
    double load = 0.5;
    double vin = 12.0;
    bool de = false;
    bool synchronous = false;
    double inductance = 0.0;  // 0 keeps the board's value
    uint32_t period = 0;      // 0 keeps PWM_PERIOD at reset
};

uint64_t bring_up(TestEnv& env, TelTap& tap, const PointSetup& s, Checker& c) {
    env.reset_all();
    uint64_t release = env.h.cycle - 4;
    tap.restart(release);
    env.h.plant.vin = s.vin;
    env.h.plant.synchronous_de = s.synchronous;
    if (s.inductance > 0.0)
        for (auto& ph : env.h.plant.phases) ph.inductance = s.inductance;
    for (int r = 0; r < kRails; ++r) {
        if (s.period) env.rail_write(r, LVR_R_PWM_PERIOD, s.period);
        if (s.de) env.rail_write(r, LVR_R_PWM_CTRL, LVR_RST_PWM_CTRL | LVR_PWM_CTRL_DE_MASK);
        if (s.synchronous) env.rail_write(r, LVR_R_ISN_CTRL, LVR_RST_ISN_CTRL & ~LVR_ISN_CTRL_VF_MASK);
    }
    bool on = env.start_rails(s.setpoint, s.load, LVR_RST_REF_SS_SLEW, kLoadRamp);
    for (int r = 0; r < kRails; ++r)
        c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_ON,
                 fmt("rail %.0f did not reach ON or left it (state %.0f, fault status 0x%02.0f)", r,
                     env.h.rail_now[r].seq_state, env.h.rail_now[r].fault_status));
    c.expect(on, "rails did not reach ON");
    env.h.run(8000);
    return release;
}

struct Errors {
    double worst = 0.0;
};

void judge(TestEnv& env, const std::string& test, const std::string& label, double seen, double truth, double fs,
           Errors& e, Checker& c) {
    double err = std::fabs(seen - truth) / fs;
    e.worst = std::max(e.worst, err);
    env.print_figure(test, label + fmt(" reported %.4f plant %.4f error_pct_fs %.3f limit_pct_fs %.3f full_scale %.1f",
                                       seen, truth, err * 100.0, kAccuracy * 100.0, fs));
    c.expect(err <= kAccuracy, label + fmt(" off the plant by %.3f%% of full scale", err * 100.0));
}

// One default window (TEL_CTRL at reset) against the plant's integrals
void window_vs_plant(TestEnv& env, TelTap& tap, const std::string& test, const std::string& tag, Errors& e,
                     Checker& c) {
    const int w = static_cast<int>(LVR_RST_TEL_CTRL);
    tap.align_window(w);
    Plant::Snapshot a = env.h.plant.snapshot();
    env.h.plant.clear_averages();
    env.h.run(static_cast<uint64_t>(lvr::kTelFrame) << w);
    Plant::Snapshot b = env.h.plant.snapshot();
    std::vector<double> vout_mean(kRails);
    for (int r = 0; r < kRails; ++r) vout_mean[r] = env.h.plant.average_output(r);
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    for (int r = 0; r < kRails; ++r) {
        TelRead t = read_rail(env, r);
        compare_model(env, tap, test, r, t, c);
        c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_ON,
                 fmt("rail %.0f not ON in the window (state %.0f, fault status 0x%02.0f, first fault 0x%02.0f)", r,
                     env.h.rail_now[r].seq_state, env.h.rail_now[r].fault_status, env.h.rail_now[r].first_fault));
        c.expect(std::fabs(env.h.plant.rails[r].load_current - env.h.plant.rails[r].load_target) < 1e-9 &&
                     env.h.plant.rails[r].output > 0.9 * env.h.rail_now[r].dac * kVinPerLsb,
                 fmt("rail %.0f output or load not at the point", r));
        std::vector<int> list = phases_of(env, r);
        double n = static_cast<double>(list.size());
        double plant_iout = 0.0;
        for (int p : list) plant_iout += Plant::mean_current(a, b, p);
        std::string pre = tag + fmt(" rail %.0f", r);
        judge(env, test, pre + " iout_a", t.avg[lvr::kTelIout] * kAmpsPerLsb, plant_iout, kPhaseAmpsFs * n, e, c);
        judge(env, test, pre + " pout_w", t.avg[lvr::kTelPout] * kWattsPerLsb, Plant::mean_power_out(a, b, r),
              kPhaseWattsFs * n, e, c);
        judge(env, test, pre + " pin_w", t.avg[lvr::kTelPin] * kWattsPerLsb, Plant::mean_power_in(a, b, r),
              kPhaseWattsFs * n, e, c);
        double worst_phase = 0.0;
        int worst_at = list.empty() ? 0 : list.front();
        for (int p : list) {
            double err = std::fabs(t.phase_avg[p] * kAmpsPerLsb - Plant::mean_current(a, b, p)) / kPhaseAmpsFs;
            if (err >= worst_phase) {
                worst_phase = err;
                worst_at = p;
            }
        }
        judge(env, test, pre + fmt(" worst_phase %.0f iph_a", worst_at), t.phase_avg[worst_at] * kAmpsPerLsb,
              Plant::mean_current(a, b, worst_at), kPhaseAmpsFs, e, c);
        env.print_figure(test, pre + fmt(" vout_v %.5f plant %.5f vin_v %.4f plant %.4f", t.avg[0] * kVoutPerLsb,
                                         vout_mean[r], t.avg[2] * kVinPerLsb, env.h.plant.vin));
    }
}

void target4(TestEnv& env, const std::string& test, const PointSetup& s) {
    env.h.watchdog = env.h.cycle + 3000000;
    TelTap tap(env);
    Checker c;
    bring_up(env, tap, s, c);
    Errors e;
    window_vs_plant(env, tap, test, "window", e, c);
    env.print_figure(test, fmt("worst_error_pct_fs %.3f limit_pct_fs %.3f", e.worst * 100.0, kAccuracy * 100.0));
    finish(env, test, c);
}

struct Target4Registrar {
    Target4Registrar() {
        struct Point {
            const char* name;
            PointSetup s;
        };
        static const Point points[] = {
            {"tel_t4_v0750_l050", {0.75, 0.50, 12.0, false, false, 0.0, 0}},
            {"tel_t4_v0750_l100", {0.75, 1.00, 12.0, false, false, 0.0, 0}},
            {"tel_t4_v1000_l020", {1.00, 0.20, 12.0, false, false, 0.0, 0}},
            {"tel_t4_v0500_l050", {0.50, 0.50, 12.0, false, false, 0.0, 0}},
            {"tel_t4_v1200_l050", {1.20, 0.50, 12.0, false, false, 0.0, 0}},
            {"tel_t4_vin10_v0750_l050", {0.75, 0.50, 10.0, false, false, 0.0, 0}},
            {"tel_t4_vin14_v0750_l050", {0.75, 0.50, 14.0, false, false, 0.0, 0}},
            {"tel_t4_de_v0750_l002", {0.75, 0.02, 12.0, true, false, 0.0, 0}},
            {"tel_t4_de_v1000_l001", {1.00, 0.01, 12.0, true, false, 0.0, 0}},
            {"tel_t4_de_sync_v0750_l002", {0.75, 0.02, 12.0, true, true, 0.0, 0}},
        };
        for (const Point& pt : points) {
            std::string n = pt.name;
            PointSetup s = pt.s;
            test_registry()[n] = [n, s](TestEnv& env) { target4(env, n, s); };
        }
    }
} target4_registrar;

}  // namespace

// ---------------------------------------------------------------------------
// Diode emulation at 12 V to 0.75 V with 100 nH at 500 kHz: Pin and the
// energy follow the plant's input power

namespace {

// Input charge of rail 0's pulses, from the plant's exact integral down to
// what lvr_tel is given: each pulse's true mid-on-time current (the ramp
// starts from zero in discontinuous conduction, so it scales from the
// current at the strobe), the current at the strobe itself, its ADC code,
// and last the records' own current and duty
struct PinTerms {
    TestEnv& env;
    struct Strobe {
        int64_t fs;
        double amps;
    };
    std::vector<std::vector<Strobe>> strobes;
    std::vector<size_t> first_pulse;
    size_t first_record;
    explicit PinTerms(TestEnv& e) : env(e), strobes(kPhases), first_pulse(kPhases) {
        for (int p = 0; p < kPhases; ++p) first_pulse[p] = env.h.pulses[p].size();
        first_record = env.sb.current.records.size();
    }
    void cycle() {
        for (int p = 0; p < kPhases; ++p)
            if (env.h.pin_istrobe(p))
                strobes[p].push_back({static_cast<int64_t>(env.h.cycle) * kCycleFs, env.h.plant.phases[p].current});
    }
    void report(const std::string& test, const Plant::Snapshot& a, const Plant::Snapshot& b, uint64_t start,
                uint32_t period_cycles) {
        double exact = 0.0, mid = 0.0, strobe = 0.0, code = 0.0, offset = 0.0;
        size_t pulses = 0;
        for (int p : phases_of(env, 0)) {
            size_t k = 0;
            for (size_t i = first_pulse[p]; i < env.h.pulses[p].size(); ++i) {
                const Pulse& q = env.h.pulses[p][i];
                while (k < strobes[p].size() && strobes[p][k].fs < q.rise_fs) ++k;
                if (k == strobes[p].size() || strobes[p][k].fs > q.fall_fs) continue;
                const double on = (q.fall_fs - q.rise_fs) * kFsToS;
                const double since = (strobes[p][k].fs - q.rise_fs) * kFsToS;
                const double amps = strobes[p][k].amps;
                if (since <= 0.0) continue;
                mid += amps * 0.5 * on / since * on;
                strobe += amps * on;
                code += (static_cast<double>(CurrentAdc::convert(amps)) - CurrentAdc::kZero) * CurrentAdc::kLsb * on;
                offset += since - 0.5 * on;
                ++pulses;
            }
            exact += b.input_charge[p] - a.input_charge[p];
        }
        // the records' current times duty, each over its own period
        double records = 0.0;
        for (size_t i = first_record; i < env.sb.current.records.size(); ++i) {
            const IsnRecordSeen& r = env.sb.current.records[i];
            if (r.retire || r.rail != 0 || r.cycle < start) continue;
            records += r.mid * kAmpsPerLsb * r.duty / 65536.0 * period_cycles * kCycleSeconds;
        }
        const double seconds = b.time - a.time;
        const double vin = env.h.plant.vin;
        env.print_figure(test, fmt("pin_terms pulses %.0f plant_w %.4f mid_w %.4f strobe_w %.4f code_w %.4f",
                                   static_cast<double>(pulses), vin * exact / seconds, vin * mid / seconds,
                                   vin * strobe / seconds, vin * code / seconds) +
                                   fmt(" records_w %.4f mean_strobe_late_ps %.1f", vin * records / seconds,
                                       pulses ? offset / pulses * 1e12 : 0.0));
    }
};

}  // namespace

LVR_TEST(tel_de_pin_500khz) {
    const std::string test = "tel_de_pin_500khz";
    env.h.watchdog = env.h.cycle + 3000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    s.load = 0.02;
    s.de = true;
    s.inductance = 100e-9;
    s.period = 800;
    bring_up(env, tap, s, c);
    Errors e;
    window_vs_plant(env, tap, test, "window", e, c);

    // energy over four windows against the plant's input energy
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    TelRead first = read_rail(env, 0);
    Plant::Snapshot a = env.h.plant.snapshot();
    uint64_t start = env.h.cycle;
    PinTerms terms(env);
    for (uint64_t k = 0; k < 4ull * (lvr::kTelFrame << LVR_RST_TEL_CTRL); ++k) {
        env.h.step();
        terms.cycle();
    }
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    Plant::Snapshot b = env.h.plant.snapshot();
    TelRead second = read_rail(env, 0);
    compare_model(env, tap, test, 0, second, c);
    // both copies are made at frame starts, so the interval is whole frames
    double seconds = (env.h.cycle - start) * kCycleSeconds;
    double frames = std::round(seconds / (lvr::kTelFrame * kCycleSeconds));
    double energy_w = (second.energy - first.energy) * kJoulesPerLsb / (frames * lvr::kTelFrame * kCycleSeconds);
    double n = static_cast<double>(phases_of(env, 0).size());
    judge(env, test, "energy_rate_w", energy_w, Plant::mean_power_in(a, b, 0), kPhaseWattsFs * n, e, c);
    terms.report(test, a, b, start, s.period);
    for (int r = 0; r < kRails; ++r) {
        double de_pulses = 0;
        for (int p : phases_of(env, r)) de_pulses += env.h.phase_now[p].de;
        env.print_figure(test, fmt("rail %.0f phases_in_de %.0f", r, de_pulses));
    }
    finish(env, test, c);
}

// ---------------------------------------------------------------------------
// Energy over a long run against the plant's integral

LVR_TEST(tel_energy_long) {
    const std::string test = "tel_energy_long";
    env.h.watchdog = env.h.cycle + 4000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    bring_up(env, tap, s, c);
    // the energy since reset against the plant's input energy since reset
    env.h.run(250000);
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    Plant::Snapshot b = env.h.plant.snapshot();
    Errors e;
    for (int r = 0; r < kRails; ++r) {
        TelRead t = read_rail(env, r);
        compare_model(env, tap, test, r, t, c);
        double joules = t.energy * kJoulesPerLsb;
        double truth = b.energy_in[r];
        double seconds = b.time;
        double n = static_cast<double>(phases_of(env, r).size());
        env.print_figure(test, fmt("rail %.0f energy_j %.6e plant_j %.6e seconds %.6e", r, joules, truth, seconds));
        // the frame alignment leaves at most one frame's energy at either end
        judge(env, test, fmt("rail %.0f mean_power_since_reset_w", r), joules / seconds, truth / seconds,
              kPhaseWattsFs * n, e, c);
    }
    finish(env, test, c);
}

// ---------------------------------------------------------------------------
// Energy saturation: each rail's register is loaded a few frames below a
// limit, and the model, loaded the same way, says where the additions go

struct EnergyRead {
    int64_t energy = 0;
    bool e_sat = false;
};

EnergyRead read_energy(TestEnv& env, TelTap& tap, int rail, Checker& c) {
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    EnergyRead e;
    uint32_t lo = env.read(LVR_TEL_RAIL_REG(rail, LVR_T_ENERGY_LO));
    uint32_t hi = env.read(LVR_TEL_RAIL_REG(rail, LVR_T_ENERGY_HI));
    e.energy = static_cast<int64_t>((static_cast<uint64_t>(hi) << 32) | lo);
    // E_SAT read early in a frame, where it holds the additions up to the
    // frame before, as the model does
    tap.align(4);
    e.e_sat = env.read(LVR_A_TEL_STATUS) & LVR_TEL_STATUS_E_SAT(rail);
    return e;
}

// One look at a rail's energy and E_SAT against the model's snapshot
EnergyRead check_energy(TestEnv& env, TelTap& tap, const std::string& test, const std::string& step, int rail,
                        Checker& c) {
    EnergyRead e = read_energy(env, tap, rail, c);
    const lvr::TelRange& m = tap.model.snapshot().rail[rail].energy;
    const bool model_sat = tap.model.e_sat(rail);
    char text[200];
    std::snprintf(text, sizeof text, " rail %d energy %lld model %lld e_sat %d model_e_sat %d", rail,
                  static_cast<long long>(e.energy), static_cast<long long>(m.lo), e.e_sat, model_sat);
    env.print_figure(test, step + text);
    c.expect(m.holds(e.energy), step + ": ENERGY against the model:" + text);
    c.expect(e.e_sat == model_sat, step + fmt(": rail %.0f E_SAT %.0f, model %.0f", rail, e.e_sat, model_sat));
    return e;
}

// The model's input energy per frame of each rail over a few frames, LSB
std::vector<int64_t> pin_per_frame(TestEnv& env, TelTap& tap) {
    const int frames = 8;
    std::vector<int64_t> before(kRails), per(kRails);
    for (int r = 0; r < kRails; ++r) before[r] = tap.model.live(r).energy.lo;
    env.h.run(static_cast<uint64_t>(lvr::kTelFrame) * frames);
    for (int r = 0; r < kRails; ++r) per[r] = (tap.model.live(r).energy.lo - before[r]) / frames;
    return per;
}

LVR_TEST(tel_energy_saturation) {
    const std::string test = "tel_energy_saturation";
    env.h.watchdog = env.h.cycle + 3000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    s.load = 0.1;
    bring_up(env, tap, s, c);
    const uint64_t frame = lvr::kTelFrame;

    // positive limit: loaded ten frames of input energy below it
    std::vector<int64_t> per = pin_per_frame(env, tap);
    for (int r = 0; r < kRails; ++r) {
        env.print_figure(test, fmt("rail %.0f pin_per_frame %.0f", r, static_cast<double>(per[r])));
        c.expect(per[r] > 0, fmt("rail %.0f input energy per frame %.0f, not positive", r, static_cast<double>(per[r])));
        tap.load_energy(r, INT64_MAX - 10 * std::max<int64_t>(per[r], 1));
    }
    for (int r = 0; r < kRails; ++r) {
        EnergyRead e = check_energy(env, tap, test, "loaded", r, c);
        c.expect(!e.e_sat && e.energy < INT64_MAX, fmt("rail %.0f saturated before its last frames", r));
    }
    env.h.run(12 * frame);
    for (int r = 0; r < kRails; ++r) {
        check_energy(env, tap, test, "past_limit", r, c);
        c.expect(tap.model.e_sat(r) && tap.model.live(r).energy.lo == INT64_MAX,
                 fmt("rail %.0f: no addition passed the positive limit", r));
    }
    env.h.run(16 * frame);
    for (int r = 0; r < kRails; ++r) check_energy(env, tap, test, "held", r, c);

    // TEL_CLEAR.ENERGY zeroes the register, E_SAT waits for its W1C
    for (int r = 0; r < kRails; ++r) c.expect(tap.command(LVR_TEL_RAIL_REG(r, LVR_T_CLEAR), LVR_TEL_CLEAR_ENERGY_MASK),
                                              "TEL_CLEAR write refused");
    const uint64_t cleared_at = tap.model.frames();
    env.h.run(2 * frame);
    for (int r = 0; r < kRails; ++r) {
        EnergyRead e = check_energy(env, tap, test, "cleared", r, c);
        // twice the input energy of the frames since the clear
        const int64_t frames = static_cast<int64_t>(tap.model.frames() - cleared_at) + 2;
        const int64_t bound = 2 * frames * std::max<int64_t>(per[r], 1);
        c.expect(e.energy >= 0 && e.energy <= bound, fmt("rail %.0f ENERGY %.0f after TEL_CLEAR.ENERGY, bound %.0f", r,
                                                         static_cast<double>(e.energy), static_cast<double>(bound)));
    }
    uint32_t all = 0;
    for (int r = 0; r < kRails; ++r) all |= LVR_TEL_STATUS_E_SAT(r);
    c.expect(env.write(LVR_A_TEL_STATUS, all), "TEL_STATUS write refused");
    for (int r = 0; r < kRails; ++r) tap.model.clear_e_sat(r);
    env.h.run(8 * frame);
    for (int r = 0; r < kRails; ++r) check_energy(env, tap, test, "software_clear", r, c);

    // Negative limit: a down-slew at no load in forced conduction sinks
    // C x SR, so the mid-on-time samples and the input power go negative.
    for (int r = 0; r < kRails; ++r) env.set_load(r, 0.0, kLoadRamp);
    c.expect(env.wait_load(), "load did not reach zero");
    env.h.run(8000);
    const double low = 0.6;
    for (int r = 0; r < kRails; ++r) {
        tap.load_energy(r, INT64_MIN);
        env.rail_write(r, LVR_R_REF_SETPOINT, env.setpoint_code(low));
        c.expect(env.commit(r), "setpoint not committed");
    }
    env.h.run_until([&] {
        bool all_there = true;
        for (int r = 0; r < kRails; ++r) all_there = all_there && env.h.dac(r) == env.setpoint_code(low);
        return all_there;
    }, 200000);
    env.h.run(4 * frame);
    for (int r = 0; r < kRails; ++r) {
        check_energy(env, tap, test, "down_slew", r, c);
        c.expect(tap.model.e_sat(r), fmt("rail %.0f: no addition passed the negative limit in the down-slew", r));
        c.expect(env.h.rail_now[r].seq_state == LVR_SEQ_ON && env.h.rail_now[r].fault_status == 0,
                 fmt("rail %.0f left ON (fault status 0x%02.0f)", r, env.h.rail_now[r].fault_status));
    }
    finish(env, test, c);
}

// ---------------------------------------------------------------------------
// Snapshot and min/max under register traffic

LVR_TEST(tel_snapshot_traffic) {
    const std::string test = "tel_snapshot_traffic";
    env.h.watchdog = env.h.cycle + 3000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    s.load = 0.3;
    bring_up(env, tap, s, c);
    c.expect(tap.snapshot(), "TEL_CMD write refused");

    // every word of the copy read twice, with other accesses in between and
    // a load step that moves the live sums; the copy must not move
    TelRead first = read_rail(env, 0);
    env.set_load(0, 0.6, kLoadRamp);
    std::vector<uint32_t> other = {LVR_A_TEL_STATE, TestEnv::rail_addr(0, LVR_R_RAIL_STATUS), LVR_A_LID_COUNT,
                                   LVR_TEL_RAIL_REG(0, LVR_T_CTRL), LVR_A_TEL_STATUS};
    TelRead again;
    again.phase_avg.assign(kPhases, 0);
    for (int round = 0; round < 3; ++round) {
        for (uint32_t addr : other) env.read(addr);
        env.h.run(3000);
        again = read_rail(env, 0);
        for (int q = 0; q < lvr::kTelQuantities; ++q) {
            c.expect(again.avg[q] == first.avg[q] && again.min[q] == first.min[q] && again.max[q] == first.max[q],
                     std::string(kQuantityName[q]) + " snapshot word changed without a new snapshot");
        }
        c.expect(again.energy == first.energy && again.windows == first.windows,
                 "energy or TEL_WINDOWS changed without a new snapshot");
        for (int p = 0; p < kPhases; ++p)
            c.expect(again.phase_avg[p] == first.phase_avg[p], "PH_IAVG changed without a new snapshot");
    }
    compare_model(env, tap, test, 0, first, c);
    c.expect(env.wait_load(), "load did not settle");
    env.h.run(80000);

    // a snapshot taken while reads of other registers go on
    c.expect(tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_SNAPSHOT_MASK), "TEL_CMD write refused");
    uint32_t pending = env.read(LVR_A_TEL_STATE);
    c.expect(pending & LVR_TEL_STATE_SNAP_PENDING_MASK, "SNAP_PENDING not set after the write");
    uint64_t written = env.h.cycle;
    for (size_t k = 0; env.h.cycle < written + lvr::kTelFrame; ++k) env.read(other[k % other.size()]);
    uint32_t after = env.read(LVR_A_TEL_STATE);
    c.expect(!(after & LVR_TEL_STATE_SNAP_PENDING_MASK), "SNAP_PENDING still set 128 cycles after the write");
    env.h.run(lvr::kTelFrame);
    TelRead moved = read_rail(env, 0);
    compare_model(env, tap, test, 0, moved, c);
    c.expect(moved.windows > first.windows, "TEL_WINDOWS did not advance with the new snapshot");
    c.expect(moved.avg[lvr::kTelIout] > first.avg[lvr::kTelIout], "IOUT_AVG did not follow the load step");
    c.expect(moved.max[lvr::kTelIout] >= moved.avg[lvr::kTelIout] && moved.min[lvr::kTelIout] <= first.avg[lvr::kTelIout],
             "IOUT min/max do not bracket the averages before and after the step");

    // min/max clear: the next copy holds only windows after it
    c.expect(tap.command(LVR_TEL_RAIL_REG(0, LVR_T_CLEAR), LVR_TEL_CLEAR_MINMAX_MASK), "TEL_CLEAR refused");
    env.h.run(static_cast<uint64_t>(lvr::kTelFrame) << (LVR_RST_TEL_CTRL + 1));
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    TelRead cleared = read_rail(env, 0);
    compare_model(env, tap, test, 0, cleared, c);
    c.expect(cleared.windows >= 1 && cleared.windows <= 3, fmt("TEL_WINDOWS %.0f after a clear and two windows",
                                                               cleared.windows));
    c.expect(cleared.min[lvr::kTelIout] > first.avg[lvr::kTelIout], "IOUT_MIN kept a window from before the clear");
    env.print_figure(test, fmt("iout_before_a %.3f iout_after_a %.3f windows_after_clear %.0f",
                               first.avg[1] * kAmpsPerLsb, cleared.avg[1] * kAmpsPerLsb, cleared.windows));
    finish(env, test, c);
}

// ---------------------------------------------------------------------------
// Window lengths, and a snapshot and a clear at the same frame start

LVR_TEST(tel_window_lengths) {
    const std::string test = "tel_window_lengths";
    env.h.watchdog = env.h.cycle + 4000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    bring_up(env, tap, s, c);
    // 13 acts as 12, the longest window (1.31 ms)
    for (uint32_t win : {0u, 4u, 13u}) {
        c.expect(tap.command(LVR_TEL_RAIL_REG(0, LVR_T_CTRL), win), "TEL_CTRL write refused");
        c.expect(env.read(LVR_TEL_RAIL_REG(0, LVR_T_CTRL)) == win, "TEL_CTRL does not read back as written");
        uint32_t frames = 1u << std::min(win, 12u);
        env.h.run(static_cast<uint64_t>(lvr::kTelFrame) * (frames + 2));
        c.expect(tap.snapshot(), "TEL_CMD write refused");
        TelRead t = read_rail(env, 0);
        compare_model(env, tap, test, 0, t, c);
        env.print_figure(test, fmt("win %.0f windows %.0f iout_a %.3f pin_w %.3f", win, t.windows,
                                   t.avg[lvr::kTelIout] * kAmpsPerLsb, t.avg[lvr::kTelPin] * kWattsPerLsb));
    }

    // clear and snapshot in one frame: the copy holds the values before the clear
    TelRead before = read_rail(env, 0);
    c.expect(tap.command(LVR_TEL_RAIL_REG(0, LVR_T_CLEAR), LVR_TEL_CLEAR_MINMAX_MASK | LVR_TEL_CLEAR_ENERGY_MASK),
             "TEL_CLEAR refused");
    uint32_t state = env.read(LVR_A_TEL_STATE);
    c.expect(state & LVR_TEL_STATE_CLEAR_PENDING_MASK, "CLEAR_PENDING not set after the write");
    c.expect(tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_SNAPSHOT_MASK, true), "TEL_CMD write refused");
    env.h.run(2 * lvr::kTelFrame + 20);
    TelRead same = read_rail(env, 0);
    compare_model(env, tap, test, 0, same, c);
    c.expect(same.windows >= before.windows && same.energy > before.energy,
             "a snapshot at the frame start of a clear holds cleared values");
    c.expect(tap.snapshot(), "TEL_CMD write refused");
    TelRead after = read_rail(env, 0);
    compare_model(env, tap, test, 0, after, c);
    c.expect(after.windows == 0, "TEL_WINDOWS not cleared");
    env.print_figure(test, fmt("windows_before %.0f at_clear %.0f after %.0f energy_after %.0f", before.windows,
                               same.windows, after.windows, static_cast<double>(after.energy)));
    finish(env, test, c);
}

// ---------------------------------------------------------------------------
// Loop identification

// The routine under test, compiled into the harness as software would use it
#include "lvr_lid.c"

namespace {

struct LidPoint {
    uint32_t inc = 0;
    double frequency = 0.0;
    lvr_lid_result_t result = {};
    bool done = false;
};

uint32_t lid_state(TestEnv& env) { return env.read(LVR_A_TEL_STATE); }

// Read the four sums and the count, check them against the model and solve
LidPoint read_lid(TestEnv& env, TelTap& tap, const std::string& test, Checker& c) {
    LidPoint pt;
    lvr_lid_sums_t sums;
    sums.c_sin = lvr_lid_sum40(env.read(LVR_A_LID_CS_LO), env.read(LVR_A_LID_CS_HI));
    sums.c_cos = lvr_lid_sum40(env.read(LVR_A_LID_CC_LO), env.read(LVR_A_LID_CC_HI));
    sums.e_sin = lvr_lid_sum40(env.read(LVR_A_LID_ES_LO), env.read(LVR_A_LID_ES_HI));
    sums.e_cos = lvr_lid_sum40(env.read(LVR_A_LID_EC_LO), env.read(LVR_A_LID_EC_HI));
    sums.count = env.read(LVR_A_LID_COUNT) & LVR_LID_COUNT_VALUE_MASK;
    const lvr::LidSums& m = tap.lid.sums;
    bool exact = sums.c_sin == m.cs && sums.c_cos == m.cc && sums.e_sin == m.es && sums.e_cos == m.ec &&
                 sums.count == m.count;
    env.print_figure(test, fmt("lid_sums cs %.0f cc %.0f es %.0f ec %.0f count %.0f", static_cast<double>(sums.c_sin),
                               static_cast<double>(sums.c_cos), static_cast<double>(sums.e_sin),
                               static_cast<double>(sums.e_cos), sums.count) +
                               fmt(" model cs %.0f cc %.0f es %.0f ec %.0f count %.0f", static_cast<double>(m.cs),
                                   static_cast<double>(m.cc), static_cast<double>(m.es), static_cast<double>(m.ec),
                                   m.count));
    c.expect(exact, "loop identification sums or count differ from the model");
    pt.done = lvr_lid_solve(&sums, &pt.result) == 0;
    c.expect(pt.done, "lvr_lid_solve refused the sums");
    return pt;
}

// One measurement on `rail` at phase step `inc`, registers at reset otherwise
LidPoint measure(TestEnv& env, TelTap& tap, const std::string& test, int rail, uint32_t inc, Checker& c) {
    uint32_t cfg = LVR_RST_LID_CFG | (static_cast<uint32_t>(rail) << LVR_LID_CFG_RAIL_SHIFT);
    if (cfg != tap.lid_cfg) c.expect(env.write(LVR_A_LID_CFG, cfg), "LID_CFG write refused");
    c.expect(env.write(LVR_A_LID_FREQ, inc), "LID_FREQ write refused");
    tap.lid_cfg = cfg;
    tap.lid_freq = inc;
    c.expect(tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_LID_START_MASK), "LID_START refused");
    uint32_t periods = LVR_FIELD_GET(cfg, LVR_LID_CFG_PERIODS) + LVR_FIELD_GET(cfg, LVR_LID_CFG_SETTLE);
    uint64_t samples = (static_cast<uint64_t>(periods) << 24) / inc + 2;
    uint64_t limit = env.h.cycle + 16 * samples + 2000;
    uint32_t status = 0;
    while (env.h.cycle < limit) {
        env.h.run(500);
        status = env.read(LVR_A_TEL_STATUS);
        if (status & (LVR_TEL_STATUS_LID_DONE | LVR_TEL_STATUS_LID_ABORT)) break;
    }
    c.expect(status == LVR_TEL_STATUS_LID_DONE, fmt("TEL_STATUS %.0f at the end of a measurement", status));
    c.expect(tap.lid.done, "the model did not finish the measurement");
    LidPoint pt = read_lid(env, tap, test, c);
    pt.inc = inc;
    pt.frequency = lvr_lid_frequency(inc, LVR_LID_SAMPLE_RATE_HZ);
    env.write(LVR_A_TEL_STATUS, status);
    env.print_figure(test, fmt("rail %.0f f_hz %.1f gain_db %.3f phase_deg %.2f c_amp %.1f e_amp %.1f", rail,
                               pt.frequency, pt.result.gain_db, pt.result.phase_deg, pt.result.c_amp,
                               pt.result.e_amp));
    return pt;
}

// Theory and limits live in dv/py/loop_id.py; the harness runs it on the points
bool check_theory(TestEnv& env, const std::string& test, const std::string& board, const std::vector<LidPoint>& pts,
                  Checker& c, const std::string& options = "") {
    char path[] = "/tmp/lvr_lid_points_XXXXXX";
    int fd = mkstemp(path);
    if (fd < 0) {
        c.expect(false, "cannot write the measured points");
        return false;
    }
    std::string text;
    for (const LidPoint& p : pts) text += fmt("%.6f %.9f %.6f\n", p.frequency, p.result.gain, p.result.phase_deg);
    ssize_t written = ::write(fd, text.data(), text.size());
    ::close(fd);
    std::string cmd = "python3 dv/py/loop_id.py --rail " + board + options + " --points " + path + " 2>&1";
    FILE* pipe = written == static_cast<ssize_t>(text.size()) ? popen(cmd.c_str(), "r") : nullptr;
    if (!pipe) {
        c.expect(false, "loop_id.py did not run");
        std::remove(path);
        return false;
    }
    char line[512];
    while (std::fgets(line, sizeof line, pipe)) {
        std::string s = line;
        if (!s.empty() && s.back() == '\n') s.pop_back();
        env.print_figure(test, "loop_id " + s);
    }
    int rc = pclose(pipe);
    std::remove(path);
    c.expect(rc == 0, "loop_id.py: measured loop outside the limits against theory, or the check did not run");
    return rc == 0;
}

// Phase steps around the crossovers of the three boards (30.5 to 61 kHz)
const uint32_t kLidSteps[] = {0x5000, 0x6000, 0x7000, 0x8000, 0xA000};

void lid_loop(TestEnv& env, const std::string& test, int rail) {
    env.h.watchdog = env.h.cycle + 4000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    bring_up(env, tap, s, c);
    std::vector<LidPoint> pts;
    for (uint32_t inc : kLidSteps) pts.push_back(measure(env, tap, test, rail, inc, c));
    std::string board = env.board[rail].coef_name;
    check_theory(env, test, board, pts, c);
    finish(env, test, c);
}

// Start a measurement at reset settings and abort it by `event`
void lid_abort(TestEnv& env, const std::string& test, uint32_t cause, const std::function<void(TelTap&)>& event) {
    env.h.watchdog = env.h.cycle + 3000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    bring_up(env, tap, s, c);
    // the longest measurement, so it outlasts a soft-stop
    uint32_t cfg = (LVR_RST_LID_CFG & ~LVR_LID_CFG_PERIODS_MASK) | LVR_LID_CFG_PERIODS_MASK;
    c.expect(env.write(LVR_A_LID_CFG, cfg), "LID_CFG write refused");
    tap.lid_cfg = cfg;
    c.expect(tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_LID_START_MASK), "LID_START refused");
    env.h.run(20000);
    uint32_t state = lid_state(env);
    c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_LID) == LVR_LID_RUN, fmt("state %.0f before the event", state & 3));
    uint64_t samples_before = tap.lid_samples;
    event(tap);
    env.h.run(200);
    uint32_t status = env.read(LVR_A_TEL_STATUS);
    state = lid_state(env);
    env.print_figure(test, fmt("tel_status %.0f tel_state 0x%03.0f cause %.0f expected_cause %.0f samples %.0f", status,
                               state, LVR_FIELD_GET(state, LVR_TEL_STATE_CAUSE), cause,
                               static_cast<double>(samples_before)));
    c.expect(status & LVR_TEL_STATUS_LID_ABORT, "LID_ABORT not set");
    c.expect(!(status & LVR_TEL_STATUS_LID_DONE), "LID_DONE set on an aborted measurement");
    c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_CAUSE) == cause, fmt("abort cause %.0f, expected %.0f",
                                                                      LVR_FIELD_GET(state, LVR_TEL_STATE_CAUSE), cause));
    c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_LID) == LVR_LID_IDLE || LVR_FIELD_GET(state, LVR_TEL_STATE_LID) ==
             LVR_LID_STOP, "state not IDLE or STOP after the abort");
    env.h.run(2000);
    state = lid_state(env);
    // a stopped rail has no more samples, so STOP may stay until it runs again
    if (cause != LVR_LID_CAUSE_STOP)
        c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_LID) == LVR_LID_IDLE, "not IDLE after the next sample");
    env.write(LVR_A_TEL_STATUS, status);
    finish(env, test, c);
}

}  // namespace

// Loop identification in discontinuous conduction: 2% load, diode
// emulation with the body diode, the discontinuous gain set loaded. The
// points sit around the crossover that the discontinuous model predicts.
bool light_load_gain_sets(TestEnv& env, int rail);

void lid_dcm(TestEnv& env, const std::string& test, int rail) {
    env.h.watchdog = env.h.cycle + 6000000;
    TelTap tap(env);
    Checker c;
    PointSetup s;
    s.load = 0.02;
    s.de = true;
    bring_up(env, tap, s, c);
    for (int r = 0; r < kRails; ++r) c.expect(light_load_gain_sets(env, r), "discontinuous gain set not loaded");
    env.h.run(20000);
    const std::string board = env.board[rail].coef_name;
    const std::string options = fmt(" --dcm --load %.3f --vout %.3f --vf %.3f", s.load * env.board[rail].full_load,
                                     s.setpoint, env.h.plant.diode_drop);
    double predicted = 0.0;
    std::string cmd = "python3 dv/py/loop_id.py --rail " + board + options + " --predict 2>&1";
    if (FILE* pipe = popen(cmd.c_str(), "r")) {
        char line[256];
        while (std::fgets(line, sizeof line, pipe))
            if (std::sscanf(line, "PREDICT theory_hz %lf", &predicted) != 1) env.print_figure(test, line);
        c.expect(pclose(pipe) == 0, "loop_id.py --predict failed");
    }
    c.expect(predicted > 0.0, "no predicted crossover");
    std::vector<LidPoint> pts;
    for (double k : {0.7, 1.0, 1.4}) {
        if (predicted <= 0.0) break;
        uint32_t inc = lvr_lid_increment(k * predicted, LVR_LID_SAMPLE_RATE_HZ);
        pts.push_back(measure(env, tap, test, rail, inc, c));
    }
    if (!pts.empty()) check_theory(env, test, board, pts, c, options);
    finish(env, test, c);
}

LVR_TEST(tel_lid_loop) { lid_loop(env, "tel_lid_loop", 0); }
LVR_TEST(light_lid_dcm) { lid_dcm(env, "light_lid_dcm", kRails - 1); }
LVR_TEST(tel_lid_loop_rail1) {
    if (kRails > 1) {
        lid_loop(env, "tel_lid_loop_rail1", 1);
        return;
    }
    // rail 1 never runs in a one-rail build, so a start aborts at once
    const std::string test = "tel_lid_loop_rail1";
    TelTap tap(env);
    Checker c;
    PointSetup s;
    bring_up(env, tap, s, c);
    uint32_t cfg = LVR_RST_LID_CFG | LVR_LID_CFG_RAIL_MASK;
    c.expect(env.write(LVR_A_LID_CFG, cfg), "LID_CFG write refused");
    tap.lid_cfg = cfg;
    c.expect(tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_LID_START_MASK), "LID_START refused");
    env.h.run(10);
    uint32_t status = env.read(LVR_A_TEL_STATUS);
    uint32_t state = lid_state(env);
    env.print_figure(test, fmt("tel_status %.0f cause %.0f", status, LVR_FIELD_GET(state, LVR_TEL_STATE_CAUSE)));
    c.expect(status == LVR_TEL_STATUS_LID_ABORT, "a rail 1 start in a one-rail build did not abort");
    c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_CAUSE) == LVR_LID_CAUSE_STOP, "cause is not STOP");
    c.expect(LVR_FIELD_GET(state, LVR_TEL_STATE_LID) == LVR_LID_IDLE, "not IDLE after an abort in ARM");
    finish(env, test, c);
}

// A protection event: Vin falls under the input undervoltage threshold
LVR_TEST(tel_lid_abort_fault) {
    lid_abort(env, "tel_lid_abort_fault", LVR_LID_CAUSE_FAULT, [&env](TelTap&) { env.h.plant.vin = 6.0; });
}

// A bank swap of the measured rail
LVR_TEST(tel_lid_abort_swap) {
    lid_abort(env, "tel_lid_abort_swap", LVR_LID_CAUSE_SWAP, [&env](TelTap&) { env.load_coefficients(0); });
}

// The measured rail is disabled and stops
LVR_TEST(tel_lid_abort_stop) {
    lid_abort(env, "tel_lid_abort_stop", LVR_LID_CAUSE_STOP, [&env](TelTap&) {
        env.enable_rail(0, false);
        env.wait_state(0, LVR_SEQ_OFF, 400000);
    });
}

// Software abort
LVR_TEST(tel_lid_abort_software) {
    lid_abort(env, "tel_lid_abort_software", LVR_LID_CAUSE_SOFTWARE, [](TelTap& tap) { tap.command(LVR_A_TEL_CMD, LVR_TEL_CMD_LID_ABORT_MASK); });
}
