`include "hl_defs.vh"

module hl_csr #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32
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
    input wire [`HL_NUM_MASTERS*`HL_ADDR_W-1:0] wb_err_addr
);
endmodule
