# ============================================================================
# faultcov.mk : stuck-at coverage of the key-on pattern set
# ============================================================================
#
# From the repository root: make faultcov, or
# make -f dv/model/faultcov.mk faultcov

ifndef ROOT
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif
ifndef FIXTURE_OUT
include $(ROOT)/dv/fixture/fixture.mk
endif

PYTHON          ?= python3
FAULTCOV_OUT    := $(or $(BUILD),$(ROOT)/build)/faultcov
FAULTCOV_MIN    := 95.0
FAULTCOV_THREADS = 4
FAULTCOV_ENV     = NUMBA_NUM_THREADS=$(FAULTCOV_THREADS) NUMBA_CACHE_DIR=$(FAULTCOV_OUT)/numba

.PHONY: faultcov faultcov-test

# Full pattern set, fails below the required coverage
faultcov: $(FIXTURE_OUT)/cut_scan.v $(FIXTURE_OUT)/chains.json
	mkdir -p $(FAULTCOV_OUT)
	cd $(ROOT) && $(FAULTCOV_ENV) $(PYTHON) dv/model/fault_cov.py --out $(FAULTCOV_OUT) \
	  --netlist $(FIXTURE_OUT)/cut_scan.v --chains $(FIXTURE_OUT)/chains.json --threads $(FAULTCOV_THREADS) --min-coverage $(FAULTCOV_MIN) > $(FAULTCOV_OUT)/faultcov.log 2>&1 \
	  || (tail -40 $(FAULTCOV_OUT)/faultcov.log; exit 1)
	tail -14 $(FAULTCOV_OUT)/faultcov.log

# Simulator self-checks
faultcov-test: $(FIXTURE_OUT)/cut_scan.v $(FIXTURE_OUT)/chains.json
	mkdir -p $(FAULTCOV_OUT)
	cd $(ROOT)/dv/model && $(FAULTCOV_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider test_fault_cov.py
