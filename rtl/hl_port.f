+incdir+rtl
rtl/hl_arb_rr.v
rtl/hl_fifo.v
rtl/hl_ram_1r1w.v
rtl/hl_port_rd.v
rtl/hl_port_wr.v
rtl/hl_port.v
