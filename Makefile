# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

ROOT    := $(CURDIR)
BUILD   := $(ROOT)/build
SEED    ?= 1
PYTHON  ?= python3

include tools/tools.mk
include dv/fixture/fixture.mk
include dv/tb/tb.mk
-include dv/formal/formal.mk
include dv/mutants/mutants.mk
include $(wildcard dv/model/*.mk)

.PHONY: all lint test elab coverage formal mutants synth pnr clean \
        lint-verilator lint-slang lint-params unit unit-% regs-check model-test taps-check runtime

all: lint test elab

# ============================================================================
# Lint: every shipped build in Verilator and slang
# ============================================================================
SHIPPED_BUILDS := nsn_top:rtl/nsn.f nsn_pwr_arb:rtl/nsn_pwr_arb.f nsn_mcol:rtl/nsn_mcol.f
LINT_VL        := verilator --lint-only -Wall rtl/lint.vlt
LINT_SLANG     := slang --quiet -Werror

lint: lint-verilator lint-slang lint-params

lint-verilator:
	@set -e; for b in $(SHIPPED_BUILDS); do \
	  top=$${b%%:*}; list=$${b#*:}; \
	  echo "verilator lint $$top"; \
	  $(LINT_VL) -f $$list --top-module $$top; \
	done

lint-slang:
	@set -e; for b in $(SHIPPED_BUILDS); do \
	  top=$${b%%:*}; list=$${b#*:}; \
	  echo "slang $$top"; \
	  $(LINT_SLANG) -f $$list --top $$top; \
	done

# Parameter rules checked at elaboration. Each case is TOP:LIST:EXPECT:OVERRIDES
# with overrides joined by commas; EXPECT is pass, or the parameter whose
# rule must stop the elaboration in both front ends with its own message.
PARAM_CASES := \
  nsn_top:rtl/nsn.f:pass:START_WDOG_RST=48000000 \
  nsn_top:rtl/nsn.f:START_WDOG_RST:START_WDOG_RST=47999999 \
  nsn_top:rtl/nsn.f:START_WDOG_RST:START_WDOG_RST=4000000 \
  nsn_top:rtl/nsn.f:START_WDOG_RST:RUN_WDOG_RST=858893460,START_WDOG_RST=1000 \
  nsn_top:rtl/nsn.f:pass:RELEASE_CYC=64 \
  nsn_top:rtl/nsn.f:RELEASE_CYC:RELEASE_CYC=63,START_WDOG_RST=48000000 \
  nsn_top:rtl/nsn.f:pass:NUM_MEMS=1 \
  nsn_top:rtl/nsn.f:NUM_MEMS:NUM_MEMS=0 \
  nsn_top:rtl/nsn.f:NUM_MEMS:NUM_MEMS=17 \
  nsn_top:rtl/nsn.f:MEM_AW:MEM_AW=0 \
  nsn_top:rtl/nsn.f:MEM_AW:NUM_MEMS=5 \
  nsn_mcol:rtl/nsn_mcol.f:pass:WIDTH=128,DEPTH=1024,COL_MUX=8,SPARE_ROWS=2,SPARE_COLS=2 \
  nsn_mcol:rtl/nsn_mcol.f:COL_MUX:COL_MUX=3 \
  nsn_mcol:rtl/nsn_mcol.f:WIDTH:WIDTH=129 \
  nsn_mcol:rtl/nsn_mcol.f:DEPTH:DEPTH=96 \
  nsn_pwr_arb:rtl/nsn_pwr_arb.f:pass:GRANT_LIMIT=1 \
  nsn_pwr_arb:rtl/nsn_pwr_arb.f:GRANT_LIMIT:GRANT_LIMIT=0 \
  nsn_pwr_arb:rtl/nsn_pwr_arb.f:NUM_REQ:NUM_REQ=0

lint-params:
	@mkdir -p $(BUILD)/lint
	@set -e; for c in $(PARAM_CASES); do \
	  top=$$(echo $$c | cut -d: -f1); list=$$(echo $$c | cut -d: -f2); \
	  expect=$$(echo $$c | cut -d: -f3); overrides=$$(echo $$c | cut -d: -f4 | tr , ' '); \
	  vl=""; sl=""; for o in $$overrides; do vl="$$vl -G$$o"; sl="$$sl -G $$o"; done; \
	  log=$(BUILD)/lint/params.log; \
	  for fe in verilator slang; do \
	    if [ $$fe = verilator ]; then \
	      $(LINT_VL) -f $$list --top-module $$top $$vl > $$log 2>&1 && rc=0 || rc=$$?; \
	    else \
	      $(LINT_SLANG) -f $$list --top $$top $$sl > $$log 2>&1 && rc=0 || rc=$$?; \
	    fi; \
	    if [ $$expect = pass ] && [ $$rc -eq 0 ]; then \
	      echo "PASS $$fe $$top $$overrides: elaborates"; \
	    elif [ $$expect != pass ] && [ $$rc -ne 0 ] && grep -q "$$top: $$expect " $$log; then \
	      echo "PASS $$fe $$top $$overrides: stopped by the $$expect rule"; \
	    else \
	      cat $$log; echo "FAIL $$fe $$top $$overrides: exit $$rc, expected $$expect"; exit 1; \
	    fi; \
	  done; \
	done

# ============================================================================
# Tests
# ============================================================================
UNIT_TBS := $(sort $(basename $(notdir $(wildcard dv/unit/tb_*.f))))

# Top-level tests in Verilator and the four-state lists in the four-state
# simulator, each from reset and from a random two-state start. The checks
# and the four suites share TB_JOBS job slots. The fixture is built before
# the suites, whose model cases read it.
test:
	@$(MAKE) --no-print-directory -j$(TB_JOBS) test-jobs

.PHONY: test-jobs test-suites
test-jobs: taps-check regs-check unit model-test fixture-check test-suites

test-suites: fixture
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-pool

unit: $(addprefix unit-,$(UNIT_TBS))

# A unit test passes only with exit status 0 and its own PASS line
unit-%: regs-check
	@mkdir -p $(BUILD)/unit
	@$(UNIT_SIM) -f dv/unit/$*.f --top $* --seed $(SEED) -I$(BUILD)/unit \
	  > $(BUILD)/unit/$*.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "^PASS $*" $(BUILD)/unit/$*.log; then \
	  tail -20 $(BUILD)/unit/$*.log; echo "FAIL $*"; exit 1; fi; echo "PASS $*"

# Register header against the register map of the specification. Both
# outputs are renamed into place, because the CI steps that run side by
# side each start with this check while unit testbenches read the header.
regs-check:
	@mkdir -p $(BUILD)/unit
	@gcc -O2 -Wall -Werror -Isw -o $(BUILD)/unit/test_regs_header.$$$$ dv/unit/test_regs_header.c && \
	  mv -f $(BUILD)/unit/test_regs_header.$$$$ $(BUILD)/unit/test_regs_header
	@$(BUILD)/unit/test_regs_header doc/interface.rst --emit-sv $(BUILD)/unit/nsn_regs.svh.$$$$ && \
	  mv -f $(BUILD)/unit/nsn_regs.svh.$$$$ $(BUILD)/unit/nsn_regs.svh

# The requirement's key-on run, start to verdict, in the four-state
# simulator. Its figure is a cycle count, and RUNTIME_SIM=verilator runs it
# on the Verilator image, which took longer in a trial on a loaded machine.
RUNTIME_SIM ?= team

runtime:
	$(MAKE) --no-print-directory tb-long TB_SIM=$(RUNTIME_SIM)

# Reference-model self-tests
model-test: fixture
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider test_model.py test_mbist_model.py

# Tap tables regenerate to the committed files
taps-check:
	$(PYTHON) rtl/gen/nsn_gen_taps.py --check

# ============================================================================
# Design check
# ============================================================================
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(SHIPPED_BUILDS); do \
	  top=$${b%%:*}; list=$${b#*:}; log=$(BUILD)/elab/$$top.log; \
	  echo "design check $$top"; \
	  $(ELAB_CHECK) --top $$top -f $$list > $$log 2>&1 || { cat $$log; exit 1; }; \
	  cat $$log; \
	  if grep -E "$(ELAB_REFUSED)" $$log > /dev/null; then \
	    echo "FAIL elab: warnings in $$top"; exit 1; fi; \
	done

# ============================================================================
# Coverage
# ============================================================================
# Line, branch and cover-point coverage over every top-level test and every
# unit testbench, measured in Verilator
COVERAGE_MIN     ?= 90
COVERAGE_EXCLUDE := dv/tb/cov_exclusions.txt
COV_OUT          := $(BUILD)/cov
UNIT_VL_OUT      := $(BUILD)/unit_vl
UNIT_VL_FLAGS    := --cc --exe --main --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
                    --timescale 1ns/1ps --x-initial unique --x-assign unique \
                    --coverage-line --coverage-user --output-groups 0 -j 1 -I$(BUILD)/unit

.PHONY: vl-unit $(addprefix vl-unit-,$(UNIT_TBS))

vl-unit: $(addprefix vl-unit-,$(UNIT_TBS))

# Every C++ file is compiled on its own (no output groups), so that
# tb_vl.mk can build the testbench processes unoptimized. The Verilator
# run-time objects are the same for every unit testbench, so they are
# compiled with the first one and copied to the others after verilating,
# which makes the copies newer than the generated make file.
UNIT_VL_FIRST   := $(firstword $(filter tb_nsn_fence,$(UNIT_TBS)) $(UNIT_TBS))
UNIT_VL_RUNTIME := verilated.o verilated_cov.o verilated_covergroup.o verilated_timing.o \
                   verilated_threads.o

.SECONDEXPANSION:
UNIT_VL_BINS    := $(foreach t,$(UNIT_TBS),$(UNIT_VL_OUT)/$(t)/Vtb)

$(UNIT_VL_BINS): $(UNIT_VL_OUT)/%/Vtb: dv/unit/%.f $$(shell sed -e 's/\#.*//' dv/unit/$$*.f) | regs-check \
  $$(if $$(filter-out $(UNIT_VL_FIRST),$$*),$(UNIT_VL_OUT)/$(UNIT_VL_FIRST)/Vtb)
	@rm -rf $(UNIT_VL_OUT)/$*; mkdir -p $(UNIT_VL_OUT)
	@verilator $(UNIT_VL_FLAGS) --top-module $* -Mdir $(UNIT_VL_OUT)/$* -o Vtb -f dv/unit/$*.f \
	  > $(UNIT_VL_OUT)/$*.build.log 2>&1 || { tail -20 $(UNIT_VL_OUT)/$*.build.log; exit 1; }
	@$(if $(filter-out $(UNIT_VL_FIRST),$*),cp $(addprefix $(UNIT_VL_OUT)/$(UNIT_VL_FIRST)/, \
	  $(UNIT_VL_RUNTIME)) $(UNIT_VL_OUT)/$*/)
	@$(MAKE) --no-print-directory -C $(UNIT_VL_OUT)/$* -f $(ROOT)/dv/tb/tb_vl.mk VM_PREFIX=V$* Vtb \
	  >> $(UNIT_VL_OUT)/$*.build.log 2>&1 || { tail -20 $(UNIT_VL_OUT)/$*.build.log; exit 1; }

# A unit test in Verilator passes as in the four-state simulator
$(addprefix vl-unit-,$(UNIT_TBS)): vl-unit-%: $(UNIT_VL_OUT)/%/Vtb
	@rm -f $(UNIT_VL_OUT)/$*/coverage.dat
	@$(UNIT_VL_OUT)/$*/Vtb +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(UNIT_VL_OUT)/$*/coverage.dat > $(UNIT_VL_OUT)/$*.log 2>&1; \
	rc=$$?; if [ $$rc -ne 0 ] || ! grep -q "^PASS $*" $(UNIT_VL_OUT)/$*.log; then \
	  tail -20 $(UNIT_VL_OUT)/$*.log; echo "FAIL $* in Verilator"; exit 1; fi; \
	echo "PASS $* in Verilator"

coverage:
	@rm -rf $(COV_OUT); mkdir -p $(COV_OUT)
	@status=0; \
	$(MAKE) --no-print-directory -j$(TB_JOBS) vl-unit > $(COV_OUT)/vl-unit.out 2>&1 & unit=$$!; \
	$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-cov-all || status=1; \
	wait $$unit || status=1; cat $(COV_OUT)/vl-unit.out; \
	dats="$$(ls $(UNIT_VL_OUT)/*/coverage.dat $(TB_OUT)/cov/*.dat 2> /dev/null)"; \
	[ -n "$$dats" ] || { echo "FAIL coverage: no coverage files"; exit 1; }; \
	verilator_coverage --write-info $(COV_OUT)/merged.info $$dats || exit 1; \
	verilator_coverage --annotate $(COV_OUT)/annotated $$dats > /dev/null || exit 1; \
	$(PYTHON) dv/tb/tb_cov_summary.py $(COV_OUT)/merged.info $(COVERAGE_EXCLUDE) \
	  $(COVERAGE_MIN) $$dats > $(COV_OUT)/summary.txt; \
	rc=$$?; cat $(COV_OUT)/summary.txt; [ $$rc -eq 0 ] || status=1; \
	[ $$status -eq 0 ] || echo "FAIL coverage: see the lines above"; exit $$status

clean:
	rm -rf $(BUILD)
