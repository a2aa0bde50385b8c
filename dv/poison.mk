POISON_TESTS := top_poison_partial_race

TESTS += $(POISON_TESTS)

# a partial write hit clears the line in an older failing read's record, so the line is never poisoned (README, known issues)
KNOWN_FAIL += top_poison_partial_race

.PHONY: $(addprefix test-,$(POISON_TESTS))

test-top_poison_partial_race:
	@$(call top_test,top_poison_partial_race,$(TOP_SMALL),poison-partial-race,16,4)
