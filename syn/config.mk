# =============================================================================
# config.mk : layout flow settings for cbr_top on asap7
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME     = cbr_top
export DESIGN_NICKNAME = cbr_top
export PLATFORM        = asap7

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

export SDC_FILE = $(SYN_DIR)/cbr_top.sdc

# The flow starts from the netlist of the synthesis step, so its own
# synthesis only copies this file.
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/synth/cbr_top.v)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The core is sized from the netlist, macros included, at half utilization,
# so it follows the design as units are added.
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# The golden line RAM of the margin BIST is two 256 x 128 macros, and the
# read-disturb counters of the main sectors are one 128 x 64 register file
# per bank, two counters a row. They have a single timing corner, which
# serves at both corners, and no GDS.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The macros have fixed places. Left to the macro placer, the two register
# files ended side by side in the bottom left corner, where the router could
# not close the spacing around the pins of the inner one.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# The resizer repairs setup to a margin, and on every failing endpoint, so
# that the detailed route's extra wire does not leave the slow corner short.
export SETUP_SLACK_MARGIN = 40
export TNS_END_PERCENT    = 100
