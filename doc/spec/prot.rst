lvr_prot runs one sequencer per rail and watches seven fault classes per
rail. Every input event goes through a fixed two-stage pipeline, so the
classes of all rails are decided in the same cycle relative to their inputs.
Phase overcurrent is the exception. Its predicted peak takes two wide
products, so its records run through a four-stage pipeline of their own. The
decision updates the status, capture and loss count of each class, the
rail's FIRST_FAULT and the sequencer together, and every output of the unit
is a register.

Timing convention
^^^^^^^^^^^^^^^^^

For an input event in cycle T (``efe_valid``, ``ff_vin_valid[r]``,
``tadc_ok`` or ``isn_total_valid[r]`` high), the class **fires** in the
decision cycle D = T + 2. For a current record (``isn_valid`` high in cycle
T) phase overcurrent fires in D = T + 4. Everything that the decision
changes (STATUS, captures, LOST, FIRST_FAULT, RETRY_COUNT, the state and the
control outputs) is visible from cycle D + 1. Loss of feedback and the end
of an overvoltage hold by its time limit have no input event and happen in
the cycles given below.

**One committed generation per event.** Each class judges an event and
picks its response from the committed copy of one cycle, the cycle in which
it reads its thresholds. Its response is the class's PROT_RESP field
together with the PROT_RETRY count, which budgets a retry (see Wait and
retry):

==================  ====================  =========================================
class               read cycle            settings read there
==================  ====================  =========================================
overvoltage         T (``efe_valid``)     OV_TH, OV_REL, PROT_SLEW, response
undervoltage        T (``efe_valid``)     UV_TH, PROT_SLEW, response
overtemperature     T (``tadc_ok``)       OT_TH, OT release, response
input undervoltage  T (``ff_vin_valid``)  PROT_VIN threshold, response
phase overcurrent   T (``isn_valid``)     PROT_OC limit and count, PH_IND, response
total overcurrent   T + 1                 PROT_TOC limit, response
loss of feedback    D                     PROT_LOF, response
==================  ====================  =========================================

The response travels with the event down the same pipeline as its
comparison and then stays in the rail's response set (see Response), so a
commit that lvr_reg applies after the read cycle acts from the next event,
also when it lands between the decision and the exit from SHUTDOWN or
during an overvoltage hold. An event read before the commit is decided
with the old thresholds and the old response, and an event read after it
with the new ones. For example, take rail 0 ON with OV_TH 20 codes and
every response hiccup committed, and shadows of OV_TH 120 codes and every
response latch. A sample reading -60 codes has ``efe_valid`` in cycle T,
and the commit flagged on it is applied so that the new copy is visible from
T + 2. The sample fires overvoltage in D = T + 2 with the hiccup, and the
rail restarts after the hold. Had the new copy been visible in T, the
sample would not fire (60 < 120 codes).

The sequencer reads the wait, the hold limit, PROT_VIN release and
``reg_rail_en`` in the cycle in which it uses them; they steer the rail
after a decision and are not part of an event's judgement. A W1C
strobe (``reg_fault_clr``) acts in the cycle in which it is high.

Sequencer
^^^^^^^^^

The state of rail r is ``prot_state[r]``. The table gives the next state
from the conditions in a cycle. Rows are in priority order within a state.
"Start allowed" means ``reg_rail_en`` is high, ``ff_vin`` of the rail is at
or above PROT_VIN release, and no phase mapped to the rail is hot (see
Overtemperature).

==========  =============================================  ===============
state       condition in the cycle                         next state
==========  =============================================  ===============
OFF         start allowed                                  SOFTSTART
SOFTSTART   a class fires                                  SHUTDOWN
SOFTSTART   ``reg_rail_en`` low                            SOFTSTOP
SOFTSTART   ``ref_ss_done``                                ON
ON          a class fires                                  SHUTDOWN
ON          ``reg_rail_en`` low                            SOFTSTOP
SOFTSTOP    a class fires                                  SHUTDOWN
SOFTSTOP    ``ref_stop_done``                              OFF
SHUTDOWN    ``reg_rail_en`` low                            OFF
SHUTDOWN    overvoltage fires, or the hold is running      SHUTDOWN
            and no release sample is decided
