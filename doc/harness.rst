Closed-loop harness
===================

The top-level testbench runs the Verilated ``lvr_small`` or ``lvr_large``
against C++ models of everything outside the block: the power stages and
inductors, the output filter and load, the input source, the four converters
and the external delay line. Each clock cycle the harness drives the
converter and APB inputs, advances the plant to the next clock edge with the
pin states of the previous edge, evaluates the edge, and turns the new pin
states into timed switching events. The bound monitor reports the internal
streams of ``lvr_top`` through DPI, and a scoreboard compares them with the
reference model in ``dv/model``.

The sources are in ``dv/tb``. One binary is built per build
(``$(BUILD)/tb_small/Vtop`` and ``$(BUILD)/tb_large/Vtop``) and runs one test
per invocation::

   build/tb_small/Vtop --test target1_v0750_l050 --seed 7
   build/tb_small/Vtop --list
   build/tb_small/Vtop --test ov_trip_release --trace /tmp/trace.txt

``--trace`` writes every record, pulse and state change with its cycle, which
is the quickest way into a failing test.

Running the suite
-----------------

``make test`` builds both harnesses with Verilator's line and branch
coverage and the checkers' cover properties (``--coverage-line
--coverage-user``, no toggle coverage). ``dv/tb/coverage.vlt`` turns the
line counters off in ``dv/``, because only the RTL is measured and the
checkers and the monitor run every cycle. Each test writes its own data file
next to its log, and ``make coverage`` merges these files, so the coverage
figures come from the same runs as the results and no test runs twice.
``make test TOP_COVERAGE=`` builds the harnesses without coverage, which
is what ``.ci/run`` does while ``make coverage`` stays outside CI.

The tests run one per process, as many at a time as the machine has cores,
longest first in the order of ``dv/tb/test_order.txt``. Every test prints
its simulated cycles and CPU seconds on a ``PROFILE`` line, and after a run
``python3 scripts/test_order.py --top 20`` rewrites the order from these
lines and prints the longest tests. A test without a ``PROFILE`` line keeps
its place behind the test it followed.

Coverage costs CPU time in every test. We measured it by running each test
below on the builds with and without coverage at the same time, so that both
saw the same load, with the machine shared by other jobs.

=====  =========================  =========  ===========  ========  =====
build  test                       cycles     CPU without  CPU with  ratio
=====  =========================  =========  ===========  ========  =====
small  ``nlt_step_v1000``         1,718,481  43.0 s       77.4 s    1.80
small  ``phm_shed_readd_steps``   1,322,517  28.9 s       51.4 s    1.78
small  ``light_lid_dcm``          1,173,422  21.7 s       42.3 s    1.95
large  ``nlt_step_v1000``         2,003,089  106.4 s      202.0 s   1.90
large  ``phm_shed_readd_steps``   1,631,612  92.2 s       158.4 s   1.72
large  ``tel_energy_long``        1,385,408  81.4 s       143.4 s   1.76
=====  =========================  =========  ===========  ========  =====

The figures come from ``make test`` builds with and without
``TOP_COVERAGE`` and the ``PROFILE`` lines of the two runs. Note that the
machine was loaded to about five times its cores, which stretches both
columns. A coverage data file takes well under a second to write. Without
``dv/tb/coverage.vlt`` the small build's ``phm_shed_readd_steps`` took 46.0
CPU seconds against 42.1 with it, run side by side.

A hung test is caught by its own cycle watchdog, which fails it and names
the cycle. The wall-clock limit per test (``TOP_TIMEOUT``, 3,600 s) only
ends a process that stopped advancing, and the summary fails a test it stops
(status 124). The longest watchdog is 12 million cycles, which the large
build reaches in about 20 CPU minutes with coverage. On a machine of its
own a test's wall time is close to its CPU time, so the limit is three times
that. On the shared machine we saw wall times of three to five times the CPU
time, and there a test that runs into its longest watchdog can meet the
limit first. It fails either way, but note that a mutant run counts a
time-out as no catch (the mutant runs use the same limit without coverage,
where the small build needs about 5 CPU minutes for 12 million cycles).

Plant
-----

