module tb;

  localparam CASES = 7;

  reg clk;
  wire [CASES-1:0] done;
  integer errors[0:CASES-1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // flops
  ram_case #(
      .DEPTH(16),
      .WIDTH(16)
  ) u_case_16x16 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  ram_case #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_case_64x64 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  ram_case #(
      .DEPTH(24),
      .WIDTH(30)
  ) u_case_24x30 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // macros, kinds as listed in the wrappers' tables
  ram_case #(
      .DEPTH(1024),
      .WIDTH(137),
      .SP_MACRO(4),
      .DUAL_MACRO(0)
  ) u_case_1024x137 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  ram_case #(
      .DEPTH(64),
      .WIDTH(137),
      .SP_MACRO(7),
      .DUAL_MACRO(1)
  ) u_case_64x137 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  ram_case #(
      .DEPTH(300),
      .WIDTH(40),
      .SP_MACRO(2),
      .DUAL_MACRO(0)
  ) u_case_300x40 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );

  ram_case #(
      .DEPTH(128),
      .WIDTH(46),
      .SP_MACRO(6),
      .DUAL_MACRO(0)
  ) u_case_128x46 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  integer total;
  integer index;

  initial begin
    wait (&done);
    total = 0;
    for (index = 0; index < CASES; index = index + 1) total = total + errors[index];
    if (total != 0) $error("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    #1000000;
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
