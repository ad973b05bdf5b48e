# ============================================================================
# tb.mk : top-level testbench build and test runs
# ============================================================================
#
# Run from the repository root, for example
#   make -f dv/tb/tb.mk tb-run TEST=keyon_n2
#   make -f dv/tb/tb.mk tb-run TEST=keyon_n2 TB_SIM=team
#   make -f dv/tb/tb.mk tb-all

# ============================================================================
# Settings
# ============================================================================
TB_DIR       ?= dv/tb
TB_OUT       ?= $(if $(BUILD),$(BUILD)/tb,build/tb)
TB_SIM       ?= verilator
TB_SEED      ?= 1
TB_RAND      ?= 0
TB_JOBS      ?= 2
PYTHON       ?= python3
VERILATOR    ?= verilator
MODEL_RUN    ?= dv/model/nsn_run.py

# The fixture's own make file builds the netlist; the Makefile may have
# included it already.
ifeq ($(filter %dv/fixture/fixture.mk,$(MAKEFILE_LIST)),)
include dv/fixture/fixture.mk
endif

TB_RTL_F     ?= rtl/nsn.f
TB_CUT_SRCS  := dv/fixture/cells.v dv/fixture/rtl/nsn_cut_sram.sv $(FIXTURE_OUT)/cut_scan.v
TB_SRCS      := $(addprefix $(TB_DIR)/,tb_pkg.sv tb_rst_edge.sv tb_apb_bfm.sv tb_otp_bfm.sv tb_pwr_bfm.sv \
                  tb_axi_idle.sv tb_clk_mon.sv tb_workload.sv tb_top.sv tb_cover.sv)
TB_INCS      := $(wildcard $(TB_DIR)/tb_tests_*.svh) $(TB_DIR)/tb_if_harness.svh \
                $(FIXTURE_OUT)/cut_state.svh
TB_TESTS     := keyon_n2 keyon_n8 pwrgood_vs_sm reseed_indep sec_error ded_golden \
                ded_desc unprogrammed stale_otp reset_midshift rails if_session

# Four-state suites
# Verilator runs every test from reset and from a random start. The team
# simulator reruns only the tests that need four states: X sources, start
# from an unknown state, the clock gates' pulse timing, and one or more
# tests of each feature area. Feature files may add their own.
TB_TEAM_TESTS      := keyon_n2 rails reset_midshift \
                      seq_window_a seq_window_b seq_window_c seq_abort_pin seq_abort_apb seq_reset_window \
                      comp_faults comp_masks mask_swap tap_xrun \
                      fence_rst_burst fence_axi_rst_run \
                      tap_rst_clk tap_rst_trst \
                      if_slices_n2 if_abort_edges if_abort_resume if_rst_slice \
                      mb_clean_mbist mb_ce_watch
TB_TEAM_RAND_TESTS := rails reset_midshift \
                      seq_window_a seq_window_b seq_window_c seq_abort_pin seq_reset_window \
                      if_slices_n2 if_abort_resume if_rst_slice

# Tests, sources and cases of each feature area add themselves here
include $(wildcard $(TB_DIR)/tests_*.mk)

TB_RTL_SRCS  := $(shell sed -e 's/\#.*//' $(TB_RTL_F) 2>/dev/null)
TB_ALL_SRCS  := $(TB_RTL_SRCS) $(TB_CUT_SRCS) $(TB_SRCS) $(TB_INCS)


# ============================================================================
# Cases and options of each test
# ============================================================================
# A test names up to two model cases, taken as case 0 and case 1.
TB_CASES_keyon_n2       := keyon_n2
TB_CASES_keyon_n8       := keyon_n8
TB_CASES_pwrgood_vs_sm  := keyon_n2
TB_CASES_reseed_indep   := reseed_indep_a reseed_indep_b
TB_CASES_sec_error      := sec_error
TB_CASES_ded_golden     := ded_golden
TB_CASES_ded_desc       := ded_desc
TB_CASES_unprogrammed   := unprogrammed
TB_CASES_stale_otp      := keyon_n2
TB_CASES_reset_midshift := keyon_n2
TB_CASES_rails          := keyon_n2
TB_CASES_runtime        := runtime_full
TB_CASES_mb_runtime     := runtime_mb
TB_CASES_if_session     := keyon_n2

