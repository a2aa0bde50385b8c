+incdir+rtl
rtl/hl_clock_gate.v
rtl/hl_pf_filter.v
rtl/hl_pf.v
