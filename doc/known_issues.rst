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
   * - ``top_large.downslew_light_load_de``, ``top_large.isn_de_body_diode``,
       ``top_large.isn_de_synchronous``, ``top_large.tel_t4_de_v0750_l002``,
       ``top_large.tel_t4_de_sync_v0750_l002``,
       ``top_large.tel_de_pin_500khz``, ``top_large.tel_t4_de_v1000_l001``
     - With diode emulation enabled at 1 to 2% load, a rail (rail 1 on the
       large build) left soft-start with a command near the
       continuous-conduction on-time, which the integrator wound down at
       only about 2.7 mV/us, so the output climbed about 1 mV/us until
       overvoltage latched the rail. The discontinuous-conduction mode
       (gain set, presets and command) addresses this cause. These rows
       were not rerun on the large build with it (see the report of the
       light-load work), so they stay listed.
   * - ``top_small.tel_t4_de_v1000_l001``
     - 1.0 V at 1% load (0.25 A per phase) in diode emulation with the body
       diode still latches on overvoltage before the telemetry window with
       the discontinuous-conduction mode in place. The 0.75 V points at 2%
       load pass. The cause was not traced in this release.
   * - ``top_small.softstart_handover``, ``top_large.softstart_handover``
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
       comes while Vin is still returning at 5 mV/us. lvr_ff takes every
       Vin sample (one each 32 cycles) straight into the reciprocal (six
       cycles) and the scale and ceiling engine (a few cycles), so the lag
       is not in the feed-forward path; the remaining candidate is the
       PWM's latch of the on-time at each phase's period start (up to one
       period, 1 us here), which was not changed. The large build passed
       before this release's changes (0.93 mV against 2.77 mV) and was not
       rerun.
   * - ``top_small.period_change_running``, ``top_large.period_change_running``
     - The design keeps regulating through 200, 600 and 400 cycle periods
       (command generations in lvr_pwm). One pulse (two on the large
       build) fails the scoreboard's per-pulse check, because the
       scoreboard rebuilds a phase's period start from lvr_phm's offset one
       rail period before lvr_pwm uses that offset. The scoreboard needs the
       offset rule of the PWM specification.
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
   * - ``top_small.isn_shed_fault_readd``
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
       ``top_large.nlt_step_v1000``, ``top_large.nlt_fast_add_four_phases``,
       ``top_large.nlt_fast_add_three_phases``,
       ``top_large.nlt_bumpless_load_line``,
       ``top_large.nlt_commit_mid_transient``,
       ``top_large.nlt_stepup_fit_v0750``
     - On large rail 0 a 150 A to 600 A step in 0.5 us trips undervoltage
       with the transient response on. The event starts and every enabled
       phase joins the overlap. At an earlier state of this release the
       same steps dipped 31.8 to 33.6 mV with a bumpless hand-back and no
       trip. Between the two, the overlap cap was made to count from the end
       of the sampled pulse, overlap pulses in flight were cut at the end of
       an overlap, and the tests began to program PH_IND with the board's
       120 nH, which shortens every cap by a fifth. Which of these costs the
       rail its margin was not found; an early hand-back while the load is
       still ramping is the other suspect (see the next row). In
       ``nlt_stepup_fit_v0750`` the 150 A step on 6 mF does not reach the 5
       code slope threshold, so no event starts.
   * - ``top_small.nlt_step_v0600``, ``top_large.nlt_stepup_fit_v1000``,
       ``top_large.nlt_release_fit_v1000``
     - The same early hand-back: the output turns before the load has
       finished moving, and after the hand-back it departs 2 to 13 mV
       further than it was at the hand-back, against the architecture's
       1 mV.
   * - ``top_large.nlt_release_fit_v0750``
     - A 150 A release on large rail 0 does not reach the slope threshold,
       no blank starts, and the linear loop trips overvoltage.
   * - ``top_small.nlt_slew_no_event_light_max``,
       ``top_small.nlt_slew_no_event_heavy_max``,
       ``top_large.nlt_slew_no_event_light_max``,
       ``top_large.nlt_slew_no_event_heavy_max``
     - The largest REF_SLEW (1.6 V/us) is far above the fastest rise the
       boards allow (0.02 to 0.24 V/us), so undervoltage trips while the
       reference runs away from the output. No transient event starts,
       which is what the tests are about. The specification names no
       maximum slew rate; it should, or undervoltage should follow the
       output during a slew.
   * - ``top_small.nlt_overlap_cap_300khz``, ``top_small.nlt_stepup_fit_v0750``
     - Every criterion of the step passes (peak phase current 33.9 A
       against 60 A), but the overlap lasts 144 cycles, shorter than one
       300 kHz pulse, so no pulse falls inside it and the test's own check
       that the pin checks saw an edge inside an overlap fails.
   * - ``top_large.phm_auto_count``, ``top_large.phm_auto_limits``,
       ``top_large.phm_fast_add_after_sag``,
       ``top_large.phm_fast_add_from_three``
     - Every phase-count check of these tests passes. One pulse after a shed
       (or a few after a fast add) is one guard unit below the scoreboard's
       prediction (803 against 804 or 805) and rose 8 cycles late. The
       scoreboard's rebuilt period start after re-spacing is suspected, as
       in ``period_change_running``, but not confirmed.
   * - ``top_large.phm_ramp_during_auto_add``
     - During the setpoint ramp no ordinary add happens on rail 0 after the
       filtered current passes the threshold, where the test expects one
       (the small build passes). The cause was not found; earlier in this
       release the same test tripped overvoltage on rail 0 with one or two
       of twelve phases running.
   * - ``top_large.phm_fast_add_capacity``
     - The fast add itself is right (1 to 12 phases at 48.25 A, every
       phase pulsing within a period, the output rising 12.8 mV), but the
       active count that NLT_STATUS shows when the test reads it is 11, not
       12. An ordinary shed after the dwell at that light load is the likely
       reason, which would make the test's expectation wrong rather than
       the design, but this was not settled.

