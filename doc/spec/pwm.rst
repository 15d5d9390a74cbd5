lvr_pwm has a period counter per rail and, per phase, a request pipeline
and a pulse guard. A phase starts its own period when its rail's counter
meets the phase's offset. There it latches the rail's on-time command, the
request goes through the dither and the limits, and the guard places the
pulse at the pins six cycles later. The guard is the only path to the pins,
so every invariant of the pulse train is enforced there.
lvr_nlt can add overlap pulses to a rail's phases or blank them, and the
guard applies those too.

All times below are in cycles of ``clk``. "Cycle n" is the cycle that ends
with the rising edge n + 1, and "edge n" is the rising edge that starts
cycle n. Every output is a register, so a value decided in cycle n is seen
from cycle n + 1. Guard times are in units of 1/32 cycle (78.125 ps), and
on-times reported at the ports are in 1/512 cycle.

Rail counter and period
^^^^^^^^^^^^^^^^^^^^^^^

Each rail holds three periods: the **taken** period, the **next** period
and the period **in use** (``pwm_period``). All three are 400 after reset.
The counter ``c`` is 0 in the first cycle after reset, counts up and
returns to 0 after the cycle in which ``c = P - 1``, P being the period in
use. That cycle is the rail's **wrap**. ``pwm_period_start`` is high in
every cycle with ``c = 0``.

In a wrap cycle the next period becomes the period in use and the taken
period becomes the next period, both from the following cycle. A period
taken with a flagged record (see Committed values) is therefore in use from
the second wrap after the record. We hold the period one wrap ahead so that
every phase knows the length of its own period when the period begins.
The on-time commands follow their periods through the same queue (see
Command generations).

Each phase holds two offsets, one for the rail period now running and one
for the next, both 0 after reset. A settled phase (see Activation) moves
them only in its rail's wrap cycle. There it moves the next offset into the
current one and loads the next offset with ``min(phm_offset, T - 1)``, where
``phm_offset`` is sampled in the wrap cycle and T is the taken period in that
cycle. So an offset presented by lvr_phm to a running phase is used from the
second rail period after it appears, and it is always below the period it
is used with.

A phase that is not settled follows ``phm_offset`` in every cycle instead. It
loads the current offset with ``min(phm_offset, P' - 1)`` and the next offset
with ``min(phm_offset, P'' - 1)``, where P' and P'' are the period in use and
the next period of the following cycle. In a wrap cycle P' is therefore the
next period and P'' the taken period.

Activation
^^^^^^^^^^

A phase that becomes active first settles, so that its first period starts
at the offset that lvr_phm gives it for its new active set. A phase is
**kept** in a cycle in which ``phm_active`` or ``phm_track`` is high. Each
phase counts settle cycles, and the count is 0 after reset. The count is 0
in the cycle after a cycle in which the phase is not kept. It grows by one
after a kept cycle in which it is below 6 and ``pwm_level`` is low, and
otherwise holds. The phase is **settled** in cycle n when it is kept and the
count is 6 in cycle n, and it is **ready** when it is settled and
``phm_active`` is high.

A phase that is not settled has no period start, so it latches no request
and cannot rise. A phase that is not ready cannot rise either, and the guard
drops its pending request. The count holds while the level is high, so a
pulse cut when the phase left its previous active set has ended before the
first period of the new one starts.

``phm_track`` lets a shed phase keep its place. lvr_phm raises it for every
enabled phase of a running rail, so a phase that is tracked but not active
stays settled, has its period starts at its offsets (which lvr_phm keeps
while the phase is shed) and moves them at the wraps as an active phase
does. Its period starts latch no request, because it may not switch, so its
dither does not advance. When ``phm_active`` rises in cycle n on a settled
phase, the phase is ready in cycle n and can rise at edge n + 1 with no new
settle. This is what makes a fast add a change of permission only. A phase
that is neither tracked nor active behaves as before, and with automatic
phase management off lvr_phm tracks exactly the active phases.

lvr_phm shows the target of a phase from the cycle it becomes active,
whether it was enabled before its rail started or joins a running rail. In
both cases the offsets that the phase holds when it becomes ready
are its target, and its first pulse rises at that offset. With a phase that
becomes active in cycle A and may switch from then on, the first rise is at
edge M + 6, M being the first cycle from A + 6 in which the counter meets
the target. The first pulse therefore rises by edge A + P + 11 at the
latest, P being the period in use.

Example: six phases are enabled on a rail of 400 cycles. The rail starts,
and the phases become active in cycle A with offsets 0, 66, 133, 200, 266
and 333 from lvr_phm. Each phase has its first period start at the first
counter match from A + 6, and the first pulses are interleaved.

Phase periods
^^^^^^^^^^^^^

Phase p of rail r has a **period start** in every cycle M in which it is
settled and the rail's counter equals the phase's current offset. A settled
phase has one per rail period.
The phase's own period at the pins runs from edge M + 6 to edge M' + 6,
where M' is its next period start, and its length is
``L = P - o + o'`` cycles, with P the period in use in cycle M and o, o' the
current and next offsets in cycle M. L is shorter than P when the offsets
move towards the start of the period (re-spacing), and it can be as short
as one cycle. A period shorter than five cycles latches no request, so it
has no pulse and does not advance the dither. Such a period only arises
when an offset jumps from the end of the period to its start, and it could
carry at most 127 guard units anyway. The rule keeps one request in flight
per phase, which the request pipeline relies on.

The maximum-duty limit of the period is ``D = floor(PWM_MAX_DUTY x L / 32)``
in guard units, which is ``floor(PWM_MAX_DUTY x L x 32 / 1024)``.

Request
^^^^^^^

In cycle M the phase latches a request if it may switch in cycle M (see
Switching permission) and L is at least 5. Otherwise the period has no
request. The request is

* ``T = ton + trim``, where ``ton`` is the rail's command in cycle M (see
  Command generations) and ``trim`` is the phase's ``bal_trim`` in cycle M,
  signed,
