Top-level test plan
===================

The top-level tests run on the closed-loop harness (see the harness
document) for both builds, so every test below exists twice, as
``top_small.<name>`` and ``top_large.<name>``. ``make test`` builds both
harnesses, runs every test of ``dv/tb/tests.txt`` in its own process with a
timeout, as many at a time as the machine has cores (``TOP_PAR``), and joins
their logs in list order into ``top_small.log`` and ``top_large.log`` in the
results directory. Each test prints one ``RESULT`` line and its measured
figures on ``FIGURE`` lines. The harness document gives the order of the
queue, the coverage data that every test leaves and the time limits.

Every test has a cycle watchdog. Every test also ends with the same checks,
and fails on any of them:

* the pin checks of the harness (minimum on and off time, maximum duty per
  own period, no rise on a blocked phase);
* the scoreboard, which compares every calibrated sample, compensator record,
  on-time record, DAC code and APB response with the reference model;
* every record due from the pipeline has arrived.

The seed is 7 (``TOP_SEED``). The register traffic test is the one that draws
from it. The converters have no noise, so the closed-loop tests are directed.

Test conditions
---------------

Every test runs with the registers' reset values, apart from the settings
it is about. In particular the protection window stays at the reset value
of PROT_VOUT (overvoltage and undervoltage at 100 codes, 50 mV, release at
20 codes), so a test that moves the output further than that trips, and
the trip is a finding. A rail starts at the reset value of SS_SLEW (0x40,
1.56 V/ms) with coefficients from the harness's coefficient file, under a
light start load: 3% on the small build up to 0.8 V and 10% above it, 1% on
the large build below 0.6 V and 3% above it. After ON the tests wait
100 us and ramp the load to their own value at 1 A/us. The linear loop
follows that rate inside the window, and faster load changes are the job of
the nonlinear transient response (see its section below).

Target 1
--------

``target1_vVVVV_lLLL`` runs both rails of the build at one setpoint (0.5,
0.75, 1.0 or 1.2 V) and one steady load (10, 50 or 100% of the rail's full
load), twelve tests per build. After the start and the load ramp the loop
settles for 200 us, and 16,400 cycles (1,025 samples per rail) are measured.
A point passes when, on every rail:

* the mean plant output (time average, sub-cycle) is within 0.5 mV of the
  setpoint, since the load line is zero;
* every error ADC code is -1, 0 or +1;
* the DAC code does not change;
* there is no limit cycle;
* the mean applied on-time of the rail's pulses equals the mean of the
  commands they latched within 2/512 cycle, so the dither carries the
  sub-LSB bits (the first invariant of the specification).

**Limit cycle.** The window is trimmed to a whole number of switching
periods (1,000 samples, 40 periods of 25 samples). The amplitude spectrum of
the code sequence, mean removed, is computed at every bin. Bins at multiples
of the switching frequency carry the aliased ripple, which is not a loop
oscillation, and are reported separately as ``ripple_line_lsb``. Every other
bin must stay at or below 0.25 LSB (``line_lsb``). A loop that toggles between
two adjacent codes with a 50% duty has a fundamental of 0.64 LSB, so it fails.

Printed figures: mean error in mV, code range, largest off-harmonic line,
largest ripple line, DAC span, u span in LSB, output span in mV, and the two
mean on-times.

Registers and reset
-------------------

=========================  ====================================================
test                       checks
=========================  ====================================================
reg_reset_values           every register of the header map reads its header
                           reset value (TIMESTAMP instead advances by 103 in
                           103 cycles); the model's map agrees with the header
                           on reset value and access type
reg_access_types           RO refuses writes and keeps its value; RW and SH
                           keep exactly the header's write mask for three
                           patterns; W1C and CMD read zero; the active bank
                           refuses writes, the inactive bank takes them
reg_pslverr                every unmapped word of the 4 KB space refuses read
                           and write, with zero read data; byte offsets are
                           ignored; each partial strobe is refused without
                           effect; a write to ID is refused; PHASE_MAP is
                           refused in the small build
reg_commit_boundary        with the error stream stalled, COMMIT stays pending
                           and no record carries the commit flag; the first
                           boundary after the stream resumes carries it, and
                           COMMIT_PENDING clears
reg_bank_swap              active bank refused, swap pending refuses both
                           banks, a second request is accepted without effect,
                           the swap waits for a boundary, ACTIVE_BANK flips and
                           the protection follows the new active bank
reg_phase_map_lock         PHASE_MAP refused with EN set, while the rail runs,
                           and accepted once the rail is OFF again (large);
                           refused in the small build
reg_random_traffic         3,000 seeded accesses over the map, unmapped words
                           and partial strobes, every response and owned read
                           checked by the register model
cvt_drop_count             out-of-range channels on all four converters set
                           CVT_STATUS, count in CVT_DROP0/1, raise irq when
                           unmasked, and W1C clears one bit and its count only
reset_mid_traffic          rst_n in the access phase of a write while a phase
                           of rail 0 is high, with a dropped temperature
                           sample recorded and, on the large build, rail 1
                           latched by overtemperature: during reset PREADY,
                           drive, stage enable, istrobe, irq, fine code and
                           DAC are low; afterwards registers and every
                           sequencer are at reset and CVT_STATUS, the drop
                           counts and every rail's STATUS, FIRST_FAULT,
                           RETRY_COUNT, LOST and captures read zero; a write
                           whose access phase is the first cycle after the
                           internal reset completes, and an error sample in
                           that cycle reaches lvr_efe 3 cycles later
reset_short_mid_traffic    rst_n low for one cycle, one cycle after an error
                           sample of the last rail while every rail
                           regulates, so the internal reset ends inside that
                           sample's six-cycle load estimate (PREADY is high
                           again three cycles after the reset cycle). The
                           reset falls between pulses and leaves no
                           converter sample in the two cycles by which the
                           internal reset outlasts rst_n. No load estimate
                           follows, every rail is OFF with DAC 0, and once
                           the outputs have discharged below 1 mV the rails
                           start again and regulate for 50 us
reset_short_power_up_lenN  power-up with rst_n low for the first N edges, N
                           from 1 to 6: the first error sample of every rail
                           reaches lvr_efe 3 cycles later with e = 16 x code,
                           and every rail starts and regulates for 50 us
=========================  ====================================================

A rail regulates when it stays ON with no fault bit in STATUS and its
output stays inside the reset protection window around the setpoint. The
scoreboard restarts at the reset in both ``reset_short_`` tests and judges
every record and access after it, and any bound checker that fires stops
the run. The harness starts from all-zero state, so at power-up no sample
precedes the reset. The first error sample reaches lvr_nlt in cycle 16 or
later, after the internal reset of every N has ended, so these tests show
that the checkers' reset-cleared histories stay quiet after a short reset
but do not reach a history from before it.

Sequencing and reference
------------------------

=========================  ====================================================
test                       checks
=========================  ====================================================
soft_start_stop            soft-start at 20% load lands the DAC on the
                           setpoint; the hand-over meets the bump limit below;
                           soft-stop passes SOFTSTOP and ends in OFF with DAC
                           0 and every phase undriven
interleave_at_start        at a start every phase of the rail takes its target
                           offset ``(j P round(2^16/n)) >> 16`` at once, and
                           the first pulses do not rise together
softstart_handover         at 0, 20 and 60% load the rail stays ON through the
                           hand-over and meets the bump limit below
slew_exact_endpoint        up and down slews (0.9013, 0.6502, 0.75 V) end with
                           the DAC exactly on the setpoint code and the output
                           within 0.5 mV
margining                  margin high and low move the DAC by exactly the
                           programmed codes and the output follows
prebias_start              start into 0.5 V with a 0.75 V setpoint and no load:
                           no phase current below zero during soft-start and
                           no discharge of the output below 0.49 V
restart_into_prebias_load  a hiccup restart into a partly discharged output at
                           3% load reaches ON
command_filter_lenL        small build, for FF_CTRL.FILT of 0 to 4 (L = 1, 2,
                           4, 8, 16): a start into a 0.5 V pre-biased output,
                           where the preset command is far from zero; the
                           first 2L + 4 run records' on-times equal the
                           filter of the specification filled with the preset
                           command ``(d x 16777 + 2048) >> 12`` at the start
                           record (the figure line also prints what a filter
                           of zeros would give); then FILT changes to
                           (FILT + 2) mod 5 while the rail regulates, and the
                           rail stays ON with the scoreboard checking every
                           record of the refilled history
=========================  ====================================================

**Hand-over limit.** The limit is the reference generator's soft-start
hand-over rule: from the cycle in which the DAC code reaches the setpoint,
the output never departs further from the setpoint than it was in that
cycle, plus 1 mV.

Corner cases and design review
------------------------------

=============================  ================================================
test                           checks
=============================  ================================================
commit_mid_transient           a bank swap and a setpoint commit 300 cycles
                               into a 10% load step; the swap is taken, the
                               rail stays ON and settles within 0.5 mV; the
                               scoreboard checks every sample's set
vin_uv_during_softstart        Vin at 7 V during soft-start with retry: the
                               rails wait while Vin is low and restart when it
                               returns; VIN_UV set with its capture below the
                               threshold, no UV, RETRY_COUNT counts
integrator_clamp_max_duty      Vin falls under a 1.2 V setpoint at 20% load,
                               10 mV at a time below 1.5 V, until u clamps at
                               the duty ceiling (RAIL_STATUS and
                               ``comp_clamp_hi``), then returns in 5 mV steps
                               at 5 mV/us to 1.5 V, so that feed-forward's lag
                               adds no line transient of its own, and later
                               to 12 V; the output settles within 0.5 mV. Then a
                               reference step of the same size (setpoint
                               lowered by the sag, then raised back at the
                               largest REF_SLEW): the overshoot after the
                               release must not exceed the step's overshoot,
                               as the compensator's anti-windup rule states
ramp_during_phase_add          two phases enabled during a 0.75 to 0.85 V
                               ramp: they ramp in without negative current, the
                               ramp lands on the code, the count is right and
                               the output settles
commit_swap_arrival_phases     the error samples' arrival phase is stepped
                               through all 16 values (rail 1 by two, so the
                               relative phase sweeps too) and at each a swap
                               and a commit land one cycle before, at and after
                               the predicted boundary; all 16 swaps are taken
                               and the scoreboard checks every record
trim_sub_lsb                   REF_TRIM of 24/16 DAC LSB (0.375 mV, 0.37 mV
                               modulo the ADC LSB): codes within -1..+1, no
                               limit cycle, DAC constant, mean within 0.5 mV of
                               the trimmed setpoint
ref_trim_commit_generation     REF_TRIM goes from its reset word to trim 12
                               with hysteresis 7, then to trim 40 with no
                               hysteresis, and back, each by one commit whose
                               COMMIT access phase is 1 to 16 cycles ahead of
                               the boundary that takes it. The sample at that
                               boundary still rounds with the old trim and
                               hysteresis, so only the trim of 40 moves the
                               code (by 3). The DAC code sequence at the pins
                               must equal the model's, and the model must move
                               the code twice a round
