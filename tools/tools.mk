# ============================================================================
# tools.mk : commands of the team tools, included by the Makefile
# ============================================================================

include $(ROOT)/tools/sim.mk
include $(ROOT)/tools/fixture.mk
include $(ROOT)/tools/synth.mk
include $(ROOT)/tools/pnr.mk
include $(ROOT)/tools/netlist_sim.mk
-include $(ROOT)/tools/formal.mk

# Unit testbenches in the four-state simulator
UNIT_SIM      ?= poppy sim --timescale 1ns/1ps --threads 1

# Design check of one build (--top and its file list are added): latches,
# loops, undriven and multiply driven nets refused, the clock-gate wrapper
# and the save buffer macro the only black boxes
ELAB_CHECK    ?= gatesyn lint --rules chip --no-latches \
                 --blackbox nsn_clkgate --ours $(ROOT)/syn/nsn_icg_ports.v \
                 --ours $(ROOT)/syn/nsn_macro_ports.v \
                 --empty-blackboxes

# Every warning of the design check fails elab. The checker only warns on a
# select that can pass the end of a vector (SV-276), which simulates as x.
ELAB_REFUSED  ?= ^Warning:

# ============================================================================
# Tools that CI needs on the path
# ============================================================================
CI_TOOLS      ?= verilator verilator_coverage slang yosys sby poppy gatesyn

.PHONY: tools-check
tools-check:
	@missing=""; for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null 2>&1 || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "FAIL missing tool:$$missing"; exit 1; fi; \
	echo "tools found: $(CI_TOOLS)"

