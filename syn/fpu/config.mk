# OpenROAD flow settings: synthesis of the FPU's FMA unit (edge_main) at the ASAP7 slow corner.
# Run from the repository root:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/fpu/config.mk synth
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = nj_fpu_fma_syn_top
export DESIGN_NICKNAME = fpu_fma

NJ_PKG_FILES := $(addprefix $(NJ_ROOT)/rtl/pkg/,$(shell cat $(NJ_ROOT)/rtl/pkg/pkg.f))

export VERILOG_FILES = $(NJ_PKG_FILES) \
	$(NJ_ROOT)/rtl/common/nj_lzc.sv \
	$(NJ_ROOT)/rtl/fpss/nj_fpu_round.sv \
	$(NJ_ROOT)/rtl/fpss/nj_fpu_csa_tree.sv \
	$(NJ_ROOT)/rtl/fpss/nj_fpu_fma_lane.sv \
	$(NJ_ROOT)/rtl/fpss/nj_fpu_fma.sv \
	$(NJ_ROOT)/syn/fpu/nj_fpu_fma_syn_top.sv
export SDC_FILE = $(NJ_ROOT)/syn/fpu/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export CORNER             = WC

export WORK_HOME ?= $(NJ_ROOT)/build/fpu/orfs

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.5
