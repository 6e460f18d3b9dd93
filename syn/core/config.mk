# OpenROAD flow settings for nj_core alone (synthesis and timing at the ASAP7 slow corner).
# Use: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/core/config.mk synth
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM     = asap7
export DESIGN_NAME  = nj_core
export DESIGN_NICKNAME = nj_core

NJ_PKG_FILES    := $(addprefix $(NJ_ROOT)/rtl/pkg/,$(shell cat $(NJ_ROOT)/rtl/pkg/pkg.f))
NJ_COMMON_FILES := $(NJ_ROOT)/rtl/common/nj_fifo.sv $(NJ_ROOT)/rtl/common/nj_skid_buffer.sv
NJ_CORE_FILES   := $(addprefix $(NJ_ROOT)/rtl/core/,$(shell cat $(NJ_ROOT)/rtl/core/core.f))

export VERILOG_FILES = $(NJ_PKG_FILES) $(NJ_COMMON_FILES) $(NJ_CORE_FILES)
export SDC_FILE      = $(NJ_ROOT)/syn/core/nj_core.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export CORNER             = WC

export WORK_HOME ?= $(NJ_ROOT)/build/core/orfs

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.5
