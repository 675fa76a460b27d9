# Ferrite-LSC build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-print-directory

# Blocks. Every check below runs once for each block, and BLOCK names one
# block to run alone. The decoder is not yet among the blocks of coverage,
# whose cover points it does not all reach, or of the proofs.
BLOCKS := ctl dec
# The system test joins the two blocks and has tests of its own only
TEST_BLOCKS := ctl dec sys
COVERAGE_BLOCKS := ctl
FORMAL_BLOCKS := ctl
MUTANT_BLOCKS := ctl dec
BLOCK ?= ctl
RESET_PORT := rst_n

ifeq ($(BLOCK),dec)
# Decoder design and testbench
TOP := lsc_dec_top
RTL_LIST := rtl/lsc_dec.f
# Simulation models of the SRAM macros, read by lint and simulation only
MODEL_LISTS := rtl/lsc_dec_sram_models.f
CHECKER_LIST := rtl/lsc_dec_checkers.f
TB_LIST := dv/lsc_dec_tb.f
TB_TOP := lsc_dec_tb
TB_C_SOURCES :=
TB_DEFINES :=
TEST_LIST := dv/dec/tests/tests.list
KNOWN_ISSUES := dv/dec/tests/known_issues.list
VERILATOR_WAIVERS := rtl/lint/lsc_dec.vlt
SLANG_WAIVERS := rtl/lint/slang_dec.f
BLOCK_BUILD := /dec
else ifeq ($(BLOCK),sys)
# Controller and decoder together. The testbench's file list reads both
# blocks' design, model and checker lists itself.
TOP := lsc_dec_top
RTL_LIST :=
MODEL_LISTS :=
CHECKER_LIST :=
TB_LIST := dv/lsc_sys_tb.f
TB_TOP := lsc_sys_tb
TB_C_SOURCES :=
TB_DEFINES :=
TEST_LIST := dv/sys/tests/tests.list
KNOWN_ISSUES := dv/sys/tests/known_issues.list
VERILATOR_WAIVERS := rtl/lint/lsc_dec.vlt
SLANG_WAIVERS := rtl/lint/slang_dec.f
BLOCK_BUILD := /sys
else ifeq ($(BLOCK),ctl)
# Controller design and testbench
TOP := lsc_top
RTL_LIST := rtl/lsc.f
MODEL_LISTS :=
CHECKER_LIST := rtl/checkers.f
TB_LIST := dv/tb.f
TB_TOP := tb
# The register header check reads sw/lsc_regs.h through this C file
TB_C_SOURCES := dv/tests/regs_header.c
TB_DEFINES := +define+REGS_HEADER_C
TEST_LIST := dv/tests/tests.list
KNOWN_ISSUES := dv/tests/known_issues.list
VERILATOR_WAIVERS := rtl/lint/lsc.vlt
SLANG_WAIVERS := rtl/lint/slang.f
BLOCK_BUILD :=
else
$(error BLOCK must be one of $(BLOCKS))
endif
LINT_LISTS = $(MODEL_LISTS) $(RTL_LIST)
MODEL_FILES = $(if $(MODEL_LISTS),$(shell sed -e 's://.*::' $(MODEL_LISTS)))
SIM_LISTS = $(MODEL_LISTS) $(RTL_LIST) $(CHECKER_LIST) $(TB_LIST)

# Build settings
BUILD := build$(BLOCK_BUILD)
ifndef JOBS
JOBS := $(shell nproc)
endif
TEST_TIMEOUT ?= 2400

