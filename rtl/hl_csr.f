+incdir+rtl
rtl/hl_fifo.v
rtl/hl_csr_mnt.v
rtl/hl_csr_err.v
rtl/hl_csr_cnt.v
rtl/hl_csr.v
