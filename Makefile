SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
RESULTS := $(BUILD)/results
BUILDS := small large
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

# Unit and top-level test fragments add to these
TEST_TARGETS :=
TEST_LISTS :=

include dv/unit/comp/unit.mk
include dv/unit/ff/unit.mk
include dv/unit/pwm/unit.mk
include dv/unit/prot/unit.mk
include dv/unit/reg/unit.mk
include dv/unit/lid/unit.mk
include dv/tb/top.mk
include formal/formal.mk

# Synthesis and timing, outside CI
include syn/synth.mk
include syn/pnr.mk
include dv/gate/gate.mk

.PHONY: all help lint elab test test-units coverage mutants clean no-test-targets

all: lint elab test

help:
	@echo "make lint    Verilator -Wall and slang on the small and large builds"
	@echo "make elab    Yosys elaboration of both builds: no latch, loop, undriven"
	@echo "             or multiply driven net"
	@echo "make test    unit and top-level tests, then the pass/fail summary"
	@echo "make formal  SymbiYosys proofs of formal/*.sby"
	@echo "make coverage line and branch coverage of the RTL and the cover points,"
	@echo "             from the data that make test leaves"
	@echo "make mutants every drawn mutant of dv/mutants/table.tsv against its test"
	@echo "make synth   synthesis and pre-placement timing of both builds in the"
	@echo "             OpenROAD flow (needs FLOW_HOME, not part of CI)"
	@echo "make pnr     layout of every unit of both builds, then the table of"
	@echo "             results (make pnr-small-comp runs one, make pnr-report"
	@echo "             reads the finished runs; needs FLOW_HOME, not part of CI)"
	@echo "make gate    the flat netlists of make synth: reset from unknown state"
	@echo "             in Icarus and one top-level test in Verilator (not in CI)"
	@echo "make clean   remove $(BUILD)"
	@echo "BUILD=dir puts every output under dir (default build)."

# Lint
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module lvr_$* lint/verilator.vlt -f rtl/lvr_$*.f

# slang returns zero on warnings, so any diagnostic line fails the target
lint-slang-%:
	mkdir -p $(BUILD)/lint
	$(SLANG) --top lvr_$* -f rtl/lvr_$*.f -q > $(BUILD)/lint/slang-$*.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/slang-$*.log; \
	  if [ $$rc -ne 0 ] || grep -qE '(warning|error):' $(BUILD)/lint/slang-$*.log; then \
	    echo "slang reported diagnostics on lvr_$*"; exit 1; fi

# Elaboration checks
elab: $(BUILDS:%=elab-%)

elab-%:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p "read_slang -f rtl/lvr_$*.f --top lvr_$*; tcl syn/elab_check.tcl"

# Tests. The unit testbenches run one after another beside the top-level
# queue, which is the longest part.
UNIT_TARGETS = $(filter-out test-top,$(TEST_TARGETS))

test:
	rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	-$(MAKE) -k -j 2 $(filter test-top,$(TEST_TARGETS)) test-units
	python3 scripts/test_summary.py --results $(RESULTS) --known dv/tests/known_failures.txt $(TEST_LISTS)

test-units:
	-$(MAKE) -k $(or $(UNIT_TARGETS),no-test-targets)

# Coverage of the runs of make test: every top-level test leaves its own
# data file, verilator_coverage merges them per build and annotates the RTL,
# and the script applies the exclusions and the 90% threshold
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(RESULTS)/coverage

coverage:
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	-for b in $(BUILDS); do \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/$$b.dat $(COVERAGE_DATA)/top_$$b/*.dat \
	    && $(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotate_$$b $(COVERAGE_DIR)/$$b.dat; \
	done
	-$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/prot.dat $(COVERAGE_DATA)/prot/*.dat
	python3 scripts/coverage.py --exclusions dv/coverage/exclusions.txt \
	  --tests dv/tb/tests.txt --data $(COVERAGE_DATA) \
	  $(foreach b,$(BUILDS),--build $(b)=$(COVERAGE_DIR)/$(b).dat) --points $(COVERAGE_DIR)/prot.dat \
	  $(addprefix --impossible ,$(wildcard dv/coverage/impossible_orders.txt)) \
	  | tee $(COVERAGE_DIR)/report.txt; exit $${PIPESTATUS[0]}

# One-line RTL faults, each run against its test on a copy of the tree
MUTANT_JOBS ?= 4

mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# Without this, an empty TEST_TARGETS would rerun the default goal
no-test-targets:
	@echo "no test targets are defined"

clean:
	rm -rf $(BUILD)