TB_ARGS_keyon_n8        := +OTP_LATENCY=5 +OTP_GRANT_PCT=60 +PWR_MODE=1 +PWR_DELAY=50
TB_ARGS_reseed_indep    := +RESEED_PHASE=20
TB_ARGS_stale_otp       := +OTP_LATENCY=9
TB_ARGS_runtime         := +MAX_CYCLES=9200000
TB_ARGS_mb_runtime      := +MB0=$(TB_OUT)/runtime_mb +MAX_CYCLES=400000
TB_ARGS_if_session      := +MAX_CYCLES=200000

# Cases whose model output has no stimulus file
TB_NO_STIM              += runtime_full unprogrammed

# Every test resets all blocks first, so every test allows a random start.
TB_RAND_TESTS           := $(TB_TESTS)

tb_cases      = $(TB_CASES_$(1))
tb_case_arg   = +OTP$(2)=$(TB_OUT)/$(1)/otp.hex +EXP$(2)=$(TB_OUT)/$(1)/expected.hex \
                $(if $(filter $(1),$(TB_NO_STIM)),,+STIM$(2)=$(TB_OUT)/$(1)/stimulus.hex)
tb_case_args  = $(if $(word 1,$(call tb_cases,$(1))),$(call tb_case_arg,$(word 1,$(call tb_cases,$(1))),0)) \
                $(if $(word 2,$(call tb_cases,$(1))),$(call tb_case_arg,$(word 2,$(call tb_cases,$(1))),1))
tb_case_files = $(foreach c,$(call tb_cases,$(1)),$(TB_OUT)/$(c)/expected.hex)

# ============================================================================
# Verilator build
# ============================================================================
# One image serves the test suites and the coverage target, so it counts
# line, branch and cover-point hits and is built once. Verilator writes the
# C++ and tb_vl.mk compiles it. Every file is compiled on its own, because
# Verilator's output groups (one a build job by default) would take the
# testbench processes into files that tb_vl.mk builds optimized.
TB_VL_COMMON := --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
                --timescale 1ps/1ps --x-initial unique --x-assign unique \
                --top-module tb_top -j $(TB_JOBS) -I$(TB_DIR) -I$(FIXTURE_OUT)
TB_VL_FLAGS  := --binary $(TB_VL_COMMON)
TB_VL_COV    := --coverage-line --coverage-user $(TB_DIR)/tb_cov.vlt
TB_VL_DIR    := $(TB_OUT)/vl
TB_VL_BIN    := $(TB_VL_DIR)/Vtb_top
TB_COV_BIN   := $(TB_VL_BIN)

# Verilates into $(1) and compiles the image $(2)
define tb_vl_build
	mkdir -p $(1)
	$(VERILATOR) --cc --exe --main $(TB_VL_COMMON) $(TB_VL_COV) --output-groups 0 $(3) -Mdir $(1) -o $(2) \
	  $(4) > $(1).log 2>&1 || { tail -40 $(1).log; exit 1; }
	$(MAKE) --no-print-directory -C $(1) -f $(CURDIR)/$(TB_DIR)/tb_vl.mk -j $(TB_JOBS) \
	  VM_PREFIX=$(2) $(2) >> $(1).log 2>&1 || { tail -40 $(1).log; exit 1; }
endef

$(TB_VL_BIN): $(TB_ALL_SRCS) $(TB_DIR)/tb_vl.mk $(TB_DIR)/tb_cov.vlt
	@rm -rf $(TB_VL_DIR)
	$(call tb_vl_build,$(TB_VL_DIR),Vtb_top,,-f $(TB_RTL_F) $(TB_CUT_SRCS) $(TB_SRCS))

