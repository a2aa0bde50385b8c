+incdir+rtl
rtl/hl_fifo.v
dv/unit/leaf/fifo_case.sv
dv/unit/leaf/tb_fifo.sv
