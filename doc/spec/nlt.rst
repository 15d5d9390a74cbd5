lvr_nlt answers a load step faster than the linear loop can. Each rail
watches its calibrated error. A large positive error that is still rising
means the output is sagging under a load step, so we start an **overlap**:
every phase of the rail turns on within its pulse guard and the phase
manager adds every mapped phase at once. A large negative error that is
still falling means the load was released, so we start a **blank**: no
phase of the rail switches. While an event runs, the compensator's
integrator and the balance loop are held. When the error is back and has
turned, or the event has lasted its longest time, we hand back to the loop
with the command that the new load needs, so linear control starts from
the new operating point. Alongside, lvr_nlt keeps an on-time cap for every
phase, which limits each overlap pulse to the time its current needs to
reach the overcurrent limit.

Every output is a register. Everything is off at reset (NLT_CTRL.EN = 0),
and then the unit never starts an event.

Error history and triggers
^^^^^^^^^^^^^^^^^^^^^^^^^^

A **sample** of rail r is a cycle with ``efe_valid`` high and ``efe_rail`` =
r. The unit uses the sample's value

* ``e = max(efe_err, 4096)`` when ``efe_sat`` is set and ``efe_err`` is not
  negative,
* ``e = min(efe_err, -4096)`` when ``efe_sat`` is set and ``efe_err`` is
  negative,
* ``e = efe_err`` otherwise,

so a saturated sample counts as at least full scale (256 codes) in its
direction. Every sample of the rail, whatever the state, enters a history
of the rail's last seven values, which are zero after reset. Below, e[n] is
the sample's own value and e[n-K] the value K samples earlier.

The committed fields of NLT_CTRL, NLT_UNDER and NLT_OVER are in ADC codes,
and the unit compares them in calibrated-error units (1/16 code), so each
is multiplied by 16. K and MAX_DUR of 0 act as 1. With UMAG, USLOPE, OMAG,
OSLOPE and EXIT so scaled, a sample is an

* **undershoot** when ``e[n] >= UMAG`` and ``e[n] - e[n-K] >= USLOPE``,
* **overshoot** when ``e[n] <= -OMAG`` and ``e[n] - e[n-K] <= -OSLOPE``,

all in exact signed arithmetic. When both hold (only possible with zero
thresholds), the sample is an undershoot.

The reset thresholds are 40 codes (20 mV) of magnitude, well inside the
50 mV window of PROT_VOUT, and 5 codes of slope over K = 2 samples
(31 mV/us). A board sets its own from the rule below. The unit needs the
samples of one rail at least two cycles apart, which the error ADC's
16-cycle period gives.

Choosing the thresholds
^^^^^^^^^^^^^^^^^^^^^^^

Every load step that the linear loop alone would let past a protection
window must start an event. A loop with crossover f_c holds a step dI on
the output capacitance C to a peak of about dI / (2 pi f_c C), so the
smallest step that needs an event is

``dI_min = 2 pi f_c C W``,

with W the undervoltage window for a step up and the overvoltage window for
a release (50 mV each at reset). Right after its edge such a step moves the
output at ``dI_min / C = 2 pi f_c W``, and by the time the deviation passes
the magnitude threshold the loop has taken away less than half of that. We
set the slope threshold at half, over K = 2 samples of 40 ns, in codes of
0.5 mV:

``USLOPE = OSLOPE = max(1, floor(pi f_c W x 2 x 40 ns / 0.5 mV))``.

K stays at 2 because it also sets how soon the turn is seen (see the end of
an event). A slope threshold of one code still needs the error to be
rising, and the magnitude threshold keeps ripple and noise out.

The magnitude threshold must leave room in the window for what the output
loses after the trigger. From the triggering conversion to the first
overlap pulse at the pins takes t_d = 100 ns at most (the conversion
latency, the unit's cycle, the 8 cycles to the pins and the pulse's rise),
and meanwhile the output keeps falling at up to dI / C. Then the N phases
slew their current at ``M = N (Vin - Vout) / L`` until they carry the load,
so the largest step dI_max loses at most a further ``dI_max^2 / (2 M C)``:

``UMAG <= (W - dI_max t_d / C - dI_max^2 / (2 M C)) / 0.5 mV``.

