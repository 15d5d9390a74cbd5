Loire-VRC interface specification
=================================

Loire-VRC closes the voltage loop of one or two multiphase buck rails. This
document gives everything that is seen at the block's ports and registers:
port timing, number formats, the register map, the arithmetic that each
sample goes through, and the outcome wherever two requests meet. A
verification engineer should be able to write the reference model from it
without reading the RTL. Where the RTL and this document disagree, this
document decides which one is fixed.

Units of time are clock cycles of ``clk`` (400 MHz, 2.5 ns) unless stated.
"Cycle B" means the clock cycle in which a signal is sampled high at the
rising edge that ends it. A register written by an APB access takes its new
value at the rising edge that ends the access phase.

.. contents::
   :local:
   :depth: 1

Builds
------

Both builds instantiate one core, ``lvr_top``, with two parameters.

=========  ==========  ===========  ===========================================
build      top module  NUM_RAILS    NUM_PHASES
=========  ==========  ===========  ===========================================
small      lvr_small   1            6
large      lvr_large   2            16, each mapped to rail 0 or 1 by PHASE_MAP
=========  ==========  ===========  ===========================================

Below, R is NUM_RAILS and N is NUM_PHASES. Per-rail and per-phase vectors
are flat, with rail ``r`` or phase ``p`` in the slice ``[r*W +: W]``.

Ports
-----

Both wrappers have the same port names. Only the widths that depend on R and
N differ.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ===  =====  ========================================================
port       dir  width  description
=========  ===  =====  ========================================================
clk        in   1      400 MHz clock, also the PWM counter clock
rst_n      in   1      asynchronous active-low reset, released through a
                       two-flop synchronizer (see Reset)
irq        out  1      level, registered; high while any unmasked status bit
                       is set
=========  ===  =====  ========================================================

APB4 slave
~~~~~~~~~~

=========  ===  =====  ========================================================
port       dir  width  description
=========  ===  =====  ========================================================
paddr      in   12     byte address; bits [1:0] are ignored
psel       in   1
penable    in   1
pwrite     in   1
pwdata     in   32
pstrb      in   4      a write with any strobe low is refused (PSLVERR)
pprot      in   3      accepted and ignored
prdata     out  32     valid in the access phase; zero for a refused read
pready     out  1      low only while the internal reset is asserted
pslverr    out  1      valid in the access phase while pready is high
=========  ===  =====  ========================================================

Every access completes in two cycles (setup, access) with no wait states.
The read data comes from a register loaded at the end of the setup phase, so
a read observes the state of the cycle before the access phase.

Error ADC and reference DAC
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===  ======  ==================================================
port            dir  width   description
==============  ===  ======  ==================================================
eadc_valid      in   1       one sample in this cycle
eadc_data       in   9       signed code, 0.5 mV LSB, positive when the output
                             is below the reference; -256 and +255 mean the
                             converter saturated
eadc_chan       in   2       rail; a code of R or above is dropped and counted
dac_code        out  R*13    per rail reference, 0.25 mV LSB, registered
==============  ===  ======  ==================================================

Each rail delivers one sample every 16 cycles, sustained. The two rails'
arrivals may have any relative phase. The DAC code sets the centre of the
converter's window for the conversions that start after it changes.

Current, input-voltage and temperature ADCs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===  ======  ==================================================
port            dir  width   description
==============  ===  ======  ==================================================
iadc_valid      in   1
iadc_data       in   10      unsigned code; 62.5 mA LSB with 0 A at code 64
                             before calibration (-4 A to +59.9 A)
iadc_chan       in   5       phase; a code of N or above is dropped and counted
istrobe         out  N       one-cycle pulse per phase at the middle of each
                             on-time; the converter samples at this pulse
vadc_valid      in   1
vadc_data       in   12      unsigned, 5 mV LSB (0 to 20.475 V)
vadc_chan       in   2       rail; R or above is dropped and counted
tadc_valid      in   1
tadc_data       in   10      unsigned, T = code / 4 - 64 degrees C
tadc_chan       in   5       sensor, one per phase; N or above is dropped and
                             counted
==============  ===  ======  ==================================================

Each of these ports delivers at most one sample per cycle. A newer sample
for a channel replaces the older one, so these ports have no overrun.

Power stages
~~~~~~~~~~~~

==============  ===  ======  ==================================================
port            dir  width   description
==============  ===  ======  ==================================================
pwm_level       out  N       high or low level while driven
pwm_drive       out  N       drive enable; low is the stage's tri-state "off"
stage_en        out  N       power stage enable
fine_code       out  N*5     fine delay for the next transition, 1/32 cycle
==============  ===  ======  ==================================================

All four are registered. The external delay line places a transition of
``pwm_level`` at the clock edge where it changes plus ``fine_code`` x 78.125
ps, using the code presented in the cycle before that edge. The block holds
the code for a falling edge for at least one cycle before the edge and
returns it to zero before the next rising edge, so rising edges fall on the
coarse grid. A change of ``pwm_drive`` is not delayed.

Reset
-----

There is one clock domain and one reset. ``rst_n`` asserts the internal reset
asynchronously. The internal reset is released two rising edges after
``rst_n`` rises (``lvr_rst_sync``). While the internal reset is asserted:

* ``pready`` is low and no APB access completes,
* every converter ``valid`` is ignored,
* ``pwm_drive``, ``stage_en``, ``istrobe`` and ``irq`` are low, ``fine_code``
  is zero and ``dac_code`` is zero,
* every register returns to its reset value.

In the first cycle after the internal reset is released, ``pready`` is high,
an access phase completes normally, and a converter sample is accepted.
Nothing in the block relies on initial values.

A reset in the middle of traffic ends everything in flight. A pulse is cut
at once, a transient event, a soft-start, a hiccup wait or a phase ramp-in
is abandoned, a pending commit or bank swap is dropped, and every captured
fault and count is cleared. An APB transfer whose access phase is still
waiting when ``rst_n`` falls never completes and has no effect, so the host
must repeat it. After the reset every rail is OFF and stays OFF until
software sets its enable again.

The flops that carry an APB transfer from its setup phase to its access
phase are cleared by ``rst_n`` itself and released with it, two edges ahead
of the internal reset. So a transfer whose setup phase falls in the last
cycle of the internal reset completes in the first cycle after it, as if
the reset had ended one cycle earlier.

Number formats
--------------

