All registers are 32 bits wide at word-aligned byte offsets. Bits not listed
read as zero and ignore writes. The access types are:

======  =======================================================================
type    meaning
======  =======================================================================
RO      read-only; a write is refused with PSLVERR
RW      read-write, takes effect at once
SH      shadowed read-write; reads return the shadow, the committed copy
        changes only at a commit (see Commit)
BK      coefficient bank storage; read-write unless the bank is locked
W1C     each bit is cleared by writing 1 to it; writing 0 has no effect
CMD     writing 1 to a bit starts an action; reads return zero
======  =======================================================================

An address that is not listed is unmapped. Rail blocks, rail transient
blocks and bank blocks exist for rails 0 to R-1, gain-table entries for 0 to N-1, and
phase blocks and phase configuration blocks for phases 0 to N-1. Every other
address in those ranges is unmapped. The telemetry windows are the exception
(see Telemetry windows), because lvr_tel decides which of their addresses
exist. The C header ``sw/lvr_regs.h`` carries the same map with every
register's reset value, access type and writable-bit mask, and flags that
mark shadowed registers, bank storage and registers whose value the hardware
changes (live). The testbench takes every reset value and access type from
it.

A write takes effect at the rising edge that ends its access phase. The read
data of a write access is zero. An access whose setup phase falls in reset is
decoded from the reset state, so one whose access phase completes in the
first cycle after reset reads reset values and writes normally. Writing 0 to
a CMD bit has no effect.

Global registers
~~~~~~~~~~~~~~~~

======  ============  ====  =========  ========================================
offset  name          type  reset      fields
======  ============  ====  =========  ========================================
0x000   ID            RO    4C565243   [31:0] block identifier "LVRC"
0x004   BUILD         RO    build      [3:0] version (1), [9:8] R, [20:16] N
0x008   IRQ_SUMMARY   RO    0          [r] rail r has an unmasked STATUS bit
                                       set, [8] an unmasked CVT_STATUS bit,
                                       [9] lvr_tel's interrupt request
0x010   PHASE_MAP     RW    0          [p] rail of phase p (large build);
                                       RO zero in a one-rail build
0x014   PHASE_EN      RW    all ones   [N-1:0] software enable per phase
0x018   TIMESTAMP     RO    0          [31:0] free-running cycle counter
0x020   CVT_STATUS    W1C   0          [0] error ADC, [1] current ADC, [2]
                                       Vin ADC, [3] temperature ADC: a sample
                                       with an out-of-range channel was dropped
0x024   CVT_IRQ_MASK  RW    0          [3:0] interrupt enables for CVT_STATUS
0x028   CVT_DROP0     RO    0          [15:0] error ADC drops, [31:16] current
                                       ADC drops (saturating)
0x02C   CVT_DROP1     RO    0          [15:0] Vin ADC drops, [31:16]
                                       temperature ADC drops (saturating)
======  ============  ====  =========  ========================================

Clearing a CVT_STATUS bit also clears its drop count. When a drop and the
clear meet in one cycle, the bit stays set and the count restarts at one.
BUILD reads 0x00060101 in the small build and 0x00100201 in the large
build. TIMESTAMP is zero in the first cycle after reset and counts every cycle. The
``irq`` output is registered, so it follows a change of an unmasked status bit
or mask one cycle later. IRQ_SUMMARY is not registered.

Rail registers
~~~~~~~~~~~~~~

Rail r's block is at 0x100 + 0x100 r. Offsets below are within the block.

=======  ============  ====  =========  ========================================
offset   name          type  reset      fields
=======  ============  ====  =========  ========================================
0x00     REF_SETPOINT  SH    0          [12:0] setpoint, DAC code
0x04     REF_SLEW      SH    0x100      [15:0] slew step per sample, 1/256 DAC
                                        LSB (0x100 is 6.25 mV/us)
0x08     REF_SS_SLEW   SH    0x40       [15:0] soft-start and soft-stop step,
                                        same units
0x0C     REF_MARGIN    SH    0          [9:0] margin high, [25:16] margin low,
                                        DAC LSB
0x10     REF_TRIM      SH    0x40000    [11:0] trim, signed, 1/16 DAC LSB;
                                        [19:16] DAC hysteresis, 1/16 DAC LSB
