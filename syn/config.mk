# Layout of one unit

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(LAYOUT_DIR)/lmf_top.sdc
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(UNIT).v

# Register-file macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macro's Liberty view is in ns, so it goes after the standard cells, whose
# first file sets the unit (ps).
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20
export MACRO_PLACE_HALO = 2 2

# Timing repair
export TNS_END_PERCENT = 100

# Slack by corner, unrouted nets and constraint gaps, after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/pnr_checks.tcl
