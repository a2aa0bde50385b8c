`ifndef HL_CMP_CODES_VH
`define HL_CMP_CODES_VH

// code kinds, one-hot in order of length
`define HL_CMP_KIND_W 6
`define HL_CMP_KIND_ZERO 0
`define HL_CMP_KIND_MATCH 1
`define HL_CMP_KIND_BYTE 2
`define HL_CMP_KIND_UPPER3 3
`define HL_CMP_KIND_UPPER2 4
`define HL_CMP_KIND_RAW 5

// code lengths in bits
`define HL_CMP_LEN_ZERO 2
`define HL_CMP_LEN_MATCH 6
`define HL_CMP_LEN_BYTE 12
`define HL_CMP_LEN_UPPER3 15
`define HL_CMP_LEN_UPPER2 23
`define HL_CMP_LEN_RAW 35
`define HL_CMP_CODE_W 35

// prefixes with the first bit sent in bit 0
`define HL_CMP_PREFIX_ZERO 2'b00
`define HL_CMP_PREFIX_MATCH 2'b10
`define HL_CMP_PREFIX_BYTE 3'b001
`define HL_CMP_PREFIX_UPPER3 3'b101
`define HL_CMP_PREFIX_UPPER2 3'b011
`define HL_CMP_PREFIX_RAW 3'b111

// word fields and the dictionary index
`define HL_CMP_WORD_W 32
`define HL_CMP_HALF_W 16
`define HL_CMP_BYTE_W 8
`define HL_CMP_INDEX_W 4

`endif
