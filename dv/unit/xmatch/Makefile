ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/xmatch
VERILATOR_JOBS ?= 2
# +define+RPE_CONFIG_800G builds six lanes
DEFINES ?=

.PHONY: run build sim clean

# build before sim, also under make -j
.NOTPARALLEL:

run: build sim

build:
	mkdir -p $(BUILD)/obj
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) $(VERILATOR_OPT) -Wno-fatal --x-assign unique --x-initial unique \
	  $(DEFINES) --top-module tb_xmatch \
	  -Mdir $(BUILD)/obj -f dv/unit/xmatch/files.f

sim:
	cd $(ROOT) && $(BUILD)/obj/Vtb_xmatch +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED) $(SIM_PLUSARGS)

clean:
	rm -rf $(BUILD)
