# ============================================================================
# encode.mk : encoding rate of the compression decompressor
# ============================================================================

ENCODE_OUT    ?= build/comptests/encode
ENCODE_CUBES  ?= 1000
ENCODE_JOBS   ?= 2
ENCODE_SOLVER := dv/model/cube_solver.py

.PHONY: encode encode-512 encode-512-plain encode-512-mask

# Random cubes at the fixture's shift length, care bits 40 percent of the
# variables injected in the shift, with and without the mask code. Each run
# fails below 98 percent or on any solution the model does not confirm.
encode: $(FIXTURE_OUT)/chains.json
	mkdir -p $(ENCODE_OUT)
	$(PYTHON) $(ENCODE_SOLVER) --cubes $(ENCODE_CUBES) --jobs $(ENCODE_JOBS) \
	  --json $(ENCODE_OUT)/fixture.json
	$(PYTHON) $(ENCODE_SOLVER) --cubes $(ENCODE_CUBES) --jobs $(ENCODE_JOBS) --mask-en \
	  --json $(ENCODE_OUT)/fixture_mask.json

# The longest shift the fixture is run at in the run-time case
encode-512: encode-512-plain encode-512-mask

encode-512-plain:
	mkdir -p $(ENCODE_OUT)
	$(PYTHON) $(ENCODE_SOLVER) --cubes $(ENCODE_CUBES) --jobs $(ENCODE_JOBS) --shift-len 512 \
	  --json $(ENCODE_OUT)/l512.json

encode-512-mask:
	mkdir -p $(ENCODE_OUT)
	$(PYTHON) $(ENCODE_SOLVER) --cubes $(ENCODE_CUBES) --jobs $(ENCODE_JOBS) --shift-len 512 \
	  --mask-en --json $(ENCODE_OUT)/l512_mask.json
