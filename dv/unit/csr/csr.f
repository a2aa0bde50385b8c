+incdir+rtl
rtl/hl_csr.v
rtl/hl_csr_mnt.v
rtl/hl_pwr_ways.v
rtl/hl_fifo.v
dv/checkers/hl_csr_chk.sv
dv/checkers/hl_csr_mnt_chk.sv
dv/checkers/hl_pwr_ways_chk.sv
dv/unit/csr/tb_csr.sv
