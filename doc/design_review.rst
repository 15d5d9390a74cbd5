Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and worked concrete cases through it. A second review of the plan
against the requirements followed. Each row below is a fault that was shown
with a failing case, restated in this block's terms, with the fix that the
design carries and the test or run that covers it. "Not yet covered" stays
until a test exists and passes.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - The front end added the reference's sub-LSB remainder to the error, so
       the calibrated error was never zero (0.1 mOhm x 313.7 A of droop leaves
       +0.37 or -0.13 mV). The integrator had no rest point and the ADC code
       toggled between 0 and -1 at almost every loaded point.
     - high
     - The calibrated zero code maps to exactly zero and nothing finer than an
       ADC LSB enters the error path. Trim, margin and droop go through the
       13-bit, 0.25 mV DAC with hysteresis.
     - ``trim_sub_lsb``, the ``target1_*`` points, and ``ll_review_case``
       with the droop at 0.367 mV past a 0.5 mV step (top, both builds)
   * - 2
     - The sample boundary was when the front end delivered, but the MAC
       window came up to 15 cycles later, so a swap or commit at the next
       boundary made one sample use bank A for Kp x e and bank B for the rest.
     - high
     - The boundary is the rail's MAC window start. The context is captured
       there, and a commit or swap travels as a flag with the first sample
       after it. Each stage switches when the flag passes.
     - ``commit_swap_arrival_phases`` (top), ``comp_*_swap_every_boundary`` and ``comp_*_arrival_offsets`` (lvr_comp unit)
   * - 3
     - A shed, faulted or remapped phase stops pulsing, gets no strobe and no
       sample, and the running total keeps its last current.
     - high
     - lvr_isn retires a phase that stops switching by pushing a zero through
       its pipeline. The balance mean is over the phases in the total.
     - ``isn_shed_fault_readd`` and ``phm_shed_readd_steps`` (top, totals
       and telemetry within 0.026% of full scale of the plant after every
       automatic change, no add/shed oscillation), the total and count
       checks of the scoreboard and of the lvr_isn checker
   * - 4
     - At light load in diode emulation a down-slew cannot pull the output
       down, so the tracking OV check trips, and the OV response held the
       phases low without end. Pre-bias start drained the pre-bias through
       the low side.
     - high
     - Down-slew and soft-stop run in forced continuous conduction. The OV
       threshold comes down only when the output is back in the window, OV is
       blanked during pre-bias until the ramp crosses, and the OV low-hold
       ends at a release level.
     - ``prebias_start``, ``ov_trip_release`` and ``soft_start_stop`` (top); ``downslew_light_load_de`` (top) fails, see the known issues
   * - 5
     - When the error ADC stalled, the PWM kept applying the last on-time, and
       a restart switched open-loop with no samples.
     - high
     - A stale on-time command stops the rail. Every start clears the
       compensator and waits for fresh samples. Loss of feedback is a fault.
     - ``eadc_stall`` (top), ``comp_*_start_fresh`` (lvr_comp unit)
   * - 6
     - The pulse guard counted coarse cycles, so a fine code of 31 turned a
       4-cycle minimum off-time into 3.03 cycles. Maximum duty was per pulse,
       so an overlap reached 98% against 90%, and a shortened period kept a
       full pulse.
     - high
     - Guard arithmetic in 1/32-cycle units on the real edges, carry
       included. Maximum duty limits the on-time within each of the phase's
       own periods.
     - ``pwm_*_min_off_fine31``, ``pwm_*_max_duty``, ``pwm_*_respace_short`` and ``pwm_*_random_guard`` (lvr_pwm unit), and the pin checks of every top-level test
   * - 7
     - Balance with an integrator alone settles no faster than 2L/R (about
       757 us for 123 nH and 0.3 mOhm), and a current ADC across the DCR
       cannot see a DCR mismatch.
     - high
     - Integrator plus proportional term. The current ADC reads the stage's
       current monitor.
     - the ``target3_*`` tests (top, both builds)
   * - 8
     - In diode emulation the mid-on-time sample is half the peak, not the
       period average (about 3% of per-phase full scale).
     - medium
     - Samples taken in diode emulation are scaled to the period average for
       Iout and the totals (row 26 corrects the factor).
     - ``isn_de_body_diode``, ``isn_de_synchronous`` and the diode-emulation
       ``tel_t4_de_*`` points (top)
   * - 9
     - At 2 MHz and 0.5 V only 4.2 cycles of pulse remain after the strobe,
       less than the response and conversion time, so cycle-by-cycle phase
       overcurrent could not cut the pulse.
     - medium
     - Compare a predicted peak, cut the pulse if it is still on, else skip
       the next one, and escalate after a count.
     - ``oc_phase_2mhz_0v5`` and ``oc_phase_300khz`` (top),
       ``prot_*_oc_predicted_peak`` and ``prot_*_oc_count`` (lvr_prot unit),
       ``pwm_*_oc_cut`` and ``pwm_*_oc_skip`` (lvr_pwm unit)
   * - 10
     - The MAC budget did not close: a 40-bit derivative state needs three
       passes, the error difference needs 19 bits, the derivative state's
       rounding has a gain of 1/(1-p), and the latency was 34 against 32.
     - medium
     - 35-bit derivative state with floor rounding and p <= 1 - 2^-6,
       saturated difference, windows aligned to arrivals, latency 22 of a
       24-cycle budget.
     - ``comp_*_scipy`` (lvr_comp unit, worst 0.506 LSB against 1), the 24-cycle latency property of the top-level checker (worst 22 over the suite)
   * - 11
     - Anti-windup watched only the compensator's clamp, so when the PWM cut
       the pulse at maximum duty the integrator kept winding up.
     - medium
     - The upper clamp on u is the lower of the bank's limit and the duty
       ceiling from lvr_ff.
     - ``integrator_clamp_max_duty`` (top), ``comp_*_ceiling_windup`` (lvr_comp unit)
   * - 12
     - A 150 A to 650 A step with 3 of 16 phases active: the overlap covered
       only 3 phases and the phase manager added one per dwell, so the rail
       tripped UV.
     - high
     - On an undershoot every mapped phase is added at once.
     - ``nlt_fast_add_three_phases`` (top, large build; every phase joins
       the overlap, but the rail trips undervoltage, see the known issues)
   * - 13
     - A new phase ramped in from zero on-time in forced continuous conduction
       drives its own current negative (about -42 A).
     - medium
     - Ramp-in runs in diode emulation.
     - ``phase_rampin_no_negative`` and ``ramp_during_phase_add`` (top)
   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 14
     - A shorted high-side switch at start-up pulls the output towards 12 V.
       The ramp never crosses the output, so the pre-bias blanking of the
       overvoltage check never ends, and with no pulses there are no current
       samples either.
     - high
     - Every start parks the DAC at an absolute limit (PROT_OV_ABS) before the
       ramp and every 64 samples while pre-bias holds, and that check is never
       blanked. Pre-bias also ends when the ramp reaches its target.
     - ``hs_short_startup`` (top), ``prot_*_park_absolute_ov`` (lvr_prot unit)
   * - 15
     - A shutdown by one class (say overcurrent set to retry) lets the output
       discharge while the reference holds, so undervoltage fires, latches
       the rail and fills its capture with a false event.
     - high
     - Undervoltage is evaluated only in ON and SOFTSTOP while switching is
       permitted and pre-bias is clear.
     - ``vin_uv_no_false_uv`` (top), ``prot_*_no_uv_when_off`` (lvr_prot unit)
   * - 16
     - The two p x D passes issued before the sample arrived used the old
       bank while the boundary selected the new one for the other passes
       (p = 0.5 against 0.9 with D = 1000 LSB gives a 400 LSB error).
     - high
     - The coefficient set is fixed at the boundary and every pass of the
       sample, both p x D passes included, issues after it.
     - ``comp_*_swap_transient`` (lvr_comp unit)
   * - 17
     - In diode emulation, input power computed from the current already
       scaled to a period average by d Vin / Vout is a third low (1.56 W
       against 2.34 W at 12 V, 4.69 A mid-on-time, d = 0.0417).
     - medium
     - Telemetry computes Pin and energy from the calibrated mid-on-time
       current before diode-emulation scaling.
     - ``tel_de_pin_500khz`` and the ``tel_t4_de_*`` points (top)
   * - 18
     - Found during design: if the DAC returned to the ramp after the third
       PARK sample, the first RAMP sample could still have been converted
       against PROT_OV_ABS. On a pre-biased output it would clear pre-bias
       falsely and un-blank the tracking OV check, whose low hold sinks
       current.
     - medium
     - The DAC returns to the ramp after the second PARK sample, and the
       third is discarded for settling.
     - not yet covered by a directed test

