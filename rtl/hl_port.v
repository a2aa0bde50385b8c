`include "hl_defs.vh"

module hl_port #(
    parameter PORT_ID = 0,
    parameter ROB_LINES = 64,
    parameter WR_LINES = 16
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire port_open,
    input wire sig_from_user,

    // AXI4 slave
    input wire [`HL_S_ID_W-1:0] s_axi_awid,
    input wire [`HL_ADDR_W-1:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [3:0] s_axi_awcache,
    input wire [2:0] s_axi_awprot,
    input wire [`HL_QOS_W-1:0] s_axi_awqos,
    input wire [`HL_REGION_W-1:0] s_axi_awregion,
    input wire [`HL_S_USER_W-1:0] s_axi_awuser,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`HL_S_DATA_W-1:0] s_axi_wdata,
    input wire [`HL_S_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`HL_S_ID_W-1:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`HL_S_ID_W-1:0] s_axi_arid,
    input wire [`HL_ADDR_W-1:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [3:0] s_axi_arcache,
    input wire [2:0] s_axi_arprot,
    input wire [`HL_QOS_W-1:0] s_axi_arqos,
    input wire [`HL_REGION_W-1:0] s_axi_arregion,
    input wire [`HL_S_USER_W-1:0] s_axi_aruser,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [`HL_S_ID_W-1:0] s_axi_rid,
    output wire [`HL_S_DATA_W-1:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,

    // line requests, one queue per bank, fields packed bank 0 lowest
    output wire [`HL_NUM_BANKS-1:0] req_valid,
    input wire [`HL_NUM_BANKS-1:0] req_ready,
    output wire [`HL_NUM_BANKS-1:0] req_write,
    output wire [`HL_NUM_BANKS*`HL_LINE_ADDR_W-1:0] req_line_addr,
    output wire [`HL_NUM_BANKS*`HL_IDX_W-1:0] req_index,
    output wire [`HL_NUM_BANKS*`HL_SIG_W-1:0] req_signature,
    output wire [`HL_NUM_BANKS*`HL_QOS_W-1:0] req_qos,
    output wire [`HL_NUM_BANKS*`HL_LINE_W-1:0] req_wdata,
    output wire [`HL_NUM_BANKS*`HL_MASK_W-1:0] req_wmask,

    // line responses, one per cycle, never refused
    input wire rsp_valid,
    input wire [`HL_IDX_W-1:0] rsp_index,
    input wire [`HL_LINE_W-1:0] rsp_data,
    input wire rsp_error
);
endmodule
