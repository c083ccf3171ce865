ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/tlv
VERILATOR_JOBS ?= 2
RTL_F ?= $(ROOT)/rtl/rpe.f

.PHONY: run build sim lint clean

# build before sim, also under make -j
.NOTPARALLEL:

run: build sim

build:
	mkdir -p $(BUILD)/obj
	cd $(ROOT) && verilator --binary --assert --timing -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) $(VERILATOR_OPT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_tlv -Mdir $(BUILD)/obj -f $(RTL_F) rtl/rpe_tlv_checker.sv dv/unit/tlv/tb_tlv.sv

sim:
	cd $(ROOT) && $(BUILD)/obj/Vtb_tlv +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED) $(SIM_PLUSARGS)

lint:
	cd $(ROOT) && verilator --lint-only -Wall --timing --top-module tb_tlv -f $(RTL_F) rtl/rpe_tlv_checker.sv dv/unit/tlv/tb_tlv.sv

clean:
	rm -rf $(BUILD)