==================  =====  ============  ======================================
quantity            width  signed        LSB and meaning
==================  =====  ============  ======================================
error code          9      yes           0.5 mV, reference minus output
calibrated error e  18     yes           0.5 mV / 16 = 31.25 uV
DAC code            13     no            0.25 mV, 0 to 2.04775 V
extended reference  18     yes           0.25 mV / 16, inside lvr_ref
voltage command u   18     no            2^-14 V (61.04 uV), 0 to 16 V
on-time t_on        20     no            1/512 cycle (4.883 ps)
period P            11     no            cycles, 200 (2 MHz) to 1333 (300 kHz)
Vin code v          12     no            5 mV
reciprocal R        23     no            R = 2^30 / v, see Feed-forward
scale S             24     no            S = 512 P / Vin, 2^-18 t_on per u LSB
guard time          12     no            1/32 cycle (78.125 ps)
duty                10     no            duty x 1024
current code        10     no            62.5 mA, offset 64
temperature code    10     no            0.25 degrees C, offset -64 C
timestamp           32     no            cycles since reset, wraps
phase current i     16     yes           62.5 mA / 16 = 3.90625 mA (+-128 A)
current estimate    16     no            same LSB, 0 to 32767 (0 to 128 A)
rail total current  20     yes           same LSB (+-2048 A)
duty d              16     no            d x 65536 (Q0.16)
voltage, DAC units  13-17  no            0.25 mV; Vin is 20 x the Vin code
inductance          10     no            nH
balance trim        12     yes           1/512 cycle of on-time
==================  =====  ============  ======================================

Every rounding below is written out. ``>>>`` is an arithmetic shift right of
a two's-complement value, which rounds towards minus infinity. ``sat_W(x)``
limits x to the range of a W-bit signed value, and ``usat_W(x)`` to the
range of a W-bit unsigned value.

The sample chain
----------------

Each rail's loop runs once per error sample::

   eadc ─► lvr_efe ─► lvr_comp ─► lvr_ff ─► lvr_pwm ─► pins
             │           ▲           │
             │     boundary, banks   └─ duty ceiling
             └─► lvr_prot, lvr_ref

Error front end (lvr_efe)
~~~~~~~~~~~~~~~~~~~~~~~~~

For a sample with code ``c`` on rail ``r``, with the rail's committed
EFE_CAL offset ``o`` (signed 9 bits) and gain ``g`` (unsigned Q1.10):

* ``sat = (c == -256) or (c == 255)``
* ``y = (c - o) * g``, exact
* ``e_cal = (y + 32) >>> 6``, which is exactly zero when ``c == o``

Outlier rejection uses the committed EFE_OUTLIER threshold ``T`` (codes) and
count ``M``. The front end keeps per rail the raw code of the last accepted
sample, the last delivered value and flags, and a replacement count. When
``T`` is nonzero, a previous sample has been accepted since reset, ``|c -
c_last| > T`` and the replacement count is below ``M``, the sample is
replaced: the last delivered ``e`` and ``sat`` are delivered again with
``outlier`` set, and the count increments. Otherwise the sample is accepted,
delivered, becomes ``c_last``, and the count returns to zero. So a real step
larger than ``T`` is accepted after ``M`` replaced samples.

A sample uses the committed EFE values of the cycle after its
``eadc_valid``. The output is a stream of (rail, e, sat, outlier) with a
fixed latency of 3 cycles from ``eadc_valid``. A sample with ``sat`` or ``outlier`` set raises
the rail's EFE_SAT or EFE_OUTLIER status event, and an outlier also
increments the rail's outlier count.

Sample boundary and per-sample context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rail's **sample boundary** is the cycle in which lvr_comp takes that rail's
waiting calibrated sample and starts the rail's five MAC passes. It is the
first cycle after the sample reaches lvr_comp in which the MAC issue slot is
free for five cycles. The boundary comes 1 to 5 cycles after the sample
reaches lvr_comp, the longer waits when the other rail's window is in
progress, as long as each rail's samples are at least 16 cycles apart. When
both rails have a sample waiting, the older arrival goes first. At the boundary lvr_comp captures the sample's context:

* the context error ``e`` (the calibrated error plus the rail's
  loop-identification injection, see Compensator arithmetic) and the rail's
  previous context error,
* the effective coefficient set and its bank index,
* the active phase count, the integrator hold (``nlt_hold``), the duty
  ceiling (``ff_ceiling``), the injection (``tel_inj``), the DAC code
  (``ref_dac``), the diode-emulation request, the run state and the pending
  hand-back fill, all as they are in the boundary cycle,
* the commit flag (the rail's COMMIT armed) and the swap flag (the rail's
  swap ready).

All five passes of the sample use this context, including both passes over
the derivative state, so no sample uses two coefficient sets.

A boundary exists for every sample, also while a rail is off. Boundaries
are reported to lvr_reg, which applies commits and swaps at them.

Commit
~~~~~~

Software writes shadow registers (access type SH below) and then writes 1 to
the rail's COMMIT register, which arms a commit. At the rail's next boundary
B with a commit armed, the sample taken at B carries the commit flag, and
lvr_reg copies every shadow register of that rail into its committed copy,
visible from cycle B+1. Downstream stages that hold committed values switch
to the new set when the flagged sample passes them:

* lvr_comp's clamps are part of the effective coefficient set, taken at B,
* lvr_ff takes its committed period, enable and reciprocal with the flagged
  sample,
* lvr_pwm takes its committed period and limits with the flagged on-time
  command (see PWM).

lvr_efe, lvr_ref, lvr_phm and lvr_prot use the committed copy from B+1 on.
lvr_prot judges and answers each fault event with the copy of the cycle in
which the event's class reads its thresholds (see Protection, Timing
convention).
To keep two commits from overlapping in the pipeline, a commit applied at
boundary B blocks the next one until the rail's second boundary after B;
a commit armed earlier stays pending. RAIL_STATUS.COMMIT_PENDING is set from
the write of COMMIT until the commit is applied. If the error stream stalls,
a pending commit stays pending.

Coefficient banks and swap
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rail has two banks (0 and 1) of coefficient registers, stored in
lvr_reg. One bank is active (RAIL_STATUS.ACTIVE_BANK, 0 after reset). Writing
1 to BANK_CTRL.SWAP requests a swap to the other bank: RAIL_STATUS.SWAP_PENDING
is set, and lvr_comp's coefficient scaler prepares the effective set of the
other bank for the current active phase count. When it is ready
(RAIL_STATUS.SWAP_READY), the next boundary takes the new set and carries the
swap flag, and lvr_reg flips ACTIVE_BANK and clears SWAP_PENDING in cycle
B+1. While a swap is pending, both banks are write-protected.

