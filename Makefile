SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules

BUILD := build
RESULTS := $(BUILD)/results
TOP := rpe_top
RTL_F := rtl/rpe.f
CHECKERS_F := rtl/rpe_checkers.f
VLT := $(wildcard rtl/lint/verilator.vlt)

PYTHON ?= python3
CC ?= cc
JOBS ?= $(shell nproc)
VERILATOR_JOBS ?= 4
TOP_VERILATOR_JOBS ?= $(VERILATOR_JOBS)
# command prefix for the work beside the top-level testbench build (lint, elab and
# the unit testbenches), for example "nice -n 10", so that the build that gates the
# top-level tests gets the cores first
SIDE_PRIORITY ?=
# wall-clock limits, with room for the builds on two busy cores
UNIT_TIMEOUT ?= 1800
TOP_TIMEOUT ?= 1200
TOP_BUILD_TIMEOUT ?= 3600
SIM_SEED ?= 1

TOP_TESTS ?= five_tuple gre_ipv6_tcp gre_flags qinq vxlan geneve ipv6_ext \
	tcp_options bounds runt exceptions commit random throughput linerate \
	hold latency_port reset reset_seed2 reset_short commit_offsets drain overflow \
	parity parity_capture digest stats tlv_options tlv_errors \
	tlv_bounds parity_tlv_stop par_clear epochs exception_lanes features rx_framing \
	tbl_timing \
	csum_layers csum_jumbo csum_placement csum_errors csum_overflow \
	hash_rss hash_areas hash_tunnel hash_commit hash_parity hash_config \
	pass_ipv6_ext pass_bounds pass_tunnels pass_csum pass_tlv pass_limits pass_parity pass_mode pass_switch \
	pass_gaps pass_throughput random_pass pass_edges \
	valid_rules valid_fragments valid_ip_length valid_ranking pass_validators valid_refusal random_valid
# top-level tests of the small configuration, run in the test stage as small_<test>
SMALL_TESTS ?= five_tuple pass_gaps csum_placement latency_port
SMALL_STAGE_TESTS := $(addprefix small_,$(SMALL_TESTS))
# top-level tests of the small 800GbE build, run in the test stage as x4s_<test>
X4S_TESTS ?= five_tuple random random_pass overflow hold x4_hold latency_port commit_offsets csum_layers \
	csum_jumbo csum_placement csum_errors csum_overflow x4_pass_pairs stats throughput linerate parity \
	parity_capture par_clear reset_short pass_switch
X4S_STAGE_TESTS := $(addprefix x4s_,$(X4S_TESTS))
# top-level tests of the full-size 800GbE build, run by make test-800g only
X4_TESTS ?= five_tuple random throughput linerate csum_layers csum_jumbo csum_placement csum_errors \
	csum_overflow x4_pass_pairs latency_port

# tests listed as failing, by stage name, with the seed runs left out
KNOWN_FAILURES := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2> /dev/null | awk 'NF && $$1 !~ /\// { print $$1 }')

