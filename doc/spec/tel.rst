lvr_tel measures each rail's output voltage, output current, input voltage
and the two powers, and identifies the loop gain of one rail at a time with a
sine injection. The sums, products and the energy all run on one
time-shared datapath: an 18x18 signed multiplier in two stages, followed by
one 40-bit adder that accumulates into flop registers. A sequencer walks a
fixed list of operations once per **frame** of 128 cycles, and
loop-identification work, which must keep pace with the error samples, takes
the datapath first whenever it has something to do. Only a few narrow
operands have adders of their own: the Vout sample, 20 x Vin, the NCO's
phase step and the compensator input ``c``.

Telemetry
^^^^^^^^^

Frames and samples
""""""""""""""""""

A free-running counter divides time into frames of 128 cycles (320 ns). The
frame cycle f of a clock cycle is its count from the first cycle after reset,
modulo 128, so the first frame starts in that cycle with f = 0. In every
frame the sequencer takes one sample of each quantity of each rail and one
sample of each phase's current, in the order of the table below, and
finishes the list before the frame ends.

==========  ================================================================
operation   per frame, in this order
==========  ================================================================
PROD p      for every phase p: ``prod_p = (mid_p * duty_p + 512) >>> 10``,
            added into the sum S of the phase's rail
IPH p       for every phase p: ``isn_phase_i[p]`` added into the phase's sum
VOUT r      for every rail r, these five and then the two energy operations
IOUT r      (ELO r and EHI r)
VIN r
POUT r
PIN r
==========  ================================================================

One operation issues per cycle. The list starts in frame cycle 1, and in
every cycle from then on the next operation of the list issues unless loop
identification has an operation waiting, which then issues instead. With
loop identification idle, operation i of the list (counted from 0 in the
order above) therefore issues in frame cycle 1 + i:

==========  ====================  ==========================================
operation   frame cycle           small build (N = 6, R = 1)
==========  ====================  ==========================================
PROD p      1 + p                 1 to 6
IPH p       1 + N + p             7 to 12
VOUT r      1 + 2N + 7r           13
IOUT r      2 + 2N + 7r           14
VIN r       3 + 2N + 7r           15
POUT r      4 + 2N + 7r           16
PIN r       5 + 2N + 7r           17
ELO r       6 + 2N + 7r           18
EHI r       7 + 2N + 7r           19
==========  ====================  ==========================================

In the large build (N = 16, R = 2) the list runs from frame cycle 1 to 46,
and VOUT of rail 1 issues in cycle 40. Loop identification takes one cycle
for the injection of sample 0, two cycles after the access phase of
LID_START. For each sample n of the measured rail that advances the NCO, in
cycle T, it takes the cycles from T + 1 on, one for the next injection
unless it is zero (``w_(n+1) = SETTLE + PERIODS``) and four more if the
sample is correlated. The sample that ends the measurement and a sample that
aborts it take none. Each of these cycles delays the rest of the list by
one. For example, a correlated sample in frame cycle 3 of the small build
takes cycles 4 to 8. PROD 0 to 2 issue in cycles 1 to 3 as usual, PROD 3
issues in cycle 9, and every later operation of the frame issues five
cycles late (VOUT in cycle 18).

A sample is the value that the operation reads in the cycle in which it
issues:

* PROD p reads ``mid_p``, ``duty_p`` and the phase's rail from the
  phase's latest ``isn_valid`` record in a cycle before the issue cycle.
* IPH p reads ``isn_phase_i[p]`` in the issue cycle.
* VOUT r and POUT r read ``vout`` from the rail's latest ``efe_valid`` in a
  cycle before the issue cycle (see Quantities).
* IOUT r and POUT r read ``isn_total[r]`` in their own issue cycle, so the
  current of POUT is the one three cycles after that of IOUT when nothing
  delays the list.
* VIN r and PIN r read ``ff_vin[r]`` in their own issue cycle.
* PIN r reads the S of the frame, which holds every PROD of the frame by
  then.

