WAKE_TESTS := top_wake_reset

TESTS += $(WAKE_TESTS)

.PHONY: $(addprefix test-,$(WAKE_TESTS))

test-top_wake_reset:
	@$(call top_test,top_wake_reset,$(TOP_SMALL),wake-reset,16,4)
