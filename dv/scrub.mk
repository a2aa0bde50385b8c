SCRUB_TESTS := top_scrub_write top_scrub_queue

TESTS += $(SCRUB_TESTS)

.PHONY: $(addprefix test-,$(SCRUB_TESTS))

test-top_scrub_write:
	@$(call top_test,top_scrub_write,$(TOP_SMALL),scrub-write,16,4)

test-top_scrub_queue:
	@$(call top_test,top_scrub_queue,$(TOP_SMALL),scrub-queue,16,4)
