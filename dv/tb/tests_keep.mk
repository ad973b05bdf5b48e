# ============================================================================
# tests_keep.mk : kept starts, RECOVER, seed wait and Pause-IR
# ============================================================================

KEEP_TESTS := keep_read keep_load keep_cancel keep_tap_abort keep_recover keep_seed_abort tap_pause_ir

TB_TESTS += $(KEEP_TESTS)

$(foreach t,$(KEEP_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
$(foreach t,$(KEEP_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=400000))
