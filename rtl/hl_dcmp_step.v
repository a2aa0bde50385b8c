`include "hl_defs.vh"
`include "hl_cmp_codes.vh"

module hl_dcmp_step #(
    parameter FIRST_WORD = 0
) (
    input wire [2*`HL_MACRO_DATA_W-1:0] in_rest,
    input wire [`HL_CMP_KIND_W-1:0] in_kind,
    input wire [`HL_LINE_W-1:0] in_line,
    output wire [2*`HL_MACRO_DATA_W-1:0] out_rest,
    output wire [`HL_CMP_KIND_W-1:0] out_kind,
    output wire [2*`HL_CMP_WORD_W-1:0] out_words
);

  localparam WORD_W = `HL_CMP_WORD_W;
  localparam HALF_W = `HL_CMP_HALF_W;
  localparam BYTE_W = `HL_CMP_BYTE_W;
  localparam INDEX_W = `HL_CMP_INDEX_W;
  localparam PAYLOAD_W = 2 * `HL_MACRO_DATA_W;
  localparam CODE_W = `HL_CMP_CODE_W;
  localparam KIND_W = `HL_CMP_KIND_W;
  localparam KIND_ZERO = `HL_CMP_KIND_ZERO;
  localparam KIND_MATCH = `HL_CMP_KIND_MATCH;
  localparam KIND_BYTE = `HL_CMP_KIND_BYTE;
  localparam KIND_UPPER3 = `HL_CMP_KIND_UPPER3;
  localparam KIND_UPPER2 = `HL_CMP_KIND_UPPER2;
  localparam KIND_RAW = `HL_CMP_KIND_RAW;

  // code fields
  localparam MATCH_INDEX = 2;
  localparam SIGN = 3;
  localparam BYTE_VALUE = 4;
  localparam LOW_PART = 7;
  localparam RAW_WORD = 3;

  function [KIND_W-1:0] code_kind;
    input [2:0] prefix;
    begin
      code_kind = {KIND_W{1'b0}};
      if (!prefix[0]) begin
        if (prefix[1:0] == `HL_CMP_PREFIX_ZERO) code_kind[KIND_ZERO] = 1'b1;
        else code_kind[KIND_MATCH] = 1'b1;
      end else begin
        case (prefix)
          `HL_CMP_PREFIX_BYTE: code_kind[KIND_BYTE] = 1'b1;
          `HL_CMP_PREFIX_UPPER3: code_kind[KIND_UPPER3] = 1'b1;
          `HL_CMP_PREFIX_UPPER2: code_kind[KIND_UPPER2] = 1'b1;
          default: code_kind[KIND_RAW] = 1'b1;
        endcase
      end
    end
  endfunction

  function integer code_start;
    input integer kind;
    begin
      case (kind)
        KIND_ZERO: code_start = `HL_CMP_LEN_ZERO;
        KIND_MATCH: code_start = `HL_CMP_LEN_MATCH;
        KIND_BYTE: code_start = `HL_CMP_LEN_BYTE;
        KIND_UPPER3: code_start = `HL_CMP_LEN_UPPER3;
        KIND_UPPER2: code_start = `HL_CMP_LEN_UPPER2;
        default: code_start = `HL_CMP_LEN_RAW;
      endcase
    end
  endfunction

  // drop one code from the low end
  function [PAYLOAD_W-1:0] skip;
    input [KIND_W-1:0] kind;
    input [PAYLOAD_W-1:0] rest;
    begin
      skip = ({PAYLOAD_W{kind[KIND_ZERO]}} & (rest >> `HL_CMP_LEN_ZERO))
          | ({PAYLOAD_W{kind[KIND_MATCH]}} & (rest >> `HL_CMP_LEN_MATCH))
          | ({PAYLOAD_W{kind[KIND_BYTE]}} & (rest >> `HL_CMP_LEN_BYTE))
          | ({PAYLOAD_W{kind[KIND_UPPER3]}} & (rest >> `HL_CMP_LEN_UPPER3))
          | ({PAYLOAD_W{kind[KIND_UPPER2]}} & (rest >> `HL_CMP_LEN_UPPER2))
          | ({PAYLOAD_W{kind[KIND_RAW]}} & (rest >> `HL_CMP_LEN_RAW));
    end
  endfunction

  // a match keeps its index one bit lower than the other codes
  function [INDEX_W-1:0] code_index;
    input [KIND_W-1:0] kind;
    input [INDEX_W:0] field;
    begin
      if (kind[KIND_MATCH]) code_index = field[INDEX_W-1:0];
      else code_index = field[INDEX_W:1];
    end
  endfunction

  function [WORD_W-1:0] decode;
    input [KIND_W-1:0] kind;
    input [CODE_W-1:0] code;
    input [WORD_W-1:0] reference;
    reg [BYTE_W-1:0] byte_value;
    reg extend;
    begin
      byte_value = code[BYTE_VALUE+:BYTE_W];
      extend = code[SIGN] && byte_value[BYTE_W-1];
      decode = ({WORD_W{kind[KIND_MATCH]}} & reference)
          | ({WORD_W{kind[KIND_BYTE]}} & {{(WORD_W - BYTE_W) {extend}}, byte_value})
          | ({WORD_W{kind[KIND_UPPER3]}}
              & {reference[WORD_W-1:BYTE_W], code[LOW_PART+:BYTE_W]})
          | ({WORD_W{kind[KIND_UPPER2]}}
              & {reference[WORD_W-1:HALF_W], code[LOW_PART+:HALF_W]})
          | ({WORD_W{kind[KIND_RAW]}} & code[RAW_WORD+:WORD_W]);
    end
  endfunction

  // first code
  wire [CODE_W-1:0] first_code = in_rest[CODE_W-1:0];
  wire [KIND_W-1:0] first_kind;

  // later steps take the first kind decoded and registered by the step before
  generate
    if (FIRST_WORD == 0) begin : g_decode_kind
      wire unused_kind = ^in_kind;
      assign first_kind = code_kind(first_code[2:0]);
    end else begin : g_given_kind
      assign first_kind = in_kind;
    end
  endgenerate
  wire [INDEX_W-1:0] first_index = code_index(first_kind, first_code[MATCH_INDEX+:INDEX_W+1]);
  wire [WORD_W-1:0] first_reference = in_line[first_index*WORD_W+:WORD_W];
  wire [WORD_W-1:0] first_word = decode(first_kind, first_code, first_reference);
  wire [PAYLOAD_W-1:0] after_first = skip(first_kind, in_rest);

  reg [`HL_LINE_W-1:0] middle_line;
  always @(*) begin
    middle_line = in_line;
    middle_line[FIRST_WORD*WORD_W+:WORD_W] = first_word;
  end

  // second code, decoded at each offset the first can give, so that only the
  // choice waits for the first prefix
  wire [ 6*KIND_W-1:0] offset_kind;
  wire [6*INDEX_W-1:0] offset_index;
  wire [ 6*CODE_W-1:0] offset_code;

  genvar offset;
  generate
    for (offset = 0; offset < KIND_W; offset = offset + 1) begin : g_offset
      localparam integer START = code_start(offset);
      wire [CODE_W-1:0] code = in_rest[START+:CODE_W];
      wire [KIND_W-1:0] kind = code_kind(code[2:0]);

      assign offset_kind[offset*KIND_W+:KIND_W] = kind;
      assign offset_index[offset*INDEX_W+:INDEX_W] = code_index(kind, code[MATCH_INDEX+:INDEX_W+1]);
      assign offset_code[offset*CODE_W+:CODE_W] = code;
    end
  endgenerate

  reg [KIND_W-1:0] second_kind;
  reg [INDEX_W-1:0] second_index;
  reg [CODE_W-1:0] second_code;
  integer choice;

  always @(*) begin
    second_kind  = {KIND_W{1'b0}};
    second_index = {INDEX_W{1'b0}};
    second_code  = {CODE_W{1'b0}};
    for (choice = 0; choice < KIND_W; choice = choice + 1) begin
      second_kind = second_kind | ({KIND_W{first_kind[choice]}} & offset_kind[choice*KIND_W+:KIND_W]);
      second_index = second_index
          | ({INDEX_W{first_kind[choice]}} & offset_index[choice*INDEX_W+:INDEX_W]);
      second_code = second_code | ({CODE_W{first_kind[choice]}} & offset_code[choice*CODE_W+:CODE_W]);
    end
  end

  wire [WORD_W-1:0] second_reference = middle_line[second_index*WORD_W+:WORD_W];
  wire [WORD_W-1:0] second_word = decode(second_kind, second_code, second_reference);

  assign out_rest  = skip(second_kind, after_first);
  assign out_kind  = code_kind(out_rest[2:0]);
  assign out_words = {second_word, first_word};

endmodule
