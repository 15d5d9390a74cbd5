lvr_nlt answers a load step faster than the linear loop can. Each rail
watches its calibrated error and the output's own slope. An output that is
well below the reference and still falling means a load step, so we start
an **overlap**: every phase of the rail turns on within its pulse guard and
the phase manager adds every mapped phase at once. An output well above the
reference and still rising means a release, so we start a **blank**: no
phase of the rail switches. While an event runs, the compensator's
integrator and the balance loop are held. At the first sample after the
output has turned we hand back to the loop with the command for the load
that the rail now carries, so linear control starts from the new operating
point. Alongside, lvr_nlt keeps a load estimate for every rail.

Every output is a register. Everything is off at reset (NLT_CTRL.EN = 0),
and then the unit never starts an event. It still computes the load
estimate and the fill after a fast add.

Samples and the output's slope
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A **sample** of rail r is a cycle V with ``efe_valid`` high and
``efe_rail`` = r. The unit uses the sample's value

* ``e = max(efe_err, 4096)`` when ``efe_sat`` is set and ``efe_err`` is not
  negative,
* ``e = min(efe_err, -4096)`` when ``efe_sat`` is set and ``efe_err`` is
  negative,
* ``e = efe_err`` otherwise,

so a saturated sample counts as at least full scale (256 codes) in its
direction. e is in 1/16 of an ADC code (31.25 uV) and is positive when the
output is below the reference.

The error alone cannot tell a slew from a load step, because during an
up-slew the error is positive and can grow while the output rises. So we
take the reference out. With d[n] the rail's ``ref_dac`` in cycle V - 2
(0.25 mV, which is 8 units of e), the output of sample n, negated and in
units of e, is

``w[n] = e[n] - 8 * d[n]``,

and the output's fall over K samples is

``s[n] = w[n] - w[n-K]``.

s is positive while the output falls and negative while it rises, whatever
the reference does. Every sample of the rail, whatever the state, enters a
history of the rail's last seven values of w and of the estimated total
(see the load estimate), all zero after reset. The unit needs the samples
of one rail at least three cycles apart, which the error ADC's 16-cycle
period gives.

The committed fields of NLT_CTRL, NLT_UNDER and NLT_OVER are in ADC codes,
and the unit compares them in units of e, so each is multiplied by 16. K
and MAX_DUR of 0 act as 1. With UMAG, USLOPE, OMAG, OSLOPE and EXIT so
scaled, a sample is an

* **undershoot** when ``e[n] >= UMAG`` and ``s[n] >= USLOPE``,
* **overshoot** when ``e[n] <= -OMAG`` and ``s[n] <= -OSLOPE``,

all in exact signed arithmetic. When both hold (only possible with zero
thresholds), the sample is an undershoot.

A commanded slew does not meet both tests. On an up-slew the output lags
below the reference but rises, so s is negative, and a down-slew mirrors
that. A load step during a slew makes the output fall (or rise) against
the reference's direction, and that sample is an undershoot (overshoot)
like any other. There is no quiet period after a slew, a start or an
event, so the magnitude test is armed in every sample of a steady rail.

Starting an event
^^^^^^^^^^^^^^^^^

Rail r is **steady** in a cycle when all of these hold in that cycle:
NLT_CTRL.EN is set, ``prot_run`` is high and ``prot_state`` is ON,
``prot_shutdown`` and ``prot_hold_low`` are low, ``ref_state`` is REG and
``ref_prebias`` is low. ``ref_slew`` and ``ref_down`` play no part.

A sample in cycle V starts an event when the rail is steady in cycle V, no
event runs, and the sample is an undershoot (overlap) or an overshoot
(blank).

During an event
^^^^^^^^^^^^^^^

For a sample in cycle V that starts an event, ``nlt_overlap`` (undershoot)
or ``nlt_blank`` (overshoot) and ``nlt_hold`` are high from cycle V + 1.
``nlt_event`` is high in cycle V + 1 only, and so is ``nlt_fast_add`` when
the event is an overlap. At most one of ``nlt_overlap`` and ``nlt_blank`` is
high, and ``nlt_hold`` is high exactly when one of them is.

==============  =====  ======================================================
signal          per    meaning
==============  =====  ======================================================
nlt_overlap     rail   an overlap runs
nlt_blank       rail   a blank runs
nlt_hold        rail   an event runs: integrator hold and balance freeze
nlt_fast_add    rail   pulse: an overlap starts (lvr_phm adds every mapped
                       phase)
