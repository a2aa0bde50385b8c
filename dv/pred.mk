PRED_GOALS := dv/model/hl_pred_goals.py
PRED_TOP_TESTS := top_pred_train_up top_pred_train_down top_pred_sample_queue top_pred_duel_off \
	top_pred_duel_on top_pred_duel_macros top_pred_modes top_pred_disable top_pred_reset

TESTS += $(PRED_TOP_TESTS)

.PHONY: $(addprefix test-,$(PRED_TOP_TESTS))

# name, test, goal, plusargs, model arguments, at the small size
pred_top_test = $(call top_test,$(1),$(TOP_SMALL),$(2),16,4,$(4),$(5)) && \
	python3 $(PRED_GOALS) --goal $(3) --log $(WORK)/$(1)/oplog.txt --sim-log $(WORK)/$(1)/sim.log \
		--sets 16 --ways 4 $(5) > $(WORK)/$(1)/goal.log 2>&1

test-top_pred_train_up:
	@$(call pred_top_test,top_pred_train_up,pred-train-up,train-up)

test-top_pred_train_down:
	@$(call pred_top_test,top_pred_train_down,pred-train-down,train-down)

test-top_pred_sample_queue:
	@$(call pred_top_test,top_pred_sample_queue,pred-sample-queue,sample-queue)

test-top_pred_duel_off:
	@$(call pred_top_test,top_pred_duel_off,pred-duel-off,duel-off,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_pred_duel_on:
	@$(call pred_top_test,top_pred_duel_on,pred-duel-on,duel-on,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_pred_duel_macros:
	@$(call pred_top_test,top_pred_duel_macros,pred-duel-macros,duel-macros,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_pred_modes:
	@$(call pred_top_test,top_pred_modes,pred-modes,modes,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_pred_disable:
	@$(call pred_top_test,top_pred_disable,pred-disable,disable)

test-top_pred_reset:
	@$(call pred_top_test,top_pred_reset,pred-reset,reset)
