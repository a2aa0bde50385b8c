+incdir+rtl
rtl/hl_cmp.v
rtl/hl_dcmp.v
dv/unit/cmp/tb_cmp.sv
