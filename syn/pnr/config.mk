# Unit layout settings of the stock flow on IHP SG13G2
#
# The project Makefile gives PNR_TOP (the unit's module) and the netlist. One
# file serves every unit; die and core follow from the cell area.

PNR_SETTINGS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM = ihp-sg13g2

export SDC_FILE = $(PNR_SETTINGS_DIR)/../hsl_unit.sdc

# Slow and fast corners, as the requirements time them
export CORNERS = slow fast

# Single-port SRAM macros that the RAM wrapper can pick
PNR_KIT_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
include $(PNR_SETTINGS_DIR)/../sram_macros.mk
PNR_MACROS = $(HSL_SRAM_MACROS)

export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PNR_KIT_SRAM)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(PNR_MACROS),$(PNR_KIT_SRAM)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_KIT_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_KIT_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_KIT_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)

# Floorplan
ifeq ($(PNR_TOP),hsl_table)
# The table's 64 macros are placed by hand in two columns of lane bands, with
# the lane logic in a corridor between the columns. The automatic placement
# left pin edges facing each other across narrow gaps, and detailed routing
# did not close there. Pins go on the side edges and on the corridor's ends.
export DIE_AREA = 0 0 2896.32 2778.3
export CORE_AREA = 19.2 18.9 2877.12 2759.4
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)/table_macros.tcl
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks -exclude top:0-1202 \
  -exclude top:1694-2897 -exclude bottom:0-1202 -exclude bottom:1694-2897
# The macro placer keeps cells off every macro by its halo, which would leave
# only the corridor to the cells, so the halo is kept narrow here
export MACRO_PLACE_HALO = 6 6
# Metal2 to Metal4 are closed over the macros and Metal5 runs across them, so
# nets between the lane bands had only the corridor to cross. TopMetal1 gives
# them vertical tracks over the macros.
export MAX_ROUTING_LAYER = TopMetal1
else ifeq ($(PNR_TOP),hsl_correlation)
# The 32 store macros are placed by hand in region bands at the side edges,
# because the automatic macro placement of the flat unit had not ended after
# 12 minutes. The halo is narrow so that cells can use the channel between
# the two banks of a region.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)/correlation_macros.tcl
export MACRO_PLACE_HALO = 10 10
else ifeq ($(PNR_TOP),hsl_correlation_ctrl)
# The sequencer passes every top store read on to its lane, so its 6,464 pins, not its cells, set
# the die. Pin placement needs a perimeter of about 6,200 um.
export DIE_AREA = 0 0 1700 1700
export CORE_AREA = 19.2 18.9 1680.8 1681.1
else ifeq ($(PNR_TOP),hsl_reset_sync)
# Six flops would get a core too small for the power straps, so the core is set to 112 um
export DIE_AREA = 0 0 150 150
export CORE_AREA = 19.2 18.9 130.8 131.1
else ifeq ($(PNR_TOP),hsl_cluster_body_queue)
# The queue's 256 x 64 macro is 784 um wide, wider than the square core that its few cells
# would get, so the die is wide and flat
export DIE_AREA = 0 0 960 500
export CORE_AREA = 19.2 18.9 940.8 481.1
else
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
# The SRAM pins sit on one long edge, so the automatic macro placement keeps
# a wide halo around every macro for the channels that bring them out
export MACRO_PLACE_HALO = 40 40
endif
export PDN_TCL = $(PNR_SETTINGS_DIR)/pdn.tcl

# Timing repair. The margin keeps hold met after routing, which repair
# cannot see before it.
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# Time recovery and removal once the reset tree exists
export PRE_CTS_TCL = $(PNR_SETTINGS_DIR)/reset_tree.tcl
export POST_CTS_TCL = $(PNR_SETTINGS_DIR)/hold_repair.tcl

# Unit summary after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)/report.tcl
