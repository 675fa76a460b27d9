# Team tool commands for layout, equivalence and netlist simulation

# Router
PNR_TOOL := laypnr
PNR_FLOW_ARGS = OPENROAD_EXE=$(shell command -v $(PNR_TOOL))

# Equivalence of the routed netlist, the synthesized netlists and the RTL units
EQUIV_TOOLS := gatesyn eqcheck
EQUIV = tools/equiv.sh \
	--top $(TOP) \
	--files $(RTL_LIST) \
	--liberty $(SLOW_LIB) \
	--synthesized $(SYNTH_NETLIST) \
	--unit-netlist $(UNIT_NETLIST) \
	--units '$(PROOF_UNITS)' \
	--netlist $(ROUTED_NETLIST) \
	--clock clk \
	--threads $(JOBS) \
	--memory $(EQUIV_MEMORY_GB) \
	--work $(EQUIV_BUILD)

# Netlist simulation from unknown register values, without cell timing
GATE_SIM_TOOL := poppy
GATE_CELL_MODELS = $(SG13G2_CELLS)/verilog/sg13g2_stdcell.v $(SG13G2_CELLS)/verilog/sg13g2_udp.v
gate_sim_run = poppy sim --cache $(GATE_BUILD)/cache --threads 1 --timescale 1ns/1ps -nospecify \
	--top $(1) --seed $(2) $(3) $(GATE_CELL_MODELS)
GATE_SIM_ERROR_PATTERN := $(SIM_ERROR_PATTERN)
