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
     - ``trim_sub_lsb`` and the ``target1_*`` points (top, both builds)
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
       its pipeline. The balance mean is over the phases in the total. Current
       sensing belongs to a later release.
     - not yet covered (unit not built)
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
       current monitor. Balancing belongs to a later release.
     - not yet covered (unit not built)
   * - 8
     - In diode emulation the mid-on-time sample is half the peak, not the
       period average (about 3% of per-phase full scale).
     - medium
     - Samples taken in diode emulation are scaled by min(1, d Vin / Vout)
       for Iout and the totals. Later release.
     - not yet covered (unit not built)
   * - 9
     - At 2 MHz and 0.5 V only 4.2 cycles of pulse remain after the strobe,
       less than the response and conversion time, so cycle-by-cycle phase
       overcurrent could not cut the pulse.
     - medium
     - Compare a predicted peak, cut the pulse if it is still on, else skip
       the next one, and escalate after a count. The class framework is in
       lvr_prot; detection comes with current sensing.
     - not yet covered (detector not built)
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
     - On an undershoot every mapped phase is added at once. Nonlinear
       transient response belongs to a later release.
     - not yet covered (unit not built)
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
       current before diode-emulation scaling. The rule is in the
       specification; telemetry belongs to a later release.
     - not yet covered (unit not built)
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
       16 (``lvr_cmd_avg``).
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
