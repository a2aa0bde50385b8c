CMP_DIR := dv/unit/cmp
CMP_WORK := $(WORK)/cmp_unit
CMP_VERILATOR_WORK := $(WORK)/cmp_unit_verilator

TESTS += cmp_unit cmp_unit_verilator

.PHONY: test-cmp_unit test-cmp_unit_verilator

test-cmp_unit:
	@mkdir -p $(CMP_WORK)/vectors
	@python3 $(CMP_DIR)/cmp_vectors.py --out $(CMP_WORK)/vectors --seed $(SEED)
	@$(call sim_test,cmp_unit,$(CMP_DIR)/cmp.f,tb +vectors=$(abspath $(CMP_WORK)/vectors))
	@grep '^MEASURE' $(CMP_WORK)/sim.log

# the shared verilator_test passes no plusargs, and the testbench needs +vectors
test-cmp_unit_verilator:
	@mkdir -p $(CMP_VERILATOR_WORK)/vectors
	@python3 $(CMP_DIR)/cmp_vectors.py --out $(CMP_VERILATOR_WORK)/vectors --seed $(SEED)
	@rm -rf $(COV_DATA)/cmp_unit_verilator && mkdir -p $(COV_DATA)/cmp_unit_verilator
	@verilator --binary --timing --assert -j 1 -Wno-fatal $(COV_BUILD_FLAGS) --Mdir $(CMP_VERILATOR_WORK)/obj \
		-o sim -f $(CMP_DIR)/cmp.f --top-module tb > $(CMP_VERILATOR_WORK)/build.log 2>&1
	@$(CMP_VERILATOR_WORK)/obj/sim +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(COV_DATA)/cmp_unit_verilator/run.dat \
		+vectors=$(abspath $(CMP_VERILATOR_WORK)/vectors) > $(CMP_VERILATOR_WORK)/sim.log 2>&1
	@grep -q '^TEST PASSED' $(CMP_VERILATOR_WORK)/sim.log
	@grep '^MEASURE' $(CMP_VERILATOR_WORK)/sim.log