nlt_event       rail   pulse: an event starts (STATUS.NLT_EVENT)
nlt_fill        rail   pulse: handback, or fill after a fast add
nlt_fill_u      rail   fill command, 18 bits, u LSB
nlt_load_est    rail   load estimate, 20 bits signed, current LSB
nlt_load_valid  rail   pulse: ``nlt_load_est`` has a new sample's value
==============  =====  ======================================================

End of an event
^^^^^^^^^^^^^^^

The output has **turned** in a sample of an event when

* for an overlap ``e[n] <= EXIT`` and ``s[n] <= 0``,
* for a blank ``e[n] >= -EXIT`` and ``s[n] >= 0``.

The first sample of the event in which this holds is its turn sample. The
band has no lower edge, so an error that has gone past the reference ends
an overlap too (and the mirror for a blank). A sample in cycle V ends the
event with a **handback** when the event is not aborted in cycle V and
either

* it is the LATE-th sample after the turn sample (the turn sample itself
  when LATE = 0), or
* it is the MAX_DUR-th sample after the starting one.

At a handback ``nlt_fill`` is high in cycle V + 1 and ``nlt_overlap``,
``nlt_blank`` and ``nlt_hold`` are low from cycle V + 1, so ``nlt_hold`` is
low in the cycle of the ``nlt_fill`` pulse. A sample that ends an event
cannot start one, and the next sample of the rail can.

We hand back at the turn because there the capacitor current is zero and
the inductors carry exactly the load, which is the operating point the
fill is made for. Each sample that an overlap runs past the turn adds
N (Vin - Vout) / L x 40 ns above the load (17 A on six 150 nH phases at
12 V and 1.2 V), which the output pays back as an overshoot. The fill
removes the capacitor's current, so a late handback still gets the right
command, but not the extra charge. LATE exists so that tests can move the
handback one or more samples past the turn. It is 0 in use.

A load that is still moving at the turn pulls the output away again after
the handback. That sample is an undershoot (or overshoot) like any other
and starts the next event at once, with its own fast add, handback and
fill. The longest event on a rail of these sizes is a release at 0.6 V
(about 7.5 us, 188 samples, for 450 A on 12 phases of 120 nH), so a
MAX_DUR of 255 samples (10.2 us) only stops an event that never turns.
When ``nlt_overlap`` falls, lvr_pwm ends the overlap pulses in flight at the
handback command's on-time (see its section).

An event is **aborted** in any cycle in which NLT_CTRL.EN is clear,
``prot_run`` is low, ``prot_state`` is not ON, or ``prot_shutdown`` or
``prot_hold_low`` is high. The outputs are low from the next cycle and
there is no ``nlt_fill``, so protection always wins. An abort comes before
everything else in its cycle. A commanded slew, a margin change or
pre-bias during an event does not end it.

Load estimate
^^^^^^^^^^^^^

The rail's load is the inductor current less the capacitor's current,
``I_load = I_L + C * (fall rate of the output)``. We take I_L from the
rail's total of per-phase current estimates (``isn_est_total``), which is
current at every clock, and the output's fall from s. The slope s is the
mean over K samples, so we pair it with the mean of the totals at its two
ends, which is exact for a current that ramps linearly.

The converter sees the output at the capacitor's terminals, which is the
capacitor's own voltage plus the ESR times the capacitor current. While
the load holds still, the capacitor current moves exactly as the inductor
total does, so the output's slope carries ESR x dI_L/dt on top of the
capacitor's own, and the capacitor term alone reads low by
``C * ESR * dI_L/dt``. We add that back from the change of the total over
the same K samples as s, so both terms span the same stretch of the ramp.
The time constant ``tau = C * ESR`` comes from NLT_COUT.TAU in ns, a figure
the board designer has from the capacitors' data sheets.

With T[n] the rail's ``isn_est_total`` in the sample's cycle V, c the
committed NLT_COUT.VALUE (10 uF units) and tau the committed NLT_COUT.TAU:

* ``m = (T[n] + T[n-K]) >>> 1``,
* ``v = (s[n] * RK[K] + 2^15) >>> 16``, the output's fall per sample in
  units of e, with RK = 65536, 32768, 21845, 16384, 13107, 10923, 9362 for
  K = 1 to 7,
