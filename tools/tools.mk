# Bindings of the team's simulator and synthesis tool.
# The project Makefile includes this file and uses only the variables below.

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# One testbench run: sim_run.sh TOP SEED LOG -- ARGUMENTS
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Synthesis lint of one top: synth_lint.sh TOP LOG [--model FILE]... -- ARGUMENTS
SYNTH_LINT := $(TOOLS_DIR)/synth_lint.sh

# Commands that CI expects on PATH
TEAM_TOOLS := poppy gatesyn

# Synthesis of the full design into a folder: synth.sh OUT_DIR
SYNTH_RUN := $(TOOLS_DIR)/synth.sh

# Timing of a netlist at one corner: sta.sh CORNER REPORT
STA_RUN := $(TOOLS_DIR)/sta.sh

# Summary of the synthesis and timing reports: synth_report.py OUT_DIR CORNERS...
SYNTH_REPORT := $(TOOLS_DIR)/synth_report.py

# Commands that the synthesis and gate-level targets need on PATH
SYNTH_TOOLS := gatesyn laypnr iverilog

# Equivalence of one unit's netlist with its RTL: eq_unit.sh UNIT OUT_DIR [-GNAME=VALUE]...
EQ_UNIT := $(TOOLS_DIR)/eq_unit.sh

# Unit layout under the stock OpenROAD-flow-scripts in FLOW_HOME. The caller
# sets PNR_NETLIST, the unit's synthesized netlist, before the arguments are
# used: $(MAKE) -f $(PNR_FLOW) $(PNR_FLOW_ARGS) VARIABLE=VALUE... TARGET
PNR_FLOW := $(FLOW_HOME)/Makefile
PNR_ROUTER := $(shell command -v laypnr)
PNR_FLOW_ARGS = OPENROAD_EXE=$(PNR_ROUTER) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))

# Commands that the layout target needs on PATH. The flow's synthesis step
# only copies the netlist, and KLayout merges the GDS.
PNR_TOOLS := gatesyn laypnr eqcheck yosys klayout
