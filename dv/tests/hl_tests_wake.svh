// reset while ways 0 and 1 are asleep, then traffic and a power change
task automatic test_wake_reset();
  longint misses_before;
  longint misses_after;
  addr_t lines[$];
  int init_cycles;
  mnt_begin();
  random_traffic(60, 40'h14_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);

  pwr_change(16'h3);
  random_traffic(40, 40'h14_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);
  wait_idle();

  // eight cycles of reset, which takes every way out of sleep
  rst_n <= 1'b0;
  @(posedge clk);
  reset_traffic();
  tick(7);
  rst_n <= 1'b1;
  release_cycle = cycle + 1;
  wait_init();
  init_cycles = int'(init_done_cycle - release_cycle);
  note($sformatf("STATUS.INIT_DONE read 1 %0d cycles after reset", init_cycles));
  reg_expect(REG_PWR_STATUS, 32'h0);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_write(REG_IRQ_ENABLE, IRQ_DONE_BITS);

  // every tag is empty, so each new superblock misses once
  for (int s = 0; s < NUM_SETS; s++) lines.push_back(line_at(s % BANKS, s, 900 + s));
  count_all(CNT_READ_MISS, misses_before);
  foreach (lines[i]) read_line_sync(i % PORTS, lines[i]);
  count_all(CNT_READ_MISS, misses_after);
  if (misses_after != misses_before + lines.size())
    fail($sformatf(
         "%0d misses for %0d new lines after reset", misses_after - misses_before, lines.size()));
  reg_expect(REG_ERR_STATUS, 32'h0);

  // every way takes lines again, and a power change completes
  random_traffic(60, 40'h14_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);
  fork
    random_traffic(60, 40'h14_0000_0000, 4 * NUM_SETS * NUM_WAYS, 50, 8);
    begin
      tick(100);
      pwr_change(16'h3);
      pwr_change(16'h0);
    end
  join
  final_readback();
endtask

// dispatch
`HL_TB_TEST("wake-reset", test_wake_reset())
