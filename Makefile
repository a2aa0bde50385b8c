include tools/tools.mk

BUILD := build
RESULTS := $(BUILD)/tests
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 900
UNIT_VERILATOR_OPT ?= -O0
TEST_TIME := /usr/bin/time -f '%e %U %S' -o

TOP := hl_top
RTL_LIST := rtl/hl_top.f
MACRO_LIST := rtl/macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
LINT_CONFIG := rtl/lint/hl_top.vlt
SMALL_PARAMS := NUM_SETS=2 NUM_WAYS=4 NUM_MSHRS=2
CLOCK_GATE_MODULE := hl_clock_gate
# units that the top level does not instantiate yet, linted alone from rtl/UNIT.f
LINT_UNITS := hl_pf
LINT_UNIT_LISTS := $(addprefix rtl/,$(addsuffix .f,$(LINT_UNITS)))

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
STD_LIBS := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
	$(LIB_DIR)/asap7sc7p5t_$(group))
MACRO_LIBS := $(foreach model,$(MACRO_MODELS),$(LIB_DIR)/$(notdir $(basename $(model))).lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DIR := $(BUILD)/synth
# The tag write queues and the bank's multi-push queues are flop arrays of up to
# about 9 kbit, because they are read at several entries per cycle, which no RAM
# macro offers. Every other array goes through the RAM wrappers.
SYNTH_MEMORY_MAX_BITS ?= 16384
WORK := $(BUILD)/work
TEST_MAKE = env -u MAKEFLAGS -u MFLAGS $(MAKE)

TESTS :=
KNOWN_FAIL :=

sim_test = mkdir -p $(WORK)/$(1) && \
	$(call sim_cmd,$(2),$(3),$(SEED)) > $(WORK)/$(1)/sim.log 2>&1 && \
	grep -q '^TEST PASSED' $(WORK)/$(1)/sim.log

verilator_test = mkdir -p $(WORK)/$(1) && rm -rf $(COV_DATA)/$(1) && mkdir -p $(COV_DATA)/$(1) && \
	verilator --binary --timing --assert -j 1 -Wno-fatal $(COV_BUILD_FLAGS) --Mdir $(WORK)/$(1)/obj \
		-MAKEFLAGS "OPT_FAST=$(UNIT_VERILATOR_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		-o sim -f $(2) --top-module $(3) > $(WORK)/$(1)/build.log 2>&1 && \
	$(WORK)/$(1)/obj/sim +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_DATA)/$(1)/run.dat \
		> $(WORK)/$(1)/sim.log 2>&1 && \
	grep -q '^TEST PASSED' $(WORK)/$(1)/sim.log

LEAF_FRAGMENT := dv/unit/leaf/leaf.mk
include $(LEAF_FRAGMENT)
include $(filter-out $(LEAF_FRAGMENT),$(sort $(wildcard dv/*.mk dv/*/*.mk dv/*/*/*.mk)))
include syn/pnr/pnr.mk

# top-level tests again in Verilator, after the builds of their sizes (dv/top.mk, VERILATOR_SCOPE),
# which are the default size and every size that a fragment gives a test list
TOP_VERILATOR_TESTS := $(addsuffix _verilator,$(if $(filter ci,$(VERILATOR_SCOPE)), \
	$(filter $(TOP_VERILATOR_CI),$(TESTS)),$(filter top_% work_%,$(TESTS))))
TESTS += $(TOP_VERILATOR_TESTS)
KNOWN_FAIL += $(addsuffix _verilator,$(filter top_% work_%,$(KNOWN_FAIL)))
TOP_VERILATOR_SIZES := $(TOP_VERILATOR_DEFAULT_SIZE) $(if $(filter ci,$(VERILATOR_SCOPE)),, \
	$(patsubst TOP_VERILATOR_TESTS_%,%,$(filter TOP_VERILATOR_TESTS_%,$(.VARIABLES))))
top-verilator-builds: $(addprefix top-verilator-build-,$(TOP_VERILATOR_SIZES))

# one size under a lock, also for a test run alone, so that no two makes build one size at once
top-verilator-build-%:
	@mkdir -p $(TOP_VERILATOR_BUILD)
	flock $(TOP_VERILATOR_BUILD)/$*.lock $(MAKE) --no-print-directory $(TOP_VERILATOR_BUILD)/$*/obj/sim
$(addprefix $(RESULTS)/,$(addsuffix .result,$(TOP_VERILATOR_TESTS))): | top-verilator-builds

# Tests of make test-long, outside CI, so that make test stays within about half an hour on two
# cores. Every feature keeps a fixed-seed random run in make test. Runs that take longest start
# first, so that two cores are not left with one long run at the end.
LONG_TESTS := top_err_random_2 top_err_random_3 top_err_inv_range top_pwr_drain_backlog \
	top_random_2 top_random_3 top_random_4 top_stress_2 top_cmp_random_2 top_mnt_use_case_2 \
	top_fill_rate top_miss_bw_32 top_miss_bw_dirty work_incompressible_short work_buffers_short \
	top_mnt_rate top_err_load_2
LONG_TESTS += $(addsuffix _verilator,$(LONG_TESTS))
FIRST_TESTS := $(TOP_VERILATOR_TESTS) top_err_random_1 top_err_load top_err_inv_set_way \
	csr_unit_verilator tag_unit_verilator miss_unit_verilator pf_unit_verilator top_backpressure
TEST_SET ?= ci
TEST_SELECTED = $(if $(filter all,$(TEST_SET)),$(TESTS),$(if $(filter long,$(TEST_SET)), \
	$(filter $(LONG_TESTS),$(TESTS)),$(filter-out $(LONG_TESTS),$(TESTS))))
TEST_LIST = $(foreach name,$(FIRST_TESTS),$(filter $(name),$(TEST_SELECTED))) \
	$(filter-out $(FIRST_TESTS),$(TEST_SELECTED))

# make coverage repeats a run whose result is missing or older than a source, so that after
# make test the data of the same sources is reused
$(addprefix $(RESULTS)/,$(addsuffix .result,$(COV_RUNS))): $(COV_SOURCES)

help:
	@echo 'make lint test elab'
	@echo 'a fragment dv/*.mk, dv/*/*.mk or dv/*/*/*.mk adds NAME to TESTS and defines test-NAME,'
	@echo 'which exits non-zero when the test fails; a test with a known issue is added to KNOWN_FAIL too'
	@echo 'sim_test and verilator_test pass when the log has a line starting with TEST PASSED'
	@echo 'make test JOBS=N SEED=N TEST_SET=ci|long|all, make test-long (the LONG_TESTS outside CI)'
	@echo 'make coverage, coverage-all (every top-level test in Verilator); make synth; make mutants'
	@echo 'make formal-deep, formal-induct: the deeper tag proof and its induction, outside CI'
	@echo 'every top-level test NAME also runs in Verilator as NAME_verilator; make test runs those of'
	@echo 'TOP_VERILATOR_CI (dv/top.mk) at any number of jobs, and VERILATOR_SCOPE=all every one'
	@echo 'make synth-UNIT and elab-UNIT read the unit alone from rtl/UNIT.f'
	@echo 'make pnr, pnr-UNIT: layout of the units of syn/pnr/pnr.mk; make gate-synth, gate: netlist checks'

.PHONY: help all lint lint-list lint-verilator lint-slang test test-long elab synth mutants tool-names coverage

all: lint test elab

# lint

lint: lint-list lint-verilator lint-slang

lint-list:
	@missing=$$(for file in rtl/hl_*.v; do grep -qx "$$file" $(RTL_LIST) $(LINT_UNIT_LISTS) || echo $$file; done); \
	if [ -n "$$missing" ]; then echo "not in $(RTL_LIST) $(LINT_UNIT_LISTS): $$missing"; exit 1; fi

lint-verilator:
	verilator --lint-only -Wall $(LINT_CONFIG) -f $(RTL_LIST) -f $(MACRO_LIST) --top-module $(TOP)
	verilator --lint-only -Wall $(LINT_CONFIG) -f $(RTL_LIST) -f $(MACRO_LIST) --top-module $(TOP) \
		$(addprefix -G,$(SMALL_PARAMS))
	$(foreach unit,$(LINT_UNITS),verilator --lint-only -Wall $(LINT_CONFIG) -f rtl/$(unit).f --top-module $(unit) &&) true

lint-slang:
	slang -Werror -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP)
	slang -Werror -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP) $(addprefix -G ,$(SMALL_PARAMS))
	$(foreach unit,$(LINT_UNITS),slang -Werror -f rtl/$(unit).f --top $(unit) &&) true