Found by the closed-loop tests
------------------------------

These faults were not found by a review but by the top-level tests, and
their fixes changed the architecture. The changes have not had a review of
their own.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 19
     - A start from a cleared integrator asks for almost no on-time, so a
       loaded, partly charged output falls behind the ramp when pre-bias
       clears and trips undervoltage. At the end of soft-start the
       integrator holds the diode-emulation on-time, which is wrong for
       forced continuous conduction (113 mV overshoot on the large build).
     - high
     - The integrator is preset to the reference at a start and when the
       rail leaves diode emulation.
     - ``restart_into_prebias_load``, ``prebias_start`` and
       ``soft_start_stop`` (top), ``comp_*_preset_*`` (lvr_comp unit)
   * - 20
     - The output ripple toggles the error code in step with the rail's
       period starts. A phase latches one command per period, so it takes
       the one-sample proportional kick for a whole period or misses it,
       which leaves up to 30 t_on LSB of offset and a slow limit cycle of
       0.4 to 0.5 LSB at several target 1 points.
     - high
     - Each compensator output is replaced by the mean of the rail's last
       16 (first as ``lvr_cmd_avg``, now the command filter of lvr_ff, see
       row 30).
     - the ``target1_*`` points, ``trim_sub_lsb`` and
       ``slew_exact_endpoint`` (top)
   * - 21
     - At no load in the diode-emulation soft-start every pulse is at the
       minimum on-time and freewheels through the body diode, so the
       output falls 50 mV behind the ramp and undervoltage stops the start.
     - high
     - Undervoltage is not judged during soft-start.
     - ``softstart_handover`` (top), ``prot_*_uv_softstart_blanked``
       (lvr_prot unit)

