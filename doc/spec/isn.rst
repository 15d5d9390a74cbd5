lvr_isn turns the current ADC's samples into calibrated phase currents and
keeps each rail's total current and the number of phases in it. Every
sample goes through one pipeline that accepts a sample in every cycle, so
all phases share one datapath and one set of multipliers. Per phase we keep
only state: the strobe bookkeeping, the latest temperature, the phase's
value in its rail's total and a retirement counter. The total is kept
incrementally (``total += new - old``) by a single stage at the end of the
pipeline, and a phase that stops switching is taken out of the total by a
zero record that goes down the same pipeline.

Timing convention
^^^^^^^^^^^^^^^^^

A sample **arrives** in cycle A when ``iadc_ok`` is high in cycle A (an
out-of-range channel never reaches lvr_isn, because ``lvr_cvt_gate`` drops
it, sets its CVT_STATUS bit and counts it). ``lvr_cvt_gate`` is
combinational, so ``iadc_ok``, ``vadc_ok`` and ``tadc_ok`` are high in the
cycle of their valid. A record that **enters** the
pipeline in cycle A, a sample or a retirement, is seen as follows:

=========================================================  ==============
event                                                      cycle
=========================================================  ==============
record enters (sample arrives, or retirement issued)       A
``isn_unexp``, ``isn_overrun``, ``isn_temp_err`` pulse     A + 1
record on ``isn_valid`` and its fields                     A + 10
``isn_phase_i`` of the phase shows the new value           A + 11
``isn_total_valid`` of the record's rail high              A + 11
``isn_total`` and ``isn_count`` show the new value         A + 12
=========================================================  ==============

Every field of a record is held until the next record. Every output is a
register. At most one record enters in a cycle, so there is at most one
record per cycle on ``isn_valid``, and records leave in the order they
entered. A sample uses ``reg_isn_cal``, ``reg_cfg_isn``, the phase's
temperature and PHASE_MAP as they are in cycle A, and the rail factors of
Diode emulation below.

Phase, rail and strobes
^^^^^^^^^^^^^^^^^^^^^^^

The rail of phase p, ``rail(p)``, is its PHASE_MAP bit in a two-rail build
and 0 in a one-rail build. Each phase has a **pending** flag, clear after
reset, and a latched on-time and diode-emulation bit.

* In a cycle with ``istrobe[p]`` high, the phase latches
  ``pwm_strobe_ton[p]`` and ``pwm_strobe_de[p]`` of that cycle and its
  pending flag is set from the next cycle.
* A sample of phase p that arrives while pending is set is **taken**. It
  clears pending and uses the latched on-time and mode. If ``istrobe[p]``
  is high in the same cycle, the sample belongs to the earlier strobe and
  the new strobe sets pending again.
* A sample of phase p that arrives while pending is clear is dropped: no
  record, and ``isn_unexp[rail(p)]`` pulses. This includes a sample in the
  same cycle as the first strobe, because the converter cannot have
  sampled that pulse yet.
* A strobe of phase p while pending is set, with no sample of p arriving in
  that cycle, is an **overrun**: two strobes without a sample between them.
  The newer strobe's on-time and mode replace the older ones, pending stays
  set, so the next sample is taken as the newer pulse's, and
  ``isn_overrun[rail(p)]`` pulses.

There is no other overrun. Records of one phase may follow each other in
consecutive cycles, because the old value of a phase is read at the stage
that writes it, so they are applied in order. No event has a count.

Calibration and temperature
^^^^^^^^^^^^^^^^^^^^^^^^^^^

For a taken sample with code ``c`` of phase p, with the phase's
PH_ISN_CAL offset ``o`` (10 bits, unsigned) and gain ``g`` (11 bits, Q1.10):

* ``i_cal = sat_16(((c - o) * g + 32) >>> 6)``, exact zero when c = o.

With the reset calibration (o = 64, g = 1024) one code is 16 LSB of
current (62.5 mA). Each phase keeps the latest temperature code ``t`` of
its own sensor (``tadc_chan`` = p) and a valid flag, clear after reset. A
temperature sample with a code from 1 to 1022 stores the code and sets the
flag. A code of 0 or 1023 (a shorted or open sensor) clears the flag and
keeps the old code. A temperature sample in cycle A counts for current
samples from cycle A + 1. With the rail's TC (12 bits, 2^-16 per code) and
TREF (10 bits) from ISN_TEMP:

* ``k = min(max(65536 - TC * (t - TREF), 0), 131071)`` when the flag is
  set, and ``k = 65536`` with ``isn_temp_err[rail(p)]`` pulsing when it is
  clear (no valid temperature since reset, or the latest was out of range).
  The event is raised whatever TC is.
* ``i_t = sat_16((i_cal * k + 32768) >>> 16)``. With TC = 0, i_t = i_cal.

A copper inductor's DCR rises by about 0.39% per degree, so TC = 64
(0.098% per code of 0.25 degrees C) is the usual value for DCR sensing. The
reset value is 0 because the stage's current monitor does not depend on
DCR.

Diode emulation
^^^^^^^^^^^^^^^

In diode emulation the mid-on-time sample is the middle of a triangle, not
the period average. The current rises during the on-time and falls at
(Vout + VF) / L through the freewheel path, so the average over the period
is the sample times ``d (Vin + VF) / (Vout + VF)`` while the phase is
discontinuous, and the sample itself once it conducts continuously. We
therefore scale by that factor limited to 1. With d Vin / Vout alone the
result would be 71% high at 12 V to 0.75 V through a 0.6 V body diode.

Per rail we keep two factors, computed in the background from the
rail's ``pwm_period`` P, ``ff_vin`` v, ``ref_dac`` and ISN_CTRL.VF:

* ``Q = y(max(P, 128)) << n``, about 2^32 / P,
* ``Vs = 20 v + VF`` (Vin + VF in 0.25 mV) and
  ``A = min((Vs * y(x)) >> (16 - n), 2^24 - 1)`` with
  ``x = max(ref_dac + VF, 1)``, about 2^16 (Vin + VF) / (Vout + VF),

where ``y(x)`` and ``n`` come from the reciprocal below, each with its own
argument. For a taken sample with latched on-time ``ton`` and mode ``de``:

* ``d = min((ton * Q + 2^24) >> 25, 65535)``, the duty ``ton / (512 P)`` in
  Q0.16, computed for every sample,
* ``f = min((d * A) >> 16, 65536)`` when de is set, and ``f = 65536``
  otherwise,
* ``i_avg = sat_16((i_t * f + 32768) >>> 16)``, which is i_t when f =
  65536.

**Reciprocal.** For an argument x from 1 to 16383, ``n`` is the number of
leading zeros of x in 14 bits and ``m = x << n`` (8192 to 16383). With
``y0 = SEED[m[12:7]]`` and ``SEED[i] = round(2^32 / (8192 + 128 i + 64))``
(the seed table of lvr_ff, whose entries are the same numbers), one Newton
step gives ``y(x) = (y0 * (2^33 - m * y0)) >> 32``. For every x,
``(1 - 2^-14) 2^32 / m <= y(x) <= 2^32 / m``: never above the exact value
and at most 61 ppm below it (the exhaustive check over all m gives a worst
case of exactly 2^-14). y is below 2^19.

**Update.** The factors are recomputed continuously, one rail after the
other. A change of P, v, ref_dac or VF is used by samples that arrive 16
or more cycles after it. A sample that arrives within 16 cycles may use the
old or the new factors. Both factors are 0 after reset until the first
computation, about 15 cycles later.

Example: 12 V in (v = 2400), 0.75 V out (ref_dac = 3000), VF = 0x960
(0.6 V), P = 400, reset calibration and TC = 0. Then Q = 10737152 and
A = 611667. A sample of code 139 from a pulse with ton = 12800 in diode
emulation gives i_cal = i_t = 1200 (4.6875 A), d = 4096 (6.25%),
f = 38229 (0.583) and i_avg = 700 (2.73 A). The same pulse in continuous
conduction gives i_avg = 1200.

Example: TC = 64, TREF = 356 (25 C), t = 400 (36 C) and code 139 give
k = 62720 and i_t = 1148.

Totals and the count
^^^^^^^^^^^^^^^^^^^^

