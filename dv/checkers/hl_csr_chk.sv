module hl_csr_chk #(
    parameter NUM_WAYS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [31:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire irq,
    input wire [4*16-1:0] part_mask,
    input wire [3:0] inj_arm,
    input wire [3:0] inj_done,
    input wire [3:0] bank_err_valid,
    input wire [1:0] wb_err_valid,
    input wire [5:0] irq_status_reg,
    input wire [5:0] irq_enable_reg,
    input wire inj_armed_reg,
    input wire [1:0] inj_bank_reg,
    input wire write_inj_ctrl,
    input wire err_valid_reg,
    input wire err_overflow_reg,
    input wire clear_err_valid,
    input wire [3:0] err_type_reg,
    input wire [1:0] err_bank_reg,
    input wire [3:0] err_way_reg,
    input wire [1:0] err_macro_reg,
    input wire [8:0] err_syndrome_reg,
    input wire [9:0] err_set_reg,
    input wire [39:0] err_addr_reg,
    input wire err_addr_valid_reg,
    input wire [31:0] err_corrected_reg,
    input wire [31:0] err_uncorrectable_reg,
    input wire write_err_corrected,
    input wire write_err_uncorrectable,
    input wire [15:0] way_sleep_wide,
    input wire engine_busy,
    input wire mnt_start,
    input wire pwr_start,
    input wire mnt_start_write,
    input wire pwr_start_write,
    input wire mnt_rejected_reg
);
  localparam [15:0] WAY_MASK_VALID = (NUM_WAYS >= 16) ? 16'hFFFF : ((1 << NUM_WAYS) - 1);

  wire access = s_apb_psel && s_apb_penable;
  wire any_error = |{bank_err_valid, wb_err_valid};
  wire [71:0] error_log = {
    err_type_reg,
    err_bank_reg,
    err_way_reg,
    err_macro_reg,
    err_syndrome_reg,
    err_set_reg,
    err_addr_reg,
    err_addr_valid_reg
  };

  // reset values
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !irq && !s_apb_pready && !s_apb_pslverr && inj_arm == 4'b0)
  else $error("register block outputs not low after reset");

  // zero wait states
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(rst_n) |-> s_apb_pready)
  else $error("PREADY low in an access phase");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access)
  else $error("PSLVERR outside an access phase");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == 32'd0)
  else $error("unmapped read returned data");

  // interrupt one cycle behind status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> irq == $past(
      |(irq_status_reg & irq_enable_reg)
  ))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // ways at or above NUM_WAYS never allocated
  a_part_mask_ways :
  assert property (@(posedge clk) disable iff (!rst_n) (part_mask & ~{4{WAY_MASK_VALID}}) == 64'd0)
  else $error("partition mask drives a way that does not exist");

  // way power and maintenance starts
  a_sleep_out_of_masks :
  assert property (@(posedge clk) disable iff (!rst_n) (part_mask & {4{way_sleep_wide}}) == 64'd0)
  else $error("a sleeping way is in an allocation mask");

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mnt_start || pwr_start) |-> !engine_busy && !(mnt_start && pwr_start))
  else $error("command or power change started while one runs");

  a_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (mnt_start_write || pwr_start_write) && engine_busy |=> mnt_rejected_reg)
  else $error("START while busy did not set MNT_STATUS.REJECTED");

  // injection
  a_inj_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inj_arm))
  else $error("injection armed in more than one bank");

  a_inj_selected_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_arm == ({3'b0, inj_armed_reg} << inj_bank_reg))
  else $error("inj_arm does not match INJ_CTRL");

  a_inj_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && |(inj_arm & inj_done) && !write_inj_ctrl |=> !inj_armed_reg)
  else $error("INJ_CTRL.ARM not cleared by inj_done");

  a_inj_other_done_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && inj_armed_reg && !(|(inj_arm & inj_done)) && !write_inj_ctrl |=> inj_armed_reg)
  else $error("INJ_CTRL.ARM cleared without inj_done from its bank");

  // error log
  a_log_captures :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && any_error |=> err_valid_reg)
  else $error("error report not logged");

  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && err_valid_reg && !clear_err_valid |=> err_valid_reg && $stable(
      error_log
  ))
  else $error("error log changed while VALID was set");

  a_log_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && err_valid_reg && !clear_err_valid && any_error |=> err_overflow_reg)
  else $error("second error did not set OVERFLOW");

  a_log_two_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !$onehot0(
      {bank_err_valid, wb_err_valid}
  ) |=> err_overflow_reg)
  else $error("two errors in one cycle did not set OVERFLOW");

  // counts only grow until cleared
  a_corrected_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !write_err_corrected |=> err_corrected_reg >= $past(
      err_corrected_reg
  ))
  else $error("ERR_CORRECTED decreased");

  a_uncorrectable_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !write_err_uncorrectable |=> err_uncorrectable_reg >= $past(
      err_uncorrectable_reg
  ))
  else $error("ERR_UNCORRECTABLE decreased");

endmodule

bind hl_csr hl_csr_chk #(
    .NUM_WAYS(NUM_WAYS)
) u_hl_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .part_mask(part_mask),
    .inj_arm(inj_arm),
    .inj_done(inj_done),
    .bank_err_valid(bank_err_valid),
    .wb_err_valid(wb_err_valid),
    .irq_status_reg(irq_status),
    .irq_enable_reg(irq_enable),
    .inj_armed_reg(inj_armed_reg),
    .inj_bank_reg(inj_bank_reg),
    .write_inj_ctrl(write_inj_ctrl),
    .err_valid_reg(err_valid),
    .err_overflow_reg(err_overflow),
    .clear_err_valid(u_err.clear_err_valid),
    .err_type_reg(err_type),
    .err_bank_reg(err_bank),
    .err_way_reg(err_way),
    .err_macro_reg(err_macro),
    .err_syndrome_reg(err_syndrome),
    .err_set_reg(err_set),
    .err_addr_reg(err_addr),
    .err_addr_valid_reg(err_addr_valid),
    .err_corrected_reg(err_corrected),
    .err_uncorrectable_reg(err_uncorrectable),
    .write_err_corrected(write_err_corrected),
    .write_err_uncorrectable(write_err_uncorrectable),
    .way_sleep_wide(way_sleep_wide),
    .engine_busy(engine_busy),
    .mnt_start(mnt_start),
    .pwr_start(pwr_start),
    .mnt_start_write(mnt_start_write),
    .pwr_start_write(pwr_start_write),
    .mnt_rejected_reg(mnt_rejected_reg)
);
