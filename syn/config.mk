# Place and route on ASAP7 under OpenROAD-flow-scripts: the 16-set build by
# default, or one unit at full size when DESIGN_NAME names it
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= tst_l2c_build
export DESIGN_NICKNAME ?= tst_l2c_small

# The netlist comes from our own synthesis, so the flow's Yosys step only copies it
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/pnr/synth/$(DESIGN_NAME).v
export SDC_FILE = $(SYN_DIR)/tst_l2c.sdc

# RAM macros
MACRO_NAMES := $(shell sed -n 's/^module \(fake[a-z0-9_]*\).*/\1/p' $(SYN_DIR)/asap7_macros.sv)
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for setup, fast corner for hold. The macros have one Liberty
# view each, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# A unit has thousands of ports for few cells, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is fixed at the fast corner with a little margin for the routed wires
export HOLD_SLACK_MARGIN ?= 10

# Hooks
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/data_pins_only.tcl
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_summary.tcl

# The RTL misses the period by about a fifth at synthesis, so setup repair is
# bounded to keep the runtime in hand. Hold repair is not bounded.
export TNS_END_PERCENT ?= 10
export REMOVE_ABC_BUFFERS ?= 1
export SKIP_LAST_GASP ?= 1
export SKIP_INCREMENTAL_REPAIR ?= 1