Each phase is an inductor with its DCR behind a power stage. The stage is
high, low or off. High and low connect the switch node to Vin or ground
through a 1 mOhm switch. Off is the tri-state: a positive current freewheels
through the low-side body diode (0.6 V) and stops at zero, and a negative
current returns through the high-side body diode, so the current never
crosses zero while the stage is off. A stage whose enable is low is off. A
shorted high-side switch is a 5 mOhm path from Vin to the switch node that is
there in every state. A test can give the stages synchronous diode
emulation instead, and then a positive current freewheels through the
low-side switch and stops at zero. Each phase's inductance and DCR can be
set on its own, which is how the balance tests make a DCR mismatch.

The plant keeps running integrals from reset: every phase's charge through
its inductor and from Vin, and each rail's energy from Vin, out of its
phases and into its load. A test takes two snapshots and divides by the
time between them for true mean currents and powers (Pin, Pout). It also
notes each phase's charge at every rising edge, so the true average over
any one switching period (from a rise to the next) is known, which the
diode-emulation tests compare sample by sample.

Each rail is an output capacitor with its ESR. The load is an electronic load
in constant-current mode that becomes resistive below 0.3 V, so a start from
zero does not see the full current at once. The load can step or ramp at a
programmed rate, and a current can be forced into the output from outside to
push it up. The input source is ideal and can step or ramp. The bring-up of
the closed-loop tests ramps the load at 1 A/us, which the linear loop
follows inside the reset protection window.

For the load-step tests the plant also keeps the time of each phase's
peak current since the extremes were last cleared, and the harness can
record every rail's output once per cycle. ``TestEnv::step_figures`` turns
such a record into the figures of a step: the peak deviation, the recovery
time and the bumpless criterion at each hand-back (see the test plan).

The plant is integrated with explicit steps of at most 0.5 ns. A step always
ends on a switching event, so the volt-seconds applied to every inductor are
exact to the delay line's 78.125 ps grid.

===============  ==========  ==========  ==========  ============================
parameter        small rail  large rail  large rail  note
                 0           0           1
===============  ==========  ==========  ==========  ============================
use              memory      core        auxiliary
phases           6           12          4           large build phases 0-11 and
                                                     12-15
inductance       150 nH      120 nH      150 nH      per phase
DCR              0.5 mOhm    0.3 mOhm    0.5 mOhm    per phase
capacitance      1.5 mF      6.0 mF      3.0 mF
ESR              0.05 mOhm   0.03 mOhm   0.03 mOhm
full load        150 A       600 A       160 A       "100%" in the tests
===============  ==========  ==========  ==========  ============================

Vin is 12 V unless a test changes it. The switching period is the reset
value of PWM_PERIOD, 400 cycles (1 MHz per phase).

The output capacitance is a board setting that the controller cannot
measure, so the bring-up programs it as a board's firmware would. The
common start helper (``TestEnv::start_rails``) writes each rail's NLT_COUT
from the plant's figures before the commit that sets the setpoint and
before the rail is enabled. VALUE is C in 10 uF units and TAU is C x ESR in
ns, which gives the words of the transient response's table of boards (for
example 0x004B0096 on small rail 0). The light-load tests' own start to the setpoint does
the same. A test that enables its rails by other means, and the register
tests, which read the reset values before any bring-up, keep the reset
value of 1.5 mF. The transient tests write their own NLT_COUT after
the start, and theirs holds from there.

Core-rail boards
----------------

No controller keeps a full-load release on the boards above inside the
50 mV overvoltage window, because the output capacitance is too small for
the energy in the inductors. So each build also has an accelerator
core-rail board, which the ``nlt_core_step_*`` tests put on rail 0 in place
of the build's own rail 0. It keeps that rail's phases, inductors and full
load and has a larger, lower-ESR output capacitance.

We sized the capacitance for the release from 100% to the light load of the
transient tests (10% small, 25% large), so dI is 135 A and 450 A. While a
blank holds the stages off, the phase currents fall through the body diodes
at S = N (Vout + 0.6 V) / L together. The load falls over the 0.5 us edge,
so at its end the phases still carry dI - S x 0.5 us too much, and the
charge of that excess puts at least

    (dI - S x 0.5 us) x dI / (2 S C)

on the capacitor, plus the excess times the ESR at the edge's end. We chose
C so that this bound is at most half the window at the lowest setpoint of
the tests (0.6 V), which leaves the other half for the detection threshold
and the samples before the blank starts.

===============  ===========  ===========
parameter        small core   large core
===============  ===========  ===========
phases           6            12
inductance       150 nH       120 nH
DCR              0.5 mOhm     0.3 mOhm
capacitance      8.0 mF       40 mF
ESR              0.03 mOhm    0.01 mOhm
full load        150 A        600 A
bound at 0.6 V   22.8 mV      22.2 mV
bound at 0.75 V  20.1 mV      19.8 mV
bound at 1.0 V   16.7 mV      16.7 mV
===============  ===========  ===========

