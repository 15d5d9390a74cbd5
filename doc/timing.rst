Synthesis and timing
====================

Both builds are synthesized with the stock OpenROAD flow scripts on the ASAP7
platform and timed before placement at the slow and fast corners. The RTL is
written to a pipeline rule for the 400 MHz clock: a stage holds at most one
40-bit add or compare and a mux, an 18x18 multiply takes two stages, and the
APB read data is registered. The timing run checks that rule on real gates,
long before a layout exists.

Running it
----------

``make synth`` runs both builds, and ``make synth-small`` or
``make synth-large`` runs one. The flow is found through ``FLOW_HOME``. The
outputs go under ``build/timing/<build>/`` and the summary of a build is
``build/timing/<build>/report.txt``. The target fails when the worst setup
slack at the slow corner or the worst hold slack at the fast corner is
negative, or when any step of the flow or of the timing script fails. It runs
outside CI.

One flow configuration, ``syn/config.mk``, serves both builds. It reads the
same file lists as lint and simulation, so ``LVR_BUILD=small`` or
``LVR_BUILD=large`` is all that differs. Synthesis uses the slang frontend,
``SYNTH_ARGS = -noabc`` and no adder map, and maps to the slow corner
libraries. Each build is synthesized twice. The flat netlist is the one we
time. A hierarchical netlist, with all modules kept, gives the cell count of
each unit and is timed as a cross-check.

Constraints
-----------

``syn/constraints.sdc`` is shared with the layout runs. Outside logic is given
40% of the cycle on each side of every port.

===========================  ==========  ==========================================
constraint                   value       reason
===========================  ==========  ==========================================
clock ``clk``                2500 ps     400 MHz
input delay, max             1000 ps     40% of the period
input delay, min             50 ps       clock-to-output of the driving flop
output delay, max            1000 ps     40% of the period
output delay, min            -20 ps      20 ps hold time at the receiving flop
input drive                  BUFx2       typical on-die driver
output load                  4 fF        about four flop inputs
false path from ``rst_n``    all paths   asserts asynchronously, released by
                                         lvr_rst_sync
===========================  ==========  ==========================================

There are no other exceptions.

How the netlist is timed
------------------------

``syn/sta.tcl`` loads the synthesized netlist in OpenROAD with both corners
(WC is the slow corner at 0.63 V and 100 C, BC the fast corner at 0.77 V and
25 C). The clock is ideal and nets carry no wire parasitics, because nothing
is placed yet. OpenSTA warns (STA-1111) that some XOR, XNOR and half-adder
cells of the fast library have an extra non-unate arc that the slow library
lacks. The arcs both libraries share are the ones timed, so the warnings can
be ignored.

Synthesis leaves the synchronized reset on a single inverter that drives
all the flops of the block. Timed as it stands, that net alone costs tens of
nanoseconds and hides the real paths, and it also feeds a few data paths
(the APB decode uses it). We therefore let the resizer buffer the netlist in
its pre-placement mode (``repair_design -pre_placement``) before timing. This
happens in memory only, and the number of buffers it adds is reported. The
endpoints are the flop data pins and the output ports. The reset pins get
their recovery and removal checks in the layout run, after the reset tree is
built.

``syn/timing_paths.py`` maps the start and end point of each path back to the
RTL register and its declaration. Flops are named after the register they
implement, so ``u_top.u_comp.u_mac.mac_pp_lo_s1[27]`` is bit 27 of
``mac_pp_lo_s1`` in ``rtl/lvr_comp_mac.v``. The report lists the 20 worst
endpoints, and because one wide register fills the top of that list, also the
worst path of each register pair.

Results
-------

The figures below were measured at commit cbd2317 with Yosys 0.69 and the
OpenROAD flow scripts. Areas are in square micrometres and slacks in
picoseconds.

=========  ===========  =======  ======  ==========  =========  ========  =======
build      cells, flat  flops    area    synthesis   setup, WC  hold, BC  failing
=========  ===========  =======  ======  ==========  =========  ========  =======
lvr_small  67,138       8,395    9,244   230 s       +854.7     +26.9     0
lvr_large  143,505      18,354   19,618  431 s       +766.3     +26.9     0
=========  ===========  =======  ======  ==========  =========  ========  =======

