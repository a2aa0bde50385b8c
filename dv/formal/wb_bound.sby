[options]
mode bmc
timeout 300
depth 24

[engines]
abc bmc3

[script]
read_slang -D WRITEBACK_BOUND --top hl_wb_prove -I rtl rtl/hl_wb.v dv/formal/hl_dcmp_cut.sv rtl/hl_bank_mpq.v rtl/hl_ram_1r1w.v rtl/hl_arb_rr.v rtl/hl_fifo.v dv/formal/hl_wb_prove.sv
delete w:*.advance.* %ci1 t:$dff t:$dlatch %u %i
prep -top hl_wb_prove
flatten
select -set cone t:$assert t:$assume t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean
stat

[files]
rtl/hl_defs.vh ../../rtl/hl_defs.vh
rtl/hl_ram_tiling.vh ../../rtl/hl_ram_tiling.vh
rtl/hl_ram_sleep.vh ../../rtl/hl_ram_sleep.vh
rtl/hl_wb.v ../../rtl/hl_wb.v
rtl/hl_bank_mpq.v ../../rtl/hl_bank_mpq.v
rtl/hl_ram_1r1w.v ../../rtl/hl_ram_1r1w.v
rtl/hl_arb_rr.v ../../rtl/hl_arb_rr.v
rtl/hl_fifo.v ../../rtl/hl_fifo.v
dv/formal/hl_wb_prove.sv ../../dv/formal/hl_wb_prove.sv
dv/formal/hl_dcmp_cut.sv ../../dv/formal/hl_dcmp_cut.sv