The compensator coefficients of the core boards come from the same design
script as the others (``dv/tb/comp_design.py``), which lowers the crossover
to about 21 kHz (small) and 14 kHz (large) on the larger capacitance.

Converters and delay line
-------------------------

The error ADC converts each rail once every 16 cycles. The conversion starts
``latency`` cycles (8 by default, at most 16) before its sample is delivered
in the rail's arrival cycle of the 16-cycle frame (5 for rail 0 and 13 for
rail 1 by default). A test can move a rail's arrival. The port carries one
sample per cycle, so two rails never arrive in the same cycle, and a move
made in the cycle before the next conversion start only delays that rail's
next sample. It takes the output voltage and the DAC code at its start
and returns ``round((0.25 mV x dac_code - vout) / 0.5 mV)`` plus an offset,
saturated to -256 and +255. Optional Gaussian noise is off in every test. A
rail's converter can stall, which stops its conversions until it is resumed.

The current ADC samples a phase's inductor current at each ``istrobe`` and
delivers ``64 + I / 62.5 mA`` four cycles later. Strobes that meet queue up,
one sample per cycle. For the error cases of lvr_isn a test can drop the
sample of a phase's next strobe, deliver it twice, move a queued sample to
a later cycle with another code, or put a sample on the port that no strobe
caused. A per-phase offset and gain model a current monitor that reads
wrong (an injected overcurrent is a phase reading full scale).

The Vin ADC delivers each rail's code (5 mV LSB) every 32 cycles and the
temperature ADC one phase every 4 cycles (50 degrees C by default). A
phase's sensor can be left out or held at a fixed code (0 for a shorted
sensor, 1023 for an open one). Every converter can inject samples with an
out-of-range channel on cycles its own traffic leaves free.

The delay line places a change of ``pwm_level`` at the clock edge where it
changes plus the ``fine_code`` of the cycle before that edge, times 78.125
ps. ``pwm_drive`` and ``stage_en`` act at the edge itself.

Pin checks
----------

The pin checks work on the stage states that the delay line produces, in
femtoseconds, and use nothing from the RTL's own assertions. A pulse is an
interval in which the stage is high.

* Every pulse lasts at least PWM_MIN_ON and every gap from a falling edge to
  the next rise at least PWM_MIN_OFF.