SHUTDOWN    response latch                                 LATCHED
SHUTDOWN    response retry and RETRY_COUNT >= the set's    LATCHED
            retry count
SHUTDOWN    otherwise (hiccup, or retry with budget left)  WAIT
WAIT        a class fires                                  SHUTDOWN
WAIT        ``reg_rail_en`` low                            OFF
WAIT        wait elapsed and start allowed                 SOFTSTART
LATCHED     ``reg_rail_en`` low                            OFF
==========  =============================================  ===============

So SHUTDOWN without the overvoltage hold lasts exactly one cycle, and the
phases are kept off after it by ``prot_shutdown`` in WAIT and LATCHED. A
rail whose ``reg_rail_en`` is low leaves SHUTDOWN for OFF in the next cycle
whatever the hold.

The outputs follow the state register:

=================  ==========================================================
output             high when
=================  ==========================================================
prot_run           state is SOFTSTART, ON or SOFTSTOP
prot_start         first cycle of SOFTSTART (one cycle, from OFF or WAIT)
prot_hold_low      state is SHUTDOWN and the overvoltage hold is running
prot_shutdown      state is SHUTDOWN without the hold, WAIT or LATCHED
=================  ==========================================================

``prot_shutdown`` and ``prot_hold_low`` are never high together, and both are
low in OFF (the phases are off there because ``prot_run`` is low).

**Response.** PROT_RESP gives each class a response: 0 latch, 1 hiccup, 2
retry. Code 3 is treated as latch. A class that fires brings the response
and the PROT_RETRY count taken in its read cycle (see Timing convention).
The rail keeps the set of responses of every class that fired since its
last start, including the cycle being decided. The set is cleared when a start is decided and when the rail goes
to OFF. At the exit from SHUTDOWN, latch wins over retry and retry over
hiccup. The order in which the classes fired does not matter, so two or
three classes in one cycle or in any order end in the same response as long
as they fire before the restart.

**Wait and retry.** A timer starts at 1 in the first cycle of WAIT and
counts up every cycle in WAIT. The wait has elapsed in a cycle where the
timer is at least PROT_RETRY wait x 1024. So with the start allowed,
``prot_start`` rises exactly wait x 1024 cycles after the first WAIT cycle
(one cycle for a wait of 0). A class that fires in WAIT sends the rail back
to SHUTDOWN, and the timer starts again at the next WAIT.

RETRY_COUNT counts every restart from WAIT, hiccup and retry alike, and
saturates at 255. It increments with the restart, so the new value is
visible together with ``prot_start``. It is cleared in the cycle the state
becomes OFF. A retry response goes to WAIT only while RETRY_COUNT is below
the PROT_RETRY count taken with it, so a count of 0 latches at once and a
count of 3 allows three restarts. The first start from OFF is not a
restart. When the set holds retry responses taken with different counts
(events of two committed generations), the smallest count judges the retry,
just as the most severe code wins. For example, an undervoltage read with
count 255 and an overtemperature read with count 0 after a commit, both
before the restart, latch the rail.

Detectors
^^^^^^^^^

The fault classes are those of STATUS: 0 phase overcurrent, 1 total
overcurrent, 2 overvoltage, 3 undervoltage, 4 overtemperature, 5 input
undervoltage, 6 loss of feedback. Each class fires at most once per rail per
cycle. A candidate event fires only if the rail's state in cycle D allows the
class:

==============  ===========================================================
class           fires in the states
==============  ===========================================================
phase OC        SOFTSTART, ON, SOFTSTOP
total OC        SOFTSTART, ON, SOFTSTOP
overvoltage     SOFTSTART, ON, SOFTSTOP, WAIT, and SHUTDOWN while the hold
                is not running
undervoltage    ON, SOFTSTOP with ``ref_prebias`` low, in each of cycles T,
                T+1 and D
