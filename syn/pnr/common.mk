# settings shared by every unit, included from its config.mk after DESIGN_NAME
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources from the project file list, the RAM wrapper on fakeregfile macros
export VERILOG_FILES := $(addprefix $(PNR_ROOT)/,$(shell grep -v -e '^\s*$$' -e '^\s*\#' -e '^\s*//' $(PNR_ROOT)/rtl/rpe.f))
export VERILOG_DEFINES += -D SYNTHESIS -D RPE_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# slack per corner, for the report
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corner_report.tcl
