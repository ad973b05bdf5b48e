# ============================================================================
# fixture.mk : synthesis and simulator commands of the scan fixture
# ============================================================================

FIXTURE_SYNTH   ?= gatesyn $(ROOT)/tools/fixture_synth.tcl
FIXTURE_GATESIM ?= $(ROOT)/tools/fixture_gatesim.sh
