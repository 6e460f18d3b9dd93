# Layout of the sensor_node debug module (DMI crossing, halt, resume, step, abstract access):
# nj_debug with the sensor_node configuration record.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_debug
NJ_PARAMS := -G Cfg=nj_cfg_pkg::NjCfgSensorNode
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_debug/nj_debug.sdc
include $(NJ_ROOT)/syn/part/config.mk

# Floorplan from the area: standard cells only.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6
# Hold repair with a 15 ps margin: the DMI pending flag leaves through one register straight
# to its port, whose 100 ps minimum output delay it met by less than 2 ps at the fast corner
# with the default margin of 0 (after detailed routing the margin was gone).
export HOLD_SLACK_MARGIN = 15
