# Layout of both builds unit by unit in the OpenROAD flow

PNR_DIR = $(abspath $(BUILD))/pnr
PNR_UNITS = ref efe bal phm ff nlt isn comp comp_dcm prot tel reg pwm
PNR_RUNS = $(foreach build,$(BUILDS),$(PNR_UNITS:%=$(build)-%))

# Sizes of each run
# lvr_ref has no size parameter; the small run takes rail 0 and the large
# run rail 1, so both instances are laid out. lvr_pwm of the large build is
# past 40,000 cells at 16 phases and would be close to it at 8, so it runs
# at 6 phases of 2 rails.
PNR_SIZES_small = NUM_RAILS 1 NUM_PHASES 6
PNR_SIZES_large = NUM_RAILS 2 NUM_PHASES 16
PNR_SIZES_small-ref = RAIL 0
PNR_SIZES_large-ref = RAIL 1
PNR_SIZES_large-pwm = NUM_RAILS 2 NUM_PHASES 6

# lvr_isn of the large build is past 40,000 cells at 16 phases, and its
# detailed routing at that size needs more memory than 24 GB. Nine phases
# keep the widths of the phase index and the depth of the rail adder tree
# of 16, so the reduced run still has every kind of path.
PNR_SIZES_large-isn = NUM_RAILS 2 NUM_PHASES 9

# Flow settings of single runs
# lvr_reg of the large build has 6,060 ports, more than the pin slots on the
# edge of a die at 40% utilization (4,616). Its die is made larger, its pins
# take two layer pairs, and syn/pnr_pins.tcl spreads them over the edges.
PNR_FLOW_large-reg = CORE_UTILIZATION=22 'IO_PLACER_H=M4 M6' 'IO_PLACER_V=M5 M7' \
  PRE_IO_PLACEMENT_TCL=$(CURDIR)/syn/pnr_pins.tcl

pnr_build = $(word 1,$(subst -, ,$(1)))
pnr_unit = $(word 2,$(subst -, ,$(1)))
pnr_sizes = $(if $(PNR_SIZES_$(1)),$(PNR_SIZES_$(1)),$(PNR_SIZES_$(call pnr_build,$(1))))

.PHONY: pnr pnr-report $(PNR_RUNS:%=pnr-%)

# Every run, even past a failing one, then the table, which fails if any
# run failed
pnr: synth-flow-home
	-$(MAKE) --no-print-directory -k $(PNR_RUNS:%=pnr-%)
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)

# One unit of one build, from synthesis to the final report
$(PNR_RUNS:%=pnr-%): pnr-%: synth-flow-home
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk LVR_ROOT=$(abspath $(LVR_ROOT)) \
	  LVR_BUILD=$(call pnr_build,$*) LVR_UNIT=$(call pnr_unit,$*) \
	  VERILOG_TOP_PARAMS="$(call pnr_sizes,$*)" \
	  $(PNR_FLOW_$*) NUM_CORES=2 WORK_HOME=$(PNR_DIR)/$*
	python3 syn/pnr_report.py $(PNR_DIR) $*

# Table of every run, failing on a missing or failing run
pnr-report:
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)
