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
libraries. An early comparison with the generic ``abc`` pass gave about 5%
fewer flops but less setup slack on the small build, so we keep
``-noabc``. The flat netlist of the large build is mapped with ABC's area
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

The lvr_ff run does not time ``ff_filt_u``. That output is the filtered
command of the record in flight, taken combinationally from the unit's
inputs for the testbench's monitor. No flop of the block receives it, and
the flat netlist drops it.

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

The cell counts of units and the flat figures below come from ``make
synth`` at commit b9fad9e, on a machine shared with layout runs, except
where a607209 is named. The RTL of lvr_nlt and lvr_isn_est changed at
a607209, which is the RTL of this release.

The hierarchical synthesis of each build (``make synth-hier-small`` and
``make synth-hier-large``) gives the size of each unit. lvr_ref of the
large build counts both rails, and lvr_comp_dcm, instantiated beside
lvr_comp in lvr_top, is counted on its own.

============  ===========  ===========
unit          small cells  large cells
============  ===========  ===========
lvr_pwm            28,822       80,984
lvr_isn            54,798       74,212
lvr_nlt            20,528       40,271
lvr_reg            16,031       36,527
lvr_tel            18,763       33,904
lvr_ff             17,590       23,919
lvr_bal            13,535       22,733
lvr_comp_dcm       14,286       21,321
lvr_comp           13,809       18,469
lvr_phm             9,146       17,366
lvr_prot           10,227       14,907
lvr_ref             2,831        5,498
lvr_efe             2,411        2,549
others                 61           97
total             222,838      392,757
============  ===========  ===========

