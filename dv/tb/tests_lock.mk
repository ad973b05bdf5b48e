# ============================================================================
# tests_lock.mk : TAP lockout tests of the load command
# ============================================================================

LOCK_TESTS := lock_load_apb lock_load_tap

TB_TESTS += $(LOCK_TESTS)

$(foreach t,$(LOCK_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
$(foreach t,$(LOCK_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=400000))
