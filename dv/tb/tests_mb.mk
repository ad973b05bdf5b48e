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
                  mb_rowfast_groups mb_groups3 mb_mark_w1 mb_too_long mb_no_write mb_rep_off \
                  mb_spare_classes mb_mblb_soft mb_mblb_unrep
MB_HIT_TESTS   := mb_abort_test mb_abort_verify mb_abort_apb_test mb_abort_apb_verify mb_wdog_test mb_wdog_verify mb_rst_test mb_rst_verify \
                  mb_axi_rst_test mb_axi_rst_verify mb_trst_test mb_trst_verify mb_rep_rst_test \
                  mb_rep_rst_verify mb_rep_rst_traffic mb_refuse_run mb_trst_insys_test mb_tlr_insys_verify \
                  mb_tlr_test mb_tlr_verify
MB_STIM_TESTS  := mb_stuck_fail mb_stuck_en mb_stuck_fail_high mb_stuck_en_high mb_ce_watch mb_pwrup_slow \
                  mb_pwrup_silent mb_first_access mb_mblb_repair mb_mfg_tap mb_first_axi mb_first_tap \
                  mb_first_write mb_rst_traffic mb_axi_rst_traffic mb_trst_traffic mb_wdog_bound \
                  $(MB_HIT_TESTS)
MB_IF_TESTS    := mb_ce_slice mb_refuse_if

TB_TESTS += $(MB_CASE_TESTS) $(MB_STIM_TESTS) $(MB_IF_TESTS)

# Four-state start from a random state: a run and the refusals around it
TB_TEAM_RAND_TESTS += mb_clean_mbist mb_refuse_run

$(foreach t,$(MB_CASE_TESTS),$(eval TB_CASES_$(t) := $(t)))
$(foreach t,$(MB_HIT_TESTS),$(eval TB_CASES_$(t) := mb_fuse_soft))
TB_CASES_mb_stuck_fail      := mb_clean_mbist
TB_CASES_mb_stuck_en        := mb_clean_mbist
TB_CASES_mb_stuck_fail_high := mb_clean_mbist
TB_CASES_mb_stuck_en_high   := mb_clean_mbist
TB_CASES_mb_ce_watch        := mb_clean_mblb
TB_CASES_mb_pwrup_slow      := mb_pwrup
TB_CASES_mb_pwrup_silent    := mb_pwrup
TB_CASES_mb_first_access    := mb_pwrup
TB_CASES_mb_mblb_repair     := mb_mblb_cur
TB_CASES_mb_mfg_tap         := mb_rep_off
TB_CASES_mb_first_axi       := mb_pwrup
TB_CASES_mb_first_tap       := mb_clean_mbist
TB_CASES_mb_first_write     := mb_clean_mbist
TB_CASES_mb_rst_traffic     := mb_fuse_soft
TB_CASES_mb_axi_rst_traffic := mb_fuse_soft
TB_CASES_mb_trst_traffic    := mb_fuse_soft
TB_CASES_mb_wdog_bound      := mb_clean_mbist

# Every test reads the MBIST files of its case
$(foreach t,$(MB_CASE_TESTS) $(MB_STIM_TESTS), \
  $(eval TB_ARGS_$(t) := +MB0=$(TB_OUT)/$(TB_CASES_$(t)) +MAX_CYCLES=3000000))
TB_ARGS_mb_first_axi += +AXI_TRAFFIC=1

# Slices with the in-field case of if_slices_n2 and if_cfg_refused
TB_CASES_mb_ce_slice  := if_n2
TB_CASES_mb_refuse_if := if_base
$(foreach t,$(MB_IF_TESTS), \
  $(eval TB_ARGS_$(t) := +IF0=$(TB_OUT)/$(TB_CASES_$(t))/infield.hex +MAX_CYCLES=150000))

# Memories never written: four-state only, like tap_xrun
TB_TEAM_TESTS    += mb_xrun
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
