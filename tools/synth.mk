# ============================================================================
# synth.mk : whole-design synthesis of nsn_top at the slow corner
# ============================================================================

SYNTH_TOOL    ?= gatesyn
SYNTH_SCRIPT  ?= $(ROOT)/tools/synth.tcl
SYNTH_FLIST   ?= $(ROOT)/rtl/nsn.f
SYNTH_OUT     ?= $(BUILD)/synth
SYNTH_THREADS ?= 8

# The capture clock outputs are the only ports without a data delay
SYNTH_UNTIMED_PORTS ?= 4

SYNTH_LOG     := $(SYNTH_OUT)/synth.log
SYNTH_SUMMARY := $(SYNTH_OUT)/summary.txt

# ============================================================================
# Build
# ============================================================================
# Figures are read back from the reports, and a missing line fails the target
synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_OUT)
	@rm -f $(SYNTH_OUT)/*.rpt $(SYNTH_OUT)/nsn_top_syn.v $(SYNTH_LOG) \
	  $(SYNTH_SUMMARY) $(SYNTH_OUT)/wall_seconds
	@echo "synthesis of nsn_top at the slow corner"
	@start=$$(date +%s); \
	$(SYNTH_TOOL) $(SYNTH_SCRIPT) $(ROOT) $(SYNTH_OUT) $(SYNTH_THREADS) \
	  $(SYNTH_FLIST) > $(SYNTH_LOG) 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(SYNTH_OUT)/wall_seconds; \
	if [ $$rc -ne 0 ]; then \
	  tail -30 $(SYNTH_LOG); echo "FAIL synth: exit status $$rc"; exit 1; fi
	@if grep -E "SDC-00[23]\]|OUT-012\]|^ERROR" $(SYNTH_LOG); then \
	  echo "FAIL synth: constraints not applied or barred cells used"; exit 1; fi
	@untimed=$$(sed -n 's/.*\[SDC-006\] \([0-9]*\) port bits.*/\1/p' $(SYNTH_LOG)); \
	if [ "$${untimed:-0}" != "$(SYNTH_UNTIMED_PORTS)" ] || \
	   ! grep -q "SDC-006.*o_cut_clk" $(SYNTH_LOG); then \
	  grep "SDC-006" $(SYNTH_LOG); \
	  echo "FAIL synth: $${untimed:-0} untimed port bits, expected $(SYNTH_UNTIMED_PORTS)"; \
	  exit 1; fi
	@set -e; out=$(SYNTH_OUT); \
	get() { v=$$(sed -n "s/^$$2 \(.*\)$$/\1/p" $$out/$$1 | head -1); \
	  if [ -z "$$v" ]; then echo "FAIL synth: no '$$2' in $$1" >&2; exit 1; fi; \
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
	  echo "FAIL synth: unit table ($$unit_cells cells, $$unit_regs flops)" \
	    "disagrees with the results ($$cells cells, $$regs registers)"; exit 1; fi; \
	paths=$$(grep -c "^Endpoint .*, slack " $$out/paths.rpt || true); \
	ends=$$(grep -c "^Endpoint .*, slack " $$out/endpoints.rpt || true); \
	if [ "$$paths" -lt 1 ] || [ "$$paths" != "$$ends" ]; then \
	  echo "FAIL synth: $$paths paths and $$ends endpoints reported"; exit 1; fi; \
	period=$$(sed -n 's/^Module nsn_top: period \([0-9.]*\),.*/\1/p' \
	  $$out/estimate.rpt); \
	if [ -z "$$period" ]; then echo "FAIL synth: no period in estimate.rpt"; exit 1; fi; \
	estimate=$$(sed -n 's/.*\[FLOW-040\] //p' $(SYNTH_LOG)); \
	if [ -z "$$estimate" ]; then echo "FAIL synth: no layout estimate"; exit 1; fi; \
	failing=$$(grep -c "^Endpoint .*, slack -" $$out/failing.rpt || true); \
	others=$$(grep -v "^Endpoint .*, slack -" $$out/failing.rpt | \
	  grep -vcix "no path is found" || true); \
	if [ "$$others" != 0 ]; then \
	  echo "FAIL synth: unparsed lines in failing.rpt"; exit 1; fi; \
	{ \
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
	} > $(SYNTH_SUMMARY)
	@cat $(SYNTH_SUMMARY)
	@cat $(SYNTH_OUT)/unit_area.rpt
