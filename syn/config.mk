# Caroni-LDPC OpenROAD flow configuration

# Design selection
SYN_DIR       := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_ROOT     := $(abspath $(SYN_DIR)/..)
export DESIGN ?= crn_dec_core
export LANES  ?= 256

export PLATFORM        = asap7
export DESIGN_NAME     = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)$(if $(LANES),_lanes$(LANES))

# Sources, resolved to absolute paths by the run script
export VERILOG_FILES     := $(shell cat $(CRN_SOURCES))
export SYNTH_HDL_FRONTEND = slang
export VERILOG_TOP_PARAMS = $(CRN_TOP_PARAMS)
export SDC_FILE           = $(SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_ARGS             = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 1667

# Leave adders to the generic mapping instead of the platform full-adder cells
export ADDER_MAP_FILE =

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros used by the RAM wrappers, and the models of blocks synthesized
# on their own below the top level
MACROS = fakeram7_256x256 \
         fakeram7_64x256 \
         fakeram7_2048x39 \
         fakeram7_256x32 \
         fakeram7_256x34 \
         fakeram7_128x64 \
         fakeram7_64x21 \
         fakeram7_64x25 \
         fakeram7_64x28 \
         fakeregfile_128x64 \
         fakeregfile_64x64 \
         fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(CRN_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib) $(CRN_BLOCK_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export SKIP_LAST_GASP    = 1

# Hold repair margin
# The repairs after the tree and after global routing time hold against
# estimated parasitics, and the extracted wires of detailed routing move the
# fast corner's hold by a few picoseconds (crn_rob missed by 4.9 ps), so both
# repairs fix hold to this margin instead of to zero.
export HOLD_SLACK_MARGIN ?= 20
# Setup is repaired to the same margin, for the same move of the routed wires
# (crn_rob's port output rob_log_lost ended at -0.6 ps at the global routing
# estimate with a margin of zero).
export SETUP_SLACK_MARGIN ?= 20

# Clock tree
# The port clock takes the built tree's insertion delay before timing repair,
# so the flow's own repair after the tree is replaced by the hook's.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_DIR)/cts_port_latency.tcl
