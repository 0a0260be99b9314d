# Layout settings for IHP SG13G2
#
# The Makefile runs the stock flow on a synthesized netlist and passes
# MTM_PNR_TOP, MTM_PNR_NETLIST, MTM_PNR_SDC and MTM_PNR_MACROS (the SRAM macro
# names that the netlist instantiates).

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = $(MTM_PNR_TOP)
export DESIGN_NICKNAME = $(MTM_PNR_TOP)
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES       = $(MTM_PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(MTM_PNR_NETLIST)
export SDC_FILE            = $(MTM_PNR_SDC)

# Time the reset like a data input once it is buffered
export MTM_TIME_RESET = 1

# Slow and fast corners with a hold margin
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Repair setup 0.2 ns past zero and place densely. With the flow's defaults the
# scheduler kept 0.45 ns of negative slack on long wires between its queue store
# and beam level.
export SETUP_SLACK_MARGIN ?= 0.2
export PLACE_DENSITY      ?= 0.75
export USE_FILL            = 1

# Full top
ifeq ($(MTM_PNR_TOP),mtm_top)
  # Give the top a smaller die and pack its cells closer. At 40% the rows were
  # only 16% full, and the scheduler's registers spread over nearly 2 mm.
  export CORE_UTILIZATION = 55
  export PLACE_DENSITY    = 0.85

  # Let repair change a cell's footprint, which the platform forbids, so that it
  # can choose from every drive strength
  override export MATCH_CELL_FOOTPRINT = 0

  # Keep more setup slack in hand, because the top lost 0.8 to 1.3 ns from the
  # global route estimate to the routed wires
  export SETUP_SLACK_MARGIN = 0.6
else
  export CORE_UTILIZATION ?= 40
endif

# Fill cells alone, because the decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# SRAM macros found in the netlist
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ifneq ($(strip $(MTM_PNR_MACROS)),)
  export ADDITIONAL_LEFS      += $(foreach macro,$(MTM_PNR_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
  export ADDITIONAL_GDS       += $(foreach macro,$(MTM_PNR_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
  export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(MTM_PNR_MACROS),$(wildcard $(SRAM_DIR)/lib/$(macro)_slow_*.lib))
  export ADDITIONAL_FAST_LIBS += $(foreach macro,$(MTM_PNR_MACROS),$(wildcard $(SRAM_DIR)/lib/$(macro)_fast_*.lib))
  export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(MTM_PNR_MACROS),$(wildcard $(SRAM_DIR)/lib/$(macro)_typ_*.lib))
  export PDN_TCL               = $(PNR_CONFIG_DIR)pdn_macros.tcl
endif