* ``g = (tau * RT[K] + 2^14) >> 15``, which is tau / (40 ns x K) with seven
  fraction bits, with RT = 104858, 52429, 34953, 26214, 20972, 17476, 14980
  for K = 1 to 7 (RT[K] = round(2^22 / (40 K))),
* ``q = ((T[n] - T[n-K]) * g + 2^6) >>> 7``, the ESR term in current LSB,
* ``nlt_load_est = sat_20(m + 2 * c * v + q)``,

signed and exact apart from the four shifts shown. T[n] - T[n-K] is 21
bits, g is 18 bits unsigned and below 2^18 for every tau and K, and the sum
is formed in 40 bits before the saturation. The factor 2 is 10 uF x
31.25 uV / 40 ns in units of 3.90625 mA, for samples 16 cycles apart. K
and c are those of cycle V + 1. ``nlt_load_est`` takes the new value and
``nlt_load_valid`` is high in cycle V + 6. ``nlt_load_est`` holds its value
between samples and is zero after reset. With TAU = 0, its reset value, g
and q are zero and the estimate is ``sat_20(m + 2 * c * v)``.

The unit forms g every cycle from the committed K and tau of cycle V - 2.
A commit lands at least ten cycles before the rail's next sample, so
these are the values of cycle V + 1 as well.

For example, take the small board (c = 150, tau = 75) just after a 15 A
to 150 A step, with K = 2, totals of 60 A and 100 A at the two ends (15360
and 25600) and an output that fell 3.75 mV in the two samples (s = 120).
Then m = 20480, v = 60 and 2 c v = 18000. The coefficient is g = 120
(0.9375 with seven fraction bits, 75 ns over 80 ns), so q = 10240 x 120 /
128 = 9600 (37.5 A) and the estimate is 20480 + 18000 + 9600 = 48080
(187.8 A). With TAU = 0 it would be 38480 (150.3 A). At the turn s is
zero and the estimate is the total plus the ESR term.

The harness and core boards take these values:

==========  ======  =========  ======  ==========  =============
board       C       ESR        TAU     c           NLT_COUT
                               ns      10 uF       word
==========  ======  =========  ======  ==========  =============
small 0     1.5 mF  0.05 mOhm  75      150         0x004B0096
large 0     6.0 mF  0.03 mOhm  180     600         0x00B40258
large 1     3.0 mF  0.03 mOhm  90      300         0x005A012C
small core  8.0 mF  0.03 mOhm  240     800         0x00F00320
large core  40 mF   0.01 mOhm  400     4000        0x01900FA0
==========  ======  =========  ======  ==========  =============

Note that while the load itself moves, the capacitor current no longer
follows the total, and the estimate then reads
``I_load + tau * dI_load/dt``. It leads the load by tau, which is two
samples on small rail 0 and ten on the large core board. The ESR term does
not move the turn. The output still turns early, when the inductors are
short of the load by ``C * ESR * dI_L/dt``, so the handback comes there,
but its fill now has the load.

The total is taken in the sample's cycle, about 11 cycles after the
conversion (eight in the harness converter and three in the front end),
which makes the estimate read high by 11 cycles of the ramp. That term is
not corrected. With the ramp N (Vin - Vout) / L at 0.75 V it is 12.4 A on
the small boards (450 A/us) and 30.9 A on the large ones (1125 A/us).
Without the ESR term (TAU = 0) the fill of an overlap is short of the load
by ``C * ESR * dI_L/dt`` less that offset:

==========  =======  ==========  ===========
board       ramp     C ESR ramp  11 cycles
            A/us     A           A
==========  =======  ==========  ===========
small 0     450      33.8        12.4
large 0     1125     202.5       30.9
small core  450      108.0       12.4
large core  1125     450.0       30.9
==========  =======  ==========  ===========

In ``nlt_handback_late`` on the small board the output turns at an
inductor total of 115 A, 75 ns (C x ESR) before the capacitor current
reverses at 150 A, and with TAU = 0 the estimates of the samples around
the turn read 126.3 A to 123.4 A against the plant's 150 A.

Handback command
^^^^^^^^^^^^^^^^

