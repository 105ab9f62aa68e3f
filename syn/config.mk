# BLOCK
# The Makefile names the block, its netlist and the work folder.
export PLATFORM = asap7
export DESIGN_NAME ?= sy_dsp
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))sy_dsp.sdc

# MACROS
# Every block takes the same macro list, whether it holds them or not.
LAYOUT_MACROS = fakeram_256x128 fakeram_256x64 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The macro libraries are in ns, so they follow the cell libraries, whose first
# file sets the time unit. The macros have one library, used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# HOOKS
# Pin-bound units get a larger core than their cells ask for.
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))floorplan_size.tcl
# Reset recovery and removal are timed from the clock tree on, once placement
# has buffered the reset net.
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))block_report.tcl
