PRED_DIR := dv/unit/pred
WORKLOAD_DIR := dv/tests/cases/workloads
WORKLOAD_SETS ?= 64

.PHONY: test-pred_model workloads-estimate

# refmodel_unit runs the same self-test in CI
test-pred_model:
	python3 -m unittest dv/model/test_pred_model.py dv/model/test_workload.py

# model estimate of the compression gain, outside CI
workloads-estimate:
	python3 dv/model/hl_workload.py estimate --sets $(WORKLOAD_SETS) $(sort $(wildcard $(WORKLOAD_DIR)/*.json))
