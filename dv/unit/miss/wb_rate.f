+incdir+rtl
rtl/hl_clock_gate.v
rtl/hl_arb_rr.v
rtl/hl_fifo.v
rtl/hl_ram_1r1w.v
-f rtl/macros.f
rtl/hl_bank_mpq.v
rtl/hl_dcmp.v
rtl/hl_dcmp_step.v
rtl/hl_wb.v
dv/checkers/hl_wb_chk.sv
dv/unit/miss/tb_wb_rate.sv