For a release the same bound gives OMAG with ``M = N (Vout + 0.6 V) / L``,
because in a blank the current freewheels through the low-side body diodes.
We use 40 codes (20 mV) wherever the bound allows it, since a lower
magnitude only starts events for steps that the loop holds anyway. A
release whose bound is negative cannot be held inside the window by any
controller on that board, whatever the thresholds.

The harness boards at Vin = 12 V, Vout = 0.75 V and the reset windows,
with f_c from the compensator design of the harness and dI_max the step
from the tests' light level to full load:

=========  ==  ======  ======  ========  ======  =========  ======  =======  ============
board      N   L       C       f_c       dI_min  half       USLOPE  dI_max   UMAG bound
                                                 slope x 2
=========  ==  ======  ======  ========  ======  =========  ======  =======  ============
small 0    6   150 nH  1.5 mF  46.4 kHz  21.9 A  0.58 mV    1       135 A    27.5 mV (55)
large 0    12  120 nH  6.0 mF  42.0 kHz  79.2 A  0.53 mV    1       450 A    27.5 mV (55)
large 1    4   150 nH  3.0 mF  31.4 kHz  29.6 A  0.39 mV    1       120 A    38.0 mV (76)
=========  ==  ======  ======  ========  ======  =========  ======  =======  ============

So every harness board takes K = 2, USLOPE = OSLOPE = 1 and UMAG = OMAG
= 40. For example on large rail 0, dI_min = 2 pi x 42.0 kHz x 6 mF x 50 mV
= 79.2 A, half its slope is 6.6 mV/us or 0.53 mV over two samples (1.06
codes), and the full step of 450 A loses 7.5 mV during t_d and 15.0 mV
while twelve phases slew at 1125 A/us. A 150 A step there falls at 25
mV/us, four codes over two samples, which the reset slope of five codes
misses. For a release on the same rail the phases fall at 135 A/us, and a
150 A release leaves an OMAG bound of 33.6 mV (67 codes).

Starting an event
^^^^^^^^^^^^^^^^^

Rail r is **steady** in a cycle when all of these hold in that cycle:
NLT_CTRL.EN is set, ``prot_run`` is high and ``prot_state`` is ON,
``prot_shutdown`` and ``prot_hold_low`` are low, ``ref_state`` is REG,
``ref_prebias``, ``ref_slew`` and ``ref_down`` are low, and the rail's slew
tail T is clear.

A slew at a rate the board cannot follow leaves the output behind the
reference when ``ref_slew`` falls, by up to the whole slew, and the output
then arrives with the phases at their current limit and overshoots. That
lag is the slew's, not a load step's, so T keeps the rail out of steady
until the output has landed. T is 0 after reset. It becomes 1 in every
cycle with ``ref_slew`` or ``ref_down`` high, and otherwise becomes 0 in the
cycle of a sample with ``-OMAG <= e[n] <= UMAG`` and ``-OSLOPE <= e[n] -
e[n-K] <= USLOPE``, that is, inside both magnitude thresholds and no longer
moving faster than either slope threshold.

A quiet count Q per rail (0 to 16) keeps the residue of a slew, a start or
an earlier event from starting an event:

1. In a cycle where the rail is not steady, Q becomes 0.
2. Otherwise, in the cycle of a sample that starts an event, Q becomes 0.
3. Otherwise, in the cycle of a sample that ends an event with a handback,
   Q becomes 15 - K.
4. Otherwise, a sample while no event runs adds one to Q, up to 16.

A sample in cycle V starts an event when the rail is steady in cycle V, no
event runs, and either Q is 16 in cycle V (before that sample is counted)
and the sample is an undershoot (overlap) or an overshoot (blank), or the
sample is beyond the rail's handback level (see the end of an event) and
starts the same kind of event again. When both kinds could start, the
overlap wins. So after the
rail becomes steady, 16 samples are counted and the 17th is the first that
can start an event. We chose 16 because it is the longest command filter,
so the records of a slew have left the filter by then. After a handback,
the K + 1 samples that follow are counted and the (K + 2)-th can start the
next event, so its slope e[n] - e[n-K] is taken only from samples after the
handback. That keeps an overlap and a blank from feeding each other.

During an event
^^^^^^^^^^^^^^^

