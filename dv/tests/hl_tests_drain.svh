bit drain_stop;

// partial writes to the low sets, with reads of the last sets among them
task automatic drain_load(int port);
  while (!drain_stop) begin
    wait_queue(port, 8);
    if ($urandom % 4 == 0)
      void'(read_line(port, line_at(0, NUM_SETS - 1 - $urandom % 2, $urandom % NUM_WAYS)));
    else void'(write_line(port, line_at(0, $urandom % (NUM_SETS / 2), $urandom % NUM_WAYS), 1));
    @(posedge clk);
  end
endtask

// Every port mixes partial writes to the low sets of bank 0 with reads of clean lines in its
// last two sets, so a read decided just before the last sweep operation of a way can still be
// queued in the data path when the sweep completes. Compression is off, which makes the partial
// writes read-modify-write operations that hold the macro columns.
task automatic test_pwr_drain_backlog(int rounds);
  drain_stop = 0;
  mnt_begin();
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);

  // clean lines in every way of bank 0
  for (int tag = 0; tag < NUM_WAYS; tag++) begin
    for (int set = 0; set < NUM_SETS; set++) void'(read_line(1 + set % 3, line_at(0, set, tag)));
    wait_idle();
  end

  // one process per port
  fork
    drain_load(0);
    drain_load(1);
    drain_load(2);
    drain_load(3);

    // each way down and back up, with a refill in between
    begin
      tick(200);
      for (int round = 0; round < rounds; round++) begin
        pwr_change(16'h1 << (round % NUM_WAYS));
        tick(50 + $urandom % 50);
        pwr_change(16'h0);
        tick(100 + $urandom % 100);
      end
      drain_stop = 1;
    end
  join
  wait_idle();
  mnt_expect_status(0, "power-down behind a data backlog");
  final_readback();
endtask

// power-down under full load
localparam int PWR_SLEEP_LIMIT = 64;

bit pwr_traffic_on;
longint pwr_sweep_cycle;
longint pwr_sleep_worst;
int pwr_sleep_count;
longint pwr_drain_cycles;
longint pwr_drain_busy;
bit pwr_irq_prev;

// The sweep completion is taken from the generator, and PWR_DONE from irq, which the test enables
// for the done bits alone.
always @(posedge clk) begin
  pwr_irq_prev <= irq;
  if (pwr_traffic_on) begin
    if (u_dut.sweep_done) pwr_sweep_cycle <= cycle;
    if (irq === 1'b1 && !pwr_irq_prev && u_dut.pwr_way_off != '0 && pwr_sweep_cycle > 0) begin
      pwr_sleep_count++;
      if (cycle - pwr_sweep_cycle > pwr_sleep_worst) pwr_sleep_worst = cycle - pwr_sweep_cycle;
      if (cycle - pwr_sweep_cycle > PWR_SLEEP_LIMIT)
        fail($sformatf("PWR_DONE %0d cycles after the sweep completed, limit %0d",
                       cycle - pwr_sweep_cycle, PWR_SLEEP_LIMIT));
    end
  end
end

// drain cycles in which the data path of bank 0, which takes most of the load, was busy
always @(posedge clk) begin
  if (pwr_traffic_on && (u_dut.pwr_way_off & ~u_dut.pwr_way_sleep) != '0 &&
      u_dut.u_pwr.u_ways.down_reg != '0) begin
    pwr_drain_cycles++;
    if (!u_dut.g_bank[0].u_bank.u_data.queue_empty || u_dut.g_bank[0].u_bank.u_data.s1_valid_reg
        || u_dut.g_bank[0].u_bank.u_data.s2_valid_reg)
      pwr_drain_busy++;
  end
end

bit pwr_stop;

// Ports 0 to 2 read and write the lines of ways 2 and 3, three in four of them in bank 0, which
// therefore admits a request in every cycle. Port 3 also reads those lines, and writes its own
// lines into ways 0 and 1, which go down and come back.
task automatic pwr_load(int port);
  for (int i = 0; !pwr_stop; i++) begin
    automatic int bank = $urandom % 4 == 0 ? $urandom % BANKS : 0;
    automatic bit own = port == 3 && $urandom % 2 == 0;
    automatic addr_t line = line_at(bank, $urandom % NUM_SETS, (own ? 2 : 0) + $urandom % 2);
    wait_queue(port, 8);
    if ($urandom % 4 == 0 || own && $urandom % 2 == 0)
      void'(write_burst(port, 8'(i % 16), line, 1, 5, BURST_INCR, $urandom % 2));
    else void'(read_burst(port, 8'(i % 16), line, 1, 5, BURST_INCR));
    @(posedge clk);
  end
endtask

// Compression is off, so each line holds its own way and the partial writes are
// read-modify-write operations.
task automatic test_pwr_traffic(int rounds);
  pwr_stop = 0;
  mnt_begin();
  reg_write(REG_CTRL, CTRL_DEFAULT | CTRL_COMP_OFF);
  for (int p = 0; p < PORTS; p++) begin
    reg_write(REG_PART_MASK + 12'(4 * p), p == 3 ? 32'h3 : 32'hc);
    port_cfg[p].max_reads  = 32;
    port_cfg[p].max_writes = 32;
  end

  // two lines in ways 2 and 3 of every set of every bank
  for (int bank = 0; bank < BANKS; bank++) begin
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int tag = 0; tag < 2; tag++) void'(read_line(set % 3, line_at(bank, set, tag)));
    end
  end
  wait_idle();

  fork
    pwr_load(0);
    pwr_load(1);
    pwr_load(2);
    pwr_load(3);
    begin
      tick(300);
      pwr_traffic_on = 1;
      for (int round = 0; round < rounds; round++) begin
        pwr_change(16'h3);
        tick(20 + $urandom % 60);
        pwr_change(16'h0);
        tick(100 + $urandom % 100);
      end
      pwr_traffic_on = 0;
      pwr_stop = 1;
    end
  join
  wait_idle();

  $display("MEASURE pwr_sweep_to_done_cycles worst %0d of %0d power-downs limit %0d",
           pwr_sleep_worst, pwr_sleep_count, PWR_SLEEP_LIMIT);
  $display("MEASURE pwr_drain_cycles_bank0_busy %0d of %0d", pwr_drain_busy, pwr_drain_cycles);
  if (pwr_sleep_count != rounds)
    fail($sformatf("%0d of %0d power-downs measured", pwr_sleep_count, rounds));
  for (int p = 0; p < PORTS; p++) reg_write(REG_PART_MASK + 12'(4 * p), way_mask());
  mnt_expect_status(0, "power-down under traffic");
  final_readback();
endtask

// dispatch
`HL_TB_TEST("pwr-drain-backlog", test_pwr_drain_backlog(40))
`HL_TB_TEST("pwr-traffic", test_pwr_traffic(8))
