# Layout of the sensor_node L1 instruction cache (2 KiB, 2-way, 32 B lines): nj_l1_icache
# with the sensor_node configuration record; each way's 32 x 256 data array is one
# fakeram7_64x256 macro (nj_tech_sram_sp), tags and parity stay in flops.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_l1_icache
NJ_PARAMS := -G Cfg=nj_cfg_pkg::NjCfgSensorNode
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_l1_icache/nj_l1_icache.sdc
include $(NJ_ROOT)/syn/part/config.mk

# Floorplan from the area: two 33 x 47 um macros and the lookup, refill and prefetch logic.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6
# Both data arrays at the left edge with their pins facing the logic (macro_place.tcl).
export MACRO_PLACEMENT_TCL = $(NJ_ROOT)/syn/pnr/nj_l1_icache/macro_place.tcl
