SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = pls_ldpc_top
export DESIGN_NICKNAME = pls_ldpc
export PLATFORM = asap7

export SDC_FILE = $(SYN_DIR)pls_ldpc_pnr.sdc

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The flow keeps the netlist's units as modules through layout, so that the routed netlist has
# the hierarchy of the synthesized one that it is compared with.
export OPENROAD_HIERARCHICAL = 1

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
# Channels of 6 um between macros leave room for the 210 edge pins of each register file.
export MACRO_PLACE_HALO = 6 6
# The macros are then moved onto the M4 and M5 tracks of their pins, or the router's vias into
# the pins reach the macros' own supply straps.
export POST_MACRO_PLACE_TCL = $(SYN_DIR)pls_ldpc_macro_grid.tcl

# Hold is repaired with 10 ps to spare, because nothing repairs it after detailed routing, which
# takes a few picoseconds from the register files' 50 ps hold on their write addresses.
export HOLD_SLACK_MARGIN = 10

# The reset register's fan-out is timed from the clock tree step on.
export PRE_CTS_TCL = $(SYN_DIR)pls_ldpc_reset.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)pls_ldpc_signoff.tcl
