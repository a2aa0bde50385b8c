TOP_TB_LIST := dv/tb/tb.f
TOP_MODEL := dv/model/hl_refmodel.py
TOP_SMALL := -GNUM_SETS=16 -GNUM_WAYS=4 -GNUM_MSHRS=4
TOP_STRESS := -GNUM_SETS=2 -GNUM_WAYS=4 -GNUM_MSHRS=2
TOP_WIDE := -GNUM_SETS=16 -GNUM_WAYS=4 -GNUM_MSHRS=32
TOP_FULL := -GNUM_SETS=1024 -GNUM_WAYS=16 -GNUM_MSHRS=32

# memory contents of the compressed-storage tests, raw, 2x, 4x and zero lines in percent
TOP_MIX := 30,40,20,10
TOP_MIX_SIM := +mix=$(TOP_MIX)
TOP_MIX_MODEL := --mix $(TOP_MIX)

# top module with parameters and plusargs, run in the simulator, or with TOP_RUNNER=verilator
# in the Verilator build of the same size
top_sim = $(if $(filter verilator,$(TOP_RUNNER)),$(call top_verilator_cmd,$(1)),$(call sim_cmd,$(TOP_TB_LIST),$(1),$(SEED)))

# name, parameters, test, sets, ways, plusargs, model arguments
# the figures are kept also when the simulation fails, and a failed assertion fails the test
top_test = mkdir -p $(WORK)/$(1) && \
	{ $(call top_sim,tb $(2) +test=$(3) +oplog=$(WORK)/$(1)/oplog.txt \
		+shadow=$(WORK)/$(1)/shadow.txt $(6)) > $(WORK)/$(1)/sim.log 2>&1 && \
		grep -q '^TEST PASSED' $(WORK)/$(1)/sim.log; status=$$?; \
	grep '^MEASURE' $(WORK)/$(1)/sim.log | tee $(WORK)/$(1)/measure.txt; \
	[ $$status -eq 0 ] && \
	python3 $(TOP_MODEL) --log $(WORK)/$(1)/oplog.txt --shadow $(WORK)/$(1)/shadow.txt \
		--sets $(4) --ways $(5) $(7) > $(WORK)/$(1)/model.log 2>&1; }

TOP_TESTS := top_regs top_reset top_first_access top_bursts top_order top_partial top_evict \
	top_miss top_full top_backpressure top_mem_error top_part_mask top_ecc top_ecc_partial \
	top_polling top_bank_rbp top_random_1 top_random_2 top_random_3 top_random_4 top_stress_1 \
	top_stress_2 top_reset_traffic top_reset_miss top_hit_latency top_hit_bw top_miss_bw \
	top_miss_bw_32 top_miss_bw_dirty \
	top_fill_rate top_smoke top_victim_poison top_poison_race top_poison_fill \
	top_poison_partial top_noalloc_hazard top_qos top_qos_split top_qos_promoted top_qos_promoted_held top_set_stream_fill \
	top_set_stream_fill_write top_tag_scrub \
	top_poison_macro top_poison_macro_aged top_poison_stream top_poison_younger top_poison_older \
	top_hit_under_miss top_cmp_grow top_cmp_zero top_cmp_modes top_cmp_evict_race top_cmp_ecc_4x \
	top_cmp_poison_extract top_cmp_victim_wuser top_cmp_exact_class top_cmp_rate top_cmp_random_1 \
	top_cmp_random_2 top_cmp_stress top_cmp_reset_traffic top_cmp_mem_error top_cmp_hit_latency \
	top_hit_macros top_cmp_extract_race top_cmp_victim_hazard top_cmp_victim_order top_cmp_smoke

TESTS += $(TOP_TESTS)


.PHONY: $(addprefix test-,$(TOP_TESTS))

test-top_regs:
	@$(call top_test,top_regs,$(TOP_SMALL),regs,16,4)

test-top_reset:
	@$(call top_test,top_reset,$(TOP_SMALL),reset,16,4)

test-top_first_access:
	@$(call top_test,top_first_access,$(TOP_SMALL),first-access,16,4)

test-top_bursts:
	@$(call top_test,top_bursts,$(TOP_SMALL),bursts,16,4)

test-top_order:
	@$(call top_test,top_order,$(TOP_SMALL),order,16,4)