For a sample in cycle V that starts an event, ``nlt_overlap`` (undershoot)
or ``nlt_blank`` (overshoot) and ``nlt_hold`` are high from cycle V + 1.
``nlt_event`` is high in cycle V + 1 only, and so is ``nlt_fast_add`` when
the event is an overlap. At most one of ``nlt_overlap`` and ``nlt_blank`` is
high, and ``nlt_hold`` is high exactly when one of them is.

=============  =====  =========================================================
signal         per    meaning
=============  =====  =========================================================
nlt_overlap    rail   an overlap runs
nlt_blank      rail   a blank runs
nlt_hold       rail   an event runs: integrator hold and balance freeze
nlt_fast_add   rail   pulse: an overlap starts (lvr_phm adds every mapped phase)
nlt_event      rail   pulse: an event starts (STATUS.NLT_EVENT)
nlt_fill       rail   pulse: handback, or fill after a fast add
nlt_fill_u     rail   fill command, 18 bits, u LSB
nlt_cap        phase  overlap on-time cap, 16 bits, 1/32 cycle
=============  =====  =========================================================

End of an event
^^^^^^^^^^^^^^^

A sample in cycle V ends an event with a **handback** when the event is
not aborted in cycle V and either

* it is the MAX_DUR-th sample after the starting one, or
* the error is back and has turned: for an overlap ``e[n] <= EXIT`` and
  ``e[n] <= e[n-K]``, for a blank ``e[n] >= -EXIT`` and ``e[n] >= e[n-K]``.

The band test of an overlap has no lower edge, so an error that has gone
past the band to the negative side ends it too, because the output is then
above the reference and more overlap would only push it further (and the
mirror for a blank).

At reset the band is 255 codes and MAX_DUR is 255 samples, so an event
hands back when the slope turns. We chose this because at the output's
extreme the capacitor current is zero and the inductor current equals the
new load, which is exactly the operating point the handback command is
made for. Each sample the overlap runs past the turn adds N (Vin - Vout) /
L x 40 ns of current above the load (18 A on a rail of 6 phases of 150 nH
at 12 V and 0.75 V), and the output pays it back as an overshoot of about
L dI^2 / (2 N Vout C), 3.6 mV for one sample on 1.5 mF and four times that
for two. A narrow band instead waits until the output is back near the
reference, when most of the step's current is already excess, and the
output then overshoots by far more than the step's undershoot. K = 2 sees
the turn about one sample after the extreme, half a sample later than
K = 1, and compares samples far enough apart that a code of ripple near
the extreme is less likely to end an event early. The longest event on a
rail of these sizes is a release at 0.6 V (about 7.5 us, 188 samples, for
450 A on 12 phases of 120 nH), so a MAX_DUR of 255 samples (10.2 us) only
stops an event that never turns. When ``nlt_overlap`` falls, lvr_pwm cuts
the overlap pulses in flight back to the normal on-time each one took (see
its section), so the phases stop adding current at the handback.

At a handback
``nlt_fill`` is high in cycle V + 1 and ``nlt_overlap``, ``nlt_blank`` and
``nlt_hold`` are low from cycle V + 1, so ``nlt_hold`` is low in the cycle
of the ``nlt_fill`` pulse.

**Handback level.** A load whose edge is slower than the phases' own slew
is still moving when the output turns, and after the handback the linear
loop lets the output run past its turning point (2 to 13 mV on the harness
boards for edges of 0.5 us). So a handback on a turn keeps the event
armed. Each rail has a level L and two flags, UP and DOWN, all zero after
reset, updated in every cycle in this order of priority:

1. In a cycle where the rail is not steady, or a sample starts an event,
   UP and DOWN become 0.
2. Otherwise, in the cycle of a sample that hands back because the error
   is back and has turned (not by MAX_DUR), L becomes that sample's e, UP
   becomes 1 if the event was an overlap and ``e > 0``, and DOWN becomes 1
   if it was a blank and ``e < 0``.
3. Otherwise, a sample with ``e <= 0`` clears UP and one with ``e >= 0``
   clears DOWN.

