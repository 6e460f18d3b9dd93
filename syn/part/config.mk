# OpenROAD flow settings for one partition of the cluster: synthesis (slang front end) and
# timing at the ASAP7 slow corner. The partition is a module of the cluster, NJ_TOP, built
# with its default parameters (edge_main) or with NJ_PARAMS (-G name=value ...).
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/part/config.mk NJ_TOP=nj_core_complex synth
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
NJ_TOP ?= nj_core_complex
NJ_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(NJ_TOP)
export DESIGN_NICKNAME = $(NJ_TOP)

# The whole cluster file list goes to slang, which elaborates only NJ_TOP's hierarchy; the
# ASAP7 macro tilings of the SRAM wrappers are the files outside it.
export VERILOG_FILES = $(addprefix $(NJ_ROOT)/rtl/tech/,$(shell cat $(NJ_ROOT)/rtl/tech/tech_asap7.f))
export SYNTH_SLANG_ARGS = -F $(NJ_ROOT)/rtl/nj_cluster.f $(NJ_PARAMS) \
	--suppress-warnings $(NJ_ROOT)/rtl/ctrl/gen
export VERILOG_DEFINES = -D NJ_TECH_ASAP7 -D SYNTHESIS
NJ_SDC ?= $(NJ_ROOT)/syn/part/partition.sdc
export SDC_FILE = $(NJ_SDC)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# Synchronizer chains (integration guide, synchronizers): kept whole in synthesis
# (syn/part/sync_keep.tcl; a layout with block macros sources it from its own hook,
# syn/pnr/block_macros.tcl) and dont_touch in the layout from its first database on
# (syn/part/sync_dont_touch.tcl, run by OpenROAD on the netlist before 1_synth.odb).
export SYNTH_CANONICALIZE_TCL = $(NJ_ROOT)/syn/part/sync_keep.tcl
export POST_SYNTH_TCL = $(NJ_ROOT)/syn/part/sync_dont_touch.tcl
export CORNER = WC
export CORNERS = WC BC

NJ_MACROS := fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram_512x8 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(NJ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(NJ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2

export WORK_HOME ?= $(NJ_ROOT)/build/syn/$(NJ_TOP)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
export SYNTH_MEMORY_MAX_BITS = 262144
