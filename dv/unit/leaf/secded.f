+incdir+rtl
rtl/hl_secded_enc.v
rtl/hl_secded_check.v
rtl/hl_secded_dec.v
dv/unit/leaf/secded_case.sv
dv/unit/leaf/tb_secded.sv
