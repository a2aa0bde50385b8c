+incdir+rtl
rtl/hl_bank_mnt.v
dv/unit/bank_mnt/tb_bank_mnt.sv
