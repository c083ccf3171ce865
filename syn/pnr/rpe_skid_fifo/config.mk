export DESIGN_NAME = rpe_skid_fifo
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# 4,200 ports need pins close together on the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# the same central array of 16 back-to-back macro pairs as rpe_ingress
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/syn/pnr/rpe_ingress/macro_place.tcl