0x14     REF_CTRL      SH    0          [1:0] margin select: 0 none, 1 high,
                                        2 low
0x18     EFE_CAL       SH    0x4000000  [8:0] offset, signed code; [26:16] gain,
                                        Q1.10
0x1C     EFE_OUTLIER   SH    0          [8:0] threshold in codes (0 disables),
                                        [19:16] maximum replaced samples
0x20     FF_CTRL       SH    0x41       [0] feed-forward enable; [6:4]
                                        command filter length, log2 of the
                                        samples (0 to 4; 5 to 7 act as 4)
0x24     FF_RECIP      SH    0x6D3A0    [22:0] R used when disabled (12 V)
0x28     PWM_PERIOD    SH    400        [10:0] period in cycles, used limited
                                        to 200 to 1333
0x2C     PWM_MIN_ON    SH    128        [11:0] minimum on-time, 1/32 cycle
0x30     PWM_MIN_OFF   SH    128        [11:0] minimum off-time, 1/32 cycle
0x34     PWM_MAX_DUTY  SH    922        [9:0] maximum duty x 1024
0x38     PWM_CTRL      SH    0x40       [0] diode emulation at light load,
                                        [7:4] stale limit in sample periods
0x3C     PHM_CTRL      SH    0x1008     [7:0] offset step per period, cycles;
                                        [15:8] ramp-in length, periods
0x40     PROT_VOUT     SH    0x641464   [7:0] OV threshold, [15:8] OV release,
                                        [23:16] UV threshold; codes from the
                                        reference
0x44     PROT_OV_ABS   SH    6000       [12:0] absolute OV limit, DAC code
0x48     PROT_VIN      SH    0x7080640  [11:0] input UV threshold, [27:16]
                                        input UV release, Vin code
0x4C     PROT_LOF      SH    64         [15:0] loss-of-feedback time, cycles
0x50     PROT_RESP     SH    0          [2c+1:2c] response of class c: 0
                                        latch, 1 hiccup, 2 retry
0x54     PROT_RETRY    SH    0x30064    [15:0] restart wait, 1024 cycles;
                                        [23:16] retry count, taken with
                                        each fault's response
0x58     PROT_OT       SH    0x2A402F4  [9:0] OT threshold, [25:16] OT
                                        release, temperature code
0x5C     ISN_CTRL      SH    0x40960    [11:0] VF, freewheel drop, 0.25 mV
                                        (0x960 = 0.6 V body diode, 0 for
                                        synchronous diode emulation);
                                        [19:16] RETIRE, rail periods without
                                        a sample before a phase is retired
                                        (0 acts as 1)
0x60     ISN_TEMP      SH    0x1640000  [11:0] TC, 2^-16 per temperature
                                        code; [25:16] TREF, temperature code
                                        (0x164 = 25 C)
0x64     BAL_CTRL      SH    0x101001   [0] EN; [15:8] KP; [23:16] KI
0x68     BAL_LIMIT     SH    0x200      [11:0] trim clamp magnitude, 1/512
                                        cycle
0x6C     PROT_OC       SH    0x33C00    [14:0] phase overcurrent limit,
                                        current LSB (0x3C00 = 60 A); [19:16]
                                        consecutive events to a fault (0
                                        acts as 1)
0x70     PROT_TOC      SH    0x7FFFF    [19:0] total overcurrent limit,
                                        current LSB, unsigned
0x74     PROT_OV_HOLD  SH    100        [15:0] longest overvoltage hold, 1024
                                        cycles (0 is no limit)
0x78     PROT_SLEW     SH    0x100      [15:0] minimum board slew rate for
                                        the held voltage thresholds,
                                        REF_SLEW units (0x100 = 6.25 mV/us)
0x80     RAIL_CTRL     RW    0          [0] EN, rail enable
0x84     COMMIT        CMD   0          [0] arm a commit of the shadows
0x88     BANK_CTRL     CMD   0          [0] request a bank swap
0x8C     RAIL_STATUS   RO    0          see below
0x90     STATUS        W1C   0          [6:0] fault classes, [8] EFE_SAT, [9]
                                        EFE_OUTLIER, [10] COMP_OVERRUN, [11]
                                        STALE, [12] ISN_UNEXP, [13]
                                        ISN_OVERRUN, [14] ISN_TEMP, [15]
                                        NLT_EVENT, [16] PHM_FAST