downslew_light_load_de         light-load diode emulation at 2% load, 1.0 to
                               0.8 V at 10 mV/us with the default window:
                               ``ref_down`` rises, no OV, the rail stays ON and
                               ends within 2 mV
ov_trip_release                a current forced into rail 0 raises OV (hiccup):
                               every phase of the rail low during the hold, the
                               hold releases, the rail restarts; STATUS,
                               FIRST_FAULT and the capture show OV and W1C
                               clears it
eadc_stall                     rail 0's error stream stops while regulating: no
                               rise later than 72 cycles after the last on-time
                               record; loss of feedback raised; the hiccup
                               restart does not switch while stalled; the rail
                               returns to ON once samples resume
ov_hold_stalled_stream         OV (latch) on rail 0 from a forced current, and
                               the error ADC stalls in the hold:
                               ``prot_hold_low`` high for exactly PROT_OV_HOLD x
                               1024 cycles (reset value, 102,400),
                               ``prot_shutdown`` then, every phase of the rail
                               off within 8 cycles, the rail LATCHED and quiet
                               for 20,000 cycles, no loss of feedback
period_change_running          PWM_PERIOD committed to 200, 600 and back to 400
                               while the rails regulate at 30% load: each is
                               taken, the period starts of each rail's first
                               phase are that far apart, the rail stays ON and
                               the mean output is within 0.5 mV
ff_period_out_of_range         PWM_PERIOD 2000 and then 100 committed while
                               the rails regulate at 0.75 V and 30% load: the
                               rails run periods of 1333 and then 200 cycles
                               (the period starts of each rail's first active
                               phase that far apart), every on-time record
                               and eight LAST_TON reads over 40,000 cycles
                               match the model's command for the taken
                               period, no fault, and the output stays within
                               the reset PROT_VOUT thresholds of the reference.
                               The rails reach each out-of-range write through
                               in-range periods, each move small enough that
                               the board's open-loop swing stays within half
                               the 50 mV window, and no move may fault
relative_arrivals              rail 0's arrival in the 16-cycle frame steps
                               through all 16 values and, on the large build,
                               rail 1 follows it by 1 to 15 cycles (offset 0
                               cannot occur on one port, so the last step
                               repeats 1); each move only delays a sample. At
                               each step a swap and a commit land one cycle
                               before, at and after a boundary, and all 16
                               swaps are taken per rail. Every on-time record
                               comes at most 24 cycles after the
                               ``eadc_valid`` of its sample
phase_rampin_no_negative       a phase enabled at 5% load ramps in without
                               negative current and the ramp ends
hs_short_startup               phase 0's high side shorted before the rail
                               starts at 0.75 V: OV hold within 20,000 cycles,
                               every phase of the rail low, no phase ever high
vin_uv_no_false_uv             VIN_UV on retry, UV on latch: a sag to 7 V shuts
                               the rail down, it waits and restarts, and the UV
                               bit and capture stay empty
efe_outlier_filter             EFE_OUTLIER threshold 20 codes with at most 1, 2
                               and 3 replaced samples while rail 0 regulates:
                               one-sample glitches of +40 and -40 codes and a
                               5-sample step of +40 codes at the error ADC; the
                               outlier flag of every sample, COUNTS[31:16] and
                               the replaced part of the step (equal to the
                               limit) match the rule applied to the codes sent;
                               STATUS.EFE_OUTLIER set
fault_pair_oc_uv               a current sample of a rail 0 phase moved onto
                               the decision cycle of a full-scale error sample:
                               phase overcurrent (latch, count 1) and
                               undervoltage (hiccup) fire in one cycle and
                               latch wins
fault_pair_ot_vin_uv           a rail 0 sensor one code over OT_TH (latch) and
                               a 7 V Vin sample (hiccup) reach lvr_prot in one
                               cycle, with the Vin converter at one sample
                               every 33 cycles so that the two streams meet;
                               latch wins
fault_triple_one_cycle         phase overcurrent (hiccup) in D, overtemperature
                               (hiccup) in D + 1 and overvoltage (latch) in
                               D + 2 on rail 0, the last found in WAIT; the
                               rail latches at the end of the hold
prebias_enable_sweep           16 starts to 0.75 V into an output held at
                               0.4 V while OFF, RAIL_CTRL.EN written once at
                               each cycle of the 16-cycle sample frame, so
                               that the sample nearest to ``prot_start``
                               falls at every offset from S - 8 to S + 7:
                               every rail reaches ON, no STATUS bit, no phase
                               driven before the ramp's DAC code is within
                               half an error LSB of the output, no negative
                               phase current before ON
ov_hold_no_limit_release       PROT_OV_HOLD 0, hiccup for every class: rail 0's
                               error samples forced to three of -200 codes
                               and then +255. The hold begins in D + 1 of the
                               first and ends in D + 1 of the first +255
                               sample, the rail is in WAIT and restarts
                               exactly PROT_RETRY wait x 1024 cycles later
                               with RETRY_COUNT 1
ov_hold_disable                the same trip with every later sample at -256:
                               the hold runs on, RAIL_CTRL.EN cleared 5,000
                               cycles later takes the rail to OFF in the
                               cycle after the enable falls at the unit, no
                               ``prot_hold_low`` and no drive on its phases
                               after that
softstop_forced_conduction     soft-stop from 0.75 V at no load, once with
                               DE_EN clear and once set: every active phase of
                               rail 0 driven low between pulses in SOFTSTOP,
                               ``ref_down`` high, the output within 30 mV above
                               the reference while it is at least 150 mV (at
                               most 40,000 cycles after entry with DE_EN set)
                               and below 30 mV at the end
=============================  ================================================

The ``fault_`` tests, ``prebias_enable_sweep`` and the two ``ov_hold_``
tests with forced samples run the lvr_prot reference model beside the
design. It
is fed in every cycle with the unit's inputs as the monitor sees them (error
samples, Vin, temperature, current records and totals, the reference's
flags and the enables), and the state, STATUS, FIRST_FAULT and the sequencer
outputs of every rail are compared in every cycle from before the start. At
the end the captures, LOST and RETRY_COUNT are read over APB and compared
with the model. CAP_TIME holds the block's timestamp, so each capture's time
is compared as its distance from the model's decision cycle, which must be
the same for every capture.

The ``prot_commit_sweep_`` tests put the commit generation case on the
closed loop. The rail regulates at 0.75 V and 3% load with the old settings
committed (thresholds and hiccup for every class, PROT_RETRY wait 0 and
count 3) and the new ones in the shadows (latch for every class). One error
sample, with ``eadc_valid`` in port cycle T, is forced to a code between the
two thresholds, and the samples around it come from the plant. COMMIT is
written with its access phase in one cycle from T - 19 to T + 8, one
placement after another, and the rail is brought back to ON and the old
settings committed again before each.

The expected outcome of a placement comes from the boundary that carried the
commit flag (``comp_boundary`` with ``reg_commit_armed``, confirmed by the
compensator record 11 cycles later). A new copy visible by the sample's
``efe_valid`` decides it with the new threshold, so no fault fires, and a
later copy leaves the old threshold and the hiccup in force. The rail's
state, ``prot_hold_low``, ``prot_start`` and STATUS are compared with the
specification's cycles in every cycle from the COMMIT access to the restart
(or to T + 96 when nothing fires), and STATUS and the class's CAP_VALUE are
read back after each placement. No placement may latch the rail. The sweep
must meet both generations, and every placement prints its outcome on a
figure line.

=============================  ================================================
test                           checks
=============================  ================================================
prot_commit_sweep_ov           rail 0, PROT_VOUT 0x00780514 (OV_TH 20 codes,
                               OV_REL 5) committed with hiccup and 0x00780578
                               (OV_TH 120) in the shadows with latch, the
                               sample at -60 codes. With the old copy OV
                               fires in D = T + 5, the hold runs from D + 1,
                               the next sample releases it, the rail is in
                               WAIT one cycle and ``prot_start`` follows;
                               with the new copy the rail stays ON with no
                               STATUS bit. The capture holds the sample's
                               ``efe_err``
prot_commit_sweep_ov_rail1     large build, the same on rail 1 with rail 0 at
                               its reset protection settings
prot_commit_sweep_uv           rail 0, PROT_VOUT 0x00141464 (UV_TH 20 codes)
                               committed with hiccup and 0x00781464 (UV_TH
                               120) in the shadows with latch, the sample at
                               +60 codes. With the old copy UV fires in D,
                               the rail is SHUTDOWN in D + 1, WAIT in D + 2
                               and starts in D + 3; with the new copy it
                               stays ON
prot_commit_sweep_uv_rail1     large build, the same on rail 1 with rail 0 at
                               its reset protection settings
prot_commit_retry_budget       every class retries, PROT_RETRY wait 0 with
                               count 255 committed and count 0 in the
                               shadows, RETRY_COUNT 0 before each placement.
                               Rail 0 with PROT_VOUT 0x00140578 (UV_TH 20
                               codes) committed and 0x00780578 (UV_TH 120) in
                               the shadows, a sample at +60 codes and COMMIT
                               in T - 4, applied at the sample's own
                               boundary: UV fires with the old copy, the rail
                               is WAIT in D + 2 and starts in D + 3 with
                               RETRY_COUNT 1. Then PROT_VOUT 0x00780514
                               (OV_TH 20 codes) committed and 0x00780578 in
                               the shadows, PROT_OV_HOLD 3, a sample at -60
                               codes and COMMIT in T + 12, applied at the
                               release sample's boundary after the decision
                               (rail 1 in the large build): the hold ends at
                               the release, the rail is WAIT one cycle and
                               starts with RETRY_COUNT 1. The boundary that
                               carried the commit is checked, and neither
                               placement may latch
=============================  ================================================

A period change is a disturbance for the board. In the first period at the
new length every phase keeps the offset of the old spacing, so it starts
from the old valley current, and its mean current moves by half the change
of its ripple. On the small board a commit from 400 to 1333 cycles at 0.75 V
moves the rail current by 33 A, which rings through the output capacitance
with Z0 = sqrt(L / (n C)) = 4.1 mOhm to an open-loop swing of 134 mV (106 mV
on large rail 0 and 77 mV on large rail 1). The six long pulses of that
first period are latched within 0.83 us, and alone they lift the small rail
69 mV even if every later pulse were dropped, far faster than a loop that
crosses over at 46 kHz can act. The rail trips overvoltage. The
out-of-range period tests therefore reach each write through in-range
periods, moving by at most the period change whose open-loop swing is half
of the 50 mV window (174 cycles on the small board and 220 on the large
one). They print the swing of the direct change and the worst output seen
on the way. ``dcm_period_out_of_range`` runs at 1% load because at 200
cycles the large boards' critical current is 2.9% of full load, and at 2%
a rail would sit at 0.68 of it, above the 0.66 at which discontinuous mode
is left.

