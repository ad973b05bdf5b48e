# ============================================================================
# tests_comp.mk : tests, sources and model cases of one feature area
# ============================================================================

# ============================================================================
# Tests and sources
# ============================================================================
TB_TESTS += comp_cube comp_apb comp_faults comp_masks mask_swap mask_ded \
            comp_period_n2 comp_period_n4 comp_period_n8 \
            comp_period_n2_mask comp_period_n4_mask comp_period_n8_mask \
            comp_mask_i1 comp_mask_i2 comp_wait_n4 comp_init_i11 comp_short_ckpt
COMP_PERIOD_TESTS := comp_period_n2 comp_period_n4 comp_period_n8 \
                     comp_period_n2_mask comp_period_n4_mask comp_period_n8_mask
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
TB_CASES_comp_mask_i1 := comp_mask_i1
TB_CASES_comp_mask_i2 := comp_mask_i2
TB_CASES_comp_wait_n4 := comp_wait_n4
TB_CASES_comp_init_i11 := comp_init_i11
TB_CASES_comp_short_ckpt := comp_short_ckpt
$(foreach t,$(COMP_PERIOD_TESTS),$(eval TB_CASES_$(t) := $(t)))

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
comp_timing_args = +CTIM0=$(TB_OUT)/$(1)/timing.hex
$(foreach t,$(COMP_PERIOD_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=100000 \
  $(call comp_tester_args,$(t)) $(call comp_timing_args,$(t))))
comp_faults_args = +MAX_CYCLES=100000 $(call comp_tester_args,$(1)) $(call comp_timing_args,$(1)) \
                   +TSOGOOD0=$(TB_OUT)/$(1)/tester_so_good.hex +FAULTS0=$(TB_OUT)/$(1)/faults.hex
TB_ARGS_comp_mask_i1 := $(call comp_faults_args,comp_mask_i1)
TB_ARGS_comp_mask_i2 := $(call comp_faults_args,comp_mask_i2)
TB_ARGS_comp_wait_n4 := +MAX_CYCLES=200000 +OTP_LATENCY=300 +COMP_GRID \
                        $(call comp_tester_args,comp_wait_n4) $(call comp_timing_args,comp_wait_n4)
TB_ARGS_comp_init_i11 := +MAX_CYCLES=100000 +COMP_LONG_INIT \
                         $(call comp_tester_args,comp_init_i11) $(call comp_timing_args,comp_init_i11)
TB_ARGS_comp_short_ckpt := +MAX_CYCLES=100000 +COMP_GRID \
                           $(call comp_tester_args,comp_short_ckpt) \
                           $(call comp_timing_args,comp_short_ckpt)

# The team simulator's file list holds the tester model
$(TB_OUT)/tb_files.f: $(TB_DIR)/tests_comp.mk
