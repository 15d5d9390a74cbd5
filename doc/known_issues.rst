Known issues
============

Each item is something this release does not do, a test that fails, a
target or budget that is missed, or a weakness that a test, a checker or a
review found and that is not fixed yet.

Failing tests
-------------

The tests below fail on the design as it stands. They stay in the suite and
are listed in ``dv/tests/known_failures.txt``, so ``make test`` reports them
without failing. Most of them share one cause, the loop in diode emulation
at light load, and were exposed when every test went back to the reset
protection window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top_small.downslew_light_load_de``
     - The down-slew no longer trips overvoltage, because the reference's
       motion is fed forward, forced conduction holds until the output is
       back in the window and the integrator returns to its diode-emulation
       value. But at 2% load the loop in diode emulation swings about
       10 mV with a period near 150 us, so the mean output is 4.5 mV below
       0.8 V against the test's 2 mV. The committed coefficients are
       designed for continuous conduction, where the gain from on-time to
       output is higher and does not depend on the load. A gain schedule
       for diode emulation is the likely fix.
   * - ``top_large.downslew_light_load_de``, ``top_large.isn_de_body_diode``,
       ``top_large.isn_de_synchronous``, ``top_large.tel_t4_de_v0750_l002``,
       ``top_large.tel_t4_de_sync_v0750_l002``,
       ``top_large.tel_de_pin_500khz``, ``top_large.tel_t4_de_v1000_l001``,
       ``top_small.tel_t4_de_v1000_l001``
     - With diode emulation enabled at 1 to 2% load, a rail (rail 1 on the
       large build) leaves soft-start with a command near the
       continuous-conduction on-time, which the integrator winds down at
       only about 2.7 mV/us, so the output climbs about 1 mV/us until
       overvoltage latches the rail. The current and telemetry figures of
       these tests were within their limits on every rail while it ran.
   * - ``top_small.softstart_handover``, ``top_large.softstart_handover``
     - The hand-over limit of the reference generator: at no load the small
       build's output dips 9.7 mV after the DAC reaches the setpoint,
       against a limit of 1.65 mV, and on the large build rail 1 trips
       overvoltage during the no-load soft-start. Same cause as above.
   * - ``top_small.vin_uv_no_false_uv``
     - The restart after the input undervoltage goes into a 0.60 V
       pre-biased output at no load. The start presets the integrator to the
       continuous-conduction on-time, and the command filter is now filled
       with that preset instead of being diluted by zeros, so the output
       overshoots in diode emulation and overvoltage latches the rail
       (STATUS 0x124). A start into diode emulation needs a preset that
       depends on the load.
   * - ``top_small.softstop_forced_conduction``, ``top_large.softstop_forced_conduction``
     - On the small build with DE_EN clear, the minimum on-time (128/32
       cycles at 12 V and 1 MHz, about 120 mV of average output) holds the
       output near 128 mV while the soft-stop reference goes to zero, so
       overvoltage trips in the reset window at a DAC code of 310. The
       soft-stop must end, or the phases skip pulses, once the command falls
       below the minimum on-time. On the large build with DE_EN set the rail
       never reaches ON, as in the diode-emulation rows above.
   * - ``top_small.integrator_clamp_max_duty``
     - The release overshoots 2.50 mV against 0.82 mV for an unclamped
       reference step of the same size. At release the integrator is at the
       ceiling, below its steady value, so this is not windup. The rise
       comes while Vin is still returning at 5 mV/us and the feed-forward
       lags it. The large build passes (0.93 mV against 2.77 mV).
   * - ``top_small.period_change_running``, ``top_large.period_change_running``
     - The design keeps regulating through 200, 600 and 400 cycle periods
       (command generations in lvr_pwm). One pulse (two on the large
       build) fails the scoreboard's per-pulse check, because the
       scoreboard rebuilds a phase's period start from lvr_phm's offset one
       rail period before lvr_pwm uses that offset. The scoreboard needs the
       offset rule of the PWM specification.
   * - ``top_small.oc_phase_300khz``
     - Every overcurrent figure is right (three cuts in flight, the fault on
       the third event). One pulse during soft-start, before any
       overcurrent, is off the scoreboard's per-pulse prediction by two
       on-time LSB. The cause, the scoreboard's rebuilt period start or
       lvr_pwm, was not found. The large build passes.
   * - ``top_large.reg_random_traffic``, ``top_large.vin_uv_during_softstart``
     - Both stop on the lvr_phm checker's property ``a_targets``: the phase
       targets it expects differ from those lvr_phm holds, after random
       PHASE_EN and PHASE_MAP traffic and after an input-undervoltage
       restart. Which of the two is wrong was not found, so the interleave
       of the large build after such changes is not verified.

