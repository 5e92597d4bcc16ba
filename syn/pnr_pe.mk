# Layout of one PE (make pnr): the synthesis settings of config.mk plus the
# floorplan, placement and repair settings of the block
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# No macros in the PE
export ADDITIONAL_LEFS =
export ADDITIONAL_LIBS =

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.58

# Repair to a small margin at both corners, so that the slack after routing
# does not start at exactly zero
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 15
export TNS_END_PERCENT = 100