Second review: the current path and the transient mechanisms
-------------------------------------------------------------

Before the current path, the nonlinear transient response, automatic phase
management and telemetry were built, the plan was checked once more against
the voltage loop as it had landed. Each row is a case worked through the
design as it stood then.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 22
     - A fast add went through the ordinary join: ramp-in from 1/16 of the
       on-time in diode emulation over 15 periods, and no pulse until the
       phase had settled on its offset (up to P + 11 cycles, 3.4 us at 300
       kHz). With large rail 0 running 4 of 12 phases, a 150 A to 600 A step
       is carried by the 4 old phases for about 1.3 us and the output dips
       about 64 mV, past the 50 mV undervoltage default.
     - high
     - A fast add skips ramp-in and diode emulation. Shed phases keep their
       offsets tracked in lvr_pwm, so a fast add is a permission change and
       the phase pulses within its current period.
     - ``nlt_fast_add_four_phases`` (top, large build: every mapped phase
       pulses within one period; the step still trips undervoltage, see the
       known issues), ``phm_fast_add_*`` (top), ``pwm_*_track_fast_add``
       (lvr_pwm unit)
   * - 23
     - A commanded slew lags by the loop's velocity error (62 to 78 mV at the
       reset slew rate with the earlier coefficients). A load-step detector
       takes that lag for a step: on a down-slew it blanks every phase, the
       error saturates and overvoltage shuts the rail down.
     - high
     - The reference's step per sample is fed forward into the integrator
       during a slew, a commanded slew never starts a transient event, and a
       down-slew keeps forced conduction until the output is back in the
       window.
     - the slew feed-forward: ``slew_exact_endpoint`` (top), ``comp_*_slew_feedforward`` (lvr_comp unit); no event on a slew: ``nlt_slew_no_event_light`` and ``nlt_slew_no_event_heavy`` (top, both builds, lag 20.7 and 25.9 mV); the ``*_max`` variants at the largest REF_SLEW start no event but trip undervoltage (known issues)
   * - 24
     - An overlap pulse can last up to the maximum duty (3 us at 300 kHz)
       while its phase current passes the current ADC's full scale in 0.5
       us. The only mid-on-time sample comes at 1.5 us, so cycle-by-cycle
       overcurrent acts after the stage carries 100 to 150 A.
     - high
     - During an overlap each pulse is also capped at (I_lim - I_last) L /
       (Vin - Vout) from the phase's last sample, counted from the end of
       the sampled pulse (row 38).
     - ``nlt_overlap_cap_1mhz`` and ``nlt_overlap_cap_300khz`` (top; small
       build 30.3 and 33.9 A against 60 A), ``pwm_*_overlap_cap`` (lvr_pwm
       unit)
   * - 25
     - With the integrator simply held through a transient event, the command
       at handback is the one from before the step. A 150 A to 600 A step on
       large rail 0 needs 49 mV more command for the path drop, the output
       sags 6 to 25 mV after handback, and the command history still holds
       event-size records.
     - high
     - At handback the integrator is preset to the reference plus the rail's
       total current times a path resistance register, and the command filter
       of lvr_ff is filled with the handback command (lvr_ff has the fill
       input). The path resistance is that of one phase over the active
       count (row 39).
     - ``nlt_step_v0750`` and ``nlt_release_fit_*`` (top, small build,
       bumpless), ``comp_*_fill_handback`` (lvr_comp unit); the large build
       and ``nlt_bumpless_load_line`` with the load line on still fail
       (known issues)
   * - 26
     - Diode emulation tri-states both switches, so the current freewheels
       through the body diode and falls at (Vout + 0.6 V) / L. Scaling the
       mid-on-time sample by d Vin / Vout reads 71% high at 12 V to 0.75 V
       (14.1 A against 8.2 A over six phases) and makes Pout equal Pin.
     - high
     - lvr_isn scales by min(1, d (Vin + VF) / (Vout + VF)) with VF a
       committed per-rail register (ISN_CTRL.VF, 0 for synchronous diode
       emulation).
     - ``isn_de_body_diode`` and ``isn_de_synchronous`` (top; the large build fails for the light-load loop of row 27, see the known issues), ``tel_de_pin_500khz`` (top)