# Reference flow
PDK_ROOT ?= /opt/pdk
SG13G2_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB = $(SG13G2_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
# Liberty views of the SRAM macros that the block's models stand for
SG13G2_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(filter RM_IHPSG13_%,$(notdir $(basename $(MODEL_FILES))))
MACRO_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SG13G2_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
TECH_LEF = $(SG13G2_CELLS)/lef/sg13g2_tech.lef
SDC := syn/$(TOP).sdc
# Read by synthesis alone, after the SDC, to aim for the layout's setup margin
SYNTH_MARGIN_SDC := syn/$(TOP)_margin.sdc
# Keep synthesis off the cells that the stock IHP platform of the layout flow
# refuses, so that the router never meets them.
DONT_USE_CELLS := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

include tools/tools.mk

# Verilator testbench build. One build with coverage counters serves make test
# and make coverage. Each file is compiled alone and without optimization,
# because the optimized build of the testbench took far longer to compile than
# its tests take to run.
VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_BIN := $(VERILATOR_DIR)/obj/V$(TB_TOP)
# Each block's coverage exclusions, and its instances in the testbench whose
# cover points count together
ifeq ($(BLOCK),dec)
COVERAGE_EXCLUSIONS := scripts/coverage/dec_exclusions.vlt
COVERAGE_SCOPES := lsc_dec_tb.dut
else
COVERAGE_EXCLUSIONS := scripts/coverage/exclusions.vlt
COVERAGE_SCOPES := tb.dut_a tb.dut_b
endif
VERILATOR_FLAGS := --binary --assert --timing --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -j $(JOBS) \
	--coverage-line --coverage-user $(COVERAGE_EXCLUSIONS) --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
VERILATOR_ERROR_PATTERN := %(Error|Fatal)

# Test runs, one per test, seed and simulator. Verilator comes first, so that
# its long build starts at once and the simulator's runs fill the other jobs.
# The system test feeds no coverage figure, so it runs in the simulator alone
ifeq ($(BLOCK),sys)
SIMULATORS := sim
else
SIMULATORS := verilator sim
endif
TEST_RUNS := $(shell awk '{ sub(/\#.*/, "") } NF == 2 { print $$1 "." $$2 }' \
	$(TEST_LIST) 2> /dev/null)
# Tests that run in the simulator alone. Each simulates over a million cycles
# or 65,000 record timeouts, which take the unoptimized Verilator build over
# 15 minutes, and the lines that they reach are reached by shorter tests too.
ifeq ($(BLOCK),ctl)
SIMULATOR_ONLY_TESTS := event_overflow_limit record_timeout_saturation
endif
VERILATOR_RUNS = $(filter-out $(addsuffix .%,$(SIMULATOR_ONLY_TESTS)),$(TEST_RUNS))
runs_of = $(if $(filter verilator,$(1)),$(VERILATOR_RUNS),$(TEST_RUNS))
RESULTS := $(foreach simulator,$(SIMULATORS), \
	$(patsubst %,$(BUILD)/$(simulator)/runs/%.result,$(call runs_of,$(simulator))))
run_name = $(basename $(1))
run_seed = $(patsubst .%,%,$(suffix $(1)))
sim_command = $(call sim_run,$(call run_seed,$*)) \
	+test=$(call run_name,$*) +seed=$(call run_seed,$*)
verilator_command = $(VERILATOR_BIN) +test=$(call run_name,$*) +seed=$(call run_seed,$*) \
	+verilator+seed+$(call run_seed,$*) +verilator+rand+reset+2 \
	+verilator+coverage+file+$(@:.result=.dat) +coverage_instances=$(@:.result=.instances.dat)

# Leave files taken from elsewhere as they came
FORMAT_FILES = $(shell find rtl dv -path dv/tests/fixtures -prune -o \
	\( -name '*.sv' -o -name '*.svh' \) -print 2> /dev/null | sort)

need = for tool in $(1); do \
	command -v $$tool > /dev/null || { echo "$@: $$tool is not on PATH" >&2; exit 1; }; \
	done

.PHONY: all lint elab test test-inputs test-runs format format-check synth clean FORCE

all: lint elab test

# Run one check for each block, every block even after one has failed. A
# BLOCK given on the command line runs that block alone.
pick_blocks = $(if $(filter command line,$(origin BLOCK)),$(BLOCK),$(1))
define for_blocks
	@status=0; failed=""; \
	for block in $(2); do \
		echo "$(1): block $$block"; \
		$(MAKE) BLOCK=$$block block-$(1) || { status=1; failed="$$failed $$block"; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "$(1): FAILED for$$failed"; fi; \
	exit $$status
endef

.PHONY: block-lint block-elab block-test block-coverage block-mutants block-formal block-synth

lint:
	$(call for_blocks,lint,$(call pick_blocks,$(BLOCKS)))

elab:
	$(call for_blocks,elab,$(call pick_blocks,$(BLOCKS)))

test:
	$(call for_blocks,test,$(call pick_blocks,$(TEST_BLOCKS)))

coverage:
	$(call for_blocks,coverage,$(call pick_blocks,$(COVERAGE_BLOCKS)))

formal:
	$(call for_blocks,formal,$(call pick_blocks,$(FORMAL_BLOCKS)))

mutants:
	$(call for_blocks,mutants,$(call pick_blocks,$(MUTANT_BLOCKS)))

synth:
	$(call for_blocks,synth,$(call pick_blocks,$(BLOCKS)))

# Lint

block-lint:
	@$(call need,verilator slang)
	@awk 'FNR == 1 { previous = "" } \
		/^[[:space:]]*(lint_off|-W)/ && !/\/\// && previous !~ /^[[:space:]]*\/\// { \
			print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } \
		{ previous = $$0 } \
		END { exit bad }' $(VERILATOR_WAIVERS) $(SLANG_WAIVERS)
	@status=0; \
	echo "lint: Verilator -Wall on $(RTL_LIST), top $(TOP)"; \
	verilator --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS) $(addprefix -f ,$(LINT_LISTS)) \
		|| status=1; \
	echo "lint: slang on $(RTL_LIST), top $(TOP)"; \
	slang --top $(TOP) -Wextra -Werror -f $(SLANG_WAIVERS) $(addprefix -f ,$(LINT_LISTS)) || status=1; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: clean"

# Structural check

block-elab:
	@$(call need,$(ELAB_TOOL))
	@mkdir -p $(BUILD)/elab
	@echo "elab: checking $(TOP) for latches, loops, undriven and multiply driven nets"
	@$(ELAB_CHECK) 2>&1 | tee $(BUILD)/elab/elab.log \
		|| { echo "elab: FAILED, see $(BUILD)/elab/elab.log"; exit 1; }
	@echo "elab: clean"

# Tests

# Run every test in both simulators, then count. A run that leaves no result
# counts as failed, so an interrupted run can never pass.
block-test: test-inputs
	@rm -rf $(BUILD)/sim/runs $(VERILATOR_DIR)/runs
	@echo "test: $(words $(TEST_RUNS)) tests in the simulator and $(words $(VERILATOR_RUNS)) in Verilator$(if \
		$(findstring jobserver,$(MAKEFLAGS)),,, $(JOBS) at a time)"
	@status=0; \
	$(MAKE) -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) test-runs || status=$$?; \
	bash -c "$$TEST_SUMMARY" || status=1; \
	exit $$status

