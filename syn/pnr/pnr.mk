PNR_DIR := $(BUILD)/pnr
PNR_SETTINGS := syn/pnr
PNR_CORES ?= 3
PNR_UNITS := hl_pwr hl_xbar_rsp hl_cmp hl_dcmp hl_pred hl_repl hl_port hl_mshr_fb hl_mshr_tgt hl_csr \
	hl_tag hl_data hl_wb hl_bank_iq hl_bank_mnt hl_bank_adm hl_bank_err hl_bank_mpq hl_bank_rsp hl_mshr hl_pf

# unit settings: file list, parameter overrides, core utilization and placement density
PNR_LIST_hl_pred := rtl/hl_pred.f
PNR_LIST_hl_pwr := rtl/hl_pwr.f
PNR_LIST_hl_pf := rtl/hl_pf.f
# reduced sizes, because these units are past 40,000 cells at full size
PNR_PARAMS_hl_port := ROB_LINES=16 WR_LINES=4
PNR_PARAMS_hl_mshr_fb := FILL_ENTRIES=2
PNR_PARAMS_hl_tag := NUM_SETS=256 NUM_WAYS=4
PNR_PARAMS_hl_data := NUM_SETS=256 NUM_WAYS=4
PNR_PARAMS_hl_wb := VB_ENTRIES=8 NUM_MSHRS=2
# A response queue of 4 still takes the four pushes of one cycle, and the decompressor has no size.
PNR_PARAMS_hl_bank_rsp := RSPQ_DEPTH=4
PNR_PARAMS_hl_mshr := NUM_MSHRS=2 FILL_ENTRIES=2 NUM_TARGETS=4
# the bank's data-operation queue (DOP_W of hl_bank)
PNR_PARAMS_hl_bank_mpq := WIDTH=677 DEPTH=8 PUSHES=1 HEAD_REG=1
# low utilization, so that the core edge holds the port pins (4,182 and 4,773 bits)
PNR_UTILIZATION_hl_xbar_rsp := 10
PNR_UTILIZATION_hl_bank_adm := 10
# 4,540 port bits, spaced as on hl_mshr_fb
PNR_UTILIZATION_hl_mshr := 30
# wider channels between macros, because with a 2 um halo the router left violations at the macro edges
PNR_UTILIZATION_hl_pred := 30
PNR_HALO_hl_pred := 5 5
PNR_UTILIZATION_hl_tag := 30
PNR_HALO_hl_tag := 5 5
PNR_UTILIZATION_hl_data := 25
PNR_HALO_hl_data := 5 5
PNR_UTILIZATION_hl_wb := 30
PNR_HALO_hl_wb := 5 5
# kept from when hl_repl held the RRPV register files, which are now in hl_tag
PNR_UTILIZATION_hl_repl := 25

# Macros are set on the M3 and M5 track grids, because the router left hundreds to thousands of
# spacing violations between the wires on the pins of the 128 by 64 register files and their power straps.
PNR_MACRO_PIN_ACCESS_hl_tag := 1
PNR_MACRO_PIN_ACCESS_hl_pred := 1

# hold repair without the stock limit on buffers, where thousands of inputs end a few gates from a register
PNR_HOLD_REPAIR_hl_xbar_rsp := 1
PNR_HOLD_REPAIR_hl_wb := 1
PNR_HOLD_REPAIR_hl_bank_adm := 1
PNR_HOLD_REPAIR_hl_repl := 1
PNR_HOLD_REPAIR_hl_port := 1
PNR_HOLD_REPAIR_hl_mshr := 1
# Hold buffers on its evict registers also delay the long paths that meet there, so the repair keeps
# some setup slack in hand, and some hold slack for the routed wires.
PNR_HOLD_MARGIN_hl_repl := 5
PNR_HOLD_SETUP_MARGIN_hl_repl := 30

pnr_list = $(or $(PNR_LIST_$(1)),$(RTL_LIST))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),40)
pnr_density = $(or $(PNR_DENSITY_$(1)),0.60)
pnr_halo = $(or $(PNR_HALO_$(1)),2 2)
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

.PHONY: pnr

pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL  layout of$$failed"; exit 1; fi

pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-check-$*
	@$(MAKE) --no-print-directory pnr-equiv-$*

pnr-synth-%:
	rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*/synth
	SYNTH_TOP=$* SYNTH_OUT=$(PNR_DIR)/$*/synth SYNTH_FILES=$(call pnr_list,$*) \
		SYNTH_SDC=$(PNR_SETTINGS)/hl_pnr.sdc SYNTH_LIBS="$(STD_LIBS) $(MACRO_LIBS)" \
		SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(PNR_CORES) \
		SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYNTH_PARAMS="$(PNR_PARAMS_$*)" \
		SYNTH_STAGES=$(PNR_DIR)/$*/synth/stages \
		$(synth_cmd) > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@cat $(PNR_DIR)/$*/synth/worst_slack.rpt

# the stock flow from the synthesized netlist, one layout at a time
pnr-layout-%:
	@[ -n "$(ROUTER_EXE)" ] || { echo "FAIL  router not found"; exit 1; }
	@[ -f "$(FLOW_HOME)/Makefile" ] || { echo "FAIL  no flow in FLOW_HOME"; exit 1; }
	@[ -f $(PNR_DIR)/$*/synth/$*.v ] || { echo "FAIL  no netlist for $*"; exit 1; }
	rm -rf $(PNR_DIR)/$*/flow
	env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath $(PNR_SETTINGS)/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
		OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) PNR_UNIT=$* \
		PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$*.v) \
		PNR_MACROS="$$(grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(PNR_DIR)/$*/synth/$*.v | sort -u | xargs)" \
		PNR_UTILIZATION=$(call pnr_utilization,$*) PNR_DENSITY=$(call pnr_density,$*) \
		PNR_HALO="$(call pnr_halo,$*)" PNR_HOLD_REPAIR=$(PNR_HOLD_REPAIR_$*) \
		PNR_MACRO_PIN_ACCESS=$(PNR_MACRO_PIN_ACCESS_$*) \
		PNR_HOLD_MARGIN=$(or $(PNR_HOLD_MARGIN_$*),0) PNR_HOLD_SETUP_MARGIN=$(or $(PNR_HOLD_SETUP_MARGIN_$*),0) \
		finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }

pnr-check-%:
	@python3 $(PNR_SETTINGS)/check_layout.py $(PNR_DIR)/$*/flow $* > $(PNR_DIR)/$*/check.txt; \
		status=$$?; cat $(PNR_DIR)/$*/check.txt; exit $$status

pnr-equiv-%:
	EQUIV_PARAMS="$(PNR_PARAMS_$*)" EQUIV_LIBS="$(STD_LIBS) $(MACRO_LIBS)" \
		EQUIV_CELL_LIBS="$(STD_LIBS) $(MACRO_LIBS)" \
		$(equiv_cmd) $* $(abspath $(PNR_DIR)/$*/equiv) $(call pnr_results,$*)/6_final.v \
		$(PNR_DIR)/$*/synth/stages $(call pnr_list,$*) > $(PNR_DIR)/$*/equiv.txt; \
		status=$$?; cat $(PNR_DIR)/$*/equiv.txt; exit $$status