overtemp        every state but OFF (LATCHED only records it)
input UV        every state but OFF (LATCHED only records it)
loss of fb      SOFTSTART, ON, SOFTSTOP
==============  ===========================================================

In the rules below, a sample of rail r is an ``efe_valid`` pulse in cycle T
with ``efe_rail == r``. With ``d`` the rail's ``ref_dac``, ``o`` its
``ov_ref`` register and ``u`` its ``uv_ref`` register, all in cycle T, and
the thresholds of PROT_VOUT in error ADC codes:

* ``go = max(o - d, 0)`` and ``gu = max(d - u, 0)`` are the gaps between
  the held references and the DAC code, in DAC codes.
* ``m = -8 * go - efe_err`` is how far the output is above the tracking
  reference, in 1/16 error code.
* Overvoltage candidate: the tracking check, ``m > 16 * OV_TH`` or
  (``efe_sat`` and ``efe_err < 0`` and ``8 * go + 16 * OV_TH < 4096``), or
  the absolute check, ``ref_abs_check`` high in T and ``efe_err <= 0``. The
  tracking check is blanked when ``ref_prebias`` of the rail is high in T or
  ``prot_start`` of the rail is high in any of cycles T, T + 1 and D. The
  absolute check is never blanked.
* Undervoltage candidate: ``efe_err - 16 * UV_TH > 8 * gu``, or
  (``efe_sat`` and ``efe_err >= 0`` and ``8 * gu + 16 * UV_TH < 4096``).
* Release sample: ``efe_sat`` low and ``m < 16 * OV_REL``, or ``efe_sat``
  high and ``efe_err > 0``.

With both gaps at zero these are the plain window checks, and a saturated
sample counts in its direction. 4096 is the error ADC's full scale of 256
codes, so a saturated sample counts only while the held bound lies inside
the converter's range, where the sample is certain to be beyond it. A
sample saturated positive reports the output at least that range below the
DAC code, so it is below any overvoltage bound and releases.

lvr_ref raises ``ref_prebias`` only in the cycle after ``prot_start``, so
the start blank covers every sample that straddles it. For example, take a
setpoint of 3000 (0.75 V) and an output held at 0.4 V by another supply
while the rail is OFF. ``ov_ref`` follows the DAC code 0 and every sample
reads -256 codes, saturated. With ``prot_start`` in cycle S, a sample with
``efe_valid`` in S - 2, S - 1 or S is decided in SOFTSTART, and without the
blank it would fire overvoltage and hold the phases low against the
pre-biased output. With it, no sample of the start is judged against the
tracking reference until ``ref_prebias`` falls, when the ramp has crossed
0.4 V.

The undervoltage gating keeps a rail that is off, starting, stopping by fault
or waiting from reporting undervoltage. Otherwise the discharging output after
any shutdown would trip undervoltage, latch a rail that should retry and fill
the capture with a false event. Soft-start is excluded because the output
follows the ramp with a lag by design. At no load in diode emulation every
pulse is at the minimum on-time, and the output can fall more than 50 mV
behind the ramp, which would trip undervoltage before the rail ever reached
ON.

**Tracking references.** No controller can move the output faster than
the inductors' current limit charges or drains the output capacitance, so
during a slew the output lags the reference, and on a fast slew by more
than the window. We therefore hold each threshold at the reference of the
last good sample while the output catches up, for at most the time that
the slew would take at the slowest rate the board must manage, PROT_SLEW.

``ov_ref`` (13 bits, reset 0) follows the DAC code up at once and comes
down only when a sample lets it. In every cycle C, ``ov_ref(C+1) = max(b,
ref_dac(C))``, where ``b`` is the sample's ``d`` if a sample of the rail has
its decision cycle D = C and lets the reference go, and ``ov_ref(C)``
otherwise. This rule holds in every state. During a down-slew ``ov_ref``
stays up until the output has come down with the reference, so the slew
does not trip the tracking check. The PARK code of the absolute check
raises ``ov_ref`` too, and the first good sample after PARK brings it back
down.

