# Loire-VRC

Loire-VRC is a digital controller for multiphase buck regulators. It closes
the voltage loop of one or two rails with up to 16 phases, driving smart power
stages through tri-state PWM outputs with a 5-bit fine-delay code, and takes
its feedback from a windowed 9-bit error ADC. It is written in Verilog-2005
for ASAP7 at a single 400 MHz clock, which is also the PWM counter clock.
Configuration and status use an APB4 slave.

```
 APB4 <------> lvr_reg <------> lvr_tel (telemetry, loop identification)
                  |   committed settings to every unit, status back
                  v
 eadc --> lvr_efe ---> lvr_comp ---> lvr_ff ---> lvr_pwm ---> pwm_level, pwm_drive,
            |            ^             ^   ^        ^  ^      stage_en, fine_code,
            |            |           vadc  |        |  |      istrobe
            |         tel_inj              |     lvr_phm lvr_bal <--+
            +--> lvr_ref ---> dac_code     |                        |
            |      ^ droop from lvr_ff     |     iadc, tadc --> lvr_isn
            |                              |                        |
            +--> lvr_nlt: overlap, blank and per-phase caps to lvr_pwm,
            |    fast add to lvr_phm, hold and hand-back fill to
            |    lvr_comp and lvr_ff, lvr_bal frozen by the hold
            |                              |                        |
            +--> lvr_prot <----------------+------------------------+
                    |       Vin, currents and totals
                    +--> run, shutdown, hold and overcurrent cuts to
                         lvr_ref, lvr_comp, lvr_pwm
```

## Builds

| build | top module | rails | phases | file list |
|---|---|---|---|---|
| small | lvr_small | 1 | 6 | rtl/lvr_small.f |
| large | lvr_large | 2 | 16, each mapped to a rail by PHASE_MAP | rtl/lvr_large.f |

Both wrappers instantiate the same core, `lvr_top`, with the parameters
NUM_RAILS and NUM_PHASES.

## Features of this release

Each feature below is covered by checks, proofs or tests of `make lint elab test formal mutants` that pass.

* Both builds pass lint (Verilator `-Wall`, slang) and the Yosys elaboration
  checks.
* APB4 registers with shadow copies, commits applied at a sample boundary,
  two coefficient banks per rail with an atomic swap, and PSLVERR on every
  refused access.
* Error front end with calibration, outlier rejection and saturation flags.
* Compensator on one shared MAC, bit-exact to the reference model, with
  anti-windup against the duty ceiling and gain scheduling by phase count.
* A second gain set per coefficient bank for discontinuous conduction. With
  diode emulation enabled (PWM_CTRL.DE_EN), lvr_comp_dcm compares each
  rail's filtered per-phase current with half the ripple of its on-time,
  with hysteresis, and the rail runs the discontinuous set while it is
  light (RAIL_STATUS.DCM). Every change of mode, start and hand-back presets
  the integrator and fills the command filter with the command of the
  applied mode, computed by one shared square-root datapath. Continuous
  presets add the path drop of the load, and in diode emulation the end of
  every ramp presets the command for the averaged load estimate of lvr_nlt,
  so the ramp's charging current does not stay in the integrator.
* Input-voltage feed-forward through a seeded reciprocal, after a command
  filter of 1 to 16 records that is filled with the preset command at every
  start.
* Soft-start, soft-stop, margining and pre-bias start with the absolute
  overvoltage check (a sample taken across the start is not judged against
  the tracking window), and the reference's motion fed forward into the
  integrator. Soft-stop ends at zero reference or, at the latest, 256
  sample periods after its slew would have reached zero.
* Interleaved PWM with sigma-delta dither and the pulse guard in one phase
  slice module, phase ramp-in in diode emulation, and command generations
  that keep a period change from mixing two periods.
* Pulse skipping below the minimum on-time from one deficit accumulator per
  rail, deciding at each period start in interleave order, so the average
  on-time equals the command and every pulse is exactly the minimum.
  Every pulse is capped at its rise to the on-time that takes the phase's
  current estimate to the overcurrent limit (a cycle-by-cycle limit), and a
  per-rail capped flag stops the compensator's integrator from winding
  further. At the end of an overlap each pulse in flight ends at the
  on-time of the handback command.
