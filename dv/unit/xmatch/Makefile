ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/xmatch
VERILATOR_JOBS ?= 2

.PHONY: run clean

run:
	mkdir -p $(BUILD)/obj
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_xmatch \
	  -Mdir $(BUILD)/obj -f dv/unit/xmatch/files.f
	cd $(ROOT) && $(BUILD)/obj/Vtb_xmatch +verilator+rand+reset+2 +verilator+seed+1

clean:
	rm -rf $(BUILD)
