+incdir+rtl
rtl/hl_csr.v
dv/checkers/hl_csr_chk.sv
dv/unit/csr/tb_csr.sv