Current path
------------

The current-path tests run every rail of the build, the large build with
phases 0-11 on rail 0 and 12-15 on rail 1. A rail's per-phase full scale
is its full load divided by its phase count (25, 50 and 40 A). The current
limits come from the requirements: target 3's 2% of per-phase full scale in
200 us, and target 4's 0.5% of full scale for every current the block
reports, since the totals and ``isn_phase_i`` feed telemetry.

=============================  ================================================
test                           checks
=============================  ================================================
target3_pS_lLLL                plus and minus 10% DCR drawn per phase from
                               seed S (11, 12, 13, both signs on every rail)
                               at 10 and 100% load: with BAL_CTRL.EN clear
                               the imbalance settles for 300 us, then EN is
                               committed and the plant's period-average phase
                               currents are taken every switching period for
                               300 us. Every phase must be within 2% of
                               per-phase full scale of its rail's mean from
                               200 us on. Prints the imbalance before, the
                               settling time and the worst deviation after
                               200 us
bal_commit_generation          the DCR pattern of target3 seed 11 at 50% load,
                               started with BAL_CTRL.EN clear, KP 255 and
                               BAL_LIMIT 2047. On each rail, ten times, one
                               commit of EN, KP 16 and BAL_LIMIT 16 lands 1 to
                               10 cycles after a chosen current record (the
                               rail's error samples are delayed to put a
                               boundary there), and the wide set with EN clear
                               is committed back between landings. A record
                               whose commit lands after its read of the gains
                               (X + 2) and by its decision (X + 8) writes
                               nothing, so ``bal_trim`` stays within 16 in
                               every cycle. The six landings from 3 to 8 must
                               each fall inside a record, and balancing must
                               write a trim
isn_shed_fault_readd           one phase per rail shed by PHASE_EN at 50%
                               load, a step to 20%, phase overcurrent
                               (hiccup) from a phase whose monitor reads full
                               scale, restart, re-add and a step to 80%:
                               after each, the 20 us means of the totals and
                               of ``isn_phase_i`` against the plant, the
                               count against the phases that switch, no
                               current held by a phase that does not switch,
                               and total and count zero while the rail waits
isn_de_body_diode,             DE_EN at 2% load, 12 V to 0.75 V, with the
isn_de_synchronous             0.6 V body diode and with VF = 0 against a
                               plant with synchronous diode emulation: every
                               diode-emulation record's ``isn_avg`` against
                               the plant's average over that pulse's period,
                               within 0.5% of per-phase full scale. Prints
                               the error that d Vin / Vout alone would give
oc_phase_2mhz_0v5,             PWM_PERIOD 200 at 0.5 V and 1333 at 0.75 V,
oc_phase_300khz                50% load, one phase's current monitor reading
                               full scale against the reset PROT_OC (60 A
                               with the predicted ripple, count 3): every
                               cut lands on the delay line's
                               edges (a pulse in flight falls by edge K + 2
                               or at MIN_ON, otherwise the phase does not
                               rise for one period), a cut pulse reports the
                               on-time the pins show, and the fault comes
                               with the third event in a row and latches
toc_latch, toc_hiccup,         PROT_TOC at half of rail 0's full load and a
toc_retry                      ramp to 70%: capture above the limit,
                               FIRST_FAULT total overcurrent alone; latch
                               stays latched, hiccup keeps restarting and
                               stays up once the load is under the limit,
                               retry latches after three restarts
ot_top                         one sensor one code over OT_TH latches the
                               rail with its code and sensor captured and the
                               totals empty; at the release code the rail
                               does not start, one code below it does
two_classes_oc_uv,             a current sample moved so that its phase
two_classes_oc_ov              overcurrent (count 1) is decided in the same
                               cycle as a saturated error sample (UV or OV):
                               both STATUS bits, FIRST_FAULT both, both
                               captures, latch wins over hiccup
isn_err_unexpected             a sample of a phase that did not pulse, and a
                               repeated sample: ISN_UNEXP once each, no
                               record, W1C clears it
isn_err_overrun                one strobe's sample dropped: one ISN_OVERRUN
isn_err_temp_missing           one sensor without samples from reset, with
                               TC = 64: ISN_TEMP on every sample of its
                               phase, none once samples arrive
isn_err_temp_range             a sensor at code 0: ISN_TEMP on every sample,
                               none once back in range; at 1023 the rail
                               latches by overtemperature
=============================  ================================================

The lvr_prot unit bench checks the overcurrent rules cycle by cycle against
the model: the predicted peak at and around the limit (no inductance, Vin
at or below Vout, a retirement, the widest products), the cut exactly 4
cycles after the record, the consecutive count of the specification's
example with a non-event and a start in between, and total overcurrent
with the total and limit of the cycle after the pulse.

Telemetry and loop identification
---------------------------------

The telemetry tests read every value over APB through the register header,
always from a snapshot, and judge it twice. First against the reference
model of lvr_tel. The testbench replays the sequencer of the telemetry
specification cycle by cycle from the monitor: frame cycle 0 is the first
cycle after the internal reset (two edges after ``rst_n`` rises), operation
i of the list issues in frame cycle 1 + i unless loop identification takes
the cycle, and each operation reads its own inputs in its issue cycle (the
latest ``efe_err`` and ``ref_dac``, ``ff_vin``, the totals,
``isn_phase_i`` and the latest ``isn_mid`` and ``isn_duty``). The cycles
that loop identification takes come from the testbench's own model of the
measurement. So every snapshot register, TEL_WINDOWS and the energy
included, is compared exactly. Commands that act at a frame start
(snapshot, TEL_CTRL, TEL_CLEAR) are written 40 cycles into a frame, so the
model knows which frame start takes them.

Second, target 4 compares the averages of one whole window (TEL_CTRL at
reset, 256 frames, 81.92 us, aligned to the reset release) with the plant's
integrals over the same interval. The limit is 0.5% of full scale as the
telemetry specification defines it: 60 A per phase, 60 A x n for Iout and
72 W x n for Pout and Pin, n being the phases of the rail. Every test
checks that the rail is ON and at its load in the window, so a rail that
has fallen over cannot pass on zeros.

=============================  ================================================
test                           checks
=============================  ================================================
tel_t4_vVVVV_lLLL              continuous conduction at 12 V in: 0.5 V, 0.75 V
                               (50 and 100%), 1.0 V (20%) and 1.2 V (50%).
                               IOUT_AVG, POUT_AVG, PIN_AVG and the worst
                               PH_IAVG against the plant within 0.5% of full
                               scale, and every snapshot register against the
                               model
tel_t4_vin10_v0750_l050,       the same at 10 V and 14 V in
tel_t4_vin14_v0750_l050
tel_t4_de_v0750_l002,          diode emulation at 2% and 1% load with the
tel_t4_de_v1000_l001,          0.6 V body diode, and at 2% with synchronous
tel_t4_de_sync_v0750_l002      diode emulation (VF = 0)
tel_de_pin_500khz              the review's case: diode emulation at 12 V in,
                               0.75 V out, 100 nH and PWM_PERIOD 800, 2% load.
                               PIN_AVG against the plant's input power, and
                               the energy gained over four windows, as a mean
                               power, against the same. A figure line splits
                               the difference into its steps (see below)
tel_energy_long                625 us at 50% load after the start: the
                               energy since reset against the plant's input
                               energy since reset, as a mean power, within
                               0.5% of full scale, and against the model's
                               range
tel_energy_saturation          10% load: each rail's ``tel_energy`` loaded
                               ten frames of input energy below the positive
                               limit through Verilator's public access. E_SAT
                               clear while below, then the register holds the
                               limit and E_SAT is set over 16 more frames,
                               TEL_CLEAR.ENERGY zeroes the register and leaves
                               E_SAT set, and only its W1C clears it. Then a
                               0.75 to 0.6 V down-slew at no load in forced
                               conduction, with the register loaded at the
                               negative limit, drives the input power
                               negative and the register saturates there.
                               Every read against the model, which loads and
                               saturates the same way
tel_snapshot_traffic           the copy does not move under reads of other
                               registers and a load step (every word read
                               three times); SNAP_PENDING is set after the
                               write and clear 128 cycles later while reads
                               go on; the next copy follows the step; after a
                               min/max clear and two windows TEL_WINDOWS is
                               1 to 3 and IOUT_MIN holds no window from
                               before the step
tel_window_lengths             TEL_CTRL at 0, 4 and 13 (acts as 12), each
                               read back as written and compared with the
                               model after a whole window; then TEL_CLEAR of
                               min/max and energy and a snapshot in the same
                               frame: CLEAR_PENDING is set, the copy holds
                               the values from before the clear, and the next
                               copy shows them cleared
tel_lid_loop                   rail 0 at 50% load, LID_FREQ 0x5000, 0x6000,
                               0x7000, 0x8000 and 0xA000 (30.5 to 61 kHz),
                               the rest of the loop identification registers
                               at reset (5 mV, 2 periods to settle, 4
                               correlated): the four sums and LID_COUNT
                               exactly as the model computes them from the
                               error samples, gain and phase from
                               ``lvr_lid_solve``, and ``dv/py/loop_id.py``
                               against theory (see below)
tel_lid_loop_rail1             the same on rail 1 of the large build. On the
                               small build a start with RAIL = 1 aborts at
                               once with cause STOP and the state is IDLE
tel_lid_abort_fault,           a measurement with PERIODS 255 aborted in RUN
tel_lid_abort_swap,            by input undervoltage (Vin to 6 V), a bank
tel_lid_abort_stop,            swap, a rail disable and TEL_CMD.LID_ABORT:
tel_lid_abort_software         LID_ABORT set and LID_DONE clear, the cause
                               in TEL_STATE, IDLE after the rail's next
                               sample
=============================  ================================================

While a measurement runs, the testbench's loop identification model
computes the injection of every sample, and the scoreboard adds it to the
error when it checks the compensator records, so the injection is checked
at every boundary too. There is no abort test for NLT: lvr_nlt is not in
this release and ``nlt_hold`` is tied to zero.

The theory is the loop of the coefficient design: the compensator with the
committed coefficients, the 16-sample command filter of lvr_ff at its reset
length, a zero-order hold, the delays from the error ADC's conversion start
to the middle of the pulses (8 + 22 cycles, the phase period divided by the
phase count, and 8 more), and the plant's inductors, DCR, switches,
capacitor and ESR. ``loop_id.py`` computes it with NumPy, finds the
crossover with SciPy and fails the test when a point is off by more than
the telemetry specification's 1 dB in gain or 5 degrees in phase. The
specification bounds the routine itself at 0.1% and 0.1 degree for sines of
1,000 LSB. The injected sines here are smaller (100 to 300 LSB), so the
error's 16-LSB quantization adds a little.

