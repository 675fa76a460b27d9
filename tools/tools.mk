# Team tool commands

# Simulator
SIM_TOOL := poppy
# Every run compiles through one cache, so only the first run of a source set
# pays for the compile. The model starts four-state, with every register at X.
SIM_CACHE = $(BUILD)/sim/cache
sim_run = poppy sim --cache $(SIM_CACHE) --threads 1 --timescale 1ns/1ps \
	--top $(TB_TOP) --seed $(1) $(TB_DEFINES) $(addprefix -f ,$(SIM_LISTS)) $(TB_C_SOURCES)
SIM_ERROR_PATTERN := ^ERROR:|^[^ ]+:[0-9]+: error:
SIM_COMPILE_ERROR_PATTERN := ^[^ ]+:[0-9]+: error:
# Compile without running, so that a mutant copy that does not build is told
# apart from one that fails its test
sim_check = poppy sim --lint-only --threads 1 --timescale 1ns/1ps \
	--top $(TB_TOP) $(TB_DEFINES) $(addprefix -f ,$(SIM_LISTS)) $(TB_C_SOURCES)

# Structural check
ELAB_TOOL := gatesyn
# The macro models are trusted files, read first and not judged
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches \
	$(addprefix --ours ,$(MODEL_FILES)) -f $(RTL_LIST)

# Synthesis
SYNTH_TOOL := gatesyn
SYNTH_LOG = $(BUILD)/synth/synth.log
SYNTH_STAGES = $(BUILD)/synth/stages
SYNTH = gatesyn --no-guess tools/synth.tcl \
	top $(TOP) \
	files $(RTL_LIST) \
	sdc $(SDC) \
	margin_sdc '$(SYNTH_MARGIN_SDC)' \
	liberty $(SLOW_LIB) \
	macro_liberty '$(MACRO_SLOW_LIBS)' \
	tech_lef $(TECH_LEF) \
	dont_use '$(DONT_USE_CELLS)' \
	reset $(RESET_PORT) \
	netlist $(BUILD)/synth/$(TOP).v \
	units '$(PROOF_UNITS)' \
	unit_netlist $(UNIT_NETLIST) \
	stages $(SYNTH_STAGES) \
	threads $(JOBS)
SYNTH_SUMMARY = tools/synth_summary.sh $(SYNTH_LOG)

include tools/pnr.mk
