Each rail has a sequencer, and each fault class of each rail has a detector,
a sticky status bit, a capture and a count of events it could not capture.

**Sequencer.**

==========  ====================================================================
state       behaviour
==========  ====================================================================
OFF         phases off; when RAIL_CTRL.EN is set and Vin is at or above its
            release level, pulse ``prot_start`` and go to SOFTSTART
SOFTSTART   switching permitted; ON when ``ref_ss_done``; SOFTSTOP when EN
            clears
ON          switching permitted; SOFTSTOP when EN clears
SOFTSTOP    switching permitted while the reference ramps down; OFF when
            ``ref_stop_done``
SHUTDOWN    entered on any fault from SOFTSTART, ON or SOFTSTOP; phases off, or
            held low for overvoltage until the output falls below the release
            level; then LATCHED or WAIT by the response
WAIT        restart timer of PROT_RETRY wait x 1024 cycles; then, if Vin is at
            or above its release, pulse ``prot_start`` and go to SOFTSTART
LATCHED     phases off until EN is written 0, then OFF
==========  ====================================================================

``prot_run`` is high in SOFTSTART, ON and SOFTSTOP. Clearing EN in SHUTDOWN
or WAIT goes to OFF once the phases are off. A response of hiccup restarts
without limit. A response of retry restarts at most PROT_RETRY count times
since the rail was enabled and then latches. RETRY_COUNT counts restarts and
is cleared when the rail goes to OFF. When classes with different responses
fire together, latch wins over retry and retry over hiccup.

**Detectors.** Output voltage is judged from the calibrated error against
the reference. With ``d`` the DAC code and the thresholds in error codes:

* Overvoltage tracks a reference ``ov_ref`` (a DAC code) that follows the
  DAC code ``d`` up at once, and follows it down only on a sample that is
  not saturated and not beyond the threshold of the new code. A sample is
  beyond the threshold when the output is more than OV_TH codes above
  ``ov_ref``, that is ``(d - ov_ref) * 8 - efe_err > 16 * OV_TH``, or when
  it is saturated negative. The tracking check is blanked while
  ``ref_prebias`` is set. The absolute check of the reference generator's
  PARK state is never blanked.
* Undervoltage: the output is below the reference by more than UV_TH codes
  (``efe_err > 16 * UV_TH``), or the sample is saturated positive. It is
  evaluated only while switching is permitted and pre-bias is clear, so a
  rail that is off, stopping by fault, waiting or in pre-bias never reports
  undervoltage.
* Input undervoltage: a Vin sample below PROT_VIN threshold while the
  sequencer is in SOFTSTART, ON or SOFTSTOP.
* Loss of feedback: no error sample for the rail for PROT_LOF cycles while
  the sequencer is in SOFTSTART, ON or SOFTSTOP.
* Overtemperature: a temperature sample at or above PROT_OT threshold from a
  phase mapped to the rail, while the rail is not OFF. A start waits until
  the latest temperature of every phase of the rail is below the release.
* Phase and total overcurrent come from current sensing in a later release;
  their detectors are in place and their inputs are zero.

Overvoltage is evaluated in every sequencer state but OFF and LATCHED.

**Response timing.** A fault detected on a sample asserts
``prot_shutdown`` or ``prot_hold_low`` at most 3 cycles after that sample's
``efe_valid``. Together with the front end and the PWM, the pins turn off or
low at most 8 cycles after ``eadc_valid``, plus the remaining minimum
on-time.

**Overvoltage hold.** Overvoltage holds the rail's phases low until a sample
shows the output below ``ov_ref + OV_REL`` codes and not saturated, then
turns them off. When overvoltage and another class fire together, both are
recorded and the overvoltage hold runs.

**Status, capture and loss count.** A class fires at most once per cycle per
rail. When it fires, its STATUS bit is set. If the class's capture is empty,
it takes the value, the phase or sensor and the TIMESTAMP, and its valid bit
is set. Otherwise the class's LOST count increments, saturating at 15.
Writing 1 to the class's STATUS bit clears the bit, the capture and the LOST
count. When the clear and a new event meet in one cycle, the bit stays set,
the capture holds the new event and LOST restarts at zero.

Captured values: OV and UV the calibrated error saturated to 16 bits, input
UV the Vin code, OT the temperature code with the sensor in [20:16], loss of
feedback the DAC code.

**First fault.** FIRST_FAULT is loaded with every class that fires in the
first cycle in which any class fires while FIRST_FAULT is zero. It returns to
zero when all the fault class bits of STATUS are clear.
