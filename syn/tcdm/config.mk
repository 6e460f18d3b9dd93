# OpenROAD flow settings: synthesis of the TCDM crossbar (edge_main, 41 x 32) with one bank.
# Run from the repository root:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/tcdm/config.mk WORK_HOME=build/tcdm/orfs synth
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = nj_tcdm_syn_top
export DESIGN_NICKNAME = tcdm

export VERILOG_FILES = \
	$(NJ_ROOT)/rtl/pkg/nj_cfg_pkg.sv \
	$(NJ_ROOT)/rtl/pkg/nj_pkg.sv \
	$(NJ_ROOT)/rtl/common/nj_ecc_secded_enc.sv \
	$(NJ_ROOT)/rtl/common/nj_ecc_secded_dec.sv \
	$(NJ_ROOT)/rtl/tech/nj_tech_sram_sp.sv \
	$(NJ_ROOT)/rtl/tech/nj_tech_sram_sp_asap7.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_arbiter.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_xbar_req_mux.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_xbar_rsp_mux.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_xbar.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_amo_alu.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_bank_scrub.sv \
	$(NJ_ROOT)/rtl/tcdm/nj_tcdm_bank.sv \
	$(NJ_ROOT)/syn/tcdm/nj_tcdm_syn_top.sv
export VERILOG_DEFINES = -D NJ_TECH_ASAP7
export SDC_FILE = $(NJ_ROOT)/syn/tcdm/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Hierarchical: each arbiter, request mux, response mux and bank part is mapped on its own,
# which keeps the technology mapping of the 41 x 32 crossbar within minutes.
export SYNTH_HIERARCHICAL = 1
export CORNER = WC
export CORNERS = WC BC

# The bank's 512 x 72 array: two fakeram_256x64 and one fakeram_512x8.
NJ_MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(NJ_MACRO_DIR)/lef/fakeram_256x64.lef \
	$(NJ_MACRO_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(NJ_MACRO_DIR)/lib/NLDM/fakeram_256x64.lib \
	$(NJ_MACRO_DIR)/lib/NLDM/fakeram_512x8.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