While UP is set, a sample with ``e > L`` starts an overlap, whatever its
slope and the quiet count, and while DOWN is set a sample with ``e < L``
starts a blank. So after a handback the first sample past the handback error
gives the rail back to the event, and the repeats stop once the output has
crossed the reference. Each repeat is an event like any other, with
``nlt_event``, ``nlt_fast_add`` for an overlap, its own handback and its
own fill, whose command then carries the current of the later samples.

An event is **aborted** in any cycle in which NLT_CTRL.EN is clear,
``prot_run`` is low, ``prot_state`` is not ON, or ``prot_shutdown`` or
``prot_hold_low`` is high. The outputs are low from the next cycle and
there is no ``nlt_fill``, so protection always wins. An abort comes before
everything else in its cycle. A commanded slew, a margin change or pre-bias
during an event does not end it, since those conditions only gate a start.

Handback command
^^^^^^^^^^^^^^^^

At handback the compensator presets its integrator to ``nlt_fill_u << 12``
and lvr_ff fills its command filter with ``nlt_fill_u`` (see their
sections). The loop is voltage mode, so the steady command is the
reference plus the drop across the path of a phase, its switch and the
inductor's DCR. The active phases share the rail total, so that drop is
the total times the resistance of one phase divided by the active count.
NLT_RPATH holds the resistance of one phase, and we divide by the count
through the phase manager's reciprocal table:

* ``u_ref = (d * 16777 + 2048) >> 12``, the preset of a start,
* ``drop = (I * RPATH * RECIP[n] + 2^31) >>> 32``, signed and exact,
* ``nlt_fill_u = usat_18(u_ref + drop)``,

with d the rail's ``ref_dac``, I its ``isn_total``, RPATH the committed
NLT_RPATH and n the rail's ``phm_count`` (0 acts as 1), all as they are in
cycle P - 7 for a pulse in cycle P. RECIP[n] = round(2^16 / n) is the table
of the interleave in the phase manager's section, so with one phase the
drop is ``(I * RPATH + 2^15) >>> 16``. A negative total gives a negative
drop, and the sum is then clamped at 0.

The unit computes the command every cycle in a seven-cycle pipeline and
loads the output with the ``nlt_fill`` pulse, so ``nlt_fill_u`` holds the
last fill's command between pulses and is zero after reset. The pipeline
forms RPATH x RECIP[n] (below 2^32) from two partial products, multiplies
the total by it in four 8-bit slices, then rounds and shifts the low
16-bit half by 16 and adds it to the high half and ``u_ref << 16`` before
the last shift by 16. Taking the floor in two steps like this gives
exactly the formula above.

For example, the reset RPATH of 6291 is 1.5 mOhm (a 1 mOhm stage and a
0.5 mOhm DCR). With d = 3000 (0.75 V) and I = 12288 (48 A), ``u_ref =
12288``. With one phase the drop is 1180 (72 mV), with six it is 197
(12.0 mV) and ``nlt_fill_u = 12485``.

Fill after a fast add
^^^^^^^^^^^^^^^^^^^^^

A fast add changes the rail's path resistance at once. The command still
carries the drop of the phases that were running, and every phase now
gets that on-time, so the current of each new phase runs up towards the
old per-phase current and the output rises until the integrator winds back
(about 50 mV from one phase to six at 48 A). So we fill the loop after a
fast add as at a handback, with the drop of the new count.

A ``phm_fast`` pulse of rail r in cycle F gives an ``nlt_fill`` pulse in
cycle F + 7 with the command of the inputs of cycle F, in which
``phm_count`` already shows the count after the fast add. The pulse comes
when

* no event of the rail runs in cycle F (``nlt_hold`` low),
* no event of the rail starts in cycles F to F + 6, and
* ``prot_run`` is high and ``prot_shutdown`` and ``prot_hold_low`` are low
  in cycle F + 6.

It does not depend on NLT_CTRL.EN, because a fast add from the capacity
rule needs it just as much, and it leaves the quiet count alone. A fast
add during an overlap, which is the usual case one cycle after
``nlt_fast_add``, gets no fill of its own, because the handback fills with
the count the fast add made. An event that starts before the fill cancels
it for the same reason.

