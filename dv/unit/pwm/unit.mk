# lvr_pwm unit testbench
TEST_LISTS += dv/unit/pwm/tests.txt
TEST_TARGETS += test-pwm

PWM_DIR := $(BUILD)/unit_pwm
PWM_JOBS ?= 2
PWM_SEED ?= 20261220
PWM_TB := dv/unit/pwm/tb_pwm.cpp
PWM_CHK := dv/sva/lvr_pwm_chk.sv
PWM_PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=6 -CFLAGS "-DTB_RAILS=1 -DTB_PHASES=6 -DTB_BUILD=\\\"small\\\""
PWM_PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=16 -CFLAGS "-DTB_RAILS=2 -DTB_PHASES=16 -DTB_BUILD=\\\"large\\\""

.PHONY: test-pwm pwm-build-small pwm-build-large

pwm-build-small pwm-build-large: pwm-build-%:
	mkdir -p $(PWM_DIR)/$*
	$(VERILATOR) --cc --exe --build -j $(PWM_JOBS) --assert -Wno-fatal \
	  --top-module lvr_pwm -Irtl/include $(PWM_PARAMS_$*) \
	  -CFLAGS "-std=c++17 -O1" \
	  --Mdir $(PWM_DIR)/$* -o Vtb_pwm \
	  -f rtl/flist/pwm.f $(PWM_CHK) $(abspath $(PWM_TB)) > $(PWM_DIR)/$*/build.log 2>&1 \
	  || (tail -30 $(PWM_DIR)/$*/build.log; exit 1)

# A build or run that fails leaves its results missing, which the summary counts as failures.
test-pwm:
	mkdir -p $(RESULTS) $(PWM_DIR)
	@rm -f $(RESULTS)/pwm.log
	-$(MAKE) --no-print-directory pwm-build-small pwm-build-large
	-for b in small large; do \
	  if [ -x $(PWM_DIR)/$$b/Vtb_pwm ]; then \
	    timeout 600 $(PWM_DIR)/$$b/Vtb_pwm --seed=$(PWM_SEED) \
	      >> $(RESULTS)/pwm.log 2>&1 || echo "lvr_pwm $$b testbench exited with status $$?" >> $(RESULTS)/pwm.log; \
	  else echo "lvr_pwm $$b testbench did not build" >> $(RESULTS)/pwm.log; fi; \
	done
	@grep '^RESULT' $(RESULTS)/pwm.log || true
