Known issues
============

Each item is something this release does not do, a test that fails, a
target or budget that is missed, or a weakness that a test, a checker or a
review found and that is not fixed yet.

Failing tests
-------------

The tests below fail on the design as it stands. They stay in the suite and
are listed, each with the case it shows, in ``dv/tests/known_failures.txt``,
so they do not fail ``make test``. The table groups them by cause. The
figures come from one ``make test`` run of both builds on the state of this
release.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - tests
     - cause
   * - ``light_prebias_de``, ``light_softstart_de_body``,
       ``light_softstart_de_sync`` (large)
     - The ramp-end preset takes the load estimate of the transient
       response, which subtracts NLT_COUT x dVout/dt. The bring-up now
       writes the board's capacitance (VALUE 600 on rail 0 and 300 on
       rail 1, TAU not yet written), so rail 0 stays within its limits
       after a no-load and a 1% start (0.00 and 1.26 mV) and after the
       pre-bias start (1.31 mV). Rail 1 does not. It reaches the setpoint
       12.3 mV low at no load and 8.7 mV low at 1% and then trips
       overvoltage (50.6 mV), and after the pre-bias start it rises
       18.66 mV against its limit of 1.39 mV. At 2% both rails trip after
       75 mode presets in the run. With synchronous diode emulation rail 0
       overshoots 23.6 mV at no load and both rails trip at every load.
       Rail 1 is not traced. ``tel_t4_de_v0750_l002`` (large) tripped
       overvoltage during soft-start with rail 0 at 0.20 V with the reset
       NLT_COUT, which is not traced either.
   * - ``nlt_step_v0750``, ``nlt_core_step_v1000`` (small),
       ``nlt_core_step_v0600``, ``nlt_core_step_v0750``,
       ``nlt_release_body_diode``, ``nlt_release_sync_de``,
       ``nlt_release_totals_core`` (both builds)
     - The threshold rule now gives UMAG = OMAG = 40 codes on both core
       boards, because the floor at the reset REF_SLEW (100 and 151 codes)
       is above the ceilings, and the rated slew rate falls to 2.5 and 1.6
       mV/us. Three causes remain. First, the step up hands back at the
       output's turn, where the inductors are still short of the load by
       C x ESR x dI/dt (8 mF x 0.03 mOhm x 450 A/us = 108 A on the small
       core board). With TAU written the fill takes the ESR term, but the
       output keeps falling while the phases catch up, from 22.5 to
       23.0 mV at the last handback to 36.1 to 43.2 mV after. Second, every
       release rises further after its blank starts than the plant's
       freewheel at (Vout + VF) / L allows from the inductor current at the
       blank: 30.1 to 30.4 mV against 22.1 to 25.1 mV on the small core
       board, 33.1 to 34.4 mV against 19.0 to 21.2 mV on the large one, and
       with synchronous diode emulation (OMAG 12 and 21 codes from the
       release ceiling) 43.9 against 40.1 mV and 41.6 against 34.6 mV. So
       these releases cross the 50 mV window (STATUS 0x4). Only the large
       core board's release at 1.0 V stays inside (14.1 mV of the 16.5 mV
       allowed). Not traced further. Third, on the large core board the
       restarts at full load do not reach ON at 0.6 V and 0.75 V. At 1.0 V
       every step of ``nlt_core_step_v1000`` passes there.
   * - ``nlt_step_during_downslew`` (both builds), ``nlt_slew_landing_light``,
       ``nlt_slew_landing_heavy`` (small)
     - The 1.1 V to 0.6 V down-slew at full load runs at the landing rate
       (0.020 V/us), above the rated 5.1 mV/us. The test holds a 42.4 A
       release, whose ceiling lets OMAG take the floor of 49 codes, so no
       blank starts from the slew's lag. The output only falls to 0.934 V,
       and overvoltage trips (STATUS 0x4) before the load step and before
       the reference lands. Beyond the rating that trip is the outcome the
       specification gives, but the test still expects a landing with no
       fault.
       On large rail 0 the same down-slew at its landing rate of 0.0158
       V/us (rated 3.2 mV/us) trips overvoltage with no event and the
       output no lower than 0.984 V. The landing tests see events while the
       reference moves at 0.022 V/us on the small board (rated 5.1 mV/us),
       with lags of up to 73 mV. Beyond the rating these are outcomes the
       specification gives, and these tests still expect the outcome of a
       slew within the rating.
   * - ``nlt_step_during_upslew`` (large)
     - A 450 A step 10 us into the 0.6 V to 1.1 V up-slew at the board's
       landing rate (0.0158 V/us, above the rated slew rate of large rail
       0) starts two events, but the output already lags the
       reference by about 44 mV, inside the window, so the undervoltage
       bound follows the DAC code and the step's dip crosses the 50 mV
       window (STATUS 0x8).
   * - ``nlt_release_fit_v0750``, ``nlt_release_fit_v1000`` (large),
       ``nlt_release_fit_v1000`` (small)
     - The fitting release starts one blank and nothing trips, but the
       output moves further from its final value after the handback than
       the bumpless bound allows: from 36.19 to 42.55 mV and from 31.18 to
       34.80 mV on large rail 0, and from 39.17 to 40.61 mV on the small
       board (the same with a 400 us record). Not traced further.
   * - ``nlt_overlap_cap_300khz`` (large)
     - The test's own checks pass (peak phase current 59.62 A against 60
       A). The rail then trips undervoltage after the overlap, as in the
       weakness of the overlap pulse cut at the handback, and during the
       shutdown the estimate of phase 4 reads 6.434 A against the plant's
       7.707 A, 0.17 A past its bound of 1.100 A. Not traced further.
   * - ``light_softstart_de_sync``, ``tel_t4_de_v1000_l001``,
       ``light_mode_ramp_phase_add`` (small)
     - The ramp-end preset now takes the averaged load estimate of the
       transient response, so the ramp's charge leaves the command at the
       hand-over: the small board's no-load start overshoots 0.19 mV
       (limit 2.28 mV), 0.33 mV at 1% and 0.32 mV at 2%, and the
       pre-bias and forced-conduction starts pass. Three small-build cases
       still fail and are not traced. With synchronous diode emulation at
       2% load the output reaches the setpoint 5.61 mV low after 8 mode
       presets and then trips overvoltage (50.9 mV).
       ``tel_t4_de_v1000_l001`` still trips overvoltage before its window.
       ``light_mode_ramp_phase_add`` starts cleanly (0.08 mV above the
       reference) but switches once to continuous mode during its 0.1 A/us
       load ramp, never back, and falls 50.4 mV low (STATUS 0x8).
   * - ``vin_uv_no_false_uv`` (small)
     - The restart after input undervoltage is a pre-bias start at no load
       with DE_EN clear. Soft-start switches in diode emulation, but with
       DE_EN clear the compensator runs the continuous set and presets the
       continuous command (u about 8200 at 0.64 V), where the stage at no
       load needs almost none. The output runs 50 mV above the ramp (0.697
       V against 0.647 V) and tracking overvoltage trips. Running every
       soft-start in discontinuous mode when the rail is light would fix
       it, but that changes the starts of most tests and needs the model
       to follow, so it is not built.
   * - applied-conduction rule (not built)
     - Running a light soft-start in the discontinuous set whatever DE_EN
       says, as the architecture's light-load paragraph asks, was built
       and taken out again. It fixes ``vin_uv_no_false_uv``, but on the
       large build every start at 0.5 V with DE_EN clear then fails
       (``target1_v0500_l010``, ``target1_v0500_l100``,
       ``tel_t4_v0500_l050``; undervoltage, STATUS 0x8, at the hand-over
       of rail 1), and the small build's no-load hand-over overshoots
       2.45 mV against its limit of 2.24 mV (``softstart_handover``).
       Traced on large rail 1 (four phases, 0.5 V, 1% load): with the
       body diode at 75 mV of output the critical current is 2.13 A a
       phase. The ramp carries 1.41 A a phase, 0.66 Ic, so the rail leaves
       discontinuous mode at the 13/16 threshold while the stage is still
       discontinuous. The continuous preset ``d * 16777`` leaves out the
       0.6 V of the freewheeling diode, asks for 6 ns, below the minimum
       on-time, and the current falls to 0.19 A a phase, so the rail enters
       discontinuous mode again. Rail 1 switched modes 42 times in the ramp
       and tripped undervoltage 17 cycles after reaching ON. A leave
       threshold at the whole half ripple (Ic) and a continuous preset that
       counts VF while diode emulation is applied would be needed first.
   * - ``light_softstop_full`` (both builds)
     - After a start at 3% load with DE_EN set, the load ramps to full load
       at 1 A/us. The rail stays in discontinuous mode, because its phases
       carry 0.83 A each (0.62 Ic, under the leave threshold of 0.66 Ic),
       and the discontinuous set raises u by about 17 LSB per sample at
       50 mV of error, where following the ramp needs about 37. The output
       falls 50 mV in 5000 cycles and undervoltage trips.
   * - ``light_slew_de`` (small)
     - After the down-slew to 0.8 V at 1 A the rail returns to diode
       emulation, and the output then swings from 20.9 mV above to
       21.8 mV below the reference (limit 3.96 mV). The up-slew to 1.0 V
       then runs in discontinuous mode without slew feed-forward, and its
       integrator falls 50.6 mV behind the ramp (STATUS 0x8). The swing
       after the down-slew is not traced.
   * - ``light_nlt_handback_de`` (small)
     - The start no longer trips, but the one hand-back of the run is not
       into diode emulation, and the output then falls 51.6 mV below the
       reference (STATUS 0x8). Not traced.
   * - ``light_*``, ``downslew_light_load_de``, ``isn_de_body_diode``,
       ``isn_de_synchronous``, ``tel_t4_de_sync_v0750_l002``,
       ``softstop_forced_conduction``
       (large)
     - Large rail 1 at 2% load in diode emulation stayed 44 to 48 mV above
       its reference after the hand-over (the ramp's charge) and toggled
       between the modes every 1.5 us (u 2500 and 12000), which pumped the
       output into overvoltage, so ``light_lid_dcm`` ended with TEL_STATUS
       2 (the fault aborted the measurement). The toggling below the
       minimum on-time is fixed, and the no-load starts of
       ``light_softstart_de_body`` no longer trip (29.8 and 22.5 mV). Both
       rails still change mode many times during soft-start at light load
       (126 mode presets in ``light_softstart_de_body``), because the
       ramp's charging current moves them across the threshold. A rail
       that leaves the ramp in continuous mode keeps the charging command
       (large rail 0 in ``light_lid_dcm``, u near 14900), and the ramp-end
       preset, which acts in discontinuous mode only, does not remove it.
       At 0.75 V and 2% load (``light_lid_dcm``, ``tel_t4_de_v0750_l002``)
       rail 1 reaches ON with u at 14909, about 0.91 V of command, which
       winds down only about 52 LSB/us. The outputs rise to 0.800 V and
       overvoltage trips 34.5 us (rail 1) and 36 us (rail 0) after ON, so
       the bring-up fails before any measurement. These figures were
       taken with the reset NLT_COUT. With the board's value written at
       the start, the bring-up of ``light_lid_dcm`` still fails, now with
       rail 0 tripping overvoltage (fault status 0x04), and the trace was
       not repeated.
   * - ``light_skip_no_load`` (large)
     - The output carries a 50 mA bleed, for which the command lies
       between zero and the minimum on-time. On the small build the rail
       now stays light and its six phases pulse 715 times in 3000 periods
       (107 to 129 each, as the model predicts), which passes. On the
       large build the no-load start with DE_EN set does not reach ON,
       as in the other large starts in diode emulation above. Not traced.

   * - ``integrator_clamp_max_duty`` (small)
     - The release overshoots 2.50 mV against the 0.82 mV of a reference
       step. Neither the PWM nor the feed-forward adds it. Each pulse
       equals the newest on-time record, 8 to 10 cycles old, within 10 ps,
       and pulses times Vin agree with u within 0.5 mV. After the release
       u never rises more than 9 LSB (0.55 mV) above its clamped value and
       falls 4.4 mV within 2.5 us, yet the output rises 4 mV over 4.5 us
       while the difference between u and the output falls from 8.2 mV to
       0.5 mV against a steady path drop of 7.5 mV. While u rides the
       ceiling, the output follows 90% of Vin, which the test returns at
       5 mV/us, so it rises at up to 4.5 mV/us when the clamp lets go and
       the inductors carry up to C x dV/dt = 6.75 A (1.5 mF) above the
       load. A reference step starts from rest and has no such current.
       That this current supplies the 4 mV is an estimate from those
       figures, not yet confirmed in a trace, and no fix is built.

Targets and budgets missed
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - figure
   * - Area of the small build
     - ``make synth-flat-small`` counts 188,441 cells flat on the RTL of
       a607209 against the budget of 55,000, and ``make synth-flat-large``
       359,748 cells (doc/timing.rst). The largest savings left are a
       background factor engine with one shared multiplier in lvr_isn,
       narrower products in lvr_bal, and fewer window, min/max and snapshot
       flops in lvr_tel (about 1,060 per rail).
   * - Phase slice of lvr_pwm
     - 4,477 cells in the flow's synthesis of ``lvr_pwm_slice`` alone
       (``syn/slice``) at an earlier state, against the budget of 1,500. It
       was 3,425 before the overlap and the tracked phases were added. The
       cap now comes from the current estimate (``isn_cap``), registered in
       the guard, and the stretch correction is gone, but ``syn/slice`` was
       not run on this state, so neither the cells nor the slack have been
       measured again.
   * - Layout of every unit
     - ``make pnr`` lays out every unit of both builds from one config and
       SDC, and 23 of the 26 runs pass (doc/timing.rst, with the commit of
       each). Detailed routing of the large lvr_isn and lvr_reg runs needs
       more memory than the machine had free beside other jobs.
       ``make pnr-large-isn`` (9 phases) was killed at 12.7 GB once and was
       still routing at 19.9 GB with 435 violations left when the release
       was made, with +182 ps of setup slack at CTS. ``make pnr-large-reg``
       passes global routing without overflow (+67.5 ps of setup slack) and
       was killed at 16.3 GB in its first routing iteration. Both targets
       fail until a run completes. ``make pnr-small-isn`` was not run again
       after lvr_isn_est changed at a607209.
   * - Gate-level test in the harness
     - ``make gate-top-small`` has no result. Verilator's build of the
       174,425-cell flat netlist of an earlier release with the ASAP7 cell
       models took about 19 minutes of CPU and 5.3 GB to verilate with
       ``-fno-inline``, and its compile of 1,446 C++ files was stopped
       before it ended, on the second attempt, and ``make gate-top-large``
       was not run. Reset from X in Icarus leaves every control
       output known in ``make gate-x-small`` on the netlist of the RTL of
       a607209 and in ``make gate-x-large`` on that of b9fad9e. The large
       check was not run again after lvr_nlt and lvr_isn_est changed.

Features of later releases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - ``make coverage`` in CI
     - On the data of the whole suite (``.ci/run`` with the harness built
       with coverage) the small build has 97.7% of its lines and 93.9% of
       its branches covered and the large build 98.2% and 95.6%, with the
       exclusions of ``dv/coverage/exclusions.txt`` (77 line points and 2
       branch points). Every cover point of the test plan is hit but the
       207 impossible fault orders. The target still fails, because three
       cover properties of the checkers are never hit: ``c_overrun`` of
       lvr_comp_chk (a second sample of a rail before the first took its
       window, which the scheduler never lets happen at the interface's one
       sample per rail every 16 cycles), ``c_back_to_back`` of lvr_efe_chk
       (two samples of one rail in consecutive cycles, against the same
       rate) and ``c_ton_saturated`` of lvr_ff_chk (an on-time of 2^20 - 1,
       which needs a scale near its top, as with FF_RECIP written large
       while the feed-forward is off, and which no test does). The first two
       need their reasons in a list of unreachable points, the third a
       directed test. Until then CI runs ``make test`` without coverage.
   * - CI time
     - The run with coverage took 2,806 s (lint 9 s, elab 8 s, test 2,024
       s, coverage 10 s, formal 159 s, mutants 594 s), over the 40-minute
       limit. With coverage a long top-level test takes 1.7 to 1.95 times
       the CPU time of the same test without it (doc/harness.rst); in a
       ``perf`` profile 9.5% of the samples with coverage are in
       Verilator's assertion control check, which every cover property
       calls in every cycle. The suite has to lose about a third of its
       simulated time to fit with coverage; its tests were shortened only
       where no criterion reads the time (the telemetry bring-up, the long
       energy run, the light-load soft-stop plateau and the transient
       records). Without coverage, the ``.ci/run`` of this release (at
       8191b9a) took 4,235 s (test 3,156 s, mutants 883 s), run at low
       priority on 8 cores shared with two layout runs and a synthesis.
       The run before, at b9fad9e with one layout run beside it, took
       1,802 s, 2 s over the half hour that CI aims at. The
       six top-level commit sweeps of protection take about a quarter of
       an hour of CPU between them, most of it in the soft-starts after
       their restarts at the reset SS_SLEW.

Faults not yet mended
---------------------

These were found by reading the RTL against the specification, not by a
test, and none has a test in the suite yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - fault
     - case and cause
   * - Settings read four ways
     - PROT_SLEW = 0 keeps a held tracking reference for ever. PH_IND = 0
       is read four ways (lvr_comp_dcm uses it raw, lvr_isn_slope as 1,
       lvr_isn_cap as no cap, lvr_prot_oc as no ripple).
   * - Hot flag and sensor faults
     - A hot flag set in the cycle of a start is seen one cycle late by
       the start condition. Temperature codes 0 and 1023, which lvr_isn
       treats as sensor faults, are taken as temperatures by the
       overtemperature check.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Discontinuous-conduction mode
     - The scoreboard predicts lvr_comp_dcm's light flag and command from
       the specification, but the specification does not fix the cycle of
       each visit, so a value is accepted when it is the result of any
       visit whose operands held within the last 917 cycles, the flag
       and the command are not required to come from the same visit, and a
       ramp-end preset may take the load command of any of them.
       lvr_comp_dcm has no unit testbench.
       A start presets from the filtered current, which is zero after the
       rail was off, so a start into a load begins from a zero command and
       leaves discontinuous mode as the current rises. The discontinuous
       set has no slew feed-forward. The command filter tests now see a
       zero start fill, so they no longer show a fill with a nonzero value
       (the compensator's unit testbench and the scoreboard still check
       fills on a change of mode).
   * - Coefficient copies in tests
     - Tests that copy a coefficient set into the other bank themselves
       (in ``tests_faults.cpp``, ``tests_loop.cpp``, ``tests_nlt.cpp`` and
       ``tests_phm.cpp``) write KP, KI, KD and POLE but not the
       discontinuous set, so after their swap a rail in discontinuous mode
       runs with zero gains there.
   * - Pulse skipping at a steady ratio
     - One deficit accumulator per rail, taken in interleave order, pulses
       every q-th period start when the command is p/q of the minimum
       on-time. When q divides the rail's phase count the pattern repeats
       on the same phases: at exactly one half of the minimum on-time only
       the odd phases of six pulse, and at one third only phases 2 and 5.
       At no load the command wanders, so the pattern moves on, but a
       steady command near such a ratio concentrates the rail's current in
       a subset of its phases. Found by working the rule through, not by a
       test; ``light_skip_no_load`` judges the spread it sees over 200,000
       cycles.
   * - Transient hand-back
     - The event hands back one sample after the output turns (reset
       exit band and longest event of 255). When the load is still moving at
       that moment the hand-back is early (see the failing tests). The
       fast add outside an event still lets the output rise 5 to 24 mV
       (``phm_fast_add_*``), because the fill corrects the path drop but
       the new phases' currents still settle.
   * - Skip pattern over the phases
     - The skip decisions follow the period starts, so the rail's pulses
       are evenly spaced, but a command with a simple ratio to the minimum
       on-time puts every pulse on the same phases (with six phases and a
       sixth of the minimum, one phase takes every pulse). No test of
       ``pwm_small_skip`` or the top-level suite shows harm at no load, but
       the per-phase spread is not guaranteed.
   * - Totals while a rail skips
     - A skipping phase keeps the current of its last pulsed period in the
       rail total, so the total reads high by the ratio of period starts to
       pulses while the rail skips (stated in the current sense
       specification).
   * - Reset slope thresholds
     - The reset slope thresholds (5 codes over two samples, 31 mV/us) are
       above what the specification's rule gives every harness board and
       both core boards (one code), so a board left at reset misses steps
       below about a third of full load on 6 mF and every full step on the
       core boards. The transient tests program the rule's values, with
       which the slews at the reset REF_SLEW start events (failing tests
       above).
   * - Scoreboard gaps of this release
     - Every pulse outside an overlap is predicted exactly, every skip
       decision is compared with ``pwm_ph_skip``, and reads of NLT_STATUS,
       STATUS bits 15 and 16, ISN_TOTAL and PH_CURRENT are compared with
       the model. Overlap pulses and their end at the handback command are
       predicted by the guard's rules. The skip decisions use the harness's
       period starts, which run one rail period ahead of lvr_pwm's after a
       re-spacing, so after a change of a phase's offset or activity the
       rail's skips are not compared until the rail may not switch, and
       the first rail period after a start is not compared.
   * - Input power in diode emulation
     - ``tel_de_pin_500khz`` (small build, 12 V to 0.75 V, 100 nH, 500 kHz,
       2% load) reads Pin 3.9375 W in every frame against 3.8607 W in the
       plant over the window and 3.8493 W over the energy's four windows
       (2.0% and 2.3% of the reading, 0.02% of full scale). The two
       differ only because the plant's power moves between the intervals.
       lvr_tel matches its specification bit for bit, and the steps of the
       test's figure line put the difference in the sample it is given.
       The true mid-on-time current times the on-time gives 3.8410 W, so
       the specification's formula itself holds. The current ADC samples
       at the clock edge nearest the middle of the pulse, which at this
       on-time (about 8.7 cycles) is on average 0.69 ns late, and the
       inductor current rises at (12 V - 0.75 V) / 100 nH, so the sample
       reads 3.2% high (3.9632 W). The 62.5 mA code takes 1.2% off
       (3.9149 W), the duty from the latched on-time and the rounding of
       the frame's input current add 0.3% each (3.9259 W, 3.9375 W). The
       bias is inherent: in discontinuous conduction the current starts
       from zero, so a sample up to half a cycle off the middle is off by
       up to half a cycle of slope over half the peak, which is largest for
       short pulses and small inductors. The large build's run of this
       test still ends on overvoltage at light load.
   * - Loop measurement margin
     - Large rail 1's phase at 61 kHz is 4.79 degrees from theory against
       the 5 degree limit of the telemetry specification.
   * - Untested corners
     - The energy register's saturation (E_SAT) would take about 14 days of
       simulated time. A test can load the accumulator near its limit
       through Verilator's access to the design's state, but the
       specification does not name the accumulator's variable, so no test
       does yet.
   * - Harness rebuilds in place
     - Verilator's build of the harness does not follow the testbench
       headers, so a build folder built before a header change can crash
       every test after an in-place rebuild. Delete the folder first. A
       clean build, as CI does, is not affected.
   * - Duty limit proved to a bound
     - ``make formal`` proves the pulse guard's minimum on-time, minimum
       off-time and permission rules for every depth, but its duty limit
       within a period only to 20 cycles (about two periods of the proof's
       6 to 12 cycle period source). PDR did not converge on the duty
       limit within the time CI allows. Every top-level and lvr_pwm unit
       test checks the duty limit on the pin edges.
   * - Compensator rounding corner
     - A change of the rounding of the first p x D pass shows only about
       once in 2^17 samples. No directed test targets it.
   * - Hold between units
     - Each layout run builds its own clock tree, so hold on a path from
       one unit to another is checked in neither run. The flat synthesis
       checks it with an ideal clock only.
   * - Hold buffers of the unit runs
     - A unit's minimum input delay of 50 ps is taken from the ideal clock,
       while its own clock tree reaches the flops about 300 ps later, so
       the flow puts a chain of hold buffers behind every input (4,041 in
       the large lvr_nlt run, about 9,000 in the large lvr_isn and lvr_reg
       runs). A layout of the whole block would need few of them. They are
       counted in the unit areas and cost setup time on every path from an
       input.
   * - Reset recovery in layout runs
     - ``rst_n`` is a false path in every run, so recovery and removal of
       the synchronized reset at the flops are not timed anywhere.
   * - Unit outputs after logic
     - ``ref_stop_done`` of lvr_ref reaches lvr_prot through logic after its
       flops (a flop ORed with the late-stop flag and the state). The unit
       runs time it within the budgets, but it is not registered as the
       architecture asks. ``reg_fault_clr``, ``reg_tel_wr``, the telemetry
       read answer, ``comp_swap_taken`` and ``tel_irq`` leave their units
       from flops (doc/timing.rst, Unit outputs).
   * - Tests of the checker repairs
     - ``reset_short_mid_traffic``, ``nlt_rail1_own_settings`` and
       ``nlt_rail1_equal_handback`` fail on the checkers as they were
       before the per-rail flops and reset-cleared histories, each on the
       check it is about. ``reset_short_power_up_len1`` to ``len6`` pass on
       the old checkers too, because the harness starts from all-zero state
       and the first error sample reaches lvr_nlt after the internal reset
       has ended (cycle 16 on the large build, 24 on the small), so nothing
       precedes the reset. The same rewrite in lvr_pwm_chk and lvr_top_chk
       has no test that failed before it.
   * - Inductance at bring-up
     - The harness bring-up writes each board's coefficients and NLT_COUT
       but leaves PH_IND at its reset value of 150 nH, so every large-build
       test runs rail 0's 120 nH phases with a PH_IND 1.25 times too high
       unless the test writes it. lvr_comp_dcm's light compare and
       discontinuous command and the current estimate's slopes then see
       the wrong ripple (``dcm_period_commit_generation`` left
       discontinuous conduction and tripped overvoltage before it wrote
       PH_IND). Several large-build light-load failures above may share
       this cause. They were not run with PH_IND written.
   * - Lint with checkers
     - Linting the RTL together with the bound checkers gives Verilator's
       SYNCASYNCNET on ``rst_n``, because the checkers sample the reset at
       the clock. The lint target lints the RTL alone.
   * - Load estimate and the capacitor's ESR
     - The converter sees the capacitor's voltage plus its ESR drop, so the
       load estimate needs NLT_COUT.TAU (C x ESR) to hold the load while
       the inductors ramp. The transient tests write each board's TAU (75
       ns on small rail 0, 180 ns on large rail 0, 240 and 400 ns on the
       core boards), and ``nlt_handback_late`` passes on both builds with
       it. The fill checks compare the fill with the estimate's formula on
       the plant's own currents and output, ESR term included, and widen
       the tolerance by the phase bounds times 2 tau over the slope's span.
   * - Bound of the current estimate
     - The stated tolerance of the estimate assumes true samples and a
       sense that matches the plant. The scoreboard adds to the bound what
       the rules or the test make wrong on purpose: an off phase stops at
       zero while the inductor current is still negative, a sample above
       the current ADC's top code (59.9 A) corrects to that code, a PH_IND
       other than the inductance moves every slope, and a temperature
       factor k other than 1 scales every sample of a harness sense that
       does not drift. For example, ``isn_err_temp_missing`` runs TC = 64
       while the harness sensors read 50 C (code 456, 100 codes above the
       reset TREF), so k = 0.902 scales every sample of the phases with a
       temperature, and on the large build one estimate read 10.000 A
       against the plant's 10.869 A 17 cycles after a correction. The harness
       also flags every current sample that does not convert the plant's
       current at its strobe (a sensor offset or gain set by the test, or
       an injected sample), and the check of that phase waits after such a
       correction until the next true sample corrects it.