test-top_partial:
	@$(call top_test,top_partial,$(TOP_SMALL),partial,16,4)

test-top_evict:
	@$(call top_test,top_evict,$(TOP_SMALL),evict,16,4)

test-top_miss:
	@$(call top_test,top_miss,$(TOP_SMALL),miss,16,4)

test-top_full:
	@$(call top_test,top_full,$(TOP_SMALL),full,16,4)

test-top_backpressure:
	@$(call top_test,top_backpressure,$(TOP_SMALL),backpressure,16,4)

test-top_mem_error:
	@$(call top_test,top_mem_error,$(TOP_SMALL),mem-error,16,4)

test-top_part_mask:
	@$(call top_test,top_part_mask,$(TOP_SMALL),part-mask,16,4)

test-top_ecc:
	@$(call top_test,top_ecc,$(TOP_SMALL),ecc,16,4)

test-top_ecc_partial:
	@$(call top_test,top_ecc_partial,$(TOP_SMALL),ecc-partial,16,4)

test-top_polling:
	@$(call top_test,top_polling,$(TOP_SMALL),polling,16,4)

test-top_bank_rbp:
	@$(call top_test,top_bank_rbp,$(TOP_SMALL),bank-rbp,16,4)

test-top_random_1:
	@$(call top_test,top_random_1,$(TOP_SMALL),random,16,4,+seed=1 +count=400)

test-top_random_2:
	@$(call top_test,top_random_2,$(TOP_SMALL),random,16,4,+seed=2 +count=400)

test-top_random_3:
	@$(call top_test,top_random_3,$(TOP_SMALL),random,16,4,+seed=3 +count=400)

test-top_random_4:
	@$(call top_test,top_random_4,$(TOP_SMALL),random,16,4,+seed=4 +count=400)

test-top_stress_1:
	@$(call top_test,top_stress_1,$(TOP_STRESS),random,2,4,+seed=1 +count=400)

test-top_stress_2:
	@$(call top_test,top_stress_2,$(TOP_STRESS),random,2,4,+seed=2 +count=400)

test-top_reset_traffic:
	@$(call top_test,top_reset_traffic,$(TOP_SMALL),reset-traffic,16,4)

test-top_reset_miss:
	@$(call top_test,top_reset_miss,$(TOP_SMALL),reset-miss,16,4)

test-top_hit_latency:
	@$(call top_test,top_hit_latency,$(TOP_SMALL),hit-latency,16,4)

test-top_hit_bw:
	@$(call top_test,top_hit_bw,$(TOP_SMALL),hit-bw,16,4)

test-top_miss_bw:
	@$(call top_test,top_miss_bw,$(TOP_WIDE),miss-bw,16,4)

test-top_miss_bw_32:
	@$(call top_test,top_miss_bw_32,$(TOP_WIDE),miss-bw,16,4,+latency=32)

test-top_miss_bw_dirty:
	@$(call top_test,top_miss_bw_dirty,$(TOP_WIDE),miss-bw-dirty,16,4)

test-top_fill_rate:
	@$(call top_test,top_fill_rate,$(TOP_WIDE),fill-rate,16,4)

test-top_smoke:
	@$(call top_test,top_smoke,$(TOP_FULL),smoke,1024,16)

test-top_victim_poison:
	@$(call top_test,top_victim_poison,$(TOP_SMALL),victim-poison,16,4)

test-top_poison_race:
	@$(call top_test,top_poison_race,$(TOP_SMALL),poison-race,16,4)

test-top_poison_fill:
	@$(call top_test,top_poison_fill,$(TOP_SMALL),poison-fill,16,4)

test-top_poison_partial:
	@$(call top_test,top_poison_partial,$(TOP_SMALL),poison-partial,16,4)

test-top_noalloc_hazard:
	@$(call top_test,top_noalloc_hazard,$(TOP_SMALL),noalloc-hazard,16,4)

test-top_qos:
	@$(call top_test,top_qos,$(TOP_SMALL),qos,16,4)

test-top_qos_split:
	@$(call top_test,top_qos_split,$(TOP_SMALL),qos-split,16,4)

test-top_qos_promoted:
	@$(call top_test,top_qos_promoted,$(TOP_STRESS),qos-promoted,2,4)

