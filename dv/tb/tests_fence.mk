# ============================================================================
# tests_fence.mk : tests, sources and model cases of one feature area
# ============================================================================

fence_default_goal := $(.DEFAULT_GOAL)

TB_SRCS += $(TB_DIR)/tb_axi_sub.sv $(TB_DIR)/tb_axi_mgr.sv

FENCE_TRAFFIC_TESTS := fence_keyon_traffic fence_rst_burst fence_axi_rst_idle fence_axi_rst_run \
                       fence_abort_drain fence_never_drains fence_resp_toggle fence_token_never
TB_TESTS += $(FENCE_TRAFFIC_TESTS) fence_soft_start fence_result_clear

$(foreach t,$(FENCE_TRAFFIC_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
$(foreach t,$(FENCE_TRAFFIC_TESTS),$(eval TB_ARGS_$(t) := +AXI_TRAFFIC=1))
TB_ARGS_fence_token_never += +PWR_MODE=2
TB_CASES_fence_soft_start := fence_soft_n2 fence_soft_n8
TB_CASES_fence_result_clear := keyon_n2

# The file list of the team simulator follows the sources added here
$(TB_OUT)/tb_files.f: $(TB_DIR)/tests_fence.mk

# ============================================================================
# Six blocks sharing one token arbiter
# ============================================================================
#   make -f dv/tb/tb.mk six
#   make -f dv/tb/tb.mk six TB_SIM=team
#   make -f dv/tb/tb.mk six-gnt_low TB_SIM=team
SIX_CASE     := keyon_n2
SIX_MB_CASE  := six_mb

# The first scenario runs alone while the simulator fills its cache, so it
# is the shortest. The three in-field scenarios take longest and start next.
SIX_TESTS    := six_ratio_old six_if_keyon six_if_queue six_if_axi_rst six_share six_mb_share \
                six_ratio_new six_gnt_low six_req_high six_req_pwrup
SIX_RTL_SRCS := $(shell sed -e 's/\#.*//' $(TB_RTL_F))
SIX_ARB_SRCS := $(filter-out $(SIX_RTL_SRCS),$(shell sed -e 's/\#.*//' rtl/nsn_pwr_arb.f))
SIX_SRCS     := $(addprefix $(TB_DIR)/,tb_pkg.sv tb_apb_bfm.sv tb_otp_bfm.sv tb_workload.sv tb_six.sv)
SIX_VL_BIN   := $(TB_OUT)/vl_six/Vtb_six
SIX_RUN_DIR   = $(TB_OUT)/run/$(TB_SIM)/$(TEST)
SIX_EXPECTED := $(TB_OUT)/$(SIX_CASE)/expected.hex $(TB_OUT)/$(SIX_MB_CASE)/expected.hex
SIX_IMAGE    := $(if $(filter team,$(TB_SIM)),$(TB_OUT)/six_files.f,$(SIX_VL_BIN))

# The scaled watchdog limits assume the model's sequencer cycles of the
# case, and the in-field hold bound takes its capture window
six_model_cycles = $$($(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1]))["cycles"][sys.argv[2]])' \
                     $(TB_OUT)/$(SIX_CASE)/expected.json $(1))
SIX_PLUSARGS  = +TEST=$(TEST) +OTP0=$(TB_OUT)/$(SIX_CASE)/otp.hex +EXP0=$(TB_OUT)/$(SIX_CASE)/expected.hex \
                $(if $(filter six_mb%,$(TEST)),+OTP1=$(TB_OUT)/$(SIX_MB_CASE)/otp.hex \
                  +EXP1=$(TB_OUT)/$(SIX_MB_CASE)/expected.hex +MB1=$(TB_OUT)/$(SIX_MB_CASE)) \
                +RUN_CYCLES=$(call six_model_cycles,sequencer) \
                +WINDOW=$(call six_model_cycles,window) $(TB_EXTRA)

# The collar and memory model join TB_CUT_SRCS in tests_mb.mk, after this
# file, so they are named here as prerequisites as well
SIX_MEM_SRCS := rtl/nsn_bira.sv rtl/nsn_mcol.sv $(TB_DIR)/tb_mem_model.sv

$(SIX_VL_BIN): $(SIX_RTL_SRCS) $(SIX_ARB_SRCS) $(TB_CUT_SRCS) $(SIX_MEM_SRCS) $(SIX_SRCS) \
               $(FIXTURE_OUT)/cut_state.svh
	mkdir -p $(TB_OUT)
	$(VERILATOR) $(subst --top-module tb_top,--top-module tb_six,$(TB_VL_FLAGS)) \
	  -Mdir $(TB_OUT)/vl_six -o Vtb_six -f $(TB_RTL_F) $(SIX_ARB_SRCS) $(TB_CUT_SRCS) \
	  $(SIX_SRCS) > $(TB_OUT)/vl_six_build.log 2>&1 || \
	  { tail -40 $(TB_OUT)/vl_six_build.log; exit 1; }

$(TB_OUT)/six_files.f: $(TB_RTL_F) rtl/nsn_pwr_arb.f $(TB_DIR)/tests_fence.mk $(FIXTURE_OUT)/cut_state.svh
	mkdir -p $(TB_OUT)
	{ echo "+incdir+$(FIXTURE_OUT)"; sed -e 's/\#.*//' $(TB_RTL_F); \
	  for f in $(SIX_ARB_SRCS) $(TB_CUT_SRCS) $(SIX_SRCS); do echo $$f; done; } \
	  | grep -v '^ *$$' > $@

.PHONY: six six-test $(patsubst six_%,six-%,$(SIX_TESTS))

# One scenario, chosen with TEST
six-test: $(SIX_EXPECTED) $(SIX_IMAGE)
	@test -n "$(filter $(TEST),$(SIX_TESTS))" || { echo "TEST is not one of $(SIX_TESTS)"; exit 1; }
	mkdir -p $(SIX_RUN_DIR)
ifeq ($(TB_SIM),team)
	$(TB_DIR)/run_test.sh $(TEST) $(SIX_RUN_DIR)/sim.log -- $(TEAM_SIM_SIX_RUN) $(SIX_PLUSARGS)
else
	$(TB_DIR)/run_test.sh $(TEST) $(SIX_RUN_DIR)/sim.log -- \
	  $(SIX_VL_BIN) +verilator+seed+$(TB_SEED) $(SIX_PLUSARGS)
endif

$(patsubst six_%,six-%,$(SIX_TESTS)): six-%:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk six-test TEST=six_$*

# Every scenario, TB_JOBS at a time, after one build of the image
six: $(SIX_EXPECTED) $(SIX_IMAGE)
	$(call tb_suite,$(SIX_TESTS),six-test,,$(TB_SIM))

.DEFAULT_GOAL := $(fence_default_goal)