Targets and budgets missed
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - figure
   * - Area of the small build
     - ``make synth`` counts 116,354 cells flat (139,026 in the hierarchical
       netlist) against the budget of 55,000. lvr_pwm 23,391, lvr_isn
       23,036, lvr_tel 18,799, lvr_ff 16,621, lvr_bal 13,363, lvr_comp
       13,272, lvr_reg 13,184 (doc/timing.rst). lvr_pwm went from 27,895 and
       lvr_phm from 22,377 to 10,981 on the large build, but the current
       path and telemetry added more than that. The largest savings left are
       a background factor engine with one shared multiplier in lvr_isn,
       narrower products in lvr_bal, and fewer window, min/max and snapshot
       flops in lvr_tel (about 1,060 per rail).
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
   * - Large build and layout
     - 208,468 cells flat before this release's additions. ``make pnr`` is
       not built, and neither build fits a whole-block layout run of about
       60,000 cells.

Features of later releases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Mutant M31 of lvr_nlt
     - M31 (the sign of the lowest partial product of the fill command's
       path drop) survives the small-build suite and is waived: it moves
       ``nlt_fill_u`` only in its lowest bits, and no fill of the suite
       lands where that changes the result. A directed test of the fill
       arithmetic over many drops is missing.
   * - ``make pnr``, ``make coverage`` and ``make formal``
     - Not built.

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
   * - Reset slope thresholds
     - The reset slope thresholds (5 codes over two samples, 31 mV/us) are
       reached by a step of a third of either harness board's full load.
       Smaller steps on large rail 0's 6 mF start no event.
   * - Scoreboard gaps of this release
     - NLT_STATUS and STATUS bits 15 and 16 are read by the register tests
       but not compared by the scoreboard. Overlap pulses are checked
       against an upper bound and the guard's rules, not predicted, and
       the kept on-time at the end of an overlap has no lower bound.
   * - Input power in diode emulation
     - ``tel_de_pin_500khz`` (small build, 12 V to 0.75 V, 100 nH, 500 kHz)
       reads Pin 3.854 W against 4.055 W in the plant, and the energy as a
       mean power 3.52 W against 3.82 W. Both pass against 0.5% of full
       scale, but they are 5 to 8% low relative to the plant.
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
       simulated time and is not tested. The scoreboard does not compare reads of ISN_TOTAL and PH_CURRENT.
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
   * - Compensator rounding corner
     - A change of the rounding of the first p x D pass shows only about
       once in 2^17 samples. No directed test targets it.
   * - Lint with checkers
     - Linting the RTL together with the bound checkers gives Verilator's
       SYNCASYNCNET on ``rst_n``, because the checkers sample the reset at
       the clock. The lint target lints the RTL alone.
