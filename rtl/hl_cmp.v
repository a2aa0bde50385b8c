`include "hl_defs.vh"
`include "hl_cmp_codes.vh"

module hl_cmp #(
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    // in_ready is low in the cycle after an accept
    input wire in_valid,
    output wire in_ready,
    input wire [`HL_LINE_W-1:0] in_line,
    input wire in_zero_en,
    input wire [TAG_W-1:0] in_tag,

    // LATENCY (6) cycles after the accept, never stalls
    output wire out_valid,
    output wire [`HL_CLASS_W-1:0] out_class,
    output wire [2*`HL_MACRO_DATA_W-1:0] out_payload,
    output wire [TAG_W-1:0] out_tag
);

  // the bound checker reads this, and the bank is timed for it
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = 6;
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = `HL_CMP_WORD_W;
  localparam HALF_W = `HL_CMP_HALF_W;
  localparam BYTE_W = `HL_CMP_BYTE_W;
  localparam NUM_WORDS = `HL_LINE_W / WORD_W;
  localparam INDEX_W = `HL_CMP_INDEX_W;
  localparam PAYLOAD_W = 2 * `HL_MACRO_DATA_W;

  localparam KIND_W = `HL_CMP_KIND_W;
  localparam KIND_ZERO = `HL_CMP_KIND_ZERO;
  localparam KIND_MATCH = `HL_CMP_KIND_MATCH;
  localparam KIND_BYTE = `HL_CMP_KIND_BYTE;
  localparam KIND_UPPER3 = `HL_CMP_KIND_UPPER3;
  localparam KIND_UPPER2 = `HL_CMP_KIND_UPPER2;
  localparam KIND_RAW = `HL_CMP_KIND_RAW;

  localparam LEN_ZERO = `HL_CMP_LEN_ZERO;
  localparam LEN_MATCH = `HL_CMP_LEN_MATCH;
  localparam LEN_BYTE = `HL_CMP_LEN_BYTE;
  localparam LEN_UPPER3 = `HL_CMP_LEN_UPPER3;
  localparam LEN_UPPER2 = `HL_CMP_LEN_UPPER2;
  localparam LEN_RAW = `HL_CMP_LEN_RAW;

  // merged code widths and lengths, by number of words
  localparam CODE_W = `HL_CMP_CODE_W;
  localparam PAIR_W = 2 * CODE_W;
  localparam QUAD_W = 4 * CODE_W;
  localparam LEN_W = 6;
  localparam PAIR_LEN_W = 7;
  localparam QUAD_LEN_W = 8;
  localparam OCTET_LEN_W = 9;
  localparam TOTAL_LEN_W = 10;
  localparam [TOTAL_LEN_W-1:0] LIMIT_16 = `HL_MACRO_DATA_W;
  localparam [TOTAL_LEN_W-1:0] LIMIT_32 = PAYLOAD_W;

  function [INDEX_W-1:0] lowest_index;
    input [NUM_WORDS-1:0] flags;
    integer position;
    reg [NUM_WORDS-1:0] below;
    begin
      lowest_index = {INDEX_W{1'b0}};
      for (position = 0; position < NUM_WORDS; position = position + 1) begin
        below = ~({NUM_WORDS{1'b1}} << position);
        if (flags[position] && (flags & below) == {NUM_WORDS{1'b0}})
          lowest_index = lowest_index | position[INDEX_W-1:0];
      end
    end
  endfunction

  function [LEN_W-1:0] code_length;
    input [KIND_W-1:0] kind;
    begin
      code_length = ({LEN_W{kind[KIND_ZERO]}} & LEN_ZERO[LEN_W-1:0])
          | ({LEN_W{kind[KIND_MATCH]}} & LEN_MATCH[LEN_W-1:0])
          | ({LEN_W{kind[KIND_BYTE]}} & LEN_BYTE[LEN_W-1:0])
          | ({LEN_W{kind[KIND_UPPER3]}} & LEN_UPPER3[LEN_W-1:0])
          | ({LEN_W{kind[KIND_UPPER2]}} & LEN_UPPER2[LEN_W-1:0])
          | ({LEN_W{kind[KIND_RAW]}} & LEN_RAW[LEN_W-1:0]);
    end
  endfunction

  // a code placed after another, whose kind gives the offset
  function [PAIR_W-1:0] place_after;
    input [KIND_W-1:0] kind;
    input [CODE_W-1:0] code;
    reg [PAIR_W-1:0] wide;
    begin
      wide = {{(PAIR_W - CODE_W) {1'b0}}, code};
      place_after = ({PAIR_W{kind[KIND_ZERO]}} & (wide << LEN_ZERO))
          | ({PAIR_W{kind[KIND_MATCH]}} & (wide << LEN_MATCH))
          | ({PAIR_W{kind[KIND_BYTE]}} & (wide << LEN_BYTE))
          | ({PAIR_W{kind[KIND_UPPER3]}} & (wide << LEN_UPPER3))
          | ({PAIR_W{kind[KIND_UPPER2]}} & (wide << LEN_UPPER2))
          | ({PAIR_W{kind[KIND_RAW]}} & (wide << LEN_RAW));
    end
  endfunction

  reg ready_reg;
  wire accept = in_valid && ready_reg;

  reg flag_valid_reg;
  reg flag_zero_en_reg;
  reg [TAG_W-1:0] flag_tag_reg;
  reg [`HL_LINE_W-1:0] flag_line_reg;
  wire [NUM_WORDS*NUM_WORDS-1:0] flag_high;
  wire [NUM_WORDS*NUM_WORDS-1:0] flag_mid;
  wire [NUM_WORDS*NUM_WORDS-1:0] flag_low;

  reg code_valid_reg;
  reg code_zero_line_reg;
  reg [TAG_W-1:0] code_tag_reg;
  reg [NUM_WORDS*CODE_W-1:0] code_reg;
  reg [NUM_WORDS*KIND_W-1:0] code_kind_reg;
  wire code_zero_line;
  wire [NUM_WORDS*CODE_W-1:0] code_next;
  wire [NUM_WORDS*KIND_W-1:0] code_kind_next;
  wire [NUM_WORDS-1:0] word_zero;

  reg pair_valid_reg;
  reg pair_zero_line_reg;
  reg [TAG_W-1:0] pair_tag_reg;
  reg [NUM_WORDS/2*PAIR_W-1:0] pair_code_reg;
  reg [NUM_WORDS/2*PAIR_LEN_W-1:0] pair_len_reg;

  reg quad_valid_reg;
  reg quad_zero_line_reg;
  reg [TAG_W-1:0] quad_tag_reg;
  reg [NUM_WORDS/4*QUAD_W-1:0] quad_code_reg;
  reg [NUM_WORDS/4*QUAD_LEN_W-1:0] quad_len_reg;

  reg octet_valid_reg;
  reg octet_zero_line_reg;
  reg [TAG_W-1:0] octet_tag_reg;
  reg [2*PAYLOAD_W-1:0] octet_code_reg;
  reg [2*OCTET_LEN_W-1:0] octet_len_reg;

  reg out_valid_reg;
  reg [`HL_CLASS_W-1:0] out_class_reg;
  reg [PAYLOAD_W-1:0] out_payload_reg;
  reg [TAG_W-1:0] out_tag_reg;

  // clock held while no stage is valid, the input is ready and nothing arrives
  wire active = !rst_n || in_valid || !ready_reg || flag_valid_reg || code_valid_reg
      || pair_valid_reg || quad_valid_reg || octet_valid_reg || out_valid_reg;
  wire gated_clk;

  hl_clock_gate u_clock_gate (
      .clk(clk),
      .enable(active),
      .test_enable(1'b0),
      .gated_clk(gated_clk)
  );

  // control
  always @(posedge gated_clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      flag_valid_reg <= 1'b0;
      code_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
      quad_valid_reg <= 1'b0;
      octet_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      ready_reg <= !accept;
      flag_valid_reg <= accept;
      code_valid_reg <= flag_valid_reg;
      pair_valid_reg <= code_valid_reg;
      quad_valid_reg <= pair_valid_reg;
      octet_valid_reg <= quad_valid_reg;
      out_valid_reg <= octet_valid_reg;
    end
  end

  // word compares
  always @(posedge gated_clk) begin
    if (accept) begin
      flag_zero_en_reg <= in_zero_en;
      flag_tag_reg <= in_tag;
      flag_line_reg <= in_line;
    end
  end

  genvar word;
  genvar earlier;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_compare
      for (earlier = 0; earlier < NUM_WORDS; earlier = earlier + 1) begin : g_earlier
        if (earlier < word) begin : g_pair
          wire [WORD_W-1:0] value = in_line[word*WORD_W+:WORD_W];
          wire [WORD_W-1:0] other = in_line[earlier*WORD_W+:WORD_W];
          reg high_reg;
          reg mid_reg;
          reg low_reg;

          always @(posedge gated_clk) begin
            if (accept) begin
              high_reg <= value[WORD_W-1:HALF_W] == other[WORD_W-1:HALF_W];
              mid_reg  <= value[HALF_W-1:BYTE_W] == other[HALF_W-1:BYTE_W];
              low_reg  <= value[BYTE_W-1:0] == other[BYTE_W-1:0];
            end
          end

          assign flag_high[word*NUM_WORDS+earlier] = high_reg;
          assign flag_mid[word*NUM_WORDS+earlier]  = mid_reg;
          assign flag_low[word*NUM_WORDS+earlier]  = low_reg;
        end else begin : g_none
          assign flag_high[word*NUM_WORDS+earlier] = 1'b0;
          assign flag_mid[word*NUM_WORDS+earlier]  = 1'b0;
          assign flag_low[word*NUM_WORDS+earlier]  = 1'b0;
        end
      end
    end
  endgenerate

  // code choice
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_code
      wire [WORD_W-1:0] value = flag_line_reg[word*WORD_W+:WORD_W];
      wire [NUM_WORDS-1:0] upper2 = flag_high[word*NUM_WORDS+:NUM_WORDS];
      wire [NUM_WORDS-1:0] upper3 = upper2 & flag_mid[word*NUM_WORDS+:NUM_WORDS];
      wire [NUM_WORDS-1:0] match = upper3 & flag_low[word*NUM_WORDS+:NUM_WORDS];
      wire has_match = |match;
      wire has_upper3 = |upper3;
      wire has_upper2 = |upper2;
      wire [INDEX_W-1:0] index = lowest_index(has_match ? match : has_upper3 ? upper3 : upper2);
      wire upper_zero = value[WORD_W-1:BYTE_W] == {(WORD_W - BYTE_W) {1'b0}};
      wire upper_ones = value[WORD_W-1:BYTE_W] == {(WORD_W - BYTE_W) {1'b1}};
      wire is_zero = upper_zero && value[BYTE_W-1:0] == {BYTE_W{1'b0}};
      wire is_byte = upper_zero || (upper_ones && value[BYTE_W-1]);
      reg [CODE_W-1:0] code;
      reg [KIND_W-1:0] kind;

      always @(*) begin
        code = {CODE_W{1'b0}};
        kind = {KIND_W{1'b0}};
        if (is_zero) begin
          code[LEN_ZERO-1:0] = `HL_CMP_PREFIX_ZERO;
          kind[KIND_ZERO] = 1'b1;
        end else if (has_match) begin
          code[LEN_MATCH-1:0] = {index, `HL_CMP_PREFIX_MATCH};
          kind[KIND_MATCH] = 1'b1;
        end else if (is_byte) begin
          code[LEN_BYTE-1:0] = {value[BYTE_W-1:0], !upper_zero, `HL_CMP_PREFIX_BYTE};
          kind[KIND_BYTE] = 1'b1;
        end else if (has_upper3) begin
          code[LEN_UPPER3-1:0] = {value[BYTE_W-1:0], index, `HL_CMP_PREFIX_UPPER3};
          kind[KIND_UPPER3] = 1'b1;
        end else if (has_upper2) begin
          code[LEN_UPPER2-1:0] = {value[HALF_W-1:0], index, `HL_CMP_PREFIX_UPPER2};
          kind[KIND_UPPER2] = 1'b1;
        end else begin
          code = {value, `HL_CMP_PREFIX_RAW};
          kind[KIND_RAW] = 1'b1;
        end
      end

      assign word_zero[word] = is_zero;
      assign code_next[word*CODE_W+:CODE_W] = code;
      assign code_kind_next[word*KIND_W+:KIND_W] = kind;
    end
  endgenerate

  assign code_zero_line = flag_zero_en_reg && &word_zero;

  always @(posedge gated_clk) begin
    if (flag_valid_reg) begin
      code_zero_line_reg <= code_zero_line;
      code_tag_reg <= flag_tag_reg;
      code_reg <= code_next;
      code_kind_reg <= code_kind_next;
    end
  end

  // pack pairs of words
  genvar pair;
  generate
    for (pair = 0; pair < NUM_WORDS / 2; pair = pair + 1) begin : g_pair
      wire [KIND_W-1:0] kind_even = code_kind_reg[2*pair*KIND_W+:KIND_W];
      wire [KIND_W-1:0] kind_odd = code_kind_reg[(2*pair+1)*KIND_W+:KIND_W];
      wire [CODE_W-1:0] code_even = code_reg[2*pair*CODE_W+:CODE_W];
      wire [CODE_W-1:0] code_odd = code_reg[(2*pair+1)*CODE_W+:CODE_W];

      always @(posedge gated_clk) begin
        if (code_valid_reg) begin
          pair_code_reg[pair*PAIR_W+:PAIR_W] <= {{(PAIR_W - CODE_W) {1'b0}}, code_even}
              | place_after(
              kind_even, code_odd
          );
          pair_len_reg[pair*PAIR_LEN_W+:PAIR_LEN_W] <= {1'b0, code_length(
              kind_even
          )} + {1'b0, code_length(
              kind_odd
          )};
        end
      end
    end
  endgenerate

  always @(posedge gated_clk) begin
    if (code_valid_reg) begin
      pair_zero_line_reg <= code_zero_line_reg;
      pair_tag_reg <= code_tag_reg;
    end
  end

  // pack groups of four words
  genvar quad;
  generate
    for (quad = 0; quad < NUM_WORDS / 4; quad = quad + 1) begin : g_quad
      wire [PAIR_W-1:0] code_even = pair_code_reg[2*quad*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] code_odd = pair_code_reg[(2*quad+1)*PAIR_W+:PAIR_W];
      wire [PAIR_LEN_W-1:0] len_even = pair_len_reg[2*quad*PAIR_LEN_W+:PAIR_LEN_W];
      wire [PAIR_LEN_W-1:0] len_odd = pair_len_reg[(2*quad+1)*PAIR_LEN_W+:PAIR_LEN_W];

      always @(posedge gated_clk) begin
        if (pair_valid_reg) begin
          quad_code_reg[quad*QUAD_W+:QUAD_W] <= {{(QUAD_W - PAIR_W) {1'b0}}, code_even}
              | ({{(QUAD_W - PAIR_W) {1'b0}}, code_odd} << len_even);
          quad_len_reg[quad*QUAD_LEN_W+:QUAD_LEN_W] <= {1'b0, len_even} + {1'b0, len_odd};
        end
      end
    end
  endgenerate

  always @(posedge gated_clk) begin
    if (pair_valid_reg) begin
      quad_zero_line_reg <= pair_zero_line_reg;
      quad_tag_reg <= pair_tag_reg;
    end
  end

  // pack groups of eight words, dropping bits above the payload
  genvar octet;
  generate
    for (octet = 0; octet < 2; octet = octet + 1) begin : g_octet
      wire [QUAD_W-1:0] code_even = quad_code_reg[2*octet*QUAD_W+:QUAD_W];
      wire [QUAD_W-1:0] code_odd = quad_code_reg[(2*octet+1)*QUAD_W+:QUAD_W];
      wire [QUAD_LEN_W-1:0] len_even = quad_len_reg[2*octet*QUAD_LEN_W+:QUAD_LEN_W];
      wire [QUAD_LEN_W-1:0] len_odd = quad_len_reg[(2*octet+1)*QUAD_LEN_W+:QUAD_LEN_W];

      always @(posedge gated_clk) begin
        if (quad_valid_reg) begin
          octet_code_reg[octet*PAYLOAD_W+:PAYLOAD_W] <= {{(PAYLOAD_W - QUAD_W) {1'b0}}, code_even}
              | ({{(PAYLOAD_W - QUAD_W) {1'b0}}, code_odd} << len_even);
          octet_len_reg[octet*OCTET_LEN_W+:OCTET_LEN_W] <= {1'b0, len_even} + {1'b0, len_odd};
        end
      end
    end
  endgenerate

  always @(posedge gated_clk) begin
    if (quad_valid_reg) begin
      octet_zero_line_reg <= quad_zero_line_reg;
      octet_tag_reg <= quad_tag_reg;
    end
  end

  // whole payload and class
  wire [OCTET_LEN_W-1:0] octet_len_even = octet_len_reg[OCTET_LEN_W-1:0];
  wire [OCTET_LEN_W-1:0] octet_len_odd = octet_len_reg[OCTET_LEN_W+:OCTET_LEN_W];
  wire [TOTAL_LEN_W-1:0] total_len = {1'b0, octet_len_even} + {1'b0, octet_len_odd};
  wire [PAYLOAD_W-1:0] payload = octet_code_reg[PAYLOAD_W-1:0]
      | (octet_code_reg[PAYLOAD_W+:PAYLOAD_W] << octet_len_even);
  reg [`HL_CLASS_W-1:0] line_class;

  always @(*) begin
    if (octet_zero_line_reg) line_class = `HL_CLASS_NONE;
    else if (total_len <= LIMIT_16) line_class = `HL_CLASS_16;
    else if (total_len <= LIMIT_32) line_class = `HL_CLASS_32;
    else line_class = `HL_CLASS_64;
  end

  always @(posedge gated_clk) begin
    if (octet_valid_reg) begin
      out_class_reg <= line_class;
      out_payload_reg <= payload;
      out_tag_reg <= octet_tag_reg;
    end
  end

  assign in_ready = ready_reg;
  assign out_valid = out_valid_reg;
  assign out_class = out_class_reg;
  assign out_payload = out_payload_reg;
  assign out_tag = out_tag_reg;

endmodule
