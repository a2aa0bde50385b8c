-f rtl/hl_pwr.f
dv/checkers/hl_pwr_chk.sv
dv/checkers/hl_pwr_ways_chk.sv
dv/unit/pwr/tb_pwr.sv