0x94     IRQ_MASK      RW    0          [16:0] interrupt enables for STATUS
0x98     FIRST_FAULT   RO    0          [6:0] classes of the first faulting
                                        cycle
0x9C     REF_STATUS    RO    0          [12:0] DAC code now
0xA0     COUNTS        RO    0          [15:0] overruns, [31:16] outliers
                                        (saturating)
0xA4     RETRY_COUNT   RO    0          [7:0] restarts used since enable
0xA8     LOST          RO    0          [4c+3:4c] events of class c not
                                        captured (saturating)
0xAC     LAST_U        RO    0          [17:0] last compensator output u
0xB0     LAST_TON      RO    0          [19:0] last on-time command
0xB4     VIN           RO    0          [11:0] last Vin code
0xB8     ISN_TOTAL     RO    0          [19:0] rail total current, signed,
                                        current LSB; [28:24] phases in the
                                        total
0xC0+8c  CAP_VALUE     RO    0          class c capture: [15:0] value, [20:16]
                                        phase or sensor, [31] valid
0xC4+8c  CAP_TIME      RO    0          class c capture: TIMESTAMP of the event
=======  ============  ====  =========  ========================================

Fault classes c are 0 phase overcurrent, 1 total overcurrent, 2 output
overvoltage, 3 output undervoltage, 4 overtemperature, 5 input undervoltage,
6 loss of feedback.

RAIL_STATUS fields: [2:0] sequencer state (0 OFF, 1 SOFTSTART, 2 ON, 3
SOFTSTOP, 4 SHUTDOWN, 5 WAIT, 6 LATCHED), [5:3] reference state (0 IDLE, 1
PARK, 2 RAMP, 3 REG, 4 STOP, 5 HOLD), [6] pre-bias hold, [7] diode emulation
requested by the reference, [8] COMMIT_PENDING, [9] SWAP_PENDING, [10]
ACTIVE_BANK, [11] SWAP_READY, [12] u clamped high and [13] u clamped low,
which are the clamp flags of the rail's latest compensator record (0 for a
record that did not run), [14] switching permitted (sequencer running,
pre-bias clear and command not
stale), [15] on-time command stale, [16] DCM, the conduction mode that the
compensator applies to the rail is discontinuous (see the compensator's
light-load section).

STATUS[6:0] shows lvr_prot's fault class bits, and writing 1 to one of them
sends lvr_prot a clear for that class. The event bits [16:8] are kept in
lvr_reg and set as follows:

============  ================================================================
bit           set by
============  ================================================================
EFE_SAT       a calibrated sample of the rail with its saturation flag, or a
              saturated error difference in lvr_comp
EFE_OUTLIER   a replaced (outlier) sample of the rail; the outlier count
              increments too
COMP_OVERRUN  a compensator overrun of the rail; the overrun count increments
              too
STALE         the rail's on-time command becoming stale (rising edge)
ISN_UNEXP     a current sample for a phase of the rail that did not pulse
ISN_OVERRUN   a current sample of the rail that lvr_isn could not take
ISN_TEMP      a sample of the rail compensated with no valid temperature, or
              with one out of range
NLT_EVENT     the start of a transient event of the rail (overlap or blank);
              the event count in NLT_STATUS increments too
PHM_FAST      a fast add of every enabled phase of the rail
============  ================================================================

The three ISN events come from one-cycle pulses of lvr_isn, whose
specification says exactly when each one fires.

Clearing COMP_OVERRUN or EFE_OUTLIER in STATUS also clears its count in
COUNTS, and clearing NLT_EVENT clears the event count in NLT_STATUS. When an event meets the clear of its bit in one cycle, the bit stays
set and its count restarts at one. LAST_U holds the u of the rail's latest
compensator record with the run bit set, and LAST_TON the on-time of its
latest on-time record with the run bit set. BANK_CTRL.SWAP has no effect if a
swap is pending in the cycle of its access phase. Clearing a fault class bit clears that class's capture and LOST
count. FIRST_FAULT is loaded in the first cycle in which any class fires
while it is zero, and returns to zero when every fault class bit of STATUS
is clear.

