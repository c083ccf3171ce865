ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/unit/digest
VECTORS ?= $(BUILD)/vectors
SMALL ?= $(BUILD)/small
VERILATOR_JOBS ?= 2

.PHONY: run build sim build-small sim-small clean

# build before sim, also under make -j
.NOTPARALLEL:

run: build sim build-small sim-small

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

# small configuration, for its table sizes and digest bound
build-small:
	mkdir -p $(SMALL)
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) $(VERILATOR_OPT) -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module tb_digest +define+RPE_CONFIG_SMALL \
	  -Mdir $(SMALL)/obj -f dv/unit/digest/files.f dv/unit/digest/tb_digest.sv \
	  > $(SMALL)/build.log 2>&1 || { tail -30 $(SMALL)/build.log; exit 1; }

sim-small:
	cd $(ROOT) && python3 dv/unit/digest/digest_vectors.py --seed $(SIM_SEED) --small --out $(SMALL)/vectors
	cd $(ROOT) && $(SMALL)/obj/Vtb_digest +vectors=$(SMALL)/vectors \
	  +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED) $(SIM_PLUSARGS)

clean:
	rm -rf $(BUILD)