The crossover and phase margin are read from the measured points by
interpolation in log frequency and printed with the theory's values on a
``loop_id CROSSOVER`` figure line.

**Input power in diode emulation.** lvr_tel computes Pin exactly as its
specification says (the model agrees bit for bit), so any difference from
the plant is in its inputs. ``tel_de_pin_500khz`` prints the input power
of the four windows in steps, each a plant integral over the rail's pulses
times Vin: the plant's own input energy (``plant_w``), each pulse's true
mid-on-time current times its on-time (``mid_w``), the current at the
strobe instead (``strobe_w``), its ADC code instead (``code_w``), and the
records' ``isn_mid`` times ``isn_duty`` (``records_w``). The test also
prints how late the strobe is on average against the middle of the pulse.
See the known issues for what the steps show.

Phase manager and load line
---------------------------

The phase count tests turn PHM_AUTO.EN on for every rail of the build once
the rails are ON, with the reset thresholds (add above 30 A per active
phase, shed below 20 A per active phase less one, capacity 48 A per phase,
a dwell of 16,384 cycles and a filter shift of 6) unless a test says
otherwise. Before that they swap in a bank with the harness coefficients
and a gain table for fewer phases. Above the output filter's resonance the
plant's gain is proportional to the number of phases that switch, so
``GS[n - 1]`` is N/n in Q2.10 for a rail of N phases, capped at the
table's 4.0 (one phase of the small rail gets 4.0 instead of 6.0, and one
of large rail 0 gets 4.0 instead of 12.0). With the reset table of 1.0 the
small rail oscillates once it is down to one or two phases and trips
overvoltage.

A tap on the current-path monitor calls (see the harness document) checks
every change of the active set against the phase manager specification
while a test runs. It keeps its own copy of the filter from ``isn_total``
and ``isn_total_valid`` and evaluates the add, shed and fast-add rules in
every cycle. A shed or a fast add must have been called for by the values
of 4 cycles before the new set shows (5 on the large build, whose rails
take turns), and an add by those of N + 9 cycles before, because the added
phase waits for the new targets. On the large build a change of the other
rail's sets restarts the sweep of the targets, so there an add may show up
to 2N + 16 cycles later still. An add must bring in the lowest-index
tracked inactive phase with ``phm_ramping`` high, a shed must take out the
highest-index active phase, which stays tracked, and a fast add must make
every tracked phase active with a ramp scale of 16 and ``phm_fast``
high in the same cycle. No decision may fall inside the dwell of the one
before it, except a fast add. A decision that the rule calls for and that
has not shown by the latest cycle it can show in is an error too. After
every change the offsets of the active phases must reach
``(j P RECIP[n]) >> 16`` of the active set before the next change.

The plateaus are placed 5 A from every threshold, so a current-sense error
within target 4 cannot move a decision, and the count expected at each is
the rule applied to the plant's load current. At each plateau the test
also requires ``phm_count``, NLT_STATUS[20:16] and the active set to agree,
and every inactive phase to show zero in ``isn_phase_i``.

=============================  ================================================
test                           checks
=============================  ================================================
phm_auto_count                 from 10 A the load ramps, at 0.2 A/us per
                               active phase, to (k - 0.5) x 30 A with k half
                               the rail's phases, to (N - 0.5) x 30 A, down to
                               (k - 0.5) x 20 A and back to 10 A: the count
                               at each plateau, at least one add and one
                               shed, no fast add and no ``phm_fast``, every
                               add ramped in with no plant current below zero
                               on the new phase. Prints the adds, sheds, the
                               lowest ramp-in current and the longest
                               re-spacing
phm_auto_limits                MIN = 2 and MAX = 3: 2 phases at 10 A, 3 at
                               3.5 x 30 A (over the add threshold of 3 and
                               below their capacity), 2 again at 10 A
phm_commit_generation          a commit of the automatic-count settings
                               between a turn and its decision. Rail 0 runs
                               alone at 10 A per phase (14 phases on the
                               large build, whose rail 1 holds the other two
                               and stays off). Sixteen commits of EN with MIN
                               one above the tracked count, each after moving
                               the rail's error ADC arrival one cycle later
                               and each followed by the reset settings: the
                               count never moves. Then 24 rounds bring the
                               count down to half the phases (MIN = MAX), let
                               it climb one phase at a time (ADD 5 A, no
                               dwell) and commit MAX = half 2 to 4 boundaries
                               and 0 to 7 cycles of arrival later. Every
                               change of the count is judged on the settings
                               in force at its decision (a shed one cycle
                               before it shows, an add N + 6 cycles before):
                               no shed below MIN, no add above min(MAX, T),
                               and with EN clear no shed at all. In each part
                               the scoreboard must see at least one decision
                               that a commit cancelled and that the turn's
                               settings would have taken
phm_shed_readd_steps           load steps at 1 A/us scaled by the active
                               count over the rail's phases (the rate the
                               linear loop follows with every phase), 45%,
                               8%, 85% and 45% of full load rounded to 5 A
                               from a threshold: after each the count, the
                               20 us means of the totals and ISN_TOTAL (and
                               its phase count) against the plant within
                               0.5% of full load, IOUT_AVG of a snapshot
                               against the plant within 0.5% of 60 A per
                               phase, no plateau with both adds and sheds
                               unless a fast add came first, and no change
                               while the load holds for three dwells
phm_fast_add_capacity          MAX = 1 and a ramp of 0.1 A/us from 10 A to
                               58 A: a fast add when the total passes 48 A,
                               every phase pulsing within one period plus 8
                               cycles, PHM_FAST in STATUS with irq (masked
                               in) and cleared by W1C, NLT_STATUS count 6,
                               one ``phm_fast`` pulse, the rail ON. Prints
                               the sag before and the rise after the add
phm_fast_add_from_three        the same from three phases (MIN = MAX = 3),
                               ramping to 154 A on the small build
phm_fast_add_after_sag         reset MIN and MAX and a ramp of 1 A/us from
                               10 A to 58 A
phm_ramp_during_auto_add       the requirements' corner case: at 26 A on one
                               phase a slew from 0.75 to 0.90 V (REF_SLEW
                               0x40) starts, and the load rises to 36 A at
                               1 A/us; the add must come before the DAC
                               reaches the new code, the new phase ramps in
                               without negative current, the DAC lands
                               exactly, the count is 2 and the output
                               settles within 0.5 mV
=============================  ================================================

The load-line points run target 1 with LL_CTRL.R_LL set, 3000 (0.183 mOhm)
on the small rail and large rail 1 and 1500 (0.092 mOhm) on large rail 0,
so that the droop of most points falls between two DAC codes. The rails
start at 10% load and ramp to the point at 1 A/us. The measurement is that
of the target 1 points, with the expected mean the setpoint less R_LL
times the plant's mean current over the window. The test also checks
``ff_droop`` in the window against the load-line rule of lvr_ff applied to
the lowest and highest total of the window and the 8,000 cycles before it
(five time constants of the filter at its reset shift), one LSB of filter
rounding either side.

=============================  ================================================
test                           checks
=============================  ================================================
ll_target1_vVVVV_lLLL          every rail at 0.5, 0.75, 1.0 or 1.2 V and 10,
                               50 or 100% load: mean output within 0.5 mV of
                               the setpoint less the droop, every code -1, 0
                               or +1, no line above 0.25 LSB, the DAC code
                               still, ``ff_droop`` inside the rule's range
ll_review_case                 the review's case at 0.75 V, R_LL = 1638 (0.1
                               mOhm): 313.7 A on large rail 0, 113.7 A on
                               the small rail, droop 31.36 and 11.37 mV, both
                               0.37 mV past a multiple of the error ADC's
                               0.5 mV. Same checks; large rail 1 runs at 50%
                               with the load line off
reg_transient_block            for every rail: the nine registers of the
                               transient block read their specified reset
                               values, the eight SH registers keep exactly
                               their fields for four patterns, every partial
                               strobe is refused without effect, a write to
                               NLT_STATUS is refused, offsets 0x24 to 0x3C
                               and the blocks of rails the build lacks (up
                               to 0x3FC) refuse reads and writes with zero
                               data; the header's table, block address and
                               STATUS bits agree with the specification;
                               STATUS bits 15 and 16 read zero and a write of
                               ones leaves them clear; IRQ_MASK keeps both
=============================  ================================================

Light load
----------

These tests cover the discontinuous gain set, the applied conduction mode,
the mode presets and pulse skipping. Each loads both gain sets of its
board into the inactive bank and swaps them in: the continuous set from the
harness's coefficient file and the discontinuous one from the line
``<board>.dcm`` of the same file. Every other register is at reset except
the settings each test is about, and every rail of the build runs.

The scoreboard predicts the light-load flag and the discontinuous command
of lvr_comp_dcm from the specification, and from them the mode, the gain
set and the preset of every sample:

* It keeps each rail's filtered current ``F_i`` from ``isn_total`` at every
  boundary, restarted from the load estimate after each ramp end, the load
  estimate itself, and every set of the engine's operands (``F_i >> 8``,
  phase count, PH_IND, ``ff_vin``, ``ref_dac``, VF, the period that lvr_ff
  took with its scale, the last on-time record, PWM_MIN_ON with lvr_pwm's
  floor of 32, lvr_ff's scale and the load estimate) with the cycle it
  first held.
* At every boundary the ``dcm_light`` and ``dcm_u`` that lvr_comp takes
  must each be the result of one visit for operands that held within the
  last 917 cycles. A visit takes up to 295 cycles and a result is shown
  until the rail's next visit ends, so its operands are up to three visits
  old when the engine alternates between two rails. The flag of a visit is
  shown before its command, so flag and command are judged apart. The test
  prints the oldest operands a match needed (``dcm_age``).
* With PWM_MIN_ON below 32, each flag that matches is searched for again
  with 16 times the field itself as M, and a flag that no visit gives then
  is counted (``dcm_floor``). Such a boundary tells the floored rule from
  the unfloored one.
* The scoreboard's reference model gives the ends of ramps (``ref_ramp_end``
  one cycle after the sample that ends soft-start or an up-slew, two cycles
  after the one that clears the down-slew hold). A sample in discontinuous
  mode that takes a ramp end is predicted with the ramp-end preset, for
  every load command that the recent operands give. The second pass reads
  the load estimate later in the visit than its other operands, so each
  recent load estimate is paired with each recent operand set.
* The sample's mode is discontinuous when DE_EN and the diode-emulation
  request are set and the flag is set, and the compensator record is then
  predicted with the discontinuous set and, on a start or change of mode,
  the preset from the command. Every record is compared bit for bit.
* RAIL_STATUS.DCM matches the mode of the latest records once the mode has
  held for 48 cycles, and is clear in forced conduction.

The tests also hold the mode to the plant: at the end of a soft-start,
RAIL_STATUS.DCM must be a mode that the specification's thresholds (enter
below 1/2 and leave above 13/16 of half the ripple) allow at the plant's
per-phase current, with a quarter of margin either way for the difference
between the plant's current and the design's filtered one.

