+incdir+rtl
+define+PORT_FULL_SIZE
rtl/hl_fifo.v
rtl/hl_arb_rr.v
rtl/hl_ram_1r1w.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/hl_port_rd.v
rtl/hl_port_wr.v
rtl/hl_port.v
dv/checkers/hl_port_chk.sv
dv/unit/port/tb_port.sv
