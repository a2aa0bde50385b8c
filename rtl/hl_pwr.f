+incdir+rtl
rtl/hl_pwr_duel.v
rtl/hl_pwr_ways.v
rtl/hl_pwr.v
