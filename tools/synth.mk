# ============================================================================
# synth.mk : synthesis of nsn_top and nsn_mcol at the slow corner
# ============================================================================

SYNTH_TOOL    ?= gatesyn
SYNTH_SCRIPT  ?= $(ROOT)/tools/synth.tcl
SYNTH_OUT     ?= $(BUILD)/synth
SYNTH_THREADS ?= 8

# ============================================================================
# Builds
# ============================================================================
# nsn_top writes to SYNTH_OUT, where the netlist simulation reads it. The
# collar is built at its largest shape. The capture clock outputs are the
# only ports without a data delay.
SYNTH_BUILDS             := nsn_top nsn_mcol
SYNTH_FLIST_nsn_top      := rtl/nsn.f
SYNTH_DIR_nsn_top         = $(SYNTH_OUT)
SYNTH_PARAMS_nsn_top     :=
SYNTH_UNTIMED_nsn_top    := 4
SYNTH_UNTIMED_PORT_nsn_top := o_cut_clk
SYNTH_BUSES_nsn_top      := 2
SYNTH_FLIST_nsn_mcol     := rtl/nsn_mcol.f
SYNTH_DIR_nsn_mcol        = $(SYNTH_OUT)/nsn_mcol
SYNTH_PARAMS_nsn_mcol    := WIDTH=128 DEPTH=1024 COL_MUX=8 SPARE_ROWS=2 SPARE_COLS=2
SYNTH_UNTIMED_nsn_mcol   := 0
SYNTH_UNTIMED_PORT_nsn_mcol :=
SYNTH_BUSES_nsn_mcol     := 0

.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS))

# Both builds run, and the target fails at the end if either failed
synth:
	@failed=""; for b in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$b || failed="$$failed synth-$$b"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAILED:$$failed"; exit 1; fi

