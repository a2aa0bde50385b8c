CMP_DIR := dv/unit/cmp
CMP_VECTORS := $(WORK)/cmp_unit/vectors

TESTS += cmp_unit

.PHONY: test-cmp_unit

test-cmp_unit:
	@mkdir -p $(CMP_VECTORS)
	@python3 $(CMP_DIR)/cmp_vectors.py --out $(CMP_VECTORS) --seed $(SEED)
	@$(call sim_test,cmp_unit,$(CMP_DIR)/cmp.f,tb +vectors=$(abspath $(CMP_VECTORS)))
	@grep '^MEASURE' $(WORK)/cmp_unit/sim.log