A write to a register of the active bank, or of any bank of a rail with a
swap pending, is refused with PSLVERR and has no effect. Every refusal is
decided from the state in the setup phase's cycle. Locks are only set by
APB writes, so a lock cannot appear between the setup and the access phase,
and a lock released in that cycle still refuses the write. A swap request while one is pending has no
effect and no error.

Effective coefficients and gain scheduling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a bank with gains Kp, Ki, Kd (signed 18 bits), pole p (unsigned 18 bits,
Q0.17), limits and gain table GS[0..N-1] (unsigned Q2.10), and an active
phase count n, the effective set is:

* ``k = min(max(n, 1), N) - 1``
* ``K' = sat_18((K * GS[k] + 512) >>> 10)`` for each of Kp, Ki, Kd
* ``p' = min(p, 0x1F800)``, so p' never exceeds 1 - 2^-6
* the clamps INT_MAX, INT_MIN (signed 20 bits, u LSB) and U_MAX, U_MIN
  (unsigned 18 bits, u LSB) unchanged

The scaler recomputes the active set whenever the active phase count
changes, and the effective set in use changes at the next boundary after the
result is ready: a phase count or a swap request first seen in cycle C is
used by boundaries from cycle C+9, and ``comp_swap_ready`` rises in C+9. A
further change in cycles C+1 to C+8 restarts the computation. A phase-count
change never changes the compensator's state.

Compensator arithmetic (lvr_comp)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compensator is the parallel form
``C(z) = Kp + Ki / (1 - z^-1) + Kd (1 - z^-1) / (1 - p z^-1)``.
Its state per rail is the integrator I (signed 40 bits), the derivative
state D (signed 35 bits), the previous error e_prev, the clamp flags of
the previous output, and the DAC code d_prev of the previous run sample. I,
D and the sums are in accumulator units of 2^-12 u LSB. For sample n with
calibrated error ``efe_err``, injection ``inj`` (the rail's slice of
``tel_inj`` in the boundary cycle, signed 18 bits), DAC code d and effective
set (Kp', Ki', Kd', p', limits):

0. ``e = sat_18(efe_err + inj)`` is the context error, used by every step
   below and kept as the next e_prev. With ``inj = 0`` it is ``efe_err``.
1. ``dlt = sat_18(e - e_prev)``. A saturated difference, or a saturated sum
   in step 0, raises EFE_SAT (``comp_dsat`` pulses in the cycle after the
   boundary). Only run samples raise it.
