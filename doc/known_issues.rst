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
   * - ``top_small.downslew_light_load_de``
     - The down-slew no longer trips overvoltage, because the reference's
       motion is fed forward, forced conduction holds until the output is
       back in the window and the integrator returns to its diode-emulation
       value. But at 2% load the loop in diode emulation swings about
       10 mV with a period near 150 us, so the mean output is 4.5 mV below
       0.8 V against the test's 2 mV. The committed coefficients are
       designed for continuous conduction, where the gain from on-time to
       output is higher and does not depend on the load. A gain schedule
       for diode emulation is the likely fix.
   * - ``top_large.downslew_light_load_de``, ``top_large.isn_de_body_diode``,
       ``top_large.isn_de_synchronous``, ``top_large.tel_t4_de_v0750_l002``,
       ``top_large.tel_t4_de_sync_v0750_l002``,
       ``top_large.tel_de_pin_500khz``, ``top_large.tel_t4_de_v1000_l001``,
       ``top_small.tel_t4_de_v1000_l001``
     - With diode emulation enabled at 1 to 2% load, a rail (rail 1 on the
       large build) leaves soft-start with a command near the
       continuous-conduction on-time, which the integrator winds down at
       only about 2.7 mV/us, so the output climbs about 1 mV/us until
       overvoltage latches the rail. The current and telemetry figures of
       these tests were within their limits on every rail while it ran.
   * - ``top_small.softstart_handover``, ``top_large.softstart_handover``
     - The hand-over limit of the reference generator: at no load the small
       build's output dips 9.7 mV after the DAC reaches the setpoint,
       against a limit of 1.65 mV, and on the large build rail 1 trips
       overvoltage during the no-load soft-start. Same cause as above.
   * - ``top_small.vin_uv_no_false_uv``
     - The restart after the input undervoltage goes into a 0.60 V
       pre-biased output at no load. The start presets the integrator to the
       continuous-conduction on-time, and the command filter is now filled
       with that preset instead of being diluted by zeros, so the output
       overshoots in diode emulation and overvoltage latches the rail
       (STATUS 0x124). A start into diode emulation needs a preset that
       depends on the load.
   * - ``top_small.softstop_forced_conduction``, ``top_large.softstop_forced_conduction``
     - On the small build with DE_EN clear, the minimum on-time (128/32
       cycles at 12 V and 1 MHz, about 120 mV of average output) holds the
       output near 128 mV while the soft-stop reference goes to zero, so
       overvoltage trips in the reset window at a DAC code of 310. The
       soft-stop must end, or the phases skip pulses, once the command falls
       below the minimum on-time. On the large build with DE_EN set the rail
       never reaches ON, as in the diode-emulation rows above.
   * - ``top_small.integrator_clamp_max_duty``
     - The release overshoots 2.50 mV against 0.82 mV for an unclamped
       reference step of the same size. At release the integrator is at the
       ceiling, below its steady value, so this is not windup. The rise
       comes while Vin is still returning at 5 mV/us and the feed-forward
       lags it. The large build passes (0.93 mV against 2.77 mV).
   * - ``top_small.period_change_running``, ``top_large.period_change_running``
     - The design keeps regulating through 200, 600 and 400 cycle periods
       (command generations in lvr_pwm). One pulse (two on the large
       build) fails the scoreboard's per-pulse check, because the
       scoreboard rebuilds a phase's period start from lvr_phm's offset one
       rail period before lvr_pwm uses that offset. The scoreboard needs the
       offset rule of the PWM specification.
   * - ``top_small.oc_phase_300khz``
     - Every overcurrent figure is right (three cuts in flight, the fault on
       the third event). One pulse during soft-start, before any
       overcurrent, is off the scoreboard's per-pulse prediction by two
       on-time LSB. The cause, the scoreboard's rebuilt period start or
       lvr_pwm, was not found. The large build passes.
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
   * - Mutant M31 of lvr_nlt
     - M31 (the sign of the lowest partial product of the fill command's
       path drop) survives the small-build suite and is waived: it moves
       ``nlt_fill_u`` only in its lowest bits, and no fill of the suite
       lands where that changes the result. A directed test of the fill
       arithmetic over many drops is missing.
   * - ``make coverage`` and ``make formal``
     - Not built.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Diode emulation at light load
     - See the failing tests above. Every light-load diode-emulation start
       and slew is at risk of overvoltage with the committed coefficients.
       An averaged model of the stage in discontinuous conduction (a
       current source into the output capacitor, 0.6 V diode) puts the
       small build's crossover at 0.8 V and 2% load near 4.1 kHz with 15.5
       degrees of phase margin (9.8 degrees at 1%), because the integrator's
       zero near 35 kHz leaves two integrators in the loop there. Scaling
       the gains while in diode emulation (Ki by 1/4, Kp and Kd by 4) gives
       73.5 degrees in that model. This is analysis in
       ``dv/tb/comp_design.py``'s loop model only, not tried in the RTL.
   * - Transient hand-back
     - The event hands back one sample after the output turns (reset
       exit band and longest event of 255). When the load is still moving at
       that moment the hand-back is early (see the failing tests). The
       fast add outside an event still lets the output rise 5 to 24 mV
       (``phm_fast_add_*``), because the fill corrects the path drop but
       the new phases' currents still settle.
   * - Overlap cap after a stretched pulse
     - ``isn_ton`` is the on-time at the rise, so a normal pulse stretched
       into an overlap leaves the next cap too long by the stretch (stated
       in the transient response's specification).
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
