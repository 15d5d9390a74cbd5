// Shared test setup: board parameters, bring-up and measurement helpers
#pragma once
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "scoreboard.h"
#include "lvr_regs.h"

struct RailBoard {
    int phases = 6;
    double inductance = 150e-9;
    double dcr = 0.5e-3;
    double capacitance = 1.5e-3;
    double esr = 0.1e-3;
    double full_load = 150.0;
    std::string coef_name;
};

struct Coefficients {
    int32_t kp = 0, ki = 0, kd = 0;
    uint32_t pole = 0;
    int32_t kp_dcm = 0, ki_dcm = 0, kd_dcm = 0;  // discontinuous-conduction set
    double crossover_hz = 0.0;  // of the design, from the coefficient file
};

struct TestResult {
    std::string name;
    bool pass = true;
    std::string reason;
};

class TestEnv {
public:
    TestEnv(const std::string& build, uint32_t seed, const std::string& coef_file);

    Harness h;
    Scoreboard sb;
    std::string build;
    uint32_t seed;
    RailBoard board[kRails];
    Coefficients coef[kRails];
    std::map<std::string, Coefficients> coef_sets;  // every row of the coefficient file
    std::vector<TestResult> results;
    std::string prefix;
    double start_load = -1.0;                // load fraction during soft-start; negative picks by setpoint
    uint64_t reset_cycle = 0;                // end of the latest reset_all; pulse records start here

    // register access through the header
    uint32_t read(uint32_t addr);
    bool write(uint32_t addr, uint32_t data);
    ApbResult write_raw(uint32_t addr, uint32_t data, unsigned strb = 0xF);
    uint32_t rail_read(int rail, uint32_t offset) { return read(rail_addr(rail, offset)); }
    bool rail_write(int rail, uint32_t offset, uint32_t data) {
        return write(rail_addr(rail, offset), data);
    }
    static uint32_t rail_addr(int rail, uint32_t offset);
    static uint32_t bank_addr(int rail, int bank, uint32_t offset);
    static uint32_t phase_addr(int phase, uint32_t offset);

    // Accelerator core rail of the build, with the output capacitance that
    // keeps a full-load release inside the OV window (see the harness document)
    static RailBoard core_board();
    // puts the core board on the rail with its own coefficients; before reset_all
    bool use_core_board(int rail);

    // bring-up
    // rst_n low for `reset_edges` clock edges; at power-up these are the first edges
    void reset_all(double initial_output = 0.0, int reset_edges = 4);
    void map_phases();          // board split of the phases between rails
    bool set_phase_map(uint32_t map);  // PHASE_MAP and the plant's wiring together
    bool load_coefficients(int rail);
    bool commit(int rail, uint64_t limit = 2000);
    bool configure_rail(int rail, double setpoint, uint32_t ss_slew = 0x800);
    // NLT_COUT of the board's output capacitors, committed with the next commit
    bool set_output_capacitance(int rail);
    bool enable_rail(int rail, bool on);
    bool wait_state(int rail, int state, uint64_t limit);
    // Start at a light load, then ramp each rail's load at `amps_per_us`.
    // The linear loop follows 1 A/us inside the default protection window;
    // faster load changes need the transient response of a later release.
    bool start_rails(double setpoint, double load_fraction, uint32_t ss_slew = 0x40,
                     double amps_per_us = 1.0);
    void set_load(int rail, double fraction, double amps_per_us = 0.0);
    double default_start_load(double setpoint) const;
    bool wait_load();
    uint32_t setpoint_code(double volts) const;

    // measurement
    struct Window {
        double mean = 0.0;
        double min = 0.0, max = 0.0;
        int code_min = 0, code_max = 0;
        uint32_t dac_min = 0, dac_max = 0;
        double spectrum_peak = 0.0;   // largest line of the code off the switching harmonics, LSB
        double ripple_peak = 0.0;     // largest line on a switching harmonic, LSB
        double u_span = 0.0;
        double mean_command = 0.0;   // latched command of the predicted pulses, 1/512 cycle
        double mean_applied = 0.0;   // their applied on-time, 1/512 cycle
        uint64_t samples = 0;
    };
    Window measure(int rail, uint64_t cycles);

    // Figures of one rail's output around a load step, from the harness's
    // output trace. Indices count cycles from the start of the trace.
    struct StepFigures {
        double before = 0.0;          // mean output over the window before the step, V
        double final = 0.0;           // settled mean at the end of the trace, V
        double peak_deviation = 0.0;  // largest |v - before| after the step, V
        double recovery_us = -1.0;    // step to the last exit from final +/- 1 mV
        double handback_mv = 0.0;     // |v - final| at the hand-back with the least margin
        double after_mv = 0.0;        // largest |v - final| after that hand-back
        double margin_mv = 0.0;       // least (handback + 1 mV) - after over the hand-backs
        int handbacks = 0;
        bool bumpless = true;
    };
    // The bumpless criterion: after each hand-back the output never departs
    // further from its final value than it was at the hand-back, plus 1 mV.
    static StepFigures step_figures(const std::vector<float>& trace, size_t step, size_t before_cycles,
                                    size_t final_cycles, const std::vector<size_t>& handbacks);

    // verdicts
    void report(const std::string& test, bool pass, const std::string& reason);
    bool invariants_ok(std::string& reason);
    void print_figure(const std::string& test, const std::string& text);
};

using TestFunction = std::function<void(TestEnv&)>;
std::map<std::string, TestFunction>& test_registry();

struct TestRegistrar {
    TestRegistrar(const std::string& name, TestFunction f) { test_registry()[name] = f; }
};

#define LVR_TEST(name)                                         \
    static void test_##name(TestEnv& env);                     \
    static TestRegistrar registrar_##name(#name, test_##name); \
    static void test_##name(TestEnv& env)
