// Every port mixes partial writes to the low sets of bank 0 with reads of clean lines in its
// last two sets, so a read decided just before the last sweep operation of a way can still be
// queued in the data path when the sweep completes. Compression is off, which makes the partial
// writes read-modify-write operations that hold the macro columns.
task automatic test_pwr_drain_backlog(int rounds);
  bit stop;
  stop = 0;
  mnt_begin();
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);

  // clean lines in every way of bank 0
  for (int tag = 0; tag < NUM_WAYS; tag++) begin
    for (int set = 0; set < NUM_SETS; set++) void'(read_line(1 + set % 3, line_at(0, set, tag)));
    wait_idle();
  end

  fork
    // partial writes to the low sets, with reads of the last sets among them
    for (int port = 0; port < 4; port++) begin
      automatic int source = port;
      while (!stop) begin
        wait_queue(source, 8);
        if ($urandom % 4 == 0)
          void'(read_line(source, line_at(0, NUM_SETS - 1 - $urandom % 2, $urandom % NUM_WAYS)));
        else
          void'(write_line(source, line_at(0, $urandom % (NUM_SETS / 2), $urandom % NUM_WAYS), 1));
        @(posedge clk);
      end
    end

    // each way down and back up, with a refill in between
    begin
      tick(200);
      for (int round = 0; round < rounds; round++) begin
        pwr_change(16'h1 << (round % NUM_WAYS));
        tick(50 + $urandom % 50);
        pwr_change(16'h0);
        tick(100 + $urandom % 100);
      end
      stop = 1;
    end
  join
  wait_idle();
  mnt_expect_status(0, "power-down behind a data backlog");
  final_readback();
endtask

// dispatch
`HL_TB_TEST("pwr-drain-backlog", test_pwr_drain_backlog(40))
