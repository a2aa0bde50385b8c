+incdir+rtl
-f rtl/macros.f
rtl/hl_ram_sp.v
rtl/hl_ram_1r1w.v
dv/checkers/hl_ram_chk.sv
dv/unit/leaf/ram_case.sv
dv/unit/leaf/tb_ram.sv
