Known issues
============

Each item is something this release does not do, a test that fails, a
target or budget that is missed, or a weakness that a test, a checker or a
review found and that is not fixed yet.

Failing tests
-------------

The tests below fail on the design as it stands. They stay in the suite and
are listed in ``dv/tests/known_failures.txt``, so ``make test`` reports them
without failing. Most of them share one cause, the loop in diode emulation
at light load, and were exposed when every test went back to the reset
protection window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top_large.downslew_light_load_de``, ``top_large.isn_de_synchronous``,
       ``top_large.tel_t4_de_sync_v0750_l002``, ``top_large.tel_t4_de_v1000_l001``
     - With the discontinuous-conduction mode, ``top_large.tel_t4_de_v0750_l002``
       and ``top_large.tel_de_pin_500khz`` pass, but in these four a rail
       (rail 1, or both in the down-slew test) still latches on
       overvoltage in diode emulation at 1 to 2% load before the test's
       window (STATUS 0x104 in the down-slew test). Rail 1 has 4 phases on
       a 3 mF board, and the cause was not traced in this release.
   * - ``top_large.command_filter_len16``
     - New with the light-load work and the merged pulse skipping: the
       harness's pin check sees phase 13 start 51 pulses while blocked
       after a no-load start, which now begins from the zero
       discontinuous command. Whether lvr_pwm's skipping or the start
       preset causes it was not traced. The small build passes.
   * - ``top_large.isn_de_body_diode``
     - The rails now run, and one diode-emulation current sample is off
       the plant by 1.635% of full scale against the test's limit (the
       mean error is 0.005%). Not traced in this release.
   * - ``top_small.tel_t4_de_v1000_l001``
     - 1.0 V at 1% load (0.25 A per phase) in diode emulation with the body
       diode still latches on overvoltage before the telemetry window with
       the discontinuous-conduction mode in place. The 0.75 V points at 2%
       load pass. The cause was not traced in this release.
   * - ``top_small.softstart_handover``, ``top_large.softstart_handover``
     - The hand-over limit of the reference generator. At no load the small
       build starts in discontinuous mode from a zero command and its
       output departs 2.43 mV from the setpoint after the DAC reaches it,
       against a limit of 2.24 mV (it was 9.7 mV against 1.65 mV with the
       continuous preset). At 20 and 60% load the hand-over is within
       0.1 mV. On the large build at no load rail 0 departs 4.72 mV against
       1.61 mV and rail 1 23.30 mV against 19.79 mV; both reach ON at every
       load.
   * - ``top_small.softstop_forced_conduction``, ``top_large.softstop_forced_conduction``
     - With lvr_pwm's pulse skipping the small build's soft-stop with
       DE_EN clear now follows the reference to zero (0.38 mV at the end).
       With DE_EN set the rail enters soft-stop from discontinuous mode
       44 mV above the falling reference and stays up to 30.13 mV above it,
       against the test's bound. The soft-stop also ends at a deadline (the
       ramp's time at SS_SLEW plus 4096 cycles), which only matters when
       samples stall. The large build is in the rows above.
     - The hand-over limit of the reference generator. On the large build
       (not re-run since the conduction mode) rail 1 trips overvoltage
       during the no-load soft-start, for the cause above. On the small
       build see the DE_EN clear row below.
   * - ``top_small.softstop_forced_conduction``, ``top_large.softstop_forced_conduction``
     - On the small build the DE_EN clear half passes with pulse skipping,
       and the DE_EN set half fails on the skipped-phase current below. On
       the large build (not re-run since pulse skipping) the minimum
       on-time held the output near 128 mV with DE_EN clear, and with
       DE_EN set the rail never reached ON, as in the diode-emulation rows
       above.
   * - ``top_small.light_softstart_de_body``,
       ``top_small.light_softstart_de_sync``,
       ``top_small.light_skip_no_load``
     - During the no-load soft-start with DE_EN set, lvr_comp_dcm leaves
       discontinuous mode while the plant carries 0.004 A per phase against
       a half ripple of 0.030 A of the last on-time, where the
       specification's rule on the true current keeps it. The continuous
       preset (62.5 ns) follows and the output overshoots 50.3 mV into
       overvoltage. At 1% and 2% the start does not trip but leaves 14 to
       18 mV after the hand-over against a limit of about 3 mV. The likely
       reason is the skipped-phase current in the next row.
   * - ``top_small.softstop_forced_conduction`` (DE_EN set)
     - With pulse skipping at no load, lvr_isn keeps a skipped phase's last
       pulse in isn_total (pwm_ph_skip counts as switching), so the total
       is the average of a pulsing period, not of the skip pattern, and
       lvr_comp_dcm sees a current far above the plant's. In this test the
       output then stays 30.13 mV above the soft-stop reference. This
       reading of the cause follows the specifications' rules and was not
       confirmed on the waveforms.
   * - ``top_small.light_softstart_fc_body``,
       ``top_small.light_softstart_fc_sync``,
       ``top_small.softstart_handover``
     - With DE_EN clear the hand-over at the end of soft-start still
       misses the limit at no load by about 1 mV (3.35 mV against 2.28 mV,
       3.26 against 2.74 with VF 0, 2.43 against 2.24).
   * - ``top_small.light_slew_de``, ``top_small.light_nlt_handback_de``,
       ``top_small.light_softstop_full``,
       ``top_small.light_mode_ramp_phase_add``
     - Undervoltage trips on the up-slew from 0.8 to 1.0 V at 1 A in
       discontinuous mode, on the 2% to 35% step before any hand-back, on
       the load ramp to full load with DE_EN set, and on the 0 to 20% ramp
       with PHM_AUTO, where the mode also switches 4 times to continuous
       and 3 times back instead of once each way.
   * - ``top_large.light_*``
     - On the large build the no-load start with DE_EN set overshoots
       about 50.5 mV on both rails and trips overvoltage, as on the small
       build, the pre-bias start leaves 4.83 mV after the hand-over
       against 2.16 mV, and the 2% starts of ``light_softstop_light`` and
       ``light_swap_mode_change`` do not reach ON. The slew, hand-back, ramp, soft-stop from full load
       and the DE_EN clear and synchronous soft-starts were not run on the
       large build after the conduction mode and pulse skipping were
       merged.
   * - ``top_small.integrator_clamp_max_duty``
     - The release overshoots 2.51 mV against 0.81 mV for an unclamped
       reference step of the same size. At release the integrator is at the
       ceiling, below its steady value, so this is not windup. The rise
       comes while Vin is still returning at 5 mV/us and the feed-forward
       lags it. The large build passes (0.93 mV against 2.77 mV).
   * - ``top_small.oc_phase_300khz``
     - The injected current reading puts the victim's sample past the limit,
       so its cap drops to zero and its pulses to the minimum on-time. A
       pulse that short falls before its event arrives, so every event skips
       the next pulse and the consecutive count grows only every second
       period. At 300 kHz the rail loses a sixth of its current for that
       long, the output falls 50 mV within three periods, and undervoltage
       latches the rail before the phase overcurrent count. The rail stops,
       but the test expects phase overcurrent as the first fault. Before the
       cap held every pulse, the test failed on one pulse of the
       scoreboard's per-pulse prediction during soft-start, two on-time LSB
       off, with the cause not found.
   * - ``top_large.nlt_overlap_cap_300khz``
     - Two pulses during soft-start at 300 kHz (phase 4 at cycle 54606,
       phase 5 at 68049) are two on-time LSB above every prediction of the
       scoreboard's per-pulse check, as if they had taken a trim of about
       32 that the scoreboard does not see. The test passes on the state
       before pulse skipping and the cap on every pulse. The cause, in
       lvr_pwm's requests after a run of skip decisions or in the
       scoreboard's candidates, is not traced yet, and it is the same
       symptom as the small build's earlier ``oc_phase_300khz`` entry.
   * - ``top_large.command_filter_len16``
     - The test configures and starts rail 0 directly and never writes
       PHASE_MAP, so the RTL runs all sixteen phases on rail 0 while the
       harness maps phases 12 to 15 to rail 1, which is off, and reports
       their pulses as pulses of a blocked phase. The same failure, from
       the same cycle, shows on the state before pulse skipping and the cap
       on every pulse.
   * - ``top_small.isn_shed_fault_readd``, ``top_large.isn_shed_fault_readd``,
       ``top_large.oc_phase_300khz``
     - The injection adds an offset to the victim's current reading. Once
       the cycle-by-cycle cap holds the victim, its real current falls
       (to about -8 A at 20% load) until the reading, about 53.5 A, is below
       the 60 A limit, so no sample is an event any more and the rail keeps
       running, as the PWM specification's Cap rule says it must. The test
       needs an injection that the cap cannot bring below the limit (a
       reading stuck past it, or a wrong PH_IND) to reach the fault.
   * - ``top_small.nlt_step_v0750``, ``top_small.nlt_step_v1000``,
       ``top_small.nlt_release_totals``, ``top_small.nlt_bumpless_load_line``,
       ``top_large.nlt_release_totals``
     - Each releases the rail's full step, and the harness boards cannot
       take that inside the 50 mV overvoltage window with any controller:
       the energy in the inductors alone forces at least L/N x dI^2 / (2 C
       Vout) of overshoot, 202.5 mV on the small board at 0.75 V (90 mV
       when a blank lets the current fall through the body diodes) and
       225 mV on large rail 0. Every failure message quotes its bound. The
       ``nlt_release_fit_*`` tests take the largest release that fits, and
       the small build passes them with a bumpless hand-back.
   * - ``top_large.nlt_step_v0600``, ``top_large.nlt_step_v0750``,
       ``top_large.nlt_step_v1000``
     - Each also releases the full 450 A step, which the board cannot take
       inside the overvoltage window (225 mV of inductor energy at 0.75 V,
       106 mV through the body diodes of a blank). Their step up used to trip
       undervoltage. That was traced to the cut of every overlap pulse in
       flight at the end of an overlap: the step passes with a 31.9 mV dip
       before that change and trips after it. At the hand-back all twelve
       phases went off until their next period starts while the fill
       command carried the current of mid-rise samples (about 330 A of
       600 A), and the output fell from its 32 mV turn to the 50 mV window
       within 1.5 us. The cut is undone, and the step up of
       ``nlt_step_v0750`` now dips 31.93 mV with 30.97 mV at the hand-back
       and no departure after it. The 0.6 V and 1.0 V tests were not re-run.
   * - ``top_large.nlt_fast_add_three_phases``,
       ``top_large.nlt_bumpless_load_line``,
       ``top_large.nlt_commit_mid_transient``
     - On large rail 0 a 150 A to 600 A step in 0.5 us at 0.75 V starts an
       overlap, which hands back with the output 31 mV below the setpoint.
       The output then keeps falling and undervoltage latches the rail
       (STATUS 0x8), where the test expects no trip and a bumpless
       hand-back. This was measured on ``nlt_step_v0750`` with the cap on
       every pulse and the reset slope threshold. The other tests of the
       row take the same step and were not run again on this state. The
       transient work traces it to the cut of every overlap pulse at the
       hand-back, which leaves all twelve phases off until their next
       period starts. Its revert conflicts with the cap on every pulse in
       ``lvr_pwm_guard.v`` and is not merged in this state.
   * - ``top_small.nlt_step_v0600``, ``top_large.nlt_stepup_fit_v1000``,
       ``top_large.nlt_release_fit_v1000``
     - The same early hand-back: the output turns before the load has
       finished moving, and after the hand-back it departs 3.1 mV (small,
       0.6 V), 1.8 mV and 1.2 mV (large, 1.0 V, with the rule's thresholds
       and several events per step) further than it was at the hand-back,
       against the architecture's 1 mV.
   * - ``top_large.nlt_stepup_fit_v0750``,
       ``top_large.nlt_release_fit_v0750``
     - With the rule's slope threshold of one code the 150 A step and
       release on large rail 0 now start events and trip nothing, but they
       hand back early several times (5 overlaps, 3 blanks), and the output
       departs 2.9 and 1.7 mV further from its final value after the worst
       hand-back than it was then, against the criterion's 1 mV.
   * - ``top_small.nlt_slew_no_event_light``,
       ``top_small.nlt_slew_no_event_heavy``,
       ``top_large.nlt_slew_no_event_light``
     - With the detection thresholds of the specification's rule (slope
       one code over two samples, magnitude 40 codes, 20 mV) the 0.75 to
       1.0 V slew at the reset REF_SLEW lags the reference by 20.4 to
       21.0 mV (22.7 to 25.8 mV on large rail 0). The quiet count of
       lvr_nlt ends 16 samples after the slew, while the lag has not yet
       decayed below the magnitude, and its residue starts 5 events at 3%
       load and 3 at full load (1 on the large build). The
       architecture says a commanded slew never starts an event. With the
       reset slope of 5 codes both tests passed.
   * - ``top_small.nlt_slew_no_event_light_max``,
       ``top_small.nlt_slew_no_event_heavy_max``,
       ``top_large.nlt_slew_no_event_light_max``
     - With the held thresholds the 0.75 to 1.0 V slew at the largest
       REF_SLEW (1.6 V/us, 4 samples) no longer trips, and the output
       settles within 0.1 mV. But the output reaches the reference only
       about 45 samples after the slew, because the board rises at most
       0.12 to 0.24 V/us, and the quiet count covers 16 samples after the
       slew, so the catch-up starts events (6 and 3 on the small build,
       8 on the large one).
   * - ``top_large.nlt_slew_no_event_heavy``
     - At 600 A on large rail 0 (50 A per phase against the 60 A limit)
       the 0.75 to 1.0 V slew at the reset REF_SLEW no longer reaches
       1.0 V: the output stays behind by up to 757 mV and undervoltage
       latches the rail once the hold's allowance has run out. The test
       passed before the cap held every pulse. The cap takes the phase
       current at the end of the last sampled pulse as the start of the
       next one, with no credit for its fall while the phase is off, which
       leaves little on-time at this load. This was not traced further.
   * - ``top_large.nlt_overlap_cap_300khz``
     - Before the step, two normal pulses at 300 kHz are one guard unit
       longer than the scoreboard's prediction from the command (1188
       against 18987 / 16). The test's own cap criteria are not reached.
       It passed before pulse skipping and the cap on every pulse.
   * - ``top_large.nlt_slew_no_event_heavy_max``
     - At 600 A on large rail 0 the board can raise the output by at most
       0.02 V/us. After the 1.6 V/us slew to 1.0 V the output falls to
       about 0.22 V behind the reference instead of rising, and
       undervoltage latches the rail (STATUS 0x108), with the reset slope
       threshold and with the rule's alike.
   * - ``top_small.nlt_slew_current_limited``,
       ``top_large.nlt_slew_current_limited``
     - At the board's current-limited rate (0.237 V/us small, 0.117 V/us
       large, 0.75 to 1.2 V at 2 MHz and 3% load) the phases peak at 9.1 A
       and 21.8 A during the slew and are never capped, because the loop
       does not ask for the current that the slew needs. The output then
       overshoots 1.2 V by 93 and 89 mV after the slew and overvoltage
       trips. The integrator's stop while a phase is capped cannot act when
       no phase is capped.
   * - ``nlt_core_step_v0600``, ``nlt_core_step_v0750``,
       ``nlt_core_step_v1000`` (both builds)
     - On the core boards the full-load steps and releases no longer trip
       (peak deviation 27 to 56 mV), but every step hands back early
       several times in a row (9 to 21 overlaps, 355 at 1.0 V on the large
       build), and the output departs 6 to 24 mV further from its final
       value after the worst hand-back than it was then. The large core
       board's slow integrator (its design has Ki = 1) leaves the output
       7 to 19 mV off at the end of the 400 us record.

