`include "hl_defs.vh"

module hl_secded_enc #(
    parameter DATA_W = 128
) (
    input wire [DATA_W-1:0] data,
    output wire [DATA_W+`HL_SECDED_CHECK_W(DATA_W)-1:0] code
);

  localparam CHECK_W = `HL_SECDED_CHECK_W(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;

  // position of data bit in the hamming layout, skipping powers of two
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

  wire [HAMMING_W-1:0] hamming;

  genvar check_bit;
  genvar data_bit;
  generate
    for (check_bit = 0; check_bit < HAMMING_W; check_bit = check_bit + 1) begin : g_check
      wire [DATA_W-1:0] taps;
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_tap
        localparam integer POSITION = data_position(data_bit);
        if (((POSITION >> check_bit) & 1) != 0) begin : g_on
          assign taps[data_bit] = data[data_bit];
        end else begin : g_off
          assign taps[data_bit] = 1'b0;
        end
      end
      assign hamming[check_bit] = ^taps;
    end
  endgenerate

  // overall parity makes the whole codeword even
  assign code = {^{hamming, data}, hamming, data};

endmodule
