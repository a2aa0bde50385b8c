`include "hl_defs.vh"

module hl_bank #(
    parameter BANK_ID = 0,
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter VB_ENTRIES = 16,
    parameter RSPQ_DEPTH = 16,
    parameter QOS_WAIT_LIMIT = 32,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // port requests, one queue head per slave port, port 0 lowest
    input wire [`HL_NUM_PORTS-1:0] req_valid,
    output wire [`HL_NUM_PORTS-1:0] req_ready,
    input wire [`HL_NUM_PORTS-1:0] req_write,
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] req_line_addr,
    input wire [`HL_NUM_PORTS*`HL_IDX_W-1:0] req_index,
    input wire [`HL_NUM_PORTS*`HL_SIG_W-1:0] req_signature,
    input wire [`HL_NUM_PORTS*`HL_QOS_W-1:0] req_qos,
    input wire [`HL_NUM_PORTS*`HL_LINE_W-1:0] req_wdata,
    input wire [`HL_NUM_PORTS*`HL_MASK_W-1:0] req_wmask,

    // responses toward the response crossbar
    output wire rsp_valid,
    input wire rsp_ready,
    output wire [`HL_PORT_W-1:0] rsp_port,
    output wire [`HL_IDX_W-1:0] rsp_index,
    output wire [`HL_LINE_W-1:0] rsp_data,
    output wire rsp_error,

    // memory reads toward the write-back unit
    output wire mem_rd_valid,
    input wire mem_rd_ready,
    output wire [`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    output wire [`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    input wire mem_rsp_valid,
    input wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input wire [`HL_LINE_W-1:0] mem_rsp_data,
    input wire mem_rsp_error,

    // dirty victims: address at the tag write, data later in the same order
    output wire vic_alloc_valid,
    output wire [`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    output wire vic_data_valid,
    output wire [`HL_LINE_W-1:0] vic_data,
    output wire vic_data_poison,

    // whole-line write-backs of lines that are not placed
    output wire wbq_valid,
    input wire wbq_ready,
    output wire [`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    output wire [`HL_LINE_W-1:0] wbq_data,
    output wire wbq_poison,

    // one pulse per victim-buffer entry freed at its B
    input wire vb_release,

    // register block
    input wire [`HL_NUM_PORTS*`HL_WAY_MASK_W-1:0] part_mask,
    input wire inj_arm,
    input wire inj_target_data,
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    output wire inj_done,
    output wire init_done,
    output wire [`HL_EV_W-1:0] ev_pulse,
    output wire [`HL_HIT_MACROS_W-1:0] ev_hit_macros,
    output wire err_valid,
    output wire [`HL_ERR_TYPE_W-1:0] err_type,
    output wire [`HL_SET_LOG_W-1:0] err_set,
    output wire [`HL_WAY_LOG_W-1:0] err_way,
    output wire [1:0] err_macro,
    output wire [`HL_SYNDROME_W-1:0] err_syndrome,
    output wire [`HL_ADDR_W-1:0] err_addr,
    output wire err_addr_valid
);
endmodule