$(TB_OUT)/tb_files.f: $(TB_RTL_F) $(TB_DIR)/tb.mk $(TB_INCS) | $(TB_OUT)
	{ echo "+incdir+$(TB_DIR)"; echo "+incdir+$(FIXTURE_OUT)"; sed -e 's/\#.*//' $(TB_RTL_F); \
	  for f in $(TB_CUT_SRCS) $(TB_SRCS); do echo $$f; done; } \
	  | grep -v '^ *$$' > $@

$(TB_OUT):
	mkdir -p $@

# ============================================================================
# Scan fixture and model cases
# ============================================================================
# The cases follow the model and the tap table as well as the case file
TB_MODEL_SRCS := $(MODEL_RUN) $(addprefix dv/model/,nsn_model.py cube_solver.py otp_image.py \
                   cut_sim.py nsn_taps.json mbist_model.py mbist_search.py)

$(TB_OUT)/%/expected.hex: dv/tests/cases/%.yaml $(TB_MODEL_SRCS) $(FIXTURE_OUT)/cut_scan.v
	mkdir -p $(TB_OUT)/$*
	$(PYTHON) $(MODEL_RUN) $* --out $(TB_OUT)/$* --netlist $(FIXTURE_OUT)/cut_scan.v \
	  --chains $(FIXTURE_OUT)/chains.json > $(TB_OUT)/$*/model.log 2>&1 || \
	  { tail -20 $(TB_OUT)/$*/model.log; exit 1; }

# ============================================================================
# Runs
# ============================================================================
ifndef TEAM_SIM_RUN
include tools/sim.mk
endif

TB_RUN_DIR    = $(TB_OUT)/run/$(TB_SIM)$(if $(filter 1,$(TB_RAND)),-rand)/$(TEST)
TB_PLUSARGS   = +TEST=$(TEST) $(call tb_case_args,$(TEST)) $(TB_ARGS_$(TEST)) $(TB_EXTRA)
TB_VL_RAND    = $(if $(filter 1,$(TB_RAND)),+verilator+rand+reset+2 +verilator+seed+$(TB_SEED),)
TB_VL_RUN     = $(TB_VL_BIN) +verilator+seed+$(TB_SEED) $(TB_VL_RAND) \
                +verilator+coverage+file+$(TB_RUN_DIR)/coverage.dat $(TB_PLUSARGS)

.PHONY: tb-build tb-build-cov tb-run tb-cov tb-cases tb-all tb-all-team tb-rand tb-rand-team tb-long tb-cov-all \
        tb-suites tb-pool tb-pool-jobs tb-pool-start tb-clean

tb-build: $(TB_VL_BIN)

tb-build-cov: $(TB_COV_BIN)

# A passed Verilator run leaves its command line in "passed", so that the
# coverage target can take its coverage file instead of running it again.
# TB_INPUTS_ONLY builds what a test reads and runs nothing.
tb-run: $(call tb_case_files,$(TEST)) $(if $(filter team,$(TB_SIM)),$(TB_OUT)/tb_files.f,$(TB_VL_BIN))
ifeq ($(TB_INPUTS_ONLY),)
	@test -n "$(TEST)" || { echo "TEST is not set"; exit 1; }
	@mkdir -p $(TB_RUN_DIR)
ifeq ($(TB_SIM),team)
	@$(TB_DIR)/run_test.sh $(TEST) $(TB_RUN_DIR)/sim.log -- \
	  $(TEAM_SIM_RUN) $(if $(filter 1,$(TB_RAND)),$(TEAM_SIM_RAND)) $(TB_PLUSARGS)
else
	@rm -f $(TB_RUN_DIR)/coverage.dat $(TB_RUN_DIR)/passed
	@$(TB_DIR)/run_test.sh $(TEST) $(TB_RUN_DIR)/sim.log -- $(TB_VL_RUN)
	@echo '$(TB_VL_RUN)' > $(TB_RUN_DIR)/passed
