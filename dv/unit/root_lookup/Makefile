ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/root_lookup
VERILATOR_JOBS ?= 2

.PHONY: run clean

run:
	mkdir -p $(BUILD)/obj
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_root_lookup \
	  -Mdir $(BUILD)/obj -f dv/unit/root_lookup/files.f
	cd $(ROOT) && $(BUILD)/obj/Vtb_root_lookup +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

clean:
	rm -rf $(BUILD)