2. ``A = p' * D[16:0]`` (unsigned product)
3. ``Dp = (A >>> 17) + p' * D[34:17]`` (D[34:17] signed), which equals
   floor(p' * D / 2^17)
4. ``D_new = sat_35(Dp + Kd' * dlt)``
5. ``q = Ki' * e``. The integrator starts from ``I0``, which is the preset
   of the applied mode (see Preset below) when the sample is the first run
   sample after a start, its conduction mode differs from the previous run
   sample's, it leaves diode emulation, or it ends a ramp in discontinuous
   mode (see Ramp-end preset below), and otherwise ``I + F`` with the slew
   feed-forward F (see Slew feed-forward below). A pending hand-back fill replaces both except
   the start preset (see Hand-back fill below). The integrator holds
   (``I_c = I0``) when the hold input is set, or the previous output was
   clamped high and ``q > 0``, or it was clamped low and ``q < 0``, or
   ``pwm_capped`` of the rail was set in the boundary cycle and ``q > 0``.
   Otherwise ``I_c = sat_40(I0 + q)``. After a preset or a fill the clamp
   flags of the previous output count as clear.
6. ``I_hi = min(INT_MAX, u_hi) * 4096`` with ``u_hi`` of step 9, and
   ``I_new = min(max(I_c, INT_MIN * 4096), I_hi)``. When the limits cross,
   I_new is I_hi.
7. ``PD = sat_40(Kp' * e + D_new)`` and ``Y = sat_40(PD + I_new)``
8. ``u_raw = (Y + 2048) >>> 12``
9. ``u_hi = min(U_MAX, ceiling)``, with ``ceiling`` from lvr_ff for the
   rail, and ``u = min(max(u_raw, U_MIN), u_hi)``; the clamp flags are
   ``u_raw > u_hi`` and ``u_raw < U_MIN`` (when U_MIN > u_hi, u = u_hi)
10. The state becomes ``e_prev = e``, ``D = D_new``, ``I = I_new``,
    ``d_prev = d``, and the clamp flags.

The MAC is an 18x18 signed multiplier with a 40-bit accumulator, shared by
the rails. The five passes of a sample issue on consecutive cycles in the
order p x D low, p x D high, Kd x dlt, Ki x e, Kp x e.

**Start.** The compensator runs a rail while ``prot_run`` is high and
``ref_prebias`` is low. While it does not run, I, D, e_prev and the clamp
flags stay cleared. When it starts (on enable, hiccup, retry or the end of
pre-bias) it waits for a fresh sample: a sample whose ``efe_valid`` came
before the start is not run, and the first sample after the start uses
``e_prev = e`` (so ``dlt = 0``). A sample runs only when the rail runs from
its ``efe_valid`` through its boundary. A window already in flight when the
rail stops finishes with the state it started from, and the next run starts
from cleared state.

**Conduction mode.** A rail in diode emulation whose phase current falls
below the critical current conducts discontinuously. The gain from command
to output then falls with the load, and the command that holds the output
is much shorter than in continuous conduction (at 12 V to 0.8 V, 500 kHz,
150 nH and 1 A per phase with synchronous diode emulation, 60 ns against
133 ns). So every sample runs in
one of two modes, taken in the boundary cycle:

* **discontinuous** when DE_EN is set (the committed PWM_CTRL bit 0, from
  ``reg_cfg_pwm``), the rail's diode-emulation request
  ``ref_de | (DE_EN & ~ref_down)`` is set and ``dcm_light`` of the rail is
  set (see Light-load detection below),
* **continuous** otherwise. A down-slew and soft-stop (``ref_down``) are
  continuous whatever the current, because lvr_pwm then forces conduction,
  and so is a rail with DE_EN clear, its soft-start in diode emulation
  included, so a rail at the reset value of PWM_CTRL runs the phase-count
  set only.

The sample's effective set is the bank's discontinuous set (KP_DCM, KI_DCM,
KD_DCM used as written, without the gain table) in discontinuous mode, and
the scaled set of Effective coefficients above otherwise. The bank is
chosen as usual, so a sample never mixes two banks or two sets. The pole
and the clamps are the bank's in both modes. ``comp_dcm`` (RAIL_STATUS[16])
shows the mode of the rail's last run sample and is clear while the rail
does not run.

**Preset.** A start from a cleared integrator asks for almost no on-time,
which is wrong whenever the output is already up, and an integrator that
settled in one mode holds the wrong command for the other. So the first run
sample after a start, the first run sample whose mode differs from the
previous run sample's, and the first run sample whose diode-emulation
request is clear when the previous run sample's was set, start from the
preset of their own mode:

* continuous, first run sample after a start: ``IP = d * 16777``, where d
  is the rail's DAC code (``ref_dac``) in the boundary cycle and 16777 is
  4.096 x 4096 rounded, the number of accumulator units in one 0.25 mV DAC
  step,
* continuous, any other preset: ``IP = d * 16777 + (dcm_drop_u << 12)``,
  with the rail's ``dcm_drop_u`` in the boundary cycle (see Path drop
  below),
* discontinuous: ``IP = dcm_u << 12``, with the rail's ``dcm_u`` in the
  boundary cycle (see Discontinuous command below).

In continuous conduction the command for a load is the reference plus the
drop that the load makes across the path of the phases, so a rail that
leaves diode emulation at 150 A on the small board (0.25 mOhm for six
phases) needs 37.5 mV more than the reference. The start preset leaves the
drop out because a start begins from a discharged output or a pre-bias
with no current.

A start into diode emulation at no load therefore starts from the
discontinuous command, which is zero at zero current, and lvr_pwm delivers
it by pulse skipping. The preset on leaving diode emulation matters in
continuous mode. Soft-start and diode emulation get no slew feed-forward
(below), so the integrator follows the ramp with a lag, and the end of
soft-start or a down-slew that forces conduction starts from the
reference's command instead. The preset replaces only I. D and e_prev follow their
usual rules, and the integrator clamps of step 6 apply to the preset value
as to any other. For example, a down-slew that starts at 2% load in
discontinuous mode switches to continuous mode on its first sample with
``ref_down`` set and starts from ``d * 16777``, and at the end of the
down-slew hold the rail returns to the discontinuous preset for the new
output.

**Ramp-end preset.** In discontinuous conduction nothing but the load
discharges the output. While the reference ramps, the integrator builds up
the command for the ramp's charging current (C x SR, 2.3 A for 1.5 mF at
the reset soft-start slew), and when the ramp stops that charge would go
into the output as overshoot (50 mV at no load on the small board). So the
end of every ramp presets the integrator to the discontinuous command for
the rail's load estimate, ``dcm_load_u`` (see Discontinuous command below).
lvr_ref pulses ``ref_ramp_end`` of the rail for one cycle at the end of
soft-start, at the end of an up-slew and at the end of the down-slew hold
(see the reference generator). A pulse in cycle C makes the end of a ramp
pending, and the first run sample of the rail whose boundary comes after C
takes it. A pulse in the boundary cycle itself is left for the next sample,
and a rail that does not run in some cycle drops it. The sample that takes
it presets from ``I0 = dcm_load_u << 12`` when all of these hold:

* its mode is discontinuous,
* it is not the first run sample after a start,
* no hand-back fill is pending for it.

Otherwise the pending end is dropped and the sample follows the usual
rules. A rail in continuous mode keeps its integrator, because there the
charging current only adds its drop across the path resistance to the
command. When the end of the down-slew hold also switches the rail to
discontinuous mode, the sample takes ``dcm_load_u`` rather than ``dcm_u``.
The preset counts as a preset on a change of mode for everything else: F
is not added, the clamps of step 6 apply, the clamp flags count as clear
and the output record carries it (see Output). For example, with a load
estimate of zero at the end of a soft-start to 0.75 V, the sample starts
from a command of zero instead of the 0.41 V of command that the ramp left
in the integrator.

**Slew feed-forward.** A loop with one integrator follows a ramp of the
reference with a constant lag, which is tens of millivolts at ordinary slew
rates with the committed coefficients. So we add the reference's own motion
to the integrator in the units of the preset. For a run sample without a
preset:

* ``F = (d - d_prev) * 16777`` when the sample's diode-emulation request
  (above) is clear,
* ``F = 0`` when it is set.

F is exact (at most 28 bits), and ``I + F`` cannot overflow because I is
within its clamps. d_prev is the DAC code in the boundary cycle of the
rail's previous run sample, whatever its request was. Because F follows the
DAC code, it covers every way the code moves while the rail switches in
forced continuous conduction: slews in REG, soft-stop, margin and trim
changes, and the hysteresis steps of the DAC rounding. Soft-start and
light-load diode emulation get no feed-forward. In discontinuous mode the
command does not follow the reference in proportion (it grows with the
square root of the output voltage's share), so the discontinuous set's
feed-forward is zero and its integrator follows the ramp, and the preset on
a change of mode takes the place of the motion in between. A sample that holds the integrator
(``nlt_hold`` or a clamp flag) still adds F, since ``I_c = I0``. When the
DAC code does not move, F is zero and nothing changes. For example, a
down-slew at 10 mV/us moves the DAC code by 1.6 codes per sample on
average, so each sample takes about 27,000 accumulator units (6.6 u LSB)
off I.

**Hand-back fill.** When lvr_nlt ends a transient event it hands the rail
back with the command that the load after the step needs, so the integrator
does not have to wind up from the command it held through the event. A
pulse of ``nlt_fill[r]`` in cycle C makes the hand-back command of the
applied mode the rail's pending fill: ``dcm_u`` of the rail when
``comp_dcm[r]`` is set in cycle C, and ``nlt_fill_u[r*18 +: 18]`` (u LSB)
otherwise. lvr_top selects it once (``hand_fill_u``) and passes the same
value to lvr_comp and to the command filter of lvr_ff. A later pulse
replaces the value. The first run sample of the rail whose boundary comes
after C takes it and starts from ``I0 = fill << 12``, in place of a preset
on a change of mode or ``I + F``. F is not added to a fill, and the clamps
of step 6 apply to it as to a preset. A pulse in the boundary cycle itself
is left for the next sample.

A start wins over a fill. The first run sample after a start presets from
its DAC code, and a rail that does not run (``prot_run`` low or
``ref_prebias`` high) in some cycle drops its pending fill in that cycle.
Everything else about the fill sample follows the usual rules: it sets
d_prev to its DAC code and its mode becomes the previous mode of the next
sample, so a fill never leaves a preset behind. lvr_nlt keeps ``nlt_hold`` low
in the pulse cycle. If a new event raises the hold again before the
boundary, the sample holds at the fill value (``I_c = I0``). For example, a
fill of 13107 (0.8 V of command) gives ``I0 = 53,686,272``, and with
``e = 0`` and a zero derivative state the sample's u is 13107.

**Anti-windup.** Step 5 stops integration in the direction of a clamped
output, and step 6 keeps the integrator itself at or below the output's
upper clamp. The second part matters when the ceiling falls under the
integrator (Vin sagging towards the duty limit): the integration that went
on before the clamp, while the output sagged, would otherwise be kept frozen
above the ceiling and released as overshoot when Vin returns. The limit for
the release is that the output never overshoots its setpoint by more than
it does for an unclamped reference step of the same size (from the output
in the clamp to the setpoint) at the same load.

**Output.** Every boundary produces exactly one output record (rail, u,
flags, run) 11 cycles after the boundary. For a sample that the compensator
does not run, u is 0 and the record's run bit is 0, and the record still
carries the commit and swap flags. The record's start bit (``comp_start``)
is set for the first run sample after a start, and then ``comp_preset``
carries the preset's command ``(IP + 2048) >> 12`` in u LSB (for example
19661 at d = 4800, 1.2 V, in continuous mode, and ``dcm_u`` in
discontinuous mode). The fill bit (``comp_fill``) is set for a run sample
that presets on a change of mode, on leaving diode emulation or at the end
of a ramp without a hand-back fill, and then
``comp_preset`` carries that preset's command the same way. Otherwise
``comp_preset`` is 0. lvr_ff fills its command filter with ``comp_preset``
on a start or fill record, so every start, change of mode and hand-back
fills the filter with the same command that the integrator starts from.

**Light-load detection (lvr_comp_dcm).** Each rail keeps a filtered total
current ``F_i`` (24 bits, 8 fraction bits). Its input is the estimated
total ``isn_est_total``, which follows the pins in every cycle, rather
than the sampled total, whose entry for a phase that skips keeps that
phase's last sample (after a ramp in diode emulation, the ramp's charging
current). In diode emulation the estimated total is a sum of current
triangles, so it is first averaged with its sign. With ``y`` the rail's
``isn_est_total`` in a boundary cycle and ``E`` a signed 28-bit average (8
fraction bits, 0 after reset), each boundary of the rail sets
``E <= E + (((y << 8) - E) >>> 4)``, a time constant of 16 samples. In the
same boundary cycle, with ``i = min(max(E >>> 8, 0), 65535)`` (3.90625 mA
LSB, E before that boundary's update) and ``x = (i << 8) - F_i``,
``F_i <= F_i + (x >>> 2)`` when x is positive or zero and
``F_i <= F_i + (x >>> 6)`` when it is negative. The filter follows
a rising current with a time constant of 4 samples (0.16 us) and a falling
one with 64 samples (2.56 us), so a rail that takes load, at a start for
example, leaves discontinuous mode before the discontinuous set can ring in
continuous conduction, and a rail enters it only after the current has
stayed low. One engine visits the rails in turn
(rail 0, 1, 0, ...) and takes each visit's operands in its first cycle:

* ``I = F_i >> 8``, the rail's filtered total current
* ``n = max(phm_count, 1)``
* ``l``, PH_IND of the lowest-numbered phase mapped to the rail (nH)
* ``v``, the rail's Vin code (``ff_vin``), ``d`` its DAC code, ``VF`` the
  committed ISN_CTRL VF (0.25 mV), ``P`` the rail's ``ff_period``, the
  committed PWM_PERIOD limited to 200 to 1333 as lvr_pwm takes it, which
  lvr_ff took with the scale S at the rail's latest commit record
* ``t = max(t_rec, M)``, with ``t_rec`` the on-time of the rail's last
  on-time record (``ff_ton``, 0 for a record that does not run) and ``M``
  the PWM_MIN_ON that lvr_pwm took at the rail's latest commit record (128
  after reset), with lvr_pwm's floor of 32, times 16, both in 1/512 cycle
