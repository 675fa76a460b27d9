# Layout flow settings

PNR_SYN_DIR := $(realpath $(dir $(DESIGN_CONFIG))/..)

# Design
export DESIGN_NAME = lsc_top
export DESIGN_NICKNAME = lsc_top
export PLATFORM = ihp-sg13g2
export SDC_FILE = $(PNR_SYN_DIR)/lsc_top.sdc

# The netlist comes from the project's synthesis step, not from the flow's own.
# The caller names it in SYNTH_NETLIST_FILES.
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export SYNTH_NETLIST_FILES

# Corners
export CORNERS = slow fast

# Floorplan
export CORE_UTILIZATION ?= 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20

# Placement
export PLACE_DENSITY ?= 0.65

# Repair with slack in hand, so that the extracted layout still meets setup
# and hold at both corners after routing has moved the estimates
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1

# Fill with filler cells only, because the decap cells break rule M1.b.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Reports
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/pnr/signoff.tcl
