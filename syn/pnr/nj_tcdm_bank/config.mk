# Layout of one sensor_node TCDM bank (nj_tcdm_bank, 8 banks, 2 harts): 512 x 72 array as
# two fakeram_256x64 and one fakeram_512x8 macros, SECDED, merge, AMO, scrubber.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_tcdm_bank
NJ_PARAMS := -G NumBanks=8 -G NumHarts=2
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_tcdm_bank/nj_tcdm_bank.sdc
include $(NJ_ROOT)/syn/part/config.mk

# Floorplan from the area: three 42 um macros and about 4,000 cells.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
