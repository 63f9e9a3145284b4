BNL_SYN := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Unit
# UNIT_MODULE names the module in the netlist UNIT_NETLIST, and UNIT_NAME the run.
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT_MODULE)
export DESIGN_NICKNAME = $(UNIT_NAME)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(BNL_SYN)bnl_unit.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC

# RAM macros
BNL_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BNL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# The top's own logic is a few hundred cells among about 1,160 pins, which need
# 56 um of edge at one M4 or M5 track each, so its die is sized by its pins.
ifeq ($(UNIT_MODULE),bnl_top)
export DIE_AREA = 0 0 40 40
export CORE_AREA = 2 2 38 38
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The configuration bus gives the small units more pins than the edge of a die
# sized by their cells holds at every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair
# Stage a of the decision pipeline's node step takes the node table's outputs
# through hold buffers, and the hold repair after global route took the setup
# slack of one such path, which routing then left at -14 ps (WC). Setup repair
# keeps 30 ps in hand in that unit so that the hold buffers fit.
ifeq ($(UNIT_MODULE),bnl_decide)
export SETUP_SLACK_MARGIN = 30
endif

# The node table's repair keeps logic and pin order as synthesis wrote them,
# because the cones that the repair rebuilds (242 in one layout) made the
# equivalence proof of one netlist ten times longer (1,497 s against 145 s).
ifeq ($(UNIT_MODULE),bnl_hash_table__9a0b3a11)
export SKIP_PIN_SWAP = 1
endif

# Hooks
export POST_MACRO_PLACE_TCL = $(BNL_SYN)macro_orient.tcl
export PRE_CTS_TCL = $(BNL_SYN)time_resets.tcl
export POST_FINAL_REPORT_TCL = $(BNL_SYN)signoff_report.tcl
