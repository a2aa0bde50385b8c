BANK_MNT_DIR := dv/unit/bank_mnt

TESTS += bank_mnt_unit bank_mnt_unit_verilator

.PHONY: test-bank_mnt_unit test-bank_mnt_unit_verilator

test-bank_mnt_unit:
	@$(call sim_test,bank_mnt_unit/small,$(BANK_MNT_DIR)/bank_mnt.f,tb -GNUM_SETS=16 -GNUM_WAYS=4)
	@$(call sim_test,bank_mnt_unit/full,$(BANK_MNT_DIR)/bank_mnt.f,tb -GNUM_SETS=1024 -GNUM_WAYS=16)
	@$(call sim_test,bank_mnt_unit/two_sets,$(BANK_MNT_DIR)/bank_mnt.f,tb -GNUM_SETS=2 -GNUM_WAYS=4)
	@grep -h '^MEASURE' $(WORK)/bank_mnt_unit/*/sim.log

test-bank_mnt_unit_verilator:
	@$(call verilator_test,bank_mnt_unit_verilator,$(BANK_MNT_DIR)/bank_mnt.f,tb -GNUM_SETS=16)