Review of the voltage loop as built
-----------------------------------

A read of the landed voltage loop, its tests and its synthesis results found
the rows below. Rows 34 to 36 were found by the tests written for them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 27
     - A 1.00 to 0.80 V down-slew at 10 mV/us and 2% load with diode
       emulation enabled. When diode emulation returned after the slew, the
       integrator still held the forced-conduction on-time (73 ns against
       about 40 ns) and overvoltage tripped.
     - high
     - The reference's motion is fed forward into the integrator, forced
       conduction holds after a down-slew until a sample is within 1 mV,
       and a return to diode emulation restores the integrator kept when
       the rail last left it.
     - ``downslew_light_load_de`` (top) no longer trips, but still fails on
       the diode-emulation loop at light load (known issues);
       ``comp_*_slew_feedforward`` and ``comp_*_return_to_de`` (lvr_comp
       unit)
   * - 28
     - About twenty top-level tests widened the output voltage window to
       127.5 mV, which hid every trip in the 50 mV reset window.
     - high
     - Every test runs with the reset window unless it is about the window,
       the bring-up load ramp is 1 A/us, and the soft-start hand-over limit
       is stated in the reference generator's specification.
     - every top-level test; the trips this exposed are rows 34 to 36 and
       the known issues
   * - 29
     - An integrator clamped at maximum duty, then released, overshot a
       1.2 V rail by 49.1 mV. The integration during the sag before the
       clamp engaged was kept above the ceiling and released as overshoot.
     - medium
     - The integrator itself is limited to min(INT_MAX, U_MAX, ceiling).
       The release may not overshoot more than an unclamped reference step
       of the same size.
     - ``integrator_clamp_max_duty`` (top; the small build still fails on
       the feed-forward's lag behind the returning Vin, see the known
       issues), ``comp_*_integrator_ceiling`` (lvr_comp unit)
   * - 30
     - The 16-record command average sat outside every unit, with no
       registers and no mutants, its delay was misstated (7.5 sample periods,
       not half of one), and after a start it averaged the preset command
       with zeros.
     - medium
     - The command filter is part of lvr_ff with a programmable length
       (FF_CTRL.FILT), filled with the preset command at every start, with a
       fill port for the later handback. The coefficients were redesigned
       with its delay (53.6, 53.4 and 52.0 degrees of phase margin).
     - ``command_filter_len*`` and the ``target1_*`` points (top),
       ``ff_filter_*`` (lvr_ff unit), ``tel_lid_loop*`` (measured margin)
   * - 31
     - With the error ADC stalled during an overvoltage hold, the phases
       stayed low forever, because loss of feedback is not judged in
       SHUTDOWN.
     - medium
     - The hold ends after PROT_OV_HOLD x 1024 cycles and the phases go off.
     - ``ov_hold_stalled_stream`` (top), ``prot_*_ov_hold_limit`` (lvr_prot
       unit)
   * - 32
     - lvr_pwm carried every rail setting through five stages per phase and
       computed a duty product per phase; lvr_phm computed a 28 x 4 product
       per phase every cycle; lvr_ff had five multipliers.
     - medium
     - Limits held per rail and the duty limit by shift-add in one phase
       slice module; phase targets from one shared sweep; one background
       multiplier in lvr_ff.
     - ``make synth`` (doc/timing.rst); the area budgets are still missed,
       see the known issues
   * - 33
     - The top level never changed the period while running and produced
       only two relative arrivals of the rails' samples.
     - low
     - Tests added.
     - ``period_change_running`` and ``relative_arrivals`` (top)
   * - 34
     - A PWM_PERIOD commit while running: lvr_ff scaled the on-time for the
       new period from the flagged record, but lvr_pwm used the new period
       only from the second wrap, so two periods ran three times the
       on-time and overvoltage latched the rail.
     - high
     - A period start latches only a command of the generation of the
       period in use (Command generations in the PWM specification).
     - ``period_change_running`` (top; a scoreboard limit remains, see the
       known issues), ``pwm_*_period_change`` (lvr_pwm unit)
   * - 35
     - The current sample strobe was at R + floor(on / 64), up to one cycle
       before the middle of the pulse, so every mid-on-time sample read low
       (0.15 A per phase at 25 A on the small build).
     - medium
     - The strobe is at the cycle nearest the middle.
     - ``isn_shed_fault_readd`` and the ``tel_t4_*`` points (top),
       ``pwm_*_strobe_outputs`` (lvr_pwm unit)
   * - 36
     - A rail that latched a fault with a pulse in flight dropped
       ``stage_en`` at once, so the stage went off before the guard's fall
       and the pulse at the pins was shorter than the minimum on-time.
     - medium
     - The stage enable stays on through the pulse and the cycle of its
       fall, like the drive.
     - ``isn_err_temp_range`` (top, large build), the stage-enable property
       of the lvr_pwm checker

