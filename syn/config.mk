# layout settings shared by every unit; the caller names the unit (DESIGN_NAME) and its netlist
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(syn_dir)constraints.sdc

# macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
# the macros' pins lie along their left and right edges: leave channels for the wires there
export MACRO_PLACE_HALO = 8 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export PLACE_DENSITY = 0.60

# pins on every track: some units have thousands of ports
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The scratchpad's 32 register files have all their pins along one long edge, and placed by
# the macro placer they leave those edges boxed in. Place them by hand in columns with the pin
# edges facing the cells, on a fixed die, and keep the ports off the sides behind the columns.
ifeq ($(DESIGN_NAME),dpq_spad)
export DIE_AREA = 0 0 197 166
export CORE_AREA = 2 2 195 164
export MACRO_PLACEMENT_TCL = $(syn_dir)spad_macros.tcl
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
export POST_DETAIL_ROUTE_TCL = $(syn_dir)route_repair.tcl
else
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif

# The DMA read engine's two register files are the scratchpad's macro. Placed by the macro
# placer, one had a metal 5 track over its pins and left hundreds of router violations there.
# Place them by hand at the sides of the core, pins facing the cells and between metal 5 tracks.
ifeq ($(DESIGN_NAME),dpq_dma_rd)
export MACRO_PLACEMENT_TCL = $(syn_dir)dma_rd_macros.tcl
export POST_DETAIL_ROUTE_TCL = $(syn_dir)route_repair.tcl
endif

# hold is repaired with some margin at the fast corner, with no cap on buffers after the clock tree
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(syn_dir)hold.tcl

# figures for the implementation table
export POST_FINAL_REPORT_TCL = $(syn_dir)report.tcl