At handback the compensator presets its integrator to ``nlt_fill_u << 12``
and lvr_ff fills its command filter with ``nlt_fill_u`` (see their
sections). The loop is voltage mode, so the steady command is the
reference plus the drop across the path of a phase, its switch and the
inductor's DCR. The active phases share the load, so that drop is the load
times the resistance of one phase divided by the active count. NLT_RPATH
holds the resistance of one phase, and we divide by the count through the
phase manager's reciprocal table:

* ``u_ref = (d * 16777 + 2048) >> 12``, the preset of a start,
* ``drop = (I * RPATH * RECIP[n] + 2^31) >>> 32``, signed and exact,
* ``nlt_fill_u = usat_18(u_ref + drop)``,

with d the rail's ``ref_dac``, I its ``nlt_load_est``, RPATH the committed
NLT_RPATH and n the rail's ``phm_count`` (0 acts as 1), all as they are in
cycle P - 7 for a pulse in cycle P. With samples 16 cycles apart the load
estimate used at a handback is therefore that of the sample before the
handback sample. RECIP[n] = round(2^16 / n) is the table of the interleave
in the phase manager's section, so with one phase the drop is
``(I * RPATH + 2^15) >>> 16``. A negative load gives a negative drop, and
the sum is then clamped at 0.

The unit computes the command every cycle in a seven-cycle pipeline and
loads the output with the ``nlt_fill`` pulse, so ``nlt_fill_u`` holds the
last fill's command between pulses and is zero after reset. The pipeline
forms RPATH x RECIP[n] (below 2^32) from two partial products, multiplies
the load by it in four 8-bit slices, then rounds and shifts the low
16-bit half by 16 and adds it to the high half and ``u_ref << 16`` before
the last shift by 16. Taking the floor in two steps like this gives
exactly the formula above.

For example, the reset RPATH of 6291 is 1.5 mOhm (a 1 mOhm stage and a
0.5 mOhm DCR). With d = 3000 (0.75 V) and I = 12288 (48 A), ``u_ref =
12288``. With one phase the drop is 1180 (72 mV), with six it is 197
(12.0 mV) and ``nlt_fill_u = 12485``.

Bumpless handback
^^^^^^^^^^^^^^^^^

While the load is still moving at handback, the output departs again and
the event repeats. Bumpless is therefore judged at the last handback of a
step, once the load has stopped moving: after it the output never departs
further from its final value than it was at that handback, plus 1 mV. Each
earlier handback must be followed by another event or meet the same
bound, and the step's peak deviation with NLT_CTRL.EN set must be smaller
than with it clear.

Choosing the thresholds
^^^^^^^^^^^^^^^^^^^^^^^

The thresholds come from the board: its output capacitance C and the
capacitor's ESR, inductance L per phase, phase count N, input and output
voltages, the crossover f_c of its compensator and the windows of PROT_VOUT
(W, 50 mV each at reset). Each must clear a floor that keeps slews and
noise out, and stay below a ceiling that still catches every step the
board must hold.

The magnitude test compares the error itself, not the error less a lag
that a slew would explain. The slope test already takes the reference out,
so a slew only passes both tests where the output is nearly still while the
lag is large: right after the reference starts to move, before the output
follows, and around the landing. How much lag the loop builds there depends
on its own dynamics, which lvr_nlt does not know, and subtracting a lag that
the output has not built yet would push the opposite test over its
threshold at the start of every slew.

**Noise.** Let e_pk be the largest magnitude of e and s_pk the largest magnitude of s that the
rail shows in steady operation at its lightest and its full load (ripple,
converter noise and dither together, in ADC codes, over at least 1 ms).
The slope thresholds must be above s_pk and the magnitude thresholds above
e_pk.

**Tracking lag.** During a slew at SR the output lags the reference by up
to

``lag = SR * t_lag``, with ``t_lag = 1 / (2 pi f_c) + t_f + 2 T_s + P / (2 N)``,

where t_f = (F - 1) / 2 x T_s is the command filter's group delay for
length F, T_s = 40 ns the sample period and P the switching period. The
slew feed-forward of the compensator moves the command with the reference,
but the output only follows once the inductors carry the charging current
C x SR, and the loop builds that current at its own speed. So the first
term stays in the peak lag even though the lag falls back later in a long
slew. On the small harness board at 0.022 V/us the measured lag peaks at
72 mV 5.5 us after the start of a down-slew (the formula gives 86 mV) and
is 30 mV at the landing (``nlt_slew_landing_light``). At the reset REF_SLEW
(6.25 mV/us) the formula gives 24.3 mV and ``nlt_slew_no_event_light``
measures 20.6 mV. The magnitude floor at slew rate SR is

