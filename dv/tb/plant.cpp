#include "plant.h"

#include <algorithm>
#include <cmath>

void Plant::configure(int num_rails, int num_phases) {
    phases.assign(num_phases, PlantPhase());
    rails.assign(num_rails, PlantRail());
    rises.assign(num_phases, std::vector<PlantRise>());
}

void Plant::reset_state(double initial_output) {
    for (auto& p : phases) {
        p.current = 0.0;
        p.mode = StageMode::Off;
        p.high_side_short = false;
        p.charge = 0.0;
        p.input_charge = 0.0;
    }
    for (auto& list : rises) list.clear();
    for (auto& r : rails) {
        r.cap_voltage = initial_output;
        r.output = initial_output;
        r.load_current = r.load_target;
        r.injected = 0.0;
        r.energy_in = 0.0;
        r.energy_out = 0.0;
        r.energy_load = 0.0;
    }
    clear_extremes();
    clear_averages();
}

double Plant::load_current(int rail) const {
    const PlantRail& r = rails[rail];
    // Electronic loads fall back to a resistance at low voltage.
    double v = std::max(0.0, r.output);
    double scale = std::min(1.0, v / r.load_knee);
    return r.load_current * scale;
}

double Plant::rail_current(int rail) const {
    double sum = 0.0;
    for (const auto& p : phases)
        if (p.rail == rail) sum += p.current;
    return sum;
}

void Plant::clear_averages() {
    for (auto& r : rails) {
        r.sum_output = 0.0;
        r.sum_time = 0.0;
    }
}

double Plant::average_output(int rail) const {
    const PlantRail& r = rails[rail];
    return r.sum_time > 0.0 ? r.sum_output / r.sum_time : r.output;
}

void Plant::clear_extremes() {
    for (auto& p : phases) {
        p.min_current = p.current;
        p.max_current = p.current;
        p.max_current_time = time;
    }
    for (auto& r : rails) {
        r.min_output = r.output;
        r.max_output = r.output;
    }
}

double Plant::peak_phase_current(int rail, int* phase) const {
    double peak = -1e9;
    for (size_t k = 0; k < phases.size(); ++k) {
        if (phases[k].rail != rail || phases[k].max_current <= peak) continue;
        peak = phases[k].max_current;
        if (phase) *phase = static_cast<int>(k);
    }
    return peak;
}

void Plant::integrate(double dt) {
    if (dt <= 0.0) return;
    std::vector<double> inflow(rails.size(), 0.0);
    std::vector<double> input_power(rails.size(), 0.0);

    // inductor currents against the output at the segment start
    for (auto& p : phases) {
        const PlantRail& r = rails[p.rail];
        bool high_on = p.mode == StageMode::High || p.high_side_short;
        bool low_on = p.mode == StageMode::Low;
        double i0 = p.current;
        double i1;
        double g_high = 0.0, g_low = 0.0, v_node = 0.0, r_source = 0.0;
        if (high_on || low_on) {
            if (p.mode == StageMode::High) g_high += 1.0 / switch_resistance;
            if (p.high_side_short) g_high += 1.0 / short_resistance;
            g_low = low_on ? 1.0 / switch_resistance : 0.0;
            v_node = vin * g_high / (g_high + g_low);
            r_source = 1.0 / (g_high + g_low);
            double r_path = r_source + p.dcr;
            i1 = i0 + dt * (v_node - r.output - r_path * i0) / p.inductance;
        } else {
            // Tri-state: a body diode carries the current down to zero, or
            // the low-side switch with synchronous diode emulation.
            if (i0 > 0.0 && synchronous_de) {
                i1 = i0 + dt * (-r.output - (switch_resistance + p.dcr) * i0) / p.inductance;
                if (i1 < 0.0) i1 = 0.0;
            } else if (i0 > 0.0) {
                i1 = i0 + dt * (-diode_drop - r.output - p.dcr * i0) / p.inductance;
                if (i1 < 0.0) i1 = 0.0;
            } else if (i0 < 0.0) {
                i1 = i0 + dt * (vin + diode_drop - r.output - p.dcr * i0) / p.inductance;
                if (i1 > 0.0) i1 = 0.0;
            } else {
                i1 = 0.0;
            }
        }
        p.current = i1;
        p.min_current = std::min(p.min_current, i1);
        if (i1 > p.max_current) {
            p.max_current = i1;
            p.max_current_time = time + dt;
        }
        double i_mean = 0.5 * (i0 + i1);
        inflow[p.rail] += i_mean;
        p.charge += i_mean * dt;

        // current drawn from Vin: through the high side, or returned by its body diode
        double i_in = 0.0;
        if (g_high > 0.0)
            i_in = (vin - v_node + r_source * i_mean) * g_high;
        else if (!(high_on || low_on) && i_mean < 0.0)
            i_in = i_mean;
        p.input_charge += i_in * dt;
        input_power[p.rail] += vin * i_in;
    }

    // output capacitor and its ESR
    for (size_t k = 0; k < rails.size(); ++k) {
        PlantRail& r = rails[k];
        if (r.load_slew <= 0.0) {
            r.load_current = r.load_target;
        } else if (r.load_current != r.load_target) {
            double step = r.load_slew * dt;
            double delta = r.load_target - r.load_current;
            r.load_current = std::fabs(delta) <= step ? r.load_target
                                                      : r.load_current + (delta > 0 ? step : -step);
        }
        double net = inflow[k] + r.injected - load_current(static_cast<int>(k));
        double v0 = r.output;
        r.cap_voltage += dt * net / r.capacitance;
        double sum_now = 0.0;
        for (const auto& p : phases)
            if (p.rail == static_cast<int>(k)) sum_now += p.current;
        r.output = r.cap_voltage + r.esr * (sum_now + r.injected - load_current(static_cast<int>(k)));
        r.min_output = std::min(r.min_output, r.output);
        r.max_output = std::max(r.max_output, r.output);
        r.sum_output += 0.5 * (v0 + r.output) * dt;
        r.sum_time += dt;
        double v_mean = 0.5 * (v0 + r.output);
        r.energy_in += input_power[k] * dt;
        r.energy_out += v_mean * inflow[k] * dt;
        r.energy_load += v_mean * load_current(static_cast<int>(k)) * dt;
    }
}

