CSR_DIR := dv/unit/csr

TESTS += csr_unit csr_unit_verilator

.PHONY: test-csr_unit test-csr_unit_verilator

test-csr_unit:
	@$(call sim_test,csr_unit,$(CSR_DIR)/csr.f,tb)

test-csr_unit_verilator:
	@$(call verilator_test,csr_unit_verilator,$(CSR_DIR)/csr.f,tb)