The flat netlists are the ones we time. The small build
(``make synth-flat-small``) has 186,576 cells, 21,773 flops and 25,654
square micrometres, and Yosys reported a peak of 1.1 GB. The large build
(``make synth-flat-large``, with ABC's area script) has 348,070 cells,
38,997 flops and 45,306 square micrometres, and Yosys reported 2.0 GB.
After 14,549 and 18,128 buffers from the resizer, no endpoint fails at
either corner in either build. The worst slacks in picoseconds are:

=====  ===========  ===========  ===========  ===========  ========
check  small WC     small BC     large WC     large BC     failing
=====  ===========  ===========  ===========  ===========  ========
setup  +390.8       +1153.4      +560.9       +1081.7      0
hold   +35.3        +27.0        +35.3        +27.0        0
=====  ===========  ===========  ===========  ===========  ========

``make synth`` passes on the RTL of a607209 as well. The flat small build has 188,441
cells with +358.1 ps of setup slack at WC and +27.0 ps of hold slack at BC,
and the flat large build 359,748 cells with +526.8 ps and +27.0 ps. In the
hierarchical netlists lvr_isn has 59,340 and 84,024 cells and lvr_nlt
21,375 and 42,368 (small and large), about 4,500 and 9,800 cells more
than before, mostly the two extra sums per phase in lvr_isn_est.

In both builds at b9fad9e the worst setup path runs from ``pwm_cycle`` to
``pwm_strobe_ton`` in the pulse guard of a phase slice of lvr_pwm. The
hierarchical netlists, timed the same way as a cross-check, have no failing
endpoint either (+465.6 ps and +641.5 ps of setup slack at WC, +27.0 ps of
hold slack at BC).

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
``make pnr-small-comp``, and ``make pnr`` runs all 26 of them, 13 units per
build, one after another. It goes on past a failing run and ends with the
table described below, which fails if any run failed. lvr_comp_dcm, which
lvr_top instantiates beside lvr_comp, is a unit of its own. lvr_ref has no
size parameter, so the small build's run takes rail 0 and the large
build's run rail 1. The reset and converter-channel glue of lvr_top
(lvr_rst_sync and lvr_cvt_gate) is not laid out on its own. The flat
synthesis times it.

Two units of the large build are laid out at reduced sizes. In the
hierarchical synthesis above, lvr_pwm of the large build has 80,984 cells
at 16 phases, and the small build's has 28,822 at 6 phases, so 8 phases
would be close to the 40,000-cell limit. Its run therefore uses 6 phases on
2 rails. Every phase of lvr_pwm has its own slice and the rail logic is
shared, so the reduced run contains every kind of path of the 16-phase
unit. lvr_isn of the large build has 74,212 cells at 16 phases, and the
detailed routing of a full-size run reached 22.9 GB of the machine's 23 GB
before it was stopped. Its run uses 9 phases on 2 rails. The phase index
and the adder tree of the rail totals in lvr_isn_est are as wide and as
deep at 9 phases as at 16 (the tree has ``$clog2(N)`` levels), so this run
too contains every kind of path of the full unit. Both sizes are set in
``syn/pnr.mk`` (``PNR_SIZES_large-pwm`` and ``PNR_SIZES_large-isn``).

lvr_reg of the large build keeps its full size but has its own floorplan
settings (``PNR_FLOW_large-reg``). It has 6,060 ports, more than the 4,616
pin slots on the edge of a die at the usual 40% utilization, so its run
places it at 22%, puts the pins on two layer pairs (M4 and M6 across, M5
and M7 up), and ``syn/pnr_pins.tcl`` hands the ports to the four edges in
turn, bit by bit. Placed next to their flops, the status inputs of one unit
landed on one 45 um stretch of edge with about 3,400 hold buffers behind
them, which global routing could not clear. The same script keeps the
input-to-output paths together: each ``paddr`` bit beside its copy on
``reg_tel_addr``, and the telemetry answer beside ``prdata`` and
``pslverr``.

Inputs and hold in a unit run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each run builds its own clock tree, which delays the clock at the flops by
about 300 ps at WC. An input may change 50 ps after the edge at the port
(its minimum delay), so the flow adds 250 to 350 ps of hold buffers between
each input and the flops it reaches, thousands of buffers in a large unit
(4,041 in the large lvr_nlt run). The buffers mostly sit on the input net
itself, where they also delay the setup paths. A path from an input, which
arrives 1000 ps into the cycle, therefore keeps about 1.1 ns for logic
instead of 1.5 ns. Synthesis cannot see this. ABC maps the unit without the
input delays and turns compares and adds that are fast enough on their own
into ripple chains to save area. That is how the large lvr_nlt run missed
setup by 2.7 ps, on the compares of the error sample, and how the large
lvr_isn run came within 27 ps at CTS, on the per-phase estimate update.

Two changes keep the logic after such inputs short. In lvr_nlt, the sample
tests (lvr_nlt_tests), the pick of the values K samples back with the
slope pre-adds (lvr_nlt_past), and the sums of the load estimate
(lvr_nlt_sample) are small modules with the ``keep_hierarchy`` attribute.
Synthesis maps each one on its own, where these compares and adds are the
longest paths, so they are mapped for depth. In lvr_isn_est every phase
forms one sum for each pin state, and the pin states, which arrive late
from lvr_pwm, only pick the result.

Passing a run
~~~~~~~~~~~~~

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
shared with other jobs. Each unit's RTL at that commit is that of this
release, except in the two older large-nlt runs (see below). Slacks are in
picoseconds and areas in square micrometres. A run passes with every net
routed, no DRC violation and no negative slack.

===========================  ======  =======  ========  ========  =======  =======  ===  ========  =======
target                       cells   area     setup WC  setup BC  hold WC  hold BC  DRC  unrouted  commit
===========================  ======  =======  ========  ========  =======  =======  ===  ========  =======
``make pnr-small-efe``       2,746   299.9    +517.2    +878.9    +14.8    +28.1    0    0         a1c048b
``make pnr-small-ref``       3,354   368.5    +366.9    +779.1    +8.4     +21.4    0    0         808f5c5
``make pnr-small-phm``       9,687   1,166.4  +296.5    +804.8    +15.7    +18.3    0    0         808f5c5
``make pnr-small-prot``      13,235  1,582.6  +429.0    +787.2    +20.5    +20.5    0    0         b9fad9e
``make pnr-small-bal``       14,937  1,851.5  +617.1    +827.2    +43.2    +19.6    0    0         808f5c5
``make pnr-small-comp``      15,993  1,907.7  +191.1    +763.4    +29.6    +23.0    0    0         2609922
``make pnr-small-comp_dcm``  16,983  2,067.6  +294.8    +819.7    +45.2    +23.3    0    0         20fc6ff
``make pnr-small-ff``        18,467  2,226.1  +91.1     +798.1    +41.3    +28.8    0    0         4324726
``make pnr-small-tel``       19,351  2,482.8  +340.8    +810.3    +39.0    +25.9    0    0         01282ac
``make pnr-small-reg``       23,227  2,696.2  +72.8     +160.5    +42.5    +25.9    0    0         808f5c5
``make pnr-small-nlt``       25,244  2,989.1  +452.5    +812.2    +55.8    +22.8    0    0         a607209
``make pnr-small-pwm``       32,131  3,675.8  +35.2     +735.6    +52.1    +21.0    0    0         01282ac
``make pnr-large-efe``       2,923   323.7    +505.3    +872.0    +14.0    +32.3    0    0         a1c048b
``make pnr-large-ref``       3,448   380.8    +428.6    +798.7    +9.7     +25.9    0    0         808f5c5
``make pnr-large-prot``      19,287  2,277.2  +294.0    +771.8    +34.4    +22.0    0    0         b9fad9e
``make pnr-large-phm``       20,288  2,392.6  +111.4    +737.5    +39.5    +18.6    0    0         808f5c5
``make pnr-large-bal``       22,966  2,938.8  +186.1    +819.0    +52.4    +21.6    0    0         01282ac
``make pnr-large-comp``      23,762  2,746.6  +355.7    +769.1    +41.4    +21.5    0    0         01282ac
``make pnr-large-ff``        25,409  3,031.1  +46.9     +776.6    +59.9    +31.0    0    0         4324726
``make pnr-large-comp_dcm``  25,762  3,070.5  +333.6    +811.6    +50.8    +23.9    0    0         20fc6ff
``make pnr-large-tel``       34,286  4,396.1  +340.3    +771.5    +52.3    +20.8    0    0         01282ac
``make pnr-large-pwm``       37,701  4,249.4  +24.0     +724.6    +55.8    +21.5    0    0         e4214c1
``make pnr-large-nlt``       49,183  5,861.7  -1.1      +762.6    +50.0    +16.5    0    0         4cc01e3
``make pnr-large-nlt``       48,417  5,783.4  -2.7      +767.4    +49.5    +16.8    0    0         f973202
``make pnr-large-nlt``       51,396  6,026.3  +103.6    +759.4    +49.2    +20.7    0    0         a607209
===========================  ======  =======  ========  ========  =======  =======  ===  ========  =======

Twenty-three of the 26 runs pass. large-nlt failed setup at WC at
4cc01e3 and f973202, on paths from the ``efe_err`` port to the event state,
and passes at a607209 with the sample logic of lvr_nlt in kept modules.
Three runs have no figure on this release. ``make pnr-large-isn`` at 9
phases reached detailed routing twice on a607209. The first run was killed
for memory at 12.7 GB in its first iteration, beside a synthesis, and the
second was in its third iteration at 19.9 GB with 435 violations left when
these figures were collected. Its global route had +182 ps of setup slack
at CTS. ``make pnr-large-reg`` passes global routing with the pin settings
above (no overflow, +67.5 ps of setup slack at WC), but its detailed
routing was killed for memory at 16.3 GB in the first iteration while the
lvr_isn run was routing beside it. ``make pnr-small-isn`` passed at 77cbf68 in a run whose
figures we do not have, and was not run again after lvr_isn_est
changed at a607209. The other runs in the table were not run again either,
because no RTL of their units changed.
The lvr_ff runs take the timing exception on ``ff_filt_u`` described under
Constraints.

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

The flat small netlist of the RTL of a607209, which is that of this
release, leaves reset with every checked output known
(``make gate-x-small``). ``make gate-x-large`` passed on the netlist of
b9fad9e and was not run again after lvr_nlt and lvr_isn_est changed. The large build's check
took about 10 minutes in Icarus.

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