test-top_qos_promoted_held:
	@$(call top_test,top_qos_promoted_held,$(TOP_STRESS),qos-promoted-held,2,4)

# The stream needs 32 MSHRs, because every hit of one set in cycles 1 to 4 holds an MSHR
# reservation.

test-top_set_stream_fill:
	@$(call top_test,top_set_stream_fill,$(TOP_WIDE),set-stream-fill,16,4)

test-top_set_stream_fill_write:
	@$(call top_test,top_set_stream_fill_write,$(TOP_WIDE),set-stream-fill,16,4,+writes=1)

test-top_tag_scrub:
	@$(call top_test,top_tag_scrub,$(TOP_SMALL),tag-scrub,16,4)

test-top_poison_macro:
	@$(call top_test,top_poison_macro,$(TOP_SMALL),poison-macro,16,4)

test-top_poison_macro_aged:
	@$(call top_test,top_poison_macro_aged,$(TOP_SMALL),poison-macro,16,4,+hits=8 +rewrites=24)

test-top_poison_stream:
	@$(call top_test,top_poison_stream,$(TOP_SMALL),poison-stream,16,4)

test-top_poison_younger:
	@$(call top_test,top_poison_younger,$(TOP_SMALL),poison-younger,16,4)

test-top_poison_older:
	@$(call top_test,top_poison_older,$(TOP_SMALL),poison-older,16,4)

test-top_hit_under_miss:
	@$(call top_test,top_hit_under_miss,$(TOP_WIDE),hit-under-miss,16,4)

