lvr_phm decides which phases of each rail switch, counts them and spaces
them evenly over the rail's period. The active set follows PHASE_EN and
the rail's run state. Automatic add and shed from the rail's current belong
to a later release. Every output is a register, and the
timing conventions are those of lvr_pwm above.

Active set
^^^^^^^^^^

A phase belongs to the rail that its PHASE_MAP bit gives, or to rail 0 in a
one-rail build. ``phm_active`` of a phase in cycle n + 1 is high when, in
cycle n, its rail's ``prot_run`` and its PHASE_EN bit are high and one of
these holds:

* the phase is active in cycle n,
* the rail starts (``prot_run`` is low in cycle n - 1),
* the targets in cycle n count the phase (see Interleave).

So all enabled phases become active together when the rail starts, a phase
whose bit is cleared becomes inactive in the next cycle, and all phases of a
rail become inactive when it stops. A phase whose bit is set while its rail
runs waits until the targets have been computed with it, so it starts on
its own offset.

``phm_count`` of a rail is the number of its active phases in the same
cycle, ramping phases included.

Ramp-in
^^^^^^^

A phase that becomes active while its rail was already running in the
previous cycle **joins**: ``phm_ramping`` goes high and ``phm_ramp_scale`` is
1. Phases that become active in the cycle after the rail starts do not ramp.
Every cycle with ``pwm_period_start`` of the rail advances a ramping phase's
period count. When the count reaches ``max(1, floor(L / 16))``, L being the
ramp-in length of PHM_CTRL, the scale grows by one and the count restarts.
When the scale reaches 16 the ramp ends and ``phm_ramping`` goes low. A join
in the same cycle as a period start restarts the ramp. ``phm_ramp_scale`` is
16 whenever the phase does not ramp. A ramping phase runs in diode emulation
in lvr_pwm.

With the reset value of PHM_CTRL (L = 16) a phase joins at 1/16 of the
rail's on-time and reaches the full on-time after 15 rail periods.

Interleave
^^^^^^^^^^

A phase is **enabled** in cycle n when its PHASE_EN bit is set in cycle
n - 1. While a rail runs, its enabled phases are its active phases and the
phases waiting to join. The spacing is computed from the enabled phases, so
that it is ready when the rail starts.

The j-th enabled phase of a rail, counting from the lowest index and from
zero, has the target offset ``(j x (P x RECIP[n])) >> 16``, where n is the
number of the rail's enabled phases, P is ``pwm_period`` of the rail and
``RECIP[n] = round(2^16 / n)``. A phase that is not enabled has the target
0. The target of an enabled phase is always below P, because
``(n - 1) x RECIP[n] < 2^16`` for n up to 16.

==  ======  ==  ======  ==  =====  ==  =====
n   RECIP   n   RECIP   n   RECIP  n   RECIP
==  ======  ==  ======  ==  =====  ==  =====
1   65536   5   13107   9   7282   13  5041
2   32768   6   10923   10  6554   14  4681
3   21845   7   9362    11  5958   15  4369
4   16384   8   8192    12  5461   16  4096
==  ======  ==  ======  ==  =====  ==  =====

The targets depend only on the enabled set, PHASE_MAP and the periods of
the rails (the **inputs**), and these change rarely. We therefore compute
them only after a change, with one adder for the whole unit. The sweep takes
three cycles for the reciprocal and P x RECIP[n] of each rail and then one
cycle per phase, in which the phase takes its rail's running sum of
P x RECIP[n] (shifted right by 16) and the sum grows by P x RECIP[n] if the
phase is enabled. All targets are loaded together at the end, and a change
of the inputs during the sweep starts it again. With L = N + 4, N being the
number of phases of the build (L = 10 in the small build and 20 in the
large one):

* the targets in cycle m are those computed from the inputs of cycle
  m - L, if the inputs were the same in every cycle from m - L to m - 1,
* otherwise the targets in cycle m are those of cycle m - 1.

Counting the first cycle after reset as cycle 0, the targets are 0 before
cycle L. The targets in cycle m **count** phase p when p was enabled in the
inputs they were computed from.

An active phase steps towards its target once per period of its rail. The
step is needed only by the rail's next wrap, so one step unit serves the
phases in turn. Phase p is **visited** in every cycle n with n mod N = p,
counting the first cycle after reset as cycle 0. A phase is **due** in
cycle n when its rail has a period start in cycle n, or had one after the
phase's last visit before cycle n. A visit ends the due state, whether or
not the phase is active.

``phm_offset`` of a phase in cycle n + 1 is, from the values of cycle n:

* its target, if the phase is not active in cycle n and becomes active in
  cycle n + 1,
* 0 if the phase is not active in cycle n otherwise,
* if the phase is visited and due, the offset moved towards the target by at
  most the step of PHM_CTRL, or the target if it is closer,
* otherwise unchanged,

and in every case no more than the rail's ``pwm_period`` minus 1. So an
active phase moves at most N cycles after each period start of its rail,
long before the next wrap. A step of 0 keeps the offsets of active phases
where they are. PHM_CTRL is read from the committed copy of the phase's
rail in the cycle of the visit.

So when a rail starts, its phases take their targets in the cycle they
become active. The targets are those of the phases' own active set provided
PHASE_EN was written at least L + 2 cycles before and no period changed in
that time. A phase enabled in cycle w while its rail runs counts in the
targets from cycle w + 1 + L at the earliest, becomes active one cycle later
and shows its target from that cycle on. lvr_pwm starts the first period of
a phase only after it has settled on that offset.

``phm_respace`` of a rail in cycle n + 1 is high when, in cycle n, some
active phase of the rail has an offset that differs from its target. It
shows that the rail is re-spacing, and it is low while a new spacing is
still being computed.

Example: six phases are enabled on a rail of 400 cycles. While the rail is
off their offsets are 0. When the rail starts, they become active together
with offsets 0, 66, 133, 200, 266 and 333.

Example: a rail of 400 cycles in the large build runs phases 0 and 1 at
offsets 0 and 200 with a step of 8. PHASE_EN of phase 2 is set in cycle
1000. The targets become 0, 133 and 266 in cycle 1021, phase 2 becomes
active in cycle 1022 with offset 266, and ``phm_respace`` is high from
cycle 1022. Phase 1 moves from 200 to 192, 184 and so on, once in each
period, until it reaches 133, and ``phm_respace`` falls in the cycle after it
arrives. Each move of 8 shortens phase 1's period at the pins to 392
cycles, and lvr_pwm keeps the pulse within the maximum duty of that shorter
period.
