DATA_DIR := dv/unit/data

TESTS += data_unit data_unit_verilator

.PHONY: test-data_unit test-data_unit_verilator

test-data_unit:
	@$(call sim_test,data_unit/full,$(DATA_DIR)/data.f,tb)
	@$(call sim_test,data_unit/small,$(DATA_DIR)/data_small.f,tb)

test-data_unit_verilator:
	@$(call verilator_test,data_unit_verilator,$(DATA_DIR)/data_small.f,tb)
