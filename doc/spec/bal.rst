lvr_bal trims each phase's on-time so that its current follows the mean of
its rail. It runs once per phase period, on the phase's current record from
lvr_isn, through one pipeline that all phases share. Each phase has an
integrator and a trim register, and the trim is the sum of a proportional
term and the integrator, clamped to BAL_LIMIT. lvr_pwm adds the trim to the
phase's on-time at its next period start (``bal_trim``, signed, 1/512
cycle), and its pulse guard limits the result as for any other request.

Update
^^^^^^

A sample record (``isn_valid`` high, ``isn_retire`` low) of phase p on rail
r in cycle X updates phase p. The rail's ``isn_total`` and ``isn_count``
are read in cycle X + 2, when they already include this record, together
with KP, KI and LIMIT of the rail's committed BAL_CTRL and BAL_LIMIT. With ``i = isn_avg`` of the record, ``RECIP[n] = round(2^16 /
n)`` (the table of the phase manager, with ``RECIP[0] = 0``), gains KP and
KI (8 bits each, unsigned) and the limit ``M = min(LIMIT, 2047)``:

1. ``mean = sat_16((total * RECIP[count] + 32768) >>> 16)``
2. ``e = mean - i`` (17 bits, signed), positive when the phase carries less
   than the mean
3. ``pterm = (KP * e + 16) >>> 5``
4. ``I_new = min(max(I + KI * e, -2048 M), 2048 M)``, I being the phase's
   integrator in units of 2^-11 trim LSB
5. ``C = (S * RECIP[count] + 32768) >>> 16``, the mean of the rail's
   integrators, where S is the sum of the integrators of the phases of rail
   r (by PHASE_MAP) as they are in cycle X - 2
6. ``trim = min(max(pterm + ((I_new - C) >>> 11), -M), M)``

So Kp = KP / 32 trim LSB per current LSB, and Ki = KI / 2048 trim LSB per
current LSB and record. A phase with more current than the mean gets a
negative trim. The integrator is read and written in the **decision
cycle** X + 8 and the trim is written in cycle X + 11, so ``bal_trim``
shows the new trim from cycle X + 12. Both writes happen only when, in the
decision cycle, rail r is not frozen, its ``prot_run`` and EN are high, and
its BAL_CTRL and BAL_LIMIT equal their values of cycle X + 2. Otherwise the
record changes nothing. So a commit that lands between the two reads
discards the record as a frozen rail does, and a record never takes the
gains and clamp of one committed generation with the EN of the next. Two records of one phase may be any
number of cycles apart, and the second sees the integrator that the first
wrote.