Targets and budgets missed
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - figure
   * - Area of the small build
     - ``make synth-flat-small`` counts 148,288 cells flat (176,247 in the
       hierarchical netlist) against the budget of 55,000. lvr_pwm 31,299,
       lvr_isn 23,091, lvr_nlt 22,523, lvr_tel 18,826, lvr_ff 17,249,
       lvr_reg 14,800, lvr_comp 13,530, lvr_bal 13,276 (doc/timing.rst).
       The largest savings left are a background factor engine with one
       shared multiplier in lvr_isn, narrower products in lvr_bal, and fewer
       window, min/max and snapshot flops in lvr_tel (about 1,060 per rail).
   * - Phase slice of lvr_pwm
     - 4,477 cells in the flow's synthesis of ``lvr_pwm_slice`` alone
       (``syn/slice``), against the budget of 1,500. It was 3,425 before the
       overlap (the duty left in each period, the room of the pulse in
       flight and the comparisons against the cap) and the tracked phases
       were added. The worst setup slack of the slice fell from +518 ps to
       +124 ps, on the path from the ``nlt_cap`` port through the rise
       decision. The slice now registers the cap (less the stretch) before
       the rise decision, and it gained the skip request, the cap floor and
       the capped flag. Neither the cells nor the slack have been measured
       again (``syn/slice`` was not run on this state).
   * - Small build with the transient response
     - The flat synthesis of the small build counted 142,295 cells with
       lvr_nlt, the automatic phase count and the load line, run while they
       were being built and not repeated on the final state. The worst setup
       slack then was +617 ps. doc/timing.rst still gives the figures of the
       earlier state.
       decision; registering the cap inside the slice would ease it.
   * - Large build and layout
     - 208,468 cells flat before this release's additions, so neither build
       fits a whole-block layout run. ``make pnr`` lays both out unit by
       unit (doc/timing.rst). Not every unit run has finished. The README's
       layout table gives each run's result, and a run missing from it has
       not passed.

