[options]
mode bmc
timeout 900
depth 16

[engines]
abc bmc3

[script]
read_slang --top hl_tag_prove -I rtl rtl/hl_tag.v rtl/hl_tag_read.v rtl/hl_tag_wq.v rtl/hl_tag_fill.v rtl/hl_tag_sample.v rtl/hl_tag_log.v rtl/hl_tag_issue.v rtl/hl_tag_decide.v rtl/hl_tag_mnt.v rtl/hl_tag_place.v rtl/hl_repl.v rtl/hl_secded_enc.v rtl/hl_secded_dec.v rtl/hl_secded_check.v rtl/hl_ram_sp.v rtl/hl_ram_1r1w.v rtl/hl_bank_mpq.v dv/formal/hl_tag_prove.sv
delete w:*.advance.* w:*.state_bits.* %u %ci1 t:$dff t:$dlatch %u %i
prep -top hl_tag_prove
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
rtl/hl_pred_sampled.vh ../../rtl/hl_pred_sampled.vh
rtl/hl_tag.v ../../rtl/hl_tag.v
rtl/hl_tag_read.v ../../rtl/hl_tag_read.v
rtl/hl_tag_wq.v ../../rtl/hl_tag_wq.v
rtl/hl_tag_fill.v ../../rtl/hl_tag_fill.v
rtl/hl_tag_sample.v ../../rtl/hl_tag_sample.v
rtl/hl_tag_log.v ../../rtl/hl_tag_log.v
rtl/hl_tag_issue.v ../../rtl/hl_tag_issue.v
rtl/hl_tag_decide.v ../../rtl/hl_tag_decide.v
rtl/hl_tag_mnt.v ../../rtl/hl_tag_mnt.v
rtl/hl_tag_place.v ../../rtl/hl_tag_place.v
rtl/hl_repl.v ../../rtl/hl_repl.v
rtl/hl_secded_enc.v ../../rtl/hl_secded_enc.v
rtl/hl_secded_dec.v ../../rtl/hl_secded_dec.v
rtl/hl_secded_check.v ../../rtl/hl_secded_check.v
rtl/hl_ram_sp.v ../../rtl/hl_ram_sp.v
rtl/hl_ram_1r1w.v ../../rtl/hl_ram_1r1w.v
rtl/hl_bank_mpq.v ../../rtl/hl_bank_mpq.v
dv/formal/hl_tag_prove.sv ../../dv/formal/hl_tag_prove.sv