endif
endif

# One test with its coverage file in $(TB_OUT)/cov. The file of an earlier
# run is taken when that run passed with the same command line after the
# image and the model cases were last built; otherwise the test runs here.
tb-cov: override TB_SIM := verilator
tb-cov: override TB_RAND := 0
tb-cov: $(call tb_case_files,$(TEST)) $(TB_VL_BIN)
	@mkdir -p $(TB_OUT)/cov
	@dat=$(TB_RUN_DIR)/coverage.dat; current=0; \
	if [ -f $$dat ] && [ "$$(cat $(TB_RUN_DIR)/passed 2> /dev/null)" = '$(TB_VL_RUN)' ]; then \
	  current=1; for f in $(TB_VL_BIN) $(call tb_case_files,$(TEST)); do \
	    [ $$dat -nt $$f ] || current=0; done; \
	fi; \
	if [ $$current -eq 1 ]; then echo "PASS $(TEST): coverage file of the passed run in $(TB_RUN_DIR)"; \
	else $(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=$(TEST) TB_SIM=verilator \
	  TB_RAND=0 || exit 1; fi; \
	cp $$dat $(TB_OUT)/cov/$(TEST).dat

# Model cases of the tests in $(1), built before a suite so that tests that
# share a case never race to write it
tb_suite_cases = $(sort $(foreach t,$(1),$(call tb_case_files,$(t))))

tb-cases:
	@$(if $(TB_CASE_LIST),$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk \
	  $(call tb_suite_cases,$(TB_CASE_LIST)) > /dev/null)

# Prints the output of each test (1) of a suite in list order and its
# verdict. A failure listed in known_issues.txt under the suite's key (2)
# or "all" is reported and does not fail the suite.
TB_KNOWN := $(TB_DIR)/known_issues.txt

define tb_report
failed=""; known=""; for t in $(1); do \
	  cat $(TB_OUT)/suite/$(2)/$$t.out 2> /dev/null; \
	  listed=0; grep -Eq "^$$t +($(2)|all) " $(TB_KNOWN) && listed=1; \
	  if [ "$$(cat $(TB_OUT)/suite/$(2)/$$t.rc 2> /dev/null)" = 0 ]; then \
	    [ $$listed -eq 0 ] || echo "XPASS $$t: listed in $(TB_KNOWN)"; \
	  elif [ $$listed -eq 1 ]; then known="$$known $$t"; \
	  else failed="$$failed $$t"; fi; \
	done; \
	[ -z "$$known" ] || echo "KNOWN ISSUES:$$known"; \
	[ -z "$$failed" ] || { echo "FAILED:$$failed"; exit 1; }
endef

# Runs a list of tests (1) through a target (2) with settings (3), TB_JOBS
# at a time, and reports them under the suite's key (4). The first test
# runs alone, because the team simulator compiles into its cache on its
# first run.
TB_SUITE_OUT = $(TB_OUT)/suite/$(4)
TB_SUITE_RUN = xargs -n 1 sh -c '$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk $(2) TEST=$$1 \
               $(3) > $(TB_SUITE_OUT)/$$1.out 2>&1; echo $$? > $(TB_SUITE_OUT)/$$1.rc' sh

define tb_suite
@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk -j$(TB_JOBS) tb-cases TB_CASE_LIST="$(1)" || exit 1; \
	rm -rf $(TB_SUITE_OUT); mkdir -p $(TB_SUITE_OUT); \
	printf '%s\n' $(firstword $(1)) | $(TB_SUITE_RUN); \
	printf '%s\n' $(wordlist 2,$(words $(1)),$(1)) | $(TB_SUITE_RUN:xargs=xargs -P $(TB_JOBS)); \
	$(call tb_report,$(1),$(4))
endef

# ============================================================================
# Suites in one job pool
# ============================================================================
# Each test runs in four suites: Verilator and the team simulator, each from
# reset and from a random two-state start. TB_POOL names the suites that
# share one pool of job slots, in which the longest runs start first. A
# run's processor time is taken from the suite's last output where there is
# one, and is guessed from the simulator and TB_LONG_TESTS otherwise.
TB_SUITES      := verilator verilator-rand team team-rand
TB_POOL        ?= $(TB_SUITES)
TB_LONG_TESTS  ?= if_session seq_toggle_50 seq_toggle_25 seq_toggle_12 $(IF_TRAFFIC_TESTS)

TB_SUITE_verilator      = $(TB_TESTS)
TB_SUITE_verilator-rand = $(TB_RAND_TESTS)
TB_SUITE_team           = $(TB_TEAM_TESTS)
TB_SUITE_team-rand      = $(TB_TEAM_RAND_TESTS)

tb_suite_tests = $(TB_SUITE_$(1))
tb_suite_sim   = $(if $(filter team%,$(1)),team,verilator)
tb_suite_set   = TB_SIM=$(call tb_suite_sim,$(1)) TB_RAND=$(if $(filter %-rand,$(1)),1,0)
tb_suite_image = $(if $(filter team%,$(1)),$(TB_OUT)/tb_files.f,$(TB_VL_BIN))

# The team simulator's first run fills its cache for every later run, so
# its suites wait for one run of the first test
TB_POOL_TEAM   := $(firstword $(filter team%,$(TB_POOL)))
TB_WARM_JOB    := $(if $(TB_POOL_TEAM),tb-job/$(TB_POOL_TEAM)/$(firstword $(call tb_suite_tests,$(TB_POOL_TEAM))))

tb-pool:
	@jobs=$$(for job in $(foreach s,$(TB_POOL),$(addprefix $(s)/,$(call tb_suite_tests,$(s)))); do \
	  s=$${job%/*}; t=$${job#*/}; \
	  case $$s in team*) guess=20;; *) guess=4;; esac; \
	  n=$$(sed -n -e "s/^[PF][AI][SL][SL] $$t[ :].* \([0-9][0-9]*\)[.0-9]* s of CPU.*/\1/p" \
	    $(TB_OUT)/suite/$$s/$$t.out 2> /dev/null | head -1); \
	  case " $(TB_LONG_TESTS) " in *" $$t "*) long=3;; *) long=1;; esac; \
	  echo "$${n:-$$((guess * long))} $$job"; \
	done | sort -s -k1,1nr | cut -d' ' -f2); \
	$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-pool-jobs TB_POOL="$(TB_POOL)" TB_POOL_JOBS="$$jobs"

