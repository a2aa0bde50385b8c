+incdir+rtl
rtl/hl_fifo.v
rtl/hl_csr_mnt.v
rtl/hl_pwr_ways.v
rtl/hl_csr.v
