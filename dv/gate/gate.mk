GATE_DIR := $(BUILD)/gate
# every parameter of hl_top is given, because the testbench sets them all
GATE_PARAMS := NUM_SETS=2 NUM_WAYS=4 NUM_MSHRS=2 FILL_ENTRIES=8 NUM_TARGETS=64 VB_ENTRIES=16 \
	RSPQ_DEPTH=16 ROB_LINES=64 WR_LINES=16 QOS_WAIT_LIMIT=32
GATE_NETLIST := $(GATE_DIR)/hl_top.v
GATE_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_TB_FILES := dv/tb/hl_tb_pkg.sv dv/checkers/hl_oplog.sv dv/tb/hl_tb_log.sv dv/tb/hl_tb_axi_port.sv \
	dv/tb/hl_tb_mem.sv dv/tb/hl_tb_apb.sv dv/tb/tb.sv dv/checkers/hl_axi_chk.sv dv/checkers/hl_apb_chk.sv

.PHONY: gate gate-synth gate-reset gate-smoke

gate: gate-reset gate-smoke

gate-synth:
	rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)/synth
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(GATE_DIR)/synth SYNTH_FILES=$(RTL_LIST) SYNTH_SDC=$(PNR_SETTINGS)/hl_pnr.sdc \
		SYNTH_LIBS="$(STD_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=2 \
		SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYNTH_PARAMS="$(GATE_PARAMS)" \
		$(synth_cmd) > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth/synth.log; exit 1; }
	@# the netlist declares the parameters, unused, so that the testbench can set them
	awk -v params="$(GATE_PARAMS)" '{ print } \
		!done && /^module $(TOP)\(/ { header = 1 } \
		header && /\);$$/ { n = split(params, list, " "); \
			for (i = 1; i <= n; i++) { split(list[i], pair, "="); print "  parameter " pair[1] " = " pair[2] ";" } \
			header = 0; done = 1 }' $(GATE_DIR)/synth/$(TOP).v > $(GATE_NETLIST)
	@grep 'cells$$' $(GATE_DIR)/synth/cells.rpt | head -1

$(GATE_DIR)/cells.f:
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(GATE_CELL_MODELS) $(MACRO_MODELS) > $@

gate-reset: $(GATE_DIR)/cells.f
	@[ -f $(GATE_NETLIST) ] || { echo "FAIL  no netlist, run make gate-synth"; exit 1; }
	@mkdir -p $(WORK)/gate_reset
	@printf '%s\n' '-f $(abspath $(GATE_DIR)/cells.f)' $(GATE_NETLIST) dv/gate/hl_gate_reset_tb.sv \
		> $(WORK)/gate_reset/files.f
	@$(call gate_sim_cmd,$(WORK)/gate_reset/files.f,hl_gate_reset_tb,$(SEED)) > $(WORK)/gate_reset/sim.log 2>&1; \
		grep -E '^(UNKNOWN|ACTIVE|TEST)' $(WORK)/gate_reset/sim.log; \
		grep -q '^TEST PASSED' $(WORK)/gate_reset/sim.log || { tail -5 $(WORK)/gate_reset/sim.log; echo "FAIL  gate_reset"; exit 1; }

# top_smoke on the netlist; the operation log comes from checkers bound inside the units, so the model is not run
gate-smoke: $(GATE_DIR)/cells.f
	@[ -f $(GATE_NETLIST) ] || { echo "FAIL  no netlist, run make gate-synth"; exit 1; }
	@mkdir -p $(WORK)/gate_smoke/include
	@# the test groups are left out, because some of them reach into the hierarchy of the RTL
	@: > $(WORK)/gate_smoke/include/hl_test_groups.svh
	@printf '%s\n' '+incdir+rtl' '+incdir+dv/tb' '+incdir+$(WORK)/gate_smoke/include' '+incdir+dv/tests' \
		'-f $(abspath $(GATE_DIR)/cells.f)' \
		$(GATE_NETLIST) $(GATE_TB_FILES) > $(WORK)/gate_smoke/files.f
	@$(call gate_sim_cmd,$(WORK)/gate_smoke/files.f,tb $(addprefix -G,$(GATE_PARAMS)) +test=smoke,$(SEED)) \
		> $(WORK)/gate_smoke/sim.log 2>&1; \
		grep -E '^(MEASURE|TEST)' $(WORK)/gate_smoke/sim.log; \
		grep -q '^TEST PASSED' $(WORK)/gate_smoke/sim.log || { tail -5 $(WORK)/gate_smoke/sim.log; echo "FAIL  gate_smoke"; exit 1; }
