# Gate-level checks of the flat netlists from make synth, outside CI

GATE_DIR = $(abspath $(BUILD))/gate
GATE_TEST ?= target1_v0750_l050
GATE_SEED ?= 7
GATE_TIMEOUT ?= 7200
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS = AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
  OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib
GATE_SIZES_small = NUM_RAILS=1 NUM_PHASES=6
GATE_SIZES_large = NUM_RAILS=2 NUM_PHASES=16

# Verilator's module inlining grows faster than linearly with the number of
# cell instances, and with 170,000 cells it dominates the build, so the
# cells are left as modules. The generated functions are split small and
# compiled at -O1, and the slow-path files without optimization.
GATE_JOBS ?= 2
GATE_VFLAGS ?= -fno-inline --output-split 20000 --output-split-cfuncs 1000
GATE_OPT ?= OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0

# The flat netlist by default; GATE_VARIANT=hier takes the hierarchical one
GATE_VARIANT ?= base
gate_netlist = $(TIMING_DIR)/$(1)/results/asap7/lvr_$(1)/$(GATE_VARIANT)/1_2_yosys.v

.PHONY: gate $(BUILDS:%=gate-x-%) $(BUILDS:%=gate-top-%) $(BUILDS:%=gate-netlist-%)

gate: $(BUILDS:%=gate-x-%) $(BUILDS:%=gate-top-%)

# Flat netlist of make synth, synthesized first if it is missing
$(BUILDS:%=gate-netlist-%): gate-netlist-%: synth-flow-home
	test -f $(call gate_netlist,$*) || $(MAKE) --no-print-directory \
	  $(if $(filter hier,$(GATE_VARIANT)),synth-hier-$*,synth-flat-$*)
	mkdir -p $(GATE_DIR)
	sed -e 's/^module lvr_$*(/module lvr_$*_gate(/' $(call gate_netlist,$*) > $(GATE_DIR)/lvr_$*_gate.v
	grep -q '^module lvr_$*_gate(' $(GATE_DIR)/lvr_$*_gate.v

# Reset from unknown state in Icarus with the PDK's cell models
$(BUILDS:%=gate-x-%): gate-x-%: gate-netlist-%
	mkdir -p $(GATE_DIR)/x_$*
	iverilog -o $(GATE_DIR)/x_$*/sim -s lvr_gate_reset_tb -Irtl/include -DLVR_DUT=lvr_$*_gate \
	  $(foreach size,$(GATE_SIZES_$*),-Plvr_gate_reset_tb.$(size)) \
	  dv/gate/lvr_gate_reset_tb.v $(GATE_DIR)/lvr_$*_gate.v \
	  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v \
	  > $(GATE_DIR)/x_$*/build.log 2>&1 || (tail -20 $(GATE_DIR)/x_$*/build.log; exit 1)
	vvp -n $(GATE_DIR)/x_$*/sim > $(GATE_DIR)/x_$*/run.log 2>&1; \
	  rc=$$?; grep -m 20 -v '^VCD' $(GATE_DIR)/x_$*/run.log; \
	  test $$rc -eq 0 && grep -q '^RESULT .* PASS$$' $(GATE_DIR)/x_$*/run.log

# Cell models for Verilator, read from the liberty files by Yosys
$(GATE_DIR)/asap7_cells.v:
	mkdir -p $(GATE_DIR)
	$(YOSYS) -q -p "$(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(GATE_LIB_DIR)/asap7sc7p5t_$(lib);) \
	  proc; opt_clean; write_verilog -noattr $@.tmp" > $(GATE_DIR)/cells.log 2>&1 \
	  || (tail -20 $(GATE_DIR)/cells.log; exit 1)
	mv $@.tmp $@

# One top-level test on the netlist, checked against the RTL on every clock
$(BUILDS:%=gate-top-%): gate-top-%: gate-netlist-% $(GATE_DIR)/asap7_cells.v
	mkdir -p $(GATE_DIR)/tb_$*
	$(VERILATOR) --cc --exe --build -j $(GATE_JOBS) --assert $(GATE_VFLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lvr_gate_top --prefix Vtop -Irtl/include \
	  $(foreach size,$(GATE_SIZES_$*),-G$(size)) +define+LVR_GATE=lvr_$*_gate +define+LVR_RTL=lvr_$* \
	  $(foreach option,$(GATE_OPT),-MAKEFLAGS $(option)) \
	  -CFLAGS "-std=c++17 $(TOP_DEFS_$*) -I$(abspath $(TOP_REGS_DIR)) -I$(abspath dv/model) -I$(abspath dv/tb)" \
	  --Mdir $(GATE_DIR)/tb_$* -o Vtop \
	  dv/tb/public.vlt -f rtl/lvr_$*.f $(TOP_SVA) dv/tb/lvr_top_mon.sv dv/gate/lvr_gate_top.v \
	  $(GATE_DIR)/lvr_$*_gate.v $(GATE_DIR)/asap7_cells.v \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL)) > $(GATE_DIR)/tb_$*/build.log 2>&1 \
	  || (tail -40 $(GATE_DIR)/tb_$*/build.log; exit 1)
	timeout $(GATE_TIMEOUT) $(GATE_DIR)/tb_$*/Vtop --test $(GATE_TEST) --seed $(GATE_SEED) \
	  > $(GATE_DIR)/tb_$*/$(GATE_TEST).log 2>&1; \
	  rc=$$?; grep -E '^(RESULT|FIGURE)|differ' $(GATE_DIR)/tb_$*/$(GATE_TEST).log; \
	  test $$rc -eq 0 && grep -q '^RESULT top_$*\.$(GATE_TEST) PASS$$' $(GATE_DIR)/tb_$*/$(GATE_TEST).log