* set to 0 if negative,
* scaled to ``(T x s) >> 4`` if ``phm_ramping`` is high in cycle M, with
  ``s = phm_ramp_scale`` in cycle M,
* limited to 2^20 - 1.

**Dither.** Each phase has a 4-bit accumulator ``a``, 0 after reset. Every
latched request, in the order of the period starts, computes
``x = T[3:0] + a`` and sets ``a = x mod 16``. The requested on-time in guard
units is ``q = T[19:4] + (x >= 16 ? 1 : 0)``. The accumulator advances with
every latched request, including one that the guard later drops. Over any
run of requests that the guard issues unchanged, the sum of the applied
on-times differs from the sum of ``T / 16`` by less than one guard unit.

**Limits.** A request with ``q = 0`` issues no pulse. Otherwise the
**planned** on-time is ``min(max(q, MIN_ON), D)``, with MIN_ON and D of this
period. A planned on-time below MIN_ON (possible only when D < MIN_ON)
issues no pulse. A request that asked for a skip decision (see Pulse
skipping) is not built from T. It is MIN_ON when the decision was a pulse
and 0 otherwise, and the same limit to D applies.

Pulse skipping
^^^^^^^^^^^^^^

A command below the minimum on-time cannot be applied by every phase in
every period, so the rail applies it as a pattern of pulses of exactly
MIN_ON. One deficit accumulator per rail decides, period start by period
start, whether the phase pulses or stays low (off in diode emulation).
Because the decisions follow the period starts of all the rail's phases in
interleave order, the average on-time per period start equals the command
and the rail's pulses are evenly spaced, instead of every phase skipping
in the same period.

**Ask.** The rail's command is **below** in cycle n when ``ton < 16 x
MIN_ON``, with ``ton`` the rail's command and MIN_ON the rail's taken value
in cycle n. ``pwm_skipping`` of the rail is high in cycle n + 1 when it is
below in cycle n. A period start in cycle M that latches a request asks for
a decision when the phase may switch in cycle M and the command is below.
Trims and the ramp scale do not enter the on-time of a request that asks,
so every pulse of a skipping rail is exactly MIN_ON.

**Decision.** In every cycle in which the rail may switch (its
``prot_run`` and run bit high, ``ref_prebias``, ``prot_shutdown``,
``prot_hold_low``, ``nlt_blank`` and ``pwm_stale`` low), the lowest-numbered
phase of the rail that asks and has no decision yet gets one. A phase can
wait for its decision from cycle M to cycle M + 3. A period start that has
no decision by the end of cycle M + 3 (only possible when more than four
phases of a rail start in the same few cycles, or when the rail may not
switch in those cycles) stays low without touching the accumulator.

The accumulator ``a`` holds 16 bits in 1/512 cycle. With ``m = 16 x
MIN_ON`` and ``c`` the rail's command, both of the decision cycle, and
``c`` taken as m when the command is no longer below, a decision computes
``s = a + c`` and

* pulses when ``s >= m``, and ``a`` becomes ``s - m``,
* skips otherwise, and ``a`` becomes ``s``.

