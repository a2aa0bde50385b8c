`include "hl_defs.vh"

module hl_data #(
    parameter NUM_SETS = 1024,
    parameter NUM_WAYS = 16,
    parameter SET_W = $clog2(NUM_SETS),
    parameter WAY_W = $clog2(NUM_WAYS)
) (
    input wire clk,
    input wire rst_n,

    // operations in tag-pipeline order, never refused
    input wire dop_valid,
    input wire [`HL_DOP_W-1:0] dop_kind,
    input wire [SET_W-1:0] dop_set,
    input wire [WAY_W-1:0] dop_way,
    input wire [`HL_MACROS_PER_WAY-1:0] dop_macro_mask,
    input wire [`HL_LINE_W-1:0] dop_wdata,
    input wire [`HL_MASK_W-1:0] dop_wmask,
    input wire [`HL_LINE_ADDR_W-1:0] dop_line_addr,
    input wire dop_respond,
    input wire [`HL_PORT_W-1:0] dop_port,
    input wire [`HL_IDX_W-1:0] dop_index,
    input wire dop_poison,
    output wire dq_ready,

    // responses for reads and writes
    output wire drsp_valid,
    output wire [`HL_PORT_W-1:0] drsp_port,
    output wire [`HL_IDX_W-1:0] drsp_index,
    output wire [`HL_LINE_W-1:0] drsp_data,
    output wire drsp_error,

    // victim data, in order of the victim operations
    output wire vic_valid,
    output wire [`HL_LINE_W-1:0] vic_data,
    output wire vic_poison,

    // errors found by the macro check
    output wire ecc_valid,
    output wire ecc_uncorrectable,
    output wire [`HL_DOP_W-1:0] ecc_kind,
    output wire [SET_W-1:0] ecc_set,
    output wire [WAY_W-1:0] ecc_way,
    output wire [1:0] ecc_macro,
    output wire [`HL_SYNDROME_W-1:0] ecc_syndrome,
    output wire [`HL_LINE_ADDR_W-1:0] ecc_line_addr,

    // error injection on the next macro write
    input wire inj_arm,
    input wire [`HL_INJ_MASK_W-1:0] inj_mask,
    output wire inj_done,

    // power
    input wire [NUM_WAYS-1:0] way_sleep
);
endmodule
