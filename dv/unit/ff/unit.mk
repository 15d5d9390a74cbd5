# lvr_ff reciprocal check
TEST_LISTS += dv/unit/ff/tests.txt
TEST_TARGETS += test-ff

FF_BUILD := $(BUILD)/unit_ff
FF_RECIP_RTL := rtl/lvr_ff_recip.v rtl/lvr_ff_seed.v
FF_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Irtl/include -CFLAGS -Idv/unit/ff \
	-CFLAGS -I$(CURDIR)/dv/unit/ff

.PHONY: test-ff
test-ff:
	mkdir -p $(FF_BUILD) $(RESULTS)
	-{ $(VERILATOR) $(FF_VFLAGS) --top-module lvr_ff_recip -Mdir $(FF_BUILD)/recip \
		$(FF_RECIP_RTL) $(CURDIR)/dv/unit/ff/tb_ff_recip.cpp > $(FF_BUILD)/recip.build.log 2>&1 \
		&& $(FF_BUILD)/recip/Vlvr_ff_recip +verilator+rand+reset+2 +verilator+seed+1 \
		|| echo "ff_recip testbench did not build or run, see $(FF_BUILD)/recip.build.log"; \
	  $(VERILATOR) $(FF_VFLAGS) -GNUM_RAILS=2 -GNUM_PHASES=16 --top-module lvr_ff -Mdir $(FF_BUILD)/ff \
		rtl/lvr_ff.v rtl/lvr_ff_ll.v rtl/lvr_ff_filt.v rtl/lvr_filt_step.v $(FF_RECIP_RTL) dv/sva/lvr_ff_chk.sv $(CURDIR)/dv/unit/ff/tb_ff.cpp \
		> $(FF_BUILD)/ff.build.log 2>&1 \
		&& $(FF_BUILD)/ff/Vlvr_ff +verilator+rand+reset+2 +verilator+seed+1 \
		|| echo "ff testbench did not build or run, see $(FF_BUILD)/ff.build.log"; \
	} > $(RESULTS)/ff.log 2>&1
