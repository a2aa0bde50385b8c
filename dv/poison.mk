POISON_TESTS := top_poison_partial_race top_poison_partial_race_2x top_poison_partial_race_4x

TESTS += $(POISON_TESTS)

.PHONY: $(addprefix test-,$(POISON_TESTS))

test-top_poison_partial_race:
	@$(call top_test,top_poison_partial_race,$(TOP_SMALL),poison-partial-race,16,4)

test-top_poison_partial_race_2x:
	@$(call top_test,top_poison_partial_race_2x,$(TOP_SMALL),poison-partial-race-2x,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_poison_partial_race_4x:
	@$(call top_test,top_poison_partial_race_4x,$(TOP_SMALL),poison-partial-race-4x,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))
