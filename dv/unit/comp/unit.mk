# lvr_comp unit testbench
TEST_LISTS += dv/unit/comp/tests.txt
TEST_TARGETS += test-comp

COMP_DIR := $(BUILD)/unit_comp
COMP_JOBS ?= 2
COMP_SEED ?= 20260101
COMP_MODEL := $(wildcard dv/model/*.cpp)
COMP_TB := dv/unit/comp/tb_comp.cpp
COMP_CHK := $(wildcard dv/sva/lvr_comp_chk.sv)
COMP_SRC = $(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$/\1/p' rtl/flist/comp.f)
COMP_PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=6 -CFLAGS "-DTB_RAILS=1 -DTB_PHASES=6 -DTB_BUILD=\\\"small\\\""
COMP_PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=16 -CFLAGS "-DTB_RAILS=2 -DTB_PHASES=16 -DTB_BUILD=\\\"large\\\""

.PHONY: test-comp

comp-build-%:
	mkdir -p $(COMP_DIR)/$*
	$(VERILATOR) --cc --exe --build -j $(COMP_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lvr_comp -Irtl/include $(COMP_PARAMS_$*) \
	  -CFLAGS "-std=c++17 -O1 -I$(abspath dv/model)" \
	  --Mdir $(COMP_DIR)/$* -o Vtb_comp \
	  -f rtl/flist/comp.f $(COMP_CHK) $(abspath $(COMP_TB) $(COMP_MODEL)) > $(COMP_DIR)/$*/build.log 2>&1 \
	  || (tail -30 $(COMP_DIR)/$*/build.log; exit 1)

# Each step may fail without stopping the others; missing results fail in the summary.
test-comp:
	mkdir -p $(RESULTS) $(COMP_DIR)
	@rm -f $(RESULTS)/comp.log
	-$(MAKE) --no-print-directory comp-build-small comp-build-large
	-for b in small large; do \
	  if [ -x $(COMP_DIR)/$$b/Vtb_comp ]; then \
	    timeout 300 $(COMP_DIR)/$$b/Vtb_comp --seed=$(COMP_SEED) --trace=$(COMP_DIR)/$$b/trace.txt \
	      >> $(RESULTS)/comp.log 2>&1 || echo "lvr_comp $$b testbench exited with status $$?" >> $(RESULTS)/comp.log; \
	  else echo "lvr_comp $$b testbench did not build" >> $(RESULTS)/comp.log; fi; \
	  python3 dv/py/comp_scipy.py --build $$b --trace $(COMP_DIR)/$$b/trace.txt >> $(RESULTS)/comp.log 2>&1 \
	    || echo "comp_scipy.py $$b exited with status $$?" >> $(RESULTS)/comp.log; \
	done
	@grep '^RESULT' $(RESULTS)/comp.log || true
