[options]
mode cover
timeout 300
depth 8

[engines]
smtbmc yices

[script]
read_slang -D COVER --top hl_mshr_prove -I rtl rtl/hl_mshr.v rtl/hl_mshr_fb.v rtl/hl_mshr_tgt.v rtl/hl_arb_rr.v rtl/hl_ram_1r1w.v rtl/hl_bank_mpq.v dv/formal/hl_cmp_cut.sv dv/formal/hl_mshr_prove.sv
delete w:*.advance.* %ci1 t:$dff t:$dlatch %u %i
prep -top hl_mshr_prove
flatten
select -set cone t:$assert t:$assume t:$cover t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt_clean
stat

[files]
rtl/hl_defs.vh ../../rtl/hl_defs.vh
rtl/hl_ram_tiling.vh ../../rtl/hl_ram_tiling.vh
rtl/hl_ram_sleep.vh ../../rtl/hl_ram_sleep.vh
rtl/hl_mshr.v ../../rtl/hl_mshr.v
rtl/hl_mshr_fb.v ../../rtl/hl_mshr_fb.v
rtl/hl_mshr_tgt.v ../../rtl/hl_mshr_tgt.v
rtl/hl_arb_rr.v ../../rtl/hl_arb_rr.v
rtl/hl_ram_1r1w.v ../../rtl/hl_ram_1r1w.v
rtl/hl_bank_mpq.v ../../rtl/hl_bank_mpq.v
dv/formal/hl_cmp_cut.sv ../../dv/formal/hl_cmp_cut.sv
dv/formal/hl_mshr_prove.sv ../../dv/formal/hl_mshr_prove.sv