``uv_ref`` (13 bits, reset 0) is the mirror. In a cycle C in which
``prot_uv_en`` (high while the state is ON or SOFTSTOP) is low or
``ref_prebias`` is high, ``uv_ref(C+1) =
ref_dac(C)``. In every other cycle, ``uv_ref(C+1) = min(b, ref_dac(C))``
with ``b`` chosen as for ``ov_ref``. So during an up-slew the undervoltage
threshold stays at the reference of the last good sample, and it starts
from the DAC code whenever undervoltage begins to be judged.

A sample lets ``ov_ref`` go when it is a follow sample (``efe_sat`` low and
``efe_err >= -16 * OV_TH``, not beyond the threshold of its own DAC code) or
its allowance has expired, ``ao >= 256 * go``. It lets ``uv_ref`` go when
``efe_sat`` is low and ``efe_err <= 16 * UV_TH``, or ``au >= 256 * gu``.
``ao`` and ``au`` are the rail's slew allowances in cycle T, 22-bit
registers in 1/256 DAC code that are 0 after reset. In the decision cycle D
of every sample of the rail, an allowance becomes 0 if the sample lets its
reference go, and otherwise becomes its value of cycle T plus PROT_SLEW of
cycle T. ``au`` is also 0 after every cycle in which ``uv_ref`` is set to
the DAC code because undervoltage is not judged. With PROT_SLEW in the
units of REF_SLEW, the allowance of a hold is therefore the reference
change that a slew at PROT_SLEW would have made since the hold began, and
the hold ends at the latest when that covers the gap. Because both
allowances grow by PROT_SLEW per sample whatever the slew rate, the end of
a hold never depends on REF_SLEW.

For example, take the reset values (UV_TH = 100 codes, 50 mV, and
PROT_SLEW = 0x100, one DAC code per sample) and an up-slew from d = 3000 to
4200 (0.75 to 1.05 V) at REF_SLEW = 0x4000 (64 codes per sample, 400
mV/us) on a board that manages 200 mV/us. The output falls out of the
window after a few samples, from then on ``uv_ref`` stays at the DAC code
u of the last good sample, and undervoltage fires only if ``efe_err``
exceeds ``1600 + 8 * (d - u)``, that is, only if the output falls 50 mV
below u. Once ``8 * gu + 1600`` reaches 4096 (312 codes, 78 mV, above u) a
saturated sample no longer counts. The slew ends after 19 samples, the
output arrives about 0.75 us later and its first sample inside the window
ends the hold. Had the output collapsed instead, the allowance would reach
``256 * gu`` one sample per DAC code of the gap (about 1,100 samples, 44
us) after the hold began, ``uv_ref`` would jump to the DAC code and the
next saturated sample would fire.

**Overvoltage hold.** An overvoltage that fires sets the hold, and the state
goes to (or stays in) SHUTDOWN with ``prot_hold_low`` high, whatever other
classes fire with it. The hold ends in the decision cycle of a release
sample, and the state leaves SHUTDOWN in that same cycle by the table above.
It also ends in any cycle of SHUTDOWN with ``reg_rail_en`` low, where the
state goes to OFF. While the hold runs, overvoltage does not fire again, so
a long overvoltage does not fill LOST.

The hold also has a time limit, H = PROT_OV_HOLD in units of 1024 cycles,
read in every cycle of the hold. A hold timer is 1 in the first cycle of
the hold (the first cycle with ``prot_hold_low`` high) and counts up in
every further cycle of it. In a cycle C in which H is nonzero, the timer is
at least H x 1024 and no release sample is decided, the hold ends. With
``reg_rail_en`` high in C, the state stays SHUTDOWN in cycle C + 1 with
``prot_hold_low`` low and ``prot_shutdown`` high, and leaves SHUTDOWN there
by the table above, so the rail follows the response of the classes that
fired. Without a release sample or a disable, ``prot_hold_low`` is
therefore high for exactly H x 1024 cycles. We need the limit because loss
of feedback is not judged in SHUTDOWN. If the error stream stops during the
hold, the hold ends at its limit and the phases are turned off. With H = 0
the hold has no time limit, and it ends at the first release sample
(saturated positive included) or when software clears RAIL_CTRL.EN. The
reset value of 100 gives 102,400 cycles (256 us).

