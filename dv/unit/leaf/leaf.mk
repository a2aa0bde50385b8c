LEAF_DIR := dv/unit/leaf
LEAF_UNITS := secded fifo ram arb

TESTS += $(addprefix leaf_,$(LEAF_UNITS))
TESTS += $(addsuffix _verilator,$(addprefix leaf_,$(LEAF_UNITS)))

.PHONY: $(addprefix test-leaf_,$(LEAF_UNITS))
.PHONY: $(addsuffix _verilator,$(addprefix test-leaf_,$(LEAF_UNITS)))

$(addprefix test-leaf_,$(LEAF_UNITS)): test-leaf_%:
	@$(call sim_test,leaf_$*,$(LEAF_DIR)/$*.f,tb)

$(addsuffix _verilator,$(addprefix test-leaf_,$(LEAF_UNITS))): test-leaf_%_verilator:
	@$(call verilator_test,leaf_$*_verilator,$(LEAF_DIR)/$*.f,tb)
