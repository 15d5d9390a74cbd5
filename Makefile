SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
RESULTS := $(BUILD)/results
BUILDS := small large
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

# Unit and top-level test fragments add to these
TEST_TARGETS :=
TEST_LISTS :=

include dv/unit/comp/unit.mk
include dv/unit/ff/unit.mk
include dv/unit/pwm/unit.mk
include dv/unit/prot/unit.mk
include dv/tb/top.mk

.PHONY: all lint elab test clean

all: lint elab test

lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module lvr_$* lint/verilator.vlt -f rtl/lvr_$*.f

lint-slang-%:
	slang --top lvr_$* -f rtl/lvr_$*.f -q

elab: $(BUILDS:%=elab-%)

elab-%:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/lvr_$*.f --top lvr_$*; tcl syn/elab_check.tcl"

test:
	rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	-$(MAKE) -k $(TEST_TARGETS)
	python3 scripts/test_summary.py --results $(RESULTS) --known dv/tests/known_failures.txt $(TEST_LISTS)

clean:
	rm -rf $(BUILD)