**Overtemperature.** Sensor p belongs to phase p and to the rail that
``reg_phase_map[p]`` gives in cycle T (rail 0 in a one-rail build). A
``tadc_ok`` sample with ``tadc_chan`` = p below N is a candidate for that
rail when ``tadc_data >= OT_TH``. In the same cycle T the phase's hot flag is
loaded with ``tadc_data >= OT release`` and is visible from T + 1. Hot flags
reset to 0, so a rail without temperature samples is allowed to start.

**Input undervoltage.** An ``ff_vin_valid[r]`` pulse with ``ff_vin[r] <
PROT_VIN threshold`` is a candidate. Like overtemperature, the class is
judged in every state but OFF, because a low input is a condition of the
board that the host must see whatever the rail is doing. A start still
needs ``ff_vin`` at or above PROT_VIN release, as given under Sequencer.

**Phase overcurrent.** lvr_isn delivers at most one record per cycle. A
record in cycle T (``isn_valid`` high) belongs to rail ``isn_rail`` (rail 0
in a one-rail build) and phase ``isn_phase``. A retirement (``isn_retire`` high) is never an event. For a
sample, with every value taken in cycle T:

* i = ``isn_mid`` (signed, current LSB) and ton = ``isn_ton`` (1/512 cycle),
* l = PH_IND of the phase (``reg_ph_ind``, nH),
* I_lim = the PROT_OC limit of the rail (unsigned, current LSB),
* v = max(20 x ``ff_vin`` - ``ref_dac``, 0), both of the rail, in 0.25 mV.

The predicted peak is i plus half the ripple, v x ton / (6400 l) in current
LSB. The sample is an **event** when the predicted peak is above the limit,
which is evaluated exactly and without a divide:

* l > 0: event when ``6400 x l x (I_lim - i) < v x ton``,
* l = 0: event when i > I_lim (the ripple is not predicted).

So with Vin at or below Vout the ripple term is zero, and the sample alone
is compared with the limit. A sample exactly at the limit with no ripple is
not an event. The two products are exact (at most 40 bits signed) and never
saturate.

Example: with the reset values (I_lim = 0x3C00 = 15,360, 60 A), l = 150 nH, Vin =
12 V (ff_vin code 2400, so 20 x 2400 = 48,000) and Vout = 0.75 V (``ref_dac``
3000), v is 45,000. A pulse of 25 cycles (6.25% of a 400-cycle period) has
ton = 12,800, and the half ripple is 45,000 x 12,800 / 960,000 = 600 LSB
(2.34 A). A sample at i = 14,720 (57.5 A) gives 960,000 x 640 = 614,400,000
against 576,000,000, so it is not an event. At i = 14,800 the left side is
537,600,000 and the sample is an event.

For every event, ``prot_oc_cut`` of the phase is high in exactly cycle
T + 4, whatever the rail's state and the count below. lvr_pwm then cuts the
pulse in flight or, if none is in flight, skips the phase's next pulse.

Each phase keeps a count of consecutive events (4 bits, reset 0). A sample
of the phase sets it, from cycle T + 4, to ``min(count + 1, 15)`` if it is
an event and to 0 if not, and a retirement sets it to 0. With C = the
PROT_OC count of the rail in cycle T (0 acts as 1), the record is a
candidate of the rail's phase overcurrent class when it is an event and the
new count is at least C. When a rail's start is decided or the rail goes to
OFF in cycle S, the counts of every phase that PHASE_MAP gives to the rail
are 0 from cycle S + 1. That clear wins over a record with T + 4 = S + 1,
but the record is still a candidate as above. When phase overcurrent
fires, ``prot_phase_fault`` of the record's phase is set from cycle D + 1.
A phase fault bit stays set until its rail's next start or the rail going
to OFF, and a set in the same cycle wins.

