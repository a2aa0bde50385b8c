+incdir+rtl
rtl/hl_arb_rr.v
rtl/hl_bank.v
rtl/hl_bank_adm.v
rtl/hl_bank_err.v
rtl/hl_bank_iq.v
rtl/hl_bank_mnt.v
rtl/hl_bank_mpq.v
rtl/hl_bank_rsp.v
rtl/hl_clock_gate.v
rtl/hl_cmp.v
rtl/hl_csr.v
rtl/hl_csr_cnt.v
rtl/hl_csr_err.v
rtl/hl_csr_mnt.v
rtl/hl_data.v
rtl/hl_data_evq.v
rtl/hl_dcmp.v
rtl/hl_dcmp_step.v
rtl/hl_fifo.v
rtl/hl_mshr.v
rtl/hl_mshr_fb.v
rtl/hl_mshr_tgt.v
rtl/hl_port.v
rtl/hl_port_rd.v
rtl/hl_port_wr.v
rtl/hl_pred.v
rtl/hl_pred_hist.v
rtl/hl_pred_match.v
rtl/hl_pred_window.v
rtl/hl_pwr.v
rtl/hl_pwr_duel.v
rtl/hl_pwr_ways.v
rtl/hl_ram_1r1w.v
rtl/hl_ram_sp.v
rtl/hl_repl.v
rtl/hl_secded_check.v
rtl/hl_secded_dec.v
rtl/hl_secded_enc.v
rtl/hl_tag.v
rtl/hl_tag_decide.v
rtl/hl_tag_issue.v
rtl/hl_tag_log.v
rtl/hl_tag_mnt.v
rtl/hl_tag_place.v
rtl/hl_tag_read.v
rtl/hl_tag_sample.v
rtl/hl_tag_wq.v
rtl/hl_tag_fill.v
rtl/hl_top.v
rtl/hl_wb.v
rtl/hl_xbar_rsp.v
