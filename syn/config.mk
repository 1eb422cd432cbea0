# Tokay-LSU on ASAP7

TKY_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME ?= tky_lsu
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources
export VERILOG_FILES        ?= $(addprefix $(TKY_REPO)/,$(filter-out -% +%,$(shell sed "s#//.*##" $(TKY_REPO)/rtl/tky_lsu.f)))
export VERILOG_INCLUDE_DIRS  = $(TKY_REPO)/rtl
export VERILOG_DEFINES       = -D TKY_ASAP7_MACROS
export SDC_FILE              = $(TKY_REPO)/syn/constraints.sdc
export TKY_PORT_BUDGETS      = $(TKY_REPO)/syn/port_budgets.csv
export TKY_MACRO_PORTS       = $(TKY_REPO)/syn/macro_ports.csv

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export ADDER_MAP_FILE    :=

# Skip FSM extraction, because it stalls on the full block
export SYNTH_ARGS = -noabc -nofsm
export SYNTH_CANONICALIZE_TCL = $(TKY_REPO)/syn/scripts/synth_no_fsm.tcl

# Map the top and the wiring-only parents with the units as blackboxes. The
# units are mapped alone and joined to this netlist afterwards.
include $(TKY_REPO)/syn/units.mk
ifeq ($(DESIGN_NAME),tky_lsu)
export SYNTH_BLACKBOXES = $(SYNTH_UNITS)
endif

# Raise the unroll budget, because the queue searches unroll past 4,000 steps
export SYNTH_SLANG_ARGS = --unroll-limit=200000

# Register file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Leave die edge for the 13,000 pins of the data bank buses when the unit is laid out alone
ifeq ($(DESIGN_NAME),tky_l1_data)
export CORE_UTILIZATION = 15
endif

# Leave die edge for the ports of units that have few cells per pin
ifneq ($(filter $(DESIGN_NAME),tky_ld_pipe),)
export CORE_UTILIZATION = 25
endif

# tky_l2_if has 2,735 pins, which need a die perimeter of 263 um; 40% gives
# 212 um and 20% gives 300 um
ifeq ($(DESIGN_NAME),tky_l2_if)
export CORE_UTILIZATION = 20
endif

# Flow threads
export NUM_CORES ?= 2
