# Top-level harness
TEST_LISTS += dv/tb/tests.txt
TEST_TARGETS += test-top

TOP_JOBS ?= $(JOBS)
TOP_REGS_DIR ?= sw
TOP_SEED ?= 7
# The cycle watchdog of each test judges a hang. The wall-clock limit only
# ends a process that stopped advancing, so it sits above the time to reach
# the longest watchdog (12 million cycles, about 20 CPU minutes on the large
# build with coverage), with room for a machine shared with other jobs.
TOP_TIMEOUT ?= 3600
TOP_MODEL := $(wildcard dv/model/*.cpp)
TOP_TB_SRC := $(wildcard dv/tb/*.cpp)
TOP_SVA = $(if $(wildcard dv/sva/sva.f),-f dv/sva/sva.f)
TOP_DEFS_small := -DLVR_NUM_RAILS=1 -DLVR_NUM_PHASES=6
TOP_DEFS_large := -DLVR_NUM_RAILS=2 -DLVR_NUM_PHASES=16

# Every test writes its own coverage data, which make coverage merges, so
# coverage needs no second simulation. TOP_COVERAGE= builds without it.
TOP_COVERAGE ?= --coverage-line --coverage-user
TOP_COV_VLT = $(if $(TOP_COVERAGE),dv/tb/coverage.vlt)

# Verilator writes a few always blocks as single functions of a megabyte,
# which gcc takes many minutes to optimize once coverage counters are in
# them, so functions are split. The slow-path files run once and are
# compiled without optimization.
TOP_SPLIT ?= --output-split-cfuncs 3000
TOP_OPT ?= OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0
TOP_COV_DIR = $(RESULTS)/coverage
TOP_COV_ARG = $(if $(TOP_COVERAGE),--coverage $(abspath $(TOP_COV_DIR))/top_$$b/$$t.dat)

.PHONY: test-top test-top-small test-top-large tb-small tb-large

tb-small: $(BUILD)/tb_small/Vtop
tb-large: $(BUILD)/tb_large/Vtop

# Verilator tracks its own dependencies, so the harness is always handed to it.
.PHONY: top-force
top-force:

$(BUILD)/tb_small/Vtop $(BUILD)/tb_large/Vtop: $(BUILD)/tb_%/Vtop: top-force
	mkdir -p $(BUILD)/tb_$*
	$(VERILATOR) --cc --exe --build -j $(TOP_JOBS) --assert $(TOP_COVERAGE) $(TOP_SPLIT) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lvr_$* --prefix Vtop -Irtl/include \
	  $(foreach option,$(TOP_OPT),-MAKEFLAGS $(option)) \
	  -CFLAGS "-std=c++17 $(TOP_DEFS_$*) -I$(abspath $(TOP_REGS_DIR)) -I$(abspath dv/model) -I$(abspath dv/tb)" \
	  --Mdir $(BUILD)/tb_$* -o Vtop \
	  dv/tb/public.vlt $(TOP_COV_VLT) -f rtl/lvr_$*.f $(TOP_SVA) dv/tb/lvr_top_mon.sv \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL)) > $(BUILD)/tb_$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb_$*/build.log; exit 1)

# Tests run TOP_PAR at a time, each in its own process and log, and the logs
# are joined in list order. A failing or crashing test does not stop the
# others; the summary judges. test-top runs both builds from one queue, the
# longest tests first (TOP_ORDER), so no core idles at the end of a build.
TOP_PAR ?= $(JOBS)
TOP_LIST = sed -n "s/^top_$(1)\.\([^ \#]*\).*/\1/p" dv/tb/tests.txt
TOP_ORDER := dv/tb/test_order.txt

# One test: build and name in $$b and $$t
TOP_RUN = start=$$(date +%s); \
	{ timeout $(TOP_TIMEOUT) $(BUILD)/tb_$$b/Vtop --test $$t --seed $(TOP_SEED) $(TOP_COV_ARG) \
	    > $(RESULTS)/top_$$b/$$t.log 2>&1 \
	  || echo "top_$$b.$$t exited with status $$?" >> $(RESULTS)/top_$$b/$$t.log; }; \
	echo "SECONDS top_$$b.$$t $$(( $$(date +%s) - start ))" >> $(RESULTS)/top_$$b/$$t.log

# Joined log of one build, or the line that fails its tests
TOP_JOIN = if [ -x $(BUILD)/tb_$(1)/Vtop ]; then \
	  for t in $$($(call TOP_LIST,$(1))); do cat $(RESULTS)/top_$(1)/$$t.log >> $(RESULTS)/top_$(1).log; done; \
	else echo "top_$(1) harness did not build" >> $(RESULTS)/top_$(1).log; fi

test-top:
	mkdir -p $(foreach b,$(BUILDS),$(RESULTS)/top_$(b) $(TOP_COV_DIR)/top_$(b))
	@rm -f $(foreach b,$(BUILDS),$(RESULTS)/top_$(b).log $(RESULTS)/top_$(b)/*.log $(TOP_COV_DIR)/top_$(b)/*.dat)
	-$(MAKE) --no-print-directory -j 2 TOP_JOBS=$$(( ($(TOP_JOBS) + 1) / 2 )) $(BUILDS:%=$(BUILD)/tb_%/Vtop)
	-@for b in $(BUILDS); do [ -x $(BUILD)/tb_$$b/Vtop ] && $(call TOP_LIST,$$b) | sed "s/^/$$b /"; done \
	  | awk 'FILENAME == ARGV[1] { rank[$$1] = NR; next } { k = $$1 "." $$2; print (k in rank ? rank[k] : 100000 + FNR), $$0 }' \
	      $(TOP_ORDER) - | sort -n -k1,1 | cut -d' ' -f2- \
	  | xargs -P $(TOP_PAR) -L 1 sh -c 'b=$$0; t=$$1; $(TOP_RUN)'
	-@$(call TOP_JOIN,small)
	-@$(call TOP_JOIN,large)
	@grep -hE '^(RESULT|FIGURE)' $(BUILDS:%=$(RESULTS)/top_%.log) || true

test-top-small test-top-large: test-top-%:
	mkdir -p $(RESULTS)/top_$* $(TOP_COV_DIR)/top_$*
	@rm -f $(RESULTS)/top_$*.log $(RESULTS)/top_$*/*.log $(TOP_COV_DIR)/top_$*/*.dat
	-$(MAKE) --no-print-directory $(BUILD)/tb_$*/Vtop
	-@if [ -x $(BUILD)/tb_$*/Vtop ]; then \
	  $(call TOP_LIST,$*) | xargs -P $(TOP_PAR) -I{} sh -c 'b=$*; t={}; $(TOP_RUN)'; \
	fi
	-@$(call TOP_JOIN,$*)
	@grep -E '^(RESULT|FIGURE)' $(RESULTS)/top_$*.log || true