test-inputs:
	@$(call need,$(SIM_TOOL) verilator timeout)
	@missing=0; \
	for file in $(SIM_LISTS) $(TEST_LIST); do \
		if [ ! -f $$file ]; then echo "test: $$file is missing, so no test can run"; missing=1; fi; \
	done; \
	exit $$missing
	@awk '{ sub(/#.*/, "") } NF == 0 { next } \
		NF != 2 || $$1 !~ /^[A-Za-z][A-Za-z0-9_]*$$/ || $$2 !~ /^[1-9][0-9]*$$/ { \
			print FILENAME ":" FNR ": expected a test name and a seed of 1 or more"; bad = 1; next } \
		seen[$$1 " " $$2]++ { print FILENAME ":" FNR ": " $$1 " seed " $$2 " is listed twice"; bad = 1 } \
		{ count++ } \
		END { if (!bad && !count) { print FILENAME ": no test is listed"; bad = 1 } exit bad }' \
		$(TEST_LIST)
	@if [ -f $(KNOWN_ISSUES) ]; then \
		awk '/^[[:space:]]*(#|$$)/ { next } NF < 2 { \
			print FILENAME ":" FNR ": a known issue needs a reason after its name"; bad = 1 } \
			END { exit bad }' $(KNOWN_ISSUES); \
	fi

