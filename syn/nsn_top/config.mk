# ============================================================================
# config.mk : layout settings of nsn_top for the ASAP7 flow
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM      = asap7
export DESIGN_NAME   = nsn_top
export DESIGN_NICKNAME = nsn_top

export VERILOG_FILES = $(addprefix $(RTL_DIR)/../,$(shell sed -e 's/\#.*//' $(RTL_DIR)/nsn.f))
export SDC_FILE      = $(SYN_DIR)/nsn_top.sdc

# ============================================================================
# Save buffer macros
# ============================================================================
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Corners
# ============================================================================
# The PDK has one library for the macro, so it serves at both corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ============================================================================
# Hooks
# ============================================================================
export POST_SYNTH_TCL        = $(SYN_DIR)/layout_keep.tcl
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)/layout_floorplan.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_corners.tcl
