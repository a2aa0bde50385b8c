+incdir+rtl
rtl/hl_arb_rr.v
rtl/hl_fifo.v
rtl/hl_ram_sp.v
rtl/hl_ram_1r1w.v
-f rtl/macros.f
rtl/hl_pred_hist.v
rtl/hl_pred_match.v
rtl/hl_pred_window.v
rtl/hl_pred.v
dv/checkers/hl_pred_chk.sv
dv/unit/pred/tb_pred.sv
