# ============================================================================
# tests_rep.mk : repair resets in slices, loads and kept starts
# ============================================================================

# ============================================================================
# Tests
# ============================================================================
REP_SLICE_TESTS := rep_rst_slice_settle rep_rst_slice_save rep_rst_slice_patterns \
                   rep_rst_slice_restore rep_rst_slice_decision
REP_KEEP_TESTS  := keep_tap_abort_due keep_tap_trst_due keep_tap_tlr_due keep_tap_ctrl_due
REP_MB_TESTS    := rep_rst_window_rst mb_func_ce_high

TB_TESTS += $(REP_SLICE_TESTS) $(REP_KEEP_TESTS) $(REP_MB_TESTS)

# ============================================================================
# Cases and options
# ============================================================================
$(foreach t,$(REP_SLICE_TESTS),$(eval TB_CASES_$(t) := if_base))
$(foreach t,$(REP_SLICE_TESTS), \
  $(eval TB_ARGS_$(t) := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=400000))

$(foreach t,$(REP_KEEP_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
$(foreach t,$(REP_KEEP_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=1500000))

# Fused repairs for the load command, and three groups for the requests
TB_CASES_rep_rst_window_rst := mb_fuse_soft
TB_CASES_mb_func_ce_high    := mb_groups3
$(foreach t,$(REP_MB_TESTS), \
  $(eval TB_ARGS_$(t) := +MB0=$(TB_OUT)/$(TB_CASES_$(t)) +MAX_CYCLES=3000000))
