#include "plant.h"

#include <algorithm>
#include <cmath>

void Plant::configure(int num_rails, int num_phases) {
    phases.assign(num_phases, PlantPhase());
    rails.assign(num_rails, PlantRail());
}

void Plant::reset_state(double initial_output) {
    for (auto& p : phases) {
        p.current = 0.0;
        p.mode = StageMode::Off;
        p.high_side_short = false;
    }
    for (auto& r : rails) {
        r.cap_voltage = initial_output;
        r.output = initial_output;
        r.load_current = r.load_target;
        r.injected = 0.0;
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
    }
    for (auto& r : rails) {
        r.min_output = r.output;
        r.max_output = r.output;
    }
}

void Plant::integrate(double dt) {
    if (dt <= 0.0) return;
    std::vector<double> inflow(rails.size(), 0.0);

    // inductor currents against the output at the segment start
    for (auto& p : phases) {
        const PlantRail& r = rails[p.rail];
        bool high_on = p.mode == StageMode::High || p.high_side_short;
        bool low_on = p.mode == StageMode::Low;
        double i0 = p.current;
        double i1;
        if (high_on || low_on) {
            double g_high = 0.0;
            if (p.mode == StageMode::High) g_high += 1.0 / switch_resistance;
            if (p.high_side_short) g_high += 1.0 / short_resistance;
            double g_low = low_on ? 1.0 / switch_resistance : 0.0;
            double v_node = vin * g_high / (g_high + g_low);
            double r_path = 1.0 / (g_high + g_low) + p.dcr;
            i1 = i0 + dt * (v_node - r.output - r_path * i0) / p.inductance;
        } else {
            // Tri-state: a body diode carries the current down to zero.
            if (i0 > 0.0) {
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
        p.max_current = std::max(p.max_current, i1);
        inflow[p.rail] += 0.5 * (i0 + i1);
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
            phases[events[next].phase].mode = events[next].mode;
            ++next;
        }
        if (next < events.size()) stop = std::min(stop, events[next].time);
        double dt = std::min(max_step, stop - time);
        integrate(dt);
        time = (dt == stop - time) ? stop : time + dt;
    }
    while (next < events.size()) {
        phases[events[next].phase].mode = events[next].mode;
        ++next;
    }
    events.clear();
}
