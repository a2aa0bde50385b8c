-f rtl/hl_csr.f
rtl/hl_pwr_ways.v
dv/checkers/hl_csr_chk.sv
dv/checkers/hl_csr_mnt_chk.sv
dv/checkers/hl_pwr_ways_chk.sv
dv/unit/csr/tb_csr.sv