The discontinuous on-time for a per-phase current
I is the square root of 2 L T I (Vout + VF) / ((Vin - Vout)(Vin + VF)),
with VF the freewheel drop (0.6 V for the plant's body diode, 0 for
synchronous diode emulation). For example, the small board at 0.75 V,
1 MHz and 2% load needs 38 ns, against 62.5 ns in continuous conduction.

Pulse skipping is predicted decision by decision. The scoreboard keeps the
PWM specification's deficit accumulator per rail, and each phase's settle
count. A period start of a settled active phase whose rail may switch and
whose command is below the minimum on-time asks for a decision, the lowest-numbered waiting phase gets one in
each cycle in which the rail may switch, a cycle in which it may not sets
the accumulator to half the minimum on-time, and an ask left without a
decision at the end of cycle M + 3 is a skip. Every skip must show as
``pwm_ph_skip`` of its phase exactly two cycles after its decision, and no
other cycle may show one. The period starts are the harness's, rebuilt
from ``pwm_period_start`` and ``phm_offset``, which run one rail period
ahead of lvr_pwm's after a re-spacing. So once a phase's offset or
activity changes, its rail's decisions are not compared until a cycle in
which the rail may not switch resets the accumulator on both sides, and
the first rail period after the rail may switch again is not compared
either (on the large build rail 1's first skip at a start showed two
cycles off the rebuilt period start). The
test prints the decisions (``skip_decisions``), the skips compared
(``skip_flags``) and the decisions left uncompared (``skip_unsure``).

The hand-over limit is the soft-start one of the sequencing tests: from
the cycle the reference reaches the setpoint, the output never departs
further from it than it was in that cycle, plus 1 mV. The reference
generator's specification states it for soft-start only. The slews of
``light_slew_de`` are held to the same limit at the end of each ramp,
because in diode emulation every ramp's end presets the command the same
way as soft-start's hand-over. "Inside the window"
means the output stays within the reset PROT_VOUT thresholds (50 mV) of
the reference in every cycle.

=============================  ================================================
test                           checks
=============================  ================================================
light_softstart_de_body,       soft-start to 0.75 V at 0, 1 and 2% load with
light_softstart_de_sync,       DE_EN set, with the plant's body diode (VF
light_softstart_fc_body,       0.6 V) or synchronous diode emulation (ISN_CTRL
light_softstart_fc_sync        VF 0); ``fc`` is the same with DE_EN clear: no
                               fault, the hand-over limit for 100 us after the
                               reference reaches the setpoint, and
                               RAIL_STATUS.DCM as the model allows
light_softstart_de_heavy,      the same at 50 and 100% load, with DE_EN set
light_softstart_fc_heavy       and clear and the body diode
light_prebias_no_load          start into a 0.5 V pre-biased output at no load
                               with DE_EN clear: no negative phase current
                               during soft-start, the output never below
                               its pre-bias, the hand-over limit, no fault,
                               DCM clear
light_prebias_de               the same with DE_EN set
light_softstop_light,          soft-stop from 2% or 100% load, DE_EN set and
light_softstop_full            clear: no fault, the output never more than the
                               window above the reference, OFF reached and the
                               output below the window when it is
light_slew_de                  down-slew 1.0 to 0.8 V and up-slew back at the
                               reset REF_SLEW from 1 A, DE_EN set: no fault,
                               output inside the window, the hand-over limit
                               from the cycle the DAC reaches each new
                               setpoint, the rail back in discontinuous
                               conduction after each slew
light_nlt_handback_de          lvr_nlt enabled at 2%, a step to 35% in 1 us
                               and back: a hand-back into diode emulation on
                               the release, no fault, output inside the window,
                               discontinuous conduction afterwards
light_mode_ramp_phase_add      PHM_AUTO enabled, load 0 to 20% and back in
                               300 us each way: exactly one switch to
                               continuous and one back per rail, a phase ramps
                               in meanwhile, no fault, inside the window
light_swap_mode_change         16 rounds of a DE_EN commit and a bank swap
                               request, written 0 to 15 cycles into the sample
                               period: at least one round puts the swap and
                               the mode change on the same sample, and the
                               scoreboard holds every sample to one bank and
                               one set
dcm_period_out_of_range        the rails start at 1% load with DE_EN clear,
                               take DE_EN with a commit and run in
                               discontinuous conduction; then the period
                               writes of ``ff_period_out_of_range`` with its
                               checks. At each taken period the rails stay
                               discontinuous, and the scoreboard compares the
                               light flag and the command, computed with the
                               taken period, at every boundary
dcm_period_commit_generation   PH_IND written from the board, then in
                               discontinuous conduction at 2% load,
                               PWM_PERIOD committed 600 and 400 in turn 400
                               times, each followed by 1,200 to 1,790
                               cycles. About 15 visits of a rail (7.5 per
                               rail on the large build) start between a
                               commit boundary and its flagged record, where
                               P and S must both still be the old ones. The
                               scoreboard compares the light flag and the
                               command at every boundary, no fault, both
                               rails discontinuous at the end. The test
                               also counts the commits whose command with
                               the new P and the old S (22.5% above or
                               18.4% below the right one) matches no
                               operand set that the scoreboard accepts
