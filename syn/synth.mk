# Synthesis and timing settings of the full design

SYNTH_TOP := hsl_top
SYNTH_FILELIST := rtl/hsl_default.f
SYNTH_DEFINES := HSL_RAM_MACROS
SYNTH_SDC := syn/hsl_top.sdc
SYNTH_TIMING_TCL := syn/hsl_timing.tcl
SYNTH_EFFORT ?= low
# The units are built apart, each place once, which bounds the memory of one
# build. Paths across their ports are still timed in the flat netlist.
SYNTH_KEEP_MODULES := hsl_front_layer hsl_cluster_layer hsl_clusterer hsl_boundary_merger \
  hsl_cluster_store hsl_correlation hsl_table hsl_packer hsl_framer hsl_slow_ctrl \
  hsl_crossing_ctrl
# Units below a unit that is synthesized alone (make synth-unit) and built apart
SYNTH_UNIT_KEEP_hsl_cluster_layer := hsl_clusterer hsl_boundary_merger
SYNTH_UNIT_SDC := syn/hsl_unit.sdc
# Inner stages are written only for the equivalence check
SYNTH_STAGES ?= 0

KIT_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_TECH_LEF := $(KIT_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
SYNTH_CELL_LEF := $(KIT_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# Cells the layout platform keeps out of designs
SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

include $(dir $(lastword $(MAKEFILE_LIST)))sram_macros.mk
SYNTH_MACROS := $(HSL_SRAM_MACROS)

SYNTH_MACRO_LEFS := $(foreach macro,$(SYNTH_MACROS),$(KIT_REF)/sg13g2_sram/lef/$(macro).lef)

# Corners: synthesis maps at the slow one, and the netlist is timed at both
SYNTH_CORNERS := slow fast
SYNTH_MAP_CORNER := slow
SYNTH_CELL_LIB_slow := $(KIT_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_CELL_LIB_fast := $(KIT_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
SYNTH_MACRO_LIBS_slow := $(foreach macro,$(SYNTH_MACROS),$(KIT_REF)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
SYNTH_MACRO_LIBS_fast := $(foreach macro,$(SYNTH_MACROS),$(KIT_REF)/sg13g2_sram/lib/$(macro)_fast_1p32V_m55C.lib)

# Units whose netlists are proved equal to their RTL one at a time, each with
# the parameters of its instance in the default build (UNIT or UNIT:NAME=VALUE,NAME=VALUE)
EQUIV_UNITS := hsl_framer hsl_packer hsl_crossing_ctrl:TriggerEnable=1 hsl_slow_ctrl hsl_table \
  hsl_front_layer:Layer=0 hsl_front_layer:Layer=1 hsl_boundary_merger \
  hsl_clusterer:Bus=3
EQUIV_FILELIST := rtl/hsl_files.f
