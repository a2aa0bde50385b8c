DRAIN_TESTS := top_pwr_drain_backlog top_pwr_traffic

TESTS += $(DRAIN_TESTS)


.PHONY: $(addprefix test-,$(DRAIN_TESTS))

test-top_pwr_drain_backlog:
	@$(call top_test,top_pwr_drain_backlog,$(TOP_SMALL),pwr-drain-backlog,16,4,+seed=7)

test-top_pwr_traffic:
	@$(call top_test,top_pwr_traffic,$(TOP_SMALL),pwr-traffic,16,4)
