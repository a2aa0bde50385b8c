PORT_DIR := dv/unit/port

TESTS += port_unit port_unit_verilator

.PHONY: test-port_unit test-port_unit_verilator

test-port_unit:
	@$(call sim_test,port_unit/mid,$(PORT_DIR)/port.f,tb)
	@$(call sim_test,port_unit/full,$(PORT_DIR)/port_full.f,tb)
	@$(call sim_test,port_unit/small,$(PORT_DIR)/port_small.f,tb)

test-port_unit_verilator:
	@$(call verilator_test,port_unit_verilator,$(PORT_DIR)/port.f,tb)
