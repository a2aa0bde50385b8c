`include "hl_defs.vh"

module hl_wb #(
    parameter MASTER_ID = 0,
    parameter VB_ENTRIES = 16,
    parameter NUM_MSHRS = 32
) (
    input wire clk,
    input wire rst_n,

    // two banks, local bank 0 in the low field
    input wire [1:0] mem_rd_valid,
    output wire [1:0] mem_rd_ready,
    input wire [2*`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    input wire [2*`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    output wire [1:0] mem_rsp_valid,
    output wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    output wire [`HL_LINE_W-1:0] mem_rsp_data,
    output wire mem_rsp_error,

    input wire [1:0] vic_alloc_valid,
    input wire [2*`HL_LINE_ADDR_W-1:0] vic_alloc_line_addr,
    input wire [1:0] vic_data_valid,
    input wire [2*`HL_LINE_W-1:0] vic_data,
    input wire [1:0] vic_data_poison,

    input wire [1:0] wbq_valid,
    output wire [1:0] wbq_ready,
    input wire [2*`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    input wire [2*`HL_LINE_W-1:0] wbq_data,
    input wire [1:0] wbq_poison,

    output wire [1:0] vb_release,
    output wire [1:0] ev_writeback,

    // memory errors for the log
    output wire err_valid,
    output wire [`HL_ERR_TYPE_W-1:0] err_type,
    output wire [`HL_ADDR_W-1:0] err_addr,

    // AXI4 master
    output wire [`HL_M_ID_W-1:0] m_axi_awid,
    output wire [`HL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`HL_M_DATA_W-1:0] m_axi_wdata,
    output wire [`HL_M_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wuser,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`HL_M_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`HL_M_ID_W-1:0] m_axi_arid,
    output wire [`HL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`HL_M_ID_W-1:0] m_axi_rid,
    input wire [`HL_M_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);
endmodule
