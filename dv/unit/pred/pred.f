-f rtl/hl_pred.f
-f rtl/macros.f
dv/checkers/hl_pred_chk.sv
dv/unit/pred/tb_pred.sv
