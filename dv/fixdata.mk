FIXDATA_TESTS := top_fixdata_scrub_write top_fixdata_scrub_queue

TESTS += $(FIXDATA_TESTS)

.PHONY: $(addprefix test-,$(FIXDATA_TESTS))

test-top_fixdata_scrub_write:
	@$(call top_test,top_fixdata_scrub_write,$(TOP_SMALL),fixdata-scrub-write,16,4)

test-top_fixdata_scrub_queue:
	@$(call top_test,top_fixdata_scrub_queue,$(TOP_SMALL),fixdata-scrub-queue,16,4)
