FIXMODEL_TESTS := top_join_held_mshr

TESTS += $(FIXMODEL_TESTS)

.PHONY: $(addprefix test-,$(FIXMODEL_TESTS))

test-top_join_held_mshr:
	@$(call top_test,top_join_held_mshr,$(TOP_SMALL),join-held-mshr,16,4)