dcm_min_on_floor               PWM_MIN_ON 8 (below lvr_pwm's floor of 32) and
                               synchronous diode emulation (VF 0) committed
                               before a soft-start at the start load. Early
                               in the ramp the current builds up against the
                               low output while the on-time records are below
                               512, and the rail keeps dcm_light up to twice
                               the half ripple of a one-cycle pulse. The
                               rails reach ON with no fault, the scoreboard
                               compares the light flag and the command at
                               every boundary, and at least one flag must be
                               one that no recent visit gives with M = 8 x 16
light_skip_no_load             rail 0 at no load with DE_EN set (six phases on
                               the small build, twelve on the large): over
                               200,000 cycles the mean applied on-time of the
                               periods below the minimum on-time equals their
                               mean command within two minimum on-times over
                               the period count, periods are skipped, the
                               rail's pulses are within 2% plus one per phase
                               of the skip model's, and each phase pulses
                               between half and one and a half times its share
light_lid_dcm                  loop identification at 2% load with DE_EN set
                               and the discontinuous set, on rail 0 of the
                               small build and rail 1 of the large one, at 0.7,
                               1.0 and 1.4 times the crossover that
                               ``dv/py/loop_id.py --dcm`` predicts; the points
                               must agree with the discontinuous model within
                               the limits of ``tel_lid_loop``
=============================  ================================================

The discontinuous model in ``dv/py/loop_id.py`` averages a phase's
triangle over its period and linearises it at the operating point, so the
LC pair of continuous conduction becomes one pole at N x abs(dI/dV) / C. It
is written apart from the design script's model, which also keeps the
inductor current's pole near 2 / t_off. With the continuous coefficients it
predicts a crossover of 4.2 kHz with 10 degrees of margin on the small
board at 2% load (2.3 kHz and 9.7 degrees on large rail 1), which is the
loss of margin that the discontinuous set is there to fix. With the
discontinuous sets it predicts 8.6 kHz and 57.7 degrees on the small board
with the body diode (10.4 kHz and 66.4 degrees with synchronous diode
emulation) and 8.4 kHz and 58.6 degrees on large rail 1, within 2.2 degrees
of the design figures in the coefficient file. The spread criterion of ``light_skip_no_load`` is the test's
own reading of "spread evenly", since the specification gives no figure.

In ``dcm_period_commit_generation`` the binding limit is the light compare,
not the output. At a fixed command a step from 400 to 600 raises the
current by half (6 A on large rail 0, 4.5 mV over the longest spacing
without the loop), and the step back takes 3.0 mV, so the steps cancel
rather than add up. Right after a step down, however, the on-time record
falls to two thirds while the filtered current still holds the peaks of
the old spacing. On large rail 0 the visit then reads 0.77 of half the
ripple with PH_IND at the board's 120 nH, against 13/16 to leave the mode,
which allows a period ratio of about 1.66. At the reset 150 nH it reads
0.97, and the rail leaves discontinuous mode on the first step down. Its
continuous preset then delivers 1.6 to 2.1 times the load through the body
diode, and overvoltage trips after the ninth commit. The test therefore
writes PH_IND from the board.

Coverage closure
----------------

These tests reach lines and cover points that the feature tests leave out.
They run on both builds, and on the large build the sequencer tests act on
both rails.

=============================  ================================================
test                           checks
=============================  ================================================
cov_lid_every_row              one loop identification run on rail 0 with
                               LID_FREQ 0x4000, SETTLE 0 and PERIODS 1, so
                               the NCO's top ten bits take all 1024 values and
                               the sine and the cosine read all 256 rows of
                               the quarter-wave table; TEL_STATUS is LID_DONE,
                               LID_COUNT is 1024, and the four sums equal the
                               loop identification model's exactly
cov_prot_stop_in_softstart     the enable cleared 4000 cycles into soft-start:
                               each rail goes SOFTSTART, SOFTSTOP, OFF and no
                               fault bit of STATUS is set
cov_prot_stop_in_wait          input undervoltage with hiccup: each rail goes
                               ON, SHUTDOWN, WAIT and stays in WAIT while Vin
                               is low; the enable cleared there gives OFF
                               within 200 cycles, and STATUS keeps VIN_UV
cov_prot_fault_in_softstop     Vin at 6 V once the rails are in SOFTSTOP: each
                               rail goes SOFTSTOP, SHUTDOWN, OFF (the enable
                               is low, so the response is not taken) and
                               FIRST_FAULT is VIN_UV
cov_nlt_blank_abort            NLT_CTRL.EN set, a release from 50% to 5% at
                               200 A/us starts a blank on rail 0, and the
                               rail's enable is cleared while it runs; the
                               blank ends no later than the cycle after the
                               rail leaves ON, without a fill
=============================  ================================================

``make coverage`` leaves out the lines listed in
``dv/coverage/exclusions.txt``, each with its reason. They are the constant
functions that only localparams call, which Verilator evaluates while it
elaborates, the default arms of case statements whose items already cover
every value of the selector, and the write decoder's default arm, which a
refused write never reaches. Lines that only the other build can reach,
such as the reciprocal rows for more than six phases on the small build, are
not excluded, because the list applies to both builds.

Cover points
------------

Each test's figures and checks show the following were reached, as the logs
show:

* every register of each build read and written, every access type, every
  unmapped word and every partial strobe value;
* a commit with the error stream stalled, at a boundary, one cycle before and
  after it, and at all 16 arrival phases of both rails;
* a swap while pending, and a second swap request while pending;
* every sequencer state;
* fault classes OV (tracking and absolute), UV, VIN_UV and loss of feedback,
  with latch, hiccup and retry responses;
* the duty ceiling clamp and its release;
* ramp-in of one and of two phases, during a ramp and at steady load;
* stale command entry and exit;
* a reset in the access phase and traffic in the first cycle after it;
* a period change while the rails run, and every relative arrival of the
  two rails' samples at the top of the large build;
* every command filter length, a start into a pre-biased output at each,
  and a length change while running;
* the overvoltage hold ended by its time limit;
* every lvr_isn error event, a retirement by shed, fault and rail stop,
  diode-emulation samples with both freewheel paths, trims at the clamp-free
  operating points of target 3, a cut in flight and a skip, and every
  response of total overcurrent.

The corner cases of the requirements and the events below are also written
as SystemVerilog cover properties and covergroups (names starting with
``cp_``) in a block
at the end of the bound checkers. Every top-level test and every run of the
lvr_prot unit testbench writes its own coverage data, and ``make coverage``
fails when any of these points was never hit.

==============================  ==========================  ==================================================
point                           checker                     hit when
==============================  ==========================  ==================================================
cp_ramp_during_phase_add        lvr_top_cover               the reference slews while a phase of the same rail
                                                            ramps in
cp_commit_mid_transient         lvr_top_cover               a bank swap is taken while the rail's transient
                                                            response holds
cp_clamp_max_then_release       lvr_top_cover               the integrator leaves the duty ceiling clamp while
                                                            the rail runs
cp_fast_add                     lvr_top_cover               a fast add is requested
cp_period_change_running        lvr_top_cover               the rail's period changes while it runs
cp_respace                      lvr_top_cover               the rail's phases are re-spaced
cp_relative_arrival (16 bins)   lvr_top_cover               a rail 1 error sample arrives 0 to 15 cycles after
                                                            the last one of rail 0 (large build)
cp_event_overlap,               lvr_nlt_cover               rail 0 starts an overlap or a blank
cp_event_blank
cp_overlap_exit_turn,           lvr_nlt_cover               an overlap (or a blank) ends because the error
cp_blank_exit_turn                                          turned back
cp_overlap_exit_timeout,        lvr_nlt_cover               an overlap (or a blank) ends at its longest
cp_blank_exit_timeout                                       duration
cp_overlap_exit_abort,          lvr_nlt_cover               an overlap (or a blank) is ended by protection or
cp_blank_exit_abort                                         a disable
cp_two_in_one_cycle             lvr_prot_seq_cover          two fault classes are detected in one cycle
cp_order_* (560 points)         lvr_prot unit testbench     an order of two or three classes fired as played
                                                            (see Fault orders below)
cp_first_* (84 points)          lvr_prot unit testbench     the first class of an order fired in its starting
                                                            state, for each gap kind
cp_response_latch               lvr_prot_seq_cover          a fault ends in LATCHED by its latch response
cp_response_hiccup              lvr_prot_seq_cover          a hiccup response goes to WAIT
cp_response_retry               lvr_prot_seq_cover          a retry response goes to WAIT
cp_response_retry_to_latch      lvr_prot_seq_cover          a retry response with its budget spent latches
cp_vin_uv_in_softstart          lvr_prot_seq_cover          input undervoltage fires during soft-start
cp_vin_uv_in_wait,              lvr_prot_seq_cover          input undervoltage fires in a hiccup wait or
cp_vin_uv_latched                                           after a latch
cp_mode_ccm_to_dcm,             lvr_top_cov                 a running rail's samples change from continuous to
cp_mode_dcm_to_ccm                                          discontinuous conduction (``comp_dcm``), or back
cp_skipping_enter,              lvr_top_cov                 a running rail starts (or stops) pulse skipping
cp_skipping_leave                                           (``pwm_skipping``)
cp_phase_skip                   lvr_top_cov                 a phase skips a pulse (``pwm_ph_skip``)
==============================  ==========================  ==================================================

An order bin that the design can never produce is listed with its reason in
``dv/coverage/impossible_orders.txt``, named as the report's COVER line
names it (for example ``lvr_prot_orders cp_order_phase_oc-uv_one``) and followed by the
reason. ``make coverage`` does not count such a bin as missed, and fails if
one of them is hit or names no bin in the data.

Not covered yet at the top by these tests: EFE_CAL. The command filter's
fill port and load steps of hundreds of amps are covered by the transient
response's tests below.

Fault orders
------------

The lvr_prot unit testbench plays every order of two and three fault
classes and compares every output of the unit with the reference model in
every cycle: the state and the sequencer outputs, STATUS, FIRST_FAULT,
RETRY_COUNT, and each class's CAP_VALUE, CAP_TIME and LOST. The state
sequence and the response that wins (LATCHED, WAIT or OFF after SHUTDOWN)
are therefore checked along with the captures. When a class arrives in a
state where the specification does not judge it, the model does not fire
it and the testbench expects it to be absent.

A case is a list of classes, a gap kind, a starting state and a rail. There
are three gap kinds:

=========  ====================================================  =========
gap kind   decision cycles                                       orders
=========  ====================================================  =========
same       every class in one cycle                              21 pairs,
                                                                 35 triples
one        each class exactly one cycle after the one before     42 pairs,
                                                                 210 triples
several    each class 2 to 6 cycles after the one before, and    42 pairs,
           6 cycles from ON                                      210 triples
=========  ====================================================  =========

Every order of every gap kind is played from each state in which its first
class can fire (any of its classes, for one cycle), and each case runs on
every rail of the build:

=========  ============================================  ==================
state      how the case gets there                       first classes
=========  ============================================  ==================
SOFTSTART  ``ref_ss_done`` held low after the start      all but UV
ON         end of soft-start, then 4 cycles              all
SOFTSTOP   enable cleared for one cycle, then set again  all
           so that the responses still decide
SHUTDOWN   a setup class decided one cycle before        OV, OT, VIN_UV
WAIT       a setup class with hiccup or retry, wait 1    OV, OT, VIN_UV
LATCHED    a setup class with latch (code 0 or 3)        OT, VIN_UV
=========  ============================================  ==================

The setup class is total overcurrent, phase overcurrent, input undervoltage
or overtemperature, whichever is not in the case. The responses of the
classes (codes 0 to 3) and the PROT_RETRY count (0 to 3) come from a
generator seeded by ``PROT_SEED``, which also draws the several-cycle gap.
From ON the classes before the last are given hiccup or retry with a count
of 3, so the rail restarts between them and every order can reach its last
class. That makes about 2,300 cases per rail, as the case counts that
``make test-prot`` prints for each test show.

To place every class on its cycle, the rail under test gets an error sample
in every cycle and PROT_LOF is 1, so loss of feedback fires where the
testbench leaves out the sample of the cycle before. The wait is 0 outside
the WAIT cases and ``ref_ss_done`` is high in the first cycle of a restart,
so after a fault in ON the rail is ON again four cycles later. Vin and the
temperature come back in the cycle after their event, so that they do not
hold the restart. Overvoltage and undervoltage in one cycle come from one
saturated sample of zero error with ``ref_abs_check`` high, the only sample
that is beyond both thresholds.

========================  ===================================================
test                      cases
========================  ===================================================
orders_same_cycle         the same gap kind
orders_one_cycle          the one-cycle gap kind
orders_several_cycles     the several-cycle gap kind
orders_vin_uv_stopped     cases of any kind in which input undervoltage is
                          decided in SHUTDOWN, WAIT or LATCHED
orders_closure            the order cover points against the list of
                          impossible orders
========================  ===================================================

An order is counted in its ``cp_order_`` point when every class fired in its
cycle and the RTL agreed with the model through the case. The points are
named by the classes and the gap kind, for example
``cp_order_uv-ot-vin_uv_one``, or ``cp_order_ov+uv_same`` for one cycle. The
testbench also counts ``from_<state>_<order>`` for each starting state that
completed an order. It writes these counters into its coverage data under
the page ``v_user/lvr_prot_orders``, so ``make coverage`` reports each as
``lvr_prot_orders <name>``.

**Impossible orders.** 207 orders can never fire as played. They all have
one-cycle gaps, and each is listed by its point's name with its rule in
``dv/coverage/impossible_orders.txt``, which
``dv/unit/prot/impossible_orders.py`` writes. ``orders_closure`` fails when
a listed order completes or an order that is not listed never does.

#. In the cycle after any class fires, the rail is in SHUTDOWN, WAIT,
   LATCHED or OFF. Phase overcurrent, total overcurrent and loss of
   feedback are judged only in SOFTSTART, ON and SOFTSTOP, and undervoltage
   only in ON and SOFTSTOP, so none of these four can follow another class
   by one cycle. This excludes 24 pairs and 180 triples.
#. Overvoltage one cycle after loss of feedback needs an error sample in the
   cycle before loss of feedback fires, and that sample restarts the loss
   of feedback count. This excludes ``lof-ov`` and the triples ``lof-ov-ot``
   and ``lof-ov-vin_uv``.

Input undervoltage as the second or third class of a one-cycle order, and
as the first class from SHUTDOWN, WAIT or LATCHED, relies on the class being
judged in every state but OFF.

Besides the orders, the unit bench has directed cases for the start blank
and the end of the overvoltage hold. Each runs on every rail of the build,
and the unit's outputs are compared with the model in every cycle:

===========================  ================================================
test                         checks
===========================  ================================================
prebias_start_sweep          the DAC at 0 while OFF and every sample
                             saturated negative, the enable placed so that
                             one sample's ``efe_valid`` is in S - 2, S - 1,
                             S or S + 1 of the first SOFTSTART cycle S, with
                             ``ref_prebias`` and the PROT_OV_ABS code from
                             S + 1: no overvoltage, the rail stays in
                             SOFTSTART
ov_hold_saturated_release    PROT_OV_HOLD 0, three samples of -200 codes and
                             then +255 saturated: the hold ends in the
                             decision cycle of the first +255 sample, WAIT
                             follows and the restart comes wait x 1024
                             cycles later
ov_hold_disable              the same with every later sample at -256 and
                             ``reg_rail_en`` cleared during the hold: OFF from
                             the next cycle, with ``prot_hold_low`` and
                             ``prot_shutdown`` low
abs_hold_saturated_release   a hold raised by the absolute check in PARK,
                             the DAC at PROT_OV_ABS and +255 saturated
                             samples: the hold ends in D + 1 of the first of
                             them and the rail latches (response latch)
===========================  ================================================

The commit generation cases run on every rail of both unit builds. The rail
under test is ON with the bench's settings, and the other rail holds
settings that no stimulus reaches, so a rail judged with its neighbour's
copy shows in the outcome. One commit replaces the rail's thresholds and
every PROT_RESP field together, and the placements make the new copy visible
from two cycles before the class's read cycle to two cycles after its
decision, one cycle apart. The expected outcome comes from the read cycle
alone: a copy visible by then decides the event with its threshold and its
response, and a later copy leaves the old one in force. The RTL and the
model must both show the state sequence (ON, SHUTDOWN, then WAIT or
LATCHED), the cycles in which SHUTDOWN begins and ends, and STATUS, and they
are compared with each other in every cycle as well.

===========================  ================================================
test                         checks
===========================  ================================================
commit_generation_ov         an error sample in T against OV_TH 20 codes
                             with hiccup and 120 codes with latch (-60 codes,
                             fires only with the old copy), against 20 and
                             40 codes in both response orders (-100 codes,
                             fires with either), and against 120 then 20
                             codes (fires only with the new copy), placed
                             from T - 2 to T + 4. Also the release of a
                             hold: a sample 10 codes above the reference
                             with OV_REL 20 then 5 codes ends the hold only
                             under the old copy, and the rail waits with the
                             hiccup of the overvoltage although the commit
                             brings latch
commit_generation_uv         the same four cases with samples below the
                             reference against UV_TH
commit_generation_ot         a sensor code in T against OT_TH 756 and 800
                             (780 fires only with the old copy), 756 and 770
                             in both response orders (790), and 800 then 756
commit_generation_vin_uv     a Vin code in T against the PROT_VIN threshold
                             1600 and 1536 (1580 fires only with the old
                             copy), 1600 and 1560 in both response orders
                             (1500), and 1536 then 1600
commit_generation_phase_oc   a current record in T with no on-time against
                             PROT_OC limits 0x3C00 and 0x3E00 in the same
                             four cases, the count going from 1 to 2, and
                             PH_IND going from 150 to 1000 nH with an
                             on-time of 12,800 (half ripple 600 and 90 LSB,
                             the record 360 LSB under the limit), placed
                             from T - 2 to T + 6 for the decision in T + 4,
                             with ``prot_oc_cut`` compared every cycle
commit_generation_total_oc   a total of 1500 against PROT_TOC 1000 and 2000,
                             2500 against 1000 and 1200 in both response
                             orders, and 1500 against 2000 then 1000. The
                             limit and response of T + 1 decide, so a copy
                             visible by T + 1 is the new one
commit_generation_lof        the rail's samples stop after cycle s, so loss
                             of feedback fires in D = s + 41 with PROT_LOF
                             40 and hiccup. The commit brings latch with
                             PROT_LOF 40, 50 or 30, and a fourth case swaps
                             the responses at 40. Placed from D - 3 to
                             D + 3, a copy visible by D fires with its own
                             count and response (in s + 51 for 50, never
                             for 30, which the counter has passed), and a
                             later one fires in D with the old response
commit_generation_slew       the DAC steps 100 codes up (undervoltage) or
                             down (overvoltage) from an output that stays,
                             with both thresholds at 20 codes and PROT_SLEW
                             0x100, so the allowance would take 100 samples
                             to cover the gap. The commit brings PROT_SLEW
                             0x6400 and latch, placed from T - 2 to T + 4
                             of the fourth sample after the step. With the
                             copy visible by T the fourth sample adds
                             0x6400, the fifth ends the hold and the sixth
                             fires. With a later copy the seventh fires.
                             The cycle of the trip, LATCHED and STATUS
===========================  ================================================

The retry budget cases run the same way, with retry for every class and a
wait of 0 in both copies. The committed copy has PROT_RETRY count 255 and
the shadow count 0 with a threshold that the event does not reach, so the
old copy restarts the rail with RETRY_COUNT 1 and the new one leaves it ON.
A latch belongs to neither copy, and the placements must meet both.

==============================  ================================================
test                            checks
==============================  ================================================
commit_generation_retry         an error sample in T 60 codes below the
                                reference against UV_TH 20 codes with count
                                255 and 120 codes with count 0, placed from
                                T - 2 to T + 4. A copy visible by T leaves
                                the rail ON, and a later one fires
                                undervoltage in D, with WAIT from D + 2,
                                ``prot_start`` and RETRY_COUNT 1 in D + 3,
                                then ON
commit_generation_retry_hold    an error sample in T 60 codes above the
                                reference against OV_TH 20 codes with count
                                255 and 120 codes with count 0. With
                                PROT_OV_HOLD 100 the stream's next sample
                                releases the hold in T + 18, and the commit
                                is placed from T - 2 to T + 20, through the
                                hold and around the release sample's T + 16.
                                With PROT_OV_HOLD 1 and no sample in the hold
                                it ends by its limit in T + 1026, with
                                placements from T - 1 to T + 3 and T + 1024
                                to T + 1029. A copy visible by T leaves the
                                rail ON, and a later one restarts it with
                                RETRY_COUNT 1 one cycle after the first WAIT
                                cycle (T + 19 or T + 1028), never LATCHED
retry_two_generations           an undervoltage read with count 255 and a
                                wait of 1 waits, a commit in T + 40 brings
                                count 0, and an overtemperature read with it
                                in T + 100 fires in the wait. The rail is
                                LATCHED from T + 104 with STATUS 0x18 and
                                RETRY_COUNT 0, also when a second commit
                                brings 255 back from T + 101 to T + 104.
                                In the reverse order two undervoltage
                                restarts with count 2 bring RETRY_COUNT to 2,
                                an overvoltage read with count 2 in T holds
                                the phases low, a commit from T + 1 to T + 8
                                brings 255, and an overtemperature read in
                                T + 8 fires in the hold. The release in
                                T + 18 latches the rail (LATCHED from
                                T + 19, STATUS 0x1C, RETRY_COUNT 2)
==============================  ================================================

Known failures
--------------

Tests that fail on the design as it stands stay in the suite and are listed,
each with its reason, in ``dv/tests/known_failures.txt`` and the known
issues.

Planned tests for later units
-----------------------------

* A large-build load step from three active phases: every mapped phase
  joins the overlap at once.

Transient response
------------------

The load-step tests step the load of rail 0 with a 0.5 us edge and keep
the plant's output of every cycle from 10 us before the step to 400 us
after it. The mean of the last 40 us is the final value. Each step prints
the peak deviation from the output before the step, the recovery time
(the last time the output leaves the final value plus or minus 1 mV) and,
for every hand-back (``nlt_fill``), how far the output was from the final
value then and the largest distance after it. Bumpless is judged at the
step's last hand-back: after it the output never departs from the final
value further than at that hand-back plus 1 mV. An earlier hand-back passes
when another event follows it or when it meets the same bound. The light
and heavy loads are 25% and 100% on large rail 0 (150 and 600 A) and 10%
and 100% on the small rail (15 and 150 A). Tests that only judge the
events, the fills or the currents record 50 us after the step.

NLT_RPATH is the path of one plant phase, its switch and DCR, which lvr_nlt
divides by the active count, NLT_COUT holds the board's capacitance and
its C x ESR in TAU, and PH_IND of each phase is the board's inductance (120
nH on large rail 0), so the estimate and the caps use the plant's slopes.
The detection thresholds follow the rule of the transient response's
specification from the board's capacitance, ESR, inductance, phase count
and compensator crossover, at the test's setpoint. Each magnitude is
max(40, Q) with Q the floor at the reset REF_SLEW (reset filter length and
period) where that fits under its ceiling, and otherwise min(40, ceiling),
which lowers the rated slew rate. The release ceiling takes the release
that the test holds, and freewheels through the low-side switch with
synchronous diode emulation. A release that leaves no ceiling at all is
beyond the rating and OMAG then takes UMAG. The noise floors e_pk and s_pk come
from the rail's last 400 error samples of the 100 us that the rail settles
after the settings are written, at the test's starting load, and the
thresholds are written again from them. The rule asks for 1 ms at both
loads, which we do not run, to keep the runs short. The harness has no
converter noise, so these hold only ripple and dither. A build whose
lvr_nlt has no load estimate detects on the error's own change, and there
every board takes the earlier rule's one code of slope and 40 codes of
magnitude. Every other field keeps its reset value.

