module tb;

  localparam CASES = 5;

  reg clk;
  wire [CASES-1:0] done;
  integer errors[0:CASES-1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fifo_case #(
      .DEPTH(1)
  ) u_case_1 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  fifo_case #(
      .DEPTH(2)
  ) u_case_2 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  fifo_case #(
      .DEPTH(3)
  ) u_case_3 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  fifo_case #(
      .DEPTH(8)
  ) u_case_8 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  fifo_case #(
      .DEPTH(13)
  ) u_case_13 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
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