# ============================================================================
# One build
# ============================================================================
# Figures are read back from the reports, and a missing line fails the target
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR_$*)
	@rm -f $(SYNTH_DIR_$*)/*.rpt $(SYNTH_DIR_$*)/$*_syn.v $(SYNTH_DIR_$*)/synth.log \
	  $(SYNTH_DIR_$*)/summary.txt $(SYNTH_DIR_$*)/wall_seconds
	@echo "synthesis of $* at the slow corner $(SYNTH_PARAMS_$*)"
	@start=$$(date +%s); \
	$(SYNTH_TOOL) $(SYNTH_SCRIPT) $(ROOT) $(SYNTH_DIR_$*) $(SYNTH_THREADS) \
	  $(ROOT)/$(SYNTH_FLIST_$*) $* $(SYNTH_PARAMS_$*) > $(SYNTH_DIR_$*)/synth.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(SYNTH_DIR_$*)/wall_seconds; \
	if [ $$rc -ne 0 ]; then \
	  tail -30 $(SYNTH_DIR_$*)/synth.log; echo "FAIL synth-$*: exit status $$rc"; exit 1; fi
	@if grep -E "SDC-00[23]\]|OUT-012\]|^ERROR" $(SYNTH_DIR_$*)/synth.log; then \
	  echo "FAIL synth-$*: constraints not applied or barred cells used"; exit 1; fi
	@untimed=$$(sed -n 's/.*\[SDC-006\] \([0-9]*\) port bits.*/\1/p' $(SYNTH_DIR_$*)/synth.log); \
	if [ "$${untimed:-0}" != "$(SYNTH_UNTIMED_$*)" ] || \
	   { [ -n "$(SYNTH_UNTIMED_PORT_$*)" ] && \
	     ! grep -q "SDC-006.*$(SYNTH_UNTIMED_PORT_$*)" $(SYNTH_DIR_$*)/synth.log; }; then \
	  grep "SDC-006" $(SYNTH_DIR_$*)/synth.log; \
	  echo "FAIL synth-$*: $${untimed:-0} untimed port bits, expected $(SYNTH_UNTIMED_$*)"; \
	  exit 1; fi
	@set -e; out=$(SYNTH_DIR_$*); \
	get() { v=$$(sed -n "s/^$$2 \(.*\)$$/\1/p" $$out/$$1 | head -1); \
	  if [ -z "$$v" ]; then echo "FAIL synth-$*: no '$$2' in $$1" >&2; exit 1; fi; \
	  echo "$$v"; }; \
	wns=$$(get results.rpt "worst slack"); \
	tns=$$(get results.rpt "total negative slack"); \
	cells=$$(get results.rpt cells); \
	regs=$$(get results.rpt registers); \
	area=$$(get results.rpt area); \
	cpu=$$(get results.rpt cpu); \
	macros=$$(get macros.rpt macros); \
	macro_area=$$(get macros.rpt "macro area"); \
	unit_cells=$$(awk '$$1 == "total" { print $$2 }' $$out/unit_area.rpt); \
	unit_regs=$$(awk '$$1 == "total" { print $$3 }' $$out/unit_area.rpt); \
	if [ "$$unit_cells" != "$$cells" ] || [ "$$unit_regs" != "$$regs" ]; then \
	  echo "FAIL synth-$*: unit table ($$unit_cells cells, $$unit_regs flops)" \
	    "disagrees with the results ($$cells cells, $$regs registers)"; exit 1; fi; \
	paths=$$(grep -c "^Endpoint .*, slack " $$out/paths.rpt || true); \
	ends=$$(grep -c "^Endpoint .*, slack " $$out/endpoints.rpt || true); \
	if [ "$$paths" -lt 1 ] || [ "$$paths" != "$$ends" ]; then \
	  echo "FAIL synth-$*: $$paths paths and $$ends endpoints reported"; exit 1; fi; \
	groups=$$(grep -c "ps, .* to " $$out/groups.rpt || true); \
	group_paths=$$(grep -c "^Endpoint .*, slack " $$out/group_paths.rpt || true); \
	if [ "$$groups" -lt 1 ] || [ "$$groups" != "$$group_paths" ]; then \
	  echo "FAIL synth-$*: $$groups path groups and $$group_paths group paths"; exit 1; fi; \
	period=$$(sed -n 's/^Module $*: period \([0-9.]*\),.*/\1/p' $$out/estimate.rpt); \
	if [ -z "$$period" ]; then echo "FAIL synth-$*: no period in estimate.rpt"; exit 1; fi; \
	estimate=$$(sed -n 's/.*\[FLOW-040\] //p' $$out/synth.log); \
	if [ -z "$$estimate" ]; then echo "FAIL synth-$*: no layout estimate"; exit 1; fi; \
	test -f $$out/crossings.rpt || { echo "FAIL synth-$*: no crossings.rpt"; exit 1; }; \
	buses=$$(grep -c "endpoints, worst slack -\?[0-9.]* ps, bound [0-9.]* ps$$" $$out/crossings.rpt || true); \
	if [ "$$buses" != "$(SYNTH_BUSES_$*)" ] || \
	   [ "$$(grep -c . $$out/crossings.rpt || true)" != "$$buses" ]; then \
	  echo "FAIL synth-$*: $$buses bounded buses in crossings.rpt, expected $(SYNTH_BUSES_$*)"; exit 1; fi; \
	if grep -q "worst slack -" $$out/crossings.rpt; then \
	  cat $$out/crossings.rpt; echo "FAIL synth-$*: negative slack on a crossing bus"; exit 1; fi; \
	failing=$$(grep -c "^Endpoint .*, slack -" $$out/failing.rpt || true); \
	others=$$(grep -v "^Endpoint .*, slack -" $$out/failing.rpt | \
	  grep -vcix "no path is found" || true); \
	if [ "$$others" != 0 ]; then \
	  echo "FAIL synth-$*: unparsed lines in failing.rpt"; exit 1; fi; \
	{ \
	  echo "build                  $* $(SYNTH_PARAMS_$*)"; \
	  echo "corner                 slow (SS), clock i_clk $$period ps"; \
	  echo "worst setup slack      $$wns ps"; \
	  echo "total negative slack   $$tns ps"; \
	  echo "failing endpoints      $$failing"; \
	  echo "total area             $$area um2"; \
	  echo "macros                 $$macros, $$macro_area um2 of the total"; \
	  echo "cells                  $$cells"; \
	  echo "registers              $$regs"; \
	  echo "run time               $$(cat $$out/wall_seconds) s wall, $$cpu CPU"; \
	  echo "layout estimate        $$estimate"; \
	  echo "worst path of each group (slack, start to end):"; \
	  cat $$out/groups.rpt; \
	  if [ "$(SYNTH_BUSES_$*)" != 0 ]; then \
	    echo "crossing buses between i_clk and TCK:"; cat $$out/crossings.rpt; fi; \
	} > $$out/summary.txt
	@cat $(SYNTH_DIR_$*)/summary.txt
	@cat $(SYNTH_DIR_$*)/unit_area.rpt
