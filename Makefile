# Aljanah-RX build, lint and test targets. Tool commands come from tools/tools.mk.

include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
NPROC := $(shell nproc)

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

DESIGN_LIST := rtl/ajr.f
DESIGN_TOP := ajr_top
SYNTH_TOP ?= $(DESIGN_TOP)
MACRO_MODELS := $(wildcard rtl/macro/*.sv)

# Builds that are linted and elaborated, as TOP:FILE-LIST
BUILDS := ajr_top:rtl/ajr.f ajr_top_p32_l2:dv/builds/ajr_top_p32_l2.f

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

# ASAP7 slow corner with the macros last, since the first library sets the units
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_128x64.lib
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC := syn/ajr_synth.sdc
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SEED ?= 0

# Margins that synthesis builds for and its reports leave out, on the shipped top and the lane,
# and those of the shared units on the shipped top alone
SYNTH_MARGINS ?= $(if $(filter $(DESIGN_TOP) ajr_lane,$(SYNTH_TOP)),syn/synth_margins.txt) \
  $(if $(filter $(DESIGN_TOP),$(SYNTH_TOP)),syn/synth_margins_top.txt)

# Share of the period that the shipped top is built for. Synthesis trades any time that a path
# has to spare for area, so the paths of the shipped top sat at zero in the layout estimate, the
# margined ones too, and a register that drives a port of the lane into logic on the far side
# sat below it. Built for 96% of the period, the lane keeps about 95 ps and the shared units
# about 39 ps of the clock in the estimate. The reports still time against the clock.
SYNTH_PERIOD_SHARE ?= $(if $(filter $(DESIGN_TOP),$(SYNTH_TOP)),0.96)

# Three threads on the shared machine. The netlist does not depend on the count.
SYNTH_THREADS ?= 3

# Signals between units whose paths the shipped build's table reports
SYNTH_SIGNALS ?= $(if $(filter $(DESIGN_TOP),$(SYNTH_TOP)),syn/unit_signals.txt)

# Each physical lane is built once and reused, which keeps the full-size run
# within the memory of one machine.
SYNTH_KEEP ?= ajr_lane

# Worst path of every unit (unit_paths.txt), which takes minutes a unit on
# the shipped build
SYNTH_PATHS ?= $(if $(SYNTH_KEEP),0,1)

# Units that the slack table of the full design must show
LANE_UNITS := frontend ffe slicer adapt mlse cdr health marker
SYNTH_UNITS ?= '(top)' $(addprefix u_lane/u_,$(LANE_UNITS)) u_csr u_freq_share u_lane_mgr \
  u_deskew u_xbar u_eye_hist

COVERAGE_TARGET := 90

.PHONY: help lint test test-long test-runner elab synth synth-repeat coverage coverage-report formal mutants model pnr \
  pnr-unit gates gates-unit gates-top clean check-tools format-check

help:
	@echo "targets: lint test test-long test-runner elab synth synth-repeat coverage coverage-report formal mutants model pnr gates clean"
	@echo "         check-tools format-check (tools are listed in tools/README.rst)"

check-tools:
	@missing=0; \
	for tool in $(CI_TOOLS) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(VERIBLE_FORMAT) sby eqy g++ make timeout; do \
	  if command -v $$tool >/dev/null; then echo "found $$tool"; \
	  else echo "MISSING: $$tool is not on PATH"; missing=1; fi; \
	done; exit $$missing

# Each build is linted by both tools as separate targets, so make -j runs
# them side by side.
#
# Verilator lints with its optimizations off. They run again on every lane
# instance of the flattened design and took half of the lint time of a
# lane, and they only take warnings away: an apparent loop that they would
# break is reported as UNOPTFLAT without them.
VERILATOR_LINT_FLAGS ?= -O0

BUILD_TOPS := $(foreach build,$(BUILDS),$(firstword $(subst :, ,$(build))))
list_of = $(word 2,$(subst :, ,$(filter $(1):%,$(BUILDS))))

# Verilator runs its whole conversion even with --lint-only, once for each
# instance, so the shipped top cost nine times a lane (367 s of CPU time and
# 7.9 GB). We lint the lane once as its own top at the shipped
# configuration, and the shipped top with the lane replaced by a shell of
# its ports. Every RTL line is still linted at the shipped parameters, and
# the small build is linted whole with its lanes.
VERILATOR_LINT_TOPS := $(filter-out $(DESIGN_TOP),$(BUILD_TOPS)) ajr_lane $(DESIGN_TOP)
LANE_SHELL := $(BUILD)/lint/shell/ajr_lane.sv

lint: $(addprefix lint-verilator-,$(VERILATOR_LINT_TOPS)) $(addprefix lint-slang-,$(BUILD_TOPS))
	@echo "lint: clean"

lint-verilator-ajr_lane:
	@echo "== lint ajr_lane at the shipped configuration (Verilator)"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LINT_FLAGS) --top-module ajr_lane $(VERILATOR_WAIVERS) \
	  -f $(DESIGN_LIST)

# The shell is the lane's module header up to the end of its port list
$(LANE_SHELL): rtl/ajr_lane.sv
	@mkdir -p $(@D)
	@{ echo "// Port shell of ajr_lane for the Verilator lint of the shipped top, made by make"; \
	  sed -n '/^module ajr_lane #(/,/^);$$/p' $<; echo; echo "endmodule"; } > $@.tmp
	@grep -q '^);$$' $@.tmp || { echo "lint: no port list found in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

$(BUILD)/lint/$(DESIGN_TOP).f: $(DESIGN_LIST) $(LANE_SHELL)
	@mkdir -p $(@D)
	grep -vx 'rtl/ajr_lane.sv' $(DESIGN_LIST) > $@
	echo $(LANE_SHELL) >> $@

lint-verilator-$(DESIGN_TOP): $(BUILD)/lint/$(DESIGN_TOP).f
	@echo "== lint $(DESIGN_TOP) with the lane's port shell (Verilator)"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LINT_FLAGS) --top-module $(DESIGN_TOP) \
	  $(VERILATOR_WAIVERS) rtl/lint/lane_shell.vlt -f $<

lint-verilator-%:
	@echo "== lint $* (Verilator)"
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LINT_FLAGS) --top-module $* $(VERILATOR_WAIVERS) \
	  -f $(call list_of,$*)

lint-slang-%:
	@echo "== lint $* (slang)"
	$(SLANG) --quiet -Werror --top $* -f $(SLANG_WAIVERS) -f $(call list_of,$*)

# The ci suite runs once, in covered builds, and each test's run gives both
# its verdict and its coverage data
test:
	@rm -rf $(BUILD)/cov $(BUILD)/coverage
	COVERAGE=1 COV_VERILATE="$(VERILATOR)" dv/run_tests.sh ci

test-long:
	dv/run_tests.sh long

# The runner's own tests, on a fixture bench that fails as each test file
# asks. The run itself fails, so each verdict is checked here.
RUNNER_VERDICTS := runner_pass:PASS runner_named:KNOWN runner_other:FAIL runner_named_then_other:FAIL \
  runner_assertion:FAIL runner_assertion_counted:FAIL runner_unnamed:FAIL

test-runner:
	@dv/run_tests.sh runner; \
	status=0; \
	for pair in $(RUNNER_VERDICTS); do \
	  name=$${pair%%:*}; \
	  want=$${pair#*:}; \
	  got=$$(cut -d' ' -f1 build/tests/$$name/result 2>/dev/null); \
	  if [[ $$got != "$$want" ]]; then echo "test-runner: $$name gave $${got:-no result}, expected $$want"; status=1; fi; \
	done; \
	if ! grep -q 'passes despite its known issue' build/tests/runner_pass/result 2>/dev/null; then \
	  echo "test-runner: runner_pass is not reported as passing despite its known issue"; status=1; \
	fi; \
	if ((status == 0)); then echo "test-runner: every verdict as expected"; fi; \
	exit $$status

# Synthesis reads the macros from their liberty files, so the simulation
# models leave the file list.
$(BUILD)/design.f: $(DESIGN_LIST)
	@mkdir -p $(@D)
	grep -v '^rtl/macro/' $< > $@

$(BUILD)/elab/%.f: $(BUILD)/design.f
	@mkdir -p $(@D)
	sed 's#^-f rtl/ajr\.f$$#-f $(BUILD)/design.f#' dv/builds/$*.f > $@

elab: $(BUILD)/design.f $(BUILD)/elab/ajr_top_p32_l2.f
	@status=0; \
	$(ELAB) $(DESIGN_TOP) $(BUILD)/design.f $(BUILD)/elab/$(DESIGN_TOP).log $(MACRO_MODELS) || status=1; \
	$(ELAB) ajr_top_p32_l2 $(BUILD)/elab/ajr_top_p32_l2.f $(BUILD)/elab/ajr_top_p32_l2.log $(MACRO_MODELS) || status=1; \
	if ((status)); then echo "elab: FAILED"; else echo "elab: clean"; fi; exit $$status

# inputs.txt names everything that the netlist depends on, so two runs whose inputs.txt match
# must give the same table
synth: $(BUILD)/design.f
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@{ echo "tool: $$($(SYNTH_VERSION))"; \
	  echo "options: top=$(SYNTH_TOP) keep=$(SYNTH_KEEP) seed=$(SYNTH_SEED) script=$(SYNTH_SCRIPT)" \
	    "period_share=$(SYNTH_PERIOD_SHARE)"; \
	  sha256sum $$(grep -v '^-' $(BUILD)/design.f) $(SYNTH_SDC) syn/ajr_top.sdc $(SYNTH_SIGNALS) $(SYNTH_MARGINS) \
	    $(SYNTH_SCRIPT) tools/synth.tcl $(SLOW_LIBS) $(MACRO_LIBS); } > $(SYNTH_DIR)/inputs.txt
	$(SYNTH) $(SYNTH_SCRIPT) top=$(SYNTH_TOP) files=$(BUILD)/design.f sdc=$(SYNTH_SDC) \
	  out=$(SYNTH_DIR) threads=$(SYNTH_THREADS) seed=$(SYNTH_SEED) libs="$(SLOW_LIBS) $(MACRO_LIBS)" \
	  dont_use="$(DONT_USE)" keep="$(SYNTH_KEEP)" paths=$(SYNTH_PATHS) signals=$(SYNTH_SIGNALS) \
	  margins="$(strip $(SYNTH_MARGINS))" $(if $(SYNTH_PERIOD_SHARE),period_share=$(SYNTH_PERIOD_SHARE)) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@cat $(SYNTH_DIR)/results.txt
	$(SYNTH_TABLE) $(SYNTH_DIR) $(SYNTH_DIR)/units.rst $(if $(SYNTH_SIGNALS),--signals $(SYNTH_SIGNALS)) \
	  $(SYNTH_UNITS)

# Two runs of make synth on the same text, which must give the same inputs, netlist and
# tables. It fails if they differ or if either run fails.
synth-repeat:
	@status=0; \
	for run in first second; do \
	  $(MAKE) --no-print-directory synth SYNTH_DIR=$(BUILD)/synth-repeat/$$run || status=1; \
	done; \
	for file in inputs.txt units.rst $(if $(SYNTH_SIGNALS),signals.rst) $(SYNTH_TOP).v; do \
	  if cmp -s $(BUILD)/synth-repeat/first/$$file $(BUILD)/synth-repeat/second/$$file; then \
	    echo "synth-repeat: $$file is the same in both runs"; \
	  else echo "synth-repeat: $$file DIFFERS or is missing"; status=1; fi; \
	done; exit $$status

# Line and branch coverage of the ci suite, the RTL's cover properties and
# the bench's cover points. dv/coverage_report.sh gives the exclusions and
# their reasons. coverage-report makes the report from the data of the last
# make test.
coverage:
	@status=0; start=$$SECONDS; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$((SECONDS - start)) s"; \
	exit $$status

coverage-report:
	@VERILATOR_COVERAGE="$(VERILATOR_COVERAGE)" dv/coverage_report.sh $(COVERAGE_TARGET)

# Proofs to run, all of formal/ unless named
FORMAL_PROOFS ?=

formal:
	@formal/run.sh $(FORMAL_PROOFS)

# One failing test decides that a mutant is killed, so the runner runs a
# mutant's tests one at a time, cheapest first, and stops at the first kill
mutants:
	@mutants/run.sh

model:
	@if [ -x model/run.sh ]; then model/run.sh; \
	else echo "model: not built yet (model/run.sh is missing)"; exit 1; fi

# Layout, unit by unit. Each unit is synthesized alone, laid out by the stock
# flow from syn/config.mk and syn/ajr_top.sdc, and its routed netlist is
# proved equal to the RTL. The check reads every report at the end. The
# nested flow gets no MAKEFLAGS, so that settings of this Makefile given on the
# command line (SYNTH_SCRIPT, for one) do not reach it. The flow is called as
# plain make rather than $(MAKE), because make runs a line that names $(MAKE)
# even under -n, and the flow would then lay the unit out for real.
FLOW_MAKE := make

# The layout check holds the list of units, so that make pnr lays out exactly the units it checks
PNR_UNITS = $(shell python3 syn/check_layout.py --list)
PNR_MACRO_UNITS := ajr_deskew_lane ajr_deskew_p32_l2 ajr_top_p32_l1
PNR_DIR = $(abspath $(BUILD))/pnr

# The worst path of each submodule takes minutes on the one-lane top and is
# left out of its synthesis reports
PNR_NO_PATHS := ajr_top_p32_l1

# Threads of each unit's synthesis and layout. Units run one at a time.
PNR_CORES ?= 4

# Wall budget in seconds of each of the two equivalence jobs of a unit. The
# timing branch's RTL took 50 minutes to prove against its synthesized netlist
# at P = 160, so it and the whole detector get two hours.
PNR_EQUIV_WALL ?= 1200
PNR_EQUIV_WALL_ajr_slicer ?= 7200
PNR_EQUIV_WALL_ajr_mlse ?= 7200
PNR_EQUIV_WALL_ajr_top_p32_l1 ?= 7200

# Memory budget in GB of the first equivalence job, none unless set. The
# one-lane top is bounded so that its proof ends with no answer, rather than
# taking the memory of the other jobs on the machine.
PNR_EQUIV_RSS_GB ?=
PNR_EQUIV_RSS_GB_ajr_top_p32_l1 ?= 16

# Units whose clears the first part of the proof checks by their form instead of by pulses. The
# one-lane top's reset synchronizer drives clears, and against the word-level reference the pulse
# rule finds it no partner, so that part ends with no answer.
PNR_PLAIN_CLEARS := ajr_top_p32_l1

# Modules that the one-lane top keeps in synthesis, with the ports of the text. Flat, synthesis
# joined and removed registers across the units' borders (the histogram's copy of the decisions
# against the timing branch's, clock recovery against frequency sharing), and the first part of
# the proof found no answer in 7,200 s. Kept, each unit is proved alone and the glue with the
# units as black boxes. The lane manager takes type parameters, which a black box can't, so it
# stays in the glue's job.
PNR_KEEP_ajr_top_p32_l1 := ajr_csr ajr_frontend ajr_ffe ajr_slicer ajr_adapt ajr_mlse ajr_cdr \
  ajr_health ajr_phase_watch ajr_marker ajr_freq_share ajr_lane_mgr ajr_deskew ajr_xbar ajr_eye_hist
PNR_EQUIV_UNITS_ajr_top_p32_l1 := $(filter-out ajr_lane_mgr,$(PNR_KEEP_ajr_top_p32_l1))

# The check takes every unit of its list, whatever PNR_UNITS was set to, and fails on a unit with
# no layout or with a report older than the stamp of this run.
pnr: $(BUILD)/pnr/design.f
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@units="$(PNR_UNITS)"; \
	test -n "$$units" || { echo "pnr: the layout check lists no units"; exit 1; }; \
	mkdir -p $(PNR_DIR); \
	touch $(PNR_DIR)/start.stamp; \
	status=0; \
	for unit in $$units; do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	python3 syn/check_layout.py --since $(PNR_DIR)/start.stamp $(PNR_DIR) | tee $(PNR_DIR)/summary.txt || status=1; \
	exit $$status

# A unit laid out at a reduced size is a wrapper in syn/ that sets its
# configuration. The one-lane top is the build of the test benches.
PNR_WRAPPERS := $(wildcard syn/*.sv) dv/top/builds/ajr_top_p32_l1.sv

$(BUILD)/pnr/design.f: $(BUILD)/design.f $(PNR_WRAPPERS)
	@mkdir -p $(@D)
	cat $< > $@
	printf '%s\n' $(PNR_WRAPPERS) >> $@

pnr-unit: $(BUILD)/pnr/design.f
	@echo "== layout of $(PNR_UNIT)"
	@rm -rf $(PNR_DIR)/$(PNR_UNIT)
	@mkdir -p $(PNR_DIR)/$(PNR_UNIT)
	$(SYNTH) $(SYNTH_SCRIPT) top=$(PNR_UNIT) files=$(BUILD)/pnr/design.f sdc=$(SYNTH_SDC) \
	  out=$(PNR_DIR)/$(PNR_UNIT)/synth threads=$(PNR_CORES) libs="$(SLOW_LIBS) $(MACRO_LIBS)" \
	  dont_use="$(DONT_USE)" keep="$(PNR_KEEP_$(PNR_UNIT))" stages=$(PNR_DIR)/$(PNR_UNIT)/stages \
	  paths=$(if $(filter $(PNR_UNIT),$(PNR_NO_PATHS)),0,1) > $(PNR_DIR)/$(PNR_UNIT)/synth.log 2>&1
	cd $(PNR_DIR)/$(PNR_UNIT) && MAKEFLAGS= $(FLOW_MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) PNR_SYN_DIR=$(abspath syn) \
	  PNR_UNIT=$(PNR_UNIT) PNR_NETLIST=$(PNR_DIR)/$(PNR_UNIT)/synth/$(PNR_UNIT).v \
	  PNR_MACROS=$(if $(filter $(PNR_UNIT),$(PNR_MACRO_UNITS)),1,0) \
	  WORK_HOME=$(PNR_DIR)/$(PNR_UNIT)/flow OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/$(PNR_UNIT)/flow.log 2>&1
	EQUIV_WALL_S=$(or $(PNR_EQUIV_WALL_$(PNR_UNIT)),$(PNR_EQUIV_WALL)) \
	  EQUIV_RSS_GB=$(or $(PNR_EQUIV_RSS_GB_$(PNR_UNIT)),$(PNR_EQUIV_RSS_GB)) \
	  EQUIV_PLAIN_CLEARS=$(if $(filter $(PNR_UNIT),$(PNR_PLAIN_CLEARS)),1,0) \
	  EQUIV_THREADS=$(PNR_CORES) EQUIV_UNITS="$(PNR_EQUIV_UNITS_$(PNR_UNIT))" \
	  EQUIV_SDC=$(SYNTH_SDC) EQUIV_DONT_USE="$(DONT_USE)" \
	  $(EQUIV) $(PNR_UNIT) $(BUILD)/pnr/design.f $(PNR_DIR)/$(PNR_UNIT)/synth/$(PNR_UNIT).v \
	  $(PNR_DIR)/$(PNR_UNIT)/flow/results/asap7/$(PNR_UNIT)/base/6_final.v \
	  $(PNR_DIR)/$(PNR_UNIT)/stages $(PNR_DIR)/$(PNR_UNIT)/equiv $(SLOW_LIBS) $(MACRO_LIBS)

# Gate-level simulation. The front end's netlist runs its unit test in four
# states from unknown registers, and the test checks that the control outputs
# are known once reset ends. The one-lane top at P = 32 is synthesized whole:
# its netlist is reset from unknown registers in four states and every control
# output and register read is checked, and then the C++ bench runs one
# top-level test on it in two states from random registers.
GATE_UNIT := ajr_frontend
GATE_TOP := ajr_top_p32_l1
GATE_TOP_FILES := dv/top/builds/ajr_top_p32_l1.sv
GATE_TOP_HARNESS := dv/top/main_p32_l1.cpp dv/model/partner.cpp dv/model/channel.cpp \
  dv/model/receiver.cpp dv/model/link_manager.cpp dv/model/checks.cpp
GATE_TOP_ARGS := +test=traffic +seed=4 +beats=5000
GATE_THREADS ?= 3
GATE_CELLS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

gates: gates-unit gates-top

gates-unit: $(BUILD)/design.f
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(BUILD)/gates/unit
	@mkdir -p $(BUILD)/gates/unit
	$(SYNTH) $(SYNTH_SCRIPT) top=$(GATE_UNIT) files=$(BUILD)/design.f sdc=$(SYNTH_SDC) \
	  out=$(BUILD)/gates/unit/synth threads=$(GATE_THREADS) libs="$(SLOW_LIBS) $(MACRO_LIBS)" \
	  dont_use="$(DONT_USE)" keep= > $(BUILD)/gates/unit/synth.log 2>&1
	$(SIM_GATES) -DAJR_GATE_LEVEL rtl/ajr_pkg.sv $(BUILD)/gates/unit/synth/$(GATE_UNIT).v $(GATE_CELLS) \
	  dv/frontend/tb_frontend.sv --top tb_frontend --seed 13 +seed=13 2>&1 | tee $(BUILD)/gates/unit/sim.log
	@grep -q "^TEST PASSED" $(BUILD)/gates/unit/sim.log || { echo "gates: FAILED"; exit 1; }
	@echo "gates: the netlist of $(GATE_UNIT) passes its unit test"

gates-top: $(BUILD)/design.f
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(BUILD)/gates/top
	@mkdir -p $(BUILD)/gates/top
	cat $(BUILD)/design.f > $(BUILD)/gates/top/design.f
	echo $(GATE_TOP_FILES) >> $(BUILD)/gates/top/design.f
	$(SYNTH) $(SYNTH_SCRIPT) top=$(GATE_TOP) files=$(BUILD)/gates/top/design.f sdc=$(SYNTH_SDC) \
	  out=$(BUILD)/gates/top/synth threads=$(GATE_THREADS) libs="$(SLOW_LIBS) $(MACRO_LIBS)" \
	  dont_use="$(DONT_USE)" keep= paths=0 > $(BUILD)/gates/top/synth.log 2>&1
	@status=0; \
	$(SIM_GATES) rtl/ajr_pkg.sv $(MACRO_MODELS) $(BUILD)/gates/top/synth/$(GATE_TOP).v $(GATE_CELLS) \
	  dv/gates/tb_top_reset.sv --top tb_top_reset --seed 13 > $(BUILD)/gates/top/reset.log 2>&1 || status=$$?; \
	tail -n 24 $(BUILD)/gates/top/reset.log; \
	if ((status)) || ! grep -qx "TEST PASSED" $(BUILD)/gates/top/reset.log; then \
	  echo "gates: reset from x FAILED"; exit 1; \
	fi
	$(GATES_TOP) $(GATE_TOP) $(BUILD)/gates/top/synth/$(GATE_TOP).v $(BUILD)/gates/top/bench \
	  $(MACRO_MODELS) $(GATE_CELLS) -- $(GATE_TOP_HARNESS) -- $(GATE_TOP_ARGS)
	@echo "gates: the netlist of $(GATE_TOP) leaves reset known and passes the bench's traffic test"

format-check:
	@status=0; \
	for file in rtl/*.sv rtl/macro/*.sv dv/builds/*.sv; do \
	  $(VERIBLE_FORMAT) --verify "$$file" >/dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
