MISS_DIR := dv/unit/miss

TESTS += miss_unit miss_unit_verilator

.PHONY: test-miss_unit test-miss_unit_verilator

test-miss_unit:
	@$(call sim_test,miss_unit/full,$(MISS_DIR)/miss.f,tb)
	@$(call sim_test,miss_unit/small,$(MISS_DIR)/miss_small.f,tb)
	@$(call sim_test,miss_unit/errors,$(MISS_DIR)/miss_errors.f,tb)
	@$(call sim_test,miss_unit/wb_rate,$(MISS_DIR)/wb_rate.f,tb)

test-miss_unit_verilator:
	@$(call verilator_test,miss_unit_verilator,$(MISS_DIR)/miss_small.f,tb)
