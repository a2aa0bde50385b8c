ERR_TESTS := top_err_random_1 top_err_random_2 top_err_random_3 top_err_inv_range top_err_inv_set_way top_err_power top_cmp_ecc_4x_extract top_err_load \
	top_err_load_2

TESTS += $(ERR_TESTS)


.PHONY: $(addprefix test-,$(ERR_TESTS))

test-top_err_random_1:
	@$(call top_test,top_err_random_1,$(TOP_SMALL),err-random,16,4,$(TOP_MIX_SIM) +kind_writes=50 +rounds=1 +seed=1,$(TOP_MIX_MODEL))

test-top_err_random_2:
	@$(call top_test,top_err_random_2,$(TOP_SMALL),err-random,16,4,$(TOP_MIX_SIM) +kind_writes=50 +rounds=1 +seed=2,$(TOP_MIX_MODEL))

test-top_err_random_3:
	@$(call top_test,top_err_random_3,$(TOP_SMALL),err-random,16,4,$(TOP_MIX_SIM) +kind_writes=50 +rounds=1 +seed=3,$(TOP_MIX_MODEL))

test-top_err_inv_range:
	@$(call top_test,top_err_inv_range,$(TOP_SMALL),err-inv-range,16,4,+seed=3)

test-top_err_inv_set_way:
	@$(call top_test,top_err_inv_set_way,$(TOP_SMALL),err-inv-set-way,16,4,+seed=4)

test-top_err_power:
	@$(call top_test,top_err_power,$(TOP_SMALL),err-power,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=5,$(TOP_MIX_MODEL))

test-top_cmp_ecc_4x_extract:
	@$(call top_test,top_cmp_ecc_4x_extract,$(TOP_SMALL),cmp-ecc-4x,16,4,$(TOP_MIX_SIM) +extract=1,$(TOP_MIX_MODEL))

test-top_err_load:
	@$(call top_test,top_err_load,$(TOP_SMALL),err-load,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=6,$(TOP_MIX_MODEL))

# The simulator seed, not +seed, picks the sequence of err-load, so this run keeps seed 3. In it
# two reads of one line find a corrected injection before the scrubs of the first.
test-top_err_load_2: override SEED := 3
test-top_err_load_2:
	@$(call top_test,top_err_load_2,$(TOP_SMALL),err-load,16,4,$(TOP_MIX_SIM) +kind_writes=50,$(TOP_MIX_MODEL))
