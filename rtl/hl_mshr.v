`include "hl_defs.vh"

module hl_mshr #(
    parameter NUM_MSHRS = 32,
    parameter FILL_ENTRIES = 8,
    parameter NUM_TARGETS = 64,
    parameter FB_W = $clog2(FILL_ENTRIES),
    parameter MSHR_CNT_W = $clog2(NUM_MSHRS + 1),
    parameter TGT_CNT_W = $clog2(NUM_TARGETS + 1)
) (
    input wire clk,
    input wire rst_n,

    // tag misses at the MSHR stage, one per cycle, in tag-pipeline order
    input wire mq_valid,
    input wire mq_write,
    input wire [`HL_LINE_ADDR_W-1:0] mq_line_addr,
    input wire [`HL_PORT_W-1:0] mq_port,
    input wire [`HL_IDX_W-1:0] mq_index,
    input wire [`HL_SIG_W-1:0] mq_signature,
    input wire [`HL_LINE_W-1:0] mq_wdata,
    input wire [`HL_MASK_W-1:0] mq_wmask,
    input wire mq_no_alloc,

    // response in the same cycle as mq_valid, into a reserved place
    output wire mp_rsp_valid,
    output wire [`HL_PORT_W-1:0] mp_rsp_port,
    output wire [`HL_IDX_W-1:0] mp_rsp_index,
    output wire [`HL_LINE_W-1:0] mp_rsp_data,
    output wire mp_rsp_error,

    // read targets served when their line is complete
    output wire sv_rsp_valid,
    input wire sv_rsp_ready,
    output wire [`HL_PORT_W-1:0] sv_rsp_port,
    output wire [`HL_IDX_W-1:0] sv_rsp_index,
    output wire [`HL_LINE_W-1:0] sv_rsp_data,
    output wire sv_rsp_error,

    // free resources for admission, registered
    output wire [MSHR_CNT_W-1:0] mshr_free,
    output wire [TGT_CNT_W-1:0] target_free,

    // fill-buffer probe of the port queue heads at admission
    input wire [`HL_NUM_PORTS*`HL_LINE_ADDR_W-1:0] probe_line_addr,
    output wire [`HL_NUM_PORTS-1:0] probe_hit,

    // fills offered to admission
    output wire fill_valid,
    input wire fill_take,
    output wire [FB_W-1:0] fill_id,
    output wire [`HL_LINE_ADDR_W-1:0] fill_line_addr,
    output wire [`HL_LINE_W-1:0] fill_data,
    output wire fill_dirty,
    output wire fill_poison,
    output wire [`HL_PORT_W-1:0] fill_port,
    output wire [`HL_SIG_W-1:0] fill_signature,

    // fill passed its tag write, or found no way to place it
    input wire fill_done_valid,
    input wire [FB_W-1:0] fill_done_id,
    input wire fill_done_placed,

    // memory reads
    output wire mem_rd_valid,
    input wire mem_rd_ready,
    output wire [`HL_LINE_ADDR_W-1:0] mem_rd_line_addr,
    output wire [`HL_MSHR_ID_W-1:0] mem_rd_mshr,
    input wire mem_rsp_valid,
    input wire [`HL_MSHR_ID_W-1:0] mem_rsp_mshr,
    input wire [`HL_LINE_W-1:0] mem_rsp_data,
    input wire mem_rsp_error,

    // whole-line write-backs of lines that are not placed
    output wire wbq_valid,
    input wire wbq_ready,
    output wire [`HL_LINE_ADDR_W-1:0] wbq_line_addr,
    output wire [`HL_LINE_W-1:0] wbq_data,
    output wire wbq_poison
);
endmodule
