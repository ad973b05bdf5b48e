# ============================================================================
# tests_cov.mk : tests of cover points no other test reaches
# ============================================================================

COV_TESTS := rep_rst_first_ce

TB_TESTS += $(COV_TESTS)

TB_CASES_rep_rst_first_ce := mb_pwrup
TB_ARGS_rep_rst_first_ce  := +MB0=$(TB_OUT)/mb_pwrup +MAX_CYCLES=3000000
