-f rtl/hl_pwr.f
dv/checkers/hl_pwr_chk.sv
dv/unit/pwr/tb_pwr.sv
