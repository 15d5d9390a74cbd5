Each rail has a period counter that counts 0 to P-1 and pulses
``pwm_period_start`` at 0. It runs from reset with the committed period in
use. A new period, taken with a flagged on-time record, takes effect at the
counter's next wrap.

**Period start.** Phase p of rail r starts its own period when the rail's
counter equals the phase's offset (``phm_offset``). At that moment, if the
phase may start a pulse (see Switching permission), it latches
``T = ton + trim``, where ``ton`` is the rail's latest on-time record and
``trim`` the phase's trim (zero in this release), scales it by
``phm_ramp_scale / 16`` (``(T * scale) >> 4``) while the phase ramps in, and
limits it to 0 and 2^20 - 1.

**Dither.** A 4-bit first-order sigma-delta per phase carries the fraction:
``s = T[3:0] + acc``, ``acc = s mod 16``, and the requested on-time in guard
units (1/32 cycle) is ``T[19:4] + (s >= 16)``. The accumulator only advances
when a pulse is issued.

**Pulse guard.** The guard works in 1/32-cycle units on the edges as the
delay line places them, carry included. For each phase:

* A request of zero issues no pulse. Any other request is raised to at least
  PWM_MIN_ON.
* The on-time within each of the phase's own periods, from one of its period
  starts to the next and including periods shortened by re-spacing, never
  exceeds ``floor(PWM_MAX_DUTY x L x 32 / 1024)``, where L is that period's
  length in cycles. A pulse that would exceed it is cut at the limit.
* A pulse never rises before PWM_MIN_OFF has passed since the phase's
  previous falling edge. A rise that is not allowed at the period start
  waits for the first clock edge that meets it, and the pulse keeps to the
  maximum-duty limit of its period.
* A pulse never falls before PWM_MIN_ON has passed since its rise.
* Shutdown (``prot_shutdown``) or the overvoltage hold (``prot_hold_low``)
  ends a pulse in flight at the first moment the minimum on-time allows, and
  no new pulse starts. A phase with ``prot_phase_fault`` never starts a
  pulse.

The rising edge is on a clock edge with fine code zero. The falling edge at
guard time ``t`` is the level change at clock edge ``floor(t / 32)`` with
``fine_code = t mod 32`` presented from the rise until that edge.

**Strobe.** ``istrobe`` pulses once per pulse, in the cycle
``floor(on / 64)`` after the rise, where ``on`` is the guarded on-time.

**Applied on-time.** At each falling edge ``pwm_ph_ton`` reports the guarded
on-time of that pulse, in 1/512 cycle (``on << 4``), and PH_TON holds it.

**Output modes.** Between pulses a phase is low (``pwm_drive`` high) in
forced continuous conduction, or off (``pwm_drive`` low) in diode emulation.
A phase runs in diode emulation when ``ref_de`` is high for its rail, when
it ramps in, or when PWM_CTRL enables light-load diode emulation and
``ref_down`` is low. ``stage_en`` is high while the phase is active and its
rail is running. A phase that may not switch is off, except under the
overvoltage hold, where it is low.

**Switching permission.** A phase may start a pulse when its rail's
sequencer is running (``prot_run``), pre-bias is clear, the phase is active,
there is no shutdown, hold or phase fault, the rail's latest record has its
run bit set, and the command is not stale.

**Stale command.** A rail's command is stale when no on-time record has
arrived for PWM_CTRL's stale limit x 16 cycles (a limit of 0 means 16
periods). While stale the rail's phases are off, ``pwm_stale`` is high and
the STALE status event is raised on entry.

**Committed values.** PWM_PERIOD, PWM_MIN_ON, PWM_MIN_OFF, PWM_MAX_DUTY and
PWM_CTRL are taken from the committed copy when a record with the commit
flag arrives. The period changes at the counter's next wrap and the limits
at each phase's next period start.