* ``S``, the scale that lvr_ff applies to the rail's records now

With ``a1 = 20 v + VF`` and ``a2 = 20 v - d`` (both in 0.25 mV), the
per-phase current is below half the ripple of the on-time t, the ripple
that phase overcurrent predicts, exactly when ``6400 l I < n a2 t``. With
``W = 6400 l I`` and ``H = n a2 t`` the visit sets the rail's
``dcm_light``:

* to 0 when ``a2 <= 0``,
* to 1 when ``I = 0`` or ``2 W < H`` (below 1/2 of half the ripple),
* to 0 when ``t_rec >= M`` and ``16 W > 13 H`` (above 13/16 of it),
* to 0 when ``t_rec < M`` and ``W > 2 H`` (above the whole ripple of a
  minimum pulse),
* and leaves it otherwise.

The band is wide enough for the mode's own effect on t. In discontinuous
conduction the current is ``sqrt(I / Ic)`` of half the ripple, where Ic is
the critical current, and in continuous conduction it is ``I / Ic`` of it.
A rail therefore enters at 0.5 Ic and leaves at 0.66 Ic, and neither
change of on-time crosses the other threshold. We keep the discontinuous
set below 0.66 Ic because near the boundary the stage's gain approaches the
continuous one, and the discontinuous set, which is about ten times
stronger, would leave the loop with too little margin there (on the
harness boards Ic is about 9% of full load at 0.75 V, and the discontinuous
sets are designed for 1 to 5%).

Below the minimum on-time lvr_pwm delivers minimum pulses, so the compare
takes the ripple of a minimum pulse there. The command's own ripple falls
towards zero with the command and would throw a rail at no load out of the
mode. For example, on the small board at no load an on-time of 164 (0.8
ns) has a half ripple of 0.03 A per phase, whereas the 10 ns minimum pulse
has a half ripple of 0.375 A. While pulses skip, the rail leaves only above
the whole ripple of a minimum pulse (0.75 A a phase there). No phase in
discontinuous conduction carries half of that on average, and the average
of a few skipping pulses is the noisiest input the filter gets. A heavy
load below the minimum on-time, at the start of a soft-start into 100%
load for example, carries far more and is continuous, as the stage is.

The filter restarts at the end of a ramp. In the cycle after a pulse of
the rail's ``ref_ramp_end`` it holds ``F_i = L << 8``, with the rail's load
estimate L (see Discontinuous command below), and a boundary in the pulse
cycle does not step it. The total still carries the ramp's charging current
then, and with it the rail would leave discontinuous mode right after the
ramp-end preset and take the charging command back on its return.

