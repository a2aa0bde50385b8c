`include "hl_defs.vh"

module hl_csr_pwr #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32,
    parameter WB_SLOTS = 32,
    parameter SET_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1,
    parameter WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1
) (

    input wire clk,
    input wire rst_n,

    // APB4
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [`HL_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,

    output wire irq,

    // control
    output wire [1:0] comp_mode,
    output wire zero_en,
    output wire pred_en,
    output wire [`HL_NUM_PORTS-1:0] sig_src,
    output wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire init_done,

    // error injection, one arm per bank
    output wire [`HL_NUM_BANKS-1:0] inj_arm,
    output wire inj_target_data,
    output wire [`HL_INJ_MASK_W-1:0] inj_mask,
    input wire [`HL_NUM_BANKS-1:0] inj_done,

    // counter events per bank
    input wire [`HL_NUM_BANKS*`HL_EV_W-1:0] ev_pulse,
    input wire [`HL_NUM_BANKS*`HL_HIT_MACROS_W-1:0] ev_hit_macros,

    // error reports, four banks then two write-back units
    input wire [`HL_NUM_BANKS-1:0] bank_err_valid,
    input wire [`HL_NUM_BANKS*`HL_ERR_TYPE_W-1:0] bank_err_type,
    input wire [`HL_NUM_BANKS*`HL_SET_LOG_W-1:0] bank_err_set,
    input wire [`HL_NUM_BANKS*`HL_WAY_LOG_W-1:0] bank_err_way,
    input wire [`HL_NUM_BANKS*2-1:0] bank_err_macro,
    input wire [`HL_NUM_BANKS*`HL_SYNDROME_W-1:0] bank_err_syndrome,
    input wire [`HL_NUM_BANKS*`HL_ADDR_W-1:0] bank_err_addr,
    input wire [`HL_NUM_BANKS-1:0] bank_err_addr_valid,
    input wire [`HL_NUM_MASTERS-1:0] wb_err_valid,
    input wire [`HL_NUM_MASTERS*`HL_ERR_TYPE_W-1:0] wb_err_type,
    input wire [`HL_NUM_MASTERS*`HL_ADDR_W-1:0] wb_err_addr,

    // maintenance channel, one per bank
    output wire [`HL_NUM_BANKS-1:0] mnt_valid,
    input wire [`HL_NUM_BANKS-1:0] mnt_ready,
    output wire [`HL_NUM_BANKS*2-1:0] mnt_op,
    output wire [`HL_NUM_BANKS-1:0] mnt_range,
    output wire [`HL_NUM_BANKS-1:0] mnt_clear,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] mnt_line_addr,
    output wire [`HL_NUM_BANKS*SET_W-1:0] mnt_set,
    output wire [`HL_NUM_BANKS*WAY_W-1:0] mnt_way,
    input wire [`HL_NUM_BANKS-1:0] mnt_passed,
    input wire [`HL_NUM_BANKS-1:0] mnt_error,

    // write-back slots of both write-back units
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_busy,
    input wire [`HL_NUM_MASTERS*WB_SLOTS-1:0] wb_freed,

    // power sequencer
    output wire pwr_busy,
    output wire sweep_start,
    output wire [NUM_WAYS-1:0] way_off,
    output wire [NUM_WAYS-1:0] way_sleep,
    output wire [NUM_WAYS-1:0] ways_masked
);

  wire pwr_start;
  wire [NUM_WAYS-1:0] pwr_ways_off;
  wire pwr_done;
  wire sweep_clear;
  wire [NUM_WAYS-1:0] sweep_ways;
  wire sweep_done;

  hl_csr #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_MSHRS(NUM_MSHRS),
      .WB_SLOTS(WB_SLOTS),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .comp_mode(comp_mode),
      .zero_en(zero_en),
      .pred_en(pred_en),
      .sig_src(sig_src),
      .part_mask(part_mask),
      .init_done(init_done),
      .inj_arm(inj_arm),
      .inj_target_data(inj_target_data),
      .inj_mask(inj_mask),
      .inj_done(inj_done),
      .ev_pulse(ev_pulse),
      .ev_hit_macros(ev_hit_macros),
      .bank_err_valid(bank_err_valid),
      .bank_err_type(bank_err_type),
      .bank_err_set(bank_err_set),
      .bank_err_way(bank_err_way),
      .bank_err_macro(bank_err_macro),
      .bank_err_syndrome(bank_err_syndrome),
      .bank_err_addr(bank_err_addr),
      .bank_err_addr_valid(bank_err_addr_valid),
      .wb_err_valid(wb_err_valid),
      .wb_err_type(wb_err_type),
      .wb_err_addr(wb_err_addr),
      .mnt_valid(mnt_valid),
      .mnt_ready(mnt_ready),
      .mnt_op(mnt_op),
      .mnt_range(mnt_range),
      .mnt_clear(mnt_clear),
      .mnt_line_addr(mnt_line_addr),
      .mnt_set(mnt_set),
      .mnt_way(mnt_way),
      .mnt_passed(mnt_passed),
      .mnt_error(mnt_error),
      .wb_busy(wb_busy),
      .wb_freed(wb_freed),
      .pwr_start(pwr_start),
      .pwr_ways_off(pwr_ways_off),
      .pwr_busy(pwr_busy),
      .pwr_done(pwr_done),
      .sweep_start(sweep_start),
      .sweep_clear(sweep_clear),
      .sweep_ways(sweep_ways),
      .sweep_done(sweep_done),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .ways_masked(ways_masked)
  );

  hl_pwr_ways #(
      .NUM_WAYS(NUM_WAYS)
  ) u_pwr_ways (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_start(pwr_start),
      .pwr_ways_off(pwr_ways_off),
      .pwr_busy(pwr_busy),
      .pwr_done(pwr_done),
      .sweep_start(sweep_start),
      .sweep_clear(sweep_clear),
      .sweep_ways(sweep_ways),
      .sweep_done(sweep_done),
      .bank_drained({`HL_NUM_BANKS{1'b1}}),
      .way_off(way_off),
      .way_sleep(way_sleep),
      .ways_masked(ways_masked)
  );

endmodule