void Plant::advance(double end_time, std::vector<PlantEvent>& events) {
    std::sort(events.begin(), events.end(),
              [](const PlantEvent& a, const PlantEvent& b) { return a.time < b.time; });
    // Steps of at most 0.5 ns keep the explicit update accurate.
    const double max_step = 0.5e-9;
    size_t next = 0;
    while (time < end_time - 1e-15) {
        double stop = end_time;
        while (next < events.size() && events[next].time <= time + 1e-15) {
            apply(events[next]);
            ++next;
        }
        if (next < events.size()) stop = std::min(stop, events[next].time);
        double dt = std::min(max_step, stop - time);
        integrate(dt);
        time = (dt == stop - time) ? stop : time + dt;
    }
    while (next < events.size()) {
        apply(events[next]);
        ++next;
    }
    events.clear();
}

void Plant::apply(const PlantEvent& e) {
    PlantPhase& p = phases[e.phase];
    if (e.mode == StageMode::High && p.mode != StageMode::High) {
        auto& list = rises[e.phase];
        list.push_back({time, p.charge});
        if (list.size() > kRiseHistory) list.erase(list.begin());
    }
    p.mode = e.mode;
}

bool Plant::period_average(int phase, double at, double& amps) const {
    const auto& list = rises[phase];
    for (size_t k = list.size(); k-- > 1;) {
        if (list[k - 1].time <= at && list[k].time > at) {
            amps = (list[k].charge - list[k - 1].charge) / (list[k].time - list[k - 1].time);
            return true;
        }
    }
    return false;
}

Plant::Snapshot Plant::snapshot() const {
    Snapshot s;
    s.time = time;
    for (const auto& p : phases) {
        s.charge.push_back(p.charge);
        s.input_charge.push_back(p.input_charge);
    }
    for (const auto& r : rails) {
        s.energy_in.push_back(r.energy_in);
        s.energy_out.push_back(r.energy_out);
        s.energy_load.push_back(r.energy_load);
    }
    return s;
}

double Plant::mean_current(const Snapshot& a, const Snapshot& b, int phase) {
    double dt = b.time - a.time;
    return dt > 0.0 ? (b.charge[phase] - a.charge[phase]) / dt : 0.0;
}

double Plant::mean_power_in(const Snapshot& a, const Snapshot& b, int rail) {
    double dt = b.time - a.time;
    return dt > 0.0 ? (b.energy_in[rail] - a.energy_in[rail]) / dt : 0.0;
}

double Plant::mean_power_out(const Snapshot& a, const Snapshot& b, int rail) {
    double dt = b.time - a.time;
    return dt > 0.0 ? (b.energy_out[rail] - a.energy_out[rail]) / dt : 0.0;
}

double Plant::mean_power_load(const Snapshot& a, const Snapshot& b, int rail) {
    double dt = b.time - a.time;
    return dt > 0.0 ? (b.energy_load[rail] - a.energy_load[rail]) / dt : 0.0;
}
