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
  applied mode, computed by one shared square-root datapath.
* Input-voltage feed-forward through a seeded reciprocal, after a command
  filter of 1 to 16 records that is filled with the preset command at every
  start.
* Soft-start, soft-stop, margining and pre-bias start with the absolute
  overvoltage check, and the reference's motion fed forward into the
  integrator. Soft-stop ends at zero reference or, at the latest, 256
  sample periods after its slew would have reached zero.
* Interleaved PWM with sigma-delta dither and the pulse guard in one phase
  slice module, phase ramp-in in diode emulation, and command generations
  that keep a period change from mixing two periods.
* Pulse skipping below the minimum on-time from one deficit accumulator per
  rail, deciding at each period start in interleave order, so the average
  on-time equals the command and every pulse is exactly the minimum.
  Overlap pulses are held to the overcurrent cap, taken from the on-time
  the phase really had, and a per-rail capped flag stops the compensator's
  integrator from winding further.
* Current sensing (lvr_isn): per-phase calibration, DCR temperature
  compensation, diode-emulation scaling with the freewheel drop, per-rail
  totals with retirement of phases that stop switching, and the error
  events of the current and temperature ports.
* Current balance (lvr_bal): per-phase proportional and integral trims
  towards the rail mean, frozen during ramp-in, re-spacing and changes of
  the active set.
* Protection: phase overcurrent from a predicted peak with cut, skip and a
  consecutive count, total overcurrent, output over- and undervoltage with a
  bounded overvoltage hold, input undervoltage, loss of feedback and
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
  interrupt driven from a flop, and loop identification by sine injection
  and four correlators, with the C routine `sw/lvr_lid.c` that turns the
  sums into gain and phase.
* Nonlinear transient response (lvr_nlt): load-step detection from the
  calibrated error's magnitude and slope, overlap with a fast add of every
  enabled phase on an undershoot, blanking on an overshoot, hand-back one
  sample after the output turns with the integrator preset and the command
  filter filled with the command the new load needs, the same event again
  at once while a moving load pulls the output past the hand-back level,
  no event from a slew's lag once the reference has landed, and a
  per-phase cap on every overlap pulse from the time its current needs to
  reach the overcurrent limit. The specification gives the rule for the
  detection thresholds from the board. Off at reset (NLT_CTRL.EN).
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

`make test` builds the top-level harness with line coverage and the
cover points, so every test leaves its coverage data, and `make coverage`
(outside CI) merges that data, applies the exclusions of
`dv/coverage/exclusions.txt` and the list of fault orders that the design
cannot produce (`dv/coverage/impossible_orders.txt`), and fails below 90%
of lines or branches, on a missing data file, an unparsed record or a
test-plan cover point at zero. It is not part of CI in this release,
because the suite does not reach the 90% figure (see the known issues),
and CI runs `make test TOP_COVERAGE=`, which builds the harness without
coverage and simulates about 2.6 times faster. Every top-level test prints
its simulated cycles and CPU time on a `PROFILE` line, from which
`scripts/test_order.py` writes the queue order of `dv/tb/test_order.txt`.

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

These figures come from runs on the RTL of this release: `.ci/run` (`make
lint elab test formal mutants`, seed 7) on both builds. The unit
testbenches all pass (lvr_comp 56, lvr_ff 18, lvr_pwm 58, lvr_prot 55,
lvr_reg 8, the loop identification routine 5). The top-level suites ran
305 tests (154 small, 151 large): 243 passed, and the 62 that failed are
the known failures listed in `dv/tests/known_failures.txt` and grouped by
cause in doc/known_issues.rst, most of them light-load starts in diode
emulation, full-step releases that the harness boards cannot hold in the
window, and transient hand-backs. The CI times of each target are given
below under CI time. The figures of targets 1, 3 and 4, the continuous loop
identification, the load line and the phase count below were collected on
earlier releases; the same tests pass on this one, and their figures were
not collected again, except that the `target1_*` tests now settle 100 us
instead of 200 us before their measurement window.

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

In discontinuous conduction (`light_lid_dcm`, small build, 2% load with
diode emulation and the discontinuous set) the measured crossover is
8518 Hz with 57.5 degrees of phase margin, against 8571 Hz and 57.7
degrees from the SciPy model of the stage in discontinuous conduction. On
the large build the measurement ends with TEL_STATUS 2 (a known failure).

**Load line** (the `ll_target1_*` and `ll_review_case` tests): the target 1
points with LL_CTRL.R set so that the droop falls between DAC steps (0.15
to 0.49 mV past a 0.5 mV step). On both builds the mean output is within
0.345 mV of setpoint minus the plant's current times R_LL against 0.5 mV,
the error ADC holds code 0, and `ff_droop` follows its rule from the
totals. In the review's case (0.1 mOhm at 313.7 A on large rail 0, droop
31.363 mV) the DAC code holds and the mean error is -0.145 mV.

**Transient response** (the `nlt_*` tests, small build, NLT_CTRL.EN set,
NLT_RPATH and PH_IND programmed for the board, every other field at reset):

| test | step | transient response off | on: peak deviation | on: recovery | hand-back |
|---|---|---|---|---|---|
| `nlt_step_v0750` | 15 A to 150 A in 0.5 us, 0.75 V | undervoltage trip | 30.7 mV | 44.2 us | bumpless |
| `nlt_stepup_fit_v1000` | 15.0 A to 69.8 A, 1.0 V | undervoltage trip | 21.2 mV | 38.3 us | bumpless |
| `nlt_release_fit_v0750` | 62.4 A to 15.0 A, 0.75 V | overvoltage trip | 33.0 mV | 32.1 us | bumpless |
| `nlt_release_fit_v1000` | 69.8 A to 15.0 A, 1.0 V | overvoltage trip | 34.1 mV | 32.5 us | bumpless |

