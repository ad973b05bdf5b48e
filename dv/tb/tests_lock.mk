# ============================================================================
# tests_lock.mk : TAP lockout and repair command tests
# ============================================================================

LOCK_TESTS := lock_load_apb lock_load_tap lock_load_session \
              lock_tap_abort_read lock_tap_abort_load lock_tap_abort_pwr \
              lock_cmd_drop_start lock_cmd_drop_abort lock_cmd_drop_reset

TB_TESTS += $(LOCK_TESTS)

$(foreach t,$(LOCK_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
$(foreach t,$(LOCK_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=400000))

# The start sweep runs the key-on case at most of its 34 offsets
TB_ARGS_lock_cmd_drop_start := +MAX_CYCLES=1500000
