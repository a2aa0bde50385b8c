`include "hl_defs.vh"

module hl_dcmp #(
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [2*`HL_MACRO_DATA_W-1:0] in_payload,
    input wire [TAG_W-1:0] in_tag,
    output wire out_valid,
    output wire [`HL_LINE_W-1:0] out_line,
    output wire [TAG_W-1:0] out_tag
);
  localparam LATENCY = 8;

  // fixed latency, tag kept, line left free
  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];
  integer s;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {LATENCY{1'b0}};
    else valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    tag_reg[0] <= in_tag;
    for (s = 1; s < LATENCY; s = s + 1) tag_reg[s] <= tag_reg[s-1];
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_tag   = tag_reg[LATENCY-1];
endmodule
