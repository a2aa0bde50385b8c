+incdir+rtl
rtl/hl_clock_gate.v
rtl/hl_fifo.v
rtl/hl_ram_sp.v
rtl/hl_ram_1r1w.v
rtl/hl_pred_hist.v
rtl/hl_pred_match.v
rtl/hl_pred_window.v
rtl/hl_pred.v
