# ============================================================================
# formal.mk : proofs and assertion testbenches of the formal set
# ============================================================================
#
# From the repository root: make formal, or make -f dv/formal/formal.mk formal

ifndef ROOT
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif
ifeq ($(filter %tools/formal.mk,$(MAKEFILE_LIST)),)
include $(ROOT)/tools/formal.mk
endif

FORMAL_DIR        := $(ROOT)/dv/formal
FORMAL_OUT        ?= $(ROOT)/build/formal
# Longest first, so that parallel runs end together
FORMAL_PROOFS     ?= gld_order_rep sav_crc gld_order_reach gld_order_bmc fence mcol_func \
                     mcol_1r1w bira_repair fifo_order sav_order gld_port kon_slice occ_pulses \
                     kon_keep_race acc_cdc pwr_arb acc_cdc_done kon_bound kon_keep sav_crc32 \
                     acc_run prpg_matrix pwr_arb_edge misr_matrix
FORMAL_SVA_TBS    ?= occ_pulses prpg_matrix misr_matrix fence kon_bound pwr_arb gld_order acc_cdc \
                     bira_repair mcol_func \
                     acc_cdc_done sav_order sav_crc
FORMAL_SEEDS      ?= 1 2 3
PYTHON            ?= python3

# Proofs that fail on the current RTL; they still run and must fail, and
# each one is described in the known-issues table of the README.
FORMAL_KNOWN_FAIL ?=

FORMAL_PROOF_RUNS := $(addprefix formal-proof-,$(FORMAL_PROOFS))
FORMAL_SVA_RUNS   := $(foreach t,$(FORMAL_SVA_TBS),$(addprefix formal-sva-$(t)-,$(FORMAL_SEEDS)))

.PHONY: formal formal-proofs formal-sva formal-clean formal-results-clear $(FORMAL_PROOF_RUNS) $(FORMAL_SVA_RUNS)

# ============================================================================
# Summary
# ============================================================================
# Every run leaves one result line, so a run that left none fails here.
formal: formal-proofs formal-sva
	@missing=0; \
	for item in $(addprefix proof_,$(FORMAL_PROOFS)) \
	            $(foreach t,$(FORMAL_SVA_TBS),$(addprefix sva_$(t)_,$(FORMAL_SEEDS))); do \
	  if [ ! -s $(FORMAL_OUT)/results/$$item.txt ]; then \
	    echo "no result: $$item"; missing=1; \
	  fi; \
	done; \
	cat $(FORMAL_OUT)/results/*.txt > $(FORMAL_OUT)/summary.txt; \
	echo "=== formal summary"; cat $(FORMAL_OUT)/summary.txt; \
	bad=$$(grep -c ' bad' $(FORMAL_OUT)/summary.txt); \
	good=$$(grep -c -v ' bad' $(FORMAL_OUT)/summary.txt); \
	echo "formal: $$good passed, $$bad failed"; \
	[ "$$missing" -eq 0 ] && [ "$$bad" -eq 0 ]

formal-proofs: $(FORMAL_PROOF_RUNS)

formal-sva: $(FORMAL_SVA_RUNS)

# ============================================================================
# Runs
# ============================================================================
# A run records its result and does not stop make, so the summary sees all.
formal-results-clear:
	@rm -rf $(FORMAL_OUT)/results
	@mkdir -p $(FORMAL_OUT)/results

$(FORMAL_PROOF_RUNS): formal-proof-%: formal-results-clear
	@$(FORMAL_DIR)/run_proof.sh $* $(FORMAL_OUT) \
	  $(if $(filter $*,$(FORMAL_KNOWN_FAIL)),fail,pass) || true

# The first seed of a testbench compiles it, and the others wait for that
# run, because they take its compile from the simulator's cache.
FORMAL_SEED_FIRST := $(firstword $(FORMAL_SEEDS))
$(foreach t,$(FORMAL_SVA_TBS),$(eval $(addprefix formal-sva-$(t)-,$(filter-out \
  $(FORMAL_SEED_FIRST),$(FORMAL_SEEDS))): formal-sva-$(t)-$(FORMAL_SEED_FIRST)))

$(FORMAL_SVA_RUNS): formal-sva-%: formal-results-clear
	@$(FORMAL_DIR)/run_sva.sh $(firstword $(subst -, ,$*)) $(lastword $(subst -, ,$*)) \
	  $(FORMAL_OUT) $(FORMAL_SIM_RUN) || true

formal-clean:
	rm -rf $(FORMAL_OUT)

# ============================================================================
# Deliberate test bugs
# ============================================================================
.PHONY: formal-mutants

formal-mutants:
	$(PYTHON) $(FORMAL_DIR)/run_mutants.py --sim "$(FORMAL_SIM_RUN)"