* Current sensing (lvr_isn): per-phase calibration, DCR temperature
  compensation, diode-emulation scaling with the freewheel drop, per-rail
  totals with retirement of phases that stop switching, and the error
  events of the current and temperature ports. Each phase also carries a
  current estimate between samples, updated every clock from its own pin
  state with slopes from PH_IND, Vin, the reference and VF, corrected by
  each sample against the estimate at its strobe, with a rail total of the
  estimates.
* Current balance (lvr_bal): per-phase proportional and integral trims
  towards the rail mean, frozen during ramp-in, re-spacing and changes of
  the active set.
* Protection: phase overcurrent from a predicted peak with cut, skip and a
  consecutive count, total overcurrent, output over- and undervoltage with an
  overvoltage hold that ends on a release sample (a sample saturated below
  the reference included), its time limit or a disable, input undervoltage, loss of feedback and
  overtemperature, each with its own status, capture and lost-event count.
  During an up-slew undervoltage is judged against the slew's starting
  reference plus the window, and during a down-slew overvoltage the same
  way mirrored, until a good sample or an allowance at the minimum board
  slew rate (PROT_SLEW) ends the hold. Input undervoltage and
  overtemperature are judged in every rail state but OFF, so a later low
  input is still recorded after a latch or during a hiccup wait. The
  lvr_prot unit testbench plays every ordered pair and triple of the seven
  classes, in one cycle, one cycle apart and several cycles apart, from
  every state in which the first class can fire.
* Telemetry (lvr_tel): windowed averages, min/max and a snapshot of Vout,
  Iout, Vin, Pout, Pin and every phase current, each sampled at a stated
  cycle of the 128-cycle frame, a 64-bit input energy register, an
  interrupt driven from a flop (its saturation is tested by loading the
  register directly), and loop identification by sine injection
  and four correlators, with the C routine `sw/lvr_lid.c` that turns the
  sums into gain and phase.
* Nonlinear transient response (lvr_nlt): load-step detection from the
  calibrated error's magnitude and the output's own slope, overlap with a
  fast add of every enabled phase on an undershoot, blanking on an
  overshoot, and hand-back at the first sample after the output turns
  (plus NLT_CTRL.LATE samples) with the integrator preset and the command
  filter filled with the command for the load estimate: the estimated
  total less C dVout/dt, with the capacitors' ESR term, from the per-rail
  NLT_COUT register (C and C x ESR). The specification gives the rule for
  the detection thresholds and each board's rated slew rate. Off at reset
  (NLT_CTRL.EN).
* Automatic phase count in lvr_phm: add and shed one phase at a time from
  the filtered rail total with hysteresis, a dwell and minimum and maximum
  counts, ramp-in in diode emulation, and a fast add on an undershoot or on
  the active count's capacity. Shed phases keep their periods running in
  lvr_pwm, so a fast add is a permission change. Off at reset (PHM_AUTO.EN).
* Load line: droop from the filtered rail total in lvr_ff, subtracted from
  the reference before the DAC rounding with hysteresis. Off at reset
  (LL_CTRL.R = 0).
* Closed-loop regulation to target 1 at all 12 points and target 3 on both
  builds, target 1 with the load line on at the same points, target 4 in
  continuous conduction on both builds and in diode emulation on the small
  build, and load steps of the small build's full scale with the transient
  response (see Measured results).

Known failures, the missed area budgets and the load steps that still fail
are listed in doc/known_issues.rst.

## Building and testing

The tools are expected on PATH from the machine image: Verilator 5.052,
Yosys 0.69 with `read_slang`, slang, eqy and SymbiYosys with Yices, Icarus
Verilog, g++ and Python 3.11.
The tests also import NumPy and SciPy, which `.ci/run` installs at pinned
versions.