Rail transient registers
~~~~~~~~~~~~~~~~~~~~~~~~

Rail r's transient block is at 0x300 + 0x40 r and holds the settings of the
nonlinear transient response (lvr_nlt), the load line (lvr_ff) and the
automatic phase count (lvr_phm). The small build has one rail, so only
0x300 to 0x327 are mapped there. Every setting is off at reset (NLT_CTRL.EN,
LL_CTRL.R and PHM_AUTO.EN are zero), so a rail behaves as in the previous
release until software turns them on.

=======  ============  ====  ==========  =======================================
offset   name          type  reset       fields
=======  ============  ====  ==========  =======================================
0x00     NLT_CTRL      SH    0xFFFF04    [0] EN; [3:1] K, slope distance in
                                         samples; [15:8] MAX_DUR, longest event
                                         in samples; [23:16] EXIT, exit band in
                                         ADC codes; [27:24] LATE, handback delay
                                         in samples after the turn (test
                                         setting, 0 in use)
0x04     NLT_UNDER     SH    0x50028     [8:0] MAG, undershoot threshold in ADC
                                         codes (40 is 20 mV); [24:16] SLOPE,
                                         threshold of e[n] - e[n-K], ADC codes
0x08     NLT_OVER      SH    0x50028     as NLT_UNDER, for overshoot
0x0C     NLT_RPATH     SH    0x1893      [15:0] path resistance of one
                                         phase (switch and DCR) for the fill
                                         command, 2^-16 x 15.625 mOhm (0x1893
                                         is 1.5 mOhm)
0x10     LL_CTRL       SH    0x40000     [15:0] R_LL, load-line resistance,
                                         2^-16 x 4 mOhm (1638 is 0.1 mOhm, 0
                                         turns the load line off); [19:16]
                                         FILT, load-line filter shift
0x14     PHM_AUTO      SH    0x4010010   [0] EN; [8:4] MIN phase count; [16:12]
                                         MAX phase count; [31:20] DWELL, 256
                                         cycles
0x18     PHM_THR       SH    0x14001E00  [15:0] ADD, per phase, current LSB
                                         (0x1E00 is 30 A); [31:16] SHED, per
                                         phase (0x1400 is 20 A)
0x1C     PHM_CAP       SH    0x63000     [15:0] CAP, per phase, current LSB
                                         (0x3000 is 48 A); [19:16] FILT,
                                         phase-manager filter shift
0x20     NLT_STATUS    RO    0           [1:0] event now: 0 none, 1 overlap, 2
                                         blank; [15:8] events since NLT_EVENT
                                         was last cleared (saturating); [20:16]
                                         active phase count
0x24     NLT_COUT      SH    0x96        [15:0] VALUE, output capacitance
                                         of the rail in 10 uF units (150 is
                                         1.5 mF), for the load estimate and
                                         the fill; [31:16] TAU, time constant
                                         C x ESR of the output capacitors in
                                         ns for the load estimate (75 is
                                         1.5 mF with 0.05 mOhm, 0 leaves the
                                         ESR out)
=======  ============  ====  ==========  =======================================

K, MAX_DUR, MIN and MAX act as 1 when they are 0. The shadows of this block
are committed by the COMMIT register of the rail's own block, together with
its other shadows and at the same sample boundary, so one COMMIT moves the
whole set. A unit never sees a half-written group of transient settings.

NLT_STATUS is live. Its event field is the rail's ``nlt_overlap`` and
``nlt_blank`` in the cycle of the read (blank wins if both were ever high),
and its phase count is ``phm_count``. The event count follows the same rule
as COUNTS, so an event that meets a clear of NLT_EVENT restarts it at one.
A write to NLT_STATUS is refused, and so is an access to offsets 0x28 to
0x3F of the block.

Coefficient banks
~~~~~~~~~~~~~~~~~

Bank b of rail r is at 0x400 + 0x100 r + 0x80 b. All are type BK. A
locked bank can still be read.

=======  ============  =========  ==============================================
offset   name          reset      fields
=======  ============  =========  ==============================================
0x00     KP            0          [17:0] signed
0x04     KI            0          [17:0] signed
0x08     KD            0          [17:0] signed
0x0C     POLE          0          [17:0] unsigned Q0.17, used as at most
                                  0x1F800
