`include "hl_defs.vh"

module secded_case #(
    parameter DATA_W = 46,
    parameter WORDS  = 8,
    parameter PAIRS  = 2000
) (
    output reg done,
    output integer errors
);

  localparam CHECK_W = `HL_SECDED_CHECK_W(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W;

  reg [DATA_W-1:0] data;
  reg [CODE_W-1:0] flip;
  wire [CODE_W-1:0] code;
  wire [CODE_W-1:0] received = code ^ flip;
  wire [CHECK_W-1:0] syndrome;
  wire [DATA_W-1:0] fixed;
  wire corrected;
  wire uncorrectable;

  hl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  hl_secded_check #(
      .DATA_W(DATA_W)
  ) u_check (
      .code(received),
      .syndrome(syndrome)
  );

  hl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(received),
      .syndrome(syndrome),
      .data(fixed),
      .corrected(corrected),
      .uncorrectable(uncorrectable)
  );

  task automatic random_data;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1)
      data[bit_index] = ($urandom_range(1, 0) != 0);
    end
  endtask

  task automatic expect_result(input expect_corrected, input expect_uncorrectable,
                               input [255:0] label);
    begin
      #1;
      if (corrected !== expect_corrected || uncorrectable !== expect_uncorrectable ||
          (!expect_uncorrectable && fixed !== data)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "secded %0d: %0s data %h flip %h syndrome %h fixed %h corrected %b uncorrectable %b",
              DATA_W,
              label,
              data,
              flip,
              syndrome,
              fixed,
              corrected,
              uncorrectable
          );
      end
    end
  endtask

  integer word;
  integer first;
  integer second;
  integer pair;

  initial begin
    done   = 1'b0;
    errors = 0;

    // zero word
    data   = {DATA_W{1'b0}};
    flip   = {CODE_W{1'b0}};
    #1;
    if (code !== {CODE_W{1'b0}}) begin
      errors = errors + 1;
      $display("secded %0d: zero data encodes to %h", DATA_W, code);
    end
    expect_result(1'b0, 1'b0, "clean zero");

    // every single-bit error
    for (word = 0; word < WORDS; word = word + 1) begin
      if (word == 1) data = {DATA_W{1'b1}};
      else if (word > 1) random_data();
      flip = {CODE_W{1'b0}};
      expect_result(1'b0, 1'b0, "clean");
      if (syndrome !== {CHECK_W{1'b0}}) begin
        errors = errors + 1;
        $display("secded %0d: clean syndrome %h", DATA_W, syndrome);
      end
      for (first = 0; first < CODE_W; first = first + 1) begin
        flip = {CODE_W{1'b0}};
        flip[first] = 1'b1;
        expect_result(1'b1, 1'b0, "single");
      end
    end

    // sampled double-bit errors
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      random_data();
      first  = $urandom_range(CODE_W - 1, 0);
      second = $urandom_range(CODE_W - 2, 0);
      if (second >= first) second = second + 1;
      flip = {CODE_W{1'b0}};
      flip[first] = 1'b1;
      flip[second] = 1'b1;
      expect_result(1'b0, 1'b1, "double");
    end

    $display("secded %0d: %0d errors", DATA_W, errors);
    done = 1'b1;
  end

endmodule
