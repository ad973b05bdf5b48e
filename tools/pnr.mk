# ============================================================================
# pnr.mk : synthesis and layout of the shipped builds
# ============================================================================

PNR_BLOCKS     := nsn_top nsn_pwr_arb
PNR_FLIST_nsn_top     := rtl/nsn.f
PNR_FLIST_nsn_pwr_arb := rtl/nsn_pwr_arb.f

PNR_OUT        ?= $(BUILD)/pnr
PNR_CORES      ?= 4
PNR_SYNTH      ?= gatesyn
PNR_EXE        ?= $(shell command -v laypnr)
PNR_CHECK      ?= $(PYTHON) $(ROOT)/syn/check_layout.py

pnr_results     = $(PNR_OUT)/$(1)/flow/results/asap7/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS)) $(addprefix pnr-check-,$(PNR_BLOCKS))

pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@for b in $(PNR_BLOCKS); do echo "== $$b"; cat $(PNR_OUT)/$$b/summary.txt; done

# ============================================================================
# One block: synthesis, the stock flow on laypnr, the report check
# ============================================================================
# The netlist and SDC are put where the flow's synthesis step would leave
# them, and make is told they are old (-o), so the flow never calls Yosys.
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*/synth $(call pnr_results,$*)
	@echo "synthesis of $*"
	@start=$$(date +%s); \
	$(PNR_SYNTH) $(ROOT)/tools/synth.tcl $(ROOT) $(PNR_OUT)/$*/synth \
	  $(PNR_CORES) $(ROOT)/$(PNR_FLIST_$*) $* > $(PNR_OUT)/$*/synth/synth.log 2>&1; \
	rc=$$?; echo "synthesis $$(( $$(date +%s) - start ))" > $(PNR_OUT)/$*/wall_seconds; \
	if [ $$rc -ne 0 ]; then tail -30 $(PNR_OUT)/$*/synth/synth.log; \
	  echo "FAIL pnr-$*: synthesis exit status $$rc"; exit 1; fi
	@if grep -E "SDC-00[23]\]|OUT-012\]|^ERROR" $(PNR_OUT)/$*/synth/synth.log; then \
	  echo "FAIL pnr-$*: constraints not applied or barred cells used"; exit 1; fi
	@cp $(PNR_OUT)/$*/synth/$*_syn.v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(ROOT)/syn/$*.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "layout of $* ($(PNR_CORES) cores)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(PNR_OUT)/$*/flow -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/$*/config.mk WORK_HOME=$(PNR_OUT)/$*/flow \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_OUT)/$*/synth/$*_syn.v \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  finish > $(PNR_OUT)/$*/flow.log 2>&1; \
	rc=$$?; echo "layout $$(( $$(date +%s) - start ))" >> $(PNR_OUT)/$*/wall_seconds; \
	if [ $$rc -ne 0 ]; then tail -30 $(PNR_OUT)/$*/flow.log; \
	  echo "FAIL pnr-$*: flow exit status $$rc"; exit 1; fi
	@$(MAKE) --no-print-directory pnr-check-$*

$(addprefix pnr-check-,$(PNR_BLOCKS)): pnr-check-%:
	$(PNR_CHECK) $(PNR_OUT)/$*/flow $* $(PNR_OUT)/$*/wall_seconds \
	  > $(PNR_OUT)/$*/summary.txt || { cat $(PNR_OUT)/$*/summary.txt; exit 1; }
	@cat $(PNR_OUT)/$*/summary.txt
