PWR_DIR := dv/unit/pwr

TESTS += pwr_unit pwr_unit_verilator

.PHONY: test-pwr_unit test-pwr_unit_verilator

test-pwr_unit:
	@$(call sim_test,pwr_unit/full,$(PWR_DIR)/pwr.f,tb -GNUM_SETS=1024)
	@$(call sim_test,pwr_unit/mid,$(PWR_DIR)/pwr.f,tb -GNUM_SETS=64)
	@$(call sim_test,pwr_unit/two_sets,$(PWR_DIR)/pwr.f,tb -GNUM_SETS=2)

test-pwr_unit_verilator:
	@$(call verilator_test,pwr_unit_verilator,$(PWR_DIR)/pwr.f,tb -GNUM_SETS=64)