# compressed storage, on memory contents with the compressibility mix
test-top_cmp_grow:
	@$(call top_test,top_cmp_grow,$(TOP_SMALL),cmp-grow,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_zero:
	@$(call top_test,top_cmp_zero,$(TOP_SMALL),cmp-zero,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_modes:
	@$(call top_test,top_cmp_modes,$(TOP_SMALL),cmp-modes,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_evict_race:
	@$(call top_test,top_cmp_evict_race,$(TOP_SMALL),cmp-evict-race,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_ecc_4x:
	@$(call top_test,top_cmp_ecc_4x,$(TOP_SMALL),cmp-ecc-4x,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_poison_extract:
	@$(call top_test,top_cmp_poison_extract,$(TOP_SMALL),cmp-poison-extract,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_victim_wuser:
	@$(call top_test,top_cmp_victim_wuser,$(TOP_SMALL),cmp-victim-wuser,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_exact_class:
	@$(call top_test,top_cmp_exact_class,$(TOP_SMALL),cmp-exact-class,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_extract_race:
	@$(call top_test,top_cmp_extract_race,$(TOP_SMALL),cmp-extract-race,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_victim_hazard:
	@$(call top_test,top_cmp_victim_hazard,$(TOP_SMALL),cmp-victim-hazard,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_victim_order:
	@$(call top_test,top_cmp_victim_order,$(TOP_SMALL),cmp-victim-order,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_smoke:
	@$(call top_test,top_cmp_smoke,$(TOP_FULL),smoke,1024,16,$(TOP_MIX_SIM) +kind_writes=50,$(TOP_MIX_MODEL))

test-top_cmp_rate:
	@$(call top_test,top_cmp_rate,$(TOP_WIDE),cmp-rate,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_cmp_random_1:
	@$(call top_test,top_cmp_random_1,$(TOP_SMALL),random,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=1 +count=400,$(TOP_MIX_MODEL))

test-top_cmp_random_2:
	@$(call top_test,top_cmp_random_2,$(TOP_SMALL),random,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=2 +count=400,$(TOP_MIX_MODEL))

test-top_cmp_stress:
	@$(call top_test,top_cmp_stress,$(TOP_STRESS),random,2,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=3 +count=400,$(TOP_MIX_MODEL))

test-top_cmp_reset_traffic:
	@$(call top_test,top_cmp_reset_traffic,$(TOP_SMALL),reset-traffic,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=4,$(TOP_MIX_MODEL))

test-top_cmp_mem_error:
	@$(call top_test,top_cmp_mem_error,$(TOP_SMALL),cmp-mem-error,16,4,$(TOP_MIX_SIM) +kind_writes=50 +seed=5 +count=400,$(TOP_MIX_MODEL))

test-top_cmp_hit_latency:
	@$(call top_test,top_cmp_hit_latency,$(TOP_SMALL),cmp-hit-latency,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))

test-top_hit_macros:
	@$(call top_test,top_hit_macros,$(TOP_SMALL),hit-macros,16,4,$(TOP_MIX_SIM),$(TOP_MIX_MODEL))


# Verilator

# Every top-level test also runs as NAME_verilator, with assertions on and line and user coverage,
# in the Verilator build of its size. A build holds the tests of TOP_VERILATOR_TESTS_size (names
# as in +test=), or every test of dv/tests/hl_tests.svh and the groups of
# dv/tests/hl_test_groups.svh when its size names none. Every task is defined in every build,
# and only the tests listed are started, so that a build compiles no other test.
# make test runs the forms of TOP_VERILATOR_CI alone, at any number of jobs, from a build at 16 sets,
# 4 ways and 4 MSHRs that holds their tests (TOP_VERILATOR_CI_TESTS). These forms hit every cover
# bin of the test plan, so that CI checks the same bins on two cores as on eight, and stays within
# its hour on two. VERILATOR_SCOPE=all runs every form outside LONG_TESTS from the builds of every
# size.
VERILATOR_SCOPE ?= ci
TOP_VERILATOR_CI := top_regs top_reset top_first_access top_bursts top_order top_random_1 \
	top_victim_poison top_poison_race top_join_held_mshr top_pred_train_up top_pred_sample_queue \
	top_mnt_ecc top_mnt_merge_race top_mnt_range top_mshr_error_empty_mask_write top_pwr_mask_race \
	top_pred_duel_macros top_cmp_mem_error top_cmp_ecc_4x top_ecc top_mnt_set_way top_mnt_mask_race
TOP_VERILATOR_CI_TESTS := regs reset first-access bursts order random victim-poison poison-race \
	join-held-mshr pred-train-up pred-sample-queue mnt-ecc mnt-merge-race mnt-range \
	mshr-error-empty-mask-write pwr-mask-race pred-duel-macros cmp-mem-error cmp-ecc-4x ecc \
	mnt-set-way mnt-mask-race
TOP_VERILATOR_BUILD := $(BUILD)/verilator$(if $(filter ci,$(VERILATOR_SCOPE)),-ci)
TOP_VERILATOR_DEFAULT_SIZE := s16_w4_m4
ifeq ($(VERILATOR_SCOPE),ci)
TOP_VERILATOR_TESTS_s16_w4_m4 := $(TOP_VERILATOR_CI_TESTS)
endif
TOP_VERILATOR_TESTS_s2_w4_m2 := random mnt-use-case qos-promoted qos-promoted-held
TOP_VERILATOR_TESTS_s16_w4_m32 := miss-bw miss-bw-dirty fill-rate hit-under-miss cmp-rate set-stream-fill \
	pwr-drain-backlog pwr-drain-errors mnt-rate
TOP_VERILATOR_TESTS_s1024_w16_m32 := smoke

# Verilator inlines every module and unrolls every loop of up to 64 turns, which repeated the
# RTL of each bank and the loops of the test tasks at every call, about 320 MB of C++ for the
# build with every test. Modules of the design stay classes of their own (TOP_VERILATOR_CONFIG)
# and loops of over 100 statements stay loops, which leaves about 120 MB.
TOP_VERILATOR_CONFIG := dv/tb/hl_tb.vlt
TOP_VERILATOR_FLAGS := --unroll-stmts 100 --output-split 20000 --output-groups 16
TOP_VERILATOR_JOBS ?= 2
TOP_VERILATOR_OPT := -O0
TOP_VERILATOR_SOURCES = $(shell cat $(RTL_LIST) $(MACRO_LIST) | grep -v '^+') $(wildcard rtl/*.vh \
	$(RTL_LIST) dv/tb/* dv/tests/*.svh dv/checkers/*.sv) $(COV_CONFIG) dv/top.mk

top_verilator_space := $(subst x,,x x)
top_verilator_size = s$(patsubst -GNUM_SETS=%,%,$(filter -GNUM_SETS=%,$(1)))_w$(patsubst \
	-GNUM_WAYS=%,%,$(filter -GNUM_WAYS=%,$(1)))_m$(patsubst -GNUM_MSHRS=%,%,$(filter -GNUM_MSHRS=%,$(1)))
top_verilator_params = -GNUM_SETS=$(patsubst s%,%,$(word 1,$(subst _, ,$(1)))) \
	-GNUM_WAYS=$(patsubst w%,%,$(word 2,$(subst _, ,$(1)))) \
	-GNUM_MSHRS=$(patsubst m%,%,$(word 3,$(subst _, ,$(1))))
top_verilator_sim = $(TOP_VERILATOR_BUILD)/$(call top_verilator_size,$(1))/obj/sim

# The build is normally made first by make test. Alone, a test builds it through the same
# locked rule (top-verilator-build-SIZE), so that tests of one size started together build it once.
top_verilator_cmd = mkdir -p $(COV_DATA)/$(TOP_VERILATOR_TEST) && \
	$(MAKE) --no-print-directory top-verilator-build-$(call top_verilator_size,$(1)) > /dev/null && \
	$(call top_verilator_sim,$(1)) +verilator+seed+$(SEED) $(filter-out tb -G%,$(1)) \
		+verilator+coverage+file+$$(mktemp -p $(COV_DATA)/$(TOP_VERILATOR_TEST) XXXXXX.dat)

# the tests of a size: all dispatch lines, or those of the names listed
top_verilator_dispatch = $(if $(filter undefined,$(origin TOP_VERILATOR_TESTS_$(1))), \
	grep -h '^`HL_TB_TEST."' $(TOP_VERILATOR_TEST_FILES), \
	grep -hE '^`HL_TB_TEST."($(subst $(top_verilator_space),|,$(strip $(TOP_VERILATOR_TESTS_$(1)))))",' \
		$(TOP_VERILATOR_TEST_FILES))
TOP_VERILATOR_TEST_FILES = dv/tests/hl_tests.svh $(addprefix dv/tests/,$(shell sed -n \
	's/^`include "\(.*\)"/\1/p' dv/tests/hl_test_groups.svh))

# Wall and CPU seconds of the build go to $(RESULTS)/verilator-SIZE.time (verilator-ci-SIZE.time
# in the CI scope), which the sums of make test count.
$(TOP_VERILATOR_BUILD)/%/obj/sim: $(TOP_VERILATOR_SOURCES) $(TOP_VERILATOR_CONFIG)
	@rm -rf $(TOP_VERILATOR_BUILD)/$* && mkdir -p $(TOP_VERILATOR_BUILD)/$*/include $(RESULTS)
	@{ echo '`undef HL_TB_TEST'; echo '`define HL_TB_TEST(NAME, CALL)'; \
		echo '`include "hl_tests.svh"'; echo '`include "hl_test_groups.svh"'; \
		$(call top_verilator_dispatch,$*) | sed 's/^`HL_TB_TEST(/`HL_TB_TEST_RUN(/'; } \
		> $(TOP_VERILATOR_BUILD)/$*/include/hl_tb_select.svh
	@$(TEST_TIME) $(RESULTS)/$(notdir $(TOP_VERILATOR_BUILD))-$*.time verilator --binary --timing --assert \
		-j $(TOP_VERILATOR_JOBS) -Wno-fatal -Wno-lint -Wno-style $(TOP_VERILATOR_FLAGS) \
		$(COV_BUILD_FLAGS) $(TOP_VERILATOR_CONFIG) +define+HL_TB_SELECT \
		+incdir+$(TOP_VERILATOR_BUILD)/$*/include -f $(TOP_TB_LIST) --top-module tb \
		$(call top_verilator_params,$*) --Mdir $(TOP_VERILATOR_BUILD)/$*/obj -o sim \
		-MAKEFLAGS "OPT_FAST=$(TOP_VERILATOR_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		> $(TOP_VERILATOR_BUILD)/$*/build.log 2>&1 || \
		{ tail -20 $(TOP_VERILATOR_BUILD)/$*/build.log; exit 1; }

test-%_verilator:
	@rm -rf $(COV_DATA)/$*_verilator
	@$(TEST_MAKE) --no-print-directory test-$* TOP_RUNNER=verilator TOP_VERILATOR_TEST=$*_verilator \
		WORK=$(WORK)/verilator $(MAKEOVERRIDES)

.PHONY: top-verilator-builds
