# lvr_prot unit testbench
TEST_LISTS += dv/unit/prot/tests.txt
TEST_TARGETS += test-prot

PROT_DIR := $(BUILD)/unit_prot
PROT_JOBS ?= 2
PROT_SEED ?= 20260202
PROT_MODEL := $(wildcard dv/model/*.cpp)
PROT_TB := dv/unit/prot/tb_prot.cpp
PROT_CHK := $(wildcard dv/sva/lvr_prot_chk.sv dv/sva/lvr_prot_log_chk.sv)
PROT_PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=6 -CFLAGS "-DTB_RAILS=1 -DTB_PHASES=6 -DTB_BUILD=\\\"small\\\""
PROT_PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=16 -CFLAGS "-DTB_RAILS=2 -DTB_PHASES=16 -DTB_BUILD=\\\"large\\\""

.PHONY: test-prot

prot-build-%:
	mkdir -p $(PROT_DIR)/$*
	$(VERILATOR) --cc --exe --build -j $(PROT_JOBS) --assert --coverage-user -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lvr_prot -Irtl/include $(PROT_PARAMS_$*) \
	  -CFLAGS "-std=c++17 -O1 -I$(abspath dv/model)" \
	  --Mdir $(PROT_DIR)/$* -o Vtb_prot \
	  -f rtl/flist/prot.f $(PROT_CHK) $(abspath $(PROT_TB) $(PROT_MODEL)) > $(PROT_DIR)/$*/build.log 2>&1 \
	  || (tail -30 $(PROT_DIR)/$*/build.log; exit 1)

# Each step may fail without stopping the others; missing results fail in the summary.
test-prot:
	mkdir -p $(RESULTS) $(PROT_DIR) $(RESULTS)/coverage/prot
	@rm -f $(RESULTS)/prot.log $(RESULTS)/coverage/prot/*.dat
	-$(MAKE) --no-print-directory prot-build-small prot-build-large
	-for b in small large; do \
	  if [ -x $(PROT_DIR)/$$b/Vtb_prot ]; then \
	    timeout 300 $(PROT_DIR)/$$b/Vtb_prot --seed=$(PROT_SEED) +coverage_dir=$(abspath $(RESULTS))/coverage/prot \
	      >> $(RESULTS)/prot.log 2>&1 || echo "lvr_prot $$b testbench exited with status $$?" >> $(RESULTS)/prot.log; \
	  else echo "lvr_prot $$b testbench did not build" >> $(RESULTS)/prot.log; fi; \
	done
	@grep '^RESULT' $(RESULTS)/prot.log || true
