`include "hl_defs.vh"

module hl_bank_rsp #(
    parameter RSPQ_DEPTH = 16,
    parameter RSP_CNT_W  = $clog2(RSPQ_DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // data array responses
    input wire drsp_valid,
    input wire [`HL_PORT_W-1:0] drsp_port,
    input wire [`HL_IDX_W-1:0] drsp_index,
    input wire [`HL_LINE_W-1:0] drsp_data,
    input wire drsp_error,
    input wire [`HL_CLASS_W-1:0] drsp_class,
    input wire drsp_extract,
    output wire drsp_direct,
    output wire dcmp_read,

    // old lines of extractions toward the MSHRs
    output wire ext_valid,
    output wire [`HL_MSHR_ID_W-1:0] ext_mshr,
    output wire [`HL_LINE_W-1:0] ext_data,
    output wire ext_error,

    // responses of the MSHR stage in cycle 5
    input wire mp_rsp_valid,
    input wire [`HL_PORT_W-1:0] mp_rsp_port,
    input wire [`HL_IDX_W-1:0] mp_rsp_index,
    input wire [`HL_LINE_W-1:0] mp_rsp_data,
    input wire mp_rsp_error,
    input wire res_rsp_error,
    input wire [`HL_PORT_W-1:0] mq_port,
    input wire [`HL_IDX_W-1:0] mq_index,

    // read targets served by the MSHRs
    input wire sv_take,
    input wire [`HL_PORT_W-1:0] sv_rsp_port,
    input wire [`HL_IDX_W-1:0] sv_rsp_index,
    input wire [`HL_LINE_W-1:0] sv_rsp_data,
    input wire sv_rsp_error,

    // responses toward the response crossbar
    output wire rsp_valid,
    input wire rsp_ready,
    output wire [`HL_PORT_W-1:0] rsp_port,
    output wire [`HL_IDX_W-1:0] rsp_index,
    output wire [`HL_LINE_W-1:0] rsp_data,
    output wire rsp_error,
    output wire [RSP_CNT_W-1:0] rspq_count,

    // checker view
    output wire rspq_overflow
);
  localparam RSP_W = `HL_PORT_W + `HL_IDX_W + `HL_LINE_W + 1;

  // compressed read hits and extraction reads pass the decompressor

  // The payload of a slot is the only part of the read line that is not zero, so folding the
  // macros together selects it.
  localparam DCMP_TAG_W = 1 + `HL_PORT_W + `HL_IDX_W + 1;
  localparam MACRO_DATA_W = `HL_MACRO_DATA_W;
  wire drsp_compressed = drsp_class == `HL_CLASS_32 || drsp_class == `HL_CLASS_16;
  assign drsp_direct = drsp_valid && !drsp_extract && !drsp_compressed;
  wire [2*MACRO_DATA_W-1:0] drsp_payload = drsp_class == `HL_CLASS_16 ? {
    {MACRO_DATA_W{1'b0}},
    drsp_data[0+:MACRO_DATA_W] | drsp_data[MACRO_DATA_W+:MACRO_DATA_W]
        | drsp_data[2*MACRO_DATA_W+:MACRO_DATA_W] | drsp_data[3*MACRO_DATA_W+:MACRO_DATA_W]
  } : drsp_data[0+:2*MACRO_DATA_W] | drsp_data[2*MACRO_DATA_W+:2*MACRO_DATA_W];
  wire dcmp_out_valid;
  wire [`HL_LINE_W-1:0] dcmp_out_line;
  wire [DCMP_TAG_W-1:0] dcmp_out_tag;

  hl_dcmp #(
      .TAG_W(DCMP_TAG_W)
  ) u_dcmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drsp_valid && (drsp_extract || drsp_compressed)),
      .in_payload(drsp_payload),
      .in_tag({drsp_extract, drsp_port, drsp_index, drsp_error}),
      .out_valid(dcmp_out_valid),
      .out_line(dcmp_out_line),
      .out_tag(dcmp_out_tag)
  );

  wire dcmp_extract = dcmp_out_tag[DCMP_TAG_W-1];
  assign dcmp_read = dcmp_out_valid && !dcmp_extract;
  wire [`HL_PORT_W-1:0] dcmp_port = dcmp_out_tag[1+`HL_IDX_W+:`HL_PORT_W];
  wire [`HL_IDX_W-1:0] dcmp_index = dcmp_out_tag[1+:`HL_IDX_W];
  wire dcmp_error = dcmp_out_tag[0];
  assign ext_valid = dcmp_out_valid && dcmp_extract;
  assign ext_mshr  = dcmp_index[`HL_MSHR_ID_W-1:0];
  assign ext_data  = dcmp_out_line;
  assign ext_error = dcmp_error;
  wire unused_dcmp_index = dcmp_index[`HL_IDX_W-1];

  // response queue

  wire [RSP_W-1:0] c5_rsp = mp_rsp_valid ? {mp_rsp_port, mp_rsp_index, mp_rsp_data, mp_rsp_error}
      : {mq_port, mq_index, {`HL_LINE_W{1'b0}}, 1'b1};
  wire [RSP_W-1:0] rspq_head;
  wire rspq_empty;



  hl_bank_mpq #(
      .WIDTH (RSP_W),
      .DEPTH (RSPQ_DEPTH),
      .PUSHES(4)
  ) u_rspq (
      .clk(clk),
      .rst_n(rst_n),
      .push({dcmp_read, sv_take, drsp_direct, mp_rsp_valid || res_rsp_error}),
      .push_data({
        dcmp_port,
        dcmp_index,
        dcmp_out_line,
        dcmp_error,
        sv_rsp_port,
        sv_rsp_index,
        sv_rsp_data,
        sv_rsp_error,
        drsp_port,
        drsp_index,
        drsp_data,
        drsp_error,
        c5_rsp
      }),
      .pop(rsp_ready),
      .head(rspq_head),
      .empty(rspq_empty),
      .count(rspq_count),
      .overflow(rspq_overflow)
  );

  assign rsp_valid = !rspq_empty;
  assign {rsp_port, rsp_index, rsp_data, rsp_error} = rspq_head;

endmodule
