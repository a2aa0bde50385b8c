TESTS += data_unit

.PHONY: test-data_unit

test-data_unit:
	$(call sim_test,data_unit/full,dv/unit/data/data.f,tb)
	$(call sim_test,data_unit/small,dv/unit/data/data_small.f,tb)
	$(call verilator_test,data_unit/verilator,dv/unit/data/data_small.f,tb)
