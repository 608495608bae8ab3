# Tool commands of the flow. Everything outside tools/ reaches the tools
# through these variables.

# Team tools that lint, test and elab need on PATH
CI_TOOLS := poppy gatesyn

# Simulation: self-running SystemVerilog testbenches compile and run in one
# step, C++ harnesses go through the Verilator-compatible front end. @SEED@
# is replaced by the runner's seed.
SIM_SV ?= poppy sim
SIM_SV_SEED ?= --seed @SEED@ --two-state=random:@SEED@
SIM_VERILATE ?= poppy verilate

# Elaboration check
ELAB ?= tools/elab.sh

# Synthesis
SYNTH ?= gatesyn
SYNTH_VERSION ?= gatesyn --version
SYNTH_SCRIPT ?= tools/synth_units.tcl

# Layout: the stock flow runs with the router in OpenROAD's place
PNR_EXE ?= $(shell command -v laypnr)

# Equivalence of a routed netlist with its RTL
EQUIV ?= tools/equiv.sh

# Gate-level simulation of a netlist with the kit's cell models, four-state
SIM_GATES ?= poppy sim -nospecify

# Per-unit slack table from the synthesis reports
SYNTH_TABLE ?= tools/synth_table.py

# Top-level tests of the C++ bench on a synthesized netlist
GATES_TOP ?= tools/gates_top.sh
