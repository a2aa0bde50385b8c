module tb;

  localparam N = 5;
  localparam CYCLES = 5000;

  reg clk;
  reg rst_n;
  reg [N-1:0] request;
  reg advance;
  wire [N-1:0] grant;

  hl_arb_rr #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference: search upward from the requester after the last grant
  integer last;
  integer errors;
  integer cycle;
  integer step;
  integer candidate;
  reg [N-1:0] expected;

  initial begin
    errors = 0;
    last = N - 1;
    rst_n = 1'b0;
    request = {N{1'b0}};
    advance = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      request = $urandom;
      if ($urandom_range(3, 0) == 0) request = {N{1'b1}};
      advance = ($urandom_range(3, 0) != 0);
      #1;
      expected = {N{1'b0}};
      for (step = N; step >= 1; step = step - 1) begin
        candidate = (last + step) % N;
        if (request[candidate]) expected = {{(N - 1) {1'b0}}, 1'b1} << candidate;
      end
      if (grant !== expected) begin
        errors = errors + 1;
        if (errors < 10) $display("arb: request %b grant %b expected %b", request, grant, expected);
      end
      @(posedge clk);
      if (advance && request != 0) begin
        for (step = 0; step < N; step = step + 1) if (expected[step]) last = step;
      end
      @(negedge clk);
    end

    if (errors != 0) $error("TEST FAILED");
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
