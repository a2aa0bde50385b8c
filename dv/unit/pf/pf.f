-f rtl/hl_pf.f
dv/checkers/hl_pf_chk.sv
dv/unit/pf/pf_gate_probe.sv
dv/unit/pf/tb_pf.sv