# The warm-up run and the Verilator image come first, because every run
# waits for one of them
tb-pool-jobs: $(TB_WARM_JOB) $(if $(filter verilator%,$(TB_POOL)),$(TB_VL_BIN)) \
              $(addprefix tb-job/,$(TB_POOL_JOBS))
	@status=0; \
	$(foreach s,$(TB_POOL),echo "suite $(s)"; ( $(call tb_report,$(call tb_suite_tests,$(s)),$(s)) ) || status=1; ) \
	exit $$status

tb-pool-start:
	@rm -rf $(foreach s,$(TB_POOL),$(TB_OUT)/suite/$(s)); mkdir -p $(foreach s,$(TB_POOL),$(TB_OUT)/suite/$(s))

# Inputs of a test other than its model cases, for example files derived
# from them, built once before its runs
TB_SUITE_TESTS := $(sort $(foreach s,$(TB_SUITES),$(call tb_suite_tests,$(s))))
TB_INPUT_JOBS  := $(addprefix tb-inputs/,$(TB_SUITE_TESTS))
.PHONY: $(TB_INPUT_JOBS)
$(foreach t,$(TB_SUITE_TESTS),$(eval tb-inputs/$(t): $(call tb_case_files,$(t))))
$(TB_INPUT_JOBS): tb-inputs/%: $(TB_OUT)/tb_files.f
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=$* TB_SIM=team TB_INPUTS_ONLY=1 > /dev/null

