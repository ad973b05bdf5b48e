# ============================================================================
# tests_meet.mk : requests that meet at the key-on manager
# ============================================================================

MEET_TESTS := meet_start_sm meet_start_pwr meet_enable_sm meet_enable_pwr meet_rep_start \
              meet_rep_enable meet_abort_apb meet_abort_ctrl meet_abort_pin meet_abort_tap \
              if_clear_meet

TB_TESTS      += $(MEET_TESTS)
TB_TEAM_TESTS += meet_start_sm meet_rep_enable meet_abort_pin if_clear_meet

# A register run cannot take seed or mask records, so the start tests use
# a case without them
$(foreach t,$(MEET_TESTS),$(eval TB_CASES_$(t) := keyon_n2))
TB_CASES_meet_start_sm  := seq_win_a
TB_CASES_meet_start_pwr := seq_win_a

# A dropped start is only known after the verdict bound, about 620,000
# cycles, and the TAP sweep can meet the start more than once
$(foreach t,$(MEET_TESTS),$(eval TB_ARGS_$(t) := +MAX_CYCLES=1500000))
TB_ARGS_meet_abort_tap := +MAX_CYCLES=3000000

# The IF_CLEAR sweep needs one slice a point, so it runs on a session of
# two slices and reads the in-field file of its case
TB_CASES_if_clear_meet := if_clear
TB_ARGS_if_clear_meet  := +IF0=$(TB_OUT)/if_clear/infield.hex +MAX_CYCLES=150000