**Discontinuous command.** The same visit computes the command that a buck
in discontinuous conduction needs for the current I, with the freewheel
drop VF (the body diode's forward voltage, or 0 with synchronous diode
emulation). The averaged model gives the on-time
``t_on^2 = 2 L (I / n) T (Vout + VF) / ((Vin + VF) (Vin - Vout))``, and in
the block's units:

* ``N = 25 l I P (d + VF)`` and ``D = n a1 a2``
* ``Z = min(floor(N * 2^17 / D), 2^40 - 1)``, the on-time squared in
  (1/512 cycle)^2
* ``T = floor(sqrt(Z))``
* ``dcm_u = 0`` when ``a2 <= 0`` or ``S = 0``, ``2^18 - 1`` when
  ``T >= S``, and ``floor(T * 2^18 / S)`` otherwise

dcm_u is the command that lvr_ff turns into the on-time T (it is exact up
to the floor, so ``(dcm_u * S) >>> 18`` is T or one below). The engine uses
shift-add products, restoring division and a digit-by-digit square root, so
every step is exact. T is within one 1/512-cycle LSB below the model's
on-time for the codes it is given, and dcm_u within one u LSB below the
command for T. The codes themselves limit the accuracy: the 5 mV Vin code,
the 3.9 mA current LSB and the filter's lag.

After storing dcm_u the visit makes a second pass through the same
datapath with I replaced by the rail's load estimate L and stores the
result as ``dcm_load_u``, with the same N, D and saturation rules. L is
the rail's averaged load estimate. lvr_top connects the transient block's
load estimate ``nlt_load_est`` to ``load_est`` with its ``nlt_load_valid``.
That estimate is the estimated total less C x dVout/dt from NLT_COUT and
the output's own slope, updated 6 cycles after each of the rail's samples
(see the transient response), so at the end of a ramp it holds the load
without the ramp's charging current. That holds only when NLT_COUT is the
board's output capacitance. For example, a 6 mF rail left at the reset
value of 1.5 mF keeps three quarters of its charging current in L (7 A of
9.4 A at the reset soft-start slew). In diode emulation a single value is
the instantaneous sum of a few current triangles and lies several amperes
either side of the load, so each rail averages it. With ``x`` the signed
20-bit ``load_est`` and ``A`` a signed 28-bit average (8 fraction bits, 0
after reset), each pulse of the rail's ``load_valid`` sets
``A <= A + (((x << 8) - A) >>> 7)``, a time constant of 128 samples (5.1
us). From the next cycle ``L = min(max(A >>> 8, 0), 65535)``. The sign is
kept through the average because the charging term makes most single
values of a ramp in diode emulation negative. The second
pass keeps D, a1, a2, the validity of the first pass and its operands.
A visit takes at most 295 cycles (0.74 us), so each rail's values are at
most 0.74 us old on the small build and 1.48 us on the large build.
For example, at v = 2400 (12 V), d = 3200 (0.8 V), VF = 0, P = 400, l =
150, n = 6 and I = 768 (3 A), ``Z = 37,449,142`` and ``T = 6119``
(29.9 ns).

**Path drop.** lvr_comp_dcm also keeps, for each rail, the drop of the
averaged load L (see Discontinuous command) across one phase's path
divided by the active count, in u LSB:
``dcm_drop_u = (L * RPATH * RECIP[n] + 2^31) >> 32``, exact, with RPATH
the committed NLT_RPATH, n = max(phm_count, 1) and RECIP the phase
manager's reciprocal table, which is the transient block's hand-back drop
for a load that is not negative. It is computed every cycle in a
six-cycle pipeline from the values of cycle C - 6 (L, RPATH and n of cycle
C - 6, where L is itself one cycle behind its average) and is 0 after
reset. For example, L = 38400 (150 A), RPATH = 0x1893 (1.5 mOhm) and n = 6
give ``RPATH * RECIP[6] = 6291 * 10923 = 68,716,593`` and a drop of 614
(37.5 mV).

**Overrun.** A second calibrated sample for a rail that arrives while the
first still waits for its window replaces the first and raises the rail's
COMP_OVERRUN event and count (``comp_overrun`` pulses in the cycle after
the replacing sample arrives).

Feed-forward (lvr_ff)
~~~~~~~~~~~~~~~~~~~~~

The on-time command is ``t_on = usat_20((u_f * S) >>> 18)``, one multiply
per sample, where S is the rail's scale in effect when the record reaches
lvr_ff and ``u_f`` is the record's filtered command (see Command filter
below). The record's flags and run bit pass through unchanged, and the
latency from the comp record to the on-time record is 3 cycles.

The scale is ``S = usat_24((P * R * 25) >>> 14)``, which is 512 P / Vin in
units of 2^-18 t_on LSB per u LSB. P is the committed PWM_PERIOD limited to
200 to 1333, the period that lvr_pwm takes from it, so a command is always
scaled for the period its phases run. For example, a committed PWM_PERIOD
of 2000 gives P = 1333. R is FF_RECIP when FF_CTRL.ENABLE is 0,
and otherwise the reciprocal of the rail's latest Vin code, computed as
follows:

* ``v' = max(v, 256)``; ``n`` is the number of leading zeros of ``v'`` in 12
  bits (0 to 3) and ``m = v' << n``, so 2048 <= m <= 4095
* ``y0 = SEED[m[10:5]]`` with ``SEED[i] = round(2^30 / (2048 + 32 i + 16))``
* ``y1 = (y0 * (2^31 - m * y0)) >> 30``
* ``R = y1 << n``

**Error bound.** For every code, ``(1 - 2^-14) * 2^30 / v' <= R <= 2^30 /
v'``: the reciprocal is never above the exact value and at most 61 ppm below
it. The bound is reached at v' = 256.

**Command filter.** lvr_ff first replaces the u of each record by the
rounded mean of the rail's last L commands, L = 2^k with k =
min(FF_CTRL.FILT, 4), so L is 1, 2, 4, 8 or 16 (reset 16). For a record
of rail r:

* A record whose run bit is 0 gets ``u_f = 0`` and leaves the history
  alone.
* A run record without a fill (below) gets
  ``u_f = (u + h1 + ... + h(L-1) + (L >> 1)) >> k``, with h1 the u of the
  rail's previous run record, h2 the one before, and so on. For L = 1 this
  is ``u_f = u``, a bypass.
