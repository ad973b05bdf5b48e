# ============================================================================
# layout_floorplan.tcl : timing setup before placement
# ============================================================================

# Resets are unbuffered until placement, so recovery and removal checks on
# them are meaningless here and would drive the floorplan's repair. Only
# data pins are timed in this step.
set ::sta_recovery_removal_checks_enabled 0
