# ============================================================================
# mutants.mk : deliberate test bugs, each run on a copy
# ============================================================================

.PHONY: mutants

mutants: regs-check
	$(PYTHON) dv/mutants/run.py --sim "$(UNIT_SIM)" --build "$(BUILD)"