0x10     INT_MAX       0x7FFFF    [19:0] signed, u LSB
0x14     INT_MIN       0x80000    [19:0] signed, u LSB
0x18     U_MAX         0x3FFFF    [17:0] u LSB
0x1C     U_MIN         0          [17:0] u LSB
0x20+4k  GS[k]         0x400      [11:0] gain for k+1 active phases, Q2.10
0x60     KP_DCM        0          [17:0] signed
0x64     KI_DCM        0          [17:0] signed
0x68     KD_DCM        0          [17:0] signed
=======  ============  =========  ==============================================

KP_DCM, KI_DCM and KD_DCM are the gain set for discontinuous conduction. They
are used as written, without the gain-schedule table, and they are locked and
swapped with the rest of their bank. The gain table takes one word per phase
of the build, so the large build's table ends at 0x5C and the small build's
at 0x34. Offsets between the table's end and 0x60, and from 0x6C up, are
unmapped.

Phase registers
~~~~~~~~~~~~~~~

Phase p's status block is at 0x800 + 0x10 p. All are type RO.

======  ============  =========  ==============================================
offset  name          reset      fields
======  ============  =========  ==============================================
0x0     PH_STATUS     0          [0] active, [1] ramping in, [2] diode
                                 emulation, [3] latched fault, [4] mapped rail
0x4     PH_TON        0          [19:0] applied on-time of the last pulse,
                                 1/512 cycle
0x8     PH_SAMPLE     0          [9:0] last current code, [25:16] last
                                 temperature code, each the last code that
                                 arrived for the phase on its port, whether
                                 lvr_isn took it or not
0xC     PH_OFFSET     0          [10:0] ``phm_offset`` of the phase, cycles
                                 (lvr_pwm uses it from its second wrap)
======  ============  =========  ==============================================

Phase configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Phase p's configuration block is at 0x900 + 0x10 p. These registers are
live, not shadowed. lvr_isn applies the calibration word that is in place in
the cycle a sample enters it, and lvr_prot reads PH_IND the same way. We keep
offset and gain in one word so that a sample never sees a new offset with an
old gain. Calibration is meant to be written before the rail starts.

======  ============  ====  ==========  ========================================
offset  name          type  reset       fields
======  ============  ====  ==========  ========================================
0x0     PH_ISN_CAL    RW    0x4000040   [9:0] offset code o; [26:16] gain g,
                                        Q1.10
0x4     PH_IND        RW    150         [9:0] inductance, nH
0x8     PH_CURRENT    RO    0           [15:0] period-average current i_avg,
                                        [31:16] mid-on current i_t, both
                                        signed, current LSB
0xC     PH_TRIM       RO    0           [11:0] balance trim now, signed,
                                        1/512 cycle
======  ============  ====  ==========  ========================================

PH_CURRENT[15:0] is the phase's entry in the rail total, so it reads zero
once the phase is retired. PH_CURRENT[31:16] holds i_t of the phase's latest
lvr_isn record, and a retirement record sets it to zero too.

Telemetry windows
~~~~~~~~~~~~~~~~~

Three address windows belong to lvr_tel, which defines their registers in
its own section:

================  ============================================================
addresses         contents
================  ============================================================
0x040 to 0x07F    loop identification
0x600 + 0x100 r   rail r's telemetry block (rails 0 to R-1 only)
0xA00 to 0xA3F    per-phase averaged current, one word per phase
================  ============================================================

lvr_reg still runs the APB protocol for these addresses, so the access
timing, PREADY and the strobe rule are the same as everywhere else. The
address goes to lvr_tel from the setup cycle on, and lvr_tel answers
combinationally with the read data, whether the address is one of its
registers, and whether that register is writable. lvr_reg loads the read
data into PRDATA at the end of the setup phase as for its own registers. A
transfer to an address that lvr_tel does not map is refused with PSLVERR and
zero read data, and so is a write to a register it marks read-only or a
write with a strobe low. An accepted write reaches lvr_tel as a one-cycle
strobe with the write data in the access-phase cycle, and lvr_tel takes it
at the edge that ends that cycle, like any other register write.
