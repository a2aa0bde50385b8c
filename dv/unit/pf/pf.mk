PF_DIR := dv/unit/pf

TESTS += pf_unit pf_unit_verilator

.PHONY: test-pf_unit test-pf_unit_verilator

test-pf_unit:
	@$(call sim_test,pf_unit,$(PF_DIR)/pf.f,tb)

test-pf_unit_verilator:
	@$(call verilator_test,pf_unit_verilator,$(PF_DIR)/pf.f,tb)
