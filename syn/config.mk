# Layout of one unit on ASAP7. The Makefile's pnr target passes the unit's
# name, its synthesized netlist and its size class, and every unit is laid
# out from this file and ajr_top.sdc.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)/ajr_top.sdc

# A top has the ports of the interface chapter, and a unit has neighbours on
# the same clock tree, which set its minimum port delays
ifneq ($(filter ajr_top%,$(PNR_UNIT)),)
export AJR_MIN_DELAYS = interface
else
export AJR_MIN_DELAYS = neighbours
endif

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Deskew buffer macros, of the deskew units and the one-lane top
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. A unit with macros gets a lower utilization, since the macros
# and their halos take part of the core.
ifeq ($(PNR_MACROS),1)
CORE_UTILIZATION_DEFAULT = 30
else
CORE_UTILIZATION_DEFAULT = 45
endif

# The crossbar, the register block and the eye histogram have far more port
# bits than cells (5,570, 8,901 and 13,730), so their cores are sized for the
# pins instead. At two M4 or M5 tracks a pin, a core of side L um holds about
# 40 L pins. The adaptation unit's 2,424 pins just miss the edge of a core at
# the usual utilization.
CORE_UTILIZATION_ajr_xbar = 10
CORE_UTILIZATION_ajr_adapt = 35
CORE_UTILIZATION_ajr_csr = 3
CORE_UTILIZATION_ajr_eye_hist = 1.2
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),$(CORE_UTILIZATION_DEFAULT))

# The whole detector has about a million cells and the one-lane top about
# 674,000. Their placement is not timing-driven, to save the resizer's passes
# during placement, because timing is repaired in the clock tree stage and
# again after global route. The second repair is needed. Without it, the
# detector's hold fell short after routing at both corners (-35 ps at WC and
# -18 ps at BC).
ifneq ($(filter $(PNR_UNIT),ajr_mlse ajr_top_p32_l1),)
export GPL_TIMING_DRIVEN = 0
endif

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold is repaired against the fast corner with a small margin
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0

export NUM_CORES ?= 4

# Per-corner slack and routing figures for the layout check
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/layout_checks.tcl
