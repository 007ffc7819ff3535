# Place and route on ASAP7 under OpenROAD-flow-scripts: one unit of the agent
# at full size, named by DESIGN_NAME and DESIGN_NICKNAME, or the whole agent
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= tst_l2c
export DESIGN_NICKNAME ?= tst_l2c

# The netlist comes from our own synthesis, so the flow's Yosys step only copies it
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/pnr_$(DESIGN_NICKNAME)/synth/$(DESIGN_NAME).v
export SDC_FILE = $(SYN_DIR)/tst_l2c.sdc

# A unit laid out alone takes the port budgets of its place in the agent
export UNIT_BUDGETS = $(wildcard $(SYN_DIR)/budgets/$(DESIGN_NICKNAME).sdc)

# RAM macros
MACRO_NAMES := $(shell sed -n 's/^module \(fake[a-z0-9_]*\).*/\1/p' $(SYN_DIR)/asap7_macros.sv)
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Every RAM pin sits on M4 along one long edge, 523 of them on a data macro,
# and leaves sideways. Global routing overflows beside those edges: 12 um at
# the sides cut the overflow by a sixth against 5 um all round.
export MACRO_PLACE_HALO ?= 12 4

# Macros stay this far inside the core, clear of the pins on the die edge
export MACRO_EDGE_CLEARANCE ?= 25

# The register files of the snoop engines (snoop0, snoop1) and of the tag
# array are moved off the via tracks at their pin edges by
# syn/macro_pin_tracks.tcl. The first layouts left 204 of the snoop engine's
# 210 router violations and most of the tag array's 4,306 there.
ifneq ($(filter snoop% tag,$(DESIGN_NICKNAME)),)
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_pin_tracks.tcl
endif

# The tag array still had 34 router violations after that, where the vias of
# neighbouring pins met on the M5 track at the pin edge. M3 and M5 are kept
# out of a strip along each pin edge (syn/macro_pin_keepout.tcl), so the vias
# move out along the pins' own M4 tracks.
ifeq ($(DESIGN_NICKNAME),tag)
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/macro_pin_keepout.tcl
endif

# Slow corner for setup, fast corner for hold. The macros have one Liberty
# view each, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Each corner is timed in a mode of its own, so that the port clock can take
# the latency of each corner's clock tree (syn/corner_modes.tcl). The
# platform sets its own hook later, which that file sources.
override export PLATFORM_TCL = $(SYN_DIR)/corner_modes.tcl

# The whole agent's layout keeps its units as modules, so that its routed
# netlist can be proved unit by unit
export OPENROAD_HIERARCHICAL ?= 0

# Floorplan. A unit's die is sized by its ports rather than its cells (the
# ring stop has 4,629 pins), hence the low utilization.
export CORE_UTILIZATION ?= 20

# The MSHR file has six times the ring stop's cell area for a third more
# pins, and its paths from port to port need the shorter wires of a denser die
ifeq ($(DESIGN_NICKNAME),mshr)
export CORE_UTILIZATION = 40
endif

# The same holds for the snoop engines, whose paths from port to port gained
# about 150 ps at 40% and 55% against 20%
ifneq ($(filter snoop%,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION = 50
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# A free site each side of every cell eases pin access on the lower metals
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# A unit has thousands of ports for few cells, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is fixed at the fast corner with a little margin for the routed wires
export HOLD_SLACK_MARGIN ?= 10

# Hooks
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(SYN_DIR)/macro_fence.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/data_pins_only.tcl
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_summary.tcl
