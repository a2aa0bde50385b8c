TAG_DIR := dv/unit/tag

TESTS += tag_unit tag_unit_verilator

.PHONY: test-tag_unit test-tag_unit_verilator

test-tag_unit:
	@$(call sim_test,tag_unit/small,$(TAG_DIR)/tag_small.f,tb)
	@$(call sim_test,tag_unit/mid,$(TAG_DIR)/tag_mid.f,tb)
	@$(call sim_test,tag_unit/full,$(TAG_DIR)/tag_full.f,tb)

test-tag_unit_verilator:
	@$(call verilator_test,tag_unit_verilator,$(TAG_DIR)/tag_small.f,tb)
