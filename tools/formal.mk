# ============================================================================
# formal.mk : team simulator command for the assertion testbenches
# ============================================================================

# The assertion testbenches run in a folder of their own, so each keeps its
# compile in its own cache and the later seeds reuse it.
FORMAL_SIM      ?= poppy
FORMAL_SIM_RUN  ?= $(FORMAL_SIM) sim --timescale 1ns/1ps --threads 1 --cache sim_cache