Beyond a board's rating (REF_SLEW above the landing rate, or a release
whose bound dI^2 L / (2 N (Vout + VF) C) exceeds the window) a test prints
the bound and judges the specified outcome: no undervoltage trip during the
slew, no overlap, and an output that leaves the window trips overvoltage as
the first fault, with its capture and the rail latched (the reset
response), so it never hangs. An output that stays inside the window must
trip nothing.

=============================  ================================================
test                           checks
=============================  ================================================
nlt_step_v0600,                light to heavy and back at 0.6, 0.75 and 1.0
nlt_step_v0750,                V, once with NLT_CTRL.EN clear and once set.
nlt_step_v1000                 With EN set: an event in each direction, the
                               last hand-back bumpless, no fault, and a
                               smaller peak deviation than with EN clear.
                               The full release is beyond both harness
                               boards' rating, so it is judged by the
                               outcome beyond the rating. A rail that trips on the
                               way up restarts at full load for its step
                               down, and the pin checks and scoreboard of
                               the run before are judged first
nlt_fast_add_three_phases      large only: the automatic count held at 3
                               (MIN = MAX = 3) from light load, with the
                               gain table scaled by 12 / n for n phases
                               (at most 4) to keep the crossover, PHM_CAP
                               raised to 52 A so that 150 A alone adds
                               nothing, then 150 to 650 A: a fast add to
                               every mapped phase, bumpless, no fault
nlt_fast_add_four_phases       large only: the count held at 4 with the same
                               gain table, then 150 to
                               600 A: every mapped phase rises within one
                               period plus 8 cycles of the event start and
                               pulses inside the overlap, no undervoltage
                               trip with the default window
nlt_overlap_cap_300khz,        PWM_PERIOD 1333 and 400, 3% to 100%: no
nlt_overlap_cap_1mhz           plant phase current reaches the PROT_OC limit
                               (60 A) in any cycle in which it carries an
                               overlap pulse, and no phase overcurrent. If
                               the overlap holds no fall, the step is run
                               again with one phase's period end placed in
                               the middle of the overlap, and both runs
                               are judged
nlt_release_fit_v0750,         a release that the board can take: from the
nlt_release_fit_v1000          light load plus dI down to the light load at
                               0.75 and 1.0 V, dI chosen so that
                               L / N x dI^2 / (2 C Vout) is half the OV
                               window (47 and 55 A small, 150 and 173 A
                               large), once with EN clear and once set.
                               With EN set: an event, the last hand-back
                               bumpless and each earlier one followed by
                               another event or within the same bound, no
                               fault, and a smaller peak deviation than
                               with EN clear
nlt_stepup_fit_v0750,          the same dI as a step up from the light load,
nlt_stepup_fit_v1000           with the same checks. An overlap that holds
                               no fall is repeated as in the overlap cap
                               tests
nlt_slew_no_event_light,       0.75 to 1.0 V and back at 3% and 100% load
nlt_slew_no_event_heavy        with the reset detection thresholds: no
                               ``nlt_event``, STATUS.NLT_EVENT and the
                               NLT_STATUS count clear, no fault. Prints the
                               largest lag of the output behind the DAC
