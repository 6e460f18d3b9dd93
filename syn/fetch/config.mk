# OpenROAD flow settings: synthesis of the L1 instruction cache (edge_main: 8 KiB, 4 ways,
# 8 L0 ports, 4 miss entries) at the ASAP7 slow corner. Run from the repository root:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/fetch/config.mk synth
# then time the netlist at 2.0 ns with OpenSTA: sta syn/fetch/sta.tcl
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = nj_l1_icache
export DESIGN_NICKNAME = fetch_l1

NJ_PKG_FILES   := $(addprefix $(NJ_ROOT)/rtl/pkg/,$(shell cat $(NJ_ROOT)/rtl/pkg/pkg.f))
NJ_FETCH_FILES := $(addprefix $(NJ_ROOT)/rtl/fetch/,$(shell cat $(NJ_ROOT)/rtl/fetch/fetch.f))

export VERILOG_FILES = $(NJ_PKG_FILES) \
	$(NJ_ROOT)/rtl/common/nj_rr_arbiter.sv \
	$(NJ_ROOT)/rtl/tech/nj_tech_sram_sp.sv \
	$(NJ_ROOT)/rtl/tech/nj_tech_sram_sp_asap7.sv \
	$(NJ_FETCH_FILES)
export VERILOG_DEFINES = -D NJ_TECH_ASAP7
export SDC_FILE = $(NJ_ROOT)/syn/fetch/nj_l1_icache.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
export CORNERS = WC BC

# One 64 x 256 data array per way maps to fakeram7_64x256; the 64 x 30 meta arrays stay in
# flops (below the wrapper's 4,096-bit macro threshold).
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2

export WORK_HOME ?= $(NJ_ROOT)/build/fetch/orfs

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
