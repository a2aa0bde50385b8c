`include "hl_defs.vh"

module hl_xbar_rsp (
    input wire clk,
    input wire rst_n,

    // bank response queue heads, bank 0 lowest
    input wire [`HL_NUM_BANKS-1:0] bank_rsp_valid,
    output wire [`HL_NUM_BANKS-1:0] bank_rsp_ready,
    input wire [`HL_NUM_BANKS*`HL_PORT_W-1:0] bank_rsp_port,
    input wire [`HL_NUM_BANKS*`HL_IDX_W-1:0] bank_rsp_index,
    input wire [`HL_NUM_BANKS*`HL_LINE_W-1:0] bank_rsp_data,
    input wire [`HL_NUM_BANKS-1:0] bank_rsp_error,

    // registered, one line per port per cycle, port 0 lowest
    output wire [`HL_NUM_PORTS-1:0] port_rsp_valid,
    output wire [`HL_NUM_PORTS*`HL_IDX_W-1:0] port_rsp_index,
    output wire [`HL_NUM_PORTS*`HL_LINE_W-1:0] port_rsp_data,
    output wire [`HL_NUM_PORTS-1:0] port_rsp_error
);
endmodule