Found while building the transient response and the phase count
---------------------------------------------------------------

The closed-loop tests of lvr_nlt and the automatic phase count found the
rows below. Their fixes changed the architecture and have not had a review
of their own.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 37
     - An overlap that handed back only when the error was inside a 3 mV
       band left six phases carrying 50 to 69 A into a 150 A load on the
       small build, and the output overshot to 0.948 V at 0.75 V. Overlap
       pulses in flight also kept their full on-time after the hand-back.
     - high
     - The reset exit band and longest event are 255, so an event hands
       back one sample after the output's extreme, where the inductor
       current meets the load. Overlap pulses in flight when the overlap
       ends are cut back to the normal on-time they took.
     - ``nlt_step_v0750`` and the ``nlt_stepup_fit_*`` and
       ``nlt_release_fit_*`` tests (top), ``pwm_*_overlap_*`` (lvr_pwm unit)
   * - 38
     - The overlap cap counted from the phase's mid-on-time sample, but a
       phase rises again from the end of its last pulse, so the current
       ratcheted up over successive overlap periods to 69 A on the small
       build and 111 A on the large one against the 60 A limit.
     - high
     - The cap counts from the end of the sampled pulse: the time to the
       limit from the sample less the rest of that pulse's rise.
     - ``nlt_overlap_cap_1mhz`` and ``nlt_overlap_cap_300khz`` (top)
   * - 39
     - A fast add from one phase at 48 A gave every new phase the on-time
       that carried one phase's 72 mV path drop, so the output rose 50 mV
       and overvoltage latched the rail (30 mV from three phases).
     - high
     - NLT_RPATH is the path of one phase, divided by the active count, and
       every fast add outside an event fills the compensator and the
       command filter with the command for the new count.
     - ``phm_fast_add_capacity``, ``phm_fast_add_after_sag`` and
       ``phm_fast_add_from_three`` (top)
   * - 40
     - The first reset slope threshold (20 codes over two samples, 125
       mV/us) was steeper than the output of either harness board falls
       under a full step (75 and 90 mV/us), so no event started and the
       step tripped undervoltage.
     - medium
     - The reset slope thresholds are 5 codes (31 mV/us).
     - the ``nlt_step_*`` tests (top)
   * - 41
     - The checker of lvr_phm compared the interleave targets with the
       current PHASE_MAP while the specification computes them from the
       inputs of an earlier cycle, so it fired after PHASE_MAP traffic.
     - low
     - The checker takes the map of the inputs.
     - ``reg_random_traffic`` and ``vin_uv_during_softstart`` (top, large
       build)