Targets and budgets missed
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - figure
   * - Area of the small build
     - ``make synth`` counts 116,354 cells flat (139,026 in the hierarchical
       netlist) against the budget of 55,000. lvr_pwm 23,391, lvr_isn
       23,036, lvr_tel 18,799, lvr_ff 16,621, lvr_bal 13,363, lvr_comp
       13,272, lvr_reg 13,184 (doc/timing.rst). lvr_pwm went from 27,895 and
       lvr_phm from 22,377 to 10,981 on the large build, but the current
       path and telemetry added more than that. The largest savings left are
       a background factor engine with one shared multiplier in lvr_isn,
       narrower products in lvr_bal, and fewer window, min/max and snapshot
       flops in lvr_tel (about 1,060 per rail).
   * - Phase slice of lvr_pwm
     - 3,425 cells in the flow's synthesis of ``lvr_pwm_slice`` alone
       (3,704 inside the small build) against the budget of 1,500, down from
       4,515. The overcurrent cut takes about 515, the duty-limit shift-add
       390 and the ramp scale 370. Reaching 1,500 needs a leaner guard.
   * - Large build and layout
     - 208,468 cells flat. ``make pnr`` is not built, and neither build fits
       a whole-block layout run of about 60,000 cells.

Features of later releases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Nonlinear transient response, automatic phase add and shed, load line
     - lvr_nlt, the automatic phase count of lvr_phm and the load line in
       lvr_ff and lvr_ref are not built. ``lvr_top`` drives ``nlt_hold``,
       ``ff_droop`` and the command filter's fill port (``nlt_fill``,
       ``nlt_fill_u``) with zero. lvr_bal and lvr_tel already take
       ``nlt_hold``.
   * - Mutants of lvr_nlt
     - Its share of two is drawn when the unit's own tests first pass. 28 of
       the 30 rows are drawn and run.
   * - ``make pnr``, ``make coverage`` and ``make formal``
     - Not built.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Diode emulation at light load
     - See the failing tests above. Every light-load diode-emulation start
       and slew is at risk of overvoltage with the committed coefficients.
   * - Input power in diode emulation
     - ``tel_de_pin_500khz`` (small build, 12 V to 0.75 V, 100 nH, 500 kHz)
       reads Pin 3.854 W against 4.055 W in the plant, and the energy as a
       mean power 3.52 W against 3.82 W. Both pass against 0.5% of full
       scale, but they are 5 to 8% low relative to the plant.
   * - Loop measurement margin
     - Large rail 1's phase at 61 kHz is 4.79 degrees from theory against
       the 5 degree limit of the telemetry specification.
   * - Telemetry model tolerance
     - lvr_tel samples each quantity once in a 128-cycle frame at a cycle
       the specification does not fix, so the reference model checks each
       snapshot register against the range the inputs took in the frame
       rather than exactly. The loop identification sums are checked
       exactly.
   * - Untested corners
     - The energy register's saturation (E_SAT) would take about 14 days of
       simulated time and is not tested. The command filter's fill port is
       tied off at the top and is tested only in lvr_ff's unit testbench.
       The scoreboard does not compare reads of ISN_TOTAL and PH_CURRENT.
   * - Harness rebuilds in place
     - Verilator's build of the harness does not follow the testbench
       headers, so a build folder built before a header change can crash
       every test after an in-place rebuild. Delete the folder first. A
       clean build, as CI does, is not affected.
   * - Soft-stop needs the reference
     - SOFTSTOP ends only when lvr_ref reports ``ref_stop_done``.
   * - APB transfer flops
     - The five flops that carry an APB transfer from its setup phase to its
       access phase load every cycle, also in reset, and have no reset. This
       lets an access in the first cycle after reset complete. They hold a
       defined value after the first clock edge in reset, and the reset
       synchronizer gives at least two.
   * - Compensator rounding corner
     - A change of the rounding of the first p x D pass shows only about
       once in 2^17 samples. No directed test targets it.
   * - Lint with checkers
     - Linting the RTL together with the bound checkers gives Verilator's
       SYNCASYNCNET on ``rst_n``, because the checkers sample the reset at
       the clock. The lint target lints the RTL alone.