``Q(SR) = ceil((lag(SR) + e_pk x 0.5 mV) / 0.5 mV)``.

**Landing rate.** After an up-slew lands, the charging current C x SR
must fall back to the load at Vout / L per phase, and the charge delivered
meanwhile overshoots by C x SR^2 x L / (2 N Vout). We allow a quarter of
the window for that, so the board's up-slew landing rate is

``SR_up = sqrt(N * Vout * W / (2 * C * L))``.

A down-slew mirrors it with the current's rise at (Vin - Vout) / L, so
``SR_down = sqrt(N * (Vin - Vout) * W / (2 * C * L))``, and the landing
rate is ``SR_land = min(SR_up, SR_down)``. For 1.5 mF, six 150 nH phases,
0.75 V and W = 50 mV it is 0.022 V/us.

**Steps that need an event.** A loop with crossover f_c holds a step dI on
C to a peak of about dI / (2 pi f_c C), so the smallest step that needs an
event is ``dI_min = 2 pi f_c C W``. Right after its edge such a step moves
the output at ``2 pi f_c W``, and by the time the deviation passes the
magnitude threshold the loop has taken away less than half of that. So the
slope thresholds are half that rate over K = 2 samples, and at least the
noise floor:

``USLOPE = OSLOPE = max(s_pk + 1, floor(pi f_c W x 2 T_s / 0.5 mV))``.

K stays at 2 because it also sets how soon the turn is seen.

**Ceiling.** The magnitude threshold must leave room in the window for
what the output loses after the trigger. At the load's edge the capacitor
current steps by dI, which puts dI x ESR on the output at once. From the
triggering conversion to the first overlap pulse at the pins takes
t_d = 100 ns at most, and meanwhile the output keeps moving at up to
dI / C. Then the N phases slew their current at ``M = N (Vin - Vout) / L``
until they carry the load, so the largest step dI_max loses a further
``dI_max^2 / (2 M C)``:

``C_U = floor((W - dI_max ESR - dI_max t_d / C - dI_max^2 / (2 M C)) / 0.5 mV)``.

For a release the same bound gives the ceiling C_O with
``M = N (Vout + VF) / L``, because in a blank the current freewheels
through the low-side switch (VF = 0) or the body diode, and dI_max the
largest release the board holds (see the rating below). On the 8 mF core
board at 0.6 V a release of 135 A loses 4.1 mV to the ESR, 1.7 mV during
t_d and 23.7 mV while the phases freewheel, 29.5 mV in all, and
``nlt_core_step_v0600`` measures 29.5 mV from the start of the blank to
the peak.

**Choice.** For a rail slewing at SR (its REF_SLEW, 6.25 mV/us at reset),
each magnitude threshold is ``max(40, Q(SR))`` when that is at most its
ceiling. Otherwise it is ``min(40, ceiling)``, and the board's **rated
slew rate** becomes the rate at which the floor reaches it,
``SR_rated = (UMAG - e_pk) x 0.5 mV / t_lag`` (the lower of the two for
UMAG and OMAG). A board whose floor fits under both ceilings is rated for
the slew rate in use.

The harness boards at Vin = 12 V, Vout = 0.75 V, the reset windows and
REF_SLEW, with f_c from the compensator design of the harness, dI_max the
step from the tests' light level to full load, the reset filter length
F = 16, a 1 MHz switching frequency and e_pk of one code, are in the table
below. The release ceiling of the build's own rails is negative, because
a full release does not fit their windows (see the rating below), so their
OMAG follows the release that the test holds.

==========  ==  ======  ======  =========  ========  =====  ======  ====  ====  ====  =========  =====
board       N   L       C       ESR        f_c       t_lag  dI_max  C_U   C_O   Q     magnitude  rated
                                                     us                                          mV/us