# units with a testbench directory holding any file
UNITS := $(sort $(foreach dir,$(wildcard dv/unit/*/),$(if $(wildcard $(dir)*),$(notdir $(dir:/=)))))
UNIT_TESTS := $(addprefix unit_,$(UNITS))
PY_TESTS := model_selftest dissect_check
HEADER_TESTS := regs_header regs_pkg
ALL_TESTS := $(HEADER_TESTS) $(PY_TESTS) $(UNIT_TESTS) gen_tests $(TOP_TESTS) $(SMALL_STAGE_TESTS) \
	$(X4S_STAGE_TESTS)

# Every Verilator build compiles through one ccache, mutant copies included. Unit
# testbenches turn output grouping off and split files small, so that a change to
# one module recompiles only the files that hold its code.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_NOHASHDIR ?= 1
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR CCACHE_SLOPPINESS
VERILATOR_SPLIT ?= --output-groups 0 --output-split 4000 --output-split-cfuncs 4000
# Unit testbenches compile their evaluation code at -O1 and their construction
# code at -O0 instead of Verilator's -Os, as the top-level build does, because
# their builds take longer than their runs. The units in UNITS_O0 build far
# longer than all of their runs take together, mutant rows included, so their
# evaluation code is compiled at -O0 as well.
VERILATOR_OPT ?= -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
VERILATOR_OPT_O0 ?= -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
UNITS_O0 ?= tlv
# Verilator unrolls every loop of up to 64 passes, in each inlined copy of a function,
# and the testbench of the lane tail then comes to 230 MB of C++. The units in
# UNITS_UNROLL unroll loops of up to 8 passes only, which leaves 53 MB there, so their
# evaluation code is compiled at -O1 again and both build and run take less time.
VERILATOR_UNROLL ?= --unroll-count 8
UNITS_UNROLL ?= md_assemble parse_stage csum_window
unit_opt = $(if $(filter $(1),$(UNITS_O0)),$(VERILATOR_OPT_O0),$(VERILATOR_OPT))$(if \
	$(filter $(1),$(UNITS_UNROLL)), $(VERILATOR_UNROLL))
export VERILATOR_SPLIT VERILATOR_OPT VERILATOR_JOBS

VERILATOR_SIM := verilator --binary --assert --timing -Wno-fatal \
	--x-assign unique --x-initial unique -j $(VERILATOR_JOBS) $(VERILATOR_SPLIT)
seed_args = +verilator+rand+reset+2 +verilator+seed+$(1) +verilator+quiet +seed=$(1)
# extra simulator arguments, empty unless set in the environment
SIM_PLUSARGS ?=
SIM_ARGS := $(call seed_args,$(SIM_SEED)) $(SIM_PLUSARGS)

# fail when a tool or file is missing
need = for tool in $(1); do command -v $$tool > /dev/null || { echo "error: $$tool not found"; exit 1; }; done
need_file = test -f $(1) || { echo "error: $(1) missing"; exit 1; }

# processor time of each step, a line of name, user, system and wall-clock seconds
CPU_LOG := $(BUILD)/cpu.txt
cpu_format = TIMEFORMAT="$(1) %U %S %R"

# run a command into a result log and append its exit code
record = set +e; $(call cpu_format,$(1)); { time { ( set -e; $(2) ) > $(RESULTS)/$(1).log 2>&1; }; } 2>> $(CPU_LOG); \
	echo "EXIT $$?" >> $(RESULTS)/$(1).log

.PHONY: all lint lint-lists elab test test-small test-800g formal summary synth macro-test mutants \
	draw-mutants clean FORCE

all: lint elab test

# lint

lint: lint-lists
	@$(call need,verilator slang)
	@mkdir -p $(BUILD)/lint
	@status=0; \
	run() { name=$$1; shift; \
		if "$$@" > $(BUILD)/lint/$$name.log 2>&1; then echo "lint: $$name clean"; \
		else cat $(BUILD)/lint/$$name.log; echo "lint: $$name FAILED"; status=1; fi; }; \
	run verilator $(SIDE_PRIORITY) verilator --lint-only -Wall --top-module $(TOP) $(VLT) -f $(RTL_F); \
	run verilator_checkers $(SIDE_PRIORITY) verilator --lint-only -Wall --top-module $(TOP) $(VLT) -f $(RTL_F) -f $(CHECKERS_F); \
	run slang $(SIDE_PRIORITY) slang --top $(TOP) -Werror -f $(RTL_F); \
	run slang_checkers $(SIDE_PRIORITY) slang --top $(TOP) -Werror -f $(RTL_F) -f $(CHECKERS_F); \
	run verilator_small $(SIDE_PRIORITY) verilator --lint-only -Wall +define+RPE_CONFIG_SMALL --top-module $(TOP) $(VLT) \
		-f $(RTL_F) -f $(CHECKERS_F); \
	run slang_small $(SIDE_PRIORITY) slang --top $(TOP) -Werror -DRPE_CONFIG_SMALL -f $(RTL_F) -f $(CHECKERS_F); \
	run verilator_800g $(SIDE_PRIORITY) verilator --lint-only -Wall +define+RPE_CONFIG_800G --top-module $(TOP) $(VLT) \
		-f $(RTL_F) -f $(CHECKERS_F); \
	run slang_800g $(SIDE_PRIORITY) slang --top $(TOP) -Werror -DRPE_CONFIG_800G -f $(RTL_F) -f $(CHECKERS_F); \
	exit $$status

# every rtl source is listed once, and every listed file exists
lint-lists:
	@for list in $(RTL_F) $(CHECKERS_F); do test -f $$list || { echo "error: $$list missing"; exit 1; }; done
	@listed=$$(grep -h -v -e '^\s*$$' -e '^\s*//' -e '^\s*#' -e '^\s*[-+]' $(RTL_F) $(CHECKERS_F)); \
	status=0; \
	for file in $$listed; do test -f $$file || { echo "error: $$file listed but missing"; status=1; }; done; \
	for file in rtl/*.sv; do \
		count=$$(printf '%s\n' $$listed | grep -c -x "$$file" || true); \
		test "$$count" = 1 || { echo "error: $$file listed $$count times"; status=1; }; \
	done; \
	test "$$(head -1 $(RTL_F))" = rtl/rpe_pkg.sv || { echo "error: $(RTL_F) must start with rtl/rpe_pkg.sv"; status=1; }; \
	exit $$status

# elab
# Yosys reads each job below on its own, all in parallel, and a job of several
# parameter sets reads them one after another. A job cuts out the modules that another
# job checks, because read_slang and check take minutes over every copy of the merge
# trees of rpe_md_assemble and of the parse stages, so each parameter set in use is read
# once: rpe_md_merge at its two sets, rpe_parse_stage at every STAGE of either PASS (24
# sets for 36 instances) and rpe_tlv once for its three lanes. No loop may pass through
# a cut, so the jobs of the cut parse stage, TLV engine and assembler assert that no
# combinational path runs from an input to an output. The merge tree is combinational
# throughout, so the assembler job asserts instead that every output of its merge trees
# is registered before it reaches a merge input or an output. "make elab ELAB_JOBS=flat"
# still reads the whole design in one piece.

ELAB_STAGES := $(shell sed -e '/^`ifdef RPE_CONFIG_SMALL/,/^`else/d' rtl/rpe_pkg.sv \
	| sed -n -E 's/^ *localparam +int +CONFIG_STAGES *= *([0-9]+);.*/\1/p' | head -1 | xargs -r seq 0 1 | head -n -1)
ELAB_JOBS ?= top md_assemble md_merge_part md_merge_region tlv parse_stage_0 parse_stage_1
ELAB_top := --top rpe_top --blackboxed-module rpe_md_assemble --blackboxed-module rpe_parse_stage \
	--blackboxed-module rpe_tlv
# The 800GbE build changes no module that the other jobs cut out, so its own list holds the
# top alone. Its jobs run beside those of ELAB_JOBS.
ELAB_800G_JOBS ?= top_800g
ELAB_top_800g := --top rpe_top -DRPE_CONFIG_800G --blackboxed-module rpe_md_assemble \
	--blackboxed-module rpe_parse_stage --blackboxed-module rpe_tlv
ELAB_md_assemble := --top rpe_md_assemble --allow-toplevel-iface-ports --blackboxed-module rpe_md_merge
ELAB_md_merge_part := --top rpe_md_merge -G LEAVES=12 -G MARKS=3
ELAB_md_merge_region := --top rpe_md_merge -G LEAVES=16 -G MARKS=1
ELAB_tlv := --top rpe_tlv
ELAB_flat := --top rpe_top
ELAB_SETS_parse_stage_0 := $(addprefix parse_stage_0_,$(ELAB_STAGES))
ELAB_SETS_parse_stage_1 := $(addprefix parse_stage_1_,$(ELAB_STAGES))
$(foreach pass,0 1,$(foreach stage,$(ELAB_STAGES),\
	$(eval ELAB_parse_stage_$(pass)_$(stage) := --top rpe_parse_stage -G STAGE=$(stage) -G PASS=$(pass))))
ELAB_NO_PATH := rpe_parse_stage rpe_tlv rpe_md_assemble
ELAB_REGISTERED_md_assemble := rpe_md_merge

elab_sets = $(or $(ELAB_SETS_$(1)),$(1))
elab_set = design -reset; read_slang -f $(RTL_F) $(ELAB_$(1)); hierarchy -check -top $(word 2,$(ELAB_$(1))); \
	script syn/elab.ys;$(if $(filter $(word 2,$(ELAB_$(1))),$(ELAB_NO_PATH)), select -assert-none i:* %coe* o:* %i;) \
	$(foreach cut,$(ELAB_REGISTERED_$(1)), \
		select -assert-none t:$(cut) %co w:* %i %coe* o:* t:$(cut) %ci w:* %i %u %i;)
elab_script = $(foreach set,$(call elab_sets,$(1)),$(call elab_set,$(set)))

elab:
	@$(call need,yosys)
	@test -n "$(ELAB_STAGES)" || { echo "elab: no CONFIG_STAGES found in rtl/rpe_pkg.sv"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); pids=; \
	$(foreach job,$(ELAB_JOBS) $(ELAB_800G_JOBS),TMPDIR=/tmp $(SIDE_PRIORITY) yosys -q -l $(BUILD)/elab/$(job).log \
		-p "$(call elab_script,$(job))" > /dev/null 2>&1 & pids="$$pids $$!"; ) \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	$(foreach job,$(ELAB_JOBS) $(ELAB_800G_JOBS),job=$(job); sets=$(words $(call elab_sets,$(job))); \
		log=$(BUILD)/elab/$$job.log; \
		clean=$$(grep -c 'Found and reported 0 problems' $$log || true); \
		if test "$$clean" = "$$sets" && ! grep -q '^ERROR' $$log; then \
			echo "elab: $$job clean, $$sets set(s), $$(grep -o 'time: [0-9.]*s.*MEM: [0-9.]* MB peak' $$log)"; \
		else \
			echo "elab: $$job FAILED, $$clean of $$sets set(s) clean, see $$log"; \
			grep -E -B2 -A8 '^(ERROR|Warning)' $$log | head -60; status=1; \
		fi; ) \
	echo "elab: $$(( $$(date +%s) - start )) s"; exit $$status

# test

# Make starts its goals in the order given, one for each free job slot, and passes
# over a goal whose prerequisites are still running until its next pass over the
# list. The builds and the stimulus lead and the unit testbenches follow, longest
# build first, so that they hold the slots while the top-level testbench builds.
# The longest top-level tests come next, so that the slots freed after that build
# go to them and the run ends on short tests. Placed ahead of the unit testbenches,
# they would be passed over during the build and started after every short test.
TOP_TESTS_FIRST ?= digest epochs linerate pass_throughput random_pass random random_valid pass_parity throughput \
	exception_lanes parity_capture
UNITS_FIRST ?= md_assemble cfg csum_window pass_handover parse_stage
in_order = $(filter $(2),$(1)) $(filter-out $(1),$(2))
UNIT_ORDER := $(call in_order,$(UNITS_FIRST),$(UNITS))
TEST_ORDER := gen_tests $(addprefix unit_,$(UNIT_ORDER)) $(SMALL_STAGE_TESTS) $(X4S_STAGE_TESTS) $(PY_TESTS) \
	$(HEADER_TESTS) $(call in_order,$(TOP_TESTS_FIRST),$(TOP_TESTS))
ifneq ($(sort $(TEST_ORDER)),$(sort $(ALL_TESTS)))
$(error TEST_ORDER does not hold every test exactly)
endif
test_logs = $(addprefix $(RESULTS)/,$(addsuffix .log,$(1)))

# The randomized runs of each seed in TEST_SEEDS join the same make, so that they
# fill the slots that the test stage leaves idle. Their stimulus leads, their unit
# runs follow the unit testbenches, and their top-level runs of both builds follow
# the longest top-level tests. Each prints its summary through make regress-summary.
TEST_SEEDS ?=
seed_logs = $(foreach seed,$(TEST_SEEDS),$(addprefix $(REGRESS)/seed_$(seed)/,$(addsuffix .log,$(1))))
TEST_GOALS = $(BUILD)/top/build.stamp $(RESULTS)/gen_tests.log \
	$(if $(SMALL_TESTS),$(SMALL)/top/build.stamp $(SMALL)/tests.stamp) \
	$(if $(X4S_TESTS),$(X4S)/top/build.stamp $(X4S)/tests.stamp) \
	$(if $(REGRESS_TOP),$(foreach seed,$(TEST_SEEDS),$(REGRESS)/seed_$(seed)/tests.stamp)) \
	$(if $(REGRESS_X4S),$(foreach seed,$(TEST_SEEDS),$(REGRESS)/seed_$(seed)/x4s_tests.stamp)) \
	$(call test_logs,$(addprefix unit_,$(UNIT_ORDER))) \
	$(call seed_logs,$(addprefix unit_,$(filter $(REGRESS_UNITS),$(UNIT_ORDER)))) \
	$(call test_logs,$(SMALL_STAGE_TESTS) $(X4S_STAGE_TESTS) $(PY_TESTS) $(HEADER_TESTS)) \
	$(call test_logs,$(filter $(TOP_TESTS),$(TOP_TESTS_FIRST))) \
	$(call seed_logs,$(call in_order,$(REGRESS_TOP_FIRST),$(REGRESS_TOP))) \
	$(call seed_logs,$(addprefix x4s_,$(call in_order,$(REGRESS_X4S_FIRST),$(REGRESS_X4S)))) \
	$(call test_logs,$(filter-out $(TOP_TESTS_FIRST),$(TOP_TESTS)))

test:
	@rm -rf $(RESULTS) $(CPU_LOG) $(foreach seed,$(TEST_SEEDS),$(REGRESS)/seed_$(seed)) \
		$(if $(TEST_SEEDS),$(REGRESS)/unit)
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_GOALS) $(if $(TEST_SEEDS),SEEDS="$(TEST_SEEDS)") || true
	@$(MAKE) --no-print-directory summary

summary:
	@$(PYTHON) dv/summarize.py --results $(RESULTS) --known dv/known_failures.txt \
		--figures $(BUILD)/top/logs --figures $(X4S)/top/logs $(ALL_TESTS)

$(RESULTS):
	@mkdir -p $@

# c register header, alone and against the package constants

$(RESULTS)/regs_header.log: FORCE | $(RESULTS)
	@mkdir -p $(BUILD)/sw
	@printf '#include "rpe_regs.h"\n\nint main(void) { return (int)RPE_REG_ID; }\n' > $(BUILD)/sw/regs_header.c
	@$(call record,regs_header,$(call need,$(CC)); \
		$(CC) -std=c11 -Wall -Wextra -Werror -fsyntax-only -Isw $(BUILD)/sw/regs_header.c \
		&& echo "TEST regs_header PASS" || { echo "TEST regs_header FAIL"; false; })

$(RESULTS)/regs_pkg.log: FORCE | $(RESULTS)
	@mkdir -p $(BUILD)/sw
	@sed -e '/^`ifdef RPE_CONFIG_SMALL/,/^`else/d' -e '/^`ifdef RPE_CONFIG_800G/,/^`else/d' rtl/rpe_pkg.sv | sed -n -E \
		-e "s/^ *localparam +logic +\[[0-9]+:0\] +([A-Z_0-9]+) *= *[0-9]+'h([0-9a-fA-F_]+);.*/#define PKG_\1 0x\2/p" \
		-e "s/^ *localparam +int +([A-Z_0-9]+) *= *([0-9]+);.*/#define PKG_\1 \2/p" \
		-e "s/^ *localparam +int +([A-Z_0-9]+) *= *(CONFIG_[A-Z_0-9]+);.*/#define PKG_\1 PKG_\2/p" \
		-e "s/^ *((EXC|CMD|TBL|SRC|COUNT|AREA|VALID|IPLEN)_[A-Z_0-9]+) *= *[0-9]+'d([0-9]+),?.*/#define PKG_\1 \3/p" \
		-e "s/^ *localparam +logic +\[RULE_W-1:0\] +(RULE_[A-Z_0-9]+) *= *[0-9]+'d([0-9]+);.*/#define PKG_\1 \2/p" \
		-e "s/^ *(VALID_[A-Z_0-9]+): *return +[0-9]+'d([0-9]+);.*/#define PKG_\1_MIN_LEN \2/p" \
		| sed -E ':a; s/^(#define [A-Z_0-9]+ [0-9a-fA-Fx]*)_/\1/; ta' > $(BUILD)/sw/pkg_values.h
	@{ echo '#include "rpe_regs.h"'; echo '#include "pkg_values.h"'; \
	   for pair in $(REGS_PKG_PAIRS); do \
		echo "_Static_assert($${pair#*:} == PKG_$${pair%%:*}, \"$${pair#*:}\");"; \
	   done; } > $(BUILD)/sw/regs_pkg.c
	@$(call record,regs_pkg,$(call need,$(CC)); \
		$(CC) -std=c11 -Wall -Werror -fsyntax-only -Isw -I$(BUILD)/sw $(BUILD)/sw/regs_pkg.c \
		&& echo "TEST regs_pkg PASS" || { echo "TEST regs_pkg FAIL"; false; })

# package constant and header macro that must agree
REGS_PKG_PAIRS := REG_ID:RPE_REG_ID REG_PARAMS:RPE_REG_PARAMS REG_VERSION:RPE_REG_VERSION \
	REG_CAPS:RPE_REG_CAPS CAPS_SEGMENTS_SHIFT:RPE_CAPS_SEGMENTS_SHIFT CAPS_LANES_SHIFT:RPE_CAPS_LANES_SHIFT \
	CAPS_PASS_LANES_SHIFT:RPE_CAPS_PASS_LANES_SHIFT \
	VERSION_VALUE:RPE_VERSION_VALUE REG_EPOCH:RPE_REG_EPOCH \
	REG_COMMIT:RPE_REG_COMMIT REG_TBL_CMD:RPE_REG_TBL_CMD REG_TBL_TAG:RPE_REG_TBL_TAG \
	REG_TBL_DATA:RPE_REG_TBL_DATA0 REG_PAR_STATUS:RPE_REG_PAR_STATUS \
	REG_IRQ_ENABLE:RPE_REG_IRQ_ENABLE REG_RX_DROPPED:RPE_REG_RX_DROPPED \
	REG_RX_TRUNCATED:RPE_REG_RX_TRUNCATED REG_RX_STRAY:RPE_REG_RX_STRAY ID_VALUE:RPE_ID_VALUE \
	REG_PAR_COUNT:RPE_REG_PAR_COUNT REG_DIGEST_CTRL:RPE_REG_DIGEST_CTRL \
	REG_DIGEST_STATUS:RPE_REG_DIGEST_STATUS REG_DIGEST0:RPE_REG_DIGEST0 \
	REG_STATS_CTRL:RPE_REG_STATS_CTRL REG_STATS_PKT_IN:RPE_REG_STATS_PKT_IN \
	REG_STATS_PKT_OUT:RPE_REG_STATS_PKT_OUT REG_STATS_IP4_BAD:RPE_REG_STATS_IP4_BAD \
	REG_STATS_L4_BAD:RPE_REG_STATS_L4_BAD REG_STATS_L4_UNVERIFIED:RPE_REG_STATS_L4_UNVERIFIED \
	REG_PASS_CTRL:RPE_REG_PASS_CTRL REG_PASS_STATUS:RPE_REG_PASS_STATUS REG_STATS_RESUMED:RPE_REG_STATS_RESUMED \
	IP4_CHECKS:RPE_IP4_CHECKS L4_CHECKS:RPE_L4_CHECKS \
	STAGES:RPE_STAGES ENTRIES:RPE_MATCH_ENTRIES ROOTS:RPE_ROOTS \
	FLAG_PROFILES:RPE_FLAG_PROFILES TLV_PROFILES:RPE_TLV_PROFILES \
	STAGING_WORDS:RPE_TBL_DATA_WORDS MD_BYTES:RPE_MD_BYTES \
	EXC_NONE:RPE_EXC_NONE EXC_NO_ROOT:RPE_EXC_NO_ROOT EXC_PARITY:RPE_EXC_PARITY \
	EXC_CONFIG:RPE_EXC_CONFIG EXC_LENGTH:RPE_EXC_LENGTH EXC_TRUNCATED:RPE_EXC_TRUNCATED \
	EXC_CONDITION:RPE_EXC_CONDITION EXC_COUNTER_LIMIT:RPE_EXC_COUNTER_LIMIT \
	EXC_ENCAP_LIMIT:RPE_EXC_ENCAP_LIMIT EXC_NO_TRANSITION:RPE_EXC_NO_TRANSITION \
	EXC_HEADER_LIMIT:RPE_EXC_HEADER_LIMIT EXC_TLV_LENGTH:RPE_EXC_TLV_LENGTH \
	EXC_TLV_LIMIT:RPE_EXC_TLV_LIMIT CMD_READ:RPE_CMD_READ CMD_WRITE:RPE_CMD_WRITE \
	CMD_WRITE_BAD:RPE_CMD_WRITE_BAD CMD_SET_IDLE:RPE_CMD_SET_IDLE \
	CMD_CLEAR_IDLE:RPE_CMD_CLEAR_IDLE TBL_MATCH:RPE_TABLE_MATCH TBL_ROOT:RPE_TABLE_ROOT \
	TBL_FLAG:RPE_TABLE_FLAG TBL_TLV:RPE_TABLE_TLV TBL_HASH:RPE_TABLE_HASH \
	HASH_PROFILES:RPE_HASH_PROFILES HASH_FIELDS:RPE_HASH_FIELDS HASH_KEY_BYTES:RPE_HASH_KEY_BYTES \
	HASH_INPUT_BYTES:RPE_HASH_INPUT_BYTES HASH_FIELD_BYTES:RPE_HASH_FIELD_BYTES \
	MD_AREA_BYTES:RPE_MD_AREA_BYTES MD_FRAMES:RPE_MD_FRAMES \
	AREA_BASE:RPE_HASH_AREA_BASE AREA_FRAME0:RPE_HASH_AREA_FRAME0 AREA_FRAME1:RPE_HASH_AREA_FRAME1 \
	AREA_FRAME2:RPE_HASH_AREA_FRAME2 AREA_CURRENT:RPE_HASH_AREA_CURRENT SRC_HEADER:RPE_SRC_HEADER \
	SRC_FLAG:RPE_SRC_FLAG SRC_OFFSET:RPE_SRC_OFFSET SRC_LENGTH:RPE_SRC_LENGTH \
	SRC_NODE:RPE_SRC_NODE SRC_COUNTER:RPE_SRC_COUNTER SRC_CONST:RPE_SRC_CONST \
	SRC_NONE:RPE_SRC_NONE COUNT_NONE:RPE_COUNT_NONE COUNT_INCREMENT:RPE_COUNT_INCREMENT \
	COUNT_CLEAR:RPE_COUNT_CLEAR COUNT_DECREMENT:RPE_COUNT_DECREMENT \
	REG_STATS_IP_LENGTH_BAD:RPE_REG_STATS_IP_LENGTH_BAD EXC_VALIDATION:RPE_EXC_VALIDATION \
	VALID_NONE:RPE_VALID_NONE VALID_IPV4:RPE_VALID_IPV4 VALID_IPV6:RPE_VALID_IPV6 \
	VALID_TCP:RPE_VALID_TCP VALID_UDP:RPE_VALID_UDP VALID_GRE:RPE_VALID_GRE \
	VALID_VXLAN:RPE_VALID_VXLAN VALID_GENEVE:RPE_VALID_GENEVE \
	VALID_IPV4_MIN_LEN:RPE_VALID_IPV4_MIN_LEN VALID_IPV6_MIN_LEN:RPE_VALID_IPV6_MIN_LEN \
	VALID_TCP_MIN_LEN:RPE_VALID_TCP_MIN_LEN VALID_UDP_MIN_LEN:RPE_VALID_UDP_MIN_LEN \
	VALID_GRE_MIN_LEN:RPE_VALID_GRE_MIN_LEN VALID_VXLAN_MIN_LEN:RPE_VALID_VXLAN_MIN_LEN \
	VALID_GENEVE_MIN_LEN:RPE_VALID_GENEVE_MIN_LEN RULE_W:RPE_STATUS_VALIDATION_RULE_WIDTH \
	RULE_NONE:RPE_RULE_NONE RULE_IPV4_VERSION:RPE_RULE_IPV4_VERSION RULE_IPV4_IHL:RPE_RULE_IPV4_IHL \
	RULE_IPV4_TOTAL_LENGTH:RPE_RULE_IPV4_TOTAL_LENGTH RULE_IPV4_END:RPE_RULE_IPV4_END \
	RULE_IPV6_VERSION:RPE_RULE_IPV6_VERSION RULE_IPV6_SOURCE:RPE_RULE_IPV6_SOURCE \
	RULE_IPV6_DESTINATION:RPE_RULE_IPV6_DESTINATION RULE_IPV6_END:RPE_RULE_IPV6_END \
	RULE_TCP_OFFSET:RPE_RULE_TCP_OFFSET RULE_TCP_END:RPE_RULE_TCP_END \
	RULE_UDP_LENGTH:RPE_RULE_UDP_LENGTH RULE_UDP_END:RPE_RULE_UDP_END \
	RULE_GRE_VERSION:RPE_RULE_GRE_VERSION RULE_GRE_ROUTING:RPE_RULE_GRE_ROUTING \
	RULE_VXLAN_FLAG:RPE_RULE_VXLAN_FLAG RULE_VXLAN_RESERVED:RPE_RULE_VXLAN_RESERVED \
	RULE_GENEVE_VERSION:RPE_RULE_GENEVE_VERSION IPLEN_NONE:RPE_IPLEN_NONE IPLEN_GOOD:RPE_IPLEN_GOOD \
	IPLEN_BAD:RPE_IPLEN_BAD IPLEN_UNVERIFIED:RPE_IPLEN_UNVERIFIED

# python model checks

$(RESULTS)/model_selftest.log: FORCE | $(RESULTS)
	@$(call record,model_selftest,$(call need_file,dv/model/test_model.py); $(PYTHON) dv/model/test_model.py \
		&& echo "TEST model_selftest PASS" || { echo "TEST model_selftest FAIL"; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

$(RESULTS)/dissect_check.log: FORCE | $(RESULTS)
	@$(call record,dissect_check,$(call need_file,dv/model/dissect_check.py); $(PYTHON) dv/model/dissect_check.py \
		&& echo "TEST dissect_check PASS" || { echo "TEST dissect_check FAIL"; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

$(RESULTS)/gen_tests.log: FORCE | $(RESULTS)
	@rm -rf $(BUILD)/tests
	@$(call record,gen_tests,$(call need_file,dv/model/gen_tests.py); $(PYTHON) dv/model/gen_tests.py --out $(BUILD)/tests \
		&& echo "TEST gen_tests PASS" || { echo "TEST gen_tests FAIL"; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

# unit testbenches, each built on its own from dv/unit/<unit>/files.f, or through
# the unit's own Makefile (target run) where it needs generated vectors

$(RESULTS)/unit_%.log: FORCE | $(RESULTS)
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/obj/Vtb_$*
	@if test -f dv/unit/$*/Makefile; then \
		$(call record,unit_$*,$(call need,verilator); \
			timeout $(UNIT_TIMEOUT) $(SIDE_PRIORITY) $(MAKE) --no-print-directory -C dv/unit/$* run \
				BUILD=$(abspath $(BUILD)/unit/$*) VERILATOR_OPT="$(call unit_opt,$*)"); \
	else \
		$(call record,unit_$*,$(call unit_build,$*); \
			timeout $(UNIT_TIMEOUT) $(SIDE_PRIORITY) $(BUILD)/unit/$*/obj/Vtb_$* $(SIM_ARGS)); \
	fi
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

# a files.f whose first source is not found from the top is taken relative to itself,
# and $(2) names another build log
unit_build = dir=dv/unit/$(1); log=$(or $(2),$(BUILD)/unit/$(1)/build.log); \
	test -f $$dir/files.f && test -f $$dir/tb_$(1).sv \
		|| { echo "BUILD-ERROR missing $$dir/files.f or $$dir/tb_$(1).sv"; false; }; \
	first=$$(grep -v -e '^\s*$$' -e '^\s*//' -e '^\s*[-+]' $$dir/files.f | head -1); \
	list="-F $$dir/files.f"; test -f "$$first" && list="-f $$dir/files.f"; \
	extra=$$dir/tb_$(1).sv; grep -q "tb_$(1)\.sv" $$dir/files.f && extra=; \
	$(call need,verilator); \
	$(SIDE_PRIORITY) $(VERILATOR_SIM) $(call unit_opt,$(1)) --top-module tb_$(1) -Mdir $(BUILD)/unit/$(1)/obj $$list $$extra \
		> $$log 2>&1 \
		|| { tail -30 $$log; echo "BUILD-ERROR unit $(1)"; false; }

# top-level testbench, built once by its own script for every test

# directed tests that take their packet expectations from another test's file
STIM_OF_commit_offsets := commit
STIM_OF_drain := commit

# runs of a test under another name, here the reset test from the random initial
# values of a second seed
TEST_OF_reset_seed2 := reset
SEED_OF_reset_seed2 := 2

TB_RUN := env TB_BUILD=$(abspath $(BUILD)/top) STIM_DIR=$(abspath $(BUILD)/tests) VERILATOR_JOBS=$(TOP_VERILATOR_JOBS) \
	sh dv/tb/run_top.sh

$(BUILD)/top/build.stamp: FORCE
	@mkdir -p $(BUILD)/top
	@rm -f $@
	@set +e; $(call cpu_format,top_build); { time { ( set -e; $(call need,verilator); $(call need_file,dv/tb/run_top.sh); \
		timeout $(TOP_BUILD_TIMEOUT) $(TB_RUN) build ) > $(BUILD)/top/build.out 2>&1; }; } 2>> $(CPU_LOG) \
		&& echo ok > $@ || echo failed > $@
	@echo "top-level testbench build: $$(cat $@)"

$(addprefix $(RESULTS)/,$(addsuffix .log,$(TOP_TESTS))): $(RESULTS)/%.log: $(BUILD)/top/build.stamp $(RESULTS)/gen_tests.log FORCE | $(RESULTS)
	@$(call record,$*,test "$$(cat $(BUILD)/top/build.stamp)" = ok \
			|| { tail -40 $(BUILD)/top/build.out; echo "BUILD-ERROR top-level testbench"; false; }; \
		test -f $(BUILD)/tests/$(or $(STIM_OF_$*),$(TEST_OF_$*),$*).stim \
			|| { echo "missing stimulus $(BUILD)/tests/$(or $(STIM_OF_$*),$(TEST_OF_$*),$*).stim"; false; }; \
		timeout $(TOP_TIMEOUT) $(TB_RUN) $(or $(TEST_OF_$*),$*) $(or $(SEED_OF_$*),$(SIM_SEED)) $* \
			|| { tail -40 $(BUILD)/top/logs/$*.log; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

# small configuration, with its own stimulus and testbench build

SMALL := $(BUILD)/small
SMALL_RUN := env RPE_CONFIG=small VERILATOR_JOBS=$(VERILATOR_JOBS) TB_BUILD=$(abspath $(SMALL)/top) \
	STIM_DIR=$(abspath $(SMALL)/tests) sh dv/tb/run_top.sh

test-small:
	@$(call need,verilator $(PYTHON))
	@rm -rf $(SMALL)/tests
	@mkdir -p $(SMALL)/tests
	@RPE_CONFIG=small $(PYTHON) dv/model/gen_tests.py --out $(SMALL)/tests $(addprefix --test ,$(SMALL_TESTS)) \
		> $(SMALL)/gen_tests.log 2>&1 || { tail -20 $(SMALL)/gen_tests.log; echo "TEST gen_tests FAIL"; exit 1; }
	@timeout $(TOP_TIMEOUT) $(SMALL_RUN) build > $(SMALL)/build.out 2>&1 \
		|| { tail -40 $(SMALL)/build.out; echo "BUILD-ERROR small testbench"; exit 1; }
	@status=0; for test in $(SMALL_TESTS); do \
		timeout $(TOP_TIMEOUT) $(SMALL_RUN) $$test $(SIM_SEED) || status=1; \
	done; exit $$status

$(SMALL)/top/build.stamp: FORCE
	@mkdir -p $(SMALL)/top
	@rm -f $@
	@set +e; $(call cpu_format,small_build); { time { ( set -e; $(call need,verilator); $(call need_file,dv/tb/run_top.sh); \
		timeout $(TOP_BUILD_TIMEOUT) $(SMALL_RUN) build ) > $(SMALL)/top/build.out 2>&1; }; } 2>> $(CPU_LOG) \
		&& echo ok > $@ || echo failed > $@
	@echo "small testbench build: $$(cat $@)"

$(SMALL)/tests.stamp: FORCE
	@rm -rf $(SMALL)/tests $@
	@mkdir -p $(SMALL)/tests
	@$(call cpu_format,small_gen_tests); { time { RPE_CONFIG=small $(PYTHON) dv/model/gen_tests.py --out $(SMALL)/tests \
		$(addprefix --test ,$(SMALL_TESTS)) > $(SMALL)/gen_tests.log 2>&1; }; } 2>> $(CPU_LOG) \
		|| { tail -20 $(SMALL)/gen_tests.log; echo "small stimulus FAILED"; exit 1; }
	@touch $@

$(addprefix $(RESULTS)/,$(addsuffix .log,$(SMALL_STAGE_TESTS))): $(RESULTS)/small_%.log: $(SMALL)/top/build.stamp \
		$(SMALL)/tests.stamp FORCE | $(RESULTS)
	@$(call record,small_$*,test "$$(cat $(SMALL)/top/build.stamp)" = ok \
			|| { tail -40 $(SMALL)/top/build.out; echo "BUILD-ERROR small testbench"; false; }; \
		test -f $(SMALL)/tests/$*.stim || { echo "missing stimulus $(SMALL)/tests/$*.stim"; false; }; \
		timeout $(TOP_TIMEOUT) $(SMALL_RUN) $* $(SIM_SEED) small_$* \
			|| { tail -40 $(SMALL)/top/logs/small_$*.log; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

# small 800GbE build, with its own testbench build and stimulus

X4S := $(BUILD)/x4s
X4S_STIM := $(sort $(foreach test,$(X4S_TESTS),$(or $(STIM_OF_$(test)),$(test))))
X4S_RUN := env RPE_CONFIG=small RPE_SEGMENTS=4 VERILATOR_JOBS=$(VERILATOR_JOBS) TB_BUILD=$(abspath $(X4S)/top) \
	STIM_DIR=$(abspath $(X4S)/tests) sh dv/tb/run_top.sh

$(X4S)/top/build.stamp: FORCE
	@mkdir -p $(X4S)/top
	@rm -f $@
	@set +e; $(call cpu_format,x4s_build); { time { ( set -e; $(call need,verilator); $(call need_file,dv/tb/run_top.sh); \
		timeout $(TOP_BUILD_TIMEOUT) $(X4S_RUN) build ) > $(X4S)/top/build.out 2>&1; }; } 2>> $(CPU_LOG) \
		&& echo ok > $@ || echo failed > $@
	@echo "small 800GbE testbench build: $$(cat $@)"

$(X4S)/tests.stamp: FORCE
	@rm -rf $(X4S)/tests $@
	@mkdir -p $(X4S)/tests
	@$(call cpu_format,x4s_gen_tests); { time { RPE_CONFIG=small RPE_SEGMENTS=4 $(PYTHON) dv/model/gen_tests.py \
		--out $(X4S)/tests $(addprefix --test ,$(X4S_STIM)) > $(X4S)/gen_tests.log 2>&1; }; } 2>> $(CPU_LOG) \
		|| { tail -20 $(X4S)/gen_tests.log; echo "small 800GbE stimulus FAILED"; exit 1; }
	@touch $@

$(addprefix $(RESULTS)/,$(addsuffix .log,$(X4S_STAGE_TESTS))): $(RESULTS)/x4s_%.log: $(X4S)/top/build.stamp \
		$(X4S)/tests.stamp FORCE | $(RESULTS)
	@$(call record,x4s_$*,test "$$(cat $(X4S)/top/build.stamp)" = ok \
			|| { tail -40 $(X4S)/top/build.out; echo "BUILD-ERROR small 800GbE testbench"; false; }; \
		test -f $(X4S)/tests/$(or $(STIM_OF_$*),$*).stim \
			|| { echo "missing stimulus $(X4S)/tests/$(or $(STIM_OF_$*),$*).stim"; false; }; \
		timeout $(TOP_TIMEOUT) $(X4S_RUN) $* $(SIM_SEED) x4s_$* \
			|| { tail -40 $(X4S)/top/logs/x4s_$*.log; false; })
	@grep -E '^\s*TEST ' $@ | tail -1 || echo "$(notdir $(basename $@)): no TEST line"

# full-size 800GbE build, outside CI because its testbench build takes more CPU time than CI has

X4 := $(BUILD)/x4
X4_STIM := $(sort $(foreach test,$(X4_TESTS),$(or $(STIM_OF_$(test)),$(test))))
X4_RUN := env RPE_SEGMENTS=4 VERILATOR_JOBS=$(TOP_VERILATOR_JOBS) TB_BUILD=$(abspath $(X4)/top) \
	STIM_DIR=$(abspath $(X4)/tests) sh dv/tb/run_top.sh

test-800g:
	@$(call need,verilator timeout $(PYTHON))
	@rm -rf $(X4)/tests $(X4)/top/logs
	@mkdir -p $(X4)/tests
	@RPE_SEGMENTS=4 $(PYTHON) dv/model/gen_tests.py --out $(X4)/tests $(addprefix --test ,$(X4_STIM)) \
		> $(X4)/gen_tests.log 2>&1 || { tail -20 $(X4)/gen_tests.log; echo "test-800g: stimulus FAILED"; exit 1; }
	@start=$$(date +%s); \
	timeout $(TOP_BUILD_TIMEOUT) $(X4_RUN) build > $(X4)/build.out 2>&1 \
		|| { tail -40 $(X4)/build.out; echo "test-800g: build FAILED"; exit 1; }; \
	echo "test-800g: testbench built in $$(( $$(date +%s) - start )) s"
	@status=0; \
	$(foreach test,$(X4_TESTS),log=$(X4)/top/logs/$(test).log; start=$$(date +%s); \
		if timeout $(TOP_TIMEOUT) $(X4_RUN) $(test) $(SIM_SEED) > /dev/null; then \
			echo "test-800g: $(test) PASS in $$(( $$(date +%s) - start )) s"; \
		elif [ -n "$(filter x4_$(test),$(KNOWN_FAILURES))" ]; then \
			tail -5 $$log; echo "test-800g: $(test) KNOWN-FAIL, listed in dv/known_failures.txt as x4_$(test)"; \
		else \
			tail -20 $$log; echo "test-800g: $(test) FAILED"; status=1; \
		fi; \
		grep -h -E '^(latency min|throughput|offered|packets in)' $$log | sed 's/^/test-800g: $(test): /' || true; ) \
	exit $$status

# proofs, every dv/formal/<proof>/<name>.sby and each of its tasks run from its own folder
# into build/formal, FORMAL_JOBS at a time

FORMAL_SBY := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_TIMEOUT ?= 900
FORMAL_MEMORY_KB ?= 6000000
FORMAL_JOBS ?= 2
FORMAL := $(BUILD)/formal

formal:
	@$(call need,sby yosys yosys-smtbmc yices-smt2 bitwuzla timeout)
	@test -n "$(FORMAL_SBY)" || { echo "error: no proofs under dv/formal"; exit 1; }
	@rm -rf $(FORMAL)/runs
	@mkdir -p $(FORMAL)/runs
	@begin=$$(date +%s); runs=; \
	for file in $(FORMAL_SBY); do \
		proof=$${file#dv/formal/}; proof=$${proof%.sby}; \
		tasks=$$(sby --dumptasks $$file); \
		if test -z "$$tasks"; then runs="$$runs $(FORMAL)/runs/$$proof.result"; fi; \
		for task in $$tasks; do runs="$$runs $(FORMAL)/runs/$$proof@$$task.result"; done; \
	done; \
	$(MAKE) --no-print-directory --output-sync=target -k -j $(FORMAL_JOBS) $$runs || true; \
	status=0; total=0; passed=0; \
	for run in $$runs; do \
		total=$$(( total + 1 )); \
		if grep -q '^PASS$$' $$run 2> /dev/null; then passed=$$(( passed + 1 )); else status=1; fi; \
	done; \
	echo "formal: $$passed of $$total runs passed in $$(( $$(date +%s) - begin )) s"; \
	exit $$status

# one run, named <proof>_<name> or <proof>_<name>_<task>
$(FORMAL)/runs/%.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@stem=$*; file=dv/formal/$${stem%@*}.sby; task=; \
	case "$$stem" in *@*) task=$${stem##*@};; esac; \
	name=$(subst /,_,$(subst @,_,$*)); \
	work=$(abspath $(FORMAL))/$$name; \
	start=$$(date +%s); \
	( cd $$(dirname $$file) && ulimit -v $(FORMAL_MEMORY_KB) \
		&& timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$(basename $$file) $$task ) > $(FORMAL)/$$name.log 2>&1 \
		|| true; \
	result=$$(grep -o -E 'DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)' $(FORMAL)/$$name.log | tail -1 | cut -c7- || true); \
	config=$$(sby --dumpcfg $$file $$task); \
	mode=$$(echo "$$config" | awk '$$1 == "mode" { print $$2; exit }'); \
	depth=$$(echo "$$config" | awk '$$1 == "depth" { print $$2; exit }'); \
	case "$$mode" in bmc) bound="bounded, depth $$depth";; prove) bound="unbounded, induction depth $$depth";; \
		cover) bound="cover, depth $$depth";; *) bound="$$mode";; esac; \
	seconds=$$(( $$(date +%s) - start )); \
	if test "$$result" = PASS; then \
		echo "formal: $$name PASS ($$bound, $$seconds s)"; \
	else \
		echo "formal: $$name FAILED ($${result:-no result}, $$bound, $$seconds s), see $(FORMAL)/$$name.log"; \
		grep -E 'Assert failed|summary|counterexample|error' $(FORMAL)/$$name.log | head -10 || true; \
	fi; \
	echo "$${result:-NONE}" > $@

# synthesis at the ASAP7 slow corner and timing at 384 MHz, each unit alone at
# full size and the top with its units as black boxes

SYNTH_UNITS ?= rpe_parse_stage rpe_xmatch rpe_tlv rpe_md_extract rpe_md_assemble rpe_toeplitz \
	rpe_lane_tail rpe_ingress rpe_egress rpe_cfg rpe_deep_capture rpe_pass_handover rpe_pass_merge \
	rpe_lane_delay rpe_top
SYNTH_TOP_BLACKBOXES := rpe_parse_stage rpe_xmatch rpe_md_extract rpe_md_assemble rpe_tlv \
	rpe_toeplitz
# the lane tail is timed around its extractor, assembler and hash, which run alone
# (SYNTH_TAIL_BLACKBOXES= synthesizes them together)
SYNTH_TAIL_BLACKBOXES ?= rpe_md_extract rpe_md_assemble rpe_toeplitz
# units whose resource sharing pass runs for over half an hour
SYNTH_NOSHARE ?= rpe_tlv
# defines of another build (RPE_CONFIG_800G), whose figures go to a folder of their own
# (build/synth-RPE_CONFIG_800G)
SYNTH_DEFINES ?=
SYNTH_DIR = $(BUILD)/synth$(subst $() ,,$(addprefix -,$(strip $(SYNTH_DEFINES))))

synth:
	@$(call need,yosys sta)
	@test -d "$${FLOW_HOME:-}/platforms/asap7" || { echo "error: FLOW_HOME holds no asap7 platform"; exit 1; }
	@SYNTH_BUILD=$(abspath $(SYNTH_DIR)) SYNTH_DEFINES="$(SYNTH_DEFINES)" \
		SYNTH_TOP_BLACKBOXES="$(SYNTH_TOP_BLACKBOXES)" SYNTH_TAIL_BLACKBOXES="$(SYNTH_TAIL_BLACKBOXES)" \
		SYNTH_NOSHARE="$(SYNTH_NOSHARE)" bash syn/run_synth.sh $(SYNTH_UNITS)

# layout on ASAP7 with OpenROAD-flow-scripts, each unit from syn/pnr/<unit>/config.mk
# into build/pnr/<unit> from a clean folder, then the figures of every unit

.PHONY: pnr gate-test

PNR_UNITS ?= rpe_xmatch rpe_ingress
PNR_CORES ?= 4
PNR := $(BUILD)/pnr

pnr:
	@$(call need,openroad yosys $(PYTHON))
	@test -f "$${FLOW_HOME:-}/Makefile" || { echo "error: FLOW_HOME holds no flow"; exit 1; }
	@mkdir -p $(PNR)
	@status=0; \
	for unit in $(PNR_UNITS); do \
		config=$(CURDIR)/syn/pnr/$$unit/config.mk; \
		test -f $$config || { echo "pnr: $$config missing"; status=1; continue; }; \
		rm -rf $(PNR)/$$unit; mkdir -p $(PNR)/$$unit; start=$$(date +%s); \
		if env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$$config \
			WORK_HOME=$(abspath $(PNR))/$$unit NUM_CORES=$(PNR_CORES) > $(PNR)/$$unit/flow.log 2>&1; then \
			echo "pnr: $$unit routed in $$(( $$(date +%s) - start )) s"; \
		else \
			tail -20 $(PNR)/$$unit/flow.log; echo "pnr: $$unit FAILED, see $(PNR)/$$unit/flow.log"; status=1; \
		fi; \
	done; \
	$(PYTHON) syn/pnr/pnr_report.py --build $(PNR) $(PNR_UNITS) || status=1; \
	exit $$status

# the routed rpe_xmatch (small) from unknown register values: in Icarus with the
# ASAP7 cell models for reset and known outputs, then the unit testbench in
# Verilator on the same netlist with the cells read from their Liberty

GATE := $(BUILD)/gate
GATE_NETLIST := $(PNR)/rpe_xmatch/results/asap7/rpe_xmatch/base/6_final.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group))

gate-test:
	@$(call need,iverilog vvp yosys verilator)
	@$(call need_file,$(GATE_NETLIST))
	@for file in $(GATE_CELLS) $(GATE_LIBS); do $(call need_file,$$file); done
	@rm -rf $(GATE)
	@mkdir -p $(GATE)
	@iverilog -g2012 -o $(GATE)/reset.vvp dv/gate/tb_xmatch_reset.sv \
		$(GATE_NETLIST) $(GATE_CELLS) > $(GATE)/reset_build.log 2>&1 \
		|| { tail -20 $(GATE)/reset_build.log; echo "gate-test: Icarus build FAILED"; exit 1; }
	@! grep -A1 'of module rpe_xmatch expects' $(GATE)/reset_build.log \
		|| { echo "gate-test: netlist ports differ from the testbench"; exit 1; }
	@timeout $(UNIT_TIMEOUT) vvp -n $(GATE)/reset.vvp > $(GATE)/reset.log 2>&1 || true
	@grep -q 'TEST gate_xmatch_reset PASS' $(GATE)/reset.log \
		|| { tail -20 $(GATE)/reset.log; echo "gate-test: reset FAILED"; exit 1; }
	@echo "gate-test: $$(grep 'unknown before reset' $(GATE)/reset.log), all known after reset"
	@TMPDIR=/tmp yosys -q -l $(GATE)/yosys.log \
		-p "$(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
			read_verilog $(GATE_NETLIST); hierarchy -check -top rpe_xmatch; flatten; \
			write_verilog -noattr $(GATE)/netlist_flat.v" > /dev/null 2>&1 \
		|| { tail -20 $(GATE)/yosys.log; echo "gate-test: netlist flattening FAILED"; exit 1; }
	@verilator --binary --timing -j $(VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
		--x-assign unique --x-initial unique +define+RPE_CONFIG_SMALL --top-module tb_xmatch \
		-Mdir $(GATE)/obj rtl/rpe_pkg.sv $(GATE)/netlist_flat.v dv/unit/xmatch/tb_xmatch.sv \
		> $(GATE)/unit_build.log 2>&1 \
		|| { tail -20 $(GATE)/unit_build.log; echo "gate-test: Verilator build FAILED"; exit 1; }
	@timeout $(UNIT_TIMEOUT) $(GATE)/obj/Vtb_xmatch $(SIM_ARGS) > $(GATE)/unit.log 2>&1 || true
	@grep -q 'TEST xmatch PASS' $(GATE)/unit.log \
		|| { tail -20 $(GATE)/unit.log; echo "gate-test: unit testbench FAILED"; exit 1; }
	@echo "gate-test: unit testbench on $(notdir $(GATE_NETLIST)), $$(head -1 $(GATE)/unit.log)"

# top-level tests on the ASAP7 macro path, with behavioural models of the macros
# MACRO_SEGMENTS=4 builds the 800GbE top (RPE_CONFIG_800G) into a folder of its own

MACRO_SEGMENTS ?= 2
MACRO := $(BUILD)/macro$(if $(filter 4,$(MACRO_SEGMENTS)),-800g)
MACRO_TEST_2 := five_tuple pass_ipv6_ext
MACRO_TEST_4 := five_tuple x4_pass_pairs
MACRO_TEST ?= $(MACRO_TEST_$(MACRO_SEGMENTS))
MACRO_MODELS := dv/models/asap7/fakeregfile_64x64.sv
# every RAM of the full-size top, each expected as macro columns and none left out
MACRO_RAMS_2 := u_ingress.u_fifo.u_ram u_ingress.g_deep[0].u_deep.u_ram_a u_ingress.g_deep[0].u_deep.u_ram_b \
	u_egress.u_line.g_bank[0].u_ram u_egress.u_line.g_bank[1].u_ram \
	u_egress.u_line.g_bank[0].u_sum_ram u_egress.u_line.g_bank[1].u_sum_ram \
	g_lane[0].u_lane_delay.g_section[0].g_ring.u_ram g_lane[1].u_lane_delay.g_section[0].g_ring.u_ram
MACRO_RAMS_4 := u_ingress.u_fifo.u_ram \
	u_ingress.g_deep[0].u_deep.u_ram_a u_ingress.g_deep[0].u_deep.u_ram_b \
	u_ingress.g_deep[1].u_deep.u_ram_a u_ingress.g_deep[1].u_deep.u_ram_b \
	u_egress.u_line.g_bank[0].u_ram u_egress.u_line.g_bank[1].u_ram \
	u_egress.u_line.g_bank[0].u_sum_ram u_egress.u_line.g_bank[1].u_sum_ram \
	g_lane[0].u_lane_delay.g_section[0].g_ring.u_ram g_lane[1].u_lane_delay.g_section[0].g_ring.u_ram \
	g_lane[2].u_lane_delay.g_section[0].g_ring.u_ram g_lane[3].u_lane_delay.g_section[0].g_ring.u_ram
MACRO_RAMS := $(MACRO_RAMS_$(MACRO_SEGMENTS))
MACRO_RUN := env RPE_SEGMENTS=$(MACRO_SEGMENTS) TB_BUILD=$(abspath $(MACRO)) STIM_DIR=$(abspath $(MACRO)/tests) \
	VERILATOR_JOBS=$(TOP_VERILATOR_JOBS) RTL_F=$(abspath $(MACRO)/files.f) sh dv/tb/run_top.sh

macro-test:
	@$(call need,verilator $(PYTHON))
	@test -n "$(MACRO_RAMS)" || { echo "macro-test: MACRO_SEGMENTS must be 2 or 4"; exit 1; }
	@rm -rf $(MACRO)
	@mkdir -p $(MACRO)
	@{ echo +define+RPE_ASAP7_MACROS; \
	   for file in $(MACRO_MODELS); do echo $(CURDIR)/$$file; done; \
	   grep -h -v -e '^\s*$$' -e '^\s*#' -e '^\s*//' $(RTL_F) $(CHECKERS_F) | sed 's|^|$(CURDIR)/|'; \
	 } > $(MACRO)/files.f
	@RPE_SEGMENTS=$(MACRO_SEGMENTS) $(PYTHON) dv/model/gen_tests.py --out $(MACRO)/tests \
		$(addprefix --test ,$(MACRO_TEST)) > $(MACRO)/gen_tests.log 2>&1 \
		|| { tail -20 $(MACRO)/gen_tests.log; echo "macro-test: stimulus FAILED"; exit 1; }
	@for test in $(MACRO_TEST); do \
		test -f $(MACRO)/tests/$$test.stim || { echo "macro-test: no stimulus for $$test"; exit 1; }; \
	done
	@start=$$(date +%s); \
	timeout $(TOP_BUILD_TIMEOUT) $(MACRO_RUN) build > $(MACRO)/build.out 2>&1 \
		|| { tail -40 $(MACRO)/build.out; echo "macro-test: build FAILED"; exit 1; }; \
	echo "macro-test: testbench built in $$(( $$(date +%s) - start )) s"
	@set -f; sh dv/tb/macro_rams.sh $(MACRO)/obj $(MACRO_RAMS)
	@status=0; \
	for test in $(MACRO_TEST); do \
		if timeout $(TOP_TIMEOUT) $(MACRO_RUN) $$test $(SIM_SEED) > /dev/null; then \
			echo "macro-test: $$test PASS, $$(grep -h -e '^latency' $(MACRO)/logs/$$test.log | tail -2 | paste -sd ' ')," \
				"$$(grep -h -e '^packets in' $(MACRO)/logs/$$test.log | tail -1)"; \
		else \
			tail -40 $(MACRO)/logs/$$test.log; echo "macro-test: $$test FAILED"; status=1; \
		fi; \
	done; \
	exit $$status

# mutants, all switched into one copy under build/mutants/tree

mutants:
	bash dv/mutants/run_mutants.sh

draw-mutants:
	$(PYTHON) dv/mutants/draw_mutants.py --count $(or $(COUNT),30)

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/mutants $(BUILD)/results $(BUILD)/unit $(BUILD)/top $(BUILD)/sw \
		$(BUILD)/small $(BUILD)/x4s $(BUILD)/x4 $(BUILD)/formal $(BUILD)/synth $(BUILD)/synth-* $(BUILD)/macro $(BUILD)/macro-800g

FORCE:

# coverage
# one top-level build with line, branch, cover point and covergroup counters runs
# every top-level test two at a time, then each unit testbench is rebuilt likewise
# and run alone, and the merged data is reported for rtl/ without the bound checkers

.PHONY: coverage coverage-800g

COV_TARGET ?= 90
COV_UNIT_TARGET ?= 80
COV_VERILATOR_JOBS ?= 2
COV_PARALLEL ?= 2
COV_UNIT_PARALLEL ?= 1
COV_BUILD_TIMEOUT ?= 7200
COV_RUN_TIMEOUT ?= 3600

# COVERAGE_SEGMENTS=4 measures the small 800GbE build instead, over the x4s tests
# and the four-segment unit testbenches, and reports only the files that build changed
COVERAGE_SEGMENTS ?= 2
COV_800G_FILES ?= rtl/rpe_cfg.sv rtl/rpe_csum_check.sv rtl/rpe_deep_capture.sv rtl/rpe_delay_line.sv \
	rtl/rpe_egress.sv rtl/rpe_epoch_ctrl.sv rtl/rpe_head_capture.sv rtl/rpe_ingress.sv \
	rtl/rpe_match_bank.sv rtl/rpe_par_capture.sv rtl/rpe_pkg.sv rtl/rpe_rx_normalise.sv \
	rtl/rpe_skid_fifo.sv rtl/rpe_stats.sv rtl/rpe_top.sv rtl/rpe_xmatch.sv
ifeq ($(COVERAGE_SEGMENTS),4)
COV := $(BUILD)/cov_x4s
COV_TESTS := $(X4S_TESTS)
COV_KNOWN_NAMES := $(patsubst x4s_%,%,$(filter x4s_%,$(KNOWN_FAILURES)))
COV_UNITS ?= $(filter %_800g,$(UNITS))
COV_DEFINES := +define+RPE_CONFIG_SMALL +define+RPE_CONFIG_800G
COV_GEN := RPE_CONFIG=small RPE_SEGMENTS=4 $(PYTHON) dv/model/gen_tests.py $(addprefix --test ,$(X4S_STIM))
COV_REPORT_ARGS := --build 800g --list-missed --covers-reported-only --files $(COV_800G_FILES)
else ifeq ($(COVERAGE_SEGMENTS),2)
COV := $(BUILD)/cov
COV_TESTS := $(TOP_TESTS)
COV_KNOWN_NAMES := $(KNOWN_FAILURES)
COV_UNITS ?= $(UNITS)
COV_DEFINES :=
COV_GEN := $(PYTHON) dv/model/gen_tests.py
COV_REPORT_ARGS :=
else
$(error COVERAGE_SEGMENTS must be 2 or 4)
endif
# a test listed in dv/known_failures.txt fails by design of its check, so it writes no data
COV_KNOWN := $(filter $(COV_KNOWN_NAMES),$(COV_TESTS))
COV_TESTS := $(filter-out $(COV_KNOWN),$(COV_TESTS))
COV_TOP_DATA := $(addprefix $(COV)/data/,$(addsuffix .dat,$(COV_TESTS)))
COV_UNIT_DATA := $(addprefix $(COV)/data/unit_,$(addsuffix .dat,$(COV_UNITS)))
COV_DATA := $(COV_TOP_DATA) $(COV_UNIT_DATA)
COV_FLAGS := --coverage-line --coverage-user

# unit testbenches that read generated vectors
COV_VECTORS_parse_stage := dv/unit/parse_stage/stage_model.py
COV_VECTORS_digest := dv/unit/digest/digest_vectors.py

coverage:
	@$(call need,verilator verilator_coverage timeout $(PYTHON))
	@$(call need_file,dv/coverage/coverage_report.py)
	@$(call need_file,dv/coverage/exclusions.txt)
	@rm -rf $(COV)/data $(COV)/logs $(COV)/annotated $(COV)/tests $(COV)/merged.dat $(COV)/rtl.dat
	@mkdir -p $(COV)/data $(COV)/logs
	@$(COV_GEN) --out $(COV)/tests > $(COV)/logs/gen_tests.log 2>&1 \
		|| { tail -20 $(COV)/logs/gen_tests.log; echo "coverage: stimulus generation failed"; exit 1; }
	@$(if $(COV_KNOWN),echo "coverage: left out, listed in dv/known_failures.txt: $(COV_KNOWN)")
	@echo "coverage: building the top-level testbench"
	@for list in $(RTL_F) $(CHECKERS_F); do \
		sed -e '/^[[:space:]]*#/d' -e '/^[[:space:]]*$$/d' -e "s|^rtl/|$(CURDIR)/rtl/|" $$list; \
	done > $(COV)/rtl.f.new
	@sed -e "s|^dv/|$(CURDIR)/dv/|" dv/tb/tb.f > $(COV)/tb.f.new
	@for list in rtl tb; do cmp -s $(COV)/$$list.f.new $(COV)/$$list.f && rm $(COV)/$$list.f.new \
		|| mv $(COV)/$$list.f.new $(COV)/$$list.f; done
	@start=$$(date +%s); \
	timeout $(COV_BUILD_TIMEOUT) verilator --binary -j $(COV_VERILATOR_JOBS) --top-module tb_top $(COV_DEFINES) \
		--x-assign unique --x-initial unique --assert \
		-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD $(COV_FLAGS) -CFLAGS -O1 \
		-Mdir $(COV)/obj -o tb_top $(CURDIR)/dv/tb/tb_build.vlt -f $(COV)/rtl.f -f $(COV)/tb.f > $(COV)/build.log 2>&1 \
		|| { tail -40 $(COV)/build.log; echo "coverage: top-level build failed"; exit 1; }; \
	echo "coverage: built in $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory -k -j $(COV_PARALLEL) $(COV_TOP_DATA) || true
	@$(MAKE) --no-print-directory -k -j $(COV_UNIT_PARALLEL) $(COV_UNIT_DATA) || true
	@# figures come from the runs that passed, and a failed run still fails the target
	@missing=; present=; \
	for data in $(COV_DATA); do if test -s $$data; then present="$$present $$data"; \
		else missing="$$missing $$(basename $$data .dat)"; fi; done; \
	test -n "$$present" || { echo "coverage: no run wrote its data"; exit 1; }; \
	verilator_coverage --write $(COV)/merged.dat $$present > $(COV)/logs/merge.log 2>&1 \
		|| { cat $(COV)/logs/merge.log; echo "coverage: merge failed"; exit 1; }; \
	status=0; \
	$(PYTHON) dv/coverage/coverage_report.py --data $(COV)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --out $(COV) --target $(COV_TARGET) \
		--unit-target $(COV_UNIT_TARGET) $(COV_REPORT_ARGS) || status=$$?; \
	if test -n "$$missing"; then \
		echo "coverage: FAILED, no data from$$missing, so the figures above leave those runs out"; status=1; fi; \
	exit $$status

coverage-800g:
	@$(MAKE) --no-print-directory coverage COVERAGE_SEGMENTS=4

# a passing run leaves through $$finish (+finish), which writes the data file
$(COV_TOP_DATA): $(COV)/data/%.dat: FORCE
	@rm -f $@
	@mkdir -p $(COV)/data $(COV)/logs
	@set +e; timeout $(COV_RUN_TIMEOUT) $(COV)/obj/tb_top +test=$(or $(TEST_OF_$*),$*) \
		+stimdir=$(abspath $(COV)/tests) $(call seed_args,$(or $(SEED_OF_$*),$(SIM_SEED))) \
		+finish +verilator+coverage+file+$@ > $(COV)/logs/$*.log 2>&1; \
	status=$$?; set -e; \
	result=$$(grep -E '^TEST ' $(COV)/logs/$*.log | tail -1); \
	if [ $$status -ne 0 ] || [ "$$result" != "TEST $(or $(TEST_OF_$*),$*) PASS" ]; then \
		tail -20 $(COV)/logs/$*.log; rm -f $@; echo "coverage: $* FAILED, exit $$status"; exit 1; fi; \
	test -s $@ || { echo "coverage: $* wrote no $@"; exit 1; }; \
	echo "coverage: $* pass"

$(COV)/data/unit_%.dat: FORCE
	@rm -rf $@ $(COV)/unit/$*/vectors
	@mkdir -p $(COV)/unit/$* $(COV)/data $(COV)/logs
	@dir=dv/unit/$*; \
	test -f $$dir/files.f && test -f $$dir/tb_$*.sv \
		|| { echo "coverage: missing $$dir/files.f or $$dir/tb_$*.sv"; exit 1; }; \
	first=$$(grep -v -e '^\s*$$' -e '^\s*//' -e '^\s*[-+]' $$dir/files.f | head -1); \
	list="-F $$dir/files.f"; test -f "$$first" && list="-f $$dir/files.f"; \
	extra=$$dir/tb_$*.sv; grep -q "tb_$*\.sv" $$dir/files.f && extra=; \
	vectors=; \
	if [ -n "$(COV_VECTORS_$*)" ]; then \
		$(PYTHON) $(COV_VECTORS_$*) --out $(COV)/unit/$*/vectors > $(COV)/logs/unit_$*.vectors.log 2>&1 \
			|| { tail -20 $(COV)/logs/unit_$*.vectors.log; echo "coverage: unit_$* vectors failed"; exit 1; }; \
		vectors=+vectors=$(COV)/unit/$*/vectors; \
	fi; \
	timeout $(COV_BUILD_TIMEOUT) verilator --binary --assert --timing -Wno-fatal \
		--x-assign unique --x-initial unique -j $(COV_VERILATOR_JOBS) $(COV_FLAGS) \
		--top-module tb_$* -Mdir $(COV)/unit/$*/obj $$list $$extra > $(COV)/unit/$*/build.log 2>&1 \
		|| { tail -30 $(COV)/unit/$*/build.log; echo "coverage: unit_$* build failed"; exit 1; }; \
	set +e; timeout $(COV_RUN_TIMEOUT) $(COV)/unit/$*/obj/Vtb_$* $$vectors $(SIM_ARGS) \
		+verilator+coverage+file+$@ > $(COV)/logs/unit_$*.log 2>&1; \
	status=$$?; set -e; \
	if [ $$status -ne 0 ] || ! grep -q -E '^\s*TEST \S+ PASS' $(COV)/logs/unit_$*.log \
		|| grep -q -E '^\s*TEST \S+ FAIL' $(COV)/logs/unit_$*.log; then \
		tail -20 $(COV)/logs/unit_$*.log; rm -f $@; echo "coverage: unit_$* FAILED, exit $$status"; exit 1; fi; \
	test -s $@ || { echo "coverage: unit_$* wrote no $@"; exit 1; }; \
	echo "coverage: unit_$* pass"

# regression over seeds
# Every randomized test runs once per seed of SEEDS into build/regress/seed_<n>, with
# the stimulus drawn for that seed. Those of the small 800GbE build run there as
# x4s_<test> on stimulus of their own. The top-level testbenches of both builds and
# every unit testbench are built by the commands of the test stage into the same
# folders, so a testbench that make test has just built is reused as it stands. Do
# not run it beside make test, but run make test TEST_SEEDS="..." to have both in
# one make.

.PHONY: regress regress-summary

REGRESS := $(BUILD)/regress
SEEDS ?= 1 2 3
REGRESS_TOP ?= random throughput linerate overflow hold commit_offsets stats tlv_options tlv_errors random_pass \
	random_valid
REGRESS_TOP_FIRST ?= throughput random linerate random_pass random_valid overflow
REGRESS_X4S ?= random random_pass overflow hold x4_hold commit_offsets stats x4_pass_pairs throughput linerate
REGRESS_X4S_FIRST ?= throughput linerate x4_pass_pairs random_pass random
REGRESS_UNITS ?= $(UNITS)
REGRESS_STIM := $(sort $(foreach test,$(REGRESS_TOP),$(or $(STIM_OF_$(test)),$(test))))
REGRESS_X4S_STIM := $(sort $(foreach test,$(REGRESS_X4S),$(or $(STIM_OF_$(test)),$(test))))
REGRESS_RUNS := $(REGRESS_TOP) $(addprefix x4s_,$(REGRESS_X4S)) $(addprefix unit_,$(REGRESS_UNITS))
REGRESS_UNIT_STAMPS := $(foreach unit,$(REGRESS_UNITS),$(REGRESS)/unit/$(unit)/build.stamp)
REGRESS_STIM_STAMPS := $(foreach seed,$(SEEDS),$(REGRESS)/seed_$(seed)/tests.stamp)
REGRESS_X4S_STIM_STAMPS := $(foreach seed,$(SEEDS),$(REGRESS)/seed_$(seed)/x4s_tests.stamp)
REGRESS_LOGS := $(foreach seed,$(SEEDS),$(addprefix $(REGRESS)/seed_$(seed)/,$(addsuffix .log,$(REGRESS_RUNS))))

regress:
	@$(call need,verilator timeout $(PYTHON))
	@rm -rf $(REGRESS)/seed_* $(REGRESS)/unit
	@mkdir -p $(REGRESS)
ifneq ($(REGRESS_TOP),)
	@$(MAKE) --no-print-directory $(BUILD)/top/build.stamp
	@test "$$(cat $(BUILD)/top/build.stamp)" = ok \
		|| { tail -40 $(BUILD)/top/build.out; echo "regress: top-level testbench build failed"; exit 1; }
endif
ifneq ($(REGRESS_X4S),)
	@$(MAKE) --no-print-directory $(X4S)/top/build.stamp
	@test "$$(cat $(X4S)/top/build.stamp)" = ok \
		|| { tail -40 $(X4S)/top/build.out; echo "regress: small 800GbE testbench build failed"; exit 1; }
endif
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(REGRESS_LOGS) || true
	@$(MAKE) --no-print-directory regress-summary

regress-summary:
	@$(PYTHON) dv/summarize.py --results $(REGRESS) --known dv/known_failures.txt \
		$(foreach seed,$(SEEDS),$(addprefix seed_$(seed)/,$(REGRESS_RUNS)))

# in the make of the test stage a unit is built again only once its test has run
ifneq ($(TEST_SEEDS),)
$(REGRESS_UNIT_STAMPS): $(REGRESS)/unit/%/build.stamp: $(RESULTS)/unit_%.log
endif

$(REGRESS_STIM_STAMPS): $(REGRESS)/seed_%/tests.stamp:
	@rm -rf $(@D)/tests $@
	@mkdir -p $(@D)/tests
	@$(call cpu_format,seed_$*/gen_tests); { time { $(PYTHON) dv/model/gen_tests.py --seed $* --out $(@D)/tests \
		$(addprefix --test ,$(REGRESS_STIM)) > $(@D)/gen_tests.log 2>&1; }; } 2>> $(CPU_LOG) \
		|| { tail -20 $(@D)/gen_tests.log; echo "regress: seed $* stimulus failed"; exit 1; }
	@touch $@

$(REGRESS_X4S_STIM_STAMPS): $(REGRESS)/seed_%/x4s_tests.stamp:
	@rm -rf $(@D)/x4s_tests $@
	@mkdir -p $(@D)/x4s_tests
	@$(call cpu_format,seed_$*/x4s_gen_tests); { time { RPE_CONFIG=small RPE_SEGMENTS=4 $(PYTHON) dv/model/gen_tests.py \
		--seed $* --out $(@D)/x4s_tests $(addprefix --test ,$(REGRESS_X4S_STIM)) > $(@D)/x4s_gen_tests.log 2>&1; }; } \
		2>> $(CPU_LOG) || { tail -20 $(@D)/x4s_gen_tests.log; echo "regress: seed $* small 800GbE stimulus failed"; exit 1; }
	@touch $@

# Verilator skips a build whose sources and flags are those of its last one
$(REGRESS_UNIT_STAMPS): $(REGRESS)/unit/%/build.stamp: FORCE
	@rm -f $@
	@mkdir -p $(@D) $(BUILD)/unit/$*
	@set +e; ( set -e; \
		if test -f dv/unit/$*/Makefile; then \
			timeout $(UNIT_TIMEOUT) $(MAKE) --no-print-directory -C dv/unit/$* build \
				BUILD=$(abspath $(BUILD)/unit/$*) VERILATOR_OPT="$(call unit_opt,$*)" > $(@D)/build.log 2>&1 \
				|| { tail -30 $(@D)/build.log; echo "BUILD-ERROR unit $*"; false; }; \
		else \
			$(call unit_build,$*,$(@D)/build.log); \
		fi ); \
	status=$$?; set -e; \
	if test $$status -ne 0; then echo "regress: unit_$* build failed"; exit 1; fi
	@touch $@

# one run, $(1) the seed and $(2) the test, into a log that ends with its exit status, on
# the testbench in folder $(3) and the stimulus in $(@D)/$(4), under the name $(5)
regress_top = set +e; $(call cpu_format,seed_$(1)/$(5)); { time { ( set -e; \
		test "$$(cat $(3)/build.stamp 2> /dev/null)" = ok || { echo "BUILD-ERROR testbench $(3)"; false; }; \
		test -f $(@D)/$(4)/$(or $(STIM_OF_$(2)),$(2)).stim || { echo "missing stimulus"; false; }; \
		timeout $(TOP_TIMEOUT) $(3)/obj/tb_top +test=$(2) +stimdir=$(abspath $(@D)/$(4)) \
			$(call seed_args,$(1)) ) > $@ 2>&1; }; } 2>> $(CPU_LOG); \
	echo "EXIT $$?" >> $@; echo "seed $(1) $(5): $$(grep -E '^TEST ' $@ | tail -1)"

# a unit with its own Makefile runs through its sim target, as make test runs it
regress_unit = set +e; $(call cpu_format,seed_$(1)/unit_$(2)); { time { ( set -e; \
		if test -f dv/unit/$(2)/Makefile; then \
			timeout $(UNIT_TIMEOUT) $(MAKE) --no-print-directory -C dv/unit/$(2) sim SIM_SEED=$(1) \
				BUILD=$(abspath $(BUILD)/unit/$(2)) VECTORS=$(abspath $(@D)/vectors_$(2)); \
		else \
			timeout $(UNIT_TIMEOUT) $(BUILD)/unit/$(2)/obj/Vtb_$(2) $(call seed_args,$(1)); \
		fi ) > $@ 2>&1; }; } 2>> $(CPU_LOG); \
	echo "EXIT $$?" >> $@; echo "seed $(1) unit_$(2): $$(grep -E '^\s*TEST ' $@ | tail -1 | sed 's/^ *//')"

define regress_seed
$(REGRESS)/seed_$(1)/%.log: $(REGRESS)/seed_$(1)/tests.stamp $(if $(TEST_SEEDS),$(BUILD)/top/build.stamp)
	@$$(call regress_top,$(1),$$*,$(BUILD)/top,tests,$$*)

# the shorter stem puts these runs here and not under the rule above
$(REGRESS)/seed_$(1)/x4s_%.log: $(REGRESS)/seed_$(1)/x4s_tests.stamp $(if $(TEST_SEEDS),$(X4S)/top/build.stamp)
	@$$(call regress_top,$(1),$$*,$(X4S)/top,x4s_tests,x4s_$$*)

$(REGRESS)/seed_$(1)/unit_%.log: $(REGRESS)/unit/%/build.stamp
	@mkdir -p $$(@D)
	@$$(call regress_unit,$(1),$$*)
endef

$(foreach seed,$(SEEDS),$(eval $(call regress_seed,$(seed))))
