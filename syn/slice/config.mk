# OpenROAD flow configuration of the lvr_pwm phase slice, hardened once as a
# macro and placed per phase in the large build
LVR_SLICE_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LVR_ROOT ?= $(abspath $(LVR_SLICE_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = lvr_pwm_slice
export DESIGN_NICKNAME = lvr_pwm_slice

export VERILOG_FILES = $(addprefix $(LVR_ROOT)/rtl/,lvr_pwm_channel.v lvr_pwm_guard.v lvr_pwm_slice.v)
export VERILOG_INCLUDE_DIRS = $(LVR_ROOT)/rtl/include
export SDC_FILE = $(LVR_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS ?= -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE :=

# Slow corner for optimization, both corners for analysis
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A small block with pins on every side
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.6
export GDS_ALLOW_EMPTY = fake.*