Each phase holds its value in the total (``isn_phase_i``, 0 after reset)
and an **in** flag (in the total) with the rail it counts for. When a
record of phase p is on ``isn_valid`` in cycle C:

* ``delta = new - isn_phase_i[p]``, with new = isn_avg of the record (0 for
  a retirement),
* ``isn_phase_i[p]`` becomes new and the in flag becomes 1 for a sample and
  0 for a retirement, from cycle C + 1,
* in cycle C + 1 ``isn_total_valid`` of the record's rail is high, and
  ``isn_total`` of that rail becomes ``total + delta`` and ``isn_count``
  changes by the change of the in flag, both from cycle C + 2.

``isn_total_valid`` is high for every record, also when the value does not
change. The total is the sum of ``isn_phase_i`` over the phases in it, and
the count is the number of those phases, in every cycle in which no update
is on its way (two cycles after the last record). A phase that is not in a
total holds 0. The total is 20 bits signed, which holds 16 phases at full
scale.

Retirement
^^^^^^^^^^

A phase is **claimed** from the cycle after a sample of it enters as a
sample record until the cycle after its retirement enters. The phase's
**stop** condition in a cycle is any of:

* ``phm_active[p]`` low (shed, disabled),
* ``prot_phase_fault[p]`` high,
* ``prot_run`` of rail(p) low,
* the phase is claimed for a rail other than rail(p) (moved by PHASE_MAP).

Each phase counts the period starts (``pwm_period_start`` of rail(p)) since
its last taken sample, saturating at 31. The count is 0 after reset, and a
taken sample, or ``pwm_ph_skip`` of the phase, sets it to 0 in the cycle it
arrives, also when a period start falls in the same cycle. The phase **times out** when the count is
above ``max(RETIRE, 1)``, RETIRE being ISN_CTRL.RETIRE of rail(p). With
the reset value 4, a phase that misses five rail period starts in a row is
retired. A phase normally sees one period start between two samples.

A claimed phase whose stop condition holds or that has timed out asks for
retirement. In a cycle with ``iadc_ok`` low, the lowest-numbered phase that
asks enters the pipeline as a retirement record, for the rail it is claimed
for. A retirement record has ``isn_retire`` set and ``isn_mid``,
``isn_avg``, ``isn_ton``, ``isn_duty`` and ``isn_de`` zero. Samples always
go first, because the converter port cannot wait. With one sample per
phase per period, and periods of at least 200 cycles, at most 16 of every
200 cycles carry a sample, so a retirement waits a few cycles at most.

A taken sample of a phase whose stop condition holds in its arrival cycle
does not enter the total. If the phase is claimed, the sample enters as the
phase's retirement record instead (this is how a retirement and a sample of
the same phase meet in one cycle: one record, a retirement). If it is not
claimed, the sample is dropped without a record or event. A timeout alone
does not turn a sample into a retirement, because a sample shows that the
phase switches again.

A phase that is skipped by overcurrent (or later blanked by lvr_nlt) keeps
its last value until it pulses again or times out.

A phase of a rail whose command is below the minimum on-time pulses in only
some of its periods (see Pulse skipping in the lvr_pwm section). Each of its
skipped periods shows on ``pwm_ph_skip``, so the phase never times out while
its rail runs and skips. Its entry in the total holds the value of its last
sampled pulse, which is the average of a period with a pulse. While the
rail skips, the total therefore reads high by the ratio of the rail's
period starts to its pulses. We accept this because a skipping rail
carries less than one minimum on-time pulse per period start, far below
the load-line and overcurrent ranges.

Example: a rail of 400 cycles runs 6 phases and phase 5 is shed, so
``phm_active[5]`` falls in cycle S. Phase 5's retirement enters in cycle S
(or the first later cycle without a sample), its record is on
``isn_valid`` in S + 10 and the rail's total and count drop in S + 12.

Error cases
^^^^^^^^^^^

==========================================  =============================  ================
case                                        outcome                        event
==========================================  =============================  ================
sample of a phase that did not pulse        dropped, no record             ISN_UNEXP
(pending clear)
two strobes of a phase without a sample     newer pulse replaces the       ISN_OVERRUN
between them                                older, pending stays set
sample with an out-of-range channel         dropped by lvr_cvt_gate        CVT_STATUS and
                                            before lvr_isn                 its drop count
