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
SYNTH_SCRIPT ?= tools/synth.tcl
