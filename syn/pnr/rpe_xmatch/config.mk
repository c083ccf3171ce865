export DESIGN_NAME = rpe_xmatch
export VERILOG_DEFINES = -D RPE_CONFIG_SMALL
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