Ordinary adds and sheds get no fill. An add ramps its phase in over 15
rail periods in diode emulation, so the new phase takes its share of the
current slowly and the integrator follows. A shed at count n moves the
drop by ``I * RPATH / (n (n - 1))``, and since a shed needs f < (n - 1) x
SHED that is less than SHED x RPATH / n, at most 15 mV with the reset
values (20 A, 1.5 mOhm, n = 2). The loop corrects it like a small load
step. A fill there would also throw away what the integrator has learned
beyond the path model (dead time, a path resistance other than NLT_RPATH),
which is of the same size as the step.

Commits
^^^^^^^

The NLT fields are committed like the other rail settings. A commit that
applies at the rail's boundary B changes them from cycle B + 1, which is at
least ten cycles before the rail's next sample, so every sample uses the
fields committed at or before the boundary of the rail's previous sample.
A commit during an event does not restart it. New thresholds, EXIT and K
apply from the next sample. A new MAX_DUR that is at or below the number of
samples already counted ends the event with a handback at the next sample.
Clearing EN aborts the event in cycle B + 1 (outputs low from B + 2), and
setting EN starts the quiet count from zero. NLT_RPATH reaches
``nlt_fill_u`` seven cycles after it changes, as any input does.

Overlap on-time cap
^^^^^^^^^^^^^^^^^^^

The cap of phase p is the time its current needs to rise from the end of
its last sampled pulse to the overcurrent limit, with the whole input
voltage across the inductor less the output, rounded down. We start from
the time that the sampled current needs to reach the limit,

``t = (I_lim - i) * l * 200 / v`` in guard units (1/32 cycle),

and take off the part of the sampled pulse that came after its sample,
because the current kept rising until that pulse fell. I_lim is the
committed PROT_OC limit of the phase's rail, l the phase's PH_IND (nH) and
``v = 20 * ff_vin - ref_dac`` of its rail in 0.25 mV. The rail is the
phase's PHASE_MAP bit, or rail 0 in the one-rail build. The factor 200 is
3.90625 mA x 1 nH / 0.25 mV in units of 78.125 ps.

**Last sample.** Each phase keeps the current i and the tail h of its last
current record. A record of the phase (``isn_valid`` with ``isn_phase`` = p)
with ``isn_retire`` low stores ``i = isn_mid`` and

``h = on - 32 * floor((on + 32) / 64)``, with ``on = floor(isn_ton / 16)``,

which is the time in guard units from the first edge of the strobe cycle to
the fall that the pulse had planned at its rise (see the strobe rule in
the lvr_pwm section). A retirement stores 0 for both, and both are 0 after
reset. The stored values are used from the cycle after the record.

We use the mid-on current and not the period average (``isn_phase_i``)
because in diode emulation the average is scaled below the sample, while
the current at the end of the pulse is the sample plus the rest of the
rise. The current ADC samples at or after the first edge of the strobe
cycle, so h is never shorter than the rise left after the sample. While a
phase is off its current does not grow, because the low side or the body
diode has the output voltage across the inductor, so the next pulse starts
from the end of the sampled pulse or lower. A cut pulse ends before its
planned fall, which only makes h longer than needed. A pulse stretched at
the start of an overlap is the exception. It ends later than ``isn_ton``
says, so its h is short by the stretch and the cap that follows it is too
long by the same time. lvr_pwm takes the stretch off the cap it applies
(see Cap in the lvr_pwm section).

The rules, in this order, are:

1. ``I_lim - i <= 0`` gives 0, so a phase at its limit gets pulses of its
   minimum on-time only (see Cap in the lvr_pwm section).
2. ``v <= 0`` or ``l = 0`` gives 65535 (no cap, h is not taken off).
3. Otherwise the cap is ``max(0, T - h)``, where T is the result of the
   steps below, saturated at 65535.

We divide through the feed-forward reciprocal, so the steps round every
quantity towards a smaller cap:

1. ``N = (I_lim - i) * (200 * l)``, exact (below 2^34).
2. b is the position of the leading one of v (0 to 16). When b >= 11,
   ``x = b - 11``, ``m = v >> x``, plus one if any of the x bits shifted
   out is one, and ``m = 4096`` becomes ``m = 2048`` with x one higher.
   When b < 11, ``x = b - 11`` (negative) and ``m = v << (11 - b)``. So
   ``v <= m * 2^x`` and 2048 <= m <= 4095.
