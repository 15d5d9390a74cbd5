The reference generator keeps a ramp value ``ramp`` (21 bits, 1/256 DAC
LSB) per rail and steps it once per sample of its rail (each ``efe_valid``
with ``efe_rail == r``). So a stalled error stream also stalls the ramp.

**Target.** ``target = (SETPOINT + m) << 8``, limited to 0 and 8191 << 8,
where m is +MARGIN_HI, -MARGIN_LO or 0 as REF_CTRL selects (a select of 3
means no margin). The target is held in a register that follows the
committed registers one cycle later.

**States.** The state follows the sequencer (``prot_state``):

=====  ======================================================================
state  behaviour per sample
=====  ======================================================================
IDLE   sequencer OFF or LATCHED; ramp = 0, DAC code 0
PARK   absolute overvoltage check over three samples (see below); the ramp
       holds
RAMP   soft-start: ramp = min(ramp + SS_SLEW, target); at target, go to REG
REG    ramp moves towards target by at most SLEW per sample and stops
       exactly on it; ``ref_down`` is high while ramp > target and after
       that until the output is back (see Down-slew hold)
STOP   soft-stop: ramp = max(ramp - SS_SLEW, 0); ``ref_down`` is high; at
       zero, or at the soft-stop deadline, ``ref_stop_done`` is set
HOLD   sequencer SHUTDOWN or WAIT; the ramp and the DAC code stay where they
       were
=====  ======================================================================

A RAMP sample that finds the target at or below ``ramp + SS_SLEW`` goes to
REG. If the target was lowered below the ramp during soft-start, the ramp
does not jump down to it but stays, and REG slews it down at SLEW per
sample. A step of zero holds the ramp where it is.

**Sequencer events.** In every cycle the sequencer's events are applied
first, in this order, and the first that applies wins:

1. ``prot_start``: ramp = 0, ``ref_prebias`` = 1, ``ref_de`` = 1, enter
   PARK.
2. ``prot_state`` is OFF or LATCHED and the state is not IDLE: enter IDLE,
   with ramp = 0 and ``ref_prebias``, ``ref_de`` and ``ref_abs_check`` low.
3. ``prot_state`` is SHUTDOWN or WAIT and the state is not HOLD: enter HOLD
   (also from IDLE). ``ref_abs_check`` goes low, and ``ref_prebias`` and
   ``ref_de`` keep their values.
4. ``prot_state`` is SOFTSTOP and the state is PARK, RAMP or REG: enter
   STOP. ``ref_de`` and ``ref_abs_check`` go low, and ``ref_prebias`` keeps
   its value, so a rail stopped before the ramp crossed its output never
   switches.

A sample in a cycle where one of these events applies is ignored. In any
other cycle a sample steps the state as in the table. ``ref_ss_done`` is
high in REG and STOP.

**Soft-stop deadline.** The ramp only moves with samples, so a rail whose
error samples stall would stay in soft-stop. We therefore keep a copy of
the ramp that is loaded with the ramp on entering STOP and steps down by
SS_SLEW (to at most zero) once every 16 cycles from then on, whether
samples arrive or not. With SS_SLEW = 0 the copy goes to zero at its first
step. 256 steps of 16 cycles after the copy has reached zero (a margin of
4096 cycles, 10.24 us) the deadline is reached, and ``ref_stop_done`` is
set from the next cycle until the state leaves STOP. With samples every
16 cycles the ramp reaches zero first, so the deadline only ends a soft-stop
whose samples have stopped. The longest soft-stop is therefore the ramp's
own time at SS_SLEW plus the margin, about 16 x ceil(ramp / SS_SLEW) + 4112
cycles from entering STOP.

**Output timing.** ``ref_state``, ``ref_prebias``, ``ref_de`` and
``ref_abs_check`` are registers and change in the cycle after the sample or
event. ``ref_ss_done`` and ``ref_stop_done`` are decoded from the state and
ramp registers, so they change at the same time. ``ref_down`` is a register
loaded in every cycle with "state is STOP, or state is REG and (ramp >
target or the down hold is set)", so it follows one cycle later, and
``ref_slew`` the same way from the slew hold (see Slew flag). For a sample
with ``efe_valid`` in cycle T:

==============================================  ===========
what                                            cycle
==============================================  ===========
state, ramp, pre-bias, abs-check flags change   T + 1
x computed from the new ramp, TRIM and droop    T + 1
``dac_code`` shows the sample's update          T + 3
==============================================  ===========

The unit reads SLEW, SS_SLEW and the target register in cycle T, TRIM, the
hysteresis and the droop in cycle T + 1, and PROT_OV_ABS in cycle T + 2. So
a commit of REF_TRIM never rounds the old trim against the new hysteresis.
On a ``prot_start`` it reads PROT_OV_ABS in the cycle of the pulse.

**Down-slew hold.** A down-slew runs in forced continuous conduction
because only the low-side switch can pull the output down. When the ramp
reaches its target the output may still trail it, and diode emulation
returning at that moment with the integrator at a forced-conduction on-time
drives the output up again. So ``ref_down`` stays high after the ramp stops
until the output is back near the reference. The down hold is a register of
lvr_ref:

* it is set in every cycle in which the state is REG and ramp > target,
* it is cleared by a sample that steps the state in REG with ramp <= target
  (both before the step), ``efe_sat`` low and ``-32 <= efe_err <= 32``
  (within 1 mV, two error codes at the reset calibration),
* it is cleared in every cycle in which the state is not REG, and by the
  sequencer events, which leave REG.

A sample at cycle T that clears the hold lowers ``ref_down`` at T + 2. A
new up-slew does not end the hold, and neither does a ramp that stops with
the output still away from it. For example, after a down-slew from 1.0 V to
0.8 V the hold ends at the first sample after the ramp's last step whose
error is within 1 mV.

**Slew flag.** lvr_nlt must not take the reference's own motion for a
load step, so ``ref_slew`` tells it when the reference is moving or has
just moved. It is a register loaded in every cycle with "state is REG and
(ramp differs from target or the slew hold is set)". The slew hold is a
register of lvr_ref with a settle count:

* it is set, and the count cleared, in every cycle in which the state is
  REG and the ramp differs from the target, in every cycle in which the
  state is REG and the committed TRIM differs from its value in the cycle
  before, and in the cycle in which the state enters REG,
* each sample that steps the state in REG with ramp = target (before the
  step) while the hold is set counts one,
* it is cleared by such a sample with ``efe_sat`` low and
  ``-32 <= efe_err <= 32`` (the band of the down hold), or by the 64th
  such sample since it was last set, whichever comes first,
* it is cleared in every cycle in which the state is not REG and by the
  sequencer events. Setting wins over clearing in the same cycle.

So a commanded slew, a margin change (which moves the target), a trim
change (which steps the DAC code without a ramp) and the end of soft-start
all raise ``ref_slew``, and it falls two cycles after the first sample at
the target that finds the output within 1 mV, or after at most 64 samples
(2.56 us). The droop moves neither the ramp nor the target, so a change of
the load line never raises ``ref_slew``. For example, an up-slew from 0.75
V to 0.80 V at a SLEW of 256 (one DAC LSB per sample) keeps ``ref_slew``
high for the 200 samples of the ramp and then until the output has caught
up.

**Ramp end.** In diode emulation the compensator presets its integrator
when a ramp stops (see Ramp-end preset in the compensator section), so
``ref_ramp_end`` tells it when. It is a register that is high for one
cycle, in the cycle after any of these:

* a sample that steps RAMP into REG (the end of soft-start),
* a sample that steps REG with the ramp below the target and leaves the
  ramp on the target (the end of an up-slew),
* a cycle in REG with ``ref_down`` high, the ramp not above the target and
  the down hold clear, so that ``ref_down`` falls with the pulse (the end
  of the down-slew hold).

A down-slew therefore gives no pulse when its ramp stops, only when the
output is back and diode emulation resumes. For example, a soft-start whose last
RAMP sample arrives in cycle T raises ``ref_ramp_end`` in T + 1 together
with the new state.