* A run record with a fill value V gets
  ``u_f = (u + (L - 1) * V + (L >> 1)) >> k``, as if the rail's L - 1
  previous run records had all carried V.

In both run cases the record's u then becomes h1, and the other entries
move down. A fill makes every older entry V. The fill value of a run record
is, in this order of priority:

1. the preset command ``comp_preset`` when the record has ``comp_start`` or
   ``comp_fill`` set, so after every start (enable, hiccup, retry, end of
   pre-bias) the
   filter holds the command of the integrator preset and never the records
   before the start or records that did not run;
2. the value of a pending fill from the fill port (below);
3. the record's own u, when a commit record (this one or an earlier one)
   has changed the rail's length to a different value since the rail's
   previous run record. That record's ``u_f`` then equals its u, and the
   new length starts from a full history.

Every fill clears the rail's pending fills. The length is a committed value
like the period and the enable, so it changes exactly with the record that
carries the commit flag (run or not). At reset the history holds zeros and
the first run record of a rail, which is always a start record, fills it.

The **fill port** (``nlt_fill``, ``nlt_fill_u``) is driven by lvr_nlt at
the hand-back of a transient event and after a fast add outside an event,
with the same pulse that presets lvr_comp's integrator. A pulse of ``nlt_fill[r]`` in cycle C makes
``nlt_fill_u[r*18 +: 18]`` the pending fill of rail r. A later pulse
replaces the value. The first run record of rail r that reaches lvr_ff
after cycle C takes it. A record in cycle C itself does not.

The filter's output is visible as ``ff_filt_u``, combinationally in the
cycle of ``comp_valid``, so the filter adds no latency. It needs the records
of one rail at least two cycles apart, and lvr_comp sends them at least 12
apart. Its group delay is
(L - 1)/2 sample periods, 7.5 sample periods (300 ns) at the reset length,
and the committed coefficients are designed with it.

We need the filter because a phase latches one command per period. The
proportional and derivative terms answer a one-code change of the error
with a kick that lasts one sample, and a phase either takes that kick for
its whole period or misses it, depending on where the kick falls against
its period start. When the output ripple makes the code toggle between two
values in step with the rail's period starts, the kicks that the phases miss
leave a steady offset on the applied on-time (up to 30 t_on LSB on the
large build's rail 1 at 0.75 V and 10% load, about three ADC codes). That
offset holds the output on a code boundary until the integrator overcomes
it, and the output then jumps by about 1 mV, which is a slow limit cycle.
Averaged over 16 samples (256 cycles) a kick is seen by every period start
of the rail that falls in the window, so the applied mean follows the mean
of u. For example, with L = 4, a history of 100, 100, 100 and a new u of
104, ``u_f = (104 + 300 + 2) >> 2 = 101``.

S is recomputed after every Vin sample for the rail and after every change
of the committed period, enable or reciprocal. A new Vin sample takes effect
for records that reach lvr_ff at least 16 cycles after its ``vadc_valid``;
a record within 16 cycles may use the old or the new value. A commit's new
period, enable, reciprocal and filter length take effect exactly with the
flagged record.

The **duty ceiling** sent to lvr_comp is
``ceiling = usat_18((v * DMAX * 5243) >>> 16)``, the largest u that the PWM's
maximum duty lets through at the measured Vin (DMAX is PWM_MAX_DUTY). It is
zero until the first Vin sample, so a rail cannot switch before Vin is
known. The ceiling uses the committed PWM_MAX_DUTY as soon as it is
committed, and follows a Vin sample within 9 cycles of its ``vadc_valid``
and a change of the committed DMAX within 9 cycles of the change. One
multiplier computes both scales and the ceiling of every rail in turn, one
of them per cycle, and it forms the ceiling as
``(v * (DMAX * 5243)) >> 16``, which is the same number.
Before the first Vin sample of a rail, R is zero.

**Load line.** The load line lowers a rail's reference in proportion to its
output current (adaptive voltage positioning), so the output sits low at
heavy load and has room to rise on a load release. lvr_ff filters the rail
total from lvr_isn and multiplies it by the committed resistance R_LL
(LL_CTRL, 2^-16 x 4 mOhm per LSB) into ``ff_droop``, which lvr_ref
subtracts from its DAC value before the rounding with hysteresis (see the
reference generator). R_LL = 0, the reset value, gives a droop of exactly
zero.

The filter state ``a`` of rail r is a signed 36-bit value, the current in
units of 2^-16 of the current LSB (3.90625 mA), 0 after reset. With
``k = LL_CTRL.FILT`` and x the rail's ``isn_total``:

* in the cycle after each pulse of ``isn_total_valid[r]``, when x shows the
  new total, ``a = a + (((x << 16) - a) >>> k)``, which is exact,
* while the rail's latest compensator record did not run (its run bit was
  0), ``a`` is held at zero from the cycle after that record, and totals
  are not taken, so the load line starts from zero at every start and
  gives no droop while the rail is off,
* ``I_ll = (a + 2^15) >>> 16``. We round here because the filter settles
  onto a steady total exactly when it comes from above but up to
  2^k - 1 units below it when it comes from below.

The droop is ``max(0, (I_ll * R_LL + 2^15) >>> 16)``, limited to 131071,
in 1/16 DAC LSB (15.625 uV). For example, 313.7 A (x = 80307) at R_LL =
1638 (0.1 mOhm) gives 2007, 31.36 mV. One shift-add multiplier serves the
rails in turn. It takes a snapshot of I_ll and R_LL of rail 0 in the first
cycle after reset and of the next rail every 18 cycles after that, in rail
order, and writes that rail's ``ff_droop`` 17 cycles after its snapshot,
visible from the cycle after. So a change of the filter reaches
``ff_droop`` within 18 (R + 1) cycles (36 on the small build, 54 on the
large build). R_LL and FILT are committed values of lvr_ff, taken
with the record that carries the commit flag like the period and the filter
length. A shift of k gives the filter a time constant of about 2^k total
updates; with the reset value 4 and six phases at 1 MHz that is about 2.7
us.

PWM and the pulse guard (lvr_pwm)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/pwm.rst

Phase manager (lvr_phm)
~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/phm.rst

Nonlinear transient response (lvr_nlt)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/nlt.rst

Reference generator (lvr_ref)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/ref.rst

Protection and rail sequencing (lvr_prot)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/prot.rst

Current sense (lvr_isn)
~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/isn.rst

Current balance (lvr_bal)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/bal.rst

Telemetry and loop identification (lvr_tel)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: spec/tel.rst

Latency budget
~~~~~~~~~~~~~~

