# Layout of the reduced build (2,048 cells) on ASAP7

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM        = asap7
export DESIGN_NAME     = ltm_top
export DESIGN_NICKNAME = ltm_reduced

export VERILOG_FILES   = $(addprefix $(PROJECT_DIR)/,$(filter %.sv,$(shell cat $(PROJECT_DIR)/rtl/ltm_full.f)))
export VERILOG_DEFINES = -D LTM_REDUCED
export SDC_FILE        = $(PROJECT_DIR)/syn/ltm_top.sdc

# RAM and register-file macros of the RAM wrappers
LTM_MACROS = fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LTM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at the fast one. The macros have one Liberty file,
# which both corners take.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
# Rows stop 4 um short of a macro's sides rather than the platform's 2 um. With 2 um a
# trial column of twelve register files kept 45 router violations at the pin vias, and
# with 4 um it routed clean, also with 10 um channels or at placement density 0.70. The
# V4 blockage of pin_vias.tcl closes the same column at 2 um, so the two leave a margin.
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2

# Timing repair
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 5

# Hooks
export PRE_FLOORPLAN_TCL  = $(PROJECT_DIR)/pnr/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(PROJECT_DIR)/pnr/floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/corner_report.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(PROJECT_DIR)/pnr/pin_vias.tcl

# Macro columns with their pin edges toward channels, ports on the top and bottom edges
# clear of the columns
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/pnr/macro_place.tcl
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
