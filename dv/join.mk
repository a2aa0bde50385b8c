JOIN_TESTS := top_join_held_mshr

TESTS += $(JOIN_TESTS)

.PHONY: $(addprefix test-,$(JOIN_TESTS))

test-top_join_held_mshr:
	@$(call top_test,top_join_held_mshr,$(TOP_SMALL),join-held-mshr,16,4)
