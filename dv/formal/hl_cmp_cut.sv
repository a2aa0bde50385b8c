`include "hl_defs.vh"

module hl_cmp #(
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [`HL_LINE_W-1:0] in_line,
    input wire in_zero_en,
    input wire [TAG_W-1:0] in_tag,
    output wire out_valid,
    output wire [`HL_CLASS_W-1:0] out_class,
    output wire [2*`HL_MACRO_DATA_W-1:0] out_payload,
    output wire [TAG_W-1:0] out_tag
);

  // outputs are left undriven, and the proof script turns them into free inputs
endmodule
