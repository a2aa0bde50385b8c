`include "hl_defs.vh"

module hl_secded_check #(
    parameter DATA_W = 128
) (
    input wire [DATA_W+`HL_SECDED_CHECK_W(DATA_W)-1:0] code,
    output wire [`HL_SECDED_CHECK_W(DATA_W)-1:0] syndrome
);

  localparam CHECK_W = `HL_SECDED_CHECK_W(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;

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

  // low bits give the error position, the top bit the overall parity
  genvar check_bit;
  genvar data_bit;
  generate
    for (check_bit = 0; check_bit < HAMMING_W; check_bit = check_bit + 1) begin : g_check
      wire [DATA_W:0] taps;
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_tap
        localparam integer POSITION = data_position(data_bit);
        if (((POSITION >> check_bit) & 1) != 0) begin : g_on
          assign taps[data_bit] = code[data_bit];
        end else begin : g_off
          assign taps[data_bit] = 1'b0;
        end
      end
      assign taps[DATA_W] = code[DATA_W+check_bit];
      assign syndrome[check_bit] = ^taps;
    end
  endgenerate

  assign syndrome[HAMMING_W] = ^code;

endmodule
