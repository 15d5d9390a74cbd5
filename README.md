# Loire-VRC

Loire-VRC is a digital controller for multiphase buck regulators. It closes
the voltage loop of one or two rails with up to 16 phases, driving smart power
stages through tri-state PWM outputs with a 5-bit fine-delay code, and takes
its feedback from a windowed 9-bit error ADC. It is written in Verilog-2005
for ASAP7 at a single 400 MHz clock, which is also the PWM counter clock.
Configuration and status use an APB4 slave.

```
 APB4 <------> lvr_reg ------> irq
                  |   committed settings to every unit, status back
                  v
 eadc --> lvr_efe ---> lvr_comp ---> lvr_ff ---> lvr_pwm ---> pwm_level, pwm_drive,
            |                          ^            ^         stage_en, fine_code,
            |                        vadc           |         istrobe
            |                                    lvr_phm
            +--> lvr_ref ---> dac_code
            |
            +--> lvr_prot <--- tadc, Vin from lvr_ff
                    |
                    +--> run, shutdown and hold to lvr_ref, lvr_comp, lvr_pwm
```

## Builds

| build | top module | rails | phases | file list |
|---|---|---|---|---|
| small | lvr_small | 1 | 6 | rtl/lvr_small.f |
| large | lvr_large | 2 | 16, each mapped to a rail by PHASE_MAP | rtl/lvr_large.f |

Both wrappers instantiate the same core, `lvr_top`, with the parameters
NUM_RAILS and NUM_PHASES.

## Features of this release

Each feature below is covered by checks or tests of `make lint elab test mutants` that pass.

* Both builds pass lint (Verilator `-Wall`, slang) and the Yosys elaboration
  checks.
* APB4 registers with shadow copies, commits applied at a sample boundary,
  two coefficient banks per rail with an atomic swap, and PSLVERR on every
  refused access.
* Error front end with calibration, outlier rejection and saturation flags.
* Compensator on one shared MAC, bit-exact to the reference model, with
  anti-windup against the duty ceiling and gain scheduling by phase count.
* Input-voltage feed-forward through a seeded reciprocal, fed with the
  mean of the rail's last 16 commands.
* Soft-start, soft-stop, margining and pre-bias start with the absolute
  overvoltage check.
* Interleaved PWM with sigma-delta dither and the pulse guard, phase ramp-in
  in diode emulation.
* Rail sequencing with overvoltage trip and release, input undervoltage,
  loss of feedback and overtemperature, each with its own status, capture
  and lost-event count.
* Closed-loop regulation to target 1 at all 12 points on both builds (see
  Measured results).

The load line, current sensing, current balance, nonlinear transient
response, automatic phase add and shed, and telemetry belong to later
releases.

## Building and testing

The tools are expected on PATH from the machine image: Verilator 5.052,
Yosys 0.69 with `read_slang`, slang, eqy and SymbiYosys with Yices, Icarus
Verilog, g++ and Python 3.11.
The tests also import NumPy and SciPy, which `.ci/run` installs at pinned
versions.

```
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop,
undriven or multiply driven net, and `make test` runs every unit and
top-level test and prints a summary ending in "N passed, N failed". Outputs
go under `build/` (set `BUILD=dir` to move them). `make help` lists the
targets. CI runs `.ci/run`, which checks the tools, installs the Python
packages and then runs the four targets.

`make synth` synthesizes both builds in the OpenROAD flow scripts (found
through `FLOW_HOME`) and times them at the slow and fast corners before
placement. It is not part of CI. `make mutants` applies each one-line RTL
fault of `dv/mutants/table.tsv`, deliberate test bugs drawn once per unit,
to a copy of the tree and runs the tests that should catch it. A mutant is
caught when a test that passes on the unmutated design fails. A survivor
listed in `dv/mutants/equivalent.tsv` passes only if eqy proves it equal to
the original unit.

## Repository layout

| path | contents |
|---|---|
| rtl/ | RTL, one module per file, with the build file lists `lvr_small.f` and `lvr_large.f` |
| rtl/include/ | shared widths, configuration fields, states and register offsets |
| rtl/flist/ | file lists per group of units, collected by `rtl/lvr_core.f` |
| dv/sva/ | SystemVerilog checkers bound to each unit, listed in `dv/sva/sva.f` |
| dv/model/ | transaction-level C++ reference model |
| dv/tb/ | closed-loop top-level testbench and its test list |
| dv/unit/ | unit testbenches of lvr_comp, lvr_ff, lvr_pwm and lvr_prot |
| dv/py/ | SciPy check of the compensator |
| dv/mutants/ | mutant table and waivers |
| dv/tests/ | test inputs written for the project (`cases/`) and taken from elsewhere (`fixtures/`), and the list of known failures |
| doc/ | specification (`interface.rst` with `spec/`), design review, design overview and known issues |
| syn/ | Yosys elaboration checks, and the OpenROAD flow configuration, constraints and timing reports of `make synth` |
| sw/ | C register header `lvr_regs.h` |
| scripts/ | test summary, mutant drawing and the reciprocal seed generator |

## Known issues

See doc/known_issues.rst.

## Measured results

These figures come from one run of `.ci/run` (`make lint elab test mutants`,
seed 7) on a clean clone. `make test` reported 194 passed and 0 failed, with
two known failures listed in `dv/tests/known_failures.txt`: the
`downslew_light_load_de` test of each build (see doc/known_issues.rst).

**Target 1** (`make test`, the `target1_*` tests of `test-top-small` and
`test-top-large`): at 12 V input all 12 points pass on both builds. The table
gives the mean output error against the setpoint. In every run the error ADC
held code 0 in steady state, and no off-harmonic spectral line of the code
reached the limit-cycle threshold of 0.25 LSB.

| setpoint (V) | load (%) | small (mV) | large rail 0 (mV) | large rail 1 (mV) |
|---|---|---|---|---|
| 0.50 | 10 | -0.135 | 0.104 | 0.140 |
| 0.50 | 50 | -0.080 | 0.121 | -0.032 |
| 0.50 | 100 | -0.079 | 0.082 | 0.105 |
| 0.75 | 10 | -0.116 | -0.045 | 0.024 |
| 0.75 | 50 | -0.061 | 0.086 | -0.040 |
| 0.75 | 100 | -0.004 | 0.102 | 0.113 |
| 1.00 | 10 | 0.021 | -0.023 | 0.036 |
| 1.00 | 50 | -0.099 | 0.102 | -0.020 |
| 1.00 | 100 | -0.041 | 0.121 | 0.077 |
| 1.20 | 10 | 0.002 | 0.015 | -0.038 |
| 1.20 | 50 | -0.061 | 0.088 | -0.051 |
| 1.20 | 100 | -0.118 | 0.104 | 0.050 |

**Target 2** (`make test-comp`): lvr_comp matches the C++ reference model
bit for bit in every test, and the worst deviation from a double-precision
SciPy model of the same coefficients, unsaturated and with the pole at its
limit, is 0.506 output LSB against the 1 LSB of the target.

Targets 3 and 4 need units of a later release and were not measured.

**Mutants** (`make mutants`): 24 of the 30 rows are drawn. 19 are caught by
the tests of their target and 5 are proved equivalent to the original unit
by eqy. The other 6 rows wait for units that are not built yet.

**Timing** (`make synth`, outside CI, before placement): see
doc/timing.rst. No path fails at either corner. The worst setup slack at
the slow corner is +766.3 ps on the large build (143,505 cells) and +861.3 ps
on the small one (70,324 cells).

The worst latency from an error sample to its on-time record, measured by
the top-level checker over the whole suite, is 22 cycles against the budget
of 24.
