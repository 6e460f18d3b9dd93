# Layout of the sensor_node TCDM crossbar (nj_tcdm_xbar, 9 master ports, 8 banks):
# round-robin arbitration with aging per bank, request and response muxes.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_tcdm_xbar
NJ_PARAMS := -G NumPorts=9 -G NumBanks=8 -G NumWords=4096
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_tcdm_xbar/nj_tcdm_xbar.sdc
include $(NJ_ROOT)/syn/part/config.mk

# Floorplan from the IO count: 2,840 ports need a die perimeter of about 273 um (PPL-0024 at
# 45 % utilization), so the core is sized for the pins, not the cells.
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6
