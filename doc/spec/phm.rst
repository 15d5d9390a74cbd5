lvr_phm decides which phases of each rail switch, counts them and spaces
them evenly over the rail's period. PHASE_EN gives the phases a rail may
use. With PHM_AUTO.EN clear every one of them switches while the rail runs.
With PHM_AUTO.EN set the phase manager runs only as many of them as the
rail's filtered current needs, and adds all of them at once on a load step.
Every output is a register, and the timing conventions are those of lvr_pwm
above.

Tracked and active sets
^^^^^^^^^^^^^^^^^^^^^^^

A phase belongs to the rail that its PHASE_MAP bit gives, or to rail 0 in a
one-rail build. A rail **starts** in cycle n when its ``prot_run`` is high
in cycle n and low in cycle n - 1.

A **tracked** phase (``phm_track``) is an enabled phase of a running rail.
lvr_pwm keeps its period starts running on its offset, so it can switch as
soon as it becomes active. ``phm_track`` of a phase in cycle n + 1 is high
when, in cycle n, its rail's ``prot_run`` and its PHASE_EN bit are high and
one of these holds:

* the phase is tracked in cycle n,
* the rail starts,
* the targets in cycle n **see** the phase (see Interleave).

The **wanted** set is the set of phases the interleave is computed for. A
phase is wanted in cycle n + 1 when its PHASE_EN bit is set in cycle n and

* its rail's ``prot_run`` or PHM_AUTO.EN is low in cycle n, or
* it is wanted in cycle n, or a fast add or an add that picks it happens in
  cycle n, and no shed picks it in cycle n.

So without the automatic count the wanted set is the enabled set of the
cycle before.

``phm_active`` of a phase in cycle n + 1 is high when the phase is tracked
in cycle n + 1, no shed picks it in cycle n, and one of these holds in
cycle n:

* the phase is active,
* the rail starts,
* a fast add of its rail happens,
* the targets count the phase, and PHM_AUTO.EN of its rail is clear or the
  phase is wanted.

So all enabled phases become active together when the rail starts, a phase
whose bit is cleared becomes inactive in the next cycle, and all phases of a
rail become inactive when it stops. A phase whose bit is set while its rail
runs waits until the targets have been computed with it, so it starts on
its own offset. With PHM_AUTO.EN clear the active set equals the tracked
set.

``phm_count`` of a rail is the number of its active phases in the same
cycle, ramping phases included.

Ramp-in
^^^^^^^

A phase that becomes active while its rail was already running in the
previous cycle **joins**, unless a fast add made it active: ``phm_ramping``
goes high and ``phm_ramp_scale`` is 1. Phases that become active in the cycle
after the rail starts do not ramp. A fast add ends the ramp of every phase of
its rail, so in the next cycle none of them ramps and their scale is 16.
Every cycle with ``pwm_period_start`` of the rail advances a ramping phase's
period count. When the count reaches ``max(1, floor(L / 16))``, L being the
ramp-in length of PHM_CTRL, the scale grows by one and the count restarts.
When the scale reaches 16 the ramp ends and ``phm_ramping`` goes low. A
period start in the cycle of the join does not advance the period count,
and one in the first cycle with ``phm_ramping`` high does.
``phm_ramp_scale`` is
16 whenever the phase does not ramp. A ramping phase runs in diode emulation
in lvr_pwm.

With the reset value of PHM_CTRL (L = 16) a phase joins at 1/16 of the
rail's on-time and reaches the full on-time after 15 rail periods.

Interleave
^^^^^^^^^^

A phase is **enabled** in cycle n when its PHASE_EN bit is set in cycle
n - 1. The spacing is computed from the wanted phases. While the rail is off
these are its enabled phases, so the spacing is ready when the rail starts.
While it runs they are its active phases and the phases waiting to join.

The j-th wanted phase of a rail, counting from the lowest index and from
zero, has the target offset ``(j x (P x RECIP[n])) >> 16``, where n is the
number of the rail's wanted phases, P is ``pwm_period`` of the rail and
``RECIP[n] = round(2^16 / n)``. A phase that is not wanted has the target
0. The target of a wanted phase is always below P, because
``(n - 1) x RECIP[n] < 2^16`` for n up to 16.

==  ======  ==  ======  ==  =====  ==  =====
n   RECIP   n   RECIP   n   RECIP  n   RECIP
==  ======  ==  ======  ==  =====  ==  =====
1   65536   5   13107   9   7282   13  5041
2   32768   6   10923   10  6554   14  4681
3   21845   7   9362    11  5958   15  4369
4   16384   8   8192    12  5461   16  4096
==  ======  ==  ======  ==  =====  ==  =====