======================================================  =====================
path                                                    cycles
======================================================  =====================
``eadc_valid`` to calibrated sample at lvr_comp         3
wait for the MAC window                                 1 to 5
boundary to compensator output record                   11
compensator record to on-time record                    3
total, ``eadc_valid`` to on-time command                at most 24 (22 used)
offending sample to pins off or low                     at most 8, plus the
                                                        minimum on-time
======================================================  =====================

An assertion in the lvr_comp checker enforces the 24-cycle bound for every
sample of both rails.

Transient response, phase count and load line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three mechanisms work beside the linear loop of a rail, and all three are
off at reset. lvr_nlt watches every calibrated error sample. On an
undershoot it raises ``nlt_overlap``, which lets every active phase of the
rail fire at once within its guard and its cap (``isn_cap``), and it pulses
``nlt_fast_add``, which makes lvr_phm activate every enabled phase of the
rail in the next cycle with no ramp-in. On an overshoot it raises
``nlt_blank`` instead, and no phase of the rail rises until the blank ends.
Through an event of either kind ``nlt_hold`` holds lvr_comp's integrator
and lvr_bal's trims. An event that ends normally pulses ``nlt_fill`` with
the hand-back command in ``nlt_fill_u``. lvr_comp presets its integrator
from it and lvr_ff fills its command filter with it, so the loop resumes
from the command the new load needs rather than from the one it had before
the step. A fast add of lvr_phm outside an event gets the same fill with
the command for the new phase count, because every joining phase takes the
rail's on-time, which carries the path drop of the phases that ran before
(see the transient response's specification). The hand-back command is
the one for the rail's load estimate, the total of per-phase current
estimates less the output capacitor's current. That current comes from the
capacitance and C x ESR in NLT_COUT, the output's own slope and the slope
of the total, which shows in the output as the ESR drop. lvr_nlt also
drives that estimate on
``nlt_load_est`` (current LSB) with ``nlt_load_valid`` after every sample
of the rail, for the ramp-end preset in diode emulation.

Protection always wins. When ``prot_run`` falls or ``prot_shutdown`` or
``prot_hold_low`` rises, an event ends in that cycle without a fill, and
lvr_pwm's shutdown and hold-low rules act as they would without lvr_nlt.
An event never starts while the rail is not ON, holds a pre-bias or is in
soft-start. It can start during a commanded slew, because the detector
reads the output's own slope and a slew alone does not meet its tests.

The automatic phase count adds and sheds one phase at a time from the
filtered rail total, and a fast add overrides it. lvr_pwm keeps the
periods of an enabled phase running while it is shed (``phm_track``), so a
fast add only changes which phases may switch. The load line lowers the
rail's target by ``ff_droop``, which lvr_ff computes from the filtered
total, and lvr_ref subtracts it before its rounding with hysteresis, so the
DAC code moves as it would for a trim.

Register map
------------

.. include:: spec/registers.rst

Collisions and error cases
--------------------------

==========================================================  ===================
case                                                        outcome
==========================================================  ===================
COMMIT written in the access phase of boundary cycle B      applies at the next
                                                            boundary
shadow register written in cycle B while a commit applies   the commit copies
                                                            the old value
swap requested in cycle B                                   not taken at B
write to the active bank, or to either bank with a swap     PSLVERR, no effect
pending
write to PHASE_MAP while any rail is enabled or its         PSLVERR, no effect
sequencer is not OFF
write to PHASE_MAP in a one-rail build                      PSLVERR (read-only)
write with a strobe low                                     PSLVERR, no effect
write to a read-only register                               PSLVERR, no effect
access to an unmapped address                               PSLVERR, read data
                                                            zero, no effect
W1C of a status bit in the cycle a new event sets it        set wins, the new
                                                            event is captured
second commit armed while one is pending                    no effect
second swap requested while one is pending                  no effect
error sample for a rail still waiting for its window        replaces it,
                                                            COMP_OVERRUN
converter sample with an out-of-range channel               dropped, CVT_STATUS
                                                            bit and drop count
two fault classes of one rail in one cycle                  both recorded, both
                                                            in FIRST_FAULT, the
                                                            overvoltage action
                                                            runs if OV is one
transfer to a telemetry window address that lvr_tel does    PSLVERR, read data
not map                                                     zero, no effect
write to a telemetry register that lvr_tel marks            PSLVERR, no write
read-only                                                   strobe
PH_ISN_CAL written while the phase's samples flow           a sample uses the
                                                            word of the cycle it
                                                            enters lvr_isn
write to NLT_STATUS, or access to offsets 0x28 to 0x3F of   PSLVERR, read data
a transient block                                           zero, no effect
access to 0x340 to 0x37F in the small build                 PSLVERR, read data
                                                            zero, no effect
NLT_EVENT cleared in the cycle an event starts              set wins, the event
                                                            count restarts at
                                                            one
transient event running when protection shuts the rail      the event ends at
down or holds it low                                        once without a fill,
                                                            protection acts
fast add in the cycle of an ordinary add or shed            the fast add wins,
                                                            every enabled phase
                                                            is active next cycle
commit applied between a fault's read cycle and the rail's   the fault keeps the
exit from SHUTDOWN, or during an overvoltage hold           response and retry
                                                            count of its read
                                                            cycle
commit of NLT, LL or PHM fields while an event runs         applies at the
                                                            boundary as any
                                                            commit; lvr_nlt and
                                                            lvr_phm state what
                                                            the event does
==========================================================  ===================

Invariants
----------

The design rests on three invariants. Each has a checker in the RTL's bound
assertions and an independent check in the testbench.

1. **Resolution.** The dithered PWM resolution referred through Vin is finer
   than the error ADC's 0.5 mV LSB. At 2 MHz (200 cycles) and 12 V, one
   t_on LSB in the sigma-delta average is 12 V / (200 x 512) = 117 uV.
   This holds for commands at or above the minimum on-time. Below it the
   rail skips pulses, and the skip pattern is the resolution (see Pulse
   skipping in the PWM section).
2. **One set per sample.** Every sample uses the effective coefficient set,
   clamps, feed-forward values and PWM limits of one committed generation
   and one bank.
3. **Pulse guard.** At the delay line's output no pulse is shorter than the
   minimum on-time, no gap between pulses is shorter than the minimum
   off-time, the on-time within each of a phase's own periods never exceeds
   the maximum duty times that period, and a phase with a latched fault or
   a rail that is shut down never starts a pulse.

Unit interfaces
---------------

.. include:: spec/units.rst