test-runs: $(RESULTS)

# Judge one run. It passes when the simulator exits 0 within TEST_TIMEOUT,
# prints no error, and the testbench prints a line starting with PASS and none
# starting with FAIL.
define run_test
	@mkdir -p $(@D)
	@log=$(@:.result=.log); name=$(call run_name,$*); seed=$(call run_seed,$*); \
	start=$$(date +%s); status=0; \
	timeout --kill-after=30 $(TEST_TIMEOUT) $(2) > $$log 2>&1 < /dev/null || status=$$?; \
	error=$$(grep -Em 1 '$(3)' $$log || true); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then why="timed out after $(TEST_TIMEOUT) s"; \
	elif [ $$status -ne 0 ]; then why="exit status $$status$${error:+, $$error}"; \
	elif [ -n "$$error" ]; then why="$$error"; \
	elif grep -q '^FAIL' $$log; then why="the testbench reported FAIL"; \
	elif ! grep -q '^PASS' $$log; then why="no PASS line"; \
	else why=""; fi; \
	verdict=PASS; if [ -n "$$why" ]; then verdict=FAIL; fi; \
	echo "$$verdict $(1) $$name $$seed $$why" > $@; \
	printf '%-4s  %-9s  %s seed %s  %ss%s\n' $$verdict $(1) $$name $$seed \
		$$(( $$(date +%s) - start )) "$${why:+  ($$why, see $$log)}"
endef

$(BUILD)/sim/runs/%.result:
	$(call run_test,sim,$(sim_command),$(SIM_ERROR_PATTERN))

$(VERILATOR_DIR)/runs/%.result: $(VERILATOR_BIN)
	$(call run_test,verilator,$(verilator_command),$(VERILATOR_ERROR_PATTERN))

# Let Verilator decide what to rebuild, because it skips sources that did not
# change.
$(VERILATOR_BIN): FORCE
	@mkdir -p $(@D)
	@echo "test: building the testbench in Verilator"
	@verilator $(VERILATOR_FLAGS) --top-module $(TB_TOP) $(TB_DEFINES) \
		$(addprefix -f ,$(SIM_LISTS)) $(abspath $(TB_C_SOURCES)) -Mdir $(@D) -o $(@F) > $(VERILATOR_DIR)/build.log 2>&1 \
		|| { tail -n 20 $(VERILATOR_DIR)/build.log; \
			echo "test: the Verilator build failed, see $(VERILATOR_DIR)/build.log"; exit 1; }

FORCE:

# Count results against the known issues
define TEST_SUMMARY
set -eu
declare -A known=()
if [ -f $(KNOWN_ISSUES) ]; then
	while read -r name reason || [ -n "$$name" ]; do
		case $$name in ''|'#'*) continue ;; esac
		known[$$name]=$$reason
	done < $(KNOWN_ISSUES)
fi

