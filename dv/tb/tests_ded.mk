# ============================================================================
# tests_ded.mk : double-bit errors against slices and mask records
# ============================================================================

DED_MASK_TESTS := ded_mask_order ded_mask_far ded_mask_first ded_mask_same

TB_TESTS += ded_token $(DED_MASK_TESTS)

TB_CASES_ded_token := ded_token
TB_ARGS_ded_token  := +IF0=$(TB_OUT)/ded_token/infield.hex +MAX_CYCLES=100000

$(foreach t,$(DED_MASK_TESTS),$(eval TB_CASES_$(t) := $(t)))
$(foreach t,$(DED_MASK_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=100000))

# Four-state suite
TB_TEAM_TESTS += ded_token ded_mask_order
