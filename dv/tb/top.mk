# Top-level harness
TEST_LISTS += dv/tb/tests.txt
TEST_TARGETS += test-top-small test-top-large

TOP_JOBS ?= $(JOBS)
TOP_REGS_DIR ?= sw
TOP_SEED ?= 7
TOP_TIMEOUT ?= 300
TOP_MODEL := $(wildcard dv/model/*.cpp)
TOP_TB_SRC := $(wildcard dv/tb/*.cpp)
TOP_SVA = $(if $(wildcard dv/sva/sva.f),-f dv/sva/sva.f)
TOP_DEFS_small := -DLVR_NUM_RAILS=1 -DLVR_NUM_PHASES=6
TOP_DEFS_large := -DLVR_NUM_RAILS=2 -DLVR_NUM_PHASES=16

.PHONY: test-top-small test-top-large tb-small tb-large

tb-small: $(BUILD)/tb_small/Vtop
tb-large: $(BUILD)/tb_large/Vtop

# Verilator tracks its own dependencies, so the harness is always handed to it.
.PHONY: top-force
top-force:

$(BUILD)/tb_small/Vtop $(BUILD)/tb_large/Vtop: $(BUILD)/tb_%/Vtop: top-force
	mkdir -p $(BUILD)/tb_$*
	$(VERILATOR) --cc --exe --build -j $(TOP_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lvr_$* --prefix Vtop -Irtl/include \
	  -CFLAGS "-std=c++17 -O2 $(TOP_DEFS_$*) -I$(abspath $(TOP_REGS_DIR)) -I$(abspath dv/model) -I$(abspath dv/tb)" \
	  --Mdir $(BUILD)/tb_$* -o Vtop \
	  -f rtl/lvr_$*.f $(TOP_SVA) dv/tb/lvr_top_mon.sv \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL)) > $(BUILD)/tb_$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb_$*/build.log; exit 1)

# Tests run TOP_PAR at a time, each in its own process and log, and the logs
# are joined in list order. A failing or crashing test does not stop the
# others; the summary judges.
TOP_PAR ?= $(JOBS)
TOP_LIST = sed -n 's/^top_$*\.\([^ \#]*\).*/\1/p' dv/tb/tests.txt

test-top-small test-top-large: test-top-%:
	mkdir -p $(RESULTS)/top_$*
	@rm -f $(RESULTS)/top_$*.log $(RESULTS)/top_$*/*.log
	-$(MAKE) --no-print-directory $(BUILD)/tb_$*/Vtop
	-@if [ -x $(BUILD)/tb_$*/Vtop ]; then \
	  $(TOP_LIST) | xargs -P $(TOP_PAR) -I{} sh -c \
	    'timeout $(TOP_TIMEOUT) $(BUILD)/tb_$*/Vtop --test {} --seed $(TOP_SEED) \
	       > $(RESULTS)/top_$*/{}.log 2>&1 \
	     || echo "top_$*.{} exited with status $$?" >> $(RESULTS)/top_$*/{}.log'; \
	  for t in $$($(TOP_LIST)); do cat $(RESULTS)/top_$*/$$t.log >> $(RESULTS)/top_$*.log; done; \
	else echo "top_$* harness did not build" >> $(RESULTS)/top_$*.log; fi
	@grep -E '^(RESULT|FIGURE)' $(RESULTS)/top_$*.log || true
