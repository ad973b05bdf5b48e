# ============================================================================
# tests_comp.mk : tests, sources and model cases of one feature area
# ============================================================================

# ============================================================================
# Tests and sources
# ============================================================================
TB_TESTS += comp_cube comp_apb comp_faults comp_masks mask_swap mask_ded
TB_SRCS  += $(TB_DIR)/tb_tester_bfm.sv

# ============================================================================
# Cases and options
# ============================================================================
TB_CASES_comp_cube   := comp_cube
TB_CASES_comp_apb    := comp_cube
TB_CASES_comp_faults := comp_faults
TB_CASES_comp_masks  := comp_faults
TB_CASES_mask_swap   := mask_swap
TB_CASES_mask_ded    := mask_ded

comp_tester_args = +TSI0=$(TB_OUT)/$(1)/tester_si.hex +TSO0=$(TB_OUT)/$(1)/tester_so.hex

TB_ARGS_comp_cube    := +MAX_CYCLES=100000 $(call comp_tester_args,comp_cube) \
                        +CUBES0=$(TB_OUT)/comp_cube/cubes.hex
TB_ARGS_comp_apb     := +MAX_CYCLES=100000 $(call comp_tester_args,comp_cube) \
                        +CUBES0=$(TB_OUT)/comp_cube/cubes.hex
TB_ARGS_comp_faults  := +MAX_CYCLES=100000 $(call comp_tester_args,comp_faults) \
                        +CUBES0=$(TB_OUT)/comp_faults/cubes.hex \
                        +TSOGOOD0=$(TB_OUT)/comp_faults/tester_so_good.hex \
                        +FAULTS0=$(TB_OUT)/comp_faults/faults.hex
TB_ARGS_comp_masks   := $(TB_ARGS_comp_faults)
TB_ARGS_mask_swap    := +MAX_CYCLES=100000 +FAULTS0=$(TB_OUT)/mask_swap/faults.hex
TB_ARGS_mask_ded     := +MAX_CYCLES=100000

# The team simulator's file list holds the tester model
$(TB_OUT)/tb_files.f: $(TB_DIR)/tests_comp.mk
