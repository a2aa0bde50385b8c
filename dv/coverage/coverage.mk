COV_CONFIG := dv/coverage/hl_cov.vlt
COV_BUILD_FLAGS = --coverage-line --coverage-user $(COV_CONFIG)
COV_DATA := $(BUILD)/coverage/data
COV_OUT := $(BUILD)/coverage
COV_REPORT := dv/coverage/hl_cov_report.py
COV_EXCLUDE := dv/coverage/hl_cov_exclude.tsv
COV_UNREACHABLE := dv/coverage/hl_cov_unreachable.tsv
COV_PLAN := doc/testplan.rst
COV_TARGET := 90

# Verilator runs whose data is merged. A known failure adds its data when it has any, and
# every other run must leave some.
COV_RUNS = $(filter %_verilator,$(TEST_SELECTED))
COV_NEEDED = $(filter-out $(KNOWN_FAIL),$(COV_RUNS))
COV_SOURCES = $(TOP_VERILATOR_SOURCES) $(wildcard dv/unit/*/*)

coverage:
	@mkdir -p $(RESULTS) $(COV_OUT)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(RESULTS)/,$(addsuffix .result,$(COV_RUNS))) || true
	@rm -f $(COV_OUT)/merged.dat $(COV_OUT)/merged.info; missing=0; \
	for name in $(COV_NEEDED); do \
		if [ "$$(cat $(RESULTS)/$$name.result 2>/dev/null)" != pass ]; then \
			echo "FAIL  $$name did not pass"; missing=1; \
		elif [ -z "$$(find $(COV_DATA)/$$name -name '*.dat' -size +0 2>/dev/null)" ]; then \
			echo "FAIL  $$name left no coverage data"; missing=1; fi; \
	done; \
	[ $$missing -eq 0 ] || exit 1; \
	verilator_coverage --write $(COV_OUT)/merged.dat \
		$$(for name in $(COV_RUNS); do find $(COV_DATA)/$$name -name '*.dat' -size +0 2>/dev/null; done) && \
	verilator_coverage --write-info $(COV_OUT)/merged.info $(COV_OUT)/merged.dat && \
	rm -rf $(COV_OUT)/annotated && \
	verilator_coverage --annotate $(COV_OUT)/annotated $(COV_OUT)/merged.dat > /dev/null && \
	{ python3 $(COV_REPORT) --info $(COV_OUT)/merged.info --dat $(COV_OUT)/merged.dat \
		--files $(RTL_LIST) --exclude $(COV_EXCLUDE) --unreachable $(COV_UNREACHABLE) --plan $(COV_PLAN) \
		--target $(COV_TARGET) > $(COV_OUT)/report.txt; status=$$?; \
	cat $(COV_OUT)/report.txt; exit $$status; }

# every unit test and the Verilator form of every top-level test, outside CI
coverage-all:
	@$(MAKE) --no-print-directory coverage VERILATOR_SCOPE=all TEST_SET=all

.PHONY: coverage-all
