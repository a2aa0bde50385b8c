PRED_DIR := dv/unit/pred
WORKLOAD_DIR := dv/tests/cases/workloads
WORKLOAD_SETS ?= 64

.PHONY: workloads-estimate

# model estimate of the compression gain, outside CI
workloads-estimate:
	python3 dv/model/hl_workload.py estimate --sets $(WORKLOAD_SETS) $(sort $(wildcard $(WORKLOAD_DIR)/*.json))
