# ============================================================================
# tests_if.mk : tests and model cases of in-field slices and sessions
# ============================================================================

# ============================================================================
# Tests
# ============================================================================
IF_SLICE_TESTS   := if_slices_n2 if_slices_n4 if_slices_n8
IF_FAULT_TESTS   := if_ckpt_fail if_final_fail if_ded_golden if_ded_mask if_ded_desc if_stuck
IF_TRAFFIC_TESTS := if_drain_limit if_abort_drain if_wdog_drain if_axi_rst_drain
IF_EDGE_TESTS    := if_abort_edges if_abort_phases if_abort_resume if_abort_result if_ded_ahead \
                    if_hold_busy if_ded_between if_axi_rst_decide
IF_BASE_TESTS    := if_token_limit if_miss_limit if_abort_save if_wdog_save if_wdog_in_save if_crc \
                    if_rst_slice if_rst_between if_axi_rst_ack if_start_refused \
                    if_cfg_refused if_disable if_trst $(IF_TRAFFIC_TESTS)

TB_TESTS += $(IF_SLICE_TESTS) $(IF_BASE_TESTS) $(IF_FAULT_TESTS) $(IF_EDGE_TESTS)

# ============================================================================
# Cases and options
# ============================================================================
TB_CASES_if_slices_n2 := if_n2
TB_CASES_if_slices_n4 := if_n4
TB_CASES_if_slices_n8 := if_n8
$(foreach t,$(IF_BASE_TESTS),$(eval TB_CASES_$(t) := if_base))
$(foreach t,$(IF_FAULT_TESTS),$(eval TB_CASES_$(t) := $(t)))
TB_CASES_if_abort_edges  := if_base
TB_CASES_if_abort_phases := if_base
TB_CASES_if_abort_resume := if_base
TB_CASES_if_abort_result := if_base
TB_CASES_if_ded_ahead    := if_ded_ahead
TB_CASES_if_ded_between  := if_ded_between
TB_CASES_if_axi_rst_decide := if_base
TB_CASES_if_hold_busy    := if_n4

# Every test reads the in-field file of its case
$(foreach t,$(IF_SLICE_TESTS) $(IF_BASE_TESTS) $(IF_FAULT_TESTS) $(IF_EDGE_TESTS), \
  $(eval TB_ARGS_$(t) := +IF0=$(TB_OUT)/$(TB_CASES_$(t))/infield.hex +MAX_CYCLES=150000))