``mid_p`` and ``duty_p`` are ``isn_mid`` and ``isn_duty`` of phase p's
latest ``isn_valid`` record, and the phase's rail is ``isn_rail`` of that
record (zero before the first record, and always zero in a one-rail build).
A retirement record sets both to zero. S of every rail restarts at 32 at
the start of each frame, so it holds the frame's sum over the rail's phases
when PIN r issues.

Quantities
""""""""""

The samples of rail r in a frame are computed as follows. ``d`` is
``ref_dac`` of the rail and ``e`` is ``efe_err``, both taken in the cycle of
the rail's latest ``efe_valid`` (zero before the first one).

=====================================================  ======  ================
sample                                                 width   LSB
=====================================================  ======  ================
``vout = sat_18(8 * d - e)``                           18 s    31.25 uV
``iout = isn_total[r]``                                20 s    3.90625 mA
``vin = 20 * ff_vin[r]``                               17 u    0.25 mV
``pout = (vout * (iout >>> 2) + 512) >>> 10``          25 s    0.5 mW
``pin = (vin * sat_18(S >>> 6) + 256) >>> 9``          26 s    0.5 mW
``iph = isn_phase_i[p]`` (phase p)                     16 s    3.90625 mA
=====================================================  ======  ================

S is in units of 3.90625 mA / 64. Because it starts at 32, ``S >>> 6`` is
the rail's input current rounded to 3.90625 mA, and it saturates at
plus or minus 512 A. ``iout >>> 2`` truncates the total to 15.625 mA.

Pin uses the unscaled mid-on-time current times the applied duty because
input current flows only during the on-time. For example, at 12 V in
(``ff_vin`` 2400, so ``vin`` 48000), 0.75 V out, a duty of 0.0417
(``isn_duty`` 2733) and a 4.69 A mid-on-time sample (``isn_mid`` 1201) in
diode emulation, ``prod`` is 3205, S is 3237, ``S >>> 6`` is 50 and ``pin``
is 4688, which is 2.344 W. The period-average current in the total would
give 1.56 W, because it carries the diode-emulation scaling. At 0.75 V
(``d`` 3000, ``e`` 0) and 10 A (``iout`` 2560), ``pout`` is 15000, or 7.5 W.

In discontinuous conduction Pin reads a little high, and the error is
inherent in the mid-on-time sample. The inductor current starts from zero
in every pulse, and the current ADC samples at the clock edge nearest the
middle of the pulse, up to half a cycle away from it, so the sample is off
by up to half a cycle of slope over half the peak. The error is largest
for short pulses and small inductors. For example, at 12 V to 0.75 V,
100 nH, 500 kHz and 2% load the on-time is about 8.7 cycles and the sample
comes on average 0.69 ns late, which reads 3.2% high. The 3.9 mA current
code takes 1.2% off, and the duty and the frame's rounding add 0.3% each,
so Pin reads 2.0% to 2.3% above the plant, 0.02% of full scale.

Windows and averages
""""""""""""""""""""

Every rail averages over a window of ``2^W`` frames, W being TEL_CTRL.WIN of
the rail (values above 12 act as 12), so a window lasts from 320 ns to
1.31 ms. Each of the five quantities and the current of each phase of the
rail has a sum that starts the window at ``2^(W-1)`` (zero for W = 0). The
last sample of the window is added and the average is

``avg = sum >>> W``

which is the mean rounded half up. The sum then restarts. Each phase uses
the window of the rail of its latest ``isn_valid`` record. A write to
TEL_CTRL restarts the rail's window at the
next frame start: its frame count and the sums of its quantities and phases
go back to their start values, with the new W.

Min and max
"""""""""""

Each new average of a rail's five quantities is compared with that
quantity's minimum and maximum. The first average after reset or after a
min/max clear sets both, later ones widen them. Per-phase currents have no
min and max. TEL_WINDOWS counts the windows that a rail completed since the
last min/max clear and stops at 65535.

Energy
""""""

