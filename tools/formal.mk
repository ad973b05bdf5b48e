# ============================================================================
# formal.mk : team simulator command for the assertion testbenches
# ============================================================================

FORMAL_SIM      ?= poppy
FORMAL_SIM_RUN  ?= $(FORMAL_SIM) sim --timescale 1ns/1ps
