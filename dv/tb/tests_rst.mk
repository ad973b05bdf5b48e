# ============================================================================
# tests_rst.mk : fence and repair resets between clock edges
# ============================================================================

# ============================================================================
# Tests
# ============================================================================
RST_TESTS := rst_rep_decide rst_rep_resume rst_axi_resume

TB_TESTS      += $(RST_TESTS)
TB_TEAM_TESTS += $(RST_TESTS)

# ============================================================================
# Cases and options
# ============================================================================
$(foreach t,$(RST_TESTS),$(eval TB_CASES_$(t) := if_base))
$(foreach t,$(RST_TESTS), \
  $(eval TB_ARGS_$(t) := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=300000))