In every cycle in which the rail may not switch, ``a`` is set to ``8 x
MIN_ON`` (half of m). So the first decision after a start, and after
a blank or a stale command, pulses once the commands have added up to half
the minimum on-time. After reset ``a`` is 0.

Over any run of decisions with a fixed command and MIN_ON, the applied
on-time (pulses times m) differs from the sum of the commands by less than
m, and two consecutive pulses of the rail are ``floor(m / c)`` or
``floor(m / c) + 1`` decisions apart. A decision is taken in the period
start's own cycle unless phases with a lower index asked in the same cycle.

Example: MIN_ON = 128 (m = 2048) and a command of 757 (0.37 x MIN_ON) on a
rail of six phases. After the start a is 1024, so the first decision skips
(a becomes 1781) and the second pulses (a becomes 2538 - 2048 = 490). From
then on the rail pulses at every second or third period start, 37% of them,
always at 128 guard units. The pulses fall
on the phases whose period starts come at the crossings, so with 2.7
decisions between pulses they move around all six phases.

**Dither and reports.** For a request that asks, the sigma-delta
accumulator advances by ``T[3:0]`` of T formed as under Request (trim,
floor at zero and ramp scale included), but its carry does not change that
request. A request decided as a skip reaches the guard with ``q = 0``.
``pwm_ph_skip`` of the phase is high for one cycle, two cycles after the
decision cycle, for every skip decision and for every period start left
without a decision at cycle M + 3 (then in cycle M + 5). lvr_isn takes it as
a sign that the phase still switches.

**Resolution.** Above the minimum on-time the resolution is the dithered
1/512 cycle of the Resolution invariant. Below it the rail's output moves
in steps of one MIN_ON pulse, spread over the decisions: the average
on-time is exact over a run of decisions, but a single period carries
either nothing or MIN_ON. With MIN_ON = 128 (320 ns), 12 V in and a period
of 400 cycles, one pulse is worth 12 V x 128 / (400 x 32) = 120 mV of one
phase's average, and the rail's output ripple at its pulse rate is set by
the output filter, not by the command's LSB. Note that a command with a
simple ratio to m can put every pulse on the same phases (with six phases
and c = m / 6 every pulse falls on one phase), because the crossings then
repeat with the interleave.

A pulse granted by the decision still passes the guard. The minimum
off-time, an overcurrent skip or a lost permission can drop it, and the
accumulator is not given the pulse back.

Pulse guard
^^^^^^^^^^^

The request of the period started in cycle M is **pending** from cycle
M + 5 until it rises, until cycle M' + 4 (M' being the phase's next period
start, whether or not that period has a request), or until a cycle in which
the phase is not ready or its rail is blanked.
The pulse rises at edge n + 1 (``pwm_level`` high from cycle n + 1) when, in
cycle n,

* the request is pending and has a pulse,
* the phase may switch and is ready,
* ``pwm_level`` is low,
* the off-time at edge n + 1 is at least MIN_OFF, and
* the on-time ``on = min(planned, C, 32 x (M + 6 + L - (n + 1)))`` is at
  least MIN_ON, with C the phase's cap in cycle n (see Cap).

The off-time at edge n + 1 is ``32 (n + 1) - t_f`` guard units, where t_f is
the time of the phase's previous fall (below). Before the first fall after
reset it counts as unlimited. The second term in ``on`` is the time left to
the end of the period, so a pulse that rises late is shortened and never
reaches into the next period. A pulse therefore rises at its period start
unless the minimum off-time or the permission holds it back, and then at
the first clock edge that allows it. The MIN_ON, MIN_OFF and D used are
those of the pending request. A request whose cap keeps it below MIN_ON
stays pending and rises in the first cycle in which the cap allows
MIN_ON, or not at all if the request expires first.

A pulse that rises at edge R with on-time ``on`` falls at guard time
``32 R + on``. ``pwm_level`` goes low at edge ``E = R + floor(on / 32)``, and
``fine_code`` is ``on mod 32`` in cycles R to E - 1 and zero in every other
cycle. The fall lands at ``t_f = 32 E + (on mod 32)``. Because MIN_ON is at
least 32, E is later than R, and because the code is zero outside pulses,
every rise has fine code zero in the cycle before it.

**Cut.** When the phase may not switch in a cycle n in which ``pwm_level``
is high, the on-time becomes ``min(on, max(MIN_ON, 32 (n + 2 - R)))``, where
MIN_ON is the pulse's own. The new fine code is shown from cycle n + 1. So
the pulse ends at edge n + 2, or at R plus the minimum on-time if that is
later, and never later than planned. With ``prot_shutdown`` high in cycle B
the high side is off at edge B + 2 at the latest, plus whatever the minimum
on-time forces. Maximum duty and the minimum off-time are not cuts. They
are applied at the rise.