The other two checks pass as well. Setup at BC has +1219.6 ps (small) and
+1168.1 ps (large) of slack, and hold at WC has +35.9 ps in both builds. The
resizer added about 5,000 buffers to the small build and 11,000 to the large
one before timing. The large build synthesizes whole in about seven minutes,
so there was no need to time it unit by unit.

The hierarchical netlist gives the size of each unit. It is larger than the
flat one because no logic is shared or removed across a module boundary, but
the proportions hold. lvr_ref has one instance per rail.

=========  =========  =========
unit       lvr_small  lvr_large
=========  =========  =========
lvr_pwm    27,895     78,170
lvr_reg    11,562     26,755
lvr_phm    6,613      22,377
lvr_comp   11,264     16,038
lvr_ff     13,666     14,287
lvr_prot   3,681      6,947
lvr_ref    2,179      4,469
lvr_efe    2,282      2,377
others     22         18
total      79,164     171,438
=========  =========  =========

Note that both builds are past the 40,000 cells up to which the layout runs
the whole block, so the layout has to go unit by unit or at reduced sizes.

The tightest register pairs at WC are listed below. None fails, and the
closest leaves about 30% of the cycle.

=====  =======  ==================================  ==================================
build  slack    start                               end
=====  =======  ==================================  ==================================
large  +766.3   ``u_comp.ctx_rail``                 ``u_comp.u_mac.mac_pp_lo_s1``
large  +802.8   ``u_pwm.g_phase[6].u_guard.``       ``u_pwm.g_phase[6].u_guard.``
                ``pwm_cycle``                       ``pwm_istrobe``
large  +807.4   ``paddr``                           ``u_reg.prdata``
large  +846.1   ``u_comp.u_mac.mac_prod``           ``u_comp.u_acc.acc_dstate``
large  +853.1   ``tadc_data``                       ``u_prot.u_detect.prot_ot_hot``
small  +854.7   ``u_pwm.g_phase[3].u_guard.``       ``u_pwm.g_phase[3].u_guard.``
                ``pwm_cycle``                       ``pwm_istrobe``
large  +922.6   ``g_ref[0].u_ref.ref_ramp_q``       ``g_ref[0].u_ref.ref_ramp_q``
=====  =======  ==================================  ==================================

Three of these do more in one stage than the pipeline rule allows, and still
pass. The strobe
of the pulse guard (``pwm_istrobe``) is computed in one stage through an add,
two compares with their muxes, a subtract, a third compare and an equality
test, all on 12- to 17-bit values. The ramp of lvr_ref checks each bound with
a three-operand add, then a zero test and the state mux. The path into the
multiplier goes through the rail select of the derivative state and the pass
select before the first half of the 18x18 multiply, which is two muxes where
the rule allows one. The APB read (``paddr`` to ``prdata``) arrives 1000 ps
late by constraint and still has 800 ps to spare after the decode and the
read mux.

The worst hold slack is on flops that drive a port directly (``prdata``,
``pslverr``, ``irq``), where the 20 ps hold time at the receiver is checked
against the clock-to-output of the flop. Between flops the worst hold slack
at BC is +28.3 ps.

The generic ``abc`` pass was also tried, with an empty ``SYNTH_ARGS``. It
gives a smaller netlist with about 5% fewer flops, and less slack on the
small build. Both settings finish in about the same time, so we keep
``-noabc``. This comparison ran a few commits earlier, where the ``-noabc``
figures were the same as above.

==============  ===========  ======  =========  ===========  ======  =========
``SYNTH_ARGS``  small cells  flops   setup, WC  large cells  flops   setup, WC
==============  ===========  ======  =========  ===========  ======  =========
``-noabc``      67,138       8,395   +854.7     143,505      18,354  +766.3
empty           62,699       7,903   +696.2     140,222      17,517  +763.2
==============  ===========  ======  =========  ===========  ======  =========

What was not run
----------------

Nothing here is placed, routed or extracted, so wire delay, clock skew and
the reset tree are missing from the figures. Recovery and removal at the
reset pins were not checked. The figures say whether the RTL meets its
pipeline rule. They do not sign off timing, which is the job of the layout
run.

After the command average was added between lvr_comp and lvr_ff, the small
build was synthesized and timed again with ``make synth-small``: 70,324
cells, worst setup slack +861.3 ps at WC and worst hold slack +26.9 ps at
BC. Its add ends in lvr_ff's input register, and no path through it is
among the worst. The large build was not run again.
