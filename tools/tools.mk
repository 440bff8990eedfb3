# Bindings of the team's simulator and synthesis tool.
# The project Makefile includes this file and uses only the variables below.

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# One testbench run: sim_run.sh TOP SEED LOG -- ARGUMENTS
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Synthesis lint of one top: synth_lint.sh TOP LOG [--model FILE]... -- ARGUMENTS
SYNTH_LINT := $(TOOLS_DIR)/synth_lint.sh

# Commands that CI expects on PATH
TEAM_TOOLS := poppy gatesyn
