# OpenROAD flow configuration for one build, or one unit of it
LVR_BUILD ?= small
LVR_UNIT ?=
LVR_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LVR_ROOT ?= $(abspath $(LVR_SYN_DIR)/..)

export PLATFORM = asap7

# A unit run takes the unit module as its top, with the parameters given
# by the caller in VERILOG_TOP_PARAMS
ifeq ($(LVR_UNIT),)
export DESIGN_NAME = lvr_$(LVR_BUILD)
export DESIGN_NICKNAME = lvr_$(LVR_BUILD)
else
export DESIGN_NAME = lvr_$(LVR_UNIT)
export DESIGN_NICKNAME = lvr_$(LVR_BUILD)_$(LVR_UNIT)
export VERILOG_TOP_PARAMS
endif

# Sources from the nested file lists
# A "-f list" line is joined into one word so that make can recurse on it.
lvr_flist = $(foreach word,$(shell sed -e 's/^[[:space:]]*-f[[:space:]]\+/-f:/' $(1)),$(if $(filter -f:%,$(word)),$(call lvr_flist,$(LVR_ROOT)/$(patsubst -f:%,%,$(word))),$(word)))
LVR_FLIST := $(call lvr_flist,$(LVR_ROOT)/rtl/lvr_$(LVR_BUILD).f)

export VERILOG_FILES = $(addprefix $(LVR_ROOT)/,$(filter %.v %.sv,$(LVR_FLIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(LVR_ROOT)/,$(sort $(patsubst +incdir+%,%,$(filter +incdir+%,$(LVR_FLIST)))))
export SDC_FILE = $(LVR_SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS ?= -noabc
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE :=

# Slow corner for optimization, both corners for analysis
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and layout
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slack at each corner and unrouted nets, after the final report
export POST_FINAL_REPORT_TCL = $(LVR_SYN_DIR)/pnr_corners.tcl
