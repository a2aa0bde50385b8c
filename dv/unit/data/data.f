+incdir+rtl
-f rtl/macros.f
rtl/hl_fifo.v
rtl/hl_ram_sp.v
rtl/hl_secded_enc.v
rtl/hl_secded_check.v
rtl/hl_secded_dec.v
rtl/hl_data_evq.v
rtl/hl_data.v
dv/checkers/hl_data_chk.sv
dv/unit/data/tb_data.sv