Each rail integrates its input power into a signed 64-bit energy register.
Every frame adds that frame's ``pin`` to it, so one LSB is 0.5 mW for one
frame, 160 pJ. At 1.2 kW it would take about 14 days to reach the top. An
addition that would leave the signed 64-bit range saturates the register at
the limit it passed and sets the rail's E_SAT bit in TEL_STATUS. A clear sets
the register to zero (TEL_CLEAR.ENERGY), E_SAT is cleared only by software.

The register is ``tel_energy`` of each rail's ``lvr_tel_rail``
(``u_tel.g_rail[r].u_rail`` in lvr_top). It is the state a saturation test
loads directly, because filling it at 1.2 kW takes the 14 days above.

Snapshot
""""""""

Every telemetry value that software reads in a rail block (TEL_WINDOWS, the
averages, minima, maxima and the energy) and every per-phase average is read
from a snapshot copy. Writing 1 to TEL_CMD.SNAPSHOT copies all of them at
once, for all rails and phases, at the start of the next frame, when every
operation of the previous frame has finished. So the copy always holds
complete windows and a whole 64-bit energy value. TEL_STATE.SNAP_PENDING is
set from the write until the copy is made, at most 128 cycles later. The
snapshot is zero after reset until the first copy. A window's averages are
written during its last frame, so a copy at the start of the following frame
holds them.

TEL_CLEAR of a rail also waits for the next frame start, where it clears the
rail's min, max and TEL_WINDOWS (MINMAX) or its energy (ENERGY). A snapshot
and a clear at the same frame start copy the values from before the clear.
TEL_STATE.CLEAR_PENDING shows a clear that is waiting.