The budget from the record to the pins is met on both paths. The cut is
high in cycle T + 4, so the pulse falls by edge T + 6. A fault fires in
T + 4 and ``prot_shutdown`` and the phase fault are high from T + 5, so the
phases are off by edge T + 7. In both cases the minimum on-time can force a
later fall.

**Total overcurrent.** For an ``isn_total_valid[r]`` pulse in cycle T, the
rail's total ``isn_total[r]`` (signed, current LSB) and the PROT_TOC limit
(unsigned) are taken in cycle T + 1. The pulse is a candidate when the total
is above the limit. The reset limit 0x7FFFF is the largest total, so total
overcurrent never fires with the reset value.

**Loss of feedback.** A counter per rail (16 bits, saturating, reset 0)
holds the number of consecutive cycles before the current one in which
``prot_run`` was high and no sample of the rail came. It becomes 0 after a
cycle with a sample or with ``prot_run`` low. The class fires in a cycle C
where ``prot_run`` is high, PROT_LOF is nonzero and the counter equals
PROT_LOF. For example, with no samples at all after a start, ``prot_run``
rises in cycle S and loss of feedback fires in cycle S + PROT_LOF. A
PROT_LOF of 0 disables the class.

Status, capture and loss count
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

For each rail and class, with ``f`` the class firing and ``k`` its
``reg_fault_clr`` bit in cycle D:

===========  ===============================================================
register     value from cycle D + 1
===========  ===============================================================
STATUS bit   ``f or (bit and not k)``
capture      the new event if ``f`` and (the capture is empty or ``k``);
             cleared to zero if ``k`` and not ``f``; otherwise unchanged
LOST         0 if ``k``; ``min(LOST + 1, 15)`` if ``f`` and the capture is
             full; otherwise unchanged
===========  ===============================================================

So the capture is valid exactly when the STATUS bit is set. A clear that
meets a new event leaves the bit set, the capture holding the new event and
LOST at zero. A clear of a bit that is not set does nothing. Keeping a
capture per class with a per-bit clear avoids the failure described in
"Updated Description and Recommendations for the ERC32 Chip-set Synchronous
and Asynchronous Fault Handling and Trap Generation", sections 5 and 6,
where one first-fault lock let an earlier, lesser fault block the capture of
a later, serious one and only a whole-register write could clear it.

A capture is the CAP_VALUE word (``[15:0]`` value, ``[20:16]`` phase or
sensor, ``[31]`` valid) and the CAP_TIME word, which is ``reg_timestamp``
in cycle D. The values are:

==============  ==============================================  ============
class           value [15:0]                                    [20:16]
==============  ==============================================  ============
phase OC        ``isn_mid`` of the record (signed)              phase
total OC        ``isn_total[r]`` in T + 1, shifted right by 4   0
                (signed, 62.5 mA)
overvoltage     ``efe_err`` saturated to 16 bits, signed        0
undervoltage    ``efe_err`` saturated to 16 bits, signed        0
overtemp        ``tadc_data``                                   sensor
input UV        ``ff_vin[r]`` in T                              0
loss of fb      ``ref_dac`` of the rail in cycle D              0
==============  ==============================================  ============

**First fault.** In every cycle, with ``F`` the classes of the rail that
fire: if FIRST_FAULT is zero it is loaded with ``F``. Otherwise it becomes
zero if every STATUS fault bit is clear in the next cycle, and holds in any
other case. So FIRST_FAULT changes from one nonzero value to another only
through zero, and it never blocks the capture of a later class.

After reset the state is OFF and every status, capture, count, ``ov_ref``,
hot flag, hold timer, overcurrent count and phase fault is zero, and
``prot_oc_cut`` is low.

Examples
^^^^^^^^

An undervoltage sample of rail 0 in cycle 100 with the rail ON and the
response hiccup: UV fires in cycle 102, and from cycle 103 STATUS[3],
FIRST_FAULT = 0x08, the UV capture and ``prot_shutdown`` are set and the
state is SHUTDOWN. The state is WAIT from cycle 104. With a wait of 3,
``prot_start`` and SOFTSTART appear in cycle 104 + 3072 = 3176, with
RETRY_COUNT = 1.