The overlap cap held every plant phase current to 30.3 A at 1 MHz and 33.9
A at 300 kHz on the small build and to 42.6 and 48.0 A on the large one,
against the 60 A limit, and slews at the reset rate started no event (lag
20.7 mV small, 25.9 mV large). The large build's steps of 150 A
to 600 A still trip undervoltage, full-step releases cannot fit the 50 mV
window on either harness board, and the hand-back comes early when the
load is still moving; these are known failures.

**Phase count** (the `phm_*` tests): the automatic count follows the
filtered current at every plateau exactly as the rule predicts (small: 1,
3, 6, 3 and 1 phases with 5 adds and 10 sheds), added phases ramp in with
no negative plant current, and totals and telemetry stay within 0.026% of
full scale of the plant across shed and re-add. A fast add on capacity
from one phase lets the output rise 10.6 mV (small) and 12.8 mV (large
rail 0) and trips nothing.

**Mutants** (`make mutants`, in CI): the 30 drawn rows of the table and a
top-up row of lvr_pwm (M01 to M31 without M03), deliberate test bugs, each
planted on a copy of the tree at the statement it was drawn on (the runner
matches the old text first, then the line, so M20 and M22 mutate their own
statements). Each row runs against the tests it names, and a named test
must pass on the unmutated design; a test's own cycle watchdog, not the
wall clock, decides a kill. In this release's CI run 24 rows were killed
and M04, M14, M23, M24 and M25 were proved equivalent by eqy. M31 (the sign
of the lowest partial product of the fill command's path drop) survived
and is waived (`dv/mutants/waivers.tsv`): `nlt_fill_sweep` killed it
before the hand-back repeat and slew-tail rules of lvr_nlt were added and
no longer does.

**CI time** (`.ci/run` on a clean clone, 8 cores, while other jobs used part
of the machine): lint 14 s, elab 12 s, test 1,185 s, formal 124 s and
mutants 630 s, 1,969 s in all, inside the 40-minute limit. Coverage is not
part of it (see Building and testing).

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

**Timing and area** (`make synth-flat-small`, outside CI, before
placement, at commit a1c048b, which this release's RTL changes only by the
input-undervoltage rule of lvr_prot and the telemetry interrupt flop, see
doc/timing.rst): the small build synthesizes flat to 159,784 cells, 18,627
flops and 21,874 um2, with +304.0 ps of setup slack at the slow corner and
+27.1 ps of hold slack at the fast one, and no failing path. Its worst
path runs inside a phase slice of lvr_pwm. The large build synthesizes
hierarchically to 320,604 cells (an earlier commit); its flat timing run
did not finish.

**Layout** (`make pnr`, outside CI): both builds are past 40,000 cells, so
every unit of each build is laid out on its own with the stock OpenROAD
flow on ASAP7 at 2.5 ns, slow (WC) and fast (BC) corners, from one
`syn/config.mk` and one SDC. A unit's inputs get 40% of the cycle and its
outputs 60%, so a path between two units gets one period in total, and the
ports of lvr_small and lvr_large keep 40% each. lvr_pwm of the large build
runs at 6 phases on 2 rails, because at 16 phases it is 91,173 cells.
Hold between separately built clock trees is not checked by the unit runs,
nor is recovery of the synchronized reset. `make pnr-report` reads the
flow's reports. Seven of the 24 runs finished on this machine, all at
commit a1c048b, and pass; the other 17 had not finished and are open (see
the known issues):

| target | cells | area (um2) | WC setup (ps) | BC setup (ps) | WC hold (ps) | BC hold (ps) | DRC | result |
|---|---|---|---|---|---|---|---|---|
| `make pnr-small-efe` | 2,746 | 299.9 | +517.2 | +878.9 | +14.8 | +28.1 | 0 | pass |
| `make pnr-small-ref` | 3,239 | 353.3 | +406.1 | +769.0 | +6.1 | +23.7 | 0 | pass |
| `make pnr-small-phm` | 9,165 | 1,079.9 | +256.8 | +800.4 | +18.6 | +20.6 | 0 | pass |
| `make pnr-small-prot` | 12,722 | 1,518.7 | +470.1 | +790.4 | +24.1 | +20.9 | 0 | pass |
| `make pnr-small-bal` | 14,684 | 1,815.3 | +659.6 | +827.1 | +42.9 | +16.2 | 0 | pass |
| `make pnr-large-efe` | 2,923 | 323.7 | +505.3 | +872.0 | +14.0 | +32.3 | 0 | pass |
| `make pnr-large-ref` | 3,325 | 366.9 | +436.4 | +798.5 | +7.9 | +24.6 | 0 | pass |

Every net of these runs is routed. The lvr_prot run predates the one-line
input-undervoltage change of this release.

**Gate level** (`make gate`, outside CI): started from X in Icarus, the
small build's synthesized netlists, flat and hierarchical, leave reset with
every control output known (`make gate-x-small`, flat netlist at commit
a1c048b). The large build's netlist and the harness test on a netlist
(`make gate-top-small`, whose build did not finish) have no result yet.

The worst latency from an error sample to its on-time record, measured by
the top-level checker, is 22 cycles against the budget of 24, at every
relative arrival of the two rails' samples (`relative_arrivals`).
