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
libraries. The flat netlist of the large build is mapped with ABC's area
script (``ABC_AREA=1``), because the default speed script ran out of memory
on it. Each build is synthesized twice. The flat netlist is the one we
time. A hierarchical netlist, with all modules kept, gives the cell count of
each unit and is timed as a cross-check.

Constraints
-----------

``syn/constraints.sdc`` is shared with the layout runs. Outside logic is given
40% of the cycle on each side of every port of lvr_small and lvr_large.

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

A unit laid out on its own (see Layout below) gets 1000 ps before its inputs
and 1500 ps after its outputs instead. A path from a flop in one unit to a
flop in another is then charged exactly one period over the two runs, and
every unit port is at least as tight as a port of the block. The minimum
delays are the same as above.

The telemetry window read has its own split. lvr_tel decodes the APB
address of the setup cycle and registers the read word, the mapped flag and
the writable flag, and lvr_reg merges them into ``prdata`` and ``pslverr``
after its own flops. In the lvr_reg run the address (``reg_tel_addr``,
which is ``paddr`` passed through) must leave by 50% of the cycle, and
``prdata`` and ``pslverr`` keep the block budget of 1000 ps, so the merge
has 500 ps. In the lvr_tel run the address arrives at 50%. The flat run
times the whole path with the block budgets above.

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
endpoints are the flop data pins and the output ports. Recovery and removal
at the reset pins are not checked here, nor in the unit layouts, where the
reset port is a false path.

``syn/timing_paths.py`` maps the start and end point of each path back to the
RTL register and its declaration. Flops are named after the register they
implement, so ``u_top.u_comp.u_mac.mac_pp_lo_s1[27]`` is bit 27 of
``mac_pp_lo_s1`` in ``rtl/lvr_comp_mac.v``. The report lists the 20 worst
endpoints, and because one wide register fills the top of that list, also the
worst path of each register pair.

Results
-------

The hierarchical synthesis of each build (``make synth-hier-small`` and
``make synth-hier-large``) at commit 2f672ee gives the size of each unit
below. That commit has this release's RTL except the registered done flags
of lvr_ref, which leave the unit's outputs unchanged. Areas are in square
micrometres, and lvr_ref of the large build counts both rails.

========  ===========  ======  ======  ===========  ======  ======
unit      small cells   flops    area  large cells   flops    area
========  ===========  ======  ======  ===========  ======  ======
lvr_pwm        31,299   2,337   3,818       91,173   6,006  10,980
lvr_isn        23,091   2,090   3,085       27,451   2,744   3,670
lvr_nlt        22,523   2,146   2,990       34,207   3,349   4,533
lvr_tel        18,826   2,436   2,470       33,743   4,453   4,442
lvr_ff         17,249   1,180   2,203       22,992   1,754   2,957
lvr_reg        14,800   2,527   2,034       34,238   5,720   4,626
lvr_comp       13,530   1,422   1,788       18,014   1,924   2,378
lvr_bal        13,276   1,369   1,765       22,828   2,378   3,016
lvr_prot        8,778   1,100   1,214       12,551   1,745   1,739
lvr_phm         8,351     784   1,093       16,206   1,499   2,085
lvr_efe         2,411     110     289        2,477     140     302
lvr_ref         2,092     120     255        4,707     240     562
others             21       2       2           17       2       2
total         176,247  17,623  23,005      320,604  31,954  41,290
========  ===========  ======  ======  ===========  ======  ======

The small build's netlist, timed by ``syn/sta.tcl`` after 12,394 buffers
from the resizer, has no failing endpoint at either corner. The worst slacks in
picoseconds are:

=====  =======  =======  ========
check  WC       BC       failing
=====  =======  =======  ========
setup  +451.1   +1125.5  0
hold   +35.9    +26.9    0
=====  =======  =======  ========

The flat synthesis of the small build (``make synth-flat-small``) of the
same RTL has 148,288 cells, 17,095 flops and 20,215 square micrometres,
and took 4,664 s on a shared machine. After 11,736 buffers from the
resizer, no endpoint fails at either corner.

=====  =======  =======  ========
check  WC       BC       failing
=====  =======  =======  ========
setup  +309.4   +1166.7  0
hold   +35.9    +26.9    0
=====  =======  =======  ========

The worst setup path runs from ``pwm_cycle`` to ``pwm_strobe_ton`` in the
pulse guard of a phase slice of lvr_pwm (55 levels), and the next from
``bal_recip_b3`` to ``bal_chi_b4`` in lvr_bal.

