// Power stage, inductor and output filter of each rail
#pragma once
#include <cstddef>
#include <cstdint>
#include <vector>

enum class StageMode { Off, High, Low };

struct PlantPhase {
    int rail = 0;
    double inductance = 150e-9;
    double dcr = 0.5e-3;
    double current = 0.0;
    double min_current = 0.0;
    double max_current = 0.0;
    double max_current_time = 0.0;   // when max_current was reached, s
    bool high_side_short = false;
    StageMode mode = StageMode::Off;
    // integrals since reset: charge through the inductor and from Vin, C
    double charge = 0.0;
    double input_charge = 0.0;
};

// Cumulative charge of a phase at one of its rising edges
struct PlantRise {
    double time;
    double charge;
};

struct PlantRail {
    double capacitance = 1.5e-3;
    double esr = 0.1e-3;
    double cap_voltage = 0.0;
    double load_current = 0.0;
    double load_target = 0.0;
    double load_slew = 0.0;  // A/s towards the target; 0 steps at once
    double injected = 0.0;   // current forced into the output from outside, A
    double load_knee = 0.3;
    double output = 0.0;
    double min_output = 0.0;
    double max_output = 0.0;
    // running average of the output for the measurement windows
    double sum_output = 0.0;
    double sum_time = 0.0;
    // energy integrals since reset, J: from Vin, out of the phases, into the load
    double energy_in = 0.0;
    double energy_out = 0.0;
    double energy_load = 0.0;
};

struct PlantEvent {
    double time;
    int phase;
    StageMode mode;
};

class Plant {
public:
    double vin = 12.0;
    double switch_resistance = 1.0e-3;
    double short_resistance = 5.0e-3;
    double diode_drop = 0.6;
    // Stages with synchronous diode emulation freewheel through the low-side
    // switch in the off state and open it at zero current.
    bool synchronous_de = false;
    double time = 0.0;
    std::vector<PlantPhase> phases;
    std::vector<PlantRail> rails;

    void configure(int num_rails, int num_phases);
    void reset_state(double initial_output);
    void set_phase_rail(int phase, int rail) { phases[phase].rail = rail; }
    // advance to end_time, applying the mode changes at their own times
    void advance(double end_time, std::vector<PlantEvent>& events);
    double rail_current(int rail) const;
    double load_current(int rail) const;
    void clear_averages();
    double average_output(int rail) const;
    void clear_extremes();
    // peak inductor current of the rail's phases since clear_extremes
    double peak_phase_current(int rail, int* phase = nullptr) const;

    // Period averages: charge at each rise of each phase, newest last
    std::vector<std::vector<PlantRise>> rises;
    static constexpr size_t kRiseHistory = 256;
    // Average current of the phase from the rise at or before `time` to the
    // next rise; false when that period is not complete yet
    bool period_average(int phase, double time, double& amps) const;
    // Snapshot of the integrals for windowed averages
    struct Snapshot {
        double time = 0.0;
        std::vector<double> charge, input_charge;
        std::vector<double> energy_in, energy_out, energy_load;
    };
    Snapshot snapshot() const;
    // Mean phase current and rail powers between two snapshots
    static double mean_current(const Snapshot& a, const Snapshot& b, int phase);
    static double mean_power_in(const Snapshot& a, const Snapshot& b, int rail);
    static double mean_power_out(const Snapshot& a, const Snapshot& b, int rail);
    static double mean_power_load(const Snapshot& a, const Snapshot& b, int rail);

private:
    void integrate(double dt);
    void apply(const PlantEvent& e);
};
