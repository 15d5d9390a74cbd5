lvr_prot runs one sequencer per rail and watches seven fault classes per
rail. Every input event goes through a fixed two-stage pipeline, so all
classes of all rails are decided in the same cycle relative to their inputs.
The decision updates the status, capture and loss count of each class, the
rail's FIRST_FAULT and the sequencer together, and every output of the unit
is a register.

Timing convention
^^^^^^^^^^^^^^^^^

For an input event in cycle T (``efe_valid``, ``ff_vin_valid[r]``,
``tadc_ok``, ``isn_phase_oc[p]`` or ``isn_total_oc[r]`` high), the class
**fires** in the decision cycle D = T + 2. Everything that the decision
changes (STATUS, captures, LOST, FIRST_FAULT, RETRY_COUNT, the state and the
control outputs) is visible from cycle D + 1 = T + 3. Loss of feedback has
no input event and fires in the cycle given below.

A detector reads its thresholds from ``reg_cfg_prot`` in cycle T. The
sequencer reads the responses, wait, retry count, releases and ``reg_rail_en``
in the cycle in which it decides. A W1C strobe (``reg_fault_clr``) acts in
the cycle in which it is high.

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
SHUTDOWN    overvoltage fires, or the hold is running      SHUTDOWN
            and no release sample is decided
SHUTDOWN    ``reg_rail_en`` low                            OFF
SHUTDOWN    response latch                                 LATCHED
SHUTDOWN    response retry and RETRY_COUNT >= retries      LATCHED
SHUTDOWN    otherwise (hiccup, or retry with budget left)  WAIT
WAIT        a class fires                                  SHUTDOWN
WAIT        ``reg_rail_en`` low                            OFF
WAIT        wait elapsed and start allowed                 SOFTSTART
LATCHED     ``reg_rail_en`` low                            OFF
==========  =============================================  ===============

So SHUTDOWN without the overvoltage hold lasts exactly one cycle, and the
phases are kept off after it by ``prot_shutdown`` in WAIT and LATCHED.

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
retry. Code 3 is treated as latch. The rail keeps the set of responses of
every class that fired since its last start, including the cycle being
decided. The set is cleared when a start is decided and when the rail goes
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
PROT_RETRY count, so a count of 0 latches at once and a count of 3 allows
three restarts. The first start from OFF is not a restart.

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
input UV        SOFTSTART, ON, SOFTSTOP
loss of fb      SOFTSTART, ON, SOFTSTOP
==============  ===========================================================

In the rules below, a sample of rail r is an ``efe_valid`` pulse in cycle T
with ``efe_rail == r``. With ``d`` the rail's ``ref_dac`` and ``o`` its
``ov_ref`` register, both in cycle T, and the thresholds of PROT_VOUT in
error ADC codes:

* ``m = min(d - o, 0) * 8 - efe_err`` is how far the output is above the
  tracking reference, in 1/16 error code.
* Overvoltage candidate: ``ref_prebias`` low in T and either ``m > 16 *
  OV_TH`` or (``efe_sat`` and ``efe_err < 0``); or ``ref_abs_check`` high in
  T and ``efe_err <= 0``. The absolute check is never blanked.
* Undervoltage candidate: ``efe_err > 16 * UV_TH``, or ``efe_sat`` and
  ``efe_err >= 0``.
* Release sample: ``efe_sat`` low and ``m < 16 * OV_REL``.

The undervoltage gating keeps a rail that is off, starting, stopping by fault
or waiting from reporting undervoltage. Otherwise the discharging output after
any shutdown would trip undervoltage, latch a rail that should retry and fill
the capture with a false event. Soft-start is excluded because the output
follows the ramp with a lag by design. At no load in diode emulation every
pulse is at the minimum on-time, and the output can fall more than 50 mV
behind the ramp, which would trip undervoltage before the rail ever reached
ON.

**Tracking reference.** ``ov_ref`` (13 bits, reset 0) follows the DAC code up
at once and down only on a good sample. In every cycle C,
``ov_ref(C+1) = max(b, ref_dac(C))``, where ``b`` is the sample's ``d`` if a
sample of the rail has its decision cycle D = C and is a follow sample, and
``ov_ref(C)`` otherwise. A follow sample has ``efe_sat`` low and ``efe_err
>= -16 * OV_TH``, that is, it is not beyond the threshold of its own DAC
code. This rule holds in every state. During a down-slew ``ov_ref`` stays up
until the output has come down with the reference, so the slew never trips
the tracking check. The PARK code of the absolute check raises ``ov_ref``
too, and the first good sample after PARK brings it back down.

**Overvoltage hold.** An overvoltage that fires sets the hold, and the state
goes to (or stays in) SHUTDOWN with ``prot_hold_low`` high, whatever other
classes fire with it. The hold ends in the decision cycle of a release
sample, and the state leaves SHUTDOWN in that same cycle by the table above.
While the hold runs, overvoltage does not fire again, so a long overvoltage
does not fill LOST. Note that the hold has no time limit. If the error
stream stops during the hold, the phases stay low until a sample arrives.

**Overtemperature.** Sensor p belongs to phase p and to the rail that
``reg_phase_map[p]`` gives in cycle T (rail 0 in a one-rail build). A
``tadc_ok`` sample with ``tadc_chan`` = p below N is a candidate for that
rail when ``tadc_data >= OT_TH``. In the same cycle T the phase's hot flag is
loaded with ``tadc_data >= OT release`` and is visible from T + 1. Hot flags
reset to 0, so a rail without temperature samples is allowed to start.

**Input undervoltage.** An ``ff_vin_valid[r]`` pulse with ``ff_vin[r] <
PROT_VIN threshold`` is a candidate.

**Overcurrent.** ``isn_phase_oc[p]`` in cycle T is a candidate of phase p's
rail, and ``isn_total_oc[r]`` of rail r. When phase overcurrent fires, every
phase of the rail that was high in T sets its ``prot_phase_fault`` bit in
cycle D + 1. A phase fault bit stays set until its rail's next start or the
rail going to OFF, and a set in the same cycle wins.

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
phase OC        the rail's phases with ``isn_phase_oc`` high    lowest of
                in T, bit p for phase p                         them
total OC        0 (the event carries no value in this release)  0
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
hot flag and phase fault is zero.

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
in 103 and input undervoltage fires only while the rail runs, so it is not
recorded. The rail is LATCHED from 104 with STATUS[4] alone and FIRST_FAULT
0x10. With the order reversed, the overtemperature decided in 103 is
recorded, because that class fires in every state but OFF. It joins the
set, so the rail is also LATCHED from 104, both STATUS bits are set and
FIRST_FAULT is 0x20. Had the overtemperature come in
cycle 104 after the input undervoltage, it would have found the rail in
WAIT, sent it back to SHUTDOWN and latched it. An input undervoltage in
cycle 104 after the overtemperature is not recorded at all, because the rail
is LATCHED by then and input undervoltage fires only while the rail runs.

An undervoltage sample of rail 0 in cycle 100, the last SOFTSTART cycle
(``ref_ss_done`` high), is decided in cycle 102 with the rail ON. It is not
recorded, because the rail was not ON or SOFTSTOP in cycle T. The same
sample in cycle 101 fires in cycle 103.

A W1C of the UV bit in cycle 250 while a new UV event fires in 250: from
251 the bit is set, the capture holds the event of cycle 250 with
CAP_TIME equal to ``reg_timestamp`` in 250, and LOST for UV is 0.