temperature missing or 0 or 1023            k = 65536                      ISN_TEMP, per
                                                                           sample
sample and retirement of one phase in one   one retirement record          none
cycle
sample of a stopped, unclaimed phase        dropped, no record             none
==========================================  =============================  ================

Each event pulses ``isn_unexp``, ``isn_overrun`` or ``isn_temp_err`` of the
phase's rail(p) for one cycle, in the cycle after the cause (several causes
of one rail in one cycle give one pulse). lvr_reg sets STATUS[12], [13] or
[14] from them.

Current estimate
^^^^^^^^^^^^^^^^

A sample comes once per period, which is too late for the cycle-by-cycle
limit and for the handback fill, so each phase also carries an estimate of
its inductor current that we update in every cycle from the phase's own
pins. While the phase is high the current rises by (Vin - Vout) / L per
cycle, while it is low it falls by Vout / L, and while it is off (drive
low: diode emulation, blanking, shutdown) it falls by (Vout + VF) / L and
stops at zero. A low phase conducts through its low-side switch, so like
the inductor it can go below zero. Each current sample then corrects the
estimate by what it got wrong at that sample's strobe.

==================  ======  ================================================
output              width   meaning
==================  ======  ================================================
``isn_est``         N*16    per phase, the estimate in current LSB (3.90625
                            mA) limited below at 0, from 0 to 32767,
                            registered
``isn_est_total``   R*20    per rail, the sum of ``isn_est`` over the phases
                            mapped to the rail, registered
``isn_cap``         N*16    per phase, the cycle-by-cycle cap of the next
                            pulse in guard units (1/32 cycle), registered
==================  ======  ================================================

**State.** Each phase p holds ``e_p``, signed with 15 integer and 12
fraction bits (-2^27 to 2^27 - 1, 2^-12 current LSB), and ``isn_est[p] =
max(e_p, 0) >> 12``. In cycle n the pin state of p is **high** when
``pwm_level[p]`` is high, **low** when ``pwm_drive[p]`` is high and
``pwm_level[p]`` low, and **off** when ``pwm_drive[p]`` is low. The phase
is **stopped** in cycle n when ``phm_active[p]`` is low,
``prot_phase_fault[p]`` is high or ``prot_run`` of rail(p) is low. Then,
from cycle n + 1,

* ``e_p = 0`` when p is stopped in cycle n,
* ``e_p = min(max(e_p - S_off[p] + c, 0), 2^27 - 1)`` when p is off in
  cycle n, and otherwise
* ``e_p = min(max(e_p + s + c, -2^27), 2^27 - 1)``, with s = ``+S_up[p]``
  or ``-S_low[p]`` for the pin state of cycle n,

where c is the phase's correction when one is applied in cycle n (0
otherwise). Every value is that of cycle n. e_p is 0 after reset. A phase
that starts switching (a start, a ramp-in, a fast add) therefore starts
from zero and integrates from its own pins. If its low-side switch is on
before its first rise, as in forced conduction, the estimate goes below
zero with the inductor current. Having no valid sample never stops the
estimate. It only means that no correction is applied.

In forced conduction at light load the inductor current runs below zero
in part of every period. ``e_p`` follows it there, and ``isn_est`` reads
0, so the output follows ``max(i_L, 0)``. An off phase stops at zero, and
one that goes off with ``e_p`` below zero reads 0 from the next cycle.
We accept that because a stage that is off returns a negative current to
zero through its high-side diode at (Vin - Vout + VF) / L, which takes a
few cycles at most for the ripple of forced conduction.

**Correction.** In a cycle S with ``istrobe[p]`` high the phase records
``E_p = e_p`` of cycle S. A sample of p that enters the pipeline as a
sample record in cycle A (see Phase, rail and strobes) takes the E_p of
cycle A, which belongs to the strobe that the sample is paired with. Its
record is on ``isn_valid`` in cycle A + 10, and in cycle A + 12 the phase
applies ``c = (isn_mid << 12) - E_p``, so ``isn_est`` shows it from cycle
A + 13. A retirement record applies no correction, and the zero of a
stopped phase wins over a correction. Because c is the error at the
strobe, the converter's latency and the time the record takes do not
matter, and the correction removes exactly what the estimate had gained
or lost against the sample by the strobe.