* The high time inside each of a phase's own periods is at most
  ``floor(PWM_MAX_DUTY x L x 32 / 1024)`` guard units, L being the period's
  length in cycles. The period starts come from the monitor (the rail's
  ``pwm_period_start`` plus the phase's ``phm_offset``) and are shifted by the
  most common delay from a period start to a rise, so the windows line up
  with the pins.
* No pulse rises on a phase that could not start one in each of the four
  cycles before the edge: its rail not in SOFTSTART, ON or SOFTSTOP,
  ``prot_shutdown`` or ``prot_hold_low`` high, or ``prot_phase_fault`` set.
  The four-cycle allowance covers the PWM's own pipeline.

Tests keep the limits they commit in the harness, so the checks follow a
change of PWM_MIN_ON, PWM_MIN_OFF or PWM_MAX_DUTY. The harness counts the
rises, falls and duty windows it has judged, so a test can show that the
checks ran through the interval it is about.

Register access
---------------

The APB driver runs a setup and an access phase per transfer and samples
PREADY, PRDATA and PSLVERR at the edge that ends the access. It has a 64-cycle
limit for PREADY. Every address, field, reset value, write mask and access
type comes from ``sw/lvr_regs.h``. The register tests expand the header's
description tables into the full map of the build.

Monitor and scoreboard
----------------------

``lvr_top_mon`` is bound into ``lvr_top`` and connects by name to the signals
listed in the unit interface table of the specification. At every rising edge
it passes the stream records (``efe_*``, ``comp_*``, ``ff_*``,
``pwm_ph_ton``) and the per-rail and per-phase levels (``prot_state``,
``ref_dac``, ``phm_offset`` and so on) to C++. The values are those of the
cycle that the edge ends.

The scoreboard feeds the same stimulus to the reference model and checks:

* every calibrated sample against ``EfeModel``, 3 cycles after its
  ``eadc_valid``;
* every compensator record against ``comp_step`` with the context captured at
  the boundary (bank from ACTIVE_BANK and ``comp_swap_taken``, phase count,
  duty ceiling), 11 cycles after the boundary, including the commit and swap
  flags;
* every on-time record against ``FfRail``, 3 cycles after its compensator
  record, with the command filter fed by the records seen and filled with the
  preset command of the model's start record;
* the DAC code at every sample against ``RefModel``;
* every APB response against ``RegModel``, and the read data of every
  register that the model owns (RW, SH, BK, CMD);
* every applied on-time against the guarded request of the command that the
  phase latched at its period start (see below).

The current path has its own part of the scoreboard. The monitor passes the
lvr_isn inputs (``iadc``, ``tadc``, ``istrobe``, ``pwm_strobe_ton``,
``pwm_strobe_de``), the record stream, the totals, ``bal_trim``,
``prot_oc_cut`` and the configuration buses of lvr_isn, lvr_bal and the
overcurrent fields of lvr_prot. A cycle model of lvr_isn predicts every
record 10 cycles after its sample or retirement enters, field by field,
and the three event pulses one cycle after their cause. While a rail's
Vin, DAC code, period or VF has changed within the last 16 cycles, the
duty and period average of either factor set are accepted. From the
records it keeps ``isn_phase_i`` (one cycle later) and each rail's total
and count (two cycles later), and compares them in every cycle. A cycle
model of lvr_bal takes the record stream and the totals and predicts
``bal_trim`` in every cycle. Every sample record is also judged by the
phase overcurrent rule: an event must raise ``prot_oc_cut`` of its phase
exactly 4 cycles later, and one that completes the programmed count on a
running rail must show phase overcurrent in STATUS and the phase fault 5
cycles later. The per-pulse check takes ``bal_trim`` and ``prot_oc_cut``
from the same monitor calls.

A record that is due and never arrives is an error at the end of the test.
The monitor does not carry the loop-identification injection (``tel_inj``).
The telemetry tests compute it instead: a tap on the current-path monitor
calls feeds the loop identification model with the measured rail's error
samples from the start, and the scoreboard asks it for the injection of
every boundary. Other tests run the compensator with an injection of zero.

The current estimate of lvr_isn is judged against the plant. In every
cycle in which a phase is not stopped, from its first rise after it
starts, ``isn_est`` must be within the specification's bound of the plant's
inductor current limited below at zero. The scoreboard builds the bound's
terms from the plant: the time since the strobe of the last correcting
sample, the largest Vin and output errors of the converters' codes and
the reference over that time (and the freewheel drop against VF while the
stage is off), the plant's series resistance times the current, and the
sum of the current's moves. A stopped phase must read zero.
``isn_est_total`` must equal the sum of its rail's ``isn_est`` three cycles
earlier (four in the large build), and ``isn_cap`` follows the
specification's refresh pointer and high-time rule exactly. With the
estimate present, the per-pulse check takes the cap of the cycle before
the rise decision into every normal pulse. The transient part compares
``nlt_load_est`` and its valid pulse with the load estimate of each error
sample and builds every fill from the ``nlt_load_est`` seven cycles before
it. A build whose lvr_top has none of these nets leaves them unjudged, and
the tests that need them fail.

The same tap keeps the telemetry model. It replays lvr_tel's sequencer
cycle by cycle, counting frames from the first cycle after the internal
reset, and gives each operation the inputs of its own issue cycle (the
latest error sample and DAC code, ``ff_vin``, the totals, ``isn_phase_i``
and each phase's latest ``isn_mid`` and ``isn_duty``). The cycles that
loop identification takes from the list come from the tap's own model of
the measurement. The model carries the samples through windows, min/max,
energy and the snapshot, and a test reads the snapshot registers and
requires each to equal the model's value.

The phase count tests keep a tap of their own in ``dv/tb/tests_phm.cpp``,
chained into the current-path and transient monitor calls like the
telemetry tap. In every cycle it reads each rail's ``isn_total`` and
``isn_total_valid``, ``prot_run``, the sequencer state, ``phm_track``,
``phm_fast``, ``ff_droop`` and each phase's ``phm_active``,
``phm_ramping``, ramp scale and offset. From these it keeps the phase
manager's filter as the specification states it and judges every change of
the active set (see the test plan). The same tap records the lowest plant
current of each added phase while it ramps in, and the range of
``ff_droop`` and of the totals over a measurement window for the load-line
points.

The per-pulse check follows lvr_pwm's specification cycle by cycle. Per
rail it keeps the counter, the taken, next and in-use periods with their
command generations and the limits of the latest flagged record. Per phase
it keeps the two offsets, the settle count, each period start with its
length, and the request with its trim, ramp scale, dither accumulator and
duty limit. When ``pwm_ph_ton_valid`` reports a pulse, the check takes the
request pending at the pulse's rise at the pins, shortens it to the time
left in its period and applies the first cycle of the pulse without
permission or with ``prot_oc_cut``, and requires the exact on-time. So
re-spacing, period changes, ramp-in and shed cuts are predicted too. A
pulse of a period that meets an overlap is only held to the guard's
bounds. The check also requires ``pwm_level`` as the monitor sees it to
agree with the pulse at the pins.

Reads of STATUS (NLT_EVENT and PHM_FAST), NLT_STATUS, ISN_TOTAL and
PH_CURRENT are compared with the values the models give for the cycle of
the read's setup phase. The event bits and the NLT event count follow
``nlt_event`` and ``phm_fast`` and every W1C of STATUS, the phase count and
event state follow the checked ``phm_count``, ``nlt_overlap`` and
``nlt_blank``, and the currents come from the current model.

Compensator coefficients
------------------------

The tests load the coefficients of ``dv/tests/cases/comp_coefficients.txt``
into the inactive bank and swap them in. ``dv/tb/comp_design.py`` generates
the file from the plant table above:

1. The loop is modelled in the sample domain: the averaged power stage with
   unit modulator gain (feed-forward makes the average switch-node voltage
   equal to u), the LC filter with DCR, switch resistance and ESR discretized
   with a zero-order hold at 25 MHz, and a delay of
   ``8 + 22 + P/N + 8`` cycles rounded to whole samples (conversion, the
   chain from ``eadc_valid`` to the on-time command, the wait for the phase's
   next period start and half a sample of hold).
2. The compensator is the parallel form of the specification with the
   register scalings: e in 31.25 uV, u in 2^-14 V and the accumulator in
   2^-12 u LSB, so a gain K in V/V is ``K x 2^26 x 31.25e-6`` in register
   units.
3. A Nelder-Mead search chooses Kp, Ki, Kd and the pole for a crossover near
   40 kHz, at least 50 degrees of phase margin, 10 dB of gain margin, a
   high-frequency gain ``Kp + 2 Kd / (1 + p)`` of at most 8 V/V, and a
   damping ratio of at least 0.35 for every closed-loop pole below 1 MHz,
   while it pushes the integrator gain up. The damping constraint matters
   because the high-Q LC resonance hides a poorly damped closed-loop pole
   from the open-loop margins.
4. The integrator gain is then halved. With the full gain the closed-loop runs
   wandered slowly between -1 and +1 code at 1.0 to 1.2 V on the small build.

The file lists the margins, the velocity gain and the worst damping of each
set. The result has a velocity gain of about 8e4 to 1e5 per second, so a
ramp of SS_SLEW 0x40 (1.56 V/ms) trails by about 20 mV in continuous
conduction and more in diode emulation.

Limits of the harness
---------------------

The plant has no ESL, no input impedance and no coupling between phases, and
the power stage has no dead time. The load current is ideal. The duty check
of the pin checks relies on period starts rebuilt from ``phm_offset``, which
runs one rail period ahead of lvr_pwm's own offset after a re-spacing.

The loop model of the coefficient design counts the wait for the next
period start and the command filter at its reset length of 16, but not the
averaging of each phase's on-time over its own period, which adds about
half a period of delay. The committed sets have 52 to 54 degrees of phase
margin in that model. The model is of forced continuous conduction only. In
diode emulation at light load the gain from on-time to output is different,
and the loop there is slower and less damped than the margins suggest.
The coefficients are designed for every phase of a rail switching. With
fewer phases the output filter's inductance is higher and the plant's gain
above its resonance drops in proportion, so the phase count tests add a
gain table of N/n (see the test plan). Its Q2.10 format stops at 4.0, so a
rail of more than four phases down to one phase runs below its designed
crossover, and every phase count adds the wait for the next period start
of P/n to the loop's delay.

With the harness coefficients the loop is slow next to diode-emulation
start-up: a rail started into a load at the default soft-start slew falls
behind its ramp. Undervoltage is not judged during soft-start, so the rail
still reaches ON, and the integrator preset at the end of soft-start takes
up the difference.
