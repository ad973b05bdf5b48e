# ============================================================================
# tests_seq.mk : tests, sources and model cases of one feature area
# ============================================================================

# ============================================================================
# Tests
# ============================================================================
TB_TESTS += seq_window_a seq_window_b seq_window_c \
            seq_period_n2 seq_period_n4 seq_period_n8 \
            seq_abort_pin seq_abort_apb seq_reset_window \
            seq_toggle_50 seq_toggle_25 seq_toggle_12 \
            seq_early_stop seq_ckpt_fail seq_reseed_ckpt \
            seq_limit_long seq_limit_ckpt seq_limit_shift1 \
            seq_tp_schedule

# ============================================================================
# Cases and options
# ============================================================================
TB_CASES_seq_window_a     := seq_win_a seq_win_b
TB_CASES_seq_window_b     := seq_win_c seq_win_d
TB_CASES_seq_window_c     := seq_win_e seq_win_f
TB_CASES_seq_period_n2    := seq_period_n2
TB_CASES_seq_period_n4    := seq_period_n4
TB_CASES_seq_period_n8    := seq_period_n8
TB_CASES_seq_abort_pin    := seq_abort
TB_CASES_seq_abort_apb    := seq_abort
TB_CASES_seq_reset_window := seq_abort
TB_CASES_seq_toggle_50    := seq_toggle_50
TB_CASES_seq_toggle_25    := seq_toggle_25
TB_CASES_seq_toggle_12    := seq_toggle_12
TB_CASES_seq_early_stop   := seq_stop_ckpt seq_stop_final
TB_CASES_seq_ckpt_fail    := seq_stop_late seq_stop_final_b
TB_CASES_seq_reseed_ckpt  := seq_reseed_ckpt_a seq_reseed_ckpt_b
TB_CASES_seq_limit_long   := seq_lim_long seq_lim_one
TB_CASES_seq_limit_ckpt   := seq_lim_ckpt
TB_CASES_seq_limit_shift1 := seq_lim_one
TB_CASES_seq_tp_schedule  := seq_tp_ordered seq_tp_unordered

TB_ARGS_seq_window_a      := +MAX_CYCLES=100000
TB_ARGS_seq_window_b      := +MAX_CYCLES=100000
TB_ARGS_seq_window_c      := +MAX_CYCLES=100000
TB_ARGS_seq_period_n2     := +MAX_CYCLES=50000
TB_ARGS_seq_period_n4     := +MAX_CYCLES=50000
TB_ARGS_seq_period_n8     := +MAX_CYCLES=50000
TB_ARGS_seq_abort_pin     := +MAX_CYCLES=200000
TB_ARGS_seq_abort_apb     := +MAX_CYCLES=200000
TB_ARGS_seq_reset_window  := +MAX_CYCLES=200000
TB_ARGS_seq_toggle_50     := +MAX_CYCLES=150000
TB_ARGS_seq_toggle_25     := +MAX_CYCLES=150000
TB_ARGS_seq_toggle_12     := +MAX_CYCLES=150000
TB_ARGS_seq_early_stop    := +MAX_CYCLES=50000
TB_ARGS_seq_ckpt_fail     := +MAX_CYCLES=50000
TB_ARGS_seq_reseed_ckpt   := +MAX_CYCLES=50000
TB_ARGS_seq_limit_long    := +MAX_CYCLES=50000
TB_ARGS_seq_limit_ckpt    := +MAX_CYCLES=50000
TB_ARGS_seq_limit_shift1  := +MAX_CYCLES=20000 +CUT_LITE=1
TB_ARGS_seq_tp_schedule   := +MAX_CYCLES=50000 +PINS0=$(TB_OUT)/seq_tp_ordered/pins.hex \
                             +PINS1=$(TB_OUT)/seq_tp_unordered/pins.hex

# ============================================================================
# Per-pattern pins of the model
# ============================================================================
# Test-point and bounding outputs of each pattern, taken from the model's
# expected.json: tp_en, tp_rnd, xb_rnd and xb_sel in hex, one line a pattern.
$(TB_OUT)/%/pins.hex: $(TB_OUT)/%/expected.hex
	$(PYTHON) -c 'import json, sys; pins = json.load(open(sys.argv[1]))["pins"]; \
	  print("\n".join("%02x %02x %04x %02x" % (p["tp_en"], p["tp_rnd"], p["xb_rnd"], \
	  p["xb_sel"]) for p in pins))' $(TB_OUT)/$*/expected.json > $@

tb-run tb-cov: $(if $(filter seq_tp_schedule,$(TEST)),$(TB_OUT)/seq_tp_ordered/pins.hex \
          $(TB_OUT)/seq_tp_unordered/pins.hex)

# ============================================================================
# Toggle figures
# ============================================================================
# Runs the three budgets and prints the measured rate and group maximum of
# each. Fails when a run fails or a figure is missing. The test step has
# run the same three tests in Verilator, so a passed run of it is taken
# under the rule of tb-cov, and a test runs here only when its run is gone
# or older than the image or its case.
SEQ_TOGGLE_TESTS := seq_toggle_50 seq_toggle_25 seq_toggle_12

.PHONY: toggle toggle-run

toggle:
	@status=0; for t in $(SEQ_TOGGLE_TESTS); do \
	  $(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk toggle-run TEST=$$t > /dev/null 2>&1 || status=1; \
	  log=$(TB_OUT)/run/verilator/$$t/sim.log; \
	  line=$$(grep -h '^RESULT: toggle budget' $$log 2>/dev/null | sed -e 's/^RESULT: //'); \
	  if [ -n "$$line" ]; then echo "$$line"; else echo "$$t: no toggle figure, log $$log"; status=1; fi; \
	  grep -qx "PASS $$t" $$log 2>/dev/null || { echo "$$t: FAIL, log $$log"; status=1; }; \
	done; exit $$status

toggle-run: override TB_SIM := verilator
toggle-run: override TB_RAND := 0
toggle-run: $(call tb_case_files,$(TEST)) $(TB_VL_BIN)
	@log=$(TB_RUN_DIR)/sim.log; current=0; \
	if [ -f $$log ] && [ "$$(cat $(TB_RUN_DIR)/passed 2> /dev/null)" = '$(TB_VL_RUN)' ]; then \
	  current=1; for f in $(TB_VL_BIN) $(call tb_case_files,$(TEST)); do \
	    [ $$log -nt $$f ] || current=0; done; \
	fi; \
	if [ $$current -eq 1 ]; then echo "PASS $(TEST): passed run in $(TB_RUN_DIR)"; \
	else $(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=$(TEST) TB_SIM=verilator \
	  TB_RAND=0 || exit 1; fi
