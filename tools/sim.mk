# ============================================================================
# sim.mk : team simulator commands for the testbench
# ============================================================================

TEAM_SIM        ?= poppy
TEAM_SIM_CACHE  ?= $(TB_OUT)/poppy_cache
# One simulation thread a run. The runs share the machine's cores, and
# with more threads a short run took about four times the processor time.
TEAM_SIM_FLAGS  ?= --top tb_top --timescale 1ps/1ps --threads 1 --cache $(TEAM_SIM_CACHE) \
                   --build-threads $(TB_JOBS)

# Compiles once into the cache and runs one test
TEAM_SIM_RUN     = $(TEAM_SIM) sim $(TEAM_SIM_FLAGS) --seed $(TB_SEED) -f $(TB_OUT)/tb_files.f

# Random two-state start of the block, checked against a four-state run
TEAM_SIM_RAND    = --two-state=random:$(TB_SEED) --two-state-module nsn_top

# Six-block testbench of the token arbiter
TEAM_SIM_SIX_RUN = $(TEAM_SIM) sim $(subst --top tb_top,--top tb_six,$(TEAM_SIM_FLAGS)) \
                   --seed $(TB_SEED) -f $(TB_OUT)/six_files.f