# One run of a test in a suite, its output and exit status kept for the report
define tb_job_rule
TB_JOBS_$(1) := $(addprefix tb-job/$(1)/,$(call tb_suite_tests,$(1)))
.PHONY: $$(TB_JOBS_$(1))
$$(filter-out $(TB_WARM_JOB),$$(TB_JOBS_$(1))): tb-job/$(1)/%: tb-inputs/% $(call tb_suite_image,$(1)) \
    $(if $(filter team%,$(1)),$(TB_WARM_JOB)) | tb-pool-start
	@$$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=$$* $(call tb_suite_set,$(1)) \
	  > $(TB_OUT)/suite/$(1)/$$*.out 2>&1; echo $$$$? > $(TB_OUT)/suite/$(1)/$$*.rc
endef
$(foreach s,$(TB_SUITES),$(eval $(call tb_job_rule,$(s))))

ifneq ($(TB_WARM_JOB),)
$(TB_WARM_JOB): tb-job/$(TB_POOL_TEAM)/%: tb-inputs/% $(TB_OUT)/tb_files.f | tb-pool-start
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=$* $(call tb_suite_set,$(TB_POOL_TEAM)) \
	  > $(TB_OUT)/suite/$(TB_POOL_TEAM)/$*.out 2>&1; echo $$? > $(TB_OUT)/suite/$(TB_POOL_TEAM)/$*.rc
endif

# Every suite of TB_POOL, or the suites of one simulator
tb-suites:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk -j$(TB_JOBS) tb-pool

tb-all:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk -j$(TB_JOBS) tb-pool TB_POOL=$(TB_SIM)

tb-rand:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk -j$(TB_JOBS) tb-pool TB_POOL=$(TB_SIM)-rand

tb-all-team:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-all TB_SIM=team

tb-rand-team:
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-rand TB_SIM=team

# The key-on run of the requirement, then the MBIST phase of the four
# fixture memories. The second run checks MB_CYCLES and the bus slot by slot
# against the model, so its pass lengths are printed once it has passed.
# The pass-length formula is then evaluated for the specification's example
# of eight 4,096-word memories in two groups.
tb-long:
	$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=runtime TB_SIM=$(TB_SIM)
	$(MAKE) --no-print-directory -f $(TB_DIR)/tb.mk tb-run TEST=mb_runtime TB_SIM=$(TB_SIM)
	@$(PYTHON) -c 'import sys; \
	  r = {l.split()[0]: int(l.split()[1], 16) for l in open(sys.argv[1]) if l.strip() and l[0] != "#"}; \
	  total = r["TEST_LEN"] + (1 + r["VERIFY_LEN"] if r["MERGE_SET"] else 0); \
	  print("RESULT: mb_runtime: MB_CYCLES and the bus equal the model, %d cycles " \
	        "(test pass %d, verify pass %d)" % (r["CYCLES"], r["TEST_LEN"], r["VERIFY_LEN"])); \
	  sys.exit(total != r["CYCLES"])' $(TB_OUT)/runtime_mb/mb_result.txt
	@$(PYTHON) -c 'import sys; sys.path.insert(0, "dv/model"); import mbist_model as mb; \
	  table = [el for _, el in mb.MbConfig().table()]; \
	  test = mb.pass_length(table, 2, [(4096, 4), (4096, 4)]); \
	  print("RESULT: pass-length formula for the example: %d cycles a pass (180,243), " \
	        "%d with a verify pass (360,487)" % (test, 2 * test + 1)); \
	  sys.exit(test != 180243 or 2 * test + 1 != 360487)'

# Every test with its coverage file in $(TB_OUT)/cov. The Makefile's
# coverage target merges them with the unit testbenches' files.
tb-cov-all: $(TB_COV_BIN)
	@rm -rf $(TB_OUT)/cov
	$(call tb_suite,$(TB_TESTS),tb-cov,,verilator)

tb-clean:
	rm -rf $(TB_OUT)
