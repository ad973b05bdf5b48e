# ============================================================================
# tests_tap.mk : tests, sources and model cases of one feature area
# ============================================================================

TAP_TESTS := tap_idcode tap_reg_access tap_misr_read tap_lockout tap_ate_run \
             tap_comp_session tap_rst_clk tap_rst_trst tap_rst_tlr tap_apb_same

TB_TESTS  += $(TAP_TESTS)
TB_SRCS   += $(TB_DIR)/tb_jtag_bfm.sv

# The file list of the team simulator also follows this file
$(TB_OUT)/tb_files.f: $(TB_DIR)/tests_tap.mk

$(foreach t,$(TAP_TESTS),$(eval TB_CASES_$(t) := keyon_n2))

# ============================================================================
# Four-state run with X on every source
# ============================================================================
# Two-state Verilator cannot show an X, so tap_xrun is left out of the
# suites and runs in the team simulator only.
TB_CASES_tap_xrun := keyon_n2 keyon_n8
TB_ARGS_tap_xrun  := +MAX_CYCLES=400000

.PHONY: xrun

xrun:
	$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=tap_xrun TB_SIM=team
