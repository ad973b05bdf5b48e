# ============================================================================
# tests_rst.mk : fence and repair resets between clock edges
# ============================================================================

# ============================================================================
# Tests
# ============================================================================
RST_TESTS := rst_rep_decide rst_rep_resume rst_rep_last rst_rep_wrap rst_rep_token rst_axi_resume

TB_TESTS      += $(RST_TESTS)
TB_TEAM_TESTS += $(RST_TESTS)

# ============================================================================
# Cases and options
# ============================================================================
$(foreach t,$(RST_TESTS),$(eval TB_CASES_$(t) := if_base))
$(foreach t,$(RST_TESTS), \
  $(eval TB_ARGS_$(t) := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=300000))

# Every round of these sweeps runs a whole session or more
TB_ARGS_rst_rep_last  := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=700000
TB_ARGS_rst_rep_wrap  := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=1200000
TB_ARGS_rst_rep_token := +IF0=$(TB_OUT)/if_base/infield.hex +MAX_CYCLES=400000
