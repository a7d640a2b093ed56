# ============================================================================
# config.mk : layout settings of the layout build
# ============================================================================

export PLATFORM    = asap7
export DESIGN_NAME = stl_top

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Sources stand for the flow's records only, since the netlist is given
export VERILOG_FILES = $(SYN_DIR)/../rtl/stl_top.v
export SDC_FILE      = $(SYN_DIR)/stl_top.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Register-file macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# The fake macros have no GDS
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Pins are entered on M4 from outside, see macro_pins.tcl
export POST_PDN_TCL     = $(SYN_DIR)/macro_pins.tcl

# Outputs get their hold padding against the routed clock tree, see
# output_hold.tcl. The flow clears SDC_FILE before that step, so the hook
# reads the constraints under a name of its own.
export POST_CTS_TCL     = $(SYN_DIR)/output_hold.tcl
export PORT_SDC_FILE    = $(SDC_FILE)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# At a density of 0.55 the global route of the RTL with state sync ended
# congested in run 13, so cells are spread a little more
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50
export TNS_END_PERCENT  = 100

# Hold repair aims 15 ps past zero, because the detailed route leaves macro
# input pins a few ps below the repaired hold slack at BC (-0.89 ps with no
# margin, -2.56 ps with 5 ps, and -3.32 ps with 10 ps once the connection
# count unit was added). A 20 ps margin met hold as well but added about
# twice the hold buffers.
export HOLD_SLACK_MARGIN = 15