Example: a phase rises with ``e_p`` = 2048.0 (8 A) at 12 V in, 1.2 V out
and 150 nH. S_up is 46.08 per cycle, so after 40 cycles e_p is 3891.2 and
the strobe 20 cycles into the pulse recorded E_p = 2969.6. The sample of
that strobe reads ``isn_mid`` = 3000, so c = +30.4 is added in cycle A + 12.

Slopes
^^^^^^

The three slopes of every phase are in 2^-12 current LSB per cycle, 22
bits unsigned. With ``l = max(PH_IND, 1)`` (nH) of the phase and, of its
rail, the Vin code v (``ff_vin``), the DAC code d (``ref_dac``) and the
committed ISN_CTRL.VF, in 0.25 mV:

* ``a_up = max(20 v - d, 0)``, ``a_low = d`` and ``a_off = d + VF``,
* ``S_q = min((a_q * R') >> (14 + x), 2^22 - 1)`` for q = up, low, off,

where m, x, R and ``R' = R >> 2`` come from ``25 l`` by steps 2 and 3 of
the cap's arithmetic (below), so that ``25 l <= m * 2^x``. The exact slope
is a * 16384 / (25 l), which is a * 0.16 / l current LSB per cycle (for
example 46.08 at 10.8 V across 150 nH). Every step rounds down, so S_q is
never above the exact value and at most 0.07% + 2^-12 below it.

One datapath computes every slope, one phase and slope at a time in the
order (phase 0, up), (0, low), (0, off), (1, up) and so on, wrapping after
phase N - 1, and takes the operands of its entry cycle. A change of
PH_IND, PHASE_MAP, ``ff_vin``, ``ref_dac`` or VF is used by every update
from 3N + 16 cycles after it (34 cycles in the small build and 64 in the
large one). An update within that time may use the old or the new slope.
All slopes are 0 after reset until their first result.

Rail total of estimates
^^^^^^^^^^^^^^^^^^^^^^^

``isn_est_total[r]`` is the sum of ``isn_est[p]`` over the phases with
rail(p) = r (PHASE_MAP of the same cycle), T cycles late, where T is the
number of levels of a binary adder tree over the N phases: 3 in the small
build and 4 in the large one. Its value in cycle n is the sum of the
``isn_est`` of cycle n - T. It is 0 after reset. Stopped phases hold 0, so
they add nothing.

Cycle-by-cycle cap
^^^^^^^^^^^^^^^^^^

``isn_cap[p]`` is the time that phase p's estimated current needs to reach
the overcurrent limit with the whole input voltage across the inductor
less the output, rounded down and taken off for the time the phase has
been high since the estimate was read. lvr_pwm holds every pulse to it at
its rise (see Cap in the lvr_pwm section). We start from

``t = (I_lim - i) * l * 200 / v`` in guard units (1/32 cycle),

with i = ``isn_est[p]``, I_lim the committed PROT_OC limit of rail(p), l
the phase's PH_IND and ``v = 20 * ff_vin - ref_dac`` of rail(p). The factor
200 is 3.90625 mA x 1 nH / 0.25 mV in units of 78.125 ps. T is computed as
follows:

1. ``I_lim - i <= 0`` gives T = 0. Otherwise ``v <= 0`` or ``l = 0``
   gives T = 65535, and otherwise the steps below give T.
2. ``N = (I_lim - i) * (200 * l)``, exact (below 2^34).
3. b is the position of the leading one of the operand (v here, ``25 l``
   for the slopes; 0 to 16). When b >= 11, ``x = b - 11``, ``m`` is the
   operand shifted right by x, plus one if any of the x bits shifted out is
   one, and ``m = 4096`` becomes ``m = 2048`` with x one higher. When
   b < 11, ``x = b - 11`` (negative) and ``m`` is the operand shifted left
   by ``11 - b``. So the operand is at most ``m * 2^x`` and 2048 <= m <=
   4095.
4. ``R = (y0 * (2^31 - m * y0)) >> 30`` with ``y0 = SEED[m[10:5]]``, the
   reciprocal of the feed-forward section, and ``R' = R >> 2``.
5. B is the position of the leading one of N, ``q = max(0, B - 17)`` and
   ``n = N >> q``, which keeps 18 bits.
6. ``T = min((n * R') >> (28 + x - q), 65535)``.

T is never above t, and ``T > 0.9994 * min(t, 65535) - 1``. For example,
I_lim = 15360 (60 A), i = 512 (2 A), l = 150 and v = 45000 give t =
9898.67 and T = 9896 (m = 2813, x = 4, R = 381698, R' = 95424, q = 11, n =
217500).

**Refresh and high time.** One pipeline serves every phase. A pointer is 0
in the first cycle after reset and moves to the next phase every cycle,
wrapping after phase N - 1, so phase p is taken in every cycle C with
``C mod N = p``. The inputs of cycle C give T, and ``isn_cap[p]`` shows

``W = max(0, T - 32 * (1 + H))``

from cycle C + 15, where H is the number of cycles from C to C + 14 in
which ``pwm_level[p]`` was high. After that, until the phase's next result,
``isn_cap[p]`` drops by 32 (not below 0) from the cycle after each cycle
in which ``pwm_level[p]`` is high. So in every cycle k from C + 15 until
the next result, ``isn_cap[p] = max(0, T - 32 * (1 + h))`` with h the
cycles from C to k - 1 in which the phase was high. The caps are 0 after
reset until their first result.

lvr_pwm decides a rise in cycle n on ``isn_cap`` of cycle n - 1, so the
estimate behind it was read at most N + 15 cycles before the decision (21
cycles in the small build, 31 in the large one). The estimate only falls
while the phase is not high, so such a cap is never longer than the cap
from the estimate at the rise. Each cycle the phase was high in between is
taken off at the full slope, because a cycle at (Vin - Vout) / L is exactly
what t counts 32 guard units for, and the extra 32 covers the one cycle
(n - 1) that the deduction cannot see yet.

Tolerance of the estimate
^^^^^^^^^^^^^^^^^^^^^^^^^

We judge the estimate against the plant's inductor current, limited below
at zero, in every cycle in which the phase is not stopped, from its first
rise after it starts. After a correction the estimate is as good as the
sample at its strobe, and from there it gathers the slope error of the
time since that strobe, which is normally one period. The bound in any
such cycle is

``|i_est - max(i_L, 0)| <= 0.25 A + 3 * 2.5 ns * Vin / L + (t_w / L) * (dVin + dVout + R * |i_L|) + 0.001 * J``

where t_w is the time since the strobe of the last sample that corrected
the phase (or since its first rise, when none has yet), dVin the largest
difference between the plant's input voltage and 20 v x 0.25 mV, dVout the
largest difference between the plant's output voltage and the reference
``ref_dac`` (or VF against the diode's real drop while off), R the plant's
resistance in series with the inductor (DCR and switch), and J the sum of
the current's rises and falls over t_w. L and Vin are the plant's.

The bound holds while PH_IND is the plant's inductance. A wrong register
scales every slope by the ratio of the two, and the estimate can then be
off by far more than the bound, so a run with a wrong PH_IND does not
judge it.

The terms come from these sources:

* 0.25 A covers the sample itself: half a current ADC code (31.25 mA), the
  rounding of the calibration and the estimate's own fraction.
* 3 cycles at Vin / L cover timing that the pins do not show. The real
  fall lands up to 31/32 cycle after the edge where ``pwm_level`` falls
  (the fine code), the converter samples within the strobe cycle, and an
  overlap period can have two falls between samples.
* The t_w term is the slope error of the voltages we use in place of the
  plant's. The estimate uses the filtered Vin code and the reference, not
  the output, so a transient's deviation from the reference counts in full
  until the next sample. The resistive drop is not modelled.
* 0.001 J covers the rounding of the slopes (0.07% and 2^-12 LSB per
  cycle).

Example: on the small harness board (12 V, 1.2 V, 150 nH, 400-cycle period)
with 20 mV of deviation, 1 mV of Vin error, 1 mOhm and 25 A, t_w = 1.1 us
gives 0.25 + 0.6 + 0.34 + 0.02 = 1.21 A.