Overtemperature (latch) fires in cycle 102 on an ON rail, and an input
undervoltage (hiccup) sample is decided in cycle 103. The rail is SHUTDOWN
in 103, and input undervoltage fires there and joins the set. Latch wins,
so the rail is LATCHED from 104 with STATUS[4] and STATUS[5] set, both
captures full and FIRST_FAULT 0x10. With the order reversed, the rail is
also LATCHED from 104 with both bits set, and FIRST_FAULT is 0x20. Had the
overtemperature come in cycle 104 after the input undervoltage, it would
have found the rail in WAIT, sent it back to SHUTDOWN and latched it.

Had only the overtemperature of cycle 102 come, an input undervoltage
decided in cycle 104 would find the rail LATCHED. It is recorded
(STATUS[5], its capture with ``ff_vin`` of cycle 102 and CAP_TIME of cycle
104). The rail stays LATCHED and FIRST_FAULT stays 0x10.

A later input undervoltage is recorded in a hiccup wait as well. After the
undervoltage of the first example the rail is in WAIT from cycle 104. A Vin
sample below the threshold in cycle 500 fires in 502, sets STATUS[5] with
its capture from cycle 503 and sends the rail back to SHUTDOWN, and from
cycle 504 it is WAIT again (or LATCHED, if input undervoltage has the latch
response). Each further low sample fires again, restarts the wait and
counts in LOST of the class. The rail starts again once the wait that
follows the last firing has elapsed and ``ff_vin`` is back at or above the
release.

Input undervoltage and overtemperature are judged after a latch and in a
wait for the reason given in "Updated Description and Recommendations for
the ERC32 Chip-set Synchronous and Asynchronous Fault Handling and Trap
Generation", sections 5 and 6, where an earlier fault hid a later one. A
host that reads STATUS after a latch sees every condition of the board
that arrived since, not only the one that stopped the rail.

An undervoltage sample of rail 0 in cycle 100, the last SOFTSTART cycle
(``ref_ss_done`` high), is decided in cycle 102 with the rail ON. It is not
recorded, because the rail was not ON or SOFTSTOP in cycle T. The same
sample in cycle 101 fires in cycle 103.

A W1C of the UV bit in cycle 250 while a new UV event fires in 250: from
251 the bit is set, the capture holds the event of cycle 250 with
CAP_TIME equal to ``reg_timestamp`` in 250, and LOST for UV is 0.

Phase overcurrent with the reset count of 3 and the response hiccup, on a
rail that is ON: event records of phase 4 in cycles 1000, 1400 and 1800
raise ``prot_oc_cut[4]`` in cycles 1004, 1404 and 1804. The third record
brings the count to 3, so the class fires in cycle 1804, and from cycle
1805 STATUS[0], the capture (``isn_mid`` of the record in 1800, phase 4),
``prot_phase_fault[4]`` and ``prot_shutdown`` are set. Had the record in
1400 not been an event, the count would have restarted from it and the
class would fire only with the third event in a row after it.

An overvoltage fires in cycle 500 with PROT_OV_HOLD = 2 and the response
hiccup, and the error stream stops. ``prot_hold_low`` is high in cycles
501 to 2548. The timer reaches 2048 in cycle 2548, so in cycle 2549 the
state is SHUTDOWN with ``prot_shutdown`` high, and from cycle 2550 it is
WAIT.

With PROT_OV_HOLD = 0 and the response hiccup, an overvoltage fires on a
rail that is ON at 3000 and the hold holds every phase low. The output
then falls so far that every later sample reads +255 codes, saturated. The first
of them, with ``efe_valid`` in cycle T, is a release sample, so
``prot_hold_low`` is low from T + 3 and the rail is in WAIT. Had
``reg_rail_en`` been low in a cycle C of the hold instead, the rail would
be OFF with ``prot_hold_low`` low from cycle C + 1.