**Output.** The value sent to the DAC, in 1/16 DAC LSB, is
``x = (ramp >> 4) + TRIM - droop``, limited to 0 and 8191 x 16. TRIM is the
signed 12-bit REF_TRIM field and droop is ``ff_droop``, the load line's
signed 18-bit value in 1/16 DAC LSB (zero while LL_CTRL.R_LL is zero).
After a sample in RAMP,
REG or STOP, the DAC code changes only when ``|x - 16 code| > 8 + H`` and
then becomes ``(x + 8) >> 4``, where H is the REF_TRIM hysteresis limited
to 7. So a value that settles keeps its code, and a ramp that stops on a
code lands on it exactly. For example, with H = 2 and code 3000, x may
wander from 47990 to 48010 without a change, and x = 48011 gives code 3001.
Samples in IDLE and HOLD leave the code alone.

The droop is rounded together with the ramp and the trim, so the error
path never sees the part of it that falls between two DAC codes. For
example, at a setpoint of 3000 (0.75 V), trim 0 and the reset hysteresis
of 4, a droop of 2007 (313.7 A at 0.1 mOhm, 31.36 mV, so 0.36 mV past a
0.5 mV step) gives x = 45993 and the code 2875, which is 7/16 LSB (0.11 mV)
above x and inside the 0.125 mV of DAC rounding. The code then holds while
the droop stays within 1988 to 2012, which is 0.78 A of current noise up
or 3 A down.

Two events move the DAC without a sample. ``prot_start`` sets it to
PROT_OV_ABS in the next cycle, and entering IDLE sets it to 0 in the next
cycle. Both cancel the DAC updates of samples still in flight.

**Pre-bias start.** While ``ref_prebias`` is high the phases stay off and the
tracking overvoltage check is blanked. It clears on the first sample in RAMP
with ``efe_err >= 0`` (the ramp has crossed the output, so the output is not
above the reference), or when RAMP reaches its target, whichever comes
first. A sample saturated positive counts as ``efe_err >= 0``. From then
until soft-start ends the rail switches in diode emulation (``ref_de``),
which is cleared on entering REG, STOP or IDLE. A start into a discharged
output clears pre-bias on the first RAMP sample.

**Absolute overvoltage check.** A shorted high-side switch pulls the output
above any ramp, which looks like pre-bias. So every start begins in PARK, and
while pre-bias is still set the ramp re-enters PARK on every 64th RAMP sample
counted from the last PARK. The re-entering sample (efe_err < 0) still steps
the ramp, and its DAC update sets the code to PROT_OV_ABS.

The first sample after a DAC change may have been converted against the
old code, so it is discarded. The samples in PARK are numbered from its
entry:

======  ======================================================================
sample  action
======  ======================================================================
1       discarded; ``ref_abs_check`` rises
2       checked by lvr_prot, which raises overvoltage if it reports the
        output at or above the limit (``efe_err <= 0``, or saturated
        negative); ``ref_abs_check`` falls, and the DAC returns to the ramp
        with the code ``(x + 8) >> 4``, without hysteresis
3       discarded, because it may still have been converted against
        PROT_OV_ABS; the state goes to RAMP
======  ======================================================================

So ``ref_abs_check`` is high from the cycle after sample 1 up to and
including the ``efe_valid`` cycle of sample 2. Samples taken in PARK never
clear pre-bias and never step the ramp, and the sample after sample 3 is the
first RAMP sample.

For this check the error ADC must deliver, as its second sample after a DAC
change, a conversion made against the new code. The testbench's converter
model has a conversion latency of at most 16 cycles.

**Soft-start hand-over.** The end of soft-start must be bumpless in the
sense that the transient response uses for its handback. From the cycle in
which the DAC code reaches the setpoint, the output never departs further
from the setpoint than it was in that cycle, plus 1 mV. So an output that
is 17.9 mV below the setpoint when the ramp arrives may later be up to 18.9
mV below or above it, but no further. The same bound limits the soft-start
overshoot, because the reference never passes the setpoint during the ramp.
