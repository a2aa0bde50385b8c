`include "hl_defs.vh"

module hl_secded_dec #(
    parameter DATA_W = 128
) (
    input wire [DATA_W+`HL_SECDED_CHECK_W(DATA_W)-1:0] code,
    input wire [`HL_SECDED_CHECK_W(DATA_W)-1:0] syndrome,
    output wire [DATA_W-1:0] data,
    output wire corrected,
    output wire uncorrectable
);

  localparam CHECK_W = `HL_SECDED_CHECK_W(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;
  localparam integer CODE_LENGTH = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST_POSITION = CODE_LENGTH[HAMMING_W-1:0];

  function integer data_position;
    input integer index;
    integer check_bit;
    begin
      data_position = index + 1;
      for (check_bit = 0; check_bit < 16; check_bit = check_bit + 1) begin
        if ((1 << check_bit) <= data_position) data_position = data_position + 1;
      end
    end
  endfunction

  wire [HAMMING_W-1:0] error_position = syndrome[HAMMING_W-1:0];
  wire parity_error = syndrome[HAMMING_W];
  wire position_error = |error_position;

  // a position past the codeword means three or more flipped bits
  wire position_valid = error_position <= LAST_POSITION;

  assign corrected = parity_error & position_valid;
  assign uncorrectable = (position_error & ~parity_error) | (parity_error & ~position_valid);

  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_fix
      localparam integer FULL_POSITION = data_position(data_bit);
      localparam [HAMMING_W-1:0] POSITION = FULL_POSITION[HAMMING_W-1:0];
      assign data[data_bit] = code[data_bit] ^ (parity_error & (error_position == POSITION));
    end
  endgenerate

endmodule
