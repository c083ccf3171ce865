export DESIGN_NAME = rpe_ingress_flat
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
export VERILOG_FILES += $(PNR_ROOT)/syn/pnr/rpe_ingress/rpe_ingress_flat.sv

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# 12,072 ports need pins on every track of the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/syn/pnr/rpe_ingress/macro_place.tcl
