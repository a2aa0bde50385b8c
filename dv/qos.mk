QOS_TESTS := top_qos_mix

TESTS += $(QOS_TESTS)

.PHONY: $(addprefix test-,$(QOS_TESTS))

test-top_qos_mix:
	@$(call top_test,top_qos_mix,$(TOP_SMALL),qos-mix,16,4)
