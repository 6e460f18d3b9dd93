# Layout of the sensor_node power controller (Q-channel, drain monitors, QACTIVE):
# nj_power with the sensor_node configuration record.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_power
NJ_PARAMS := -G Cfg=nj_cfg_pkg::NjCfgSensorNode
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_power/nj_power.sdc
include $(NJ_ROOT)/syn/part/config.mk

# Floorplan from the IO count and the cells: 1,663 ports (the drain monitors see whole AXI
# records; mtime and the least MTIMECMP cross the boundary) need a die perimeter of
# 1,663 x 0.105 um = 175 um (PPL-0024 counts 0.096 um per pin on M4 and M5), a 44 um die;
# about 440 um2 of cells (the 64-bit mtime count, its Gray copy and synchronizers, the
# compare) at 20 % utilization give a 51 um die.
export CORE_UTILIZATION = 20
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6
