# ============================================================================
# netlist_sim.mk : synthesized nsn_top in the four-state simulator
# ============================================================================

NETSIM_OUT     ?= $(BUILD)/netsim
NETSIM_TEST    ?= keyon_n2
NETSIM_IF_TEST ?= if_slices_n2
NETSIM_MB_TEST ?= mb_rep1
NETSIM_NETLIST ?= $(SYNTH_OUT)/nsn_top_syn.v
NETSIM_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

# The save buffer macros run on the testbench's model, never on the PDK's
NETSIM_MACROS   = $(ROOT)/rtl/nsn_ram_bank.sv $(TB_DIR)/tb_fakeram.sv

# The collars of the testbench partition stay RTL and need the package
NETSIM_PKGS     = $(ROOT)/rtl/nsn_pkg.sv

# The kit's cell models take their delayed inputs from the timing checks,
# which -nospecify ties straight to the pins. Every flop starts at x.
NETSIM_RUN      = poppy sim --timescale 1ps/1ps --threads 1 -nospecify --build-threads $(TB_JOBS) --seed $(TB_SEED)

.PHONY: netlist-sim netlist-keyon netlist-infield netlist-mbist netlist-reset

netlist-sim: netlist-keyon netlist-infield netlist-mbist netlist-reset

# An in-field session on the netlist, save and restore through the macro
# model, in the same testbench build
netlist-infield: netlist-keyon
	@$(MAKE) --no-print-directory netlist-keyon NETSIM_TEST=$(NETSIM_IF_TEST)

# A memory BIST run with soft repair through the RTL collars of the
# testbench partition, in the same testbench build
netlist-mbist: netlist-keyon
	@$(MAKE) --no-print-directory netlist-keyon NETSIM_TEST=$(NETSIM_MB_TEST)

NETSIM_RTL      := $(addprefix $(ROOT)/,$(shell sed -e 's/\#.*//' $(ROOT)/rtl/nsn.f))

$(NETSIM_NETLIST): $(NETSIM_RTL) $(ROOT)/syn/nsn_top.sdc $(ROOT)/tools/synth.tcl
	$(MAKE) --no-print-directory synth-nsn_top SYNTH_THREADS=$(PNR_CORES)

$(NETSIM_OUT)/cells.f: $(ROOT)/tools/netlist_sim.mk
	@test -n "$$FLOW_HOME" || { echo "netlist-sim: FLOW_HOME is not set"; exit 1; }
	@test -n "$(NETSIM_CELLS)" || { echo "netlist-sim: no ASAP7 cell models"; exit 1; }
	@mkdir -p $(NETSIM_OUT)
	@for f in $(NETSIM_CELLS); do echo $$f; done > $@

# Top-level test against the reference model, with the netlist as the DUT.
# The testbench's make file is read after this one, so its cases and the
# scan fixture are built from the recipe. The cover checker reads nets
# inside the RTL, which the flat netlist does not have, so it is left out.
# NSN_NETLIST tells the tests that reach into the design to take the
# netlist's instance names.
NETSIM_TB_SRCS   = $(filter-out %/tb_cover.sv,$(TB_SRCS))

netlist-keyon: $(NETSIM_NETLIST) $(NETSIM_OUT)/cells.f
	@$(MAKE) --no-print-directory $(FIXTURE_OUT)/cut_scan.v $(call tb_case_files,$(NETSIM_TEST))
	@{ echo "+define+NSN_NETLIST"; echo "+incdir+$(TB_DIR)"; echo "+incdir+$(FIXTURE_OUT)"; \
	  echo $(NETSIM_NETLIST); cat $(NETSIM_OUT)/cells.f; \
	  for f in $(NETSIM_PKGS) $(NETSIM_MACROS) $(TB_CUT_SRCS) $(NETSIM_TB_SRCS); do echo $$f; done; } \
	  > $(NETSIM_OUT)/keyon_files.f
	@start=$$(date +%s); \
	$(TB_DIR)/run_test.sh $(NETSIM_TEST) $(NETSIM_OUT)/$(NETSIM_TEST)/sim.log -- \
	  $(NETSIM_RUN) --top tb_top --cache $(NETSIM_OUT)/cache_tb -f $(NETSIM_OUT)/keyon_files.f \
	  +TEST=$(NETSIM_TEST) $(call tb_case_args,$(NETSIM_TEST)) $(TB_ARGS_$(NETSIM_TEST)); \
	rc=$$?; echo "netlist $(NETSIM_TEST) exit $$rc in $$(( $$(date +%s) - start )) s wall"; exit $$rc

# Reset from x: every control output known from the end of reset on. The
# testbench prints its count of control outputs (CONTROLS n) and one
# CHECKED line for each, and the run fails without exactly one count line.
netlist-reset: $(NETSIM_NETLIST) $(NETSIM_OUT)/cells.f
	@{ echo $(NETSIM_NETLIST); cat $(NETSIM_OUT)/cells.f; \
	  for f in $(NETSIM_MACROS) $(TB_DIR)/tb_reset_known.sv; do echo $$f; done; } \
	  > $(NETSIM_OUT)/reset_files.f
	@mkdir -p $(NETSIM_OUT)/reset_known
	@start=$$(date +%s); \
	$(NETSIM_RUN) --top tb_reset_known --cache $(NETSIM_OUT)/cache_reset \
	  -f $(NETSIM_OUT)/reset_files.f > $(NETSIM_OUT)/reset_known/sim.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -E "^(RESULT|NOTE|ERROR)" $(NETSIM_OUT)/reset_known/sim.log; \
	checked=$$(grep -c "^CHECKED: " $(NETSIM_OUT)/reset_known/sim.log); \
	controls=$$(sed -n 's/^CONTROLS \([1-9][0-9]*\)$$/\1/p' $(NETSIM_OUT)/reset_known/sim.log); \
	if [ "$$(echo "$$controls" | grep -c .)" != 1 ]; then \
	  tail -20 $(NETSIM_OUT)/reset_known/sim.log; \
	  echo "FAIL netlist-reset: exit $$rc, no single CONTROLS line from the testbench"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -qx "PASS reset_known" $(NETSIM_OUT)/reset_known/sim.log || \
	   [ "$$checked" != "$$controls" ]; then \
	  tail -20 $(NETSIM_OUT)/reset_known/sim.log; \
	  echo "FAIL netlist-reset: exit $$rc, $$checked of $$controls outputs checked"; exit 1; fi; \
	echo "PASS netlist-reset: $$checked control outputs known, $$seconds s wall"
