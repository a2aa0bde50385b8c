MILP_MODEL := dv/model/hl_milp.py
MILP_CASES := dv/tests/cases/workloads
MILP_SETTINGS := $(sort $(wildcard $(MILP_CASES)/*.json)) $(MILP_CASES)/dueling/buffers_2mib.json
MILP_RUNS := $(WORK)/milp
MILP_SETS := 16
MILP_LOOPS := 12
MILP_PER_RUN ?= 4
MILP_TIME_LIMIT ?= 120

MILP_SHORT_RUNS := $(WORK)/milp_short
MILP_SHORT_SETS := 4
MILP_SHORT_LOOPS := 8
MILP_SHORT_SETTINGS := $(addprefix $(MILP_CASES)/,01_loop_fit.json 04_loop_incompressible.json)
MILP_SHORT_PER_RUN := 2
MILP_SHORT_TIME_LIMIT := 20

milp_name = $(basename $(notdir $(1)))

# The sixteen take MILP_LOOPS passes, so that every set sees a few hundred accesses. The
# buffers case keeps its own passes, which already give 256 accesses a set.
MILP_FILES := $(foreach settings,$(MILP_SETTINGS),$(MILP_RUNS)/$(call milp_name,$(settings))/measure.txt)

define milp_rules
$(MILP_RUNS)/$(call milp_name,$(1))/measure.txt:
	@$$(call work_checked_run,$$(@D),$(1),$(MILP_SETS),$$(WORK_CTRL_ON),0,,$(2)) || \
		{ echo "FAIL  $(call milp_name,$(1)) run or its replay"; exit 1; }
endef

$(foreach settings,$(filter-out %/buffers_2mib.json,$(MILP_SETTINGS)), \
	$(eval $(call milp_rules,$(settings),--loops $(MILP_LOOPS))))
$(eval $(call milp_rules,$(MILP_CASES)/dueling/buffers_2mib.json,))

TESTS += milp_short

.PHONY: milp test-milp_short

milp:
	@rm -rf $(MILP_RUNS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(MILP_FILES); runs=$$?; \
	python3 $(MILP_MODEL) check $(dir $(MILP_FILES)) --per-run $(MILP_PER_RUN) \
		--time-limit $(MILP_TIME_LIMIT) > $(MILP_RUNS)/milp.txt; status=$$?; \
	cat $(MILP_RUNS)/milp.txt; \
	[ $$runs -eq 0 ] || echo "FAIL  a run or its replay failed"; \
	[ $$runs -eq 0 ] && [ $$status -eq 0 ]

milp_short_run = $(call work_checked_run,$(MILP_SHORT_RUNS)/$(call milp_name,$(1)),$(1),$(MILP_SHORT_SETS),$(WORK_CTRL_ON),0,,--loops $(MILP_SHORT_LOOPS))

test-milp_short:
	@rm -rf $(MILP_SHORT_RUNS)
	@$(foreach settings,$(MILP_SHORT_SETTINGS),$(call milp_short_run,$(settings)) && ) true
	@python3 $(MILP_MODEL) check $(foreach settings,$(MILP_SHORT_SETTINGS), \
		$(MILP_SHORT_RUNS)/$(call milp_name,$(settings))) --per-run $(MILP_SHORT_PER_RUN) \
		--time-limit $(MILP_SHORT_TIME_LIMIT) > $(MILP_SHORT_RUNS)/milp.txt; status=$$?; \
	cat $(MILP_SHORT_RUNS)/milp.txt; \
	if [ $$status -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; fi; \
	exit $$status