Third review: light load, pulse skipping, slews and layout
-----------------------------------------------------------

The first release's tests showed the loop failing at light load in diode
emulation, soft-stop held above zero by the minimum on-time, fast up-slews
tripping undervoltage and both builds too large for one layout run. The
fixes were given with the requirements to one reviewer, who worked the
cases below through them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 42
     - At 12 V to 0.80 V, 500 kHz and 1 A with diode emulation on, the
       discontinuous command is about 49 ns and the continuous one 133 ns.
       A down-slew forces conduction with the integrator still at 49 ns, so
       the stage pulls toward 0.29 V and undervoltage trips, and when the
       slew ends diode emulation resumes at about 125 ns and delivers 7 A
       into 1 A. Soft-stop from light load, a start with diode emulation
       disabled at no load and a hand-back into diode emulation do the
       same.
     - high
     - The mode is the conduction actually applied. Every switch between
       diode emulation and forced conduction, every start and every
       hand-back presets the integrator and fills the command filter with
       the command of the applied mode, at a sample boundary. The gain set
       and the slew feed-forward follow the applied mode.
     - ``light_softstop_light``, ``light_prebias_no_load``,
       ``light_swap_mode_change``, ``downslew_light_load_de`` and
       ``light_lid_dcm`` (top, small build); not yet passing:
       ``light_slew_de``, ``light_softstart_fc_body``,
       ``light_softstart_fc_sync``, ``light_nlt_handback_de``, see the
       known issues
   * - 43
     - A 0.75 to 1.05 V slew at 0.5 V/us on a board that rises at most
       0.2 V/us: the output's lag passes the error ADC's 128 mV range after
       about 0.43 us, and a saturated sample counts as undervoltage. Were
       saturation excused, the threshold would jump back to the reference
       as soon as the error re-entered the range, always more than the
       window behind, and trip at once.
     - high
     - During an up-slew the undervoltage threshold is held at the
       reference of the last good sample, so it fires beyond the window
       plus the gap. A saturated sample counts only while that bound is
       inside the converter's range. The hold ends with a sample inside the
       window or when an allowance of PROT_SLEW per sample covers the gap.
       Overvoltage on a down-slew is the mirror.
     - ``nlt_slew_collapse_uv`` (top, both builds: a fault load at the
       slew's middle trips undervoltage 48.0 us later, within the
       allowance), ``nlt_slew_no_event_light_max`` and
       ``nlt_slew_no_event_heavy_max`` (top, both builds, the largest
       REF_SLEW: the small build no longer trips and settles, but the
       catch-up after the slew starts events, see the known issues), the
       slew cases of the lvr_prot unit testbench
   * - 44
     - A 0.75 to 1.2 V slew at the board's current-limited 0.2 V/us holds
       the phases at their limit for 4.5 periods at 2 MHz. Every cut or
       skipped pulse counts as a phase overcurrent event, so a count of 4
       latches the rail, and the integrator winds up on the lag and
       overshoots after the slew.
     - medium
     - Planned: the cap (I_lim - I_last) L / (Vin - Vout) applies to every
       pulse as a cycle-by-cycle limit, a capped pulse is not an overcurrent
       event, and the integrator stops winding further while any phase of
       the rail is capped. Built so far: the integrator stop and the cap on
       overlap pulses. On every pulse the cap held full-load phases below
       their load's current, because it gives no credit for the current's
       fall while the phase is off, so it is not applied to normal pulses
       yet. Withdrawn in the fourth review below, because a
       current-limited up-slew cannot land inside the window and the cap
       from the last sample is replaced by the cap on every pulse from the
       current estimate (rows 47 to 51).
     - withdrawn. ``nlt_oc_wrong_inductance`` (top: an overload with
       PH_IND an eighth of the plant's still faults) stays.
       ``nlt_slew_current_limited`` (top) now checks the outcome beyond
       the board's rating: no undervoltage during the slew, no phase past
       the limit, and the landing's overshoot (53.5 mV on the small board)
       trips overvoltage with its capture and latches
   * - 45
     - With one deficit accumulator per phase, every phase has the same
       command and the same accumulator state, so all phases skip in the
       same period. The rail sees a coherent subharmonic, each skip worth
       t_min x Vin / T of output.
     - medium
     - One accumulator per rail decides each period start in interleave
       order, which spreads the pulses over the phases. Below the minimum
       on-time the skip pattern is the resolution.
     - ``light_skip_no_load`` (top, six phases on the small build and
       twelve on the large) and the lvr_pwm unit tests of the skip pattern;
       the top-level test does not pass yet, because the no-load start
       trips first (see the known issues)
   * - 46
     - One SDC gives every unit 40% input and 40% output budgets, so a path
       that crosses a unit boundary may take 1.2 T in total while both unit
       runs pass. The flat synthesis run has no placement, wires or clock
       tree.
     - medium
     - A unit's inputs get 40% and its outputs 60% of the cycle, unit
       outputs that feed other units' logic are registered where they were
       not (four still have a gate or two after their flop, listed in the
       timing document), the flat synthesis times the paths between units at
       both corners, and the README says that hold between separately built
       clock trees is not checked.
     - ``make synth`` of the small build (no failing path at either
       corner); ``make pnr`` unit runs, of which one has finished (known
       issues)

Fourth review: current estimate, handback fill, cycle-by-cycle limit and slew landing
-------------------------------------------------------------------------------------

The large build's 150 A to 600 A step tripped undervoltage after its
overlap, handbacks left the output 2 to 24 mV further from its final
value, a cap from the last sample held heavy-load phases below their load's
current, and slews at the board's current-limited rate overshot by about
90 mV. The plan's answer was a per-phase current estimate between samples,
the handback fill and a cap on every pulse taken from it, pulses in flight
ending at the handback command, bumpless judged at a step's last handback,
the slope test on the output's own slope, and each board's landing rate and
release bound as the limit of rated use. One reviewer worked the cases
below through it. The fixes are built, and each row names the top-level
tests written for it. A row stays "not yet covered" while one of its tests
fails, and the known issues give the traced cause.

Two earlier fixes were withdrawn as impossible in physics rather than found
faulty. Row 44's current-limited up-slew cannot land inside the window,
because the charging current takes L x I / (N x Vout) to fall back (about
0.9 V of overshoot on 1.5 mF at six 60 A phases), so the cap on every pulse
now stands on rows 47 to 51 and the slew on the landing rate. The quiet
period after a slew is withdrawn too (row 51), because a quiet period that
ignores a slew's residue also ignores a load step during the slew.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 47
     - Small board, six 150 nH phases, 1.5 mF, 12 V to 1.2 V: the total
       current rises at 432 A/us in an overlap. With the handback 0.19 us
       after the output's turn the inductors carry 80 A more than the 150 A
       load, and a fill from the estimated total is 53% high.
     - high
     - Handback at the first sample after the turn, and a fill from the
       load estimate, the estimated total less C x dVout/dt, with a per-rail
       capacitance register and the output's own slope.
     - ``nlt_handback_late`` (top): a step up and a release with the
       handback one and three samples late, each fill within the sum of the
       phase bounds and one ADC code of slope of what the estimate's
       formula gives on the plant's own currents and output. The gap
       between that formula and the plant's load (up to 31 A on the small
       board, from the capacitor's ESR) is printed. Both builds pass.
   * - 48
     - 15 A on two of six phases with four shed: a fast add brings all six
       into an overlap, and the four new phases estimate zero until their
       first sample, so at the turn the estimated total is 60 A against
       150 A. In a two-microsecond overlap a new phase reaches 144 A while
       its estimate never reaches a 40 A cap.
     - high
     - A phase's estimate starts from zero when it starts switching and
       integrates from its own pins. No sample only withholds the
       correction, and zero is forced only while the phase does not switch.
     - not yet covered: ``nlt_fast_add_two_phases`` (top) passes on both
       builds and ``nlt_fast_add_one_phase`` on the large one. On the small
       build the one-phase test's own checks pass (peak phase current 46.0
       A against the 60 A limit), but the scoreboard's pulse rule for a
       period with a blank does not (known issues).
   * - 49
     - Release of 600 A to 150 A on 16 phases with body-diode stages (VF
       0.7 V, 0.75 V out): the current falls at (0.75 + 0.7) / L, twice the
       low-side slope, and with no pulses no sample corrects it. At the
       turn the estimate says 368 A against 150 A and the fill is 22 mV
       high. A release bound with Vout alone is 1.9 times too large.
     - high
     - A third slope for the off state, (Vout + VF) / L, stopping at zero,
       in blanking, shutdown and diode emulation. The release bound uses
       Vout + VF.
     - not yet covered: ``nlt_release_body_diode`` and
       ``nlt_release_sync_de`` (top) fail on the core boards, because the
       threshold rule puts OMAG at its ceiling there (known issues)
   * - 50
     - A pulse capped at 69 ns of a 200 ns command (150 nH, 12 V to 1.2 V,
       40 A limit) is strobed at 100 ns, after its fall, and its predicted
       peak, the sample plus half the commanded ripple, is 46.9 A. Every
       capped pulse then counts as a phase overcurrent event, and four in a
       row latch the rail.
     - medium
     - The cap is computed at the rise from the estimate, the strobe falls
       in the middle of the applied on-time, and the prediction uses the
       applied on-time.
     - ``nlt_capped_periods`` (top): capped pulses for at least eight
       periods in a row with no overcurrent event and no fault, and PH_IND
       of an eighth of the plant's still faults. Both builds pass.
   * - 51
     - Up-slew 0.6 to 1.1 V at 0.02 V/us on the small board with a 15 A to
       150 A step 10 us in: a quiet period until landing leaves the step to
       the linear loop (about 143 mV of droop even at 100 kHz crossover),
       and the held undervoltage bound of 0.33 V is outside the ADC's
       range, so nothing acts until the hold ends.
     - high
     - No quiet period. The slope test reads the output's own slope, so a
       slew never meets both tests, and the magnitude test stays armed
       through a slew with its threshold above the tracking lag at the
       landing rate.
     - not yet covered: ``nlt_step_during_upslew``,
       ``nlt_step_during_downslew``, ``nlt_slew_landing_light`` and
       ``nlt_slew_landing_heavy`` (top). The landing rate is above the
       rated slew rate of the threshold rule (0.0071 V/us on the small
       board), so the landing tests check the outcome the specification
       gives there: no event while the reference moves, a landing's first
       event in its own direction, and no trip. They pass on both builds.
       The step during the up-slew passes on the small build and the one
       during the down-slew on the large build, and each fails on the
       other (known issues).