==========  ==  ======  ======  =========  ========  =====  ======  ====  ====  ====  =========  =====
small 0     6   150 nH  1.5 mF  0.05 mOhm  46.4 kHz  3.89   135 A   41    --    50    40         5.0
large 0     12  120 nH  6.0 mF  0.03 mOhm  42.0 kHz  4.21   450 A   28    --    54    28         3.2
large 1     4   150 nH  3.0 mF  0.03 mOhm  31.4 kHz  5.58   120 A   68    --    71    40         3.5
small core  6   150 nH  8.0 mF  0.03 mOhm  21.4 kHz  7.91   135 A   83    46    100   40         2.5
large core  12  120 nH  40 mF   0.01 mOhm  13.8 kHz  11.98  450 A   84    51    151   40         1.6
==========  ==  ======  ======  =========  ========  =====  ======  ====  ====  ====  =========  =====

The ceilings, the floor Q at the reset REF_SLEW and the magnitude
thresholds are in codes. The release ceiling of the small core board is
41 codes at 0.6 V and 52 at 1.0 V, so 40 holds at every setpoint of the
tests. On large rail 0 the full step loses 13.5 mV
to the ESR, 7.5 mV during t_d and 15.0 mV while twelve phases slew at
1125 A/us, which leaves 14 mV (28 codes). The slope term
pi f_c W x 2 T_s is 1.17, 1.06 and 0.79 codes on the build's own rails, so
every harness board takes K = 2 and USLOPE = OSLOPE = max(1, s_pk + 1).

No harness board is rated for its landing rate (0.022 V/us on small
rail 0), because there the peak lag is several times the window. A slew
at the landing rate is therefore outside the rule's rating on every
harness board, and it may start an event (see the rating below).

Beyond the board's rating
^^^^^^^^^^^^^^^^^^^^^^^^^

No controller lands every slew that the registers allow, or holds every
release. REF_SLEW above the board's rated slew rate, and a release dI with

``dI^2 * L / (2 * N * (Vout + VF) * C) > W``,

are outside the board's rated use. There the specified outcome is:

* the held undervoltage threshold of an up-slew does not trip during the
  slew (see the protection section),
* an event may start near the slew's start or its landing, where the
  output is nearly still and the lag passes the magnitude threshold, and
* an output that then leaves the window trips its protection with the
  configured response and capture, so the rail never hangs in an event
  (MAX_DUR ends every event, and an abort ends it at once).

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
rule needs it just as much. A fast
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
A commit during an event does not restart it. New thresholds, EXIT, K and
LATE apply from the next sample. A new MAX_DUR that is at or below the
number of samples already counted ends the event with a handback at the
next sample, and so does a new LATE at or below the number of samples
counted since the turn. Clearing EN aborts the event in cycle B + 1
(outputs low from B + 2). NLT_RPATH reaches ``nlt_fill_u`` seven cycles
after it changes, as any input does, and both fields of NLT_COUT reach the load
estimate of the next sample.

Reset
^^^^^

Reset clears every event, the histories, the load estimate, the handback
pipeline and ``nlt_fill_u``. All outputs are low in the first cycle after
reset.

Example
^^^^^^^

Take rail 0 with NLT_CTRL.EN set and every other field at its reset value
(K = 2, MAX_DUR = 255, EXIT = 255, LATE = 0, UMAG = OMAG = 40, USLOPE =
OSLOPE = 5 codes). The rail is ON and in REG, the reference holds still,
so s is the error's own change, and e = 0. A load step then gives samples
of 10, 30 and 50 codes. The sample of 50 codes is an undershoot, because
50 >= 40 and 50 - 10 >= 5, so ``nlt_overlap``, ``nlt_hold``,
``nlt_fast_add`` and ``nlt_event`` are high in the next cycle. The
following samples are 70, 76, 74 and 68 codes. At 74 the output is still
lower than two samples before (70), but 68 is above the output of 76, so
the sample of 68 is the turn sample and hands back. The next cycle has
``nlt_fill`` high and ``nlt_overlap`` and ``nlt_hold`` low. With LATE = 1
the handback would come one sample later. Had the load still been rising,
a next sample of 80 codes (80 - 74 >= 5) would have started an overlap
again at once. If the output instead overshoots with samples of 20, -10
and -45 codes, the sample of -45 is an overshoot (-45 - 20 = -65 <= -5),
and a blank starts three samples after the handback.

Now let the same rail slew up at 0.5 mV per sample (two DAC codes) with
the output lagging by 45 codes and rising at the same rate. Then e stays
at 45, which passes UMAG, but each sample's w falls by one code, so
s = -2 codes and no event starts. A load step during the slew that stops
the output's rise and pulls it down by 3 mV in two samples gives
s = +6 codes, and that sample starts an overlap.
