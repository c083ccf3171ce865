ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/parse_stage
VECTORS ?= $(BUILD)/vectors
VERILATOR_JOBS ?= 2

.PHONY: run build sim vectors rerun lint clean

# build before sim, also under make -j
.NOTPARALLEL:

run: build sim

build:
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) $(VERILATOR_OPT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_parse_stage \
	  -Mdir $(BUILD)/obj -f dv/unit/parse_stage/files.f dv/unit/parse_stage/tb_parse_stage.sv

sim: vectors rerun

vectors:
	cd $(ROOT) && python3 dv/unit/parse_stage/stage_model.py --seed $(SIM_SEED) --out $(VECTORS)

# the simulation alone, on vectors already written for the same seed
rerun:
	@test -f $(VECTORS)/count.txt || { echo "error: no vectors in $(VECTORS)"; exit 1; }
	cd $(ROOT) && $(BUILD)/obj/Vtb_parse_stage +vectors=$(VECTORS) \
	  +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED) $(SIM_PLUSARGS)

lint:
	cd $(ROOT) && verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module rpe_parse_stage \
	  -f dv/unit/parse_stage/files.f
	cd $(ROOT) && slang -f dv/unit/parse_stage/files.f --top rpe_parse_stage

clean:
	rm -rf $(BUILD)
