+incdir+rtl
rtl/hl_fifo.v
rtl/hl_ram_sp.v
rtl/hl_secded_enc.v
rtl/hl_secded_check.v
rtl/hl_secded_dec.v
rtl/hl_data_evq.v
rtl/hl_data.v
