The reference generator keeps a ramp value ``ramp`` (21 bits, 1/256 DAC
LSB) per rail and steps it once per sample of its rail (each ``efe_valid``
with ``efe_rail == r``). So a stalled error stream also stalls the ramp.

**Target.** ``target = (SETPOINT + m) << 8``, limited to 0 and 8191 << 8,
where m is +MARGIN_HI, -MARGIN_LO or 0 as REF_CTRL selects.

**States.** The state follows the sequencer (``prot_state``):

=====  ======================================================================
state  behaviour per sample
=====  ======================================================================
IDLE   sequencer OFF or LATCHED; ramp = 0, DAC code 0
PARK   absolute overvoltage check: DAC = PROT_OV_ABS for three samples, the
       ramp holds
RAMP   soft-start: ramp = min(ramp + SS_SLEW, target); at target, go to REG
REG    ramp moves towards target by at most SLEW per sample and stops
       exactly on it; ``ref_down`` is high while ramp > target
STOP   soft-stop: ramp = max(ramp - SS_SLEW, 0); ``ref_down`` is high; at
       zero ``ref_stop_done`` is set
HOLD   sequencer SHUTDOWN or WAIT; the ramp and the DAC code stay where they
       were
=====  ======================================================================

A start pulse (``prot_start``) sets ramp = 0, ``ref_prebias`` = 1 and
``ref_de`` = 1, and enters PARK. The sequencer's SOFTSTOP enters STOP from
RAMP or REG. ``ref_ss_done`` is high in REG and STOP.

**Output.** The value sent to the DAC, in 1/16 DAC LSB, is
``x = (ramp >> 4) + TRIM - droop``, limited to 0 and 8191 x 16 (droop is zero
in this release). The DAC code changes, once per sample, only when
``|x - 16 code| > 8 + H`` and then becomes ``(x + 8) >> 4``, where H is the
REF_TRIM hysteresis limited to 7. So a value that settles keeps its code, and
a ramp that stops on a code lands on it exactly.

**Pre-bias start.** While ``ref_prebias`` is high the phases stay off and the
tracking overvoltage check is blanked. It clears on the first sample in RAMP
with ``efe_err >= 0`` (the ramp has crossed the output, so the output is not
above the reference), or when RAMP reaches its target, whichever comes
first. From then until soft-start ends the rail switches in diode emulation
(``ref_de``). A start into a discharged output clears pre-bias on the first
RAMP sample.

**Absolute overvoltage check.** A shorted high-side switch pulls the output
above any ramp, which looks like pre-bias. So every start begins in PARK,
and while pre-bias is still set the ramp re-enters PARK every 64 samples.
In PARK the DAC code is PROT_OV_ABS. The first sample after the DAC changes
is discarded for settling. ``ref_abs_check`` is high from the first sample
to the second, and lvr_prot raises overvoltage if that second sample reports
the output at or above the limit (``efe_err <= 0``, or saturated negative).
After the third sample the DAC returns to the ramp. Samples taken in PARK
never clear pre-bias.

For this check the error ADC must deliver, as its second sample after a DAC
change, a conversion made against the new code. The testbench's converter
model has a conversion latency of at most 16 cycles.
