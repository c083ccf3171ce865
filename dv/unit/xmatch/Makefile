ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/xmatch
VERILATOR_JOBS ?= 2

.PHONY: run clean

run:
	mkdir -p $(BUILD)/obj
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_xmatch \
	  -Mdir $(BUILD)/obj -f dv/unit/xmatch/files.f
	cd $(ROOT) && $(BUILD)/obj/Vtb_xmatch +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

clean:
	rm -rf $(BUILD)