We take the integrators' mean out of the trims because the loop cannot see
it. A phase's error is taken just after its own sample, but before the
other phases' samples of the same period, so while the load ramps up every
phase reads low against the mean and every integrator moves down by about
the same amount. That common part changes no phase's share of the current,
but without C it would remain in every trim (about 10 LSB after the small
rail's soft-start into half load) and the voltage loop would carry it.
With C, the trims of a rail add up to the sum of their proportional terms.

Example: a rail of 6 phases carries a total of 9600 (37.5 A), so the mean is
``(9600 * 10923 + 32768) >>> 16 = 1600``. Phase 2 reports 1680, so e = -80.
With the reset gains (KP = KI = 16), pterm = ``(-1280 + 16) >>> 5 = -40``
and the integrator moves by -1280 units. With every integrator cleared
before (S = 0, C = 0) the trim is ``-40 + (-1280 >>> 11) = -41``. Phase 3
then reports 1500 (e = 100, pterm = 50, integrator 1600). Its S is -1280,
so C = ``(-1280 * 10923 + 32768) >>> 16 = -213`` and the trim is
``50 + ((1600 + 213) >>> 11) = 50``.

Freeze
^^^^^^

Rail r is **frozen** in a cycle in which any of these holds:

* ``nlt_hold[r]`` is high (zero in this release),
* ``phm_respace[r]`` is high,
* ``pwm_skipping[r]`` is high (every pulse of the rail is exactly the
  minimum on-time, so a trim has no effect),
* ``phm_ramping`` is high for a phase whose rail is r,
* the active set of rail r changed in that cycle or in one of the 4095
  cycles before it (10.24 us in all).

The active set of rail r changes in cycle c when ``phm_active`` of a phase
of rail r (by PHASE_MAP in cycle c) differs from its value in cycle c - 1,
or when ``reg_phase_map`` differs from its value in cycle c - 1 (both rails).
The freeze holds both the integrator and the trim. Records that arrive while
frozen are processed but discarded in their decision cycle.

Clearing
^^^^^^^^

* A retirement record of phase p (``isn_retire`` high in cycle X) clears the
  integrator in cycle X + 8 and the trim in cycle X + 11, frozen or not, so a
  phase that leaves the total keeps no trim.
* While ``prot_run`` of rail(p) is low, or EN of rail(p) is 0, the
  integrator and the trim of phase p are cleared in every cycle, so
  ``bal_trim`` is 0 from the next cycle. Here rail(p) is the phase's
  PHASE_MAP bit, or rail 0 in a one-rail build. A sample record writes no
  integrator if the condition holds in its decision cycle, and no trim if
  it holds in any of the cycles X + 8 to X + 10, so no record writes after
  the condition ends.

With both a write and a clear in one cycle, the clear wins.

Gains
^^^^^

The difference mode of the phase currents, a phase's current minus the
mean, is a first-order lag. A trim of one LSB moves a phase's average
voltage by ``Vin / (512 P)`` and its steady current by
``G = Vin / (512 P R)``, R being the inductor's DCR plus the switch
resistance, with the time constant ``tau = L / R``. For the harness's plant
at 12 V and P = 400:

==============  =======  ===========  ==========  ===============  ========
rail            L (nH)   R (mOhm)     tau (us)    G (current LSB   G Kp
                                                  per trim LSB)
==============  =======  ===========  ==========  ===============  ========
small           150      1.5          100         10.0             5.0
large, rail 0   120      1.3          92          11.5             5.8
large, rail 1   150      1.5          100         10.0             5.0
==============  =======  ===========  ==========  ===============  ========

With one update per period T = 1 us, the loop's characteristic equation in
the Laplace variable s is ``tau T s^2 + (1 + G Kp) T s + G Ki = 0``. An
integrator alone (Kp = 0) is critically damped at ``G Ki = T / (4 tau)``,
with both poles at ``2 tau`` (about 200 us), too slow for 200 us. The
proportional term shortens the lag to ``tau / (1 + G Kp)`` (17 us on the
small rail) and cuts the imbalance that is left to it by ``1 + G Kp``, so
the integrator only has to remove the last sixth. With KP = 16 and KI = 16
(Kp = 0.5, Ki = 1/128) the poles are at about 24 and 52 us on the small
rail and at 18 and 57 us on large rail 0, real and well inside 200 us. The
loop crosses over near 8 kHz, so the one or two periods that a trim takes
to reach the pins cost under 6 degrees of phase.

A phase with +10% DCR on the small rail at full load (25 A per phase)
carries about 3.4% of its full scale less than the mean before balancing,
and the phase with -10% about as much more. The proportional term alone
brings that to 0.6% within about 50 us, and the integrator removes the
rest. Target 3 is measured by the top-level tests. The trim needed is about
21 LSB, well inside the reset limit of 512 (0x200).

Registers
^^^^^^^^^

=============  ========  ===========  =========================================
register       field     reset        meaning
=============  ========  ===========  =========================================
BAL_CTRL       [0] EN    1            balancing on; 0 clears every trim of the
                                      rail
BAL_CTRL       [15:8]    0x10         KP, Kp = KP / 32
BAL_CTRL       [23:16]   0x10         KI, Ki = KI / 2048 per record
BAL_LIMIT      [11:0]    0x200        trim clamp M, 1/512 cycle; values above
                                      2047 act as 2047
PH_TRIM        [11:0]    0            the phase's ``bal_trim``
=============  ========  ===========  =========================================
