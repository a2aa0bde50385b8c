// two reads of one line in flight around a write that plants a double-bit error in macro 1.
// Only a read decided after the write can fail, and a failing read leaves the line poisoned,
// so once macro 1 is rewritten whole the poison bit alone answers SLVERR.
task automatic younger_fails_case(int bank, addr_t line, int write_delay, int read_gap,
                                  ref int targeted);
  txn first;
  txn plant;
  txn second;
  txn t;
  bit failed;
  read_line_sync(3, line);
  inject(1, bank, 64'h3);

  first = read_line(0, line, EXPECT_ANY);
  tick(write_delay);
  plant = write_burst(1, 8'h1, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  tick(read_gap);
  second = read_line(2, line, EXPECT_ANY);
  wait_txn(first);
  wait_txn(plant);
  wait_txn(second);
  wait_injected();

  if (first.had_error && !every_beat_slverr(first))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (second.had_error && !every_beat_slverr(second))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  failed = first.had_error || second.had_error;
  if (!first.had_error && second.had_error) targeted++;
  if (failed) expect_error_log(ERR_DATA_UNCORRECTABLE, bank, line, 1);
  tick(200);
  clear_errors();

  // rewrite macro 1 whole, then another macro, then the whole line
  t = write_burst(3, 8'h2, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  t = read_line(0, line, failed ? EXPECT_SLVERR : EXPECT_OKAY);
  wait_txn(t);
  t = write_burst(3, 8'h2, line + 40'h20, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  t = read_line(1, line, failed ? EXPECT_SLVERR : EXPECT_OKAY);
  wait_txn(t);
  write_line_sync(2, line, 0, EXPECT_OKAY);
  read_line_sync(3, line, EXPECT_OKAY);
  tick(50);
  clear_errors();
endtask

task automatic test_poison_younger();
  int targeted;
  int cases;
  poison_allowed = 1;
  start();
  targeted = 0;
  cases = 0;
  for (int write_delay = 0; write_delay < 8; write_delay++) begin
    for (int read_gap = 0; read_gap < 4; read_gap++) begin
      younger_fails_case(cases % BANKS, line_at(cases % BANKS, cases % NUM_SETS, 1100 + cases),
                         write_delay, read_gap, targeted);
      cases++;
    end
  end
  $display("MEASURE poison_younger_only %0d of %0d", targeted, cases);
  if (targeted == 0) fail("no case had the older read OKAY and the younger SLVERR");
  final_readback();
endtask

// a read that finds a planted double-bit error in macro 1, a partial write that rewrites macro 1
// whole and a second read. The write does not cancel the poison of the failing read, so the line
// reads SLVERR once the poison is in place, also when the second read was decided between the
// write and the poison and answered OKAY. A full-line write clears it.
task automatic older_fails_case(int bank, addr_t line, int write_delay, int read_gap,
                                ref int targeted);
  txn first;
  txn heal;
  txn second;
  txn t;
  bit failed;
  read_line_sync(3, line);
  inject(1, bank, 64'h3);
  t = write_burst(3, 8'h1, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  wait_injected();

  first = read_line(0, line, EXPECT_ANY);
  tick(write_delay);
  heal = write_burst(1, 8'h1, line + 40'h10, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  tick(read_gap);
  second = read_line(2, line, EXPECT_ANY);
  wait_txn(first);
  wait_txn(heal);
  wait_txn(second);

  if (first.had_error && !every_beat_slverr(first))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (second.had_error && !every_beat_slverr(second))
    fail($sformatf("line %010h: SLVERR on some beats only", line));
  if (!first.had_error && second.had_error)
    fail($sformatf("line %010h: SLVERR after an OKAY read and a rewrite of macro 1", line));
  if (first.had_error && !second.had_error) targeted++;
  failed = first.had_error || second.had_error;
  tick(200);

  // a failed read leaves the line poisoned through partial writes
  t = read_line(1, line, failed ? EXPECT_SLVERR : EXPECT_OKAY);
  wait_txn(t);
  t = write_burst(3, 8'h2, line + 40'h20, 0, 4, BURST_INCR, 0, EXPECT_OKAY);
  wait_txn(t);
  t = read_line(0, line, failed ? EXPECT_SLVERR : EXPECT_OKAY);
  wait_txn(t);
  write_line_sync(2, line, 0, EXPECT_OKAY);
  read_line_sync(3, line, EXPECT_OKAY);
  tick(50);
  clear_errors();
endtask

task automatic test_poison_older();
  int targeted;
  int cases;
  poison_allowed = 1;
  start();
  targeted = 0;
  cases = 0;
  for (int write_delay = 0; write_delay < 8; write_delay++) begin
    for (int read_gap = 0; read_gap < 4; read_gap++) begin
      older_fails_case(cases % BANKS, line_at(cases % BANKS, cases % NUM_SETS, 1200 + cases),
                       write_delay, read_gap, targeted);
      cases++;
    end
  end
  $display("MEASURE poison_older_only %0d of %0d", targeted, cases);
  if (targeted == 0) fail("no case had the older read SLVERR and the younger OKAY");
  final_readback();
endtask

// read hits of one bank while 28 of its 32 MSHRs wait on slow memory
localparam real HIT_UNDER_MISS_TARGET = 1.0;
localparam int HELD_MISSES = 28;
localparam int HIT_WINDOW = 2000;

bit hit_stream_stop;

task automatic stream_bank_hits(int port, int lines);
  txn t;
  int index;
  for (int i = 0; !hit_stream_stop; i++) begin
    index = (port * 7 + i) % lines;
    t = read_line(port, line_at(0, index % NUM_SETS, 1300 + index / NUM_SETS));
    wait_queue(port, 8);
  end
endtask

task automatic hit_rate_window(output real rate);
  bit [31:0] hits_before;
  bit [31:0] hits_after;
  longint window_start;
  hit_stream_stop = 0;
  fork
    stream_bank_hits(1, 2 * NUM_SETS);
    stream_bank_hits(2, 2 * NUM_SETS);
    stream_bank_hits(3, 2 * NUM_SETS);
    begin
      tick(200);
      read_counter(0, CNT_READ_HIT, hits_before);
      window_start = cycle;
      tick(HIT_WINDOW);
      read_counter(0, CNT_READ_HIT, hits_after);
      rate = real'(hits_after - hits_before) / real'(cycle - window_start);
      hit_stream_stop = 1;
    end
  join
endtask

task automatic test_hit_under_miss();
  txn  t;
  real rate;
  real idle_rate;
  start();
  for (int p = 0; p < PORTS; p++) port_cfg[p].max_reads = 32;
  for (int i = 0; i < 2 * NUM_SETS; i++)
    read_line_sync(i % PORTS, line_at(0, i % NUM_SETS, 1300 + i / NUM_SETS));
  hit_rate_window(idle_rate);
  wait_idle();
  $display("MEASURE hits_per_cycle_per_bank_without_misses=%0.3f", idle_rate);

  for (int m = 0; m < MASTERS; m++) begin
    mem_cfg[m].latency = 6000;
    mem_cfg[m].jitter  = 0;
  end
  for (int i = 0; i < HELD_MISSES; i++)
    t = read_line(0, line_at(0, i % NUM_SETS, 1400 + i / NUM_SETS));
  while (mem_reads_open[0] < HELD_MISSES) tick(1);
  hit_rate_window(rate);
  if (mem_reads_open[0] < HELD_MISSES) fail("the held misses returned inside the window");
  $display("MEASURE hits_per_cycle_per_bank=%0.3f target %0.1f (%0d of %0d MSHRs held)", rate,
           HIT_UNDER_MISS_TARGET, HELD_MISSES, NUM_MSHRS);
  if (rate < HIT_UNDER_MISS_TARGET)
    fail($sformatf(
         "bank 0 served %0.3f read hits per cycle with %0d misses held, target %0.1f",
         rate,
         HELD_MISSES,
         HIT_UNDER_MISS_TARGET
         ));
  wait_idle();
endtask
