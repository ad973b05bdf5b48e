# ============================================================================
# tests_mb.mk : memory BIST and repair tests and model cases
# ============================================================================

# Simulation view of the collared memories
MB_RTL_SRCS := $(filter-out $(shell sed -e 's/\#.*//' $(TB_RTL_F)),rtl/nsn_bira.sv rtl/nsn_mcol.sv)
TB_CUT_SRCS += $(MB_RTL_SRCS) $(TB_DIR)/tb_mem_model.sv

# ============================================================================
# Tests
# ============================================================================
MB_CASE_TESTS  := mb_clean_mbist mb_clean_mblb mb_clean_lbist mb_sa mb_tf mb_cf mb_af mb_spare_fault \
                  mb_rep0 mb_rep1 mb_rep2 mb_unrep mb_fuse_soft mb_soft_off mb_rep_ded mb_rep_sec \
                  mb_rowfast_groups mb_too_long mb_no_write
MB_STIM_TESTS  := mb_stuck_fail mb_stuck_en mb_ce_watch mb_abort

TB_TESTS += $(MB_CASE_TESTS) $(MB_STIM_TESTS)

$(foreach t,$(MB_CASE_TESTS),$(eval TB_CASES_$(t) := $(t)))
TB_CASES_mb_stuck_fail := mb_clean_mbist
TB_CASES_mb_stuck_en   := mb_clean_mbist
TB_CASES_mb_ce_watch   := mb_clean_mblb
TB_CASES_mb_abort      := mb_clean_mbist

# Every test reads the MBIST files of its case; the model writes no
# stimulus file for a run without LBIST content
$(foreach t,$(MB_CASE_TESTS) $(MB_STIM_TESTS), \
  $(eval TB_ARGS_$(t) := +MB0=$(TB_OUT)/$(TB_CASES_$(t)) +MAX_CYCLES=3000000))

# Memories never written: four-state only, like tap_xrun
TB_CASES_mb_xrun := mb_xrun
TB_ARGS_mb_xrun  := +MB0=$(TB_OUT)/mb_xrun +MAX_CYCLES=3000000

# ============================================================================
# Memory model self-test
# ============================================================================
MB_SELFTEST_SRCS := $(TB_DIR)/tb_mem_model.sv $(TB_DIR)/tb_mem_selftest.sv

.PHONY: mb-model-test

mb-model-test: $(MB_SELFTEST_SRCS)
	mkdir -p $(TB_OUT)/mem_selftest
	$(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ps/1ps --top-module tb_mem_selftest \
	  -Mdir $(TB_OUT)/mem_selftest -o Vtb_mem_selftest $(MB_SELFTEST_SRCS) > $(TB_OUT)/mem_selftest.log 2>&1 \
	  || { tail -20 $(TB_OUT)/mem_selftest.log; exit 1; }
	$(TB_OUT)/mem_selftest/Vtb_mem_selftest | tee $(TB_OUT)/mem_selftest/run.log
	grep -q '^PASS tb_mem_selftest' $(TB_OUT)/mem_selftest/run.log

# The file list of the team simulator follows this file
$(TB_OUT)/tb_files.f: $(TB_DIR)/tests_mb.mk
