# Place and route of one unit or of the reduced block on the asap7 platform.
# The caller names the top (DESIGN_NAME), its synthesized netlist
# (SYNTH_NETLIST_FILES) and the work folder (WORK_HOME).

export PLATFORM = asap7

export DESIGN_NAME ?= wk_siso_array
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_CONFIG_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export SDC_FILE = $(SYN_CONFIG_DIR)/wk_fec.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Memory macros
FAKERAM_NAMES = fakeram_64x20 fakeram_64x22 fakeram_32x46 fakeram7_64x28 \
  fakeram7_128x64 fakeram_256x64 fakeram_256x128 fakeram_512x8 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach name,$(FAKERAM_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(FAKERAM_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners: setup at WC, hold at BC as well
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Supply grid, and rows and macros kept clear of its straps
export PDN_TCL = $(SYN_CONFIG_DIR)/pnr_grid.tcl
export TAPCELL_TCL = $(SYN_CONFIG_DIR)/pnr_tapcell.tcl

export HOLD_SLACK_MARGIN ?= 0
export SETUP_SLACK_MARGIN ?= 0