The flat synthesis of the small build at commit a1c048b
(``make synth-flat-small``, Yosys 0.69) has 159,784 cells, 18,627 flops and
21,874 square micrometres, and took 2,207 s on a shared machine. After
12,768 buffers from the resizer, no endpoint fails at either corner.

=====  =======  =======  ========
check  WC       BC       failing
=====  =======  =======  ========
setup  +304.0   +1152.1  0
hold   +35.3    +27.1    0
=====  =======  =======  ========

The worst setup path still lies in a phase slice of lvr_pwm. It runs from
``pwm_step`` of the channel to ``pwm_rise_target`` of the pulse guard (55
levels), and the guard's ``pwm_cycle`` to ``pwm_strobe_ton`` path follows
at +311.7 ps.

The flat synthesis of the small build at commit 87881fd
(``make synth-flat-small``) has 174,425 cells, 20,757 flops and 24,067
square micrometres, and took 2,898 s on a machine loaded with other jobs
(a load average near 37 on 8 cores). Its peak memory was 1.1 GB. After
13,825 buffers from the resizer, no endpoint fails at either corner.

=====  =======  =======  ========
check  WC       BC       failing
=====  =======  =======  ========
setup  +342.9   +1114.0  0
hold   +35.3    +27.1    0
=====  =======  =======  ========

The guard's ``pwm_cycle`` to ``pwm_strobe_ton`` path in a phase slice of
lvr_pwm is again the worst (54 levels). ``bal_recip_b3`` to ``bal_chi_b4``
in lvr_bal follows at +348.6 ps and ``op_kind_s4`` to ``tel_energy`` in
lvr_tel at +362.0 ps. That commit still has the telemetry read answered
combinationally and the unregistered fault clears, so it does not time the
changes described under Unit outputs.

