# Herschel-BIB build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

include tools/tools.mk

BUILD ?= build
JOBS ?= $(shell nproc)
# Compiled simulation work is kept between runs of the same testbench
SIM_CACHE ?= $(abspath $(BUILD))/sim-cache
export BUILD JOBS SIM_RUN SIM_CACHE

TOP := hsl_top
TOP_FILE := $(firstword $(shell find rtl -name '$(TOP).sv'))
BUILDS := default reduced

# Packages are read before the modules that import them
PKG_FILES := $(sort $(wildcard rtl/pkg/*.sv)) \
  $(sort $(shell find rtl -name '*_pkg.sv' ! -path 'rtl/pkg/*'))
MODULE_FILES := $(sort $(filter-out $(PKG_FILES),$(shell find rtl -name '*.sv')))
MODULES := $(filter-out $(TOP),$(basename $(notdir $(MODULE_FILES))))
MODULE_SOURCES := +incdir+rtl/common $(PKG_FILES) $(MODULE_FILES)

# SRAM macro views of the PDK, for lint and synthesis lint with macros
SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_CORE_MODEL := $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
SRAM_MODELS := $(sort $(SRAM_CORE_MODEL) $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_*x*_bm_bist.v))

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint_waivers.vlt -DFUNCTIONAL \
  -y $(SRAM_MODEL_DIR) +libext+.v $(SRAM_CORE_MODEL)
# Casts that only some parameter values make redundant are kept in parameterized
# code, and a unique case keeps its default so that no X leaves it
SLANG_LINT := slang -q -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror -DFUNCTIONAL \
  -y $(SRAM_MODEL_DIR) --libext .v $(SRAM_CORE_MODEL)

LINT_MODULE_STAMPS := $(addprefix $(BUILD)/lint/module_,$(MODULES))
ELAB_MODULE_STAMPS := $(addprefix $(BUILD)/elab/module_,$(MODULES))
ifneq ($(TOP_FILE),)
LINT_STAMPS := $(addprefix $(BUILD)/lint/build_,$(BUILDS))
ELAB_STAMPS := $(addprefix $(BUILD)/elab/build_,$(BUILDS))
else
LINT_STAMPS := $(LINT_MODULE_STAMPS)
ELAB_STAMPS := $(ELAB_MODULE_STAMPS)
endif

# The longest proofs start first, so that none of them starts late and runs
# alone at the end
FORMAL_FIRST := packer_conserve secded_64 swap_table secded_70 secded_71
FORMAL_ALL := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_JOBS := $(filter $(FORMAL_ALL),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_STAMPS := $(addprefix $(BUILD)/formal/,$(FORMAL_JOBS))

.PHONY: ci lint lint-modules test test-known-failures test-verilator elab elab-modules formal tools-check filelist-check clean FORCE

# The steps run side by side, each into its own log, which is printed whole
# when the step ends, and a table of step times closes the output. The mutants
# wait for the tests and take their results as the unchanged design's baseline.
# The coverage step is listed first, because its top-level Verilator build is
# the longest serial job of the run and make starts the steps in this order.
CI_STEPS := coverage-ci formal test lint elab mutants

ci: $(CI_STEPS:%=$(BUILD)/ci/%.status)
	@failed=0; \
	for step in $(CI_STEPS); do \
	  read -r status seconds <$(BUILD)/ci/$$step.status; \
	  if ((status == 0)); then verdict=passed; else verdict=FAILED; failed=1; fi; \
	  printf 'ci: %-8s %s in %d s\n' $$step $$verdict $$seconds; \
	done; \
	exit $$failed

# Each step runs up to JOBS jobs of its own rather than sharing the jobserver,
# so the proofs and both lint builds start at once instead of waiting for the
# job slots that the other steps hold.
$(BUILD)/ci/%.status: FORCE
	@mkdir -p $(@D)
	@start=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -j$(JOBS) $* >$(@D)/$*.log 2>&1 || status=$$?; \
	cat $(@D)/$*.log; \
	echo "$$status $$((SECONDS - start))" >$@

$(BUILD)/ci/mutants.status: $(BUILD)/ci/test.status
$(BUILD)/ci/mutants.status: export MUTANT_BASELINE := $(abspath $(BUILD))/tests

# Lint each shipped build, or each module until the top exists
lint: tools-check $(if $(TOP_FILE),filelist-check) $(LINT_STAMPS)
	@test -n "$(LINT_STAMPS)" || { echo "lint: no module in rtl"; exit 1; }
	@echo "lint: $(words $(LINT_STAMPS)) targets clean"

# Lint every module on its own, with its default parameters
lint-modules: tools-check $(LINT_MODULE_STAMPS)
	@echo "lint: $(words $(LINT_MODULE_STAMPS)) modules clean"

$(BUILD)/lint/build_%: FORCE
	@mkdir -p $(@D)
	@echo "lint: $(TOP) $* build"
	@$(VERILATOR_LINT) -f rtl/hsl_$*.f --top-module $(TOP) >$@.verilator.log 2>&1 \
	  || { cat $@.verilator.log; exit 1; }
	@$(SLANG_LINT) -f rtl/hsl_$*.f --top $(TOP) >$@.slang.log 2>&1 \
	  || { cat $@.slang.log; exit 1; }

$(BUILD)/lint/module_%: FORCE
	@mkdir -p $(@D)
	@echo "lint: $*"
	@$(VERILATOR_LINT) $(MODULE_SOURCES) --top-module $* >$@.verilator.log 2>&1 \
	  || { cat $@.verilator.log; exit 1; }
	@$(SLANG_LINT) $(MODULE_SOURCES) --top $* >$@.slang.log 2>&1 \
	  || { cat $@.slang.log; exit 1; }

# Every module file must be in the shipped file list
filelist-check:
	@missing=0; \
	for file in $(PKG_FILES) $(MODULE_FILES); do \
	  if ! grep -qx "$$file" rtl/hsl_files.f; then \
	    echo "filelist: $$file is not in rtl/hsl_files.f"; missing=1; \
	  fi; \
	done; \
	exit $$missing

# Synthesis lint with the SRAM macros mapped
elab: tools-check $(ELAB_STAMPS)
	@test -n "$(ELAB_STAMPS)" || { echo "elab: no module in rtl"; exit 1; }
	@echo "elab: $(words $(ELAB_STAMPS)) targets clean"

elab-modules: tools-check $(ELAB_MODULE_STAMPS)
	@echo "elab: $(words $(ELAB_MODULE_STAMPS)) modules clean"

SYNTH_MODEL_ARGS := $(foreach model,$(SRAM_MODELS),--model $(model))

$(BUILD)/elab/build_%: FORCE
	@mkdir -p $(@D)
	@echo "elab: $(TOP) $* build"
	@$(SYNTH_LINT) $(TOP) $@.log $(SYNTH_MODEL_ARGS) -- +define+HSL_RAM_MACROS -f rtl/hsl_$*.f \
	  || { cat $@.log; exit 1; }

$(BUILD)/elab/module_%: FORCE
	@mkdir -p $(@D)
	@echo "elab: $*"
	@$(SYNTH_LINT) $* $@.log $(SYNTH_MODEL_ARGS) -- +define+HSL_RAM_MACROS $(MODULE_SOURCES) \
	  || { cat $@.log; exit 1; }

# Unit and top-level tests in the simulator (TESTS="unit/common top/latency" picks some). The whole
# suite also runs the known-failure check.
test: tools-check
	@status=0; \
	dv/run_tests.sh $(TESTS) || status=1; \
	$(if $(TESTS),,$(MAKE) --no-print-directory test-known-failures || status=1;) \
	exit $$status

# A listed test that also fails for another reason must fail. The case list gives the latency row of
# edge_columns_latency to a run of that test that the cycle watchdog stops during bring-up.
KNOWN_CASES := dv/tests/cases/known_failures
KNOWN_RESULT := $(BUILD)/known-failures/tests/top_edge_columns_latency_watchdog.result

test-known-failures: tools-check
	@echo "known failures: a listed test stopped by the watchdog must fail"
	@rm -rf $(dir $(KNOWN_RESULT))
	@status=0 verdict="" reason=""; \
	BUILD=$(BUILD)/known-failures CASE_DIR=$(KNOWN_CASES) KNOWN_FAILURES=$(KNOWN_CASES)/known_failures.txt \
	  dv/run_tests.sh --exact top/edge_columns_latency_watchdog || status=$$?; \
	[[ ! -f $(KNOWN_RESULT) ]] || IFS=$$'\t' read -r verdict _ reason <$(KNOWN_RESULT); \
	if ((status == 1)) && [[ $$verdict == FAIL && $$reason == *"not listed, the first: TEST FAILED: no progress"* ]]; then \
	  echo "known failures: passed, the watchdog failed the listed test"; \
	else \
	  echo "known failures: FAILED, expected FAIL on the watchdog, saw $${verdict:-no result} $$reason"; \
	  exit 1; \
	fi

# The same tests built in Verilator, which also measures coverage
test-verilator: tools-check
	@dv/run_tests.sh --verilator $(TESTS)

.PHONY: coverage coverage-ci

# Line, branch and cover-point coverage of the RTL over every test
# (COVERAGE_ARGS="--resume PATTERN" adds tests to an earlier run)
coverage: tools-check
	@dv/coverage/run.sh $(COVERAGE_ARGS)

# The same over the tests of dv/coverage/ci_tests.txt, the CI selection
# (COVERAGE_ARGS="--files rtl/back/" also lists the files of one folder)
# The unit benches verilate two at a time once the top-level bench has been
# verilated, because some take 3.7 GB each and the top-level verilation 11 GB,
# beside the simulations of the test step
coverage-ci: tools-check
	@UNITS_AFTER_TOP=1 BUILD_JOBS=2 dv/coverage/run.sh --tests dv/coverage/ci_tests.txt $(COVERAGE_ARGS)

# Formal proofs
formal: tools-check $(FORMAL_STAMPS)
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proof in dv/formal"; exit 1; }
	@echo "formal: $(words $(FORMAL_STAMPS)) proofs passed"

$(BUILD)/formal/%: FORCE
	@mkdir -p $(@D)
	@echo "formal: $*"
	@rm -rf $@
	@status=0; start=$$SECONDS; \
	sby -f -d $@ dv/formal/$*.sby >$@.log 2>&1 || status=$$?; \
	if ((status == 0)) && grep -q 'DONE (PASS' $@.log; then \
	  echo "formal: $* passed in $$((SECONDS - start)) s ($$(grep -o 'summary: engine.*' $@.log | head -1))"; \
	else \
	  tail -30 $@.log; echo "formal: $* FAILED (status $$status)"; exit 1; \
	fi

.PHONY: seu-full

# The full upset run of 20,000 flips, too long for CI
seu-full: tools-check
	@CASE_DIR=dv/tests/cases/long SIM_TIMEOUT=$${SIM_TIMEOUT:-7200} dv/run_tests.sh top/seu_full

.PHONY: sram-flips-full

# Double flips in every kind of SRAM over 200 crossings, too long for CI
sram-flips-full: tools-check
	@CASE_DIR=dv/tests/cases/long SIM_TIMEOUT=$${SIM_TIMEOUT:-7200} dv/run_tests.sh top/sram_double_flips_full

.PHONY: mutants

# Planted one-line RTL faults, each run against its test (MUTANTS="M01 M02" picks some)
mutants: tools-check
	@dv/mutants/run.sh $(MUTANTS)

tools-check:
	@for tool in $(TEAM_TOOLS) verilator slang sby yosys; do \
	  command -v $$tool >/dev/null \
	    || { echo "$$tool is not on PATH; it comes with the machine image"; exit 1; }; \
	done
	@test -d "$(PDK_ROOT)/ihp-sg13g2" \
	  || { echo "PDK_ROOT must name the folder that holds the ihp-sg13g2 kit"; exit 1; }

clean:
	rm -rf $(BUILD)

FORCE:

include syn/synth.mk

SYNTH_DIR := $(BUILD)/synth
SYNTH_NETLIST := $(SYNTH_DIR)/$(SYNTH_TOP).v
SYNTH_THREADS ?= 2

.PHONY: synth synth-timing synth-tools-check

# Synthesis of the default build, timed at both corners. It runs for tens of
# minutes, so it stays outside the per-landing CI.
synth: tools-check synth-tools-check
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILELIST=$(SYNTH_FILELIST) SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_STAGES=$(SYNTH_STAGES) \
	  SYNTH_KEEP_MODULES="$(SYNTH_KEEP_MODULES)" \
	  SYNTH_LIBS="$(SYNTH_CELL_LIB_$(SYNTH_MAP_CORNER)) $(SYNTH_MACRO_LIBS_$(SYNTH_MAP_CORNER))" \
	  SYNTH_LEFS="$(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS)" \
	  $(SYNTH_RUN) $(SYNTH_DIR)
	@$(MAKE) --no-print-directory synth-timing

# Timing of the synthesized netlist at every corner, and the summary
synth-timing: synth-tools-check
	@test -s $(SYNTH_NETLIST) || { echo "synth: no netlist in $(SYNTH_DIR); run make synth"; exit 1; }
	@$(foreach corner,$(SYNTH_CORNERS),\
	  TIMING_TOP=$(SYNTH_TOP) TIMING_NETLIST=$(SYNTH_NETLIST) TIMING_SDC=$(SYNTH_SDC) \
	  TIMING_SCRIPT=$(SYNTH_TIMING_TCL) \
	  TIMING_LIBS="$(SYNTH_CELL_LIB_$(corner)) $(SYNTH_MACRO_LIBS_$(corner))" \
	  $(STA_RUN) $(corner) $(SYNTH_DIR)/timing_$(corner).rpt;)
	@$(SYNTH_REPORT) $(SYNTH_DIR) $(SYNTH_CORNERS)

synth-tools-check:
	@for tool in $(SYNTH_TOOLS); do \
	  command -v $$tool >/dev/null \
	    || { echo "$$tool is not on PATH; it comes with the machine image"; exit 1; }; \
	done
	@test -d "$(PDK_ROOT)/ihp-sg13g2" \
	  || { echo "PDK_ROOT must name the folder that holds the ihp-sg13g2 kit"; exit 1; }

.PHONY: synth-unit

# One unit synthesized alone, with the kept units below it built apart, and its
# table of cells, flops and macros (make synth-unit UNIT=hsl_cluster_layer)
UNIT ?= hsl_cluster_layer
SYNTH_UNIT_KEEP ?= $(filter-out $(UNIT),$(SYNTH_UNIT_KEEP_$(UNIT)))
SYNTH_UNIT_DIR := $(BUILD)/synth-unit/$(UNIT)

synth-unit: tools-check synth-tools-check
	@SYNTH_TOP=$(UNIT) SYNTH_FILELIST=$(EQUIV_FILELIST) SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	  SYNTH_SDC=$(SYNTH_UNIT_SDC) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_STAGES=0 SYNTH_KEEP_MODULES="$(SYNTH_UNIT_KEEP)" \
	  SYNTH_LIBS="$(SYNTH_CELL_LIB_$(SYNTH_MAP_CORNER)) $(SYNTH_MACRO_LIBS_$(SYNTH_MAP_CORNER))" \
	  SYNTH_LEFS="$(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS)" \
	  $(SYNTH_RUN) $(SYNTH_UNIT_DIR)
	@$(SYNTH_REPORT) --area $(SYNTH_UNIT_DIR)

.PHONY: gate-tmr gate-seu gate-reset

# Units whose routed netlists of make pnr-unit replace the RTL of every instance
# with the same parameters in the gate runs, each as UNIT or
# UNIT:NAME=VALUE[,NAME=VALUE] (GATE_UNITS="hsl_framer hsl_cluster_store:Layer=0").
# Empty, the gate runs take the synthesized netlist of the whole design.
GATE_UNITS ?=
GATE_UNIT_NETLISTS = $(foreach unit,$(GATE_UNITS),$(unit)@$(call pnr_final,$(unit)))
GATE_ENV = NETLIST=$(SYNTH_NETLIST) GATE_UNIT_NETLISTS="$(GATE_UNIT_NETLISTS)"

# Every copy bit of the triplicated registers against its flop in the netlist
gate-tmr: tools-check synth-tools-check
	@$(GATE_ENV) dv/gate/run.sh tmr

# Replay of one recorded top-level case on the synthesized netlist with upsets
# in triplicated flops, outside the per-landing CI
gate-seu: tools-check synth-tools-check
	@$(GATE_ENV) dv/gate/run.sh seu

# The synthesized netlist started from unknown state through reset
gate-reset: tools-check synth-tools-check
	@$(GATE_ENV) dv/gate/run.sh reset

.PHONY: equiv-units

# Netlist against RTL for the smaller units, each synthesized alone. Every unit
# is run, and any result other than a proof fails the target.
equiv-units: tools-check synth-tools-check
	@test -n "$(EQUIV_UNITS)" || { echo "equiv: no unit in EQUIV_UNITS"; exit 1; }
	@failed=""; \
	for entry in $(EQUIV_UNITS); do \
	  unit=$${entry%%:*}; param=$${entry#$$unit}; param=$${param#:}; \
	  echo "equiv: $$entry"; \
	  EQ_FILELIST=$(EQUIV_FILELIST) EQ_DEFINES="$(SYNTH_DEFINES)" \
	    EQ_LIBS="$(SYNTH_CELL_LIB_$(SYNTH_MAP_CORNER)) $(SYNTH_MACRO_LIBS_$(SYNTH_MAP_CORNER))" \
	    EQ_LEFS="$(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF)" EQ_DONT_USE="$(SYNTH_DONT_USE)" \
	    $(EQ_UNIT) $$unit $(BUILD)/equiv/$$unit$${param:+-$${param//,/-}} $${param:+-G$${param//,/ -G}} \
	    || failed="$$failed $$entry"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: FAILED:$$failed"; exit 1; fi; \
	echo "equiv: every unit proved equivalent"

.PHONY: pnr pnr-unit pnr-tools-check

# Units laid out by make pnr, each as UNIT or UNIT:NAME=VALUE[,NAME=VALUE]
# with the parameters of its instance in the default build. The full design is too large for
# the layout flow on one machine, so it is laid out unit by unit, and every module that holds
# logic lies in one of these units (doc/layout.rst). A parameter is given wherever the default
# build sets it to other than the module default, and an instance parameter that changes
# the netlist beyond a constant gets one entry per distinct netlist: the clusterers of the
# first and last bus and the correlator lanes of the first and last region have no
# neighbour on one side, and the inner ones differ from each other only in constants.
PNR_UNITS ?= hsl_reset_sync hsl_top_ctrl:NumSeuSources=14 hsl_crossing_ctrl:TriggerEnable=1 \
  hsl_slow_ctrl hsl_histogram_ctrl hsl_spy hsl_raw_sender hsl_trigger \
  hsl_front_layer:Layer=0 hsl_front_layer:Layer=1 \
  hsl_clusterer:Bus=0 hsl_clusterer:Bus=3 hsl_clusterer:Bus=7 \
  hsl_boundary_merger hsl_cluster_body_queue hsl_cluster_body_stage hsl_cluster_layer_ctrl \
  hsl_cluster_store:Layer=0 hsl_cluster_store:Layer=1 hsl_correlation_ctrl \
  hsl_correlator_lane:Region=0 hsl_correlator_lane:Region=3 hsl_correlator_lane:Region=7 \
  hsl_table_lane hsl_table_ctrl hsl_packer_stage hsl_framer
PNR_UNIT ?= $(firstword $(PNR_UNITS))
PNR_CORES ?= 3
PNR_SETTINGS := syn/pnr/config.mk

pnr_comma := ,
pnr_top = $(firstword $(subst :, ,$(1)))
pnr_param = $(subst $(pnr_comma), ,$(word 2,$(subst :, ,$(1))))
pnr_name = $(call pnr_top,$(1))$(subst =,,$(subst $(pnr_comma),-,$(if $(word 2,$(subst :, ,$(1))),-$(word 2,$(subst :, ,$(1))))))
pnr_final = $(BUILD)/pnr/$(call pnr_name,$(1))/flow/results/ihp-sg13g2/$(call pnr_top,$(1))/base/6_final.v

PNR_TOP := $(call pnr_top,$(PNR_UNIT))
PNR_PARAM := $(call pnr_param,$(PNR_UNIT))
PNR_DIR := $(BUILD)/pnr/$(call pnr_name,$(PNR_UNIT))
PNR_NETLIST := $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_RESULTS := $(PNR_DIR)/flow/results/ihp-sg13g2/$(PNR_TOP)/base
PNR_SUMMARY := $(PNR_DIR)/flow/reports/ihp-sg13g2/$(PNR_TOP)/base/unit_summary.rpt

# Units that make pnr starts first, largest first, so that the long runs
# overlap when PNR_JOBS units are laid out side by side
PNR_FIRST ?= hsl_clusterer:Bus=3 hsl_clusterer:Bus=0 hsl_trigger \
  hsl_front_layer:Layer=1 hsl_front_layer:Layer=0 hsl_clusterer:Bus=7 \
  hsl_cluster_store:Layer=1 hsl_correlator_lane:Region=3 hsl_correlator_lane:Region=7 \
  hsl_correlator_lane:Region=0
PNR_JOBS ?= 1

# Synthesis, layout, summary and equivalence of every unit, PNR_JOBS at a
# time. Every unit is run, and a unit that misses timing, DRC or the proof
# fails the target.
pnr: tools-check synth-tools-check pnr-tools-check
	@test -n "$(PNR_UNITS)" || { echo "pnr: no unit in PNR_UNITS"; exit 1; }
	@start=$$SECONDS; \
	mkdir -p $(BUILD)/pnr; \
	rm -f $(BUILD)/pnr/failed.txt; \
	printf '%s\n' $(filter $(PNR_UNITS),$(PNR_FIRST)) $(filter-out $(PNR_FIRST),$(PNR_UNITS)) \
	  | xargs -P $(PNR_JOBS) -I {} bash -c '$(MAKE) --no-print-directory pnr-unit PNR_UNIT={} \
	  || echo {} >>$(BUILD)/pnr/failed.txt'; \
	failed=$$(cat $(BUILD)/pnr/failed.txt 2>/dev/null || true); \
	echo "pnr: unit cells flops macros die_mm2 util_pct setup_slow setup_fast hold_slow hold_fast drc antenna equal seconds"; \
	for entry in $(PNR_UNITS); do \
	  name=$${entry/:/-}; name=$${name//=/}; name=$${name//,/-}; \
	  row=$$(cat $(BUILD)/pnr/$$name/row.txt 2>/dev/null || true); \
	  if [ -z "$$row" ]; then \
	    echo "pnr: $$entry no result"; failed="$$failed $$entry"; \
	  elif [ $$(echo "$$row" | wc -w) -ne 15 ]; then \
	    echo "pnr: $$entry malformed row: $$row"; failed="$$failed $$entry"; \
	  else \
	    echo "$$row"; \
	  fi; \
	done; \
	failed=$$(echo $$failed | tr ' ' '\n' | sort -u | xargs); \
	echo "pnr: $(words $(PNR_UNITS)) units in $$((SECONDS - start)) s"; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED: $$failed"; exit 1; fi; \
	echo "pnr: every unit closed at both corners and proved equal"

# One unit (PNR_UNIT=UNIT or UNIT:NAME=VALUE[,NAME=VALUE])
pnr-unit: pnr-tools-check
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@start=$$SECONDS; \
	echo "pnr: $(PNR_UNIT): synthesis"; \
	{ $(foreach param,$(PNR_PARAM),echo "-G$(param)";) echo "-f $(EQUIV_FILELIST)"; } >$(PNR_DIR)/files.f; \
	SYNTH_TOP=$(PNR_TOP) SYNTH_FILELIST=$(PNR_DIR)/files.f SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	  SYNTH_SDC=$(SYNTH_UNIT_SDC) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_EFFORT=medium SYNTH_STAGES=1 SYNTH_KEEP_MODULES= \
	  SYNTH_LIBS="$(SYNTH_CELL_LIB_$(SYNTH_MAP_CORNER)) $(SYNTH_MACRO_LIBS_$(SYNTH_MAP_CORNER))" \
	  SYNTH_LEFS="$(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS)" \
	  $(SYNTH_RUN) $(PNR_DIR)/synth; \
	echo "pnr: $(PNR_UNIT): layout, log in $(PNR_DIR)/flow.log"; \
	status=0; \
	$(MAKE) --no-print-directory -f $(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_SETTINGS)) \
	  WORK_HOME=$(abspath $(PNR_DIR))/flow PNR_TOP=$(PNR_TOP) NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_ARGS) >$(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	if ((status != 0)); then tail -30 $(PNR_DIR)/flow.log; echo "pnr: $(PNR_UNIT): layout FAILED"; exit 1; fi; \
	test -s $(PNR_SUMMARY) || { echo "pnr: $(PNR_UNIT): no summary $(PNR_SUMMARY)"; exit 1; }; \
	sed 's/^/pnr: $(PNR_UNIT): /' $(PNR_SUMMARY); \
	echo "pnr: $(PNR_UNIT): equivalence of the routed netlist"; \
	equal=no; \
	EQ_NETLIST=$(abspath $(PNR_RESULTS))/6_final.v EQ_STAGES=$(abspath $(PNR_DIR))/synth/stages \
	  EQ_FILELIST=$(EQUIV_FILELIST) EQ_DEFINES="$(SYNTH_DEFINES)" \
	  EQ_LIBS="$(SYNTH_CELL_LIB_$(SYNTH_MAP_CORNER)) $(SYNTH_MACRO_LIBS_$(SYNTH_MAP_CORNER))" \
	  $(EQ_UNIT) $(PNR_TOP) $(PNR_DIR)/equiv $(addprefix -G,$(PNR_PARAM)) && equal=yes; \
	awk -v name=$(PNR_UNIT) -v equal=$$equal -v seconds=$$((SECONDS - start)) ' \
	  { value[$$1] = $$2; second[$$1] = $$3 } \
	  END { \
	    split("cells flops macros die_area_mm2 utilisation_pct setup_slow setup_fast hold_slow hold_fast drc antenna result", keys, " "); \
	    for (i = 1; i <= 12; i++) if (!(keys[i] in value) || value[keys[i]] == "") { print "pnr: " name ": summary lacks " keys[i]; exit 1 } \
	    for (i = 1; i <= 11; i++) if (value[keys[i]] !~ /^-?[0-9.]+$$/) { print "pnr: " name ": " keys[i] " is not a number: " value[keys[i]]; exit 1 } \
	    for (i = 6; i <= 9; i++) if (second[keys[i]] !~ /^-?[0-9.]+$$/) { print "pnr: " name ": " keys[i] " has no total: " second[keys[i]]; exit 1 } \
	    printf "pnr: %s %s %s %s %s %s %s/%s %s/%s %s/%s %s/%s %s %s %s %d\n", name, value["cells"], value["flops"], \
	      value["macros"], value["die_area_mm2"], value["utilisation_pct"], \
	      value["setup_slow"], second["setup_slow"], value["setup_fast"], second["setup_fast"], \
	      value["hold_slow"], second["hold_slow"], value["hold_fast"], second["hold_fast"], \
	      value["drc"], value["antenna"], equal, seconds; \
	    if (value["result"] != "met" || equal != "yes") exit 1 \
	  }' $(PNR_SUMMARY) | tee $(PNR_DIR)/row.txt

pnr-tools-check:
	@for tool in $(PNR_TOOLS); do \
	  command -v $$tool >/dev/null \
	    || { echo "$$tool is not on PATH; it comes with the machine image"; exit 1; }; \
	done
	@test -f "$(PNR_FLOW)" \
	  || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