The targets depend only on the enabled and wanted sets, PHASE_MAP and the
periods of the rails (the **inputs**), and these change rarely. We therefore compute
them only after a change, with one adder for the whole unit. The sweep takes
three cycles for the reciprocal and P x RECIP[n] of each rail and then one
cycle per phase, in which the phase takes its rail's running sum of
P x RECIP[n] (shifted right by 16) and the sum grows by P x RECIP[n] if the
phase is wanted. All targets are loaded together at the end, and a change
of the inputs during the sweep starts it again. With L = N + 4, N being the
number of phases of the build (L = 10 in the small build and 20 in the
large one):

* the targets in cycle m are those computed from the inputs of cycle
  m - L, if the inputs were the same in every cycle from m - L to m - 1,
* otherwise the targets in cycle m are those of cycle m - 1.

Counting the first cycle after reset as cycle 0, the targets are 0 before
cycle L. The targets in cycle m **count** phase p when p was wanted in the
inputs they were computed from, and **see** it when p was enabled in them.
The PHASE_MAP of the inputs is the one the targets were computed with,
which may differ from the map of cycle m in the cycles after a write.

An active phase steps towards its target once per period of its rail. The
step is needed only by the rail's next wrap, so one step unit serves the
phases in turn. Phase p is **visited** in every cycle n with n mod N = p,
counting the first cycle after reset as cycle 0. A phase is **due** in
cycle n when its rail has a period start in cycle n, or had one after the
phase's last visit before cycle n. A visit ends the due state, whether or
not the phase is active.

``phm_offset`` of a phase in cycle n + 1 is, from the values of cycle n:

* its target, if the phase is not tracked in cycle n and is tracked in
  cycle n + 1,
* 0 if the phase is not tracked in cycle n otherwise,
* if the phase is active, counted by the targets, visited and due, the
  offset moved towards the target by at most the step of PHM_CTRL, or the
  target if it is closer,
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

A tracked phase that is not active keeps the offset it had. When it becomes
active again it moves from there towards its new target like any other
active phase, so a shed or an add re-spaces the rail by at most the step
per period, and a fast add needs no new settle in lvr_pwm.

``phm_respace`` of a rail in cycle n + 1 is high when, in cycle n, some
active phase of the rail that the targets count has an offset that differs
from its target. It shows that the rail is re-spacing, and it is low while
a new spacing is still being computed.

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

Automatic phase count
^^^^^^^^^^^^^^^^^^^^^

With PHM_AUTO.EN set, the phase manager adds and sheds phases of a running
rail one at a time from its filtered total current, and adds every tracked
phase at once (a **fast add**) on an undershoot event of lvr_nlt or when
the latest total exceeds what the active phases can carry. Below, n is
``phm_count`` of the rail, MIN and MAX are the counts of PHM_AUTO (0 acts as
1), ADD and SHED the per-phase thresholds of PHM_THR and CAP the per-phase
capacity of PHM_CAP, all in the current LSB of ``isn_total``.

**Filter.** Each rail keeps F, a 36-bit signed value with 15 fraction bits,
so the filtered current is f = F / 2^15 in the LSB of ``isn_total``. When
``isn_total_valid`` of the rail is high in cycle C, F in cycle C + 2 is

    F + floor((I x 2^15 - F) / 2^k)

with I the rail's ``isn_total`` and k the FILT field of PHM_CAP, both of
cycle C + 1. F is 0 in every cycle after one in which the rail's
``prot_run`` is low, so f starts from 0 when the rail starts. For example,
with k = 6 and F = 0, a total of 40 A (10,240) gives F = 5,242,880, that is
f = 160 (0.625 A). With k = 0, f follows the total exactly. The floor keeps
f at most 2^(k - 15) LSB below a constant total, and never above it.

**Decisions.** One pipeline serves every rail. Rail r takes its **turn** in
each cycle c with c mod R = r, R being the number of rails of the build and
cycle 0 the first cycle after reset. In its turn the rail's n, f, latest
``isn_total`` (I), its number of tracked phases (T) and its PHM_AUTO (every
field), PHM_THR and PHM_CAP are sampled. The decision falls in cycle
d = c + 3, and it stands only if ``phm_count`` of the rail in cycle d is
still n, the rail had no add, shed or fast add in cycles c to c + 2, and
the rail's PHM_AUTO, PHM_THR and PHM_CAP in cycle d equal those sampled in
its turn. A commit that lands between a turn and its decision therefore
cancels the decision, and the rail's next turn decides on the new settings.
In cycle d, with the values of cycle d for ``prot_run``, ``prot_state``, the
dwell and the phase states:

* A **fast add** happens when PHM_AUTO.EN and ``prot_run`` are high, some
  tracked phase of the rail is inactive or ramping, and either
  ``nlt_fast_add`` of the rail is high in cycle d (no turn needed, and
  PHM_AUTO.EN of cycle d) or the turn's I > n x CAP.
* Otherwise an **add** happens when PHM_AUTO.EN is set, ``prot_state`` is
  ON, no dwell runs, no phase of the rail is wanted and tracked but not yet
  active, n < min(MAX, T) and f > n x ADD.
* Otherwise a **shed** happens under the same conditions, with n > MIN and
  f < (n - 1) x SHED in place of the add's two conditions.

The products are exact (n is at most 16), and f is compared with its
fraction bits, so f > n x ADD means F > n x ADD x 2^15.

**What each one does.** An add makes the lowest-index tracked phase of the
rail that is neither active nor wanted a wanted phase in cycle d + 1. It
joins, with ramp-in and in diode emulation as any join, once the targets
count it, which is in cycle d + 2 + L at the earliest. A shed makes the
highest-index active phase of the rail inactive and not wanted in cycle
d + 1. It stays tracked with its offset. A fast add makes every tracked
phase of the rail active, and every enabled one wanted, in cycle d + 1,
with no ramp-in, ``phm_ramp_scale`` 16 and ``phm_fast`` high in that cycle.
lvr_pwm keeps tracked phases on their period starts, so they can switch at
once, and lvr_nlt's overlap covers them. An ``nlt_fast_add`` pulse in cycle
V + 1 for a sample in cycle V therefore gives the extra active phases in
cycle V + 2.

**Dwell.** Every add, shed and fast add restarts the rail's dwell: after one
in cycle d the dwell runs in cycles d + 1 to d + DWELL x 256, with DWELL
read in cycle d. A rail whose ``prot_run`` is low has no dwell. A fast add
needs no dwell to be over.

So the count only changes while the rail is ON, never passes the MAX or MIN
of the decision by an add or a shed (an add whose decision came before a
commit that lowers MAX still joins), and falls back one phase per dwell after a fast add once
the filtered current allows it. Note that the filter lags the total after a
step, so a dwell that is short against the filter's time constant (2^k
updates of the total) lets the count fall back before f has caught up. The
hysteresis needs SHED below ADD. With SHED above ADD, a filtered current
between them would meet both rules, and the add wins.

With PHM_AUTO.EN clear nothing here acts: every tracked phase is active and
``phm_fast`` stays low.

Example: the small build runs six phases at 400 cycles with the reset
values of PHM_AUTO (except EN), PHM_THR and PHM_CAP, so MIN is 1, MAX 16,
the dwell 16,384 cycles, ADD 30 A, SHED 20 A, CAP 48 A and k = 6. The rail
is ON at a steady 70 A. With n = 6, f < 5 x 20 A, so phase 5 is shed. One
dwell later f < 4 x 20 A, so phase 4 is shed. With n = 4 neither f < 60 A
nor f > 120 A holds, and the count stays at 4. Phases 4 and 5 stay tracked
at offsets 266 and 333. The targets of phases 0 to 3 become 0, 100, 200 and
300, and phases 1 to 3 step towards them by 8 cycles a period.

Example: the load of that rail then rises slowly to 130 A. When f exceeds
4 x 30 A and the dwell is over, an add in cycle d picks phase 4. The
targets become 0, 80, 160, 240 and 320 in cycle d + 11, phase 4 becomes
active in cycle d + 12 at 1/16 of the on-time, in diode emulation, and
moves from 266 towards 320. With n = 5 neither rule holds at 130 A.

Example: the load steps from 130 A to 250 A. The first total above
5 x 48 A = 240 A, visible in cycle C + 1, is sampled in cycle C + 1, the
decision falls in cycle C + 4, and phase 5 is active with the full on-time
from cycle C + 5, together with ``phm_fast``. Had lvr_nlt seen the step
first, its ``nlt_fast_add`` pulse would have done the same one cycle after
the pulse.