nlt_slew_no_event_light_rule,  the same with the thresholds of the
nlt_slew_no_event_heavy_rule   specification's rule for the board
nlt_slew_no_event_light_max,   the same at the largest SLEW, the whole
nlt_slew_no_event_heavy_max    field (0xFFFF, 1.6 V/us), with the rule's
                               thresholds: beyond the rating, so no event
                               while the reference moves, a landing's first
                               event in its own direction (a blank after an
                               up-slew), no undervoltage while the hold runs,
                               and an output that leaves the window trips
                               overvoltage and latches
nlt_slew_landing_light,        the same at the board's landing rate with the
nlt_slew_landing_heavy         rule's thresholds. The rate is above the
                               rule's rated slew rate, so the same outcome
                               is judged, and the output settles
nlt_bumpless_load_line         the step of nlt_step_v0750 with LL_CTRL.R_LL
                               of 0 and of 1638 (0.1 mOhm): the last
                               hand-back bumpless, no fault, and the release
                               judged beyond the rating
nlt_release_totals,            the same steps on the harness board and on
nlt_release_totals_core        the core board, and the release must blank.
                               After the record, ISN_TOTAL against the
                               plant's mean rail current over 20 periods,
                               within target 4's 0.5% of full load, while
                               the rail runs. The harness board's release is
                               judged beyond the rating
nlt_commit_mid_transient       a bank swap (Kp 10% lower) and a setpoint
                               commit to 0.76 V written as the overlap
                               starts: the swap is taken, the output settles
                               within 0.5 mV of 0.76 V, no fault, and the
                               scoreboard sees no sample with two banks
nlt_core_step_v0600,           the build's core-rail board on rail 0 (see
nlt_core_step_v0750,           the harness document), light to full load
nlt_core_step_v1000            and back at 0.6, 0.75 and 1.0 V with EN set:
                               an event in each direction, the last
                               hand-back bumpless, no fault. Prints the peak
                               deviation, recovery time and last hand-back
                               of both steps with EN set and clear in one
                               ``transient_table`` line. The rail
                               starts into an output pre-biased 20 mV below
                               the setpoint with no load until ON, because
                               the core boards' designs have a low
                               integrator gain and would leave the output
                               more than the UV window behind a soft-start
                               from zero
nlt_slew_collapse_uv           0.75 to 1.05 V at the largest REF_SLEW, and
                               at the slew's middle a load of four times
                               every phase at the PROT_OC limit: undervoltage
                               or phase overcurrent must fire by the end of
                               the held threshold, the slew's length at the
                               reset PROT_SLEW plus two samples, and phase
                               overcurrent only with a plant phase past the
                               limit
nlt_slew_current_limited       0.75 to 1.2 V at 3% load with REF_SLEW at the
                               board's current-limited rate (every phase at
                               the PROT_OC limit less the load, into C), far
                               beyond the landing rate: no phase passes the
                               limit, no phase overcurrent, no overlap, and
                               the outcome beyond the rating
nlt_oc_wrong_inductance        PH_IND at an eighth of the plant's, then a
                               load of twice every phase at the PROT_OC
                               limit ramped in under a microsecond: the
                               rail must leave ON with a fault recorded
nlt_fill_arithmetic            as nlt_fill_sweep, with NLT_COUT also taking a
                               seeded value from half to one and a half
                               times the board's and K one from 1 to 7
                               every 2 us, every K met. The scoreboard
                               compares every ``nlt_load_est`` and
                               ``nlt_fill_u``, over 1,000 of each, and the
                               fills meet at least 200 of the 256 low bytes
                               of the load estimate and span 80% of full load
nlt_handback_late              LATE of 1 and of 3: light to full load and a
                               fitting release from full load, 50 us each.
                               The load estimate that each fill used (seven
                               cycles before the pulse) is within the sum of
                               the rail's estimate bounds plus one ADC code
                               of the output's fall over K samples through
                               NLT_COUT of the estimate's formula on the
                               plant's own currents and output, and every
                               phase's estimate is within its bound at the
                               fills. The gap of the formula to the plant's
                               load is printed. An event in each direction,
                               no fault with LATE 1, and with LATE 3 at most
                               an overvoltage trip with the output past the
                               window
nlt_fast_add_one_phase,        the automatic count held at one or two phases
nlt_fast_add_two_phases        under 15 A (small) or 30 A (large) with the
                               gain table, then a step to full load: a fast
                               add to every mapped phase, no plant phase
                               current reaches the PROT_OC limit, and the
                               estimate of every phase that joins stays
                               within its bound
nlt_release_body_diode,        a full release on the core board at 0.75 V
nlt_release_sync_de            with body-diode stages (VF 0.6 V) and with
                               synchronous diode emulation (VF 0): a blank,
                               the fills and the estimates at them as in
                               nlt_handback_late, no fault, the last
                               hand-back bumpless. Prints where the blank
                               starts and the rise that the plant's current
                               there allows
nlt_capped_periods             PROT_OC set so that the capped phases carry
                               90% of full load, the load ramped up from 80%
                               at 0.5 A/us per 150 A until ``pwm_capped``
                               has shown in eight rail periods in a row, and
                               back: no ``prot_oc_cut``, no fault. Then the
                               run of nlt_oc_wrong_inductance, which must
                               fault
nlt_step_during_upslew,        0.6 to 1.1 V (and back from 1.1 V at full
nlt_step_during_downslew       load) at the board's landing rate with a step
                               from the light load to full load (a fitting
                               release) 10 us in: no event before the step,
                               an event after it, no fault
nlt_fill_sweep                 NLT_UNDER and NLT_OVER of zero, K = 1 and
                               MAX_DUR = 1, so every event lasts one sample
                               and a hand-back follows every few samples,
                               while the load ramps from 3% to full and
                               NLT_RPATH takes a seeded value every 2 us
                               within 2 mV of command from the plant's
                               path: the scoreboard compares every
                               ``nlt_fill_u`` with the reference model,
                               more than 1,000 fills, no fault
nlt_rail1_own_settings         large only: rail 0 keeps the reset transient
                               settings (EN clear, 40 codes, slope 5), rail 1
                               has EN set and 60 codes with slope 10, and
                               rail 1's error codes are forced to -5, -20,
                               -45, -50 and -48. These pass rail 0's
                               overshoot test and fail rail 1's, so neither
                               the design nor the model starts an event, and
                               STATUS.NLT_EVENT and the event count of
                               NLT_STATUS stay clear
nlt_rail1_equal_handback       large only: both rails with EN set, 60 codes
                               and slope 10, rail 1 forced to -5, -20, -70,
                               -60 and -40. A blank starts in the cycle after
                               the -70 sample and hands back in the cycle
                               after the -40 sample, where the error turns
                               (LATE 0). NLT_STATUS counts one event, and the
                               model gives one blank and one fill
=============================  ================================================

The slew tests run at the reset SLEW (6.25 mV/us), where the review
measured the lag that looks like a load step, and at the largest value the
field holds, far faster than either board's output can rise. There the
held thresholds of the protection specification must keep the rail running
while the output catches up. A slew test that fails quotes the slew rate
against the fastest rise of the output, every mapped phase at the PROT_OC
limit less the load, into C (0.24 V/us at 3% and 0.14 V/us at full load on
the small rail). After each slew the mean output of the last 20 us of the
200 us settling must be within target 1's 0.5 mV of the setpoint.

Note that a release leaves an overshoot of at least L / N x dI^2 / (2 C
Vout) whatever the controller does, because the phases' currents fall no
faster than Vout / (L / N). At 0.75 V that is about 225 mV for 450 A on
large rail 0 and 200 mV for 135 A on the small rail, far past the 50 mV
overvoltage default, so the step tests print it (``release_floor_mv``) and
their releases trip overvoltage with the default windows. A blank turns
the drive off, so there the currents fall through the low side's body
diode at (Vout + 0.6 V) / (L / N). With credit for the 0.5 us edge that
still leaves about 106 mV on large rail 0 and 90 mV on the small rail at
0.75 V (``release_bound_blank_mv``). A release that trips quotes both
figures in its failure message. The fitting steps above leave at most 8.4
mV by the same count, and a step up of either size is bounded by zero,
because all phases on raise the rail's current faster than the 0.5 us edge
(450 A/us small, 1125 A/us large). Every test here also prints how many rises, falls and duty
windows the pin checks judged and how many edges fell inside overlaps and
blanks, and fails when the checks judged none or no edge inside an overlap.

Formal proofs
-------------

``make formal`` runs SymbiYosys on each proof under ``formal/`` and fails
unless every one ends in PASS, so a failed, undecided or timed-out proof
fails the target. Each proof drives the unit from free inputs with only the
assumptions listed, and every property is also a concurrent assertion of the
unit's bound checker, so the top-level and unit tests run it too.

==============  ==================  ======================================  ================
proof           unit and size       properties                              engine, depth
==============  ==================  ======================================  ================
``prot_log``    lvr_prot_log        a class's first event is captured       k-induction,
                                    with its value, phase and time; a set   unbounded
                                    that meets its clear wins and is
                                    captured; a clear empties its own
                                    class only; the lost-event count
                                    increments while the capture is full
                                    and saturates at 15
``reg_apb``     lvr_reg, 2 rails,   PREADY low exactly in reset; PSLVERR    k-induction,
                2 phases            and the write strobe only in an         unbounded
                                    access phase; a write or a refused
                                    read returns zero; a partial write is
                                    refused
``comp_bank``   lvr_comp, 2 rails,  every pass of a window reads the        k-induction at
                2 phases            context loaded at its boundary, the     20, unbounded
                                    context is the set of the bank in use
                                    there (its discontinuous set when the
                                    rail asks for it, the phase-count set
                                    otherwise) with the matching mode bit,
                                    and boundaries never overlap a window
``pwm_guard``   lvr_pwm_guard,      no pulse shorter than the minimum       PDR, unbounded
                reduced widths      on-time and no off-time shorter than
                                    the minimum off-time, on the pin edges
                                    with the fine code; a pulse still high
                                    at a period start falls at the next
                                    edge; no rise without permission or
                                    on a faulted phase
``pwm_duty``    lvr_pwm_guard,      the on-time within each period stays    BMC, 20 cycles
                reduced widths      within its duty limit
==============  ==================  ======================================  ================

The APB proof assumes an APB4 requester: an access phase follows its setup
phase with the transfer held and waits while PREADY is low. It also assumes
the internal reset released two edges after the block's reset input, as
the synchronizer does, because the transfer flops take that input. The guard proofs
run the guard with a period source of 6 to 12 cycles, minimum on-times of 2
to 4 cycles, minimum off-times up to 3 cycles, requests and duty limits that
change only at a period start, and a fault that removes the permission as
lvr_pwm does. They take ``lvr_params.vh`` with the on-time, period, guard
and cap widths reduced to 14, 5, 10 and 10 bits, rewritten by the make rule
from the shipped include, which fails if a width is no longer found there.
