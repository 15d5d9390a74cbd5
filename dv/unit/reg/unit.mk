# lvr_reg unit testbench
TEST_LISTS += dv/unit/reg/tests.txt
TEST_TARGETS += test-reg

REG_DIR := $(BUILD)/unit_reg
REG_JOBS ?= 2
REG_SEED ?= 20261220
REG_TB := dv/unit/reg/tb_reg.sv
REG_PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=6 -GBUILD='"small"'
REG_PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=16 -GBUILD='"large"'

.PHONY: test-reg

reg-build-%:
	mkdir -p $(REG_DIR)/$*
	$(VERILATOR) --binary --timing -j $(REG_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_reg -Irtl/include $(REG_PARAMS_$*) \
	  --Mdir $(REG_DIR)/$* -o Vtb_reg \
	  -f rtl/flist/reg.f $(REG_TB) > $(REG_DIR)/$*/build.log 2>&1 \
	  || (tail -30 $(REG_DIR)/$*/build.log; exit 1)

# Each step may fail without stopping the others; missing results fail in the summary.
test-reg:
	mkdir -p $(RESULTS) $(REG_DIR)
	@rm -f $(RESULTS)/reg.log
	-$(MAKE) --no-print-directory reg-build-small reg-build-large
	-for b in small large; do \
	  if [ -x $(REG_DIR)/$$b/Vtb_reg ]; then \
	    timeout 300 $(REG_DIR)/$$b/Vtb_reg +seed=$(REG_SEED) \
	      >> $(RESULTS)/reg.log 2>&1 || echo "lvr_reg $$b testbench exited with status $$?" >> $(RESULTS)/reg.log; \
	  else echo "lvr_reg $$b testbench did not build" >> $(RESULTS)/reg.log; fi; \
	done
	@grep '^RESULT' $(RESULTS)/reg.log || true
