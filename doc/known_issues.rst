Known issues
============

Each item is something this release does not do, a test that fails, or a
weakness that a test, a checker or a review found and that is not fixed yet.

Failing tests
-------------

The tests below fail on the design as it stands. They stay in the suite and
are listed in ``dv/tests/known_failures.txt``, so ``make test`` reports them
without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top_small.downslew_light_load_de``, ``top_large.downslew_light_load_de``
     - A 10 mV/us down-slew at light load with diode emulation enabled. The
       slew runs in forced continuous conduction and the output trails the
       reference by about 125 mV, so the error saturates at the end of the
       slew. When ``ref_down`` falls, diode emulation returns while the
       integrator still holds the continuous-conduction on-time (73 ns
       against the 39 to 42 ns that diode emulation needed at 1.0 V), the
       output rises and the saturated sample trips overvoltage. The fix
       needs two parts: feed the reference step forward into the
       integrator during a slew, and stay in forced continuous conduction
       after a down-slew until the output is back inside the window.

Features of later releases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Load line, current sensing, current balance, nonlinear transient
       response, automatic phase add and shed, telemetry and loop
       identification
     - These units (lvr_isn, lvr_bal, lvr_nlt, lvr_tel and the load line in
       lvr_ff) belong to later releases. ``lvr_top`` drives their nets
       (``ff_droop``, ``bal_trim``, ``nlt_hold``, ``isn_phase_oc``,
       ``isn_total_oc``) with zero. Targets 3 and 4 are not measured. The
       phase and total overcurrent classes of lvr_prot have their status,
       capture and response logic, but no detector feeds them.
   * - Mutants of the units not built
     - The shares of lvr_isn (2), lvr_nlt (2), lvr_bal (1) and lvr_tel (1),
       six of the 30, are drawn when those units' own tests first pass. 24
       rows are drawn and run.
   * - ``make pnr``, ``make coverage`` and ``make formal``
     - Not built. ``make synth`` (outside CI) counts 67,138 cells for the
       small build and 143,505 for the large one, both past the 40,000
       cells of a whole-block layout, so the layout must run unit by unit
       or at reduced size.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Command average in the loop
     - ``lvr_cmd_avg`` replaces each compensator output with the mean of the
       rail's last 16 (see Feed-forward in the interface specification). It
       adds half a sample period of delay to the loop on average, and the
       committed coefficients keep 49 to 50 degrees of phase margin with it,
       just under the 50 degrees of the coefficient design method. It
       belongs to none of the twelve units, so it has no mutant share.
   * - Start after a stop
     - The command average takes every record, run or not, so the first 15
       on-time commands after a start average the preset command with the
       zeros of the records before it.
   * - Overvoltage hold without a timeout
     - If the error stream stalls during an overvoltage hold, the phases
       stay low, because loss of feedback is not judged in SHUTDOWN.
   * - Soft-stop needs the reference
     - SOFTSTOP ends only when lvr_ref reports ``ref_stop_done``.
   * - APB transfer flops
     - The five flops that carry an APB transfer from its setup phase to its
       access phase load every cycle, also in reset, and have no reset. This
       lets an access in the first cycle after reset complete. They hold a
       defined value after the first clock edge in reset, and the reset
       synchronizer gives at least two.
   * - Top-level coverage
     - The top-level tests do not exercise overtemperature, overcurrent, two
       fault classes in one cycle, the outlier filter or a period change;
       the unit testbench of lvr_prot covers the protection cases. The
       harness produces two relative arrivals of the rails' samples; the
       unit testbench of lvr_comp covers all 16. The per-pulse check at the
       top level does not follow each phase's dither accumulator exactly;
       the pulse-level dither is checked by lvr_pwm's own testbench.
   * - Compensator rounding corner
     - A change of the rounding of the first p x D pass shows only about
       once in 2^17 samples. No directed test targets it.
   * - Lint with checkers
     - Linting the RTL together with the bound checkers gives Verilator's
       SYNCASYNCNET on ``rst_n``, because the checkers sample the reset at
       the clock. The lint target lints the RTL alone.
