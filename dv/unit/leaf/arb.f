+incdir+rtl
rtl/hl_arb_rr.v
dv/unit/leaf/tb_arb.sv
