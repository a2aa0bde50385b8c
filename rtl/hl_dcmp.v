`include "hl_defs.vh"
`include "hl_cmp_codes.vh"

module hl_dcmp #(
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    // one payload per cycle, no backpressure
    input wire in_valid,
    input wire [2*`HL_MACRO_DATA_W-1:0] in_payload,
    input wire [TAG_W-1:0] in_tag,

    // LATENCY (8) cycles after in_valid
    output wire out_valid,
    output wire [`HL_LINE_W-1:0] out_line,
    output wire [TAG_W-1:0] out_tag
);

  localparam WORD_W = `HL_CMP_WORD_W;
  localparam NUM_WORDS = `HL_LINE_W / WORD_W;
  localparam PAYLOAD_W = 2 * `HL_MACRO_DATA_W;
  localparam LINE_W = `HL_LINE_W;
  localparam STEPS = NUM_WORDS / 2;
  localparam KIND_W = `HL_CMP_KIND_W;

  // the bound checker reads this, and the bank is timed for it
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = STEPS;
  /* verilator lint_on UNUSEDPARAM */

  // stage inputs, stage 0 being the ports
  wire [STEPS:0] valid;
  wire [(STEPS+1)*TAG_W-1:0] tag;
  wire [STEPS*PAYLOAD_W-1:0] rest;
  wire [STEPS*LINE_W-1:0] line;
  wire [STEPS*KIND_W-1:0] kind;

  assign valid[0] = in_valid;
  assign tag[TAG_W-1:0] = in_tag;
  assign rest[PAYLOAD_W-1:0] = in_payload;
  assign line[LINE_W-1:0] = {LINE_W{1'b0}};
  assign kind[KIND_W-1:0] = {KIND_W{1'b0}};

  // clock held while no stage is valid and nothing arrives
  wire active = !rst_n || in_valid || |valid[STEPS:1];
  wire gated_clk;

  hl_clock_gate u_clock_gate (
      .clk(clk),
      .enable(active),
      .test_enable(1'b0),
      .gated_clk(gated_clk)
  );

  // two codes per stage
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam DONE_W = (2 * step + 2) * WORD_W;
      wire [PAYLOAD_W-1:0] rest_next;
      wire [KIND_W-1:0] kind_next;
      wire [2*WORD_W-1:0] words;
      reg valid_reg;
      reg [TAG_W-1:0] tag_reg;
      wire [DONE_W-1:0] line_next;
      reg [DONE_W-1:0] line_reg;

      hl_dcmp_step #(
          .FIRST_WORD(2 * step)
      ) u_step (
          .in_rest  (rest[step*PAYLOAD_W+:PAYLOAD_W]),
          .in_kind  (kind[step*KIND_W+:KIND_W]),
          .in_line  (line[step*LINE_W+:LINE_W]),
          .out_rest (rest_next),
          .out_kind (kind_next),
          .out_words(words)
      );

      always @(posedge gated_clk) begin
        if (!rst_n) valid_reg <= 1'b0;
        else valid_reg <= valid[step];
      end

      always @(posedge gated_clk) begin
        if (valid[step]) begin
          tag_reg  <= tag[step*TAG_W+:TAG_W];
          line_reg <= line_next;
        end
      end

      if (step == 0) begin : g_first
        assign line_next = words;
      end else begin : g_later
        assign line_next = {words, line[step*LINE_W+:DONE_W-2*WORD_W]};
      end

      assign valid[step+1] = valid_reg;
      assign tag[(step+1)*TAG_W+:TAG_W] = tag_reg;

      if (step < STEPS - 1) begin : g_next
        reg [PAYLOAD_W-1:0] rest_reg;
        reg [KIND_W-1:0] kind_reg;

        always @(posedge gated_clk) begin
          if (valid[step]) begin
            rest_reg <= rest_next;
            kind_reg <= kind_next;
          end
        end

        assign rest[(step+1)*PAYLOAD_W+:PAYLOAD_W] = rest_reg;
        assign kind[(step+1)*KIND_W+:KIND_W] = kind_reg;
        assign line[(step+1)*LINE_W+:LINE_W] = {{(LINE_W - DONE_W) {1'b0}}, line_reg};
      end else begin : g_last
        wire unused_rest = ^{rest_next, kind_next};

        assign out_line = line_reg;
      end
    end
  endgenerate

  assign out_valid = valid[STEPS];
  assign out_tag   = tag[STEPS*TAG_W+:TAG_W];

endmodule