```
make lint elab test formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop,
undriven or multiply driven net, and `make test` runs every unit and
top-level test and prints a summary ending in "N passed, N failed". Outputs
go under `build/` (set `BUILD=dir` to move them). `make help` lists the
targets. `make formal` runs the SymbiYosys proofs of `formal/` and fails
unless every proof passes (see Measured results). CI runs `.ci/run`, which
checks the tools, installs the Python packages, runs the five targets
above, each on its own so a failing one does not stop the others, and
prints the time of each.

`make test` builds the top-level harness with line and branch coverage and
the cover points, so every test leaves its coverage data, and `make
coverage` merges that data, applies the exclusions of
`dv/coverage/exclusions.txt` and the list of fault orders that the design
cannot produce (`dv/coverage/impossible_orders.txt`), and fails below 90%
of lines or branches, on a missing data file, an unparsed record, an
exclusion that matches no point, or a cover point at zero. It is not part
of CI in this release: the whole suite reaches the 90% figures (see
Measured results), but three cover properties of the checkers are never
hit (see the known issues). CI therefore runs `make test TOP_COVERAGE=`,
which builds the harness without the coverage counters and simulates
about 1.8 times faster. Every top-level test prints its simulated cycles
and CPU time on a `PROFILE` line, from which `scripts/test_order.py`
writes the queue order of `dv/tb/test_order.txt`.

`make pnr` lays out every unit of both builds with the OpenROAD flow, and
`make pnr-report` reads the flow's reports into one table; `make gate`
runs the gate-level checks of the synthesized netlists. Neither is part of
CI.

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
| dv/unit/ | unit testbenches of lvr_comp, lvr_ff, lvr_pwm, lvr_prot and lvr_reg, and a C test of the loop identification routine |
| dv/py/ | SciPy checks of the compensator and of the measured loop response |
| dv/mutants/ | mutant table and waivers |
| dv/coverage/ | coverage exclusions of `make coverage`, each with its reason |
| dv/gate/ | gate-level checks of the synthesized netlists (`make gate`) |
| formal/ | SymbiYosys proofs of `make formal` and their harnesses |
| dv/tests/ | test inputs written for the project (`cases/`) and taken from elsewhere (`fixtures/`), and the list of known failures |
| doc/ | specification (`interface.rst` with `spec/`), design review, design overview and known issues |
| syn/ | Yosys elaboration checks, the OpenROAD flow configuration and constraints of `make synth` and `make pnr`, the layout report reader, and the flow configuration of the lvr_pwm phase slice (`syn/slice/`) |
| sw/ | C register header `lvr_regs.h` and the loop identification routine `lvr_lid.c` |
| scripts/ | test summary, mutant drawing and runs, the coverage report reader, and the generators of the reciprocal seed and sine tables |

## Known issues

See doc/known_issues.rst.

## Measured results

These figures come from runs on the RTL of this release. `.ci/run` (`make
lint elab test formal mutants`, seed 7, the harness built without
coverage) passes on both builds. The unit testbenches all pass (lvr_comp
58, lvr_ff 18, lvr_pwm 58, lvr_prot 85, lvr_reg 8, the loop
identification routine 5). The top-level suites ran 391 tests (195 small,
196 large): 342 passed, and the 49 that failed are the known failures
listed in `dv/tests/known_failures.txt` and grouped by cause in
doc/known_issues.rst, most of them light-load starts in diode emulation on
the large build, the core-rail boards' steps and releases, and slews
faster than a board's rated rate. These counts and the CI times below
come from that `.ci/run`, on a clean clone of commit 8191b9a, whose RTL
and tests are those of this release. Later commits change only
`syn/pnr.mk`, `syn/pnr_pins.tcl` (layout settings, which CI does not run),
README.md and doc/. The run had low priority on 8 cores shared with two
layout runs and a synthesis. The
figures of targets 1, 3 and 4, the continuous loop identification, the
load line, the phase count and coverage were collected on earlier
releases. The same tests pass on this one, and those figures
were not collected again.

**Coverage** (`make coverage` on the data of an earlier release's `.ci/run`
with the harness built with coverage, outside CI): with
the exclusions of `dv/coverage/exclusions.txt` (77 of the line points, 2
of the branch points, each with its reason), the RTL of the small build
has 97.7% of its lines and 93.9% of its branches covered, and the large
build 98.2% and 95.6%. Every cover point of the test plan is hit except
the 207 fault orders the design cannot produce. Three cover properties of
the checkers stay at zero (`c_overrun` of lvr_comp_chk, `c_back_to_back`
of lvr_efe_chk and `c_ton_saturated` of lvr_ff_chk), so the target fails.

**Fault orders** (`make test-prot`, the lvr_prot unit testbench): every
ordered pair (42) and triple (210) of the seven fault classes is played one
cycle apart and two to six cycles apart, and every pair (21) and triple
(35) in one cycle, from every rail state in which the first class can fire,
on both rails of the large configuration and with the responses mixed:
2,312 cases on the small configuration and 4,624 on the large one, each
compared field by field with the reference model (STATUS, FIRST_FAULT,
captures, lost counts, the winning response and the state sequence). Of
the order cover points, exactly the 207 orders listed in
`dv/coverage/impossible_orders.txt` stay at zero, each with the rule that
rules it out (a class never judged in the state that the earlier class
forces one cycle later). At the top, `fault_pair_oc_uv`,
`fault_pair_ot_vin_uv` and `fault_triple_one_cycle` drive two classes in
one cycle and an ordered triple through the plant on both builds, checked
cycle by cycle against the protection model.

**Target 1** (the `target1_*` tests of `test-top-small` and
`test-top-large`): at 12 V input all 12 points pass on both builds with the
reset protection window. The table gives the mean output error against the
setpoint. In every run the error ADC held code 0 in steady state, and no
off-harmonic spectral line of the code reached the limit-cycle threshold of
0.25 LSB.

| setpoint (V) | load (%) | small (mV) | large rail 0 (mV) | large rail 1 (mV) |
|---|---|---|---|---|
| 0.50 | 10 | -0.043 | -0.027 | 0.144 |
| 0.50 | 50 | -0.050 | -0.013 | 0.058 |
| 0.50 | 100 | -0.051 | 0.009 | 0.069 |
| 0.75 | 10 | 0.011 | 0.000 | 0.093 |
| 0.75 | 50 | -0.086 | 0.005 | 0.141 |
| 0.75 | 100 | -0.029 | -0.046 | 0.086 |
| 1.00 | 10 | -0.001 | -0.058 | 0.116 |
| 1.00 | 50 | -0.059 | -0.036 | 0.102 |
| 1.00 | 100 | -0.059 | -0.087 | 0.106 |
| 1.20 | 10 | -0.076 | -0.073 | 0.115 |
| 1.20 | 50 | -0.087 | -0.056 | 0.082 |
| 1.20 | 100 | -0.076 | -0.099 | 0.147 |

**Target 2** (`make test-comp`): lvr_comp matches the C++ reference model
bit for bit in every test, and the worst deviation from a double-precision
SciPy model of the same coefficients, unsaturated and with the pole at its
limit, is 0.506 output LSB against the 1 LSB of the target.

**Target 3** (the `target3_*` tests): with +10% and -10% DCR on the phases
in three fixed patterns per build, at 10% and 100% load, every phase current
is within 2% of per-phase full scale of the rail mean well inside 200 us.
The table gives the imbalance before balancing, the time to get inside 2%
once balancing runs, and the worst deviation from 200 us on, in percent of
per-phase full scale.

| build, rail | load (%) | before | settled | worst after 200 us |
|---|---|---|---|---|
| small | 10 | up to 0.58 | at once | 0.051 |
| small | 100 | up to 5.42 | 15 to 18 us | 0.218 |
| large, rail 0 | 10 | up to 0.38 | at once | 0.022 |
| large, rail 0 | 100 | up to 3.68 | 6 to 10 us | 0.116 |
| large, rail 1 | 10 | up to 0.48 | at once | 0.095 |
| large, rail 1 | 100 | up to 4.84 | 11 to 18 us | 0.334 |

**Target 4** (the `tel_t4_*` tests): current and power telemetry against
the plant's true values, in percent of the full scale that the telemetry
specification defines. In continuous conduction every point passes on both
builds (0.5, 0.75, 1.0 and 1.2 V, 20 to 100% load, 10, 12 and 14 V input):
the worst error is 0.137% on the small build and 0.220% on the large one,
against 0.5%. In diode emulation at 2% load both builds pass with the
body diode, and the small build also with synchronous diode emulation. At
1% load, and on the large build with synchronous diode emulation, a rail
latches on overvoltage before the window (known failures).

**Loop identification** (`tel_lid_loop` and `tel_lid_loop_rail1`, measured
at five frequencies around crossover and checked with SciPy against the
loop computed from the plant, the coefficients and the loop's delays):

| rail | crossover, measured | crossover, theory | phase margin, measured | phase margin, theory |
|---|---|---|---|---|
| small | 45.97 kHz | 46.52 kHz | 56.4 degrees | 53.6 degrees |
| large rail 0 | 41.27 kHz | 42.07 kHz | 55.0 degrees | 53.3 degrees |
| large rail 1 | 31.08 kHz | 31.42 kHz | 54.7 degrees | 52.0 degrees |

In discontinuous conduction (`light_lid_dcm`, 2% load with diode
emulation and the body diode) the small build measures a crossover of
8519 Hz with 57.6 degrees of phase margin, against 8571 Hz and 57.7
degrees from the SciPy model of the stage in discontinuous conduction,
and its three points lie within 0.2 dB and 0.04 degrees of that model. On
the large build rail 0 trips overvoltage in the diode-emulation bring-up,
so rail 1 is not measured (a known failure).

**Load line** (the `ll_target1_*` and `ll_review_case` tests): the target 1
points with LL_CTRL.R set so that the droop falls between DAC steps (0.15
to 0.49 mV past a 0.5 mV step). On both builds the mean output is within
0.345 mV of setpoint minus the plant's current times R_LL against 0.5 mV,
the error ADC holds code 0, and `ff_droop` follows its rule from the
totals. In the review's case (0.1 mOhm at 313.7 A on large rail 0, droop
31.363 mV) the DAC code holds and the mean error is -0.145 mV.

**Transient response** (`nlt_step_v*` on the harness boards and
`nlt_core_step_v*` on the core-rail boards, NLT_CTRL.EN set, thresholds by
the specification's rule, NLT_RPATH, PH_IND and NLT_COUT with its ESR term
programmed for the board). The step up is 15 A to 150 A on the small
build and 150 A to 600 A on large rail 0. With NLT_CTRL.EN clear every one
of these steps trips undervoltage. The last two columns give the distance
from the final value at the last hand-back and the largest after it; a
step is bumpless when the second exceeds the first by at most 1 mV.

| test | board | Vout | peak deviation | recovery | last hand-back, after | result |
|---|---|---|---|---|---|---|
| `nlt_step_v0600` | small, 1.5 mF | 0.60 V | 31.17 mV | 32.5 us | 23.50, 23.51 mV | bumpless |
| `nlt_step_v0750` | small, 1.5 mF | 0.75 V | 31.34 mV | 37.0 us | 22.25, 25.58 mV | not bumpless |
| `nlt_step_v1000` | small, 1.5 mF | 1.00 V | 31.27 mV | 43.4 us | 21.98, 21.98 mV | bumpless |
| `nlt_step_v0600` | large rail 0, 6 mF | 0.60 V | 29.06 mV | 54.2 us | 28.61, 28.61 mV | bumpless |
| `nlt_step_v0750` | large rail 0, 6 mF | 0.75 V | 26.89 mV | 53.5 us | 26.62, 26.62 mV | bumpless |
| `nlt_step_v1000` | large rail 0, 6 mF | 1.00 V | 24.38 mV | 25.1 us | 23.56, 23.56 mV | bumpless |
| `nlt_core_step_v0600` | small core, 8 mF | 0.60 V | 37.00 mV | 211.1 us | 22.95, 37.51 mV | not bumpless |
| `nlt_core_step_v0750` | small core, 8 mF | 0.75 V | 42.67 mV | 226.0 us | 22.59, 43.21 mV | not bumpless |
| `nlt_core_step_v1000` | small core, 8 mF | 1.00 V | 35.02 mV | 243.6 us | 22.52, 36.12 mV | not bumpless |
| `nlt_core_step_v0600` | large core, 40 mF | 0.60 V | | | | overvoltage trip |
| `nlt_core_step_v0750` | large core, 40 mF | 0.75 V | | | | undervoltage trip |
| `nlt_core_step_v1000` | large core, 40 mF | 1.00 V | 28.17 mV | 315.9 us | 21.66, 21.66 mV | bumpless, 21 events |

The full-step releases cannot stay inside the 50 mV window on the harness
boards with any controller; those tests print the bound the board forces
and check the overvoltage trip and capture that the specification gives
beyond the rating. The core boards' releases, within their rating, trip
overvoltage after the blank, and their steps up hand back at the output's
turn while the inductors still carry less than the load; these are known
failures with their figures.

**Phase count** (the `phm_*` tests): the automatic count follows the
filtered current at every plateau exactly as the rule predicts (small: 1,
3, 6, 3 and 1 phases with 5 adds and 10 sheds), added phases ramp in with
no negative plant current, and totals and telemetry stay within 0.026% of
full scale of the plant across shed and re-add. A fast add on capacity
from one phase lets the output rise 10.6 mV (small) and 12.8 mV (large
rail 0) and trips nothing.

**Mutants** (`make mutants`, in CI): the 30 rows of the table (M01 to
M32 without M03 and M30), deliberate test bugs, each planted on a copy of
the tree at the statement it was drawn on, followed through the file's
history. M30 left the table with lvr_nlt_cap, whose overlap cap the cap
on every pulse replaced, and M32 was drawn from lvr_nlt to top up its
share. Each row runs against the tests it names, and a named test must pass
on the unmutated design; a test's own cycle watchdog, not the wall clock,
decides a kill. In the `.ci/run` at 8191b9a 25 rows were killed and M04,
M14, M23, M24 and M25 were proved equivalent by eqy. M31 (the sign of a partial
product of the fill's path drop) is killed by `nlt_fill_arithmetic`, so no
row is waived. M22 (diode emulation kept through a soft-stop) names
`light_softstop_light`, which catches it, because
`softstop_forced_conduction`, which catches it too, is a known failure.

**CI time**: lint 8 s, elab 9 s, test 3,156 s, formal 162 s and mutants
883 s, 4,235 s in all, at low priority beside the layout runs. The run
before this release's RTL change, with one layout run beside it, took
1,802 s. The
coverage run is outside CI (see the known issues).

**Formal proofs** (`make formal`, in CI): SymbiYosys proves five
properties of the units at small sizes. Each is also a concurrent assertion
of the unit's bound checker, so every simulation checks it too.

| proof | unit and size | what is proved | engine, depth |
|---|---|---|---|
| `prot_log` | lvr_prot_log | first event captured per class, set beats a clear in the same cycle, per-bit clear, lost count increments and saturates | k-induction, unbounded |
| `reg_apb` | lvr_reg, 2 rails, 2 phases | PREADY low exactly in reset, PSLVERR and writes only in an access phase, writes and refused reads return zero, partial writes refused | k-induction, unbounded |
| `comp_bank` | lvr_comp, 2 rails, 2 phases | every pass of a sample reads the context of its boundary, which is one set of one bank | k-induction at 20, unbounded |
| `pwm_guard` | lvr_pwm_guard, reduced widths | minimum on-time and off-time on the pin edges with the fine code, a pulse at a period start falls at the next edge, no rise without permission or on a faulted phase | PDR, unbounded |
| `pwm_duty` | lvr_pwm_guard, reduced widths | on-time within each period at most its duty limit | BMC, 20 cycles |

**Timing and area** (`make synth`, outside CI, before placement,
doc/timing.rst): on the RTL of a607209, that of this release, the small
build synthesizes flat to 188,441 cells (`make synth-flat-small`), with
+358.1 ps of setup slack at the slow corner and +27.0 ps of hold slack at
the fast one. The large build synthesizes flat with ABC's area script to
359,748 cells (`make synth-flat-large`), with +526.8 ps of setup and
+27.0 ps of hold slack. No path fails in either.

**Layout** (`make pnr`, outside CI): both builds are past 40,000 cells, so
`make pnr` takes each of the 13 units of each build as a run of its own in
the stock OpenROAD flow on ASAP7 at 2.5 ns, slow (WC) and fast (BC)
corners, from one `syn/config.mk` and one SDC. A unit's inputs get 40% of
the cycle and its outputs 60%, so a path between two units gets one period
in total, and the ports of lvr_small and lvr_large keep 40% each. lvr_pwm
of the large build runs at 6 phases on 2 rails, because at 16 phases it is
80,984 cells. Hold between separately built clock trees is not checked by
the unit runs, nor is recovery of the synchronized reset. lvr_isn of the large build runs at 9 phases on 2 rails, because at 16 phases
its detailed routing needs more memory than the machine has. lvr_reg of
the large build keeps its size on a die at 22% utilization with its pins
spread over two layer pairs and four edges (`syn/pnr.mk`). `make pnr` goes
on past a failing run and fails at the end if any run failed. `make
pnr-report` reads the flow's reports. Twenty-three runs pass, at the
commits given below, whose unit RTL is that of this release. `make
pnr-large-isn` and `make pnr-large-reg` have no result: their detailed
routing needed more memory than was free beside the other jobs, and
`make pnr-small-isn` was not run again after lvr_isn_est changed; all
three are listed in the known issues:

| target | cells | area (um2) | WC setup (ps) | BC setup (ps) | WC hold (ps) | BC hold (ps) | DRC | commit |
|---|---|---|---|---|---|---|---|---|
| `make pnr-small-efe` | 2,746 | 299.9 | +517.2 | +878.9 | +14.8 | +28.1 | 0 | a1c048b |
| `make pnr-small-ref` | 3,354 | 368.5 | +366.9 | +779.1 | +8.4 | +21.4 | 0 | 808f5c5 |
| `make pnr-small-phm` | 9,687 | 1,166.4 | +296.5 | +804.8 | +15.7 | +18.3 | 0 | 808f5c5 |
| `make pnr-small-prot` | 13,235 | 1,582.6 | +429.0 | +787.2 | +20.5 | +20.5 | 0 | b9fad9e |
| `make pnr-small-bal` | 14,937 | 1,851.5 | +617.1 | +827.2 | +43.2 | +19.6 | 0 | 808f5c5 |
| `make pnr-small-comp` | 15,993 | 1,907.7 | +191.1 | +763.4 | +29.6 | +23.0 | 0 | 2609922 |
| `make pnr-small-comp_dcm` | 16,983 | 2,067.6 | +294.8 | +819.7 | +45.2 | +23.3 | 0 | 20fc6ff |
| `make pnr-small-ff` | 18,467 | 2,226.1 | +91.1 | +798.1 | +41.3 | +28.8 | 0 | 4324726 |
| `make pnr-small-tel` | 19,351 | 2,482.8 | +340.8 | +810.3 | +39.0 | +25.9 | 0 | 01282ac |
| `make pnr-small-reg` | 23,227 | 2,696.2 | +72.8 | +160.5 | +42.5 | +25.9 | 0 | 808f5c5 |
| `make pnr-small-nlt` | 25,244 | 2,989.1 | +452.5 | +812.2 | +55.8 | +22.8 | 0 | a607209 |
| `make pnr-small-pwm` | 32,131 | 3,675.8 | +35.2 | +735.6 | +52.1 | +21.0 | 0 | 01282ac |
| `make pnr-large-efe` | 2,923 | 323.7 | +505.3 | +872.0 | +14.0 | +32.3 | 0 | a1c048b |
| `make pnr-large-ref` | 3,448 | 380.8 | +428.6 | +798.7 | +9.7 | +25.9 | 0 | 808f5c5 |
| `make pnr-large-prot` | 19,287 | 2,277.2 | +294.0 | +771.8 | +34.4 | +22.0 | 0 | b9fad9e |
| `make pnr-large-phm` | 20,288 | 2,392.6 | +111.4 | +737.5 | +39.5 | +18.6 | 0 | 808f5c5 |
| `make pnr-large-bal` | 22,966 | 2,938.8 | +186.1 | +819.0 | +52.4 | +21.6 | 0 | 01282ac |
| `make pnr-large-comp` | 23,762 | 2,746.6 | +355.7 | +769.1 | +41.4 | +21.5 | 0 | 01282ac |
| `make pnr-large-ff` | 25,409 | 3,031.1 | +46.9 | +776.6 | +59.9 | +31.0 | 0 | 4324726 |
| `make pnr-large-comp_dcm` | 25,762 | 3,070.5 | +333.6 | +811.6 | +50.8 | +23.9 | 0 | 20fc6ff |
| `make pnr-large-tel` | 34,286 | 4,396.1 | +340.3 | +771.5 | +52.3 | +20.8 | 0 | 01282ac |
| `make pnr-large-pwm` | 37,701 | 4,249.4 | +24.0 | +724.6 | +55.8 | +21.5 | 0 | e4214c1 |
| `make pnr-large-nlt` | 51,396 | 6,026.3 | +103.6 | +759.4 | +49.2 | +20.7 | 0 | a607209 |

Every net of these runs is routed. None of them needed an ECO or a metal
change, so the tree holds no such script.

**Gate level** (`make gate`, outside CI): started from X in Icarus, the
synthesized flat netlists of both builds leave reset with every control
output known (`make gate-x-small` on the RTL of a607209, `make gate-x-large` on that
of b9fad9e, not run again since). The harness test on a netlist (`make gate-top-small`,
whose build was stopped during its C++ compile) has no result.

The worst latency from an error sample to its on-time record, measured by
the top-level checker, is 22 cycles against the budget of 24, at every
relative arrival of the two rails' samples (`relative_arrivals`).