# tests and summary

# TEST_SET=ci (the default) leaves out LONG_TESTS, long runs every other one, all runs every test
test:
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(RESULTS)/,$(addsuffix .result,$(TEST_LIST))) || true
	@passed=0; failed=0; known=0; \
	for name in $(TEST_LIST); do \
		result=$$(cat $(RESULTS)/$$name.result 2>/dev/null || echo missing); \
		case " $(KNOWN_FAIL) " in *" $$name "*) listed=1 ;; *) listed=0 ;; esac; \
		if [ "$$result" = pass ]; then passed=$$((passed + 1)); \
		elif [ $$listed = 1 ]; then known=$$((known + 1)); \
		else failed=$$((failed + 1)); \
			[ "$$result" = missing ] && echo "FAIL  $$name (no result)"; fi; \
	done; \
	[ -n "$(strip $(TEST_LIST))" ] || { echo "FAIL  no tests listed"; failed=1; }; \
	summary="$$passed passed, $$failed failed"; \
	[ $$known -gt 0 ] && summary="$$summary, $$known known issues"; \
	echo "$$summary"; \
	cat $(RESULTS)/*.time 2>/dev/null | awk 'NF == 3 && $$1 ~ /^[0-9.]+$$/ { wall += $$1; cpu += $$2 + $$3 } \
		END { printf "test time: %d s of simulation and build wall time, %d s of CPU\n", wall, cpu }'; \
	[ $$failed -eq 0 ]

test-long:
	@$(MAKE) --no-print-directory test TEST_SET=long

# wall and CPU seconds of each test go to NAME.time, for planning the CI time
$(RESULTS)/%.result:
	@if $(TEST_TIME) $(RESULTS)/$*.time timeout -k 10 $(TEST_TIMEOUT) $(TEST_MAKE) --no-print-directory test-$* \
		$(MAKEOVERRIDES) > $(RESULTS)/$*.log 2>&1; then \
		echo pass > $@; echo "PASS  $*"; \
	else \
		echo fail > $@; \
		case " $(KNOWN_FAIL) " in \
			*" $* "*) echo "KNOWN $* ($(RESULTS)/$*.log)" ;; \
			*) echo "FAIL  $* ($(RESULTS)/$*.log)" ;; \
		esac; \
	fi

# synthesis read

elab:
	$(call elab_cmd,$(TOP),$(RTL_LIST),$(MACRO_MODELS))
	$(if $(filter hl_top,$(TOP)),$(foreach unit,$(LINT_UNITS),$(call elab_cmd,$(unit),rtl/$(unit).f,) &&) true)

# synthesis

synth:
	rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_FILES=$(RTL_LIST) SYNTH_SDC=syn/hl_top.sdc \
		SYNTH_LIBS="$(STD_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(JOBS) \
		SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
		$(synth_cmd) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@cat $(SYNTH_DIR)/worst_slack.rpt

# one unit alone from its own file list rtl/UNIT.f, with the same constraints
synth-%:
	@$(MAKE) --no-print-directory synth TOP=$* RTL_LIST=rtl/$*.f SYNTH_DIR=$(BUILD)/synth_$*

elab-%:
	@$(MAKE) --no-print-directory elab TOP=$* RTL_LIST=rtl/$*.f

# planted faults

mutants:
	dv/mutants/run.sh dv/mutants/table.tsv

tool-names:
	@echo verilator verilator_coverage slang timeout g++ python3 flock yosys yosys-abc sby yices-smt2 $(TOOL_NAMES)
