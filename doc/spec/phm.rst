lvr_phm decides which phases of each rail switch, counts them and spaces
them evenly over the rail's period. In this release the active set follows
PHASE_EN and the rail's run state. Automatic add and shed from the rail's
current belong to a later release. Every output is a register, and the
timing conventions are those of lvr_pwm above.

Active set
^^^^^^^^^^

A phase belongs to the rail that its PHASE_MAP bit gives, or to rail 0 in a
one-rail build. ``phm_active`` of a phase in cycle n + 1 is high when, in
cycle n, its rail's ``prot_run`` and its PHASE_EN bit are high. So all
enabled phases become active together when the rail starts, a phase whose
bit is cleared becomes inactive in the next cycle, and all phases of a rail
become inactive when it stops.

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
n - 1. While a rail runs, its enabled phases are exactly its active phases.
The spacing is computed from the enabled phases, so that it is ready when
the rail starts.

The j-th enabled phase of a rail, counting from the lowest index and from
zero, has the target offset ``(j x (P x RECIP[n])) >> 16``, where n is the
number of the rail's enabled phases, P is ``pwm_period`` of the rail and
``RECIP[n] = round(2^16 / n)``. The target in cycle n is computed from the
enabled set, its count and the period of cycle n - 4. The target is always
below P, because ``(n - 1) x RECIP[n] < 2^16`` for n up to 16.

==  ======  ==  ======  ==  =====  ==  =====
n   RECIP   n   RECIP   n   RECIP  n   RECIP
==  ======  ==  ======  ==  =====  ==  =====
1   65536   5   13107   9   7282   13  5041
2   32768   6   10923   10  6554   14  4681
3   21845   7   9362    11  5958   15  4369
4   16384   8   8192    12  5461   16  4096
==  ======  ==  ======  ==  =====  ==  =====

``phm_offset`` of a phase in cycle n + 1 is, from the values of cycle n:

* its target, if the phase is not active in cycle n and becomes active in
  cycle n + 1 because its rail starts (``prot_run`` high in cycle n and low
  in cycle n - 1),
* 0 if the phase is not active in cycle n otherwise,
* its target, if the phase became active in cycle n - 4 (so that the target
  already counts it),
* at a period start of its rail, the offset moved towards the target by at
  most the step of PHM_CTRL, or the target if it is closer,
* otherwise unchanged,

and in every case no more than the rail's ``pwm_period`` minus 1. A step of
0 keeps the offsets where they are, except for a joining phase. PHM_CTRL is
read from the committed copy of the phase's rail in the same cycle.

So when a rail starts, its phases take their offsets in the cycle they
become active, provided PHASE_EN was written at least six cycles before. A
phase that joins a running rail shows 0 until it takes its target five
cycles after it becomes active. lvr_pwm starts the first period of a phase
only after that, once the phase has settled on the offset of its own active
set.

Example: six phases are enabled on a rail of 400 cycles. While the rail is
off their offsets are 0. When the rail starts, they become active together
with offsets 0, 66, 133, 200, 266 and 333.

Example: a rail of 400 cycles runs phases 0 and 1 at offsets 0 and 200 with
a step of 8. When phase 2 joins, the targets become 0, 133 and 266. Phase 2
jumps to 266 five cycles after it becomes active, and phase 1 moves from 200
to 192, 184 and so on at each period start until it reaches 133. Each move
of 8 shortens phase 1's period at the pins to 392 cycles, and lvr_pwm keeps
the pulse within the maximum duty of that shorter period.
