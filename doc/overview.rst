Design overview
===============

Loire-VRC regulates one or two output rails of a multiphase buck converter.
Each rail runs the same chain once per error sample, and the 16-cycle sample
period of the error ADC is the heartbeat of the rail. Everything runs on one
400 MHz clock, which also clocks the PWM counters. The ports, registers and
arithmetic are specified in the interface specification, and this page only
explains how the pieces fit together.

The loop
--------

The error ADC measures the output against a window centred on the reference
that we set through ``dac_code``. A sample goes through the chain below.

===========  ===============================================================
unit         job
===========  ===============================================================
lvr_efe      offset and gain calibration, outlier rejection, saturation flags
lvr_comp     parallel PID with a derivative pole on one shared 18x18 MAC
lvr_ff       command filter (mean of the rail's last 1 to 16 commands), then
             scaling by the period and 1/Vin into an on-time
lvr_pwm      places every phase's pulse to 1/512 cycle, with the pulse guard
===========  ===============================================================

The command filter matters because each phase latches one command per
period. A proportional kick that lasts one sample is either taken for a
whole period or missed, and averaging over 16 samples lets every period
start see it. At every start the filter is filled with the integrator's
preset command, so the first commands are not diluted.

Around the chain, lvr_ref ramps the reference and sets the DAC, lvr_phm
decides which phases switch and where they sit in the period, and lvr_prot
runs the rail sequencer and every fault detector. lvr_reg holds the shadow
registers, the committed copies and both coefficient banks of every rail.

The current path starts at the current ADC, which samples each phase at the
middle of its on-time (``istrobe``). lvr_isn calibrates the sample, corrects
it for the DCR temperature, scales a diode-emulation sample to the period
average and keeps each rail's total and phase count. lvr_bal trims each
phase's on-time towards the rail mean, and lvr_prot predicts each pulse's
peak current for the cycle-by-cycle overcurrent check and compares the rail
total with its limit. lvr_tel averages the rail's voltages, currents and
powers, integrates the input energy, and injects a sine into one rail's
compensator input to measure the loop gain.

Take an example on the small build. A sample arrives on ``eadc_valid`` in
cycle 0, leaves lvr_efe in cycle 3, waits at most five cycles for its MAC
window in lvr_comp, leaves lvr_comp 11 cycles after that window starts and
reaches lvr_pwm as an on-time record 3 cycles later. Each phase takes that
record at its next period start, so the pins follow within one interleave
slot.

Settings and banks
------------------

Software writes shadow registers and then arms a commit. The commit is
applied at the rail's next sample boundary, when lvr_comp takes a sample,
and travels down the chain as a flag on that sample. Every stage switches
to the new values when the flagged sample passes it, so no sample mixes two
generations. Bank swaps work the same way.

Top level
---------

Besides the unit instances, ``lvr_top`` holds the reset synchronizer
``lvr_rst_sync`` and four ``lvr_cvt_gate`` instances, which drop converter
samples whose channel is out of range and report the drop to lvr_reg. The
internal reset drives every unit, so while it is asserted every converter
sample is ignored and every output is in its reset state. Nothing else is
gated at the top.

Internal nets carry exactly the names of the unit interface table in the
specification, because the testbench binds a monitor to ``lvr_top`` and
reads them by name.

``lvr_small`` and ``lvr_large`` only set NUM_RAILS and NUM_PHASES. A port
that depends on them is a flat vector with rail ``r`` or phase ``p`` in the
slice ``[r*W +: W]``.

Verification
------------

The closed-loop testbench in ``dv/tb`` holds the plant, the converters and
the delay line in C++, and checks the block against the reference model in
``dv/model``. lvr_comp, lvr_ff, lvr_pwm, lvr_prot and lvr_reg also have
unit testbenches under ``dv/unit``, and the loop identification routine
``sw/lvr_lid.c`` has a C test there. Every unit has a bound checker in ``dv/sva``.
The one bound to ``lvr_top`` checks the outputs during reset, that every
in-range error sample gets exactly one on-time record within 24 cycles, and
that ``fine_code`` is zero in the cycle before every rising edge of
``pwm_level``.
