+incdir+rtl
rtl/hl_clock_gate.v
rtl/hl_cmp.v
rtl/hl_dcmp_step.v
rtl/hl_dcmp.v
dv/checkers/hl_cmp_chk.sv
dv/checkers/hl_dcmp_chk.sv
dv/checkers/hl_cmp_bind.sv
dv/unit/cmp/tb_cmp.sv
