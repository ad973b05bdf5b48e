# ============================================================================
# config.mk : layout settings of nsn_pwr_arb for the ASAP7 flow
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM      = asap7
export DESIGN_NAME   = nsn_pwr_arb
export DESIGN_NICKNAME = nsn_pwr_arb

export VERILOG_FILES = $(addprefix $(RTL_DIR)/../,$(shell sed -e 's/\#.*//' $(RTL_DIR)/nsn_pwr_arb.f))
export SDC_FILE      = $(SYN_DIR)/nsn_pwr_arb.sdc

# ============================================================================
# Corners
# ============================================================================
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ============================================================================
# Hooks
# ============================================================================
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)/layout_floorplan.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_corners.tcl
