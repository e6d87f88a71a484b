export DESIGN_NAME = atw_top
export PLATFORM = asap7

# The netlist comes from the project's synthesis and is handed in by the make target.
export SDC_FILE = $(DESIGN_DIR)/layout.sdc

# MEMORIES
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
	$(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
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
# About half of the core is cells and macros after synthesis, which leaves room for the
# reset and clock trees, hold buffers and the repairs.
export DIE_AREA = 0 0 320 320
export CORE_AREA = 5 5 315 315

# The platform's macro power grid takes a 2 um halo, so placement keeps to it.
export MACRO_PLACE_HALO = 2 2

# Every macro has all its pins on one edge, up to 212 of them in 34 um. The placer lets
# the halos of neighbours overlap, which left 2 um between a pin edge and the next macro,
# so each macro keeps its full halo here.
export RTLMP_ARGS = -halo_width 2 -halo_height 2 -use_full_halo -target_util $(PLACE_DENSITY)

# PLACEMENT
export PLACE_DENSITY = 0.60

# REPAIR
# Hold and setup are repaired on estimated wires, so both aim a little past zero to
# leave room for the extracted ones of the final check.
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 10

# HOOKS
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export PRE_DETAIL_ROUTE_TCL = $(DESIGN_DIR)/pin_access.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corner_report.tcl