The flat synthesis of the large build at commit b662d33
(``make synth-flat-large``, with ABC's area script) has 329,255 cells,
37,333 flops and 42,736 square micrometres. Yosys took 2,752 s and the
whole step about 46 minutes on the same loaded machine, with a peak of
5.4 GB in ABC. After 17,203 buffers from the resizer, no endpoint fails at
either corner.

=====  =======  =======  ========
check  WC       BC       failing
=====  =======  =======  ========
setup  +537.4   +1097.0  0
hold   +35.3    +27.1    0
=====  =======  =======  ========

The guard's ``pwm_cycle`` to ``pwm_strobe_ton`` path of a phase slice is
the worst here too (51 levels). This commit has the registered telemetry
answer, so a window read now ends at the read flops of lvr_tel. The APB
address to ``tel_rdata`` has +658.5 ps in 22 levels.

The remaining figures of this section are those of an earlier state.

The figures below were measured with ``make synth`` at commit 796ce95, the
first commit with the current sense, balance and telemetry units in the
core, using Yosys 0.69 and the OpenROAD flow scripts. Areas are in square
micrometres and slacks in picoseconds.

=========  ===========  =======  ======  ==========  =========  ========  =======
build      cells, flat  flops    area    synthesis   setup, WC  hold, BC  failing
=========  ===========  =======  ======  ==========  =========  ========  =======
lvr_small  116,354      13,901   16,014  1,326 s     +591.4     +26.9     0
lvr_large  208,468      25,800   28,445  2,167 s     +362.9     +26.9     0
=========  ===========  =======  ======  ==========  =========  ========  =======

Timing passes at both corners in both builds, but the area does not. The
small build is more than twice its budget of 55,000 cells, and lvr_isn,
lvr_bal and lvr_tel together make up about 40% of the hierarchical count
below. Setup at BC has +1064.5 ps (small) and +964.4 ps (large) of slack,
and hold at WC has +35.9 ps in both builds. The resizer added 9,496 buffers
to the small build and 17,715 to the large one before timing. The machine
was shared with other jobs, so the synthesis times are longer than in
earlier runs.

The hierarchical netlist gives the size of each unit. It is larger than the
flat one because no logic is shared or removed across a module boundary, but
the proportions hold.

=========  =========  =========
unit       lvr_small  lvr_large
=========  =========  =========
lvr_pwm    23,391     68,492
lvr_isn    23,036     26,930
lvr_tel    18,799     33,903
lvr_ff     16,621     20,478
lvr_bal    13,363     22,978
lvr_comp   13,272     17,774
lvr_reg    13,184     31,079
lvr_prot   8,643      12,726
lvr_phm    4,446      10,981
lvr_efe    2,282      2,657
lvr_ref    1,967      4,375
others     21         17
total      139,026    252,391
=========  =========  =========

Both builds are also well past the roughly 60,000 cells that one layout run
takes outside its macros. One phase slice of lvr_pwm (``lvr_pwm_channel``
and ``lvr_pwm_guard``) is 3,704 cells against a budget of 1,500. In
lvr_reg, the shadow words now keep a flop only for their writable bits. In
the small build that took lvr_reg from 15,497 cells, in a run just before
the change, to 13,184, the new phase configuration block included.

The tightest register pairs at WC are listed below. None fails, and the
closest leaves about 15% of the cycle.

=====  =======  ==========================================  ==========================================
build  slack    start                                       end
=====  =======  ==========================================  ==========================================
large  +362.9   ``paddr``                                   ``u_tel.u_lid.lid_count``
large  +424.4   ``iadc_chan``                               ``u_isn.g_phase[9].isn_claim_rail_p``
large  +439.9   ``iadc_chan``                               ``u_isn.isn_pending``
large  +511.3   ``iadc_chan``                               ``u_isn.u_path.isn_tag``
small  +591.4   ``paddr``                                   ``u_tel.u_lid.lid_run_cnt``
small  +616.6   ``u_comp.u_acc.comp_valid``                 ``u_ff.u_filt.g_rail[0].filt_sum_q``
small  +616.8   ``u_tel.op_kind_s4``                        ``u_tel.g_rail[0].u_rail.tel_energy``
small  +624.0   ``u_comp.u_acc.comp_valid``                 ``u_ff.ff_rec_u_s1``
small  +638.1   ``u_comp.win_pipe``                         ``u_comp.u_mac.mac_pp_hi_s1``
small  +649.0   ``u_pwm.g_phase[5].u_slice.u_guard.``       ``u_pwm.g_phase[5].u_slice.u_guard.``
                ``pwm_cycle``                               ``pwm_strobe_ton``
small  +694.8   ``u_isn.u_path.isn_tag``                    ``u_isn.u_path.isn_dlo_s2``
=====  =======  ==========================================  ==========================================

In both builds the worst path starts at the APB address. lvr_tel decodes
``reg_tel_addr`` (the APB address) combinationally, and its loop
identification counters load in the access phase of a write, so the address
arrives 1000 ps late by constraint and still passes through the decode and
a 20-bit counter load.
In the large build the current ADC's channel comes next. It arrives 1000 ps
late as well and goes through lvr_isn's match against the 16 phases before
it is registered.
The worst hold slack is again on flops that drive a port directly
(``prdata``, ``pslverr``, ``irq``).

An earlier comparison at commit cbd2317, before the current-path and
telemetry units, tried the generic ``abc`` pass with an empty
``SYNTH_ARGS``. It gave a smaller netlist with about 5% fewer flops, and
less slack on the small build, so we keep ``-noabc``.

==============  ===========  ======  =========  ===========  ======  =========
``SYNTH_ARGS``  small cells  flops   setup, WC  large cells  flops   setup, WC
==============  ===========  ======  =========  ===========  ======  =========
``-noabc``      67,138       8,395   +854.7     143,505      18,354  +766.3
empty           62,699       7,903   +696.2     140,222      17,517  +763.2
==============  ===========  ======  =========  ===========  ======  =========

Layout
------

Both builds are far past the 40,000 cells that one layout run may take, so
``make pnr`` lays them out unit by unit with the stock flow at 2.5 ns and
both corners. Each unit of a build is one run, with the unit module as the
top and the build's sizes passed as top parameters (``VERILOG_TOP_PARAMS``).
The configuration and the SDC are the same files as for ``make synth``.
``LVR_UNIT`` selects the top, and the SDC gives a unit the port budgets
described under Constraints.

The runs are named after their make target, for example
``make pnr-small-comp``, and ``make pnr`` runs all 24 of them. lvr_ref has no
size parameter, so the small build's run takes rail 0 and the large build's
run rail 1. lvr_pwm of the large build is past 40,000 cells at 16 phases
(91,173 in the hierarchical synthesis), and the small build's lvr_pwm has
31,299 cells at 6 phases, so 8 phases would be close to the limit. Its run
therefore uses 6 phases on 2 rails. Every phase of lvr_pwm has
its own slice and the rail logic is shared, so the reduced run contains every
kind of path of the 16-phase unit.
The reset and converter-channel glue of lvr_top (lvr_rst_sync and
lvr_cvt_gate) is not laid out on its own. The flat synthesis times it.

A run passes when every net is routed, the router reports no DRC violation,
and no setup or hold slack is negative at either corner. After the flow's
final report, ``syn/pnr_corners.tcl`` writes the worst setup and hold slack
at each corner and the number of unrouted signal nets.
``syn/pnr_report.py`` then reads these figures, the cell count and area of
the final report and the DRC count of detailed routing. It prints one line
per run and fails on a missing report, a missing or unparsed figure, or a
run that does not pass. ``make pnr-report`` prints the table of whatever has
finished. A run still going shows as failing with the report it lacks and
the last step it logged, and a run never started shows as not run.

The runs below were made on copies of the commits in the last column, each
with the make target in the first column and ``NUM_CORES=2``, on a machine
shared with other jobs. Slacks are in picoseconds and areas in square
micrometres. A run passes with every net routed, no DRC violation and no negative slack.

=======================  ======  =======  ========  ========  =======  =======  ===  ========  =======
target                   cells   area     setup WC  setup BC  hold WC  hold BC  DRC  unrouted  commit
=======================  ======  =======  ========  ========  =======  =======  ===  ========  =======
``make pnr-small-efe``   2,746   299.9    +517.2    +878.9    +14.8    +28.1    0    0         a1c048b
``make pnr-small-ref``   3,239   353.3    +406.1    +769.0    +6.1     +23.7    0    0         a1c048b
``make pnr-small-phm``   9,165   1,079.9  +256.8    +800.4    +18.6    +20.6    0    0         a1c048b
``make pnr-small-prot``  12,722  1,518.7  +470.1    +790.4    +24.1    +20.9    0    0         a1c048b
``make pnr-small-bal``   14,684  1,815.3  +659.6    +827.1    +42.9    +16.2    0    0         a1c048b
``make pnr-small-comp``  15,993  1,907.7  +191.1    +763.4    +29.6    +23.0    0    0         2609922
``make pnr-small-reg``   22,740  2,650.4  +1279.6   +1411.2   +61.8    +36.9    0    0         ff87fd5
``make pnr-large-efe``   2,923   323.7    +505.3    +872.0    +14.0    +32.3    0    0         a1c048b
``make pnr-large-ref``   3,325   366.9    +436.4    +798.5    +7.9     +24.6    0    0         a1c048b
``make pnr-large-prot``  18,946  2,213.9  +268.3    +769.1    +31.4    +19.4    0    0         ff87fd5
``make pnr-large-phm``   19,826  2,302.9  +95.4     +751.1    +58.9    +23.7    0    0         ff87fd5
``make pnr-small-nlt``   23,195  2,804.8  +241.8    +809.8    +56.3    +22.2    0    0         4cc01e3
``make pnr-large-nlt``   49,183  5,861.7  -1.1      +762.6    +50.0    +16.5    0    0         4cc01e3
``make pnr-large-nlt``   48,417  5,783.4  -2.7      +767.4    +49.5    +16.8    0    0         f973202
=======================  ======  =======  ========  ========  =======  =======  ===  ========  =======

Twelve of the 24 runs pass, and large-nlt fails setup at WC on both of
its runs, on paths from the ``efe_err`` port to the event state that carry
about 150 ps of hold buffers placed on the input. The small-nlt run
predates the parallel sample tests of lvr_nlt (f973202), which shorten
that path. Detailed routing of lvr_isn needs more memory than the
machine's 23 GB allows beside other runs, so the two isn runs have no
figure. The other nine (small-ff, small-pwm, small-tel, large-bal,
large-comp, large-ff, large-pwm, large-reg and large-tel) have no figure
either, because they were not run to their end. Three of
the passing runs predate later changes to their units: small-prot the
judging of input undervoltage in every state but OFF, the two lvr_ref runs
the ramp-end pulse, and small-reg the registered fault clears and telemetry
answer and the TAU field of NLT_COUT.

The unit runs compose only as far as their budgets go. Hold between two
units is checked in neither run, because each run builds its own clock tree
and the skew between the two trees is unknown. Recovery and removal of the
synchronized reset are not checked either, because ``rst_n`` is a false path
in every run.

Unit outputs
------------

A unit output that feeds another unit's logic should come straight from a
flop, so the receiving unit has the whole of its budget. An output counts
as registered when each bit is driven by a flop, an inverted flop or a
constant. ``syn/unit_outputs.py`` elaborates one unit with Yosys and lists
the outputs that are not, for example

.. code-block:: sh

   python3 syn/unit_outputs.py --filelist rtl/lvr_small.f --top lvr_reg \
     --param NUM_RAILS=2 --param NUM_PHASES=16

We ran it on every unit at both builds' sizes. lvr_tel, lvr_prot,
lvr_phm, lvr_bal, lvr_efe, lvr_isn, lvr_nlt and lvr_pwm list nothing. The
outputs that are left are below. The fault clears (``reg_fault_clr``) and
the telemetry write strobe (``reg_tel_wr``) used to be decoded after the
second APB stage, and lvr_tel answered a window read combinationally. All
three now leave from flops loaded at the end of the setup cycle, so their
timing at the receiving unit is the same as before.

==========================================  ==============  ================================
output                                      feeds           logic after the flops
==========================================  ==============  ================================
``ref_stop_done`` (lvr_ref)                 lvr_prot        an AND-OR of the late-stop flag
                                                            and the state flops
``reg_tel_addr`` (lvr_reg)                  lvr_tel         none, it is ``paddr``
``prdata``, ``pslverr`` (lvr_reg)           block port      the merge of the telemetry
                                                            answer
``pready`` (lvr_reg)                        block port      none, it is the synchronized
                                                            reset
``ff_filt_u`` (lvr_ff)                      testbench only  command filter output
==========================================  ==============  ================================

Because the telemetry write strobe now leaves lvr_reg before lvr_tel has
judged the write, lvr_tel drops a strobe that its own registered flags
refuse, and lvr_reg raises PSLVERR from the same flags.

Gate-level checks
-----------------

``make gate`` takes the netlists of ``make synth`` (the flat ones, or the
hierarchical ones with ``GATE_VARIANT=hier``) and runs two checks on each
build, outside CI.

``make gate-x-<build>`` simulates the netlist in Icarus with the PDK's
behavioural cell models, so every flop starts unknown. The inputs idle at
zero, ``rst_n`` is held low for eight cycles and released, and for the
next 2000 cycles the PWM level and drive, the stage enables, the fine codes,
the current strobes, the DAC code, PREADY, PSLVERR and the interrupt must
hold no unknown bit. The same testbench fails on the RTL when reset is
never asserted, so the check can see an unknown output.

``make gate-top-<build>`` builds the Verilator harness around the netlist,
with cell models that Yosys reads from the liberty files, and runs one
top-level test (``target1_v0750_l050`` by default). The harness drives the
netlist's outputs into the plant. The RTL runs beside it on the same
inputs and carries the stream monitor that the scoreboard needs, and the
first clock on which any output of the two differs after reset stops the
test.

The flat netlist of the small build at commit a1c048b leaves reset with
every checked output known (``make gate-x-small``). So did both netlists
of the small build at commit 2f672ee, flat and hierarchical, and the flat
netlist at commit 87881fd (2,181 s for the Icarus build and run).

The Verilator build of ``make gate-top-small`` had never finished. We
traced it to Verilator itself, not to gcc. Its passes grow faster than
linearly with the number of cell instances in the one flat module, and
module inlining grows fastest. On chains of ASAP7 flops and XNOR cells
built from the same cell models, the verilation took the CPU times below.

=================  ===========  ================
cells              inlined      ``-fno-inline``
=================  ===========  ================
3,000              5.9 s        4.6 s
6,000              17.0 s       11.3 s
12,000             51.5 s       30.7 s
=================  ===========  ================

At 12,000 cells inlining alone took 39% of the time. Extended at the same
rate to the 174,425 cells of the small netlist, the verilation needs about
an hour of CPU when inlined and about 25 minutes without inlining, before
gcc starts. The target therefore keeps the cells as modules
(``-fno-inline``), splits the generated functions, and compiles at -O1.

What was not run
----------------

Nothing here is placed, routed or extracted, so wire delay, clock skew and
the reset tree are missing from the figures. Recovery and removal at the
reset pins were not checked. The figures say whether the RTL meets its
pipeline rule. They do not sign off timing, which is the job of the layout
run.
