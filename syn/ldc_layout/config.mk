export DESIGN_NAME = atw_ldc_top
export PLATFORM = asap7

# The netlist comes from the project's synthesis and is handed in by the make target.
export SDC_FILE = $(DESIGN_DIR)/layout.sdc

# MEMORIES
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macros have a LEF view only, so the GDS merge leaves them empty.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one Liberty view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The 44 macros take about 55,000 um2 with their halos and the cells about 34,000 um2
# after synthesis, which leaves room for the reset and clock trees, hold buffers and repairs.
export DIE_AREA = 0 0 380 380
export CORE_AREA = 5 5 375 375

# Placement keeps the full halo of the platform's macro power grid on every side, as for
# the engine, so no pin edge ends up 2 um from the next macro.
export MACRO_PLACE_HALO = 2 2
export RTLMP_ARGS = -halo_width 2 -halo_height 2 -use_full_halo -target_util $(PLACE_DENSITY)

# PLACEMENT
export PLACE_DENSITY = 0.60

# REPAIR
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 10

# HOOKS
# The pin-edge blockage and the sign-off report are the engine's own hooks.
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export PRE_DETAIL_ROUTE_TCL = $(DESIGN_DIR)/../layout/pin_access.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/../layout/corner_report.tcl
