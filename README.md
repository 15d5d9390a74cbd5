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

Each feature below has passing unit or top-level tests in `make test`.

* Both builds pass lint (Verilator `-Wall`, slang) and the Yosys elaboration
  checks.
* APB4 registers with shadow copies, commits applied at a sample boundary,
  two coefficient banks per rail with an atomic swap, and PSLVERR on every
  refused access.
* Error front end with calibration, outlier rejection and saturation flags.
* Compensator on one shared MAC, bit-exact to the reference model, with
  anti-windup against the duty ceiling and gain scheduling by phase count.
* Input-voltage feed-forward through a seeded reciprocal.
* Soft-start, soft-stop, margining and pre-bias start with the absolute
  overvoltage check.
* Interleaved PWM with sigma-delta dither and the pulse guard, phase ramp-in
  in diode emulation.
* Rail sequencing with overvoltage trip and release, input undervoltage,
  loss of feedback and overtemperature, each with its own status, capture
  and lost-event count.
* Closed-loop regulation of the small build at 11 of the 12 target 1 points
  (see Measured results).

The load line, current sensing, current balance, nonlinear transient
response, automatic phase add and shed, and telemetry belong to later
releases.

## Building and testing

The tools are expected on PATH from the machine image: Verilator 5.052,
Yosys 0.69 with `read_slang`, slang, Icarus Verilog, g++ and Python 3.11.
The tests also import NumPy and SciPy, which `.ci/run` installs at pinned
versions.

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop,
undriven or multiply driven net, and `make test` runs every unit and
top-level test and prints a summary ending in "N passed, N failed". Outputs
go under `build/` (set `BUILD=dir` to move them). `make help` lists the
targets. CI runs `.ci/run`, which checks the tools, installs the Python
packages and then runs the three targets.

`make synth` synthesizes both builds in the OpenROAD flow scripts (found
through `FLOW_HOME`) and times them at the slow and fast corners before
placement. It is not part of CI.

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

These figures come from `make test` (seed 7). The suite as a whole reported
178 passed and 12 failed, and the failures are listed in
doc/known_issues.rst.

Target 1 on the small build, 12 V input, mean output error against the
setpoint and the range of error ADC codes in steady state:

| setpoint (V) | load (%) | mean error (mV) | codes | verdict |
|---|---|---|---|---|
| 0.50 | 10 | 0.096 | 0 | pass |
| 0.50 | 50 | 0.127 | -1 to 0 | pass |
| 0.50 | 100 | 0.093 | 0 | pass |
| 0.75 | 10 | 0.057 | -1 to 0 | pass |
| 0.75 | 50 | 0.055 | -1 to 0 | pass |
| 0.75 | 100 | 0.154 | -1 to 0 | pass |
| 1.00 | 10 | 0.137 | 0 | pass |
| 1.00 | 50 | 0.136 | 0 | pass |
| 1.00 | 100 | 0.080 | 0 | pass |
| 1.20 | 10 | 0.294 | -1 to 0 | fail, limit cycle |
| 1.20 | 50 | -0.222 | 0 to 1 | pass |
| 1.20 | 100 | -0.230 | 0 to 1 | pass |

On the large build 7 of the 12 points pass. The other five fail with a
limit cycle on rail 1.

The worst latency from an error sample to its on-time record, measured by
the top-level checker over the whole suite, is 22 cycles against the budget
of 24.
