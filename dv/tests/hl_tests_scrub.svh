// data scrubs of bank 0 followed within two cycles by a port write to the scrubbed line, and
// issues of bank 0 held by a data scrub in s1 alone
int scrub_meetings;
int scrub_holds;
bit scrub_reg[2];
line_addr_t scrub_line_reg[2];

always @(posedge clk) begin
  if (!rst_n) begin
    scrub_reg <= '{1'b0, 1'b0};
  end else begin
    if (u_dut.g_bank[0].u_bank.u_adm.port_go &&
        u_dut.g_bank[0].u_bank.u_adm.adm_kind == `HL_OP_WRITE) begin
      for (int age = 0; age < 2; age++) begin
        if (scrub_reg[age] &&
            scrub_line_reg[age] == u_dut.g_bank[0].u_bank.u_adm.adm_line_addr)
          scrub_meetings++;
      end
    end
    if (u_dut.g_bank[0].u_bank.u_data.s1_hazard && !u_dut.g_bank[0].u_bank.u_data.s2_hazard &&
        !u_dut.g_bank[0].u_bank.u_data.s3_hazard &&
        u_dut.g_bank[0].u_bank.u_data.s1_kind_reg == `HL_DOP_SCRUB)
      scrub_holds++;
    scrub_reg[0] <= u_dut.g_bank[0].u_bank.u_adm.iq_go &&
        u_dut.g_bank[0].u_bank.u_adm.adm_kind == `HL_OP_SCRUB_DATA;
    scrub_line_reg[0] <= u_dut.g_bank[0].u_bank.u_adm.adm_line_addr;
    scrub_reg[1] <= scrub_reg[0];
    scrub_line_reg[1] <= scrub_line_reg[0];
  end
end

// fullness of the data-operation queue of bank 0, and cycles in which a data scrub waits with
// every place of that queue owed
int scrub_dopq_peak;
int scrub_waits;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.g_bank[0].u_bank.dopq_count > scrub_dopq_peak)
      scrub_dopq_peak = u_dut.g_bank[0].u_bank.dopq_count;
    if (u_dut.g_bank[0].u_bank.u_adm.iq_valid &&
        u_dut.g_bank[0].u_bank.u_adm.iq_kind == `HL_OP_SCRUB_DATA &&
        u_dut.g_bank[0].u_bank.u_adm.dop_owed >= 8)
      scrub_waits++;
  end
end

// A read hit finds a single-bit error in macro 0 and queues its scrub. A full-line write of the
// same line arrives from another port after a swept delay, and a later read must see its data.
// The error is written by a partial write of macro 0, so that only that macro is scrubbed.
task automatic scrub_write(int set, int tag, int delay);
  addr_t line;
  txn r;
  txn w;
  line = line_at(0, set, tag);
  read_line_sync(2, line);
  inject(1, 0, 64'h1);
  w = write_burst(2, 8'h2, line, 0, 3, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(w);
  wait_injected();

  r = read_line(0, line, EXPECT_OKAY);
  tick(delay);
  w = write_line(1, line, 0, EXPECT_OKAY);
  wait_txn(r);
  wait_txn(w);

  read_line_sync(3, line, EXPECT_OKAY);
  tick(40);
  read_line_sync(0, line, EXPECT_OKAY);
  clear_errors();
endtask

task automatic test_scrub_write();
  start();
  scrub_meetings = 0;
  scrub_holds = 0;
  for (int delay = 0; delay < 32; delay++)
    scrub_write(1 + delay % (NUM_SETS - 1), 600 + delay, delay);
  $display("MEASURE scrub_write meetings %0d holds_by_scrub_in_s1 %0d", scrub_meetings,
           scrub_holds);
  if (scrub_meetings == 0) fail("no write was admitted within two cycles of a data scrub");
  if (scrub_holds == 0) fail("no operation was held by a data scrub in s1 alone");
  wait_memory_quiet();
  final_readback();
endtask

// Partial writes from every port to macro 0 of a line of its own hold the data arrays on the
// column, so every place of the data-operation queue is owed, while four read hits of another set
// leave sixteen data scrubs in the error queue. The bank checker fails on a push into a full data-operation queue.
task automatic test_scrub_queue();
  addr_t hot[PORTS];
  addr_t line;
  txn t[$];
  start();
  for (int port = 0; port < PORTS; port++) begin
    hot[port] = line_at(0, port, 700);
    write_line_sync(port, hot[port]);
  end

  for (int round = 0; round < 8; round++) begin
    line = line_at(0, PORTS + round % (NUM_SETS - PORTS), 710 + round);
    inject(1, 0, 64'h1);
    write_line_sync(0, line);
    wait_injected();
    for (int i = 0; i < 32; i++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (port % 2 == 1 && (i == 4 + round || i == 5 + round))
          t.push_back(read_line(port, line, EXPECT_OKAY));
        else
          t.push_back(
              write_burst(
              port, 8'(16 + i), hot[port] + 40'(4 * i % 16), 0, 2, BURST_INCR, 0, EXPECT_OKAY));
      end
    end
    while (t.size() != 0) wait_txn(t.pop_front());
    tick(100);
    clear_errors();
  end
  $display("MEASURE scrub_queue dopq_peak %0d scrub_wait_cycles %0d", scrub_dopq_peak,
           scrub_waits);
  if (scrub_waits == 0)
    fail("no data scrub waited while the data-operation queue was owed");
  final_readback();
endtask

// dispatch
`HL_TB_TEST("scrub-write", test_scrub_write())
`HL_TB_TEST("scrub-queue", test_scrub_queue())