Full scale and accuracy
"""""""""""""""""""""""

Full scale, to which the accuracy target refers, is defined per rail with n
the number of phases mapped to it:

===========================  ==============================================
quantity                     full scale
===========================  ==============================================
per-phase current            60 A, the current ADC's range above zero
Iout                         60 A x n
Pout, Pin                    1.2 V x 60 A x n (72 W per phase)
===========================  ==============================================

Against these, the arithmetic adds very little. The rounding of the averages
costs at most half an LSB. Pout loses at most 15.625 mA x Vout to the
truncated current, under 33 mW at 2.048 V. Pin loses at most 16 x 30.5 uA
to the per-phase products and 1.95 mA to the rounded input current, times
Vin, so under 51 mW at 20.475 V. Both are below 0.1% of the full scale of a
one-phase rail. Any larger difference from the plant comes from the
converters, the current sense and the sampling, not from lvr_tel.

Loop identification
^^^^^^^^^^^^^^^^^^^

The selected rail gets a sine added to its compensator input through
``tel_inj``: lvr_comp computes ``e_c = sat_18(efe_err + tel_inj[r])`` at
the boundary. Four correlators accumulate the compensator input ``c`` and
the measured error ``e`` against the sine and the cosine of the injection
over a whole number of injection periods. The loop gain at the injection
frequency is then

``L = -E / C``, with ``C = CS + j CC`` and ``E = ES + j EC``

from the sums CS, CC, ES and EC. The routine ``lvr_lid_solve`` of
``sw/lvr_lid.c`` computes it in double precision with no allocation and
returns the gain (also in dB), the phase of L in degrees in (-180, 180], and
the amplitudes of c and e in error LSB. The phase margin is 180 degrees plus
the phase at the frequency where the gain is one.

NCO and sine table
""""""""""""""""""

The NCO keeps a 24-bit phase ``ph`` and a count ``w`` of its wraps. Each
sample of the rail advances ``ph`` by LID_FREQ.INC, modulo 2^24, and a carry
out increments ``w``. The injection frequency is ``INC / 2^24`` times the
error sample rate (25 MS/s), for example INC = 0x10000 gives 97.66 kHz and
256 samples per period.

The sine of phase ``ph`` uses its top ten bits, ``k = ph[23:14]``, and a
quarter-wave table of 256 entries:

``T[i] = round(32767 * sin(2 pi (i + 0.5) / 1024))``, i = 0 to 255

``sin(k)`` is ``T[i]`` in the first quadrant (``k[9:8] = 0``, ``i =
k[7:0]``), ``T[255 - i]`` in the second, ``-T[i]`` in the third and
``-T[255 - i]`` in the fourth, and ``cos(k) = sin((k + 256) mod 1024)``. The
half-step offset of the table makes the four quadrants mirror images, so
the table needs no entry for 90 degrees. The table is ``rtl/lvr_tel_sine.v``,
written by ``scripts/gen_sine_table.py``.

With A the amplitude in LID_AMP, the injection for a sample with phase
index k is

``inj(k) = (A * sin(k) + 16384) >>> 15``

in calibrated-error units (31.25 uV), so A = 160 injects 5 mV peak.

Measurement sequence
""""""""""""""""""""

Write LID_CFG, LID_FREQ and LID_AMP, then 1 to TEL_CMD.LID_START. The start
acts in the cycle after its access phase and is taken only in state IDLE. It
latches LID_CFG.RAIL as the measured rail, sets ``ph`` and ``w`` to zero and
enters ARM, and the datapath computes ``inj(0)``. TEL_STATE shows ARM and
the rail from the second cycle after the access phase, and the abort
conditions are judged from that cycle. The first ``efe_valid`` of
the rail in a cycle at least 9 cycles after the start's access phase is
sample 0, and the state becomes RUN.

In RUN, let ``ph_n`` and ``w_n`` be the NCO state for sample n. In the cycle
of the sample's ``efe_valid``:

#. ``tel_inj[r]`` takes ``inj_n``, visible from the next cycle until the
   cycle after the rail's next ``efe_valid``. So the boundary of sample n
   adds exactly ``inj_n``.
#. If ``w_n = SETTLE + PERIODS``, the measurement is done. ``inj_n`` is zero
   for this sample, nothing is correlated, LID_DONE is set and the state
   returns to IDLE.
#. Otherwise, if ``w_n >= SETTLE``, the sample is correlated, with ``c =
   sat_18(e + inj_n)``, ``e = efe_err`` and ``k = ph_n[23:14]``:

   ``CS += (c * sin(k) + 16384) >>> 15``, ``CC += (c * cos(k) + 16384) >>> 15``,
   ``ES += (e * sin(k) + 16384) >>> 15``, ``EC += (e * cos(k) + 16384) >>> 15``

   and LID_COUNT increments.
#. The NCO advances to ``ph_(n+1)``, ``w_(n+1)``, and ``inj_(n+1)`` is
   ``inj(ph_(n+1)[23:14])``, or zero when ``w_(n+1) = SETTLE + PERIODS``.

PERIODS of zero acts as one. The first SETTLE periods let the loop settle
on the sine, and exactly PERIODS wraps of the NCO are correlated. The count
is a whole number of periods when ``INC`` divides ``2^24``, otherwise the
last period ends within one sample of a wrap. Example: INC = 0x10000,
SETTLE = 2 and PERIODS = 4 correlate samples 512 to 1535, LID_COUNT is 1024,
and the sine is removed at sample 1536.

The sums and LID_COUNT are cleared at sample 0 and hold their values after
the measurement until the next sample 0. They change while a measurement
runs, so software reads them after LID_DONE.

The sums are signed 40 bits and each term is below 2^17 in magnitude. A
measurement ends with cause LENGTH when it reaches its 2^22-th sample in
RUN (168 ms), so the sums never overflow.

LID_CFG, LID_FREQ and LID_AMP are read in the cycle in which they are used
and must not be written during a measurement.

Aborts
""""""

In ARM and RUN the measurement is aborted in the cycle in which any of the
following holds for the measured rail r, the first in the table giving the
cause:

=====  ========  ==============================================================
cause  name      condition
=====  ========  ==============================================================
1      FAULT     a fault class bit of the rail is set (``prot_fault_status``)
2      STOP      ``prot_run[r]`` is low
3      SWAP      ``comp_swap_taken[r]``: the rail took a bank swap
4      NLT       ``nlt_hold[r]`` is high
5      SOFTWARE  1 written to TEL_CMD.LID_ABORT, in the cycle after the
                 access phase
6      LENGTH    the 2^22-th sample in RUN
7      OVERRUN   an ``efe_valid`` of the rail before the injection for it is
                 ready (samples less than 6 cycles apart)
=====  ========  ==============================================================

On an abort, LID_ABORT is set in TEL_STATUS and the cause is kept in
TEL_STATE.CAUSE. Because ``tel_inj`` may change only after an ``efe_valid``
of its rail, the injection goes to zero at the rail's next sample: the state
becomes STOP, and the next ``efe_valid`` of the rail loads zero into
``tel_inj[r]`` and returns the state to IDLE. An abort in the cycle of such
a sample loads zero at once. An abort in ARM returns to IDLE at once,
because nothing was injected yet. The sums are not valid after an abort. A
start while a fault bit is set or the rail is off therefore aborts at once,
and so does a start with RAIL = 1 in a one-rail build, whose rail 1 never
runs. LID_ABORT written in IDLE has no effect. E_SAT of rail 1 is never set
in a one-rail build.

``tel_inj`` of every rail other than the measured one is always zero, and in
IDLE every rail's injection is zero.

Interrupt
^^^^^^^^^

``tel_irq`` is high while a bit of TEL_STATUS is set whose TEL_IRQ_MASK bit
is set. lvr_reg shows it as IRQ_SUMMARY bit 9. A status bit is set two
cycles after the cycle that decides it (the sample that ends a measurement,
the abort condition, the energy addition that saturated). A bit that is set
in the same cycle as its W1C clear stays set.

Registers
^^^^^^^^^

lvr_tel decodes its own addresses and answers in the cycle that presents
the address, so it follows the access rules of the other registers. Value
registers below are signed and sign-extended to 32 bits unless marked
unsigned. Registers marked "snap" read the snapshot.

Global loop identification and status, 0x040 to 0x07F:

======  ============  ====  ==========  =========================================
offset  name          type  reset       fields
======  ============  ====  ==========  =========================================
0x040   TEL_CMD       CMD   0           [0] SNAPSHOT, [1] LID_START, [2]
                                        LID_ABORT
0x044   LID_CFG       RW    0x204       [7:0] PERIODS, [15:8] SETTLE, [16] RAIL
0x048   LID_FREQ      RW    0x10000     [23:0] INC, phase step per sample,
                                        2^-24 period
0x04C   LID_AMP       RW    0xA0        [15:0] A, unsigned, 31.25 uV
0x050   TEL_STATUS    W1C   0           [0] LID_DONE, [1] LID_ABORT, [2+r]
                                        E_SAT of rail r
0x054   TEL_IRQ_MASK  RW    0           [3:0] interrupt enables for
                                        TEL_STATUS
0x058   TEL_STATE     RO    0           [1:0] state (0 IDLE, 1 ARM, 2 RUN, 3
                                        STOP), [2] measured rail, [3]
                                        correlating, [6:4] CAUSE of the latest
                                        abort, [8] SNAP_PENDING, [9]
                                        CLEAR_PENDING
0x05C   LID_COUNT     RO    0           [21:0] correlated samples, unsigned
0x060   LID_CS_LO     RO    0           [31:0] CS bits 31:0
0x064   LID_CS_HI     RO    0           CS bits 39:32, sign-extended
0x068   LID_CC_LO     RO    0           as CS
0x06C   LID_CC_HI     RO    0
0x070   LID_ES_LO     RO    0
0x074   LID_ES_HI     RO    0
0x078   LID_EC_LO     RO    0
0x07C   LID_EC_HI     RO    0
======  ============  ====  ==========  =========================================

Rail r telemetry at 0x600 + 0x100 r:

======  ============  ====  =====  ===========================================
offset  name          type  reset  fields
======  ============  ====  =====  ===========================================
0x00    TEL_CTRL      RW    8      [3:0] WIN, window of 2^WIN frames
0x04    TEL_CLEAR     CMD   0      [0] MINMAX, [1] ENERGY
0x08    TEL_WINDOWS   snap  0      [15:0] windows since the min/max clear,
                                   unsigned
0x10    VOUT_AVG      snap  0      Vout, 31.25 uV
0x14    VOUT_MIN      snap  0
0x18    VOUT_MAX      snap  0
0x20    IOUT_AVG      snap  0      Iout, 3.90625 mA
0x24    IOUT_MIN      snap  0
0x28    IOUT_MAX      snap  0
0x30    VIN_AVG       snap  0      Vin, 0.25 mV, unsigned
0x34    VIN_MIN       snap  0
0x38    VIN_MAX       snap  0
0x40    POUT_AVG      snap  0      Pout, 0.5 mW
0x44    POUT_MIN      snap  0
0x48    POUT_MAX      snap  0
0x50    PIN_AVG       snap  0      Pin, 0.5 mW
0x54    PIN_MIN       snap  0
0x58    PIN_MAX       snap  0
0x60    ENERGY_LO     snap  0      [31:0] input energy bits 31:0
0x64    ENERGY_HI     snap  0      [31:0] input energy bits 63:32, 160 pJ
                                   LSB
======  ============  ====  =====  ===========================================

Per-phase averages at 0xA00 + 4 p, for phases 0 to N-1:

======  ============  ====  =====  ===========================================
offset  name          type  reset  fields
======  ============  ====  =====  ===========================================
0x0     PH_IAVG       snap  0      phase current average, 3.90625 mA
======  ============  ====  =====  ===========================================

Snap registers are read-only. Every other address in the three ranges is
unmapped. Writes of 0 to the CMD bits have no effect.

Software routine
^^^^^^^^^^^^^^^^

``sw/lvr_lid.h`` declares:

==============================  ===============================================
function                        result
==============================  ===============================================
``lvr_lid_sum40(lo, hi)``       the signed 40-bit sum from its two words
``lvr_lid_increment(f, fs)``    the LID_FREQ value nearest to frequency f at
                                sample rate fs
``lvr_lid_frequency(inc, fs)``  the frequency of a phase step
``lvr_lid_solve(sums, res)``    fills gain, gain_db, phase_deg, c_amp and
                                e_amp from CS, CC, ES, EC and LID_COUNT;
                                returns 0, or -1 for a zero count or C = 0
==============================  ===============================================

For a sine ``a sin(theta n + phi)`` over whole periods the sine sum is
about ``(M/2) a cos(phi)`` and the cosine sum ``(M/2) a sin(phi)``, M being
the count, so ``C`` and ``E`` are phasors of c and e with a common scale
that cancels in L. The amplitudes are ``2 |C| / M`` and ``2 |E| / M``, scaled
by 32768/32767 for the table's peak.

For sums of exact sines over whole periods the routine returns the loop's
gain and phase to double precision. With the hardware's sums, INC dividing
2^24 and both c and e at least 1,000 LSB in amplitude, the table and the
rounding of the terms keep the gain within 0.1% and the phase within 0.1
degree. Smaller sines are limited by the quantization of e itself, and an
INC that does not divide 2^24 adds the error of the unfinished period.

A measurement in closed loop must agree with the loop computed from the
plant, the compensator coefficients and the loop's delays (the command
filter and the wait for each phase's period start included) within 1 dB in
gain and 5 degrees in phase, for injections of 100 LSB or more within a
factor of two of the crossover frequency. The margin covers what a
linear model of the loop leaves out: each phase samples the command at its
own period start, up to one phase period late (about 3 degrees at 46 kHz on
the small build), the on-time is quantized, and the DCR and switch drops
change with the load.

Checks
^^^^^^

The checker bound to lvr_tel asserts that ``tel_inj`` of a rail changes only
in the cycle after an ``efe_valid`` of that rail, that it is zero for every
rail but the measured one and in IDLE, that every abort condition in ARM or
RUN leaves those states in the next cycle and sets LID_ABORT, that STOP
zeroes the injection at the rail's next sample, that every frame's list ends
inside its frame, that a saturated energy value never wraps, and that
``tel_irq`` follows TEL_STATUS and TEL_IRQ_MASK.