Features of later releases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - ``make pnr``, ``make coverage`` and ``make formal``
   * - Mutant M31 of lvr_nlt
     - M31 (the sign of the lowest partial product of the fill command's
       path drop) survives the small-build suite and is waived: it moves
       ``nlt_fill_u`` only in its lowest bits, and no fill of the suite
       lands where that changes the result. A directed test of the fill
       arithmetic over many drops is missing.
   * - ``make pnr`` and ``make formal``
   * - ``make coverage`` and ``make formal``
     - Not built.
   * - Fault orders of three classes
     - ``make coverage`` counts the order in which lvr_prot detects fault
       classes. In the lvr_prot unit testbench, 127 of the 210 ordered
       triples (``cp_order_of_three``) and 2 of the 42 ordered pairs
       (input undervoltage before loss of feedback, loss of feedback before
       undervoltage) never arrive in a strict order. The testbench plays
       every triple, but its random gaps of 0 to 4 cycles often put two
       classes in one cycle, and undervoltage is judged only while the rail
       is ON or in soft-stop, so an undervoltage after another class has
       shut the rail down is not detected. The orders need directed gaps
       of at least one cycle, and the design's answer to the orders that
       cannot be detected should be stated in the specification.
   * - Coverage of the whole suite
     - ``make coverage`` has not been run on the data of a whole ``make
       test`` yet. On nine small-build tests alone it gave 67.5% of lines
       and 86.2% of branches of ``rtl/``, with the sine table of
       lvr_tel_sine and the registers of lvr_reg_rail missed most, so the
       90% figure is open.
   * - Build time of the covered harness
     - With line and user coverage, one generated file of the large
       harness (the covergroup classes) takes about 18 CPU minutes at -O2,
       which puts the harness build on the critical path of ``make test``.
       Compiling Verilator's slow-path files at a lower optimization level
       is the likely fix.
   * - Cover points of conduction mode and pulse skipping
     - Changes between continuous and discontinuous conduction
       (RAIL_STATUS[16]) and pulse skipping have no cover point, because
       the signals they would be written against are not in the design yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Discontinuous-conduction mode
     - The scoreboard takes lvr_comp_dcm's light flag and command as seen
       at each boundary, so the detection rule and the command's
       arithmetic are checked bit for bit only by lvr_comp_dcm's own
       checker. The scoreboard holds them to the plant's operating point
       within a band (see the test plan's light-load section), and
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
   * - Cap after a stretched pulse, late samples
     - lvr_pwm takes the stretch of the last pulse off the cap, which is
       exact when the cap comes from that pulse's sample. When the next
       pulse rises before its predecessor's sample has reached the cap
       (a tail and off-time shorter than the late-sample bound of the
       transient response's specification), it still gets the cap of an
       older sample, as every pulse does in that case.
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
   * - Predicted peak of a capped pulse
     - The cap assumes the sample at the first edge of the strobe cycle,
       while the overcurrent prediction takes the sample as the middle of
       the pulse. A pulse capped to exactly the limit can therefore predict
       up to half a cycle of current slope above the limit and count as an
       event, where the off-time's fall does not absorb it.
   * - Cap after an overlap pulse cut at the hand-back
     - ``nlt_overlap_cap_300khz`` passes its checks, but on the small build
       the rail trips undervoltage after the overlap. The overlap pulses
       rise with the cap (about 274 cycles) and are cut at the hand-back
       right after their strobe, yet lvr_nlt takes their tail from
       ``isn_ton`` at the rise (about 137 cycles), and lvr_pwm takes only a
       stretch, never a cut, off the cap. The normal pulses that follow are
       capped to 55, 40 and 25 cycles against a command of 94, and the
       output collapses. Before the cap held every pulse the same step
       passed. Letting the overlap pulses run to their cap (the revert in
       the row of the large-build steps) would make the tail right.
   * - Reset slope thresholds
     - The reset slope thresholds (5 codes over two samples, 31 mV/us) are
       above what the specification's rule gives every harness board and
       both core boards (one code), so a board left at reset misses steps
       below about a third of full load on 6 mF and every full step on the
       core boards. The transient tests program the rule's values, with
       which the slews at the reset REF_SLEW start events (failing tests
       above).
   * - Scoreboard gaps of this release
     - Every pulse outside an overlap is predicted exactly, but overlap
       pulses are checked against an upper bound and the guard's rules, not
       predicted, and the kept on-time at the end of an overlap has no
       lower bound.
   * - Input power in diode emulation
     - ``tel_de_pin_500khz`` (small build, 12 V to 0.75 V, 100 nH, 500 kHz)
       now reads Pin 4.080 W against 4.054 W in the plant (0.6% of the
       reading) and the energy as a mean power of 3.897 W against 3.823 W
       (1.9%), both far inside 0.5% of full scale. The earlier reading, 5 to
       8% low, is no longer seen on the small build. Which change removed
       it, and what makes the energy rate 1.9% high while the window's Pin
       is 0.6% high, has not been traced yet. The large build's run of this
       test still ends on overvoltage at light load.
   * - Loop measurement margin
     - Large rail 1's phase at 61 kHz is 4.79 degrees from theory against
       the 5 degree limit of the telemetry specification.
   * - Telemetry model tolerance
     - lvr_tel samples each quantity once in a 128-cycle frame at a cycle
       the specification does not fix, so the reference model checks each
       snapshot register against the range the inputs took in the frame
       rather than exactly. The loop identification sums are checked
       exactly.
   * - Untested corners
     - The energy register's saturation (E_SAT) would take about 14 days of
       simulated time and is not tested.
   * - Harness rebuilds in place
     - Verilator's build of the harness does not follow the testbench
       headers, so a build folder built before a header change can crash
       every test after an in-place rebuild. Delete the folder first. A
       clean build, as CI does, is not affected.
   * - Soft-stop needs the reference
     - SOFTSTOP ends only when lvr_ref reports ``ref_stop_done``.
   * - APB transfer flops
     - The five flops that carry an APB transfer from its setup phase to its
       access phase load every cycle, also in reset, and have no reset. This
       lets an access in the first cycle after reset complete. They hold a
       defined value after the first clock edge in reset, and the reset
       synchronizer gives at least two.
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
   * - Reset recovery in layout runs
     - ``rst_n`` is a false path in every run, so recovery and removal of
       the synchronized reset at the flops are not timed anywhere.
   * - Unit outputs after logic
     - ``comp_swap_taken``, ``reg_fault_clr``, ``reg_tel_wr``, ``tel_irq``
       and the telemetry window read reach another unit through logic after
       their flops (doc/timing.rst, Unit outputs). The unit runs time them
       within the budgets, but they are not registered as the architecture
       asks.
   * - Lint with checkers
     - Linting the RTL together with the bound checkers gives Verilator's
       SYNCASYNCNET on ``rst_n``, because the checkers sample the reset at
       the clock. The lint target lints the RTL alone.
