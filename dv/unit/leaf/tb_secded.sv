module tb;

  wire done_8;
  wire done_46;
  wire done_55;
  wire done_128;
  wire done_247;
  integer errors_8;
  integer errors_46;
  integer errors_55;
  integer errors_128;
  integer errors_247;

  secded_case #(
      .DATA_W(8)
  ) u_case_8 (
      .done  (done_8),
      .errors(errors_8)
  );

  secded_case #(
      .DATA_W(46)
  ) u_case_46 (
      .done  (done_46),
      .errors(errors_46)
  );

  secded_case #(
      .DATA_W(55)
  ) u_case_55 (
      .done  (done_55),
      .errors(errors_55)
  );

  secded_case #(
      .DATA_W(128)
  ) u_case_128 (
      .done  (done_128),
      .errors(errors_128)
  );

  secded_case #(
      .DATA_W(247)
  ) u_case_247 (
      .done  (done_247),
      .errors(errors_247)
  );

  initial begin
    #1;
    wait (done_8 && done_46 && done_55 && done_128 && done_247);
    if (errors_8 + errors_46 + errors_55 + errors_128 + errors_247 != 0) $error("TEST FAILED");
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
