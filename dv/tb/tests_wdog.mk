# ============================================================================
# tests_wdog.mk : tests and model cases of the run watchdog
# ============================================================================

TB_TESTS          += wdog_run
TB_CASES_wdog_run := keyon_n2
