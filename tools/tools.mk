# Tool settings for the make flow

# Kit and flow locations
PDK_ROOT  ?= /opt/pdk
FLOW_HOME ?= /opt/orfs/flow
export PDK_ROOT FLOW_HOME

# Wrappers called by the Makefile and the test runner
SIM     := tools/sim
ELAB    := tools/elab
SYNTH   := tools/synth
EQUIV   := tools/eqcheck
PNR     := tools/pnr

# Programs behind the wrappers
SIM_EXE     ?= poppy
SYNTH_EXE   ?= gatesyn
EQCHECK_EXE ?= eqcheck
ROUTER_EXE  ?= $(shell command -v laypnr)
export SIM_EXE SYNTH_EXE EQCHECK_EXE ROUTER_EXE

# Program versions for the tool check
TOOL_VERSIONS := $(SIM_EXE) $(SYNTH_EXE) $(EQCHECK_EXE) laypnr
