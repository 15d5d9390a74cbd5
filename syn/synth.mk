# Synthesis and pre-placement timing of both builds in the OpenROAD flow

TIMING_DIR = $(abspath $(BUILD))/timing
LVR_ROOT ?= $(CURDIR)

# Flow make for one build; the stem of the calling rule names the build
FLOW_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk LVR_BUILD=$* LVR_ROOT=$(abspath $(LVR_ROOT)) \
  NUM_CORES=2 WORK_HOME=$(TIMING_DIR)/$*

.PHONY: synth synth-flow-home
.SECONDARY: $(BUILDS:%=synth-flat-%) $(BUILDS:%=synth-hier-%)

synth: $(BUILDS:%=synth-%)

synth-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1; }

# Flat netlist for timing
# ABC's speed script runs out of memory on the large build's flat netlist,
# so that build is mapped with the area script.
SYNTH_FLAT_large = ABC_AREA=1

synth-flat-%: synth-flow-home
	$(FLOW_MAKE) $(SYNTH_FLAT_$*) synth
	rm -rf $(TIMING_DIR)/$*/sta
	$(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=lvr_sta \
	  LVR_TIMING_DIR=$(TIMING_DIR)/$*/sta run

# Hierarchical netlist for the cell count of each unit
synth-hier-%: synth-flow-home
	$(FLOW_MAKE) FLOW_VARIANT=hier SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth
	rm -rf $(TIMING_DIR)/$*/sta_hier
	$(FLOW_MAKE) FLOW_VARIANT=hier RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=lvr_sta \
	  LVR_TIMING_DIR=$(TIMING_DIR)/$*/sta_hier run

# Report, then fail on negative setup slack at WC or hold slack at BC
synth-%: synth-flat-% synth-hier-%
	@set -e; dir=$(TIMING_DIR)/$*; \
	rtlil=$$dir/results/asap7/lvr_$*/base/1_1_yosys_canonicalize.rtlil; \
	{ echo "lvr_$* from $(abspath $(LVR_ROOT)) at $$(test -e $(LVR_ROOT)/.git && git -C $(LVR_ROOT) describe --always --dirty || echo 'no git commit')"; \
	  grep -h "End of script" $$dir/logs/asap7/lvr_$*/base/1_2_yosys.log | sed 's/^/synthesis: /'; \
	  grep -v "^cells " $$dir/sta/summary.txt; \
	  grep "^cells total" $$dir/sta/summary.txt; \
	  grep "^cells " $$dir/sta_hier/summary.txt | sed 's/^cells/hierarchical cells/'; \
	  for check in setup_wc hold_bc; do \
	    echo; echo "Worst $$check paths"; \
	    python3 syn/timing_paths.py --rtlil $$rtlil --top lvr_$* --root $(LVR_ROOT) $$dir/sta/$$check.json; \
	    echo; echo "Worst $$check path of each register pair"; \
	    python3 syn/timing_paths.py --distinct --rtlil $$rtlil --top lvr_$* --root $(LVR_ROOT) \
	      $$dir/sta/$$check.json; \
	  done; \
	} > $$dir/report.txt; \
	cat $$dir/report.txt; \
	for check in "setup WC" "hold BC"; do \
	  slack=$$(awk -v check="$$check" '$$1 " " $$2 == check { print $$4 }' $$dir/sta/summary.txt); \
	  if [ -z "$$slack" ]; then echo "no $$check result for lvr_$*"; exit 1; fi; \
	  if awk -v slack="$$slack" 'BEGIN { exit !(slack < 0) }'; then \
	    echo "lvr_$*: negative $$check slack ($$slack ps)"; exit 1; fi; \
	done
