SIM_TOOL := poppy
ELAB_TOOL := gatesyn
SYNTH_TOOL := gatesyn
TOOL_NAMES := $(SIM_TOOL) $(ELAB_TOOL)

sim_cmd = poppy sim -f $(1) --top $(2) --seed $(3)

elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches --blackbox $(CLOCK_GATE_MODULE) \
	$(foreach model,$(3),--blackbox $(notdir $(basename $(model))) --ours $(model)) -f $(2)

synth_cmd = gatesyn tools/synth.tcl

# layout and equivalence
ROUTER_TOOL := laypnr
EQUIV_TOOL := eqcheck
ROUTER_EXE := $(shell command -v $(ROUTER_TOOL))

equiv_cmd = tools/equiv.sh

# netlist simulation with the cell models, whose specify blocks are left out
gate_sim_cmd = poppy sim -nospecify -f $(1) --top $(2) --seed $(3)
