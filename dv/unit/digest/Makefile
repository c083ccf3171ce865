ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/digest
VECTORS ?= $(BUILD)/vectors
VERILATOR_JOBS ?= 2

.PHONY: run build sim clean

# build before sim, also under make -j
.NOTPARALLEL:

run: build sim

build:
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) $(VERILATOR_OPT) -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module tb_digest \
	  -Mdir $(BUILD)/obj -f dv/unit/digest/files.f dv/unit/digest/tb_digest.sv \
	  > $(BUILD)/build.log 2>&1 || { tail -30 $(BUILD)/build.log; exit 1; }

sim:
	cd $(ROOT) && python3 dv/unit/digest/digest_vectors.py --seed $(SIM_SEED) --out $(VECTORS)
	cd $(ROOT) && $(BUILD)/obj/Vtb_digest +vectors=$(VECTORS) \
	  +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED) $(SIM_PLUSARGS)

clean:
	rm -rf $(BUILD)
