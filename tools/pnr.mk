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

.PHONY: pnr equivalence $(addprefix pnr-,$(PNR_BLOCKS)) \
        $(addprefix pnr-check-,$(PNR_BLOCKS)) $(addprefix equivalence-,$(PNR_BLOCKS))

# Every block is laid out and checked, and the target fails at the end if
# any step failed
pnr:
	@failed=""; rm -f $(PNR_OUT)/summary.txt; \
	for b in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$b || failed="$$failed pnr-$$b"; \
	  $(MAKE) --no-print-directory equivalence-$$b || failed="$$failed equivalence-$$b"; \
	  { cat $(PNR_OUT)/$$b/summary.txt $(PNR_OUT)/$$b/equivalence/result.txt \
	    $(PNR_OUT)/$$b/src/origin.txt; \
	    echo; } >> $(PNR_OUT)/summary.txt 2>/dev/null; \
	done; \
	echo "== $(PNR_OUT)/summary.txt"; cat $(PNR_OUT)/summary.txt; \
	if [ -n "$$failed" ]; then echo "FAILED:$$failed"; exit 1; fi

equivalence: $(addprefix equivalence-,$(PNR_BLOCKS))

# ============================================================================
# One block: synthesis, the stock flow on laypnr, the report check
# ============================================================================
# The netlist and SDC are put where the flow's synthesis step would leave
# them, and make is told they are old (-o), so the flow never calls Yosys.
# The RTL and the SDC are copied to src/ first, with the commit and the
# files that differ from it in origin.txt. Synthesis, the layout and the
# equivalence reference all read that copy, because a source saved in the
# tree while the layout runs would otherwise reach the reference alone and
# fail the equivalence check.
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*/synth $(call pnr_results,$*)
	@cd $(ROOT) && for f in $(PNR_FLIST_$*) $$(sed -e 's/#.*//' $(PNR_FLIST_$*)) syn/$*.sdc; do \
	  mkdir -p $(PNR_OUT)/$*/src/$$(dirname $$f) && cp $$f $(PNR_OUT)/$*/src/$$f || \
	  { echo "FAIL pnr-$*: cannot copy $$f"; exit 1; }; done
	@{ echo "commit $$(git -C $(ROOT) rev-parse HEAD)"; \
	  cd $(ROOT) && git status --porcelain -- $(PNR_FLIST_$*) \
	    $$(sed -e 's/#.*//' $(PNR_FLIST_$*)) syn/$*.sdc | \
	    sed 's/^/differs /'; } > $(PNR_OUT)/$*/src/origin.txt
	@echo "synthesis of $*"
	@start=$$(date +%s); \
	$(PNR_SYNTH) $(ROOT)/tools/synth.tcl $(PNR_OUT)/$*/src $(PNR_OUT)/$*/synth \
	  $(PNR_CORES) $(PNR_OUT)/$*/src/$(PNR_FLIST_$*) $* > $(PNR_OUT)/$*/synth/synth.log 2>&1; \
	rc=$$?; echo "synthesis $$(( $$(date +%s) - start ))" > $(PNR_OUT)/$*/wall_seconds; \
	if [ $$rc -ne 0 ]; then tail -30 $(PNR_OUT)/$*/synth/synth.log; \
	  echo "FAIL pnr-$*: synthesis exit status $$rc"; exit 1; fi
	@if grep -E "SDC-00[23]\]|OUT-012\]|^ERROR" $(PNR_OUT)/$*/synth/synth.log; then \
	  echo "FAIL pnr-$*: constraints not applied or barred cells used"; exit 1; fi
	@cp $(PNR_OUT)/$*/synth/$*_syn.v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_OUT)/$*/src/syn/$*.sdc $(call pnr_results,$*)/1_2_yosys.sdc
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

# ============================================================================
# Equivalence of the routed netlist with the RTL
# ============================================================================
PNR_EQ_TOOL    ?= eqcheck
PNR_EQ_BUDGET  ?= 1800
PNR_EQ_CLOCKS_nsn_top     := i_clk i_tck
PNR_EQ_CLOCKS_nsn_pwr_arb := i_clk
PNR_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS     = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib fakeram_256x128.lib)

# Macros of each block, proved as black boxes at their pins
PNR_EQ_BOXES_nsn_top     := 4
PNR_EQ_BOXES_nsn_pwr_arb := 0

pnr_quote       = $(subst $(eval) ,$(comma) ,$(foreach w,$(1),'$(w)'))
comma          := ,

# eqcheck refuses inputs in its working folder, so they lie in in/ below it.
# With two clocks the pulse guard is off (control_rule), and crossings
# between i_clk and TCK are left to the synchronizer review.
$(addprefix equivalence-,$(PNR_BLOCKS)): equivalence-%:
	@test -f $(call pnr_results,$*)/6_final.v && test -f $(PNR_OUT)/$*/src/$(PNR_FLIST_$*) || \
	  { echo "FAIL equivalence-$*: no routed netlist or RTL copy, run make pnr-$*"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/equivalence
	@mkdir -p $(PNR_OUT)/$*/equivalence/in
	@echo "equivalence of the routed $* with its RTL"
	@start=$$(date +%s); cd $(PNR_OUT)/$*/equivalence; \
	src=$(PNR_OUT)/$*/src; \
	$(PNR_SYNTH) ref --top $* $(addprefix --lib ,$(PNR_EQ_LIBS)) --ignore-assertions \
	  -o in/ref.v --findings in/ref.found \
	  $$(sed -e 's/#.*//' -e "s|^ *\([^ ]\)|$$src/\1|" $$src/$(PNR_FLIST_$*)) > ref.log 2>&1 || \
	  { tail -20 ref.log; echo "FAIL equivalence-$*: no reference"; exit 1; }; \
	if grep -q "^stop" in/ref.found; then \
	  grep "^stop" in/ref.found; echo "FAIL equivalence-$*: reference refused"; exit 1; fi; \
	cp $(call pnr_results,$*)/6_final.v in/net.v; \
	cp -r $(PNR_OUT)/$*/synth/stages in/stages; \
	sed -e "s|@TOP@|$*|" -e "s|@LIBS@|$(call pnr_quote,$(PNR_EQ_LIBS))|" \
	  -e "s|@CLOCKS@|$(call pnr_quote,$(PNR_EQ_CLOCKS_$*))|" \
	  -e "s|@BUDGET@|$(PNR_EQ_BUDGET)|" -e "s|@THREADS@|$(PNR_CORES)|" \
	  -e "/^#/d" $(ROOT)/tools/eqcheck_job.yaml > job.yaml; \
	if [ $(words $(PNR_EQ_CLOCKS_$*)) -gt 1 ]; then echo "control_rule: off" >> job.yaml; fi; \
	$(PNR_EQ_TOOL) --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -o "Verdict: .*" eqcheck.log | tail -1); \
	echo "equivalence            exit $$rc in $$seconds s, $${verdict:-no verdict}" > result.txt; \
	cat result.txt; \
	if [ $$rc -ne 0 ]; then tail -20 eqcheck.log; echo "FAIL equivalence-$*"; exit 1; fi; \
	if [ $(PNR_EQ_BOXES_$*) -gt 0 ] && \
	   ! echo "$$verdict" | grep -q "compared at their pins alone: $(PNR_EQ_BOXES_$*)\([^0-9]\|$$\)"; then \
	  echo "FAIL equivalence-$*: expected $(PNR_EQ_BOXES_$*) macros compared at their pins"; \
	  exit 1; fi; \
	echo "PASS equivalence-$*"
