ROOT  ?= $(abspath ../../..)
SIM_SEED ?= 1
BUILD ?= $(ROOT)/build/parse_stage
VERILATOR_JOBS ?= 2

.PHONY: run lint clean

run:
	cd $(ROOT) && python3 dv/unit/parse_stage/stage_model.py --seed $(SIM_SEED) --out $(BUILD)/vectors
	cd $(ROOT) && verilator --binary --assert -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT) -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_parse_stage \
	  -Mdir $(BUILD)/obj -f dv/unit/parse_stage/files.f dv/unit/parse_stage/tb_parse_stage.sv
	cd $(ROOT) && $(BUILD)/obj/Vtb_parse_stage +vectors=$(BUILD)/vectors \
	  +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

lint:
	cd $(ROOT) && verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module rpe_parse_stage \
	  -f dv/unit/parse_stage/files.f
	cd $(ROOT) && slang -f dv/unit/parse_stage/files.f --top rpe_parse_stage

clean:
	rm -rf $(BUILD)
