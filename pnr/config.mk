export PLATFORM = asap7

# UNIT
# The make target gives DESIGN_NAME and SYNTH_NETLIST_FILES, the unit's own
# synthesized netlist, which the flow takes in place of its synthesis.
ifeq ($(and $(DESIGN_NAME),$(SYNTH_NETLIST_FILES)),)
$(error DESIGN_NAME and SYNTH_NETLIST_FILES must be given)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))tk_frontend.sdc

# MACROS
# Every fakeram view is listed, so that one config serves every unit.
# GDS_ALLOW_EMPTY lets the merge pass the macros, which have no GDS.
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeram7_128x64.lef fakeram7_256x256.lef \
  fakeram7_256x32.lef fakeram7_64x256.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,fakeram7_128x64.lib fakeram7_256x256.lib \
  fakeram7_256x32.lib fakeram7_64x256.lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one timing view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The units have thousands of ports on a small core, so pins take every
# track and the core is sized below the usual utilization.
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING
# The SDC is sourced again before the clock tree to time the reset, which
# placement has buffered by then.
export PRE_CTS_TCL = $(SDC_FILE)

# Hold is repaired to 10 ps beyond zero. Repaired to zero, the micro-op cache
# data banks ended 2.4 ps short at WC after routing, where the repair before
# routing had no margin for the routed wires.
export HOLD_SLACK_MARGIN = 10
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corners.tcl