passed=0
failed=0
known_failed=0
declare -A has_test=()
echo
echo "Summary"
for simulator in $(SIMULATORS); do
	if [ $$simulator = verilator ]; then runs="$(VERILATOR_RUNS)"; else runs="$(TEST_RUNS)"; fi
	for run in $$runs; do
		name=$${run%.*}
		seed=$${run##*.}
		has_test[$$name]=1
		result=$(BUILD)/$$simulator/runs/$$run.result
		verdict=FAIL
		why="no result, the run did not take place"
		if [ -s $$result ]; then
			read -r verdict _ _ _ why < $$result
		fi
		if [ "$$verdict" = PASS ]; then
			passed=$$((passed + 1))
			if [ -n "$${known[$$name]+listed}" ]; then
				echo "  known issue $$name passed seed $$seed in $$simulator, so it can leave the list"
			fi
		elif [ -n "$${known[$$name]+listed}" ]; then
			known_failed=$$((known_failed + 1))
			printf '  KNOWN  %-9s  %s seed %s: %s\n' $$simulator $$name $$seed "$${known[$$name]}"
		else
			failed=$$((failed + 1))
			printf '  FAIL   %-9s  %s seed %s: %s\n' $$simulator $$name $$seed "$$why"
		fi
	done
done

for name in "$${!known[@]}"; do
	if [ -z "$${has_test[$$name]+run}" ]; then
		echo "  known issue without a test, $$name: $${known[$$name]}"
	fi
done
if [ $$known_failed -gt 0 ]; then
	echo "$$known_failed failed runs are known issues from $(KNOWN_ISSUES) and are not counted as failed"
fi
echo "$$passed passed, $$failed failed"
[ $$failed -eq 0 ]
endef
export TEST_SUMMARY

# Unit testbenches, run in the simulator outside the per-change checks. Each
# testbench has a file list of its own name and is judged like a test run.
ifeq ($(BLOCK),dec)
UNIT_DIR := dv/dec/unit
endif
UNIT_SEEDS := 1 2 3
UNIT_TESTS = $(if $(UNIT_DIR),$(sort $(basename $(notdir $(wildcard $(UNIT_DIR)/*_tb.f)))))
UNIT_RESULTS = $(foreach test,$(UNIT_TESTS), \
	$(patsubst %,$(BUILD)/unit/runs/$(test).%.result,$(UNIT_SEEDS)))

.PHONY: unit-test unit-runs

unit-test:
	@$(call need,$(SIM_TOOL) timeout)
	@if [ -z "$(UNIT_TESTS)" ]; then echo "unit-test: block $(BLOCK) has no unit testbenches"; exit 1; fi
	@rm -rf $(BUILD)/unit/runs
	@echo "unit-test: $(words $(UNIT_TESTS)) testbenches on seeds $(UNIT_SEEDS) in the simulator"
	@status=0; \
	$(MAKE) -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) unit-runs || status=$$?; \
	passed=0; failed=0; \
	for result in $(UNIT_RESULTS); do \
		if [ -s $$result ] && [ "$$(cut -d' ' -f1 $$result)" = PASS ]; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); echo "  FAIL   $$(cat $$result 2> /dev/null || echo "$$result: no result")"; fi; \
	done; \
	echo "unit-test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$status -eq 0 ]

unit-runs: $(UNIT_RESULTS)

# Give every run its testbench's own top and file list, and a compile cache
# apart from the one of make test
$(BUILD)/unit/runs/%.result: TB_TOP = $(call run_name,$*)
$(BUILD)/unit/runs/%.result: SIM_LISTS = $(UNIT_DIR)/$(call run_name,$*).f
$(BUILD)/unit/runs/%.result: TB_DEFINES =
$(BUILD)/unit/runs/%.result: TB_C_SOURCES =
$(BUILD)/unit/runs/%.result: SIM_CACHE = $(BUILD)/unit/cache
$(BUILD)/unit/runs/%.result:
	$(call run_test,sim,$(call sim_run,$(call run_seed,$*)) +seed=$(call run_seed,$*),$(SIM_ERROR_PATTERN))

# Formatting

format:
	@$(call need,verible-verilog-format)
	@echo "format: $(words $(FORMAT_FILES)) files in rtl/ and dv/"
	@status=0; \
	for file in $(FORMAT_FILES); do \
		message=$$(verible-verilog-format --inplace $$file 2>&1) || status=1; \
		if [ -n "$$message" ]; then echo "$$message"; status=1; fi; \
	done; \
	exit $$status

format-check:
	@$(call need,verible-verilog-format)
	@unformatted=0; \
	for file in $(FORMAT_FILES); do \
		if ! message=$$(verible-verilog-format --verify $$file 2>&1 > /dev/null) \
			|| [ -n "$$message" ]; then \
			echo "$${message:-$$file: needs formatting}"; unformatted=$$((unformatted + 1)); \
		fi; \
	done; \
	echo "format-check: $$unformatted of $(words $(FORMAT_FILES)) files need formatting or did not parse"; \
	[ $$unformatted -eq 0 ]

# Synthesis

block-synth:
	@$(call need,$(SYNTH_TOOL))
	@mkdir -p $(BUILD)/synth
	@echo "synth: $(TOP) at the slow corner, constraints $(SDC)"
	@$(SYNTH) 2>&1 | tee $(SYNTH_LOG) \
		|| { echo "synth: FAILED, see $(SYNTH_LOG)"; exit 1; }
	@echo "synth: results, full log in $(SYNTH_LOG)"
	@$(SYNTH_SUMMARY) | tee $(BUILD)/synth/summary.txt

clean:
	rm -rf $(BUILD)

# Mutation runs

ifeq ($(BLOCK),dec)
MUTANT_TABLE := dv/mutants/dec_mutants.tsv
MUTANT_UNITS := dv/mutants/dec_enabled_units
else
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS := dv/mutants/enabled_units
endif
MUTANT_TIMEOUT ?= 600
MUTANT_IDS ?=
# Each copy runs in its own folder, so the relative compile cache of sim_run
# is its own too
MUTANT_RUN = $(call sim_run,{seed}) +test={test} +seed={seed}

.PHONY: mutants mutant-proofs

# Set MUTANT_IDS to a comma-separated list of ids to run only those rows.
block-mutants:
	@$(call need,$(SIM_TOOL) python3)
	@scripts/mutants/run --table $(MUTANT_TABLE) --enabled $(MUTANT_UNITS) \
		--tests $(TEST_LIST) --build $(BUILD)/mutants --jobs $(JOBS) \
		--timeout $(MUTANT_TIMEOUT) --check '$(sim_check)' --run '$(MUTANT_RUN)' \
		--error-pattern '$(SIM_ERROR_PATTERN)' --compile-error-pattern '$(SIM_COMPILE_ERROR_PATTERN)' \
		$(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Prove the rows that the table records as equivalent. It runs outside the
# per-change checks, because each proof takes many minutes.
mutant-proofs:
	@$(call need,eqy yosys sby python3)
	@EQY_BUILD=$(BUILD)/eqy EQY_JOBS=$(JOBS) formal/eqy/prove

# Line, branch and cover point coverage

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_TARGET := 90
VERILATOR_RESULTS := $(patsubst %,$(VERILATOR_DIR)/runs/%.result,$(VERILATOR_RUNS))

.PHONY: coverage verilator-runs coverage-summary

# Merge the coverage of every Verilator run that passed and check the totals
# against the target. The runs of make test are reused when they are newer
# than the testbench build, and the missing ones run first.
block-coverage: test-inputs
	@$(call need,verilator_coverage)
	@echo "coverage: $(words $(VERILATOR_RUNS)) tests in Verilator with coverage counters"
	@mkdir -p $(COVERAGE_BUILD)
	@status=0; \
	$(MAKE) -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) verilator-runs || status=$$?; \
	$(MAKE) SIMULATORS=verilator coverage-summary || status=1; \
	scripts/coverage/report $(VERILATOR_DIR)/runs $(COVERAGE_BUILD)/merged.dat \
		$(COVERAGE_TARGET) $(COVERAGE_EXCLUSIONS) '$(COVERAGE_SCOPES)' || status=1; \
	exit $$status

verilator-runs: $(VERILATOR_RESULTS)

coverage-summary:
	@bash -c "$$TEST_SUMMARY"

# Link protocol models, run outside the per-change checks

.PHONY: model

model:
	@bash formal/link/run.sh

# Formal proofs

.PHONY: formal

# Prove the commit, feed-forward, link and cross-instance report properties,
# and reach their cover points. FORMAL_JOBS sets how many tasks run at once.
FORMAL_JOBS ?= 2

block-formal:
	@$(call need,sby yosys yosys-abc bitwuzla)
	@FORMAL_BUILD=$(BUILD)/formal FORMAL_JOBS=$(FORMAL_JOBS) formal/sby/run.sh

# Layout and netlist checks, run outside the per-change checks

PNR_CONFIG := syn/pnr/config.mk
PNR_BUILD := $(BUILD)/pnr
PNR_CHECK := syn/pnr/check_layout
SYNTH_NETLIST = $(BUILD)/synth/$(TOP).v
# Synthesis keeps these units apart and writes them to a second netlist, so
# that the equivalence check proves each unit against its own RTL. The flat
# netlist, which the layout takes, is written from the same run.
ifeq ($(BLOCK),dec)
PROOF_UNITS := lsc_dec_regs lsc_dec_graph lsc_dec_ingest lsc_dec_layers lsc_dec_engine lsc_dec_commit
else
PROOF_UNITS := lsc_sched lsc_ingest lsc_bmap lsc_parity lsc_commit lsc_frame lsc_ffwd lsc_regs lsc_link
endif
UNIT_NETLIST = $(BUILD)/synth/$(TOP)_units.v
PNR_RUN = ihp-sg13g2/$(TOP)/base
PNR_RESULTS = $(PNR_BUILD)/results/$(PNR_RUN)
PNR_REPORTS = $(PNR_BUILD)/reports/$(PNR_RUN)
ROUTED_NETLIST = $(PNR_RESULTS)/6_final.v
EQUIV_BUILD := $(BUILD)/equiv
# Each proof stops at this much memory, so that it cannot take the machine
EQUIV_MEMORY_GB ?= 8
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(ROUTED_NETLIST)
GATE_TEST ?= merge_zz
GATE_SEED ?= 1
# The testbench prints what the parity checker measured. The checkers are not
# bound to a netlist, so a stub takes their place in netlist runs.
GATE_TB_FILES = $(addprefix -f ,$(TB_LIST)) syn/gate/lsc_gate_checker_stub.sv
GATE_RESET_TB := syn/gate/lsc_gate_reset_tb.sv

.PHONY: pnr pnr-layout pnr-check equiv gate-test gate-reset

# Synthesize, lay out and check the layout, prove the routed netlist, and
# simulate the routed and the synthesized netlist. Every check runs even after
# another one fails.
pnr:
	@$(MAKE) block-synth
	@$(MAKE) pnr-layout
	@status=0; \
	for check in pnr-check equiv gate-test gate-reset; do \
		$(MAKE) $$check || { status=1; failed="$${failed:-} $$check"; }; \
	done; \
	for check in gate-test gate-reset; do \
		$(MAKE) $$check GATE_NETLIST=$(SYNTH_NETLIST) GATE_BUILD=$(GATE_BUILD)/synth \
			|| { status=1; failed="$${failed:-} $$check-synthesized"; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: layout, equivalence and netlist runs passed"

# Start the flow as a make of its own, without this make's options. It is
# called by name rather than through MAKE, because a dry run (-n) would
# otherwise start the whole flow.
pnr-layout:
	@$(call need,$(PNR_TOOL) klayout)
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME:-}/Makefile" ]; then \
		echo "pnr: FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; fi
	@if [ ! -s $(SYNTH_NETLIST) ]; then echo "pnr: $(SYNTH_NETLIST) is missing, run make synth"; exit 1; fi
	@rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: laying out $(SYNTH_NETLIST) with $(PNR_CONFIG) on $(JOBS) threads, log in $(PNR_BUILD)/flow.log"
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MAKEOVERRIDES -u MAKELEVEL make -f $$FLOW_HOME/Makefile \
		DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
		WORK_HOME=$(abspath $(PNR_BUILD)) \
		SYNTH_NETLIST_FILES=$(abspath $(SYNTH_NETLIST)) \
		NUM_CORES=$(JOBS) \
		$(PNR_FLOW_ARGS) > $(PNR_BUILD)/flow.log 2>&1 \
		|| { tail -n 30 $(PNR_BUILD)/flow.log; \
			echo "pnr: the layout flow failed after $$(( $$(date +%s) - start )) s, see $(PNR_BUILD)/flow.log"; \
			exit 1; }; \
	echo "pnr: layout finished in $$(( $$(date +%s) - start )) s"

pnr-check:
	@$(PNR_CHECK) $(PNR_REPORTS)

equiv:
	@$(call need,$(EQUIV_TOOLS))
	@$(EQUIV)

# Run one top-level test on the netlist, from unknown register values
gate-test:
	@$(call need,$(GATE_SIM_TOOL))
	@mkdir -p $(GATE_BUILD)
	@if [ ! -s $(GATE_NETLIST) ]; then echo "gate-test: $(GATE_NETLIST) is missing"; exit 1; fi
	@echo "gate-test: $(GATE_TEST) seed $(GATE_SEED) on $(GATE_NETLIST)"
	@log=$(GATE_BUILD)/$(GATE_TEST).$(GATE_SEED).log; start=$$(date +%s); status=0; \
	$(call gate_sim_run,$(TB_TOP),$(GATE_SEED),$(TB_DEFINES) $(GATE_TB_FILES) \
		$(GATE_NETLIST) $(TB_C_SOURCES)) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
		> $$log 2>&1 < /dev/null || status=$$?; \
	error=$$(grep -Em 1 '$(GATE_SIM_ERROR_PATTERN)' $$log || true); \
	grep -E '^(PASS|FAIL)|cycles,' $$log || true; \
	if [ $$status -ne 0 ] || [ -n "$$error" ] || ! grep -q '^PASS' $$log || grep -q '^FAIL' $$log; then \
		echo "gate-test: FAIL after $$(( $$(date +%s) - start )) s, status $$status$${error:+, $$error}, see $$log"; \
		exit 1; fi; \
	echo "gate-test: PASS in $$(( $$(date +%s) - start )) s"

# Hold the netlist in reset from unknown register values and check that every
# valid, ready and interrupt output is known when it leaves reset
gate-reset:
	@$(call need,$(GATE_SIM_TOOL))
	@mkdir -p $(GATE_BUILD)
	@if [ ! -s $(GATE_NETLIST) ]; then echo "gate-reset: $(GATE_NETLIST) is missing"; exit 1; fi
	@echo "gate-reset: reset from unknown register values on $(GATE_NETLIST)"
	@log=$(GATE_BUILD)/reset_known.log; status=0; \
	$(call gate_sim_run,lsc_gate_reset_tb,1,$(GATE_RESET_TB) $(GATE_NETLIST)) \
		> $$log 2>&1 < /dev/null || status=$$?; \
	error=$$(grep -Em 1 '$(GATE_SIM_ERROR_PATTERN)' $$log || true); \
	grep -E '^(PASS|FAIL|ERROR|reset check)' $$log || true; \
	if [ $$status -ne 0 ] || [ -n "$$error" ] || ! grep -q '^PASS' $$log || grep -q '^FAIL' $$log; then \
		echo "gate-reset: FAIL, status $$status$${error:+, $$error}, see $$log"; exit 1; fi; \
	echo "gate-reset: PASS"