3. ``R = (y0 * (2^31 - m * y0)) >> 30`` with ``y0 = SEED[m[10:5]]``, the
   reciprocal of the feed-forward section for a code already in 2048 to
   4095. Then ``R' = R >> 2``.
4. B is the position of the leading one of N, ``q = max(0, B - 17)`` and
   ``n = N >> q``, which keeps 18 bits.
5. ``T = min((n * R') >> (28 + x - q), 65535)``. The shift is between 1
   and 34.

**Error bound.** The cap is never above the exact value: ``cap <= t - h``
whenever the cap is not 0. The round-up of m costs at most 2^-11, the
reciprocal at most 2^-14, R' and n at most 2^-16 and 2^-17, and the final
shift less than one unit, so ``cap + h > 0.9994 * min(t, 65535) - 1``. For
example, I_lim = 15360 (60 A), i = 512 (2 A), l = 150 and v = 45000
(ff_vin = 2400, ref_dac = 3000) give the exact value t = 9898.67, and the
steps give b = 15, x = 4, m = 2813, R = 381698, R' = 95424, N =
445440000, q = 11, n = 217500 and T = 9896. If that sample came from a
pulse with ``isn_ton`` = 51200 (on = 3200, 100 cycles), its strobe was 50
cycles after the rise, h = 3200 - 1600 = 1600, and the cap is 8296 (259
cycles, 0.65 us). A pulse of 6441 guard units has its strobe 101 cycles
after the rise and h = 6441 - 3232 = 3209.

**Late samples.** The cap covers the pulses up to the sampled one. With
the current ADC's latency of A cycles, the sample of a pulse with its
strobe in cycle S is on ``isn_valid`` in cycle S + A + 10 and reaches
``nlt_cap`` by cycle S + A + N + 25 (S + 35 in the small build and S + 45
in the large one with A = 4). A pulse that rises before then is limited by
the cap of an earlier sample, which leaves out the pulse in between, so
the phase can pass the limit by at most the current that pulse added. That
happens only when the tail and the off-time between the two pulses take
less than A + N + 25 cycles, which limits the pulse in between to less
than 2 (A + N + 25) cycles.

**Refresh.** One pipeline serves every phase. A pointer is 0 in the first
cycle after reset and moves to the next phase every cycle, wrapping after
phase N - 1, so phase p is taken in every cycle C with ``C mod N = p``
(counting from that first cycle). The inputs of cycle C (the phase's
stored i and h, PH_IND, PHASE_MAP, PROT_OC, ``ff_vin`` and ``ref_dac``)
give the cap that ``nlt_cap`` shows from cycle C + 15 until the phase's
next result. A change of any input therefore shows within N + 15 cycles
(21 in the small build, 31 in the large one), and a record on
``isn_valid`` in cycle V by cycle V + N + 15. The caps are zero after
reset until their first result.

Reset
^^^^^

Reset clears every event, the histories, the quiet counts, the handback
pipeline and ``nlt_fill_u``, and sets every cap to zero. All outputs are
low in the first cycle after reset.

Example
^^^^^^^

Take rail 0 with NLT_CTRL.EN set and every other field at its reset value
(K = 2, MAX_DUR = 255, EXIT = 255, UMAG = OMAG = 40, USLOPE = OSLOPE = 5
codes). The rail has been ON and in REG for well over 16 samples, with e = 0.
A load step then gives samples of 10, 30 and 50 codes. The sample of 50
codes is an undershoot, because 50 >= 40 and 50 - 10 >= 5, so
``nlt_overlap``, ``nlt_hold``, ``nlt_fast_add`` and ``nlt_event`` are high in
the next cycle. The following samples are 70, 76, 74 and 68 codes. At 74
the error is still above the value two samples before (70), but 68 is below
76, so the sample of 68 hands back one sample after the output's lowest
point and the next cycle has ``nlt_fill`` high and ``nlt_overlap`` and
``nlt_hold`` low. The quiet count is now 15 - 2 = 13, and the handback
level is 68 codes with UP set. Had the load still been rising, a next
sample of 69 codes or more would have started an overlap again at once. If
the output instead
overshoots with samples of -50, -60, -70 and -80 codes, the first three
bring Q to 16, and -80 is an overshoot (-80 - (-60) = -20 <= -5), which
starts a blank four samples after the handback.