Example: with MIN_OFF = 128 and a fall at guard time 32 E + 31 (fine code
31), the off-time at edge E + 4 is 97, so the next pulse rises at edge
E + 5 with an off-time of 129.

Cap
^^^

Every pulse is held at its rise to the time its phase current needs to
reach the overcurrent limit, so the limit works cycle by cycle on the peak
current and not only on the samples. lvr_isn computes that time from the
phase's current estimate (``isn_cap``, see Cycle-by-cycle cap in the
lvr_isn section). The estimate falls while the phase is low or off, so the
cap gives each pulse credit for the fall since the last one. The cap C of
phase p in cycle n is ``isn_cap[p]`` of cycle n - 1, and 0 in the first
cycle after reset. It is used only at the rise (see Pulse guard and
Overlap rise). A pulse in flight keeps its on-time when C changes.

A phase is **capped** in cycle n when either

* ``pwm_level`` is high and the pulse in flight is a capped pulse, one
  whose on-time at its rise was C, below what it would have been without
  the cap (the planned on-time or the overlap's duty left) and not above
  the time to the end of the period, or
* ``pwm_level`` is low, the phase may switch and is ready, and the on-time
  it would rise with is at least MIN_ON without the cap but below MIN_ON
  with it.

``pwm_capped`` of a rail is high in cycle m when some phase of the rail was
capped in any of the cycles m - 17 to m - 2. Every cap therefore shows for
16 consecutive cycles, so each sample boundary of lvr_comp, one every 16
cycles, sees every cap of the sample period before it (with the fixed
two-cycle delay). lvr_comp stops its integrator from winding further while
it is set.

A capped pulse is not an overcurrent event. Its strobe falls in the middle
of the capped on-time and ``pwm_strobe_ton`` reports that on-time, so
lvr_prot predicts a peak of the mid-pulse sample plus half the ripple of
the capped pulse, which is at the limit when the estimate was right. A
sample past the limit is an event whether its pulse was capped or not, so
a wrong inductance register or a shorted stage still faults.

Example: at 12 V to 1.2 V with 150 nH and a 60 A limit, a phase whose
estimate is 40 A at its rise gets a cap of about 20 A x 150 nH / 10.8 V =
278 ns (3555 guard units). A normal request of 200 cycles rises with 111
cycles, has its strobe 56 cycles after the rise, and the phase shows as
capped for the whole pulse.

Strobe and applied on-time
^^^^^^^^^^^^^^^^^^^^^^^^^^

``istrobe`` is high in one cycle per pulse, the cycle nearest the middle of
the pulse: cycle ``R + floor((on + 32) / 64)``, on being the on-time at the
rise. It is never later than the last cycle of the pulse, E - 1. So a pulse
shorter than two cycles (on below 64) has its strobe in cycle R, and a cut
that makes E - 1 earlier moves the strobe to E - 1. The strobe is always
inside the pulse.

We round to the nearest cycle rather than down because the inductor current
rises during the on-time. A strobe that is early on average reads every
phase low, by up to half a cycle of current slope, and that error adds up
in the rail total.

The strobe outputs change in the strobe cycle and hold until the next
strobe of the phase. From the cycle in which ``istrobe`` is high:

==================  ==========================================================
output              value
==================  ==========================================================
``pwm_strobe_ton``  the on-time at the rise, ``min(16 on, 2^20 - 1)`` in 1/512
                    cycle, before any cut
``pwm_strobe_de``   the phase's diode emulation in the cycle before the strobe,
                    which is the value ``pwm_de`` shows in the strobe cycle
==================  ==========================================================

A current sample taken at the strobe is therefore always paired with the
pulse it was taken in, also when the pulse is cut later. Both are 0 after
reset.

In cycle E (the first cycle with ``pwm_level`` low) ``pwm_ph_ton_valid`` is
high and ``pwm_ph_ton`` shows the pulse's final on-time in 1/512 cycle,
``min(16 on, 2^20 - 1)``, after any cut. ``pwm_ph_ton`` holds the value until
the next pulse falls. PH_TON shows it from cycle E + 1.

Example: a pulse rises at edge R with an on-time of 6441 guard units (201
cycles and 9/32). Its middle is 100.6 cycles after the rise, so the strobe
is in cycle R + floor(6473 / 64) = R + 101 and ``pwm_strobe_ton`` becomes
103056 there. If the pulse is cut in cycle R + 50, it falls at edge R + 52.
The strobe moves to cycle R + 51, ``pwm_strobe_ton`` still becomes 103056,
and in cycle R + 52 ``pwm_ph_ton`` shows 16 x 1664 = 26624. A pulse of 40
guard units has its strobe in cycle R and falls at edge R + 1.

Overcurrent cut and skip
^^^^^^^^^^^^^^^^^^^^^^^^

lvr_prot raises ``prot_oc_cut`` of a phase for one cycle when it finds an
overcurrent event for that phase. What happens depends on ``pwm_level`` of
the phase in that cycle n.

* **Cut.** With ``pwm_level`` high, the pulse in flight is cut as if the
  phase had lost its permission in cycle n (see Cut). It ends at edge n + 2,
  or at R plus the pulse's MIN_ON if that is later, and never later than
  planned. The permission itself is not affected, so the next period's pulse
  rises as usual.
* **Skip.** With ``pwm_level`` low, the phase skips its next pulse. In
  cycle n and in every later cycle until the skip is used, a cycle in which
  the guard would start a pulse (every condition under Pulse guard holds)
  starts none. Instead the pending request is dropped, just as if it had
  risen, and the skip is used. The skip is also cleared in a cycle in which
  the phase is not ready. A second event before the skip is used changes
  nothing.

A skipped request was latched at its period start, so the dither
accumulator has advanced for it as for every latched request, and the
pulses after the skip carry the same dither sequence as without the event.
A skip only removes a pulse. The minimum off-time is measured from the last
pulse that did fall, the phase's period starts stay where they are, and no
other phase sees any change.

Examples, on a phase with a 400-cycle period whose requests reach the guard
in cycles S, S + 400, S + 800:

* An event arrives 20 cycles after the pulse of period S has fallen. The
  request of period S + 400 is dropped in cycle S + 400, the cycle that
  would have started it, and the pulse of period S + 800 rises at its period
  start as usual.
* A rise of period S waits for the minimum off-time until cycle S + 10. An
  event in cycle S + 2 drops that request in cycle S + 9 (the cycle that
  would have started it), so period S has no pulse and period S + 400 rises
  at its start.
* An event arrives in the cycle that decides a rise. The pulse does not
  rise, and the request is dropped in that same cycle.

Switching permission
^^^^^^^^^^^^^^^^^^^^

A phase **may switch** in cycle n when, in cycle n, its rail's ``prot_run``
is high, ``ref_prebias``, ``prot_shutdown`` and ``prot_hold_low`` of its rail
are low, ``phm_active`` is high, ``prot_phase_fault`` is low, the run bit of
its rail's latest record is set (0 after reset), and ``pwm_stale`` of its
rail is low. A phase's rail is its PHASE_MAP bit, or rail 0 in a one-rail
build.

The permission is checked at the period start, at the rise and in every
cycle of a pulse. A phase with a latched fault therefore never starts a
pulse, and a pulse in flight when the fault latches is cut as above.
``nlt_blank`` of the rail also takes the permission away (see Overlap and
blanking).

Output modes
^^^^^^^^^^^^

A phase runs in **diode emulation** in cycle n when its rail's
``nlt_overlap`` is low and its rail's ``ref_de`` is high, ``phm_ramping`` is
high, or the taken DE_EN bit of PWM_CTRL is set and ``ref_down`` is low.
``pwm_de`` shows this one cycle later. An overlap therefore always runs in
forced conduction, because the low side must carry the current that the
overlap pulses build up.

The **hold** applies in cycle n when the rail's ``prot_hold_low`` is high,
the phase's ``stage_en`` is high and ``prot_phase_fault`` is low. From the
decisions of cycle n:

* ``pwm_drive`` in cycle n + 1 is high when ``pwm_level`` is high in cycle
  n + 1, when the level falls at edge n + 1, when the hold applies, or when
  the phase may switch and is not in diode emulation. Otherwise the phase is
  off.
* ``stage_en`` in cycle n + 1 is high when ``phm_active`` and the rail's
  ``prot_run`` are high, when the hold applies, when ``pwm_level`` is high
  in cycle n + 1, or when the level falls at edge n + 1.

The drive and the stage enable stay on in the cycle after every fall,
because the fall lands up to 31/32 cycle after its edge and an earlier
release would cut the pulse. So a rail that stops with a pulse in flight
(a latched fault, say) keeps the stage enabled until the guard has ended
the pulse at its minimum on-time.
In diode emulation the phase is therefore low for that one cycle and then
off. Under the hold a phase that was enabled stays enabled and low until the
hold ends, and then follows the rules above.

Overlap and blanking
^^^^^^^^^^^^^^^^^^^^

lvr_nlt raises ``nlt_overlap`` of a rail for an undershoot and ``nlt_blank``
for an overshoot, never both. While a rail is in overlap, every ready phase
of the rail that may switch gets one overlap pulse in each of its own
periods, as early as the minimum off-time allows, with on-time

    w = min(D - used, C, time to the end of the period)

where ``used`` is the on-time that the phase's pulses of this period have
had so far and C is the phase's cap (see Cap). A normal pulse of
the period that has not risen yet becomes the overlap pulse, and one in
flight runs to its end before the overlap pulse rises.
The pulse guard applies the overlap exactly as it applies a normal request,
so minimum on-time, minimum off-time, maximum duty and the permission hold
as before. The rules in detail follow.

**Guard period.** Every period start M with L of at least 5 opens a guard
period from cycle M + 5 to cycle M' + 4, whether or not it latched a
request. The guard keeps the duty left in it, B. B is D in cycle M + 5, and
it drops by the on-time of each pulse of the period when that pulse falls.
A pulse of the period before that falls at edge M + 6 does not count. B
becomes 0 after a cycle in which the phase is not settled and stays 0 until
a guard period opens in a cycle in which the phase is settled, so a phase
that was not settled at M + 5 has no overlap pulse in that period. A period
shorter than 5 cycles has no guard period and no overlap pulse, just as it
has no request.

**Overlap rise.** In a cycle n in which the rail's ``nlt_overlap`` is high
and the guard period has had no overlap pulse yet (always true in cycle
M + 5), the guard uses the overlap on-time

    w = min(B, C)

in place of the pending request's planned on-time, with C the phase's cap
in cycle n. Every condition under Pulse guard then applies unchanged with
``planned`` replaced by w: the phase may switch and is ready, the level is
low, the off-time and ``on = min(w, 32 x (M + 6 + L - (n + 1)))`` are at
least the period's MIN_OFF and MIN_ON, and w is not 0. The pulse rises at
edge n + 1. A pending normal request is taken by the overlap pulse, which
is never shorter than the request would have been under the same cap,
because nothing has been used while a request is pending.

That rise is the period's overlap pulse, and the guard period has no other.
A pulse that reaches the duty limit therefore waits for the next guard
period. An overcurrent skip drops an overlap rise like a normal one, and the
dropped rise counts as the period's overlap pulse. A normal pulse already in
flight when an overlap starts keeps its on-time, and the period's overlap
pulse follows it after the minimum off-time, with B less what it used.

**End of an overlap.** When lvr_nlt hands the rail back, the phases must
carry on at the current that the new load needs, so we neither cut the
overlap pulses at once (the rail would have no source until the next
period starts) nor let them run their full overlap on-time (which
overshoots). Each overlap pulse in flight ends when its on-time from its
rise reaches the on-time of the **handback command**, the rail's first
on-time record with its run bit set that arrives in cycle F + 4 or later,
F being the cycle of the rail's ``nlt_fill`` pulse. That is the first
record that lvr_ff computes from the fill. An overlap pulse is one that
rose as an overlap pulse.

An overlap pulse that is in flight in the cycle n after the one in which
the handback command arrives, with ``nlt_overlap`` low in cycle n, gets the
on-time

``min(on, max(h, MIN_ON, 32 (n + 2 - R)))``, with ``h = floor(t / 16)``,

where t is the rail's command in cycle n (the handback command), R the
pulse's rise edge and MIN_ON the pulse's own. The new fine code is shown from cycle n + 1. So the pulse
ends at R + h, or at edge n + 2 if it is already past that, never before
its minimum on-time and never later than planned. Until the handback
command arrives the pulse runs as planned, and a pulse that rose after
``nlt_overlap`` fell is a normal pulse that the handback command does not
touch. Phases that are not high resume their normal requests at their own
period starts. An overlap that ends without ``nlt_fill`` (an abort) leaves
its pulses as planned, and a loss of permission or ``prot_oc_cut`` cuts
them as usual.

**Dither and requests.** An overlap does not change the request pipeline. A
period start in overlap latches its request as usual and the dither
advances with it. If that request rises as or inside an overlap pulse, the
rounding it carried is lost for that period only. The overlap pulse itself
has no sub-step part.

**Strobe and on-time reports.** An overlap pulse has its strobe in the
cycle nearest its middle, ``pwm_strobe_ton`` shows its on-time at the rise
and ``pwm_ph_ton`` its final on-time, as for every pulse.

**Blanking.** While the rail's ``nlt_blank`` is high its phases may not
switch. No phase of the rail rises, a pulse in flight is cut as on any loss
of permission, and a pending request is dropped. A period start in a blanked
cycle latches no request, so its dither does not advance. After the blank
the first pulse of a phase comes from the first period start M that latched
a request and whose request reaches the guard (cycle M + 5) after the last
blanked cycle. The drive is off from the cycle after a blanked cycle unless
the hold applies or a pulse is still ending, and ``stage_en`` follows its
usual rule, so the stages stay enabled.

Example: a rail of 400 cycles with MIN_OFF 128 and PWM_MAX_DUTY 922 runs at
25% duty, so D is 11525 and every normal pulse has 3200 guard units. A
phase's normal pulse rises at its period start edge S and falls at edge
S + 100. ``nlt_overlap`` is high from cycle S + 150 with a cap of 4000.
The phase rises at edge S + 151 with min(11525 - 3200, 4000, 32 x 249) =
4000 guard units. If ``nlt_fill`` pulses in cycle S + 190 and a handback
command of 2400 (h = 150) arrives in cycle S + 199, the pulse has had more
than h by then and falls at edge S + 202. A handback command of 102400 (h = 6400) leaves it at its
planned fall at edge S + 276.

Stale command
^^^^^^^^^^^^^

Each rail counts the cycles since its last on-time record. The count is 0 in
the cycle after a record and grows by one per cycle, saturating. It is
saturated after reset. ``pwm_stale`` in cycle n + 1 is high when the count in
cycle n + 1 is at least K, where K in cycle n is 16 times the taken stale
limit, or 16 times the period in use if the limit is 0. With the reset limit
of 4 a rail is stale from the 65th cycle after its last record. lvr_reg
raises the STALE event when ``pwm_stale`` rises. A rail is stale from reset
until its first record, and that initial state raises no event.

Committed values
^^^^^^^^^^^^^^^^

When an on-time record with ``ff_commit`` set arrives for a rail in cycle n,
the rail takes from ``reg_cfg_pwm`` in cycle n, for use from cycle n + 1:

===============  ==============================================================
field            taken as
===============  ==============================================================
PWM_PERIOD       the taken period, limited to 200 to 1333
PWM_MIN_ON       MIN_ON, raised to 32 if smaller
PWM_MIN_OFF      MIN_OFF
PWM_MAX_DUTY     PWM_MAX_DUTY
PWM_CTRL         the stale limit and DE_EN
===============  ==============================================================

Until the first flagged record the values are the registers' reset values
(400, 128, 128, 922, stale limit 4, DE_EN clear). MIN_ON, MIN_OFF and D
enter a request at its period start, so the limits change at each phase's
next period start. The period changes as described under Rail counter and
period. A minimum on-time of one cycle is needed because a rise and a fall
cannot use the same clock edge.

Software should change the period of a running rail in steps. The phases
keep their offsets at a change and move towards the new spacing by the
PHM_CTRL step each period, so after a large jump their longer pulses start
together for several periods, and in discontinuous conduction the current
at a given command grows with the period. On the small harness board a
jump from 400 to 1333 cycles at 30% load swings the output by about
130 mV with the loop open, past the overvoltage window.

Command generations
^^^^^^^^^^^^^^^^^^^

lvr_ff scales every on-time command for the taken period (PWM_PERIOD
limited to 200 to 1333) from the flagged record on, while lvr_pwm uses
that period only from the second wrap after the record. A phase must
therefore never latch a command scaled for one period in a period of
another length. We group the records of a rail into generations for this.

* A flagged record whose period, after limiting, differs from the taken
  period before it opens a new generation and belongs to it. Every other
  record belongs to the generation of the record before it. The first
  generation starts at reset.
* Each of the three periods of a rail carries the generation of the record
  that took it, and keeps it as it moves to next and in use. The reset
  period belongs to the first generation.
* The rail's **command** in cycle n is the newest record received in cycle
  n - 1 or earlier that belongs to the generation of the period in use in
  cycle n. It is 0 if that generation has no record, which can happen only
  to the first generation (for example when the first record after reset
  changes the period).

Without a period change every record is of the generation in use, so the
command is simply the latest record. After a change, period starts keep
latching the newest command of the old generation until the new period is
in use, and from the cycle after that wrap the newest command of the new
generation. A flagged record that repeats the taken period keeps the
generation, so a commit of other fields delays no command. A record in a
wrap cycle joins the generations as they are after the wrap, like its
period.

Example: a rail runs at 200 cycles, and lvr_ff sends commands of about 50
cycles (25% duty). PWM_PERIOD is committed as 600 with a record in cycle n
between the wraps W1 and W2, and that record carries 150 cycles. The period
of 600 becomes the next period at W2 and is in use from W3 + 1, W3 being
the wrap after W2. Period starts up to cycle W3 latch the last command
received before cycle n, about 50 cycles, even though newer records of
about 150 cycles have arrived. From cycle W3 + 1 the phases latch the
newest record, about 150 cycles in a period of 600.

Phase slice
^^^^^^^^^^^

Each phase is one module, lvr_pwm_slice, with the request pipeline
(lvr_pwm_channel) and the guard (lvr_pwm_guard). Its outputs are registers,
so the large build can place one hardened layout per phase. Everything that
changes only with a commit stays in the rail. The rail keeps MIN_ON, MIN_OFF
and PWM_MAX_DUTY together with their values of the last five cycles, so a
request reads the values of its own period start when it needs them instead
of carrying them through the pipeline.

After the period start the request has five cycles to reach the guard. The
sum with the trim, floored at zero, is taken in cycle M. The ramp scale
follows in two adds with s written in base-4 digits, ``s = 16 d2 + 4 d1 +
d0`` with d2 from 0 to 2 and d1, d0 from -2 to 2. Cycle M + 1 forms
``16 d2 T + 4 d1 T`` and cycle M + 2 adds ``d0 T``, so no multiplier is
needed. The limit to 2^20 - 1 and the dither follow in M + 3 and the
minimum on-time in M + 4. In the same cycles the duty limit is formed by
shift-add, with the base-4 digits of PWM_MAX_DUTY from the most significant
one, the top two in M + 1 and one per cycle after that, each times L, 2L or
3L. ``PWM_MAX_DUTY x L`` is complete in cycle M + 5, where the guard takes
the smaller of the request and ``floor(PWM_MAX_DUTY x L / 32)``. This
sharing needs one request in flight at a time, which is why a period
shorter than five cycles latches none.

The overlap adds to each guard the duty left in its period and the
handback's end of its pulse, while the rail's overlap, blanking and
handback command are selected per phase outside the slice. The guard
registers the cap before it enters the rise decision. That costs the cap
one cycle but ends the path from lvr_isn's cap pipeline at the slice's
input register. The skip decisions are the one piece of the pulse train
shared between the slices of a rail. Each slice shows whether it asks, and
the rail answers one of them per cycle.

Timing summary
^^^^^^^^^^^^^^

=====================================================  ========================
event                                                  effect at the pins
=====================================================  ========================
period start (counter meets the offset) in cycle M     rise at edge M + 6 at
                                                       the earliest
phase becomes active in cycle A                        first period start
                                                       from cycle A + 6
on-time record in cycle n                              used by period starts
                                                       from cycle n + 1, or
                                                       once its period is in
                                                       use
flagged record in cycle n                              limits for period starts
                                                       from cycle n + 1
shutdown, hold or phase fault high in cycle B          no rise from edge B + 1;
                                                       a pulse falls by edge
                                                       B + 2 or at MIN_ON
shutdown or fault in cycle B, no pulse in flight       ``pwm_drive`` low from
                                                       cycle B + 1
``prot_oc_cut`` in cycle B, pulse in flight            falls by edge B + 2 or
                                                       at MIN_ON
``prot_oc_cut`` in cycle B, no pulse in flight         next pulse dropped, no
                                                       rise from edge B + 1
                                                       until then
``nlt_overlap`` high in cycle n                        overlap rise at edge
                                                       n + 1 at the earliest
``nlt_blank`` high in cycle n                          no rise from edge n + 1;
                                                       a pulse falls by edge
                                                       n + 2 or at MIN_ON
``phm_active`` rises in cycle n on a settled phase     rise at edge n + 1 at
                                                       the earliest
``isn_cap`` changes in cycle n                         C of cycles from n + 1,
                                                       rises from edge n + 2
handback command arrives in cycle n                    overlap pulse in flight
                                                       falls by edge n + 3,
                                                       at R + h or at MIN_ON
skip decision in cycle D                               ``pwm_ph_skip`` high in
                                                       cycle D + 2
phase capped in cycle n                                ``pwm_capped`` high in
                                                       cycles n + 2 to n + 17
=====================================================  ========================

During reset ``pwm_level``, ``pwm_drive``, ``stage_en``, ``istrobe`` and
``pwm_ph_ton_valid`` are low and ``fine_code`` is zero.
